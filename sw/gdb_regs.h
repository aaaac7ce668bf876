/* =============================================================================
 * gdb_regs.h : host register map of the scheduler
 * ============================================================================= */

#ifndef GDB_REGS_H
#define GDB_REGS_H

#include <stdint.h>

/* =============================================================================
 * Sizes
 * ============================================================================= */

#define GDB_NUM_PORTS          4u
#define GDB_FRAME_WORDS        38880u
#define GDB_ALLOCS_PER_PORT    512u
#define GDB_ONUS_PER_PORT      128u
#define GDB_GRANTS_PER_LIST    256u
#define GDB_PROFILES_PER_PORT  4u
#define GDB_WINDOWS_PER_PORT   64u
#define GDB_ACTIVITY_COUNTERS  18u
#define GDB_EVENTS             16u
#define GDB_SOLVE_BUDGET       6000u
#define GDB_CUTOFF_MIN         4000u
#define GDB_COMMIT_SLOT        10000u
#define GDB_HOST_READ_TIMEOUT  8192u
#define GDB_INIT_SWEEP_CYCLES  512u
#define GDB_RAM_INSTANCES      96u
#define GDB_ECC_GROUPS         7u
#define GDB_SCRUB_SLOT_CYCLES  4u

/* =============================================================================
 * Global block
 * ============================================================================= */

#define GDB_BLOCK_ID           0x00000u
#define GDB_VERSION            0x00004u
#define GDB_SIZES0             0x00008u
#define GDB_SIZES1             0x0000Cu
#define GDB_SIZES2             0x00010u
#define GDB_STATUS             0x00014u
#define GDB_GLOBAL_IRQ         0x00020u
#define GDB_GLOBAL_IRQ_MASK    0x00024u
#define GDB_MALFORMED_HINTS    0x00028u
#define GDB_ACTIVITY_CLEAR     0x00030u
#define GDB_SCRUB_INTERVAL     0x00040u
#define GDB_ECC_CLEAR          0x00044u
#define GDB_ECC_FIRST          0x00048u
#define GDB_SCRUB_WRITES       0x0004Cu
#define GDB_ECC_TARGET         0x00050u
#define GDB_ECC_INJECT         0x00054u
#define GDB_ECC_COUNT(g)       (0x00060u + 4u * (uint32_t)(g))
#define GDB_ACTIVITY(k)        (0x00100u + 4u * (uint32_t)(k))

#define GDB_BLOCK_ID_VALUE     0x47444241u
#define GDB_VERSION_VALUE      0x00010001u

#define GDB_STATUS_READY             (1u << 0)
#define GDB_STATUS_COMMIT_BUSY(p)    (1u << (8u + (uint32_t)(p)))
#define GDB_STATUS_IRQ_PENDING(p)    (1u << (16u + (uint32_t)(p)))
#define GDB_STATUS_GLOBAL_PENDING    (1u << 20)

#define GDB_GLOBAL_IRQ_MALFORMED_HINT (1u << 0)
#define GDB_GLOBAL_IRQ_CORRECTED      (1u << 1)
#define GDB_GLOBAL_IRQ_UNCORRECTABLE  (1u << 2)
#define GDB_GLOBAL_IRQ_MASK_RESET     GDB_GLOBAL_IRQ_UNCORRECTABLE

/* SCRUB_INTERVAL, about one pass of the deepest RAM a second at reset */
#define GDB_SCRUB_INTERVAL_RESET      75937u

/* ECC_CLEAR */
#define GDB_ECC_CLEAR_ALL             (1u << 0)

/* ECC_FIRST and ECC_TARGET share the RAM, address and lane fields */
#define GDB_ECC_WORD(instance, lane, address) \
    (GDB_FIELD(address, 0, 12) | GDB_FIELD(lane, 12, 2) | GDB_FIELD(instance, 16, 7))
#define GDB_ECC_ADDRESS(reg)          GDB_GET(reg, 0, 12)
#define GDB_ECC_LANE(reg)             GDB_GET(reg, 12, 2)
#define GDB_ECC_INSTANCE(reg)         GDB_GET(reg, 16, 7)
#define GDB_ECC_FIRST_VALID           (1u << 31)

/* ECC_INJECT */
#define GDB_ECC_INJECT_START          (1u << 31)
#define GDB_ECC_INJECT_PENDING        (1u << 31)
#define GDB_ECC_INJECT_CANCEL         (1u << 30)
#define GDB_ECC_INJECT_ONE(bit) \
    (GDB_FIELD(bit, 0, 7) | GDB_ECC_INJECT_START)
#define GDB_ECC_INJECT_TWO(bit, second_bit) \
    (GDB_FIELD(bit, 0, 7) | GDB_FIELD(second_bit, 8, 7) | (1u << 16) | GDB_ECC_INJECT_START)

/* ECC_COUNT */
#define GDB_ECC_CORRECTED(reg)        GDB_GET(reg, 0, 16)
#define GDB_ECC_UNCORRECTABLE(reg)    GDB_GET(reg, 16, 16)

/* SCRUB_WRITES */
#define GDB_SCRUB_WRITES_COUNT(reg)   GDB_GET(reg, 0, 16)

/* Activity counters, in window order */
enum gdb_activity {
    GDB_ACTIVITY_CYCLES         = 0,
    GDB_ACTIVITY_SOLVER         = 1,
    GDB_ACTIVITY_CREDIT         = 2,
    GDB_ACTIVITY_INGRESS        = 3,
    GDB_ACTIVITY_MONITOR        = 4,
    GDB_ACTIVITY_PLACER         = 5,
    GDB_ACTIVITY_GRANT_OUTPUT   = 6,
    GDB_ACTIVITY_SUPERVISOR     = 7,
    GDB_ACTIVITY_STATE_RAMS     = 8,
    GDB_ACTIVITY_SOLVE          = 9,
    GDB_ACTIVITY_GROUP_OCCUPANCY = 10,
    GDB_ACTIVITY_GROUP_CREDIT   = 11,
    GDB_ACTIVITY_GROUP_ESTIMATE = 12,
    GDB_ACTIVITY_GROUP_WORK     = 13,
    GDB_ACTIVITY_GROUP_ACTIVE   = 14,
    GDB_ACTIVITY_GROUP_SHADOW   = 15,
    GDB_ACTIVITY_GROUP_LISTS    = 16,
    GDB_ACTIVITY_GROUP_SUPERVISOR = 17
};

/* Error counting groups, index of ECC_COUNT */
enum gdb_ecc_group {
    GDB_ECC_GROUP_OCCUPANCY  = 0,
    GDB_ECC_GROUP_CREDIT     = 1,
    GDB_ECC_GROUP_ESTIMATE   = 2,
    GDB_ECC_GROUP_WORK       = 3,
    GDB_ECC_GROUP_TABLES     = 4,
    GDB_ECC_GROUP_LISTS      = 5,
    GDB_ECC_GROUP_SUPERVISOR = 6
};

/* Protected RAM instances, as named by ECC_FIRST and ECC_TARGET. The SLA
 * column 5 is the circuit-emulation size column. */
#define GDB_RAM_SLA(p, bank, column) \
    (12u * (uint32_t)(p) + 6u * (uint32_t)(bank) + (uint32_t)(column))
#define GDB_RAM_ONU_COPY0            48u
#define GDB_RAM_ONU_COPY1            49u
#define GDB_RAM_ONU_SHARED           50u
#define GDB_RAM_FALLBACK(p)          (51u + (uint32_t)(p))
#define GDB_RAM_WINDOW_COPY0         55u
#define GDB_RAM_WINDOW_COPY1         56u
#define GDB_RAM_PHASE                57u
#define GDB_RAM_DEMAND(p)            (58u + (uint32_t)(p))
#define GDB_RAM_FLIGHT(p)            (62u + (uint32_t)(p))
#define GDB_RAM_LINK(p)              (66u + (uint32_t)(p))
#define GDB_RAM_KEPT(p)              (70u + (uint32_t)(p))
#define GDB_RAM_HINT                 74u
#define GDB_RAM_CREDIT(p)            (75u + (uint32_t)(p))
#define GDB_RAM_ESTIMATE(p)          (79u + (uint32_t)(p))
#define GDB_RAM_WORK                 83u
#define GDB_RAM_LIST(p, buffer)      (84u + 2u * (uint32_t)(p) + (uint32_t)(buffer))
#define GDB_RAM_COUNTERS(p)          (92u + (uint32_t)(p))

/* Word addresses of the protected RAMs. The SLA, demand, flight, link,
 * kept entry, credit and estimate RAMs take the allocation index, the work
 * RAM and the list buffers the entry index, the counter RAMs the ONU. An
 * ONU entry is lane onu & 3 of its word, a window host word w lane w. */
#define GDB_ECC_ADDR_ONU(p, bank, onu) \
    (GDB_FIELD(p, 6, 2) | GDB_FIELD(bank, 5, 1) | GDB_FIELD((uint32_t)(onu) >> 2, 0, 5))
#define GDB_ECC_ADDR_FALLBACK(bank, onu) \
    (GDB_FIELD(bank, 5, 1) | GDB_FIELD((uint32_t)(onu) >> 2, 0, 5))
#define GDB_ECC_ADDR_WINDOW(p, bank, window) \
    (GDB_FIELD(p, 7, 2) | GDB_FIELD(bank, 6, 1) | GDB_FIELD(window, 0, 6))
#define GDB_ECC_ADDR_PHASE(p, bank, phase) \
    (GDB_FIELD(p, 8, 2) | GDB_FIELD(bank, 7, 1) | GDB_FIELD(phase, 0, 7))
/* Hint slot: superframe count of the frame of the cutoff, modulo 2 */
#define GDB_ECC_ADDR_HINT(p, slot, alloc) \
    (GDB_FIELD(p, 10, 2) | GDB_FIELD(slot, 9, 1) | GDB_FIELD(alloc, 0, 9))

/* =============================================================================
 * Port blocks
 * ============================================================================= */

#define GDB_PORT_BASE(p)       (0x40000u + 0x10000u * (uint32_t)(p))

/* Shadowed settings */
#define GDB_PORT_ENABLE          0x000u
#define GDB_PORT_TIMING          0x004u
#define GDB_PORT_EQD_MAX         0x008u
#define GDB_PORT_GRANT_SIZES     0x00Cu
#define GDB_PORT_POLL            0x010u
#define GDB_PORT_PROBE           0x014u
#define GDB_PORT_DISCOVERY       0x018u
#define GDB_PORT_SERIAL_WINDOW   0x01Cu
#define GDB_PORT_RANGING_WINDOW  0x020u
#define GDB_PORT_WAKE_THRESHOLD  0x024u
#define GDB_PORT_SUPERVISION     0x028u

/* Status, commit, ranging, interrupts and counters */
#define GDB_PORT_PLACED          0x030u
#define GDB_PORT_EQD_LIMIT       0x034u
#define GDB_PORT_STATUS          0x038u
#define GDB_PORT_RANGING_RESULT  0x03Cu
#define GDB_PORT_COMMIT          0x040u
#define GDB_PORT_COMMIT_STATUS   0x044u
#define GDB_PORT_RANGING_COMMAND 0x048u
#define GDB_PORT_IRQ_STATUS      0x050u
#define GDB_PORT_IRQ_MASK        0x054u
#define GDB_PORT_EVENT_COUNT(e)  (0x080u + 4u * (uint32_t)(e))

/* Tables and windows, offsets within a port block */
#define GDB_PROFILE(k)           (0x0100u + 4u * (uint32_t)(k))
#define GDB_ONU(o)               (0x0400u + 4u * (uint32_t)(o))
#define GDB_WINDOW(w, word)      (0x0600u + 8u * (uint32_t)(w) + 4u * (uint32_t)(word))
#define GDB_ONU_LIVE(o, word)    (0x0800u + 8u * (uint32_t)(o) + 4u * (uint32_t)(word))
#define GDB_SUPERVISOR(o, word)  (0x0C00u + 8u * (uint32_t)(o) + 4u * (uint32_t)(word))
#define GDB_OCCUPANCY(a, word)   (0x1000u + 8u * (uint32_t)(a) + 4u * (uint32_t)(word))
#define GDB_CREDIT(a, word)      (0x2000u + 8u * (uint32_t)(a) + 4u * (uint32_t)(word))
#define GDB_ESTIMATE(a, word)    (0x3000u + 8u * (uint32_t)(a) + 4u * (uint32_t)(word))
#define GDB_SLA(a, word)         (0x4000u + 32u * (uint32_t)(a) + 4u * (uint32_t)(word))

/* =============================================================================
 * Register fields
 * ============================================================================= */

#define GDB_FIELD(value, shift, width) \
    (((uint32_t)(value) & ((1u << (width)) - 1u)) << (shift))
#define GDB_GET(reg, shift, width) \
    (((uint32_t)(reg) >> (shift)) & ((1u << (width)) - 1u))

/* TIMING */
#define GDB_TIMING(cutoff, deadline) \
    (GDB_FIELD(cutoff, 0, 16) | GDB_FIELD(deadline, 16, 16))

/* GRANT_SIZES */
#define GDB_GRANT_SIZES(min_grant, report_words, mgmt_words) \
    (GDB_FIELD(min_grant, 0, 16) | GDB_FIELD(report_words, 16, 8) | \
     GDB_FIELD(mgmt_words, 24, 8))

/* POLL */
#define GDB_POLL(poll_log2, assured_poll_log2, poll_slots, stale_frames) \
    (GDB_FIELD(poll_log2, 0, 4) | GDB_FIELD(assured_poll_log2, 4, 4) | \
     GDB_FIELD(poll_slots, 8, 8) | GDB_FIELD(stale_frames, 16, 8))

/* DISCOVERY */
#define GDB_DISCOVERY(period, ranging_timeout) \
    (GDB_FIELD(period, 0, 8) | GDB_FIELD(ranging_timeout, 8, 8))

/* SERIAL_WINDOW, RANGING_WINDOW and PLACED */
#define GDB_WINDOW_SETTING(offset, size) \
    (GDB_FIELD(offset, 0, 16) | GDB_FIELD(size, 16, 16))
#define GDB_PLACED_SERIAL(reg)   GDB_GET(reg, 0, 16)
#define GDB_PLACED_RANGING(reg)  GDB_GET(reg, 16, 16)

/* PORT_STATUS */
#define GDB_PORT_STATUS_COUNT(reg)       GDB_GET(reg, 0, 16)
#define GDB_PORT_STATUS_IN_SYNC          (1u << 16)
#define GDB_PORT_STATUS_SOLVE_BUSY       (1u << 17)
#define GDB_PORT_STATUS_ACTIVE_BANK      (1u << 18)

/* RANGING_RESULT */
#define GDB_RANGING_RESULT_DELAY(reg)    GDB_GET(reg, 0, 17)
#define GDB_RANGING_RESULT_ONU(reg)      GDB_GET(reg, 17, 7)
#define GDB_RANGING_RESULT_OUTCOME(reg)  GDB_GET(reg, 24, 2)

enum gdb_ranging_outcome {
    GDB_RANGING_NONE         = 0,
    GDB_RANGING_DONE         = 1,
    GDB_RANGING_OUT_OF_RANGE = 2,
    GDB_RANGING_TIMEOUT      = 3
};

/* COMMIT and COMMIT_STATUS */
#define GDB_COMMIT_REQUEST                 (1u << 0)
#define GDB_COMMIT_STATUS_STATE(reg)       GDB_GET(reg, 0, 2)
#define GDB_COMMIT_STATUS_STEP(reg)        GDB_GET(reg, 2, 2)
#define GDB_COMMIT_STATUS_ERROR(reg)       GDB_GET(reg, 8, 5)
#define GDB_COMMIT_STATUS_ENTRY(reg)       GDB_GET(reg, 16, 9)

enum gdb_commit_state {
    GDB_COMMIT_IDLE     = 0,
    GDB_COMMIT_BUSY     = 1,
    GDB_COMMIT_DONE     = 2,
    GDB_COMMIT_REJECTED = 3
};

enum gdb_commit_step {
    GDB_STEP_QUEUED    = 0,
    GDB_STEP_WALK      = 1,
    GDB_STEP_SWAP_WAIT = 2,
    GDB_STEP_COPY      = 3
};

enum gdb_commit_error {
    GDB_ERROR_NONE            = 0,
    GDB_ERROR_CUTOFF          = 1,
    GDB_ERROR_DEADLINE        = 2,
    GDB_ERROR_POLL            = 3,
    GDB_ERROR_MIN_GRANT       = 4,
    GDB_ERROR_DISCOVERY_SIZE  = 5,
    GDB_ERROR_LIVE_DELAY      = 6,
    GDB_ERROR_ONU_PROFILE     = 7,
    GDB_ERROR_ONU_WAKE        = 8,
    GDB_ERROR_ALLOC_ONU       = 9,
    GDB_ERROR_ALLOC_TIER      = 10,
    GDB_ERROR_WINDOW_ALLOC    = 11,
    GDB_ERROR_WINDOW_ONU      = 12,
    GDB_ERROR_WINDOW_SHARED   = 13,
    GDB_ERROR_WINDOW_PHASE    = 14,
    GDB_ERROR_WINDOW_ORDER    = 15,
    GDB_ERROR_WINDOW_OVERLAP  = 16,
    GDB_ERROR_WINDOW_FRAME    = 17,
    GDB_ERROR_WINDOW_SIZE     = 18,
    GDB_ERROR_DISCOVERY_PLACE = 19,
    GDB_ERROR_GUARANTEE       = 20,
    GDB_ERROR_SLOTS           = 21,
    GDB_ERROR_ONU_UNREADABLE    = 22,
    GDB_ERROR_SLA_UNREADABLE    = 23,
    GDB_ERROR_WINDOW_UNREADABLE = 24
};

/* Port events: counter index and IRQ_STATUS bit */
enum gdb_event {
    GDB_EVENT_COMMIT_DONE       = 0,
    GDB_EVENT_COMMIT_REJECTED   = 1,
    GDB_EVENT_REFUSED_WRITE     = 2,
    GDB_EVENT_HOST_READ_TIMEOUT = 3,
    GDB_EVENT_SYNC_ERROR        = 4,
    GDB_EVENT_SYNC_LOSS         = 5,
    GDB_EVENT_RANGING_DONE      = 6,
    GDB_EVENT_RANGING_FAILED    = 7,
    GDB_EVENT_LOST_BURST        = 8,
    GDB_EVENT_LATE_BURST        = 9,
    GDB_EVENT_ROGUE             = 10,
    GDB_EVENT_MALFORMED_REPORT  = 11,
    GDB_EVENT_BURST_EVENT_ERROR = 12,
    GDB_EVENT_HINT_DROPPED      = 13,
    GDB_EVENT_FALLBACK          = 14,
    GDB_EVENT_PLACER_FAULT      = 15
};

/* =============================================================================
 * Table entries
 * ============================================================================= */

/* SLA word 0 */
#define GDB_SLA0(enable, reporting, tier, onu, ce_overhead, ce_circuits) \
    (GDB_FIELD(ce_circuits, 0, 8) | GDB_FIELD(ce_overhead, 8, 8) | \
     GDB_FIELD(onu, 16, 7) | GDB_FIELD(tier, 28, 2) | \
     GDB_FIELD(reporting, 30, 1) | GDB_FIELD(enable, 31, 1))
/* SLA word 1 */
#define GDB_SLA1(assured_depth)            GDB_FIELD(assured_depth, 0, 20)
/* SLA word 2 */
#define GDB_SLA2(assured_rate, peak_rate) \
    (GDB_FIELD(assured_rate, 0, 16) | GDB_FIELD(peak_rate, 16, 16))
/* SLA word 3 */
#define GDB_SLA3(peak_depth, weight) \
    (GDB_FIELD(peak_depth, 0, 20) | GDB_FIELD(weight, 24, 8))
/* SLA word 4. Bits 31:16 hold ce_words, which the commit writes and the
 * host reads as 0. */
#define GDB_SLA4(fixed_words)              GDB_FIELD(fixed_words, 0, 16)

enum gdb_tier {
    GDB_TIER_NONE         = 0,
    GDB_TIER_NON_ASSURED  = 1,
    GDB_TIER_BEST_EFFORT  = 2
};

/* ONU entry */
#define GDB_ONU_ENTRY(enable, profile, wake_log2, wake_phase) \
    (GDB_FIELD(profile, 0, 2) | GDB_FIELD(wake_phase, 8, 8) | \
     GDB_FIELD(wake_log2, 16, 4) | GDB_FIELD(enable, 31, 1))

/* Profile entry, all in words */
#define GDB_PROFILE_ENTRY(guard, preamble, delimiter) \
    (GDB_FIELD(guard, 0, 8) | GDB_FIELD(preamble, 8, 8) | GDB_FIELD(delimiter, 16, 8))

/* Window entry, words 0 and 1 */
#define GDB_WINDOW0(start, size) \
    (GDB_FIELD(start, 0, 16) | GDB_FIELD(size, 16, 16))
#define GDB_WINDOW1(enable, kind, period_log2, phase, onu, alloc) \
    (GDB_FIELD(alloc, 0, 9) | GDB_FIELD(onu, 9, 7) | GDB_FIELD(phase, 16, 7) | \
     GDB_FIELD(period_log2, 24, 3) | GDB_FIELD(kind, 30, 1) | GDB_FIELD(enable, 31, 1))

enum gdb_window_kind {
    GDB_WINDOW_FIXED = 0,
    GDB_WINDOW_LC    = 1
};

/* ONU live state, words 0 and 1 */
#define GDB_LIVE0(eqd, ranged) \
    (GDB_FIELD(eqd, 0, 17) | GDB_FIELD(ranged, 24, 1))
#define GDB_LIVE1(power, mgmt_req, wake) \
    (GDB_FIELD(power, 0, 2) | GDB_FIELD(mgmt_req, 4, 1) | GDB_FIELD(wake, 8, 1))
#define GDB_LIVE1_AWAKE                    (1u << 12)

enum gdb_power_state {
    GDB_POWER_ACTIVE = 0,
    GDB_POWER_DOZE   = 1,
    GDB_POWER_SLEEP  = 2,
    GDB_POWER_OFF    = 3
};

#endif /* GDB_REGS_H */
