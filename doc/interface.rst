=========================================
Gatineau-DBA interface specification
=========================================

1. Overview
===========

Gatineau-DBA (``gdb_top``) is the upstream bandwidth scheduler of four
10-Gb/s TDM-PON ports. For every port and every 125 us frame it decides which
allocation transmits upstream, when, and for how long, and it hands the
result to the port's framer as a grant list. Fixed, assured, non-assured,
best-effort and latency-critical services are scheduled together.

The block runs on one clock of 311.04 MHz. One upstream word is 32 bits, so
one cycle is one word of the upstream timeline and a frame is 38,880 cycles.
Every position and size at the ports is given in words.

The schedule of one port follows its frame. Reports and hints arrive during
frame k. At the port's report cutoff in frame k the solver computes the
grants of upstream frame k+1, the placer lays them on the frame's receive
timeline, and the list is published at the port's list deadline, still in
frame k. During frame k+1 the burst supervisor compares the bursts that
arrive with the same list.

The block contains the following units.

.. table:: Units

   ======================  ==========================  ==============================================
   Unit                    Module                      Function
   ======================  ==========================  ==============================================
   Register and tables     ``gdb_regs``                APB4 host port, shadow and active tables, commit
   Frame timer             ``gdb_frame_timer``         Word position, cutoff and deadline, frame count
   Report ingress          ``gdb_report_ingress``      Reports, hints, occupancy, active lists, polls
   Traffic monitor         ``gdb_traffic_monitor``     Demand estimate of non-reporting allocations
   Credit engine           ``gdb_credit_engine``       Assured and peak token buckets
   Allocation solver       ``gdb_solver``              Tiered passes with weighted max-min sharing
   Timeline placer         ``gdb_placer``              Windows, ONU bursts and grant positions
   Discovery and ranging   ``gdb_discovery``           Quiet windows, ranging, equalization delay
   Power coordinator       ``gdb_power``               ONU power states, unit enables, RAM sleep
   Burst supervisor        ``gdb_burst_supervisor``    Lost, late and rogue bursts
   Grant output            ``gdb_grant_output``        List buffers, publish, fallback, framer streams
   ======================  ==========================  ==============================================

Every RAM that is placed in macros holds its words with a single-error
correcting, double-error detecting code, and is scrubbed in the
background (section 18).

2. Conventions
==============

2.1 Sizes
---------

The sizes below are parameters of ``gdb_pkg``. Every unit is written for
any value of them, and a reduced build with two ports and eight allocations
per port is used for formal proofs. Field widths at the ports and in the
tables do not change with the parameters.

.. table:: Size parameters

   =====================  ========  ==================================================
   Parameter              Default   Meaning
   =====================  ========  ==================================================
   ``NUM_PORTS``          4         PON ports
   ``FRAME_WORDS``        38,880    Words in one upstream frame
   ``ALLOCS_PER_PORT``    512       Allocations per port (2,048 in all)
   ``ONUS_PER_PORT``      128       ONUs per port (512 in all)
   ``GRANTS_PER_LIST``    256       Entries in one port's grant list
   ``PROFILES_PER_PORT``  4         Burst profiles per port
   ``WINDOWS_PER_PORT``   64        Fixed and latency-critical windows per port
   =====================  ========  ==================================================

2.2 Names and numbers
---------------------

An allocation is named by its port and a 9-bit index, and an ONU by its
port and a 7-bit index. Every stream word carries the index within the
port. A frame of port p is numbered by the port's 16-bit superframe count
(section 4), and the frame tag is the low four bits of that count. A tag f
is earlier than a tag g when ``(g - f) mod 16`` lies in 1 to 7.

Positions on the receive timeline run from 0 to ``FRAME_WORDS - 1``. Word
counts are unsigned. Where a rule says ``ceil`` or ``floor`` it is exact
integer arithmetic. Reserved fields must be written as zero and read as
zero.

2.3 Clock and reset
-------------------

The block has one clock, ``i_clk``, and one synchronous active-low reset,
``i_rst_n``. The effect of reset, and the initialization sweep that
follows it, are given in section 17.

3. Ports and stream words
=========================

3.1 Port list
-------------

The ports of ``gdb_top`` are listed below. Per-port signals are packed
arrays indexed by the port number, with ``P`` for ``NUM_PORTS``.

.. table:: Top-level ports

   =========================  =====  ================  ============================================
   Port                       Dir    Width             Function
   =========================  =====  ================  ============================================
   ``i_clk``                  in     1                 Clock, 311.04 MHz
   ``i_rst_n``                in     1                 Synchronous reset, active low
   ``i_psel``                 in     1                 APB4 select
   ``i_penable``              in     1                 APB4 enable
   ``i_pwrite``               in     1                 APB4 write
   ``i_paddr``                in     20                APB4 byte address
   ``i_pwdata``               in     32                APB4 write data
   ``i_pstrb``                in     4                 APB4 write strobes
   ``i_pprot``                in     3                 APB4 protection
   ``o_prdata``               out    32                APB4 read data
   ``o_pready``               out    1                 APB4 ready
   ``o_pslverr``              out    1                 APB4 error
   ``o_irq``                  out    1                 Interrupt, level, active high
   ``i_frame_sync``           in     [P-1:0]           Framer pulse at word 0 of the upstream frame
   ``i_report_valid``         in     [P-1:0]           Report stream valid
   ``o_report_ready``         out    [P-1:0]           Report stream ready
   ``i_report_data``          in     [P-1:0][39:0]     Report word (section 3.3)
   ``i_burst_event_valid``    in     [P-1:0]           Burst-event stream valid
   ``o_burst_event_ready``    out    [P-1:0]           Burst-event stream ready
   ``i_burst_event_data``     in     [P-1:0][63:0]     Burst-event word (section 3.5)
   ``o_grant_valid``          out    [P-1:0]           Grant stream valid
   ``i_grant_ready``          in     [P-1:0]           Grant stream ready
   ``o_grant_data``           out    [P-1:0][63:0]     Grant word (section 3.6)
   ``o_grant_last``           out    [P-1:0]           Last entry of a list
   ``o_grant_fallback``       out    [P-1:0]           The list being streamed is a fallback list
   ``i_hint_valid``           in     1                 Hint stream valid
   ``o_hint_ready``           out    1                 Hint stream ready
   ``i_hint_data``            in     [63:0]            Hint word (section 3.4)
   =========================  =====  ================  ============================================

3.2 Stream handshake
--------------------

The report, hint, burst-event and grant streams use one valid and ready
pair each. A word is transferred on a rising clock edge at which both
valid and ready are high. Once the source raises valid it must hold valid
and the data unchanged until the transfer. The block never makes a ready
depend combinationally on the valid of the same stream, and it drives every
ready low while ``i_rst_n`` is low and during the initialization sweep.
``o_grant_last`` and ``o_grant_fallback`` are qualified by
``o_grant_valid`` and are stable with the data.

``i_frame_sync`` is a single-cycle pulse. A pulse that lasts longer counts
once, at its first cycle.

3.3 Report word
---------------

A report gives the buffer occupancy of one allocation, left after the
burst that carried it. The framer forwards one report for every report
field it receives.

.. table:: Report word

   =========  ==============  ================================================================
   Bits       Field           Meaning
   =========  ==============  ================================================================
   8:0        ``alloc``       Allocation index within the port
   11:9       reserved        Zero
   15:12      ``rx_tag``      Frame tag of the grant whose burst carried the report, or of the
                              frame in which it was received when no grant carried it
   39:16      ``occupancy``   Words waiting, saturated by the ONU at 16,777,215
   =========  ==============  ================================================================

3.4 Hint word
-------------

A hint announces the latency-critical demand of one allocation for the
next frame of its port.

.. table:: Hint word

   =========  ==============  ================================================================
   Bits       Field           Meaning
   =========  ==============  ================================================================
   8:0        ``alloc``       Allocation index within the port
   10:9       ``port``        Port
   15:11      reserved        Zero
   31:16      ``words``       Payload words wanted in the next frame
   63:32      reserved        Zero
   =========  ==============  ================================================================

3.5 Burst-event word
--------------------

The burst receiver of each port reports what it sees on the receive
timeline. ``value_a`` and ``value_b`` depend on the kind.

.. table:: Burst-event word

   =========  ==============  ================================================================
   Bits       Field           Meaning
   =========  ==============  ================================================================
   3:0        ``kind``        Event kind, table below
   7:4        ``rx_tag``      Frame tag of the frame in which the event was received
   14:8       ``onu``         ONU index within the port
   23:15      ``alloc``       Allocation index within the port
   39:24      ``value_a``     First value
   63:40      ``value_b``     Second value
   =========  ==============  ================================================================

The event kinds are the following.

.. table:: Burst-event kinds

   ======  ===================  ===============================================================
   Kind    Name                 Values
   ======  ===================  ===============================================================
   1       ``START``            ``value_a``: receive position of the burst's first word
   2       ``END``              ``value_a``: receive position of the burst's last word
   3       ``LOSS``             ``value_a``: expected receive position of the lost burst
   4       ``IDLE_ENERGY``      ``value_a``: receive position of energy where no burst was due
   5       ``USAGE``            ``value_a``: granted words, ``value_b``: used words
   6       ``RANGING``          ``value_b``: measured equalization delay in words
   other   reserved             Malformed (section 16)
   ======  ===================  ===============================================================

3.6 Grant word
--------------

Each entry of a published list is one 64-bit grant word. The start is the
ONU's transmit position of its first payload word (section 10).

.. table:: Grant word

   =========  ===================  ============================================================
   Bits       Field                Meaning
   =========  ===================  ============================================================
   8:0        ``alloc``            Allocation index, zero for a serial-number window
   15:9       ``onu``              ONU index, zero for a serial-number window
   33:16      ``start``            Transmit start of the first payload word
   49:34      ``size``             Payload words
   51:50      ``profile``          Burst-profile index of the ONU
   52         ``report``           The ONU must send a report in this grant
   53         ``mgmt``             The grant carries a management slot
   54         ``first_of_burst``   First grant of its burst
   55         ``last_of_burst``    Last grant of its burst
   56         ``fallback``         Entry of a fallback list
   58:57      ``kind``             0 dynamic, 1 window, 2 serial-number, 3 ranging
   62:59      ``frame_tag``        Frame tag of the frame the list governs
   63         reserved             Zero
   =========  ===================  ============================================================

4. Frame timing
===============

Every port has its own frame timer (``gdb_frame_timer``). The timer follows
the framer's frame sync, counts the word position and the superframe count
of the port's upstream frame, and strobes the frame start, the report cutoff
and the list deadline. The other units take the port's timing from the
timer's status outputs and never look at ``i_frame_sync`` themselves.

4.1 Word position and frame start
---------------------------------

A frame is ``FRAME_WORDS`` (38,880) words long, one word per clock cycle.
The framer raises ``i_frame_sync[p]`` for one cycle at word 0 of port p's
upstream frame. Only the first cycle of a high period is taken as a pulse
(section 3.2). The timer registers the pulse, so its outputs lag the framer
by one cycle: in the cycle after a pulse that is accepted, the position
reads 0 and the frame start strobe is asserted.

The position then advances by one every cycle and wraps from 38,879 to 0.
It keeps running between pulses, so the timer carries the frame on its own
when a pulse is missing.

The superframe count is a 16-bit counter. It is incremented modulo 2^16 in
the cycle in which the frame start strobe is asserted, and it reads the new
value from that cycle on. Frame n of a port is the frame that starts when
the count becomes n, and the frame tag of frame n is ``n mod 16``. Reset
clears the count, so the first frame after reset is frame 1. The count is
held while the port is disabled or out of sync, and acquiring sync does not
clear it.

4.2 Sync check
--------------

A port that is enabled and in sync expects the next pulse in the cycle in
which its own position reads ``FRAME_WORDS - 1``, because that pulse puts
word 0 in the cycle where the position wraps anyway. Such a pulse is in
place. A pulse in any other cycle is misplaced. The timer never moves its
position on a misplaced pulse, to avoid shifting a frame whose list is
already published because of one glitch on the sync line. A framer whose
frame has really moved is followed through a loss of sync and a new
acquisition instead.

The timer keeps a count of consecutive wraps without a pulse, the miss
count. ``SYNC_LOSS_FRAMES`` is 4. The cases are listed in the following
table.

.. table:: Sync check

   ====================================  =====================================================  ==================  ==========
   Case                                  Action                                                 Sync error counted  Sync loss
   ====================================  =====================================================  ==================  ==========
   Pulse in place                        Frame start, count + 1, miss count cleared             no                  no
   Wrap without a pulse, miss count < 3  Frame start, count + 1, miss count + 1                 yes                 no
   Wrap without a pulse, miss count = 3  Port leaves sync, no frame start, miss count cleared   yes                 yes
   Pulse at any other position           Pulse ignored                                          yes                 no
   Out of sync, any pulse                Position 0, frame start, count + 1, port in sync       no                  no
   Port disabled, any pulse              Pulse ignored                                          no                  no
   ====================================  =====================================================  ==================  ==========

So a port leaves sync at the fourth wrap in a row that has no pulse, and the
three frames before it run on the timer alone. Every counted sync error
increments the port's sync error counter and sets the port's sync error
interrupt. Leaving sync sets the port's sync loss interrupt. A framer whose
frame has moved by d words, with d not a multiple of the frame, gives one
misplaced pulse and one missed wrap per frame until the loss, and the port
is back in sync at the first pulse after it, at most five frames after the
move.

An out-of-sync port takes the first pulse it sees, wherever its position
stands. While it waits the position keeps running and wrapping, and the
other units ignore it.

4.3 Cutoff and deadline
-----------------------

The cutoff strobe is asserted for one cycle when the port is in sync and
the position equals ``port_cfg_t.cutoff``. The deadline strobe is asserted
in the same way at ``port_cfg_t.deadline``. Both strobes also run in frames
that the timer carries without a pulse.

The cutoff of frame k starts the solve that schedules frame k+1, and the
deadline of frame k publishes the list that governs frame k+1. The frame
being scheduled therefore has the superframe count n = c + 1 (modulo 2^16),
where c is the count in the cutoff cycle, and its grants carry the tag
``n mod 16``. During frame k+1 the burst supervisor checks the arriving
bursts against that list (section 15).

The timer needs the settings in the range
``1 <= cutoff < deadline <= FRAME_WORDS - 1``, and the commit checks of
section 6.5 keep them in a narrower one. The timer itself does not check
them. A setting outside the frame gives no strobe, and equal settings
give both strobes in one cycle. The settings come from the active bank,
which changes only at a frame start while the port is in sync (section
6.4), so the strobes of one frame always use one setting.

4.4 Port disabled or out of sync
--------------------------------

A port whose ``port_cfg_t.enable`` is low is disabled. Its timer holds the
position at 0, is out of sync, ignores pulses without counting them, clears
its miss count and holds its superframe count. When the port is enabled it
is out of sync until its first pulse.

A port that is disabled or out of sync has no frame start, cutoff or
deadline strobe. The other units react as listed below.

.. table:: Effect of a port without frame timing

   ====================  ==========================================================================
   Unit                  Behaviour
   ====================  ==========================================================================
   Solver                Queues no solve. A solve that is queued or running when the port leaves
                         sync is abandoned without write-back (section 8)
   Grant output          Publishes no list, not even a fallback list. A stream that has begun
                         finishes (section 11)
   Burst supervisor      Checks the start, end, loss and idle-energy events accepted before the
                         port leaves sync, and drops those accepted from then on uncounted until
                         the first governed frame (section 15.4)
   Ingress and monitor   Take reports, hints and usage events as usual. Nothing is frozen, because
                         no cutoff occurs
   Discovery             The discovery schedule and the ranging time-out hold, because they advance
                         on cutoffs and frame starts (section 13)
   ====================  ==========================================================================

The frame that starts when sync is acquired has no governing list. The
first governed frame is the one after it, whose list is published at the
first deadline after the acquisition. A passed commit of a port that is
disabled or out of sync cannot wait for a frame start, so section 6 swaps
that port's banks without one.

4.5 Status outputs
------------------

Each timer drives one ``frame_status_t`` to the other units, and a sync
error pulse (``o_sync_error``) and a sync loss pulse (``o_sync_loss``) to
the register unit. All of them are
registered outputs. Their meaning in each cycle is given in the following
table.

.. table:: Frame timer outputs

   ===============  ======  ==================================================================
   Field            Width   Meaning in the cycle
   ===============  ======  ==================================================================
   ``frame_start``  1       Word 0 of a frame. The position reads 0 and the count is new
   ``cutoff``       1       The position equals the cutoff setting, port in sync
   ``deadline``     1       The position equals the deadline setting, port in sync
   ``in_sync``      1       The port is enabled and in sync
   ``position``     16      Word position, one cycle behind the framer. 0 while disabled
   ``count``        16      Superframe count, changes only in a frame start cycle
   sync error       1       One counted sync error (section 4.2)
   sync loss        1       The port left sync in this cycle
   ===============  ======  ==================================================================

``in_sync`` falls in the cycle in which the frame start would have been
asserted at a loss, and in the cycle after ``enable`` falls. It rises with
the frame start of an acquisition. When sync is lost the sync loss pulse
and the sync error pulse of the fourth missed wrap are asserted in the same
cycle. The strobes are never asserted while ``in_sync`` is low.

4.6 Reset
---------

Reset clears the position, the superframe count and the miss count, and
leaves every port out of sync. The active bank is cleared by the
initialization sweep (section 17), so every port is disabled until its
first commit.

4.7 Host view
-------------

The host can read the following per-port items (section 5).

.. table:: Frame timing items seen by the host

   =====================  ======  ===============================================================
   Item                   Width   Meaning
   =====================  ======  ===============================================================
   In-sync status         1       ``in_sync`` of the port
   Superframe count       16      ``count`` of the port
   Sync error counter     16      Counted sync errors, saturating at 65,535
   Sync error interrupt   1       Set on every counted sync error
   Sync loss interrupt    1       Set when the port leaves sync
   =====================  ======  ===============================================================

5. Registers
============

The register unit (``gdb_regs``) is the APB4 slave of the block. It holds
the global registers, one register block per port, the shadow and active
banks of the configuration tables (section 6), the ONU live state and the
per-port event counters and interrupts. Reads of the state RAMs of other
units pass through it to the unit that owns the RAM.

5.1 Host port
-------------

The host port is a 32-bit APB4 slave with a 20-bit byte address. Every
transfer has its setup phase, as APB4 requires. A register access, a table
write and a live-state access end in the second cycle of the access phase,
so they have one wait state. A read of the SLA, ONU or window table has
two, because the table RAMs answer one cycle after their address. A read of
a live RAM window has at least two. The accesses of the following table
wait longer.

.. table:: Extra wait states

   ====================  ==========================================================================
   Case                  Access and release
   ====================  ==========================================================================
   Sweep                 Any access during the initialization sweep waits until the sweep ends
                         (section 17)
   Shadow read           A read of the SLA, ONU or window table of port p waits while p's
                         commit walk runs and from p's swap until p's background copy ends,
                         the time p waits for the copies of other ports included
                         (section 6.4)
   Shared read port      A read of the ONU or window table also waits in every cycle in which
                         a reader of higher priority takes the read port of its RAM
                         (section 6.11)
   Live write            A host write of the ONU live state of port p waits while ``i_solve_busy``
                         of p is high, which ends at p's deadline at the latest (section 8),
                         and while ``i_live_hold`` of p is high after p's list completion
                         (section 14.2)
   Live RAM read         A read of an occupancy, credit, estimate, supervisor or activity window
                         waits for the owning unit's answer or its time-out (section 5.6)
   ====================  ==========================================================================

A write takes effect at the end of the cycle before the one in which
``PREADY`` ends it, which is the first cycle of the access phase when the
write has no extra wait state. The other units see the new value, and a
read returns it, from the cycle in which ``PREADY`` is high. A read returns
the value of the cycle before the one in which ``PREADY`` ends it. Reads of
the live RAM windows and the activity window are the exception, and are
timed by the units that own them (section 5.6).

``PPROT`` is ignored, so every access is served whatever its protection
type. ``PSTRB`` is honoured byte by byte on register writes. A write with
no strobe set is a completed write that changes nothing. Table and
live-state words must be written whole.

A transfer ends with ``PSLVERR`` high, and then has no effect and reads 0,
in the cases of the following table. The one exception is a supervisor
counter read that ends with an uncorrectable read, which still clears the
counter word (section 15.5). Reads of write-only registers and of reserved
bits return 0 without an error, and writes to reserved bits are ignored.

.. table:: Error responses

   ====================  ==================================================  ====================
   Case                  Condition                                           Event counted
   ====================  ==================================================  ====================
   Unmapped              An address not in the map of section 5.2, also a    None
                         port number of ``NUM_PORTS`` or more and SLA
                         words 5 to 7
   Read-only             A write to a read-only register or window           None
   Commit busy           A write to a shadow register, profile or table      Refused write (2)
                         word of port p, or a commit request of p, while
                         p's commit status reads busy (section 6.4)
   Partial table write   A write of a table or live-state word with          None
                         ``PSTRB`` other than 4'hF
   Live out of range     A write of ONU live word 0 with an ``eqd`` above    None
                         the port's ``EQD_LIMIT`` (section 5.5)
   Ranging queue full    A ranging command write while the port's queue is   None
                         full (section 13.3)
   Live read time-out    A live RAM window read that is not answered in      Live read
                         time (section 5.6)                                  time-out (3) of the
                                                                             port, none for the
                                                                             activity window
   Uncorrectable read    A read of a table word or live RAM window word      None, counted as an
                         that uses a lane read as uncorrectable              error (section 18.9)
                         (section 18.6)
   Injection busy        A write to ``ECC_TARGET``, or to ``ECC_INJECT``     None
                         with bit 30 clear, while a command is pending
                         (section 18.8)
   Injection refused     A write of 1 to ``ECC_INJECT`` bit 31 that names    None
                         a RAM, word, lane or bit the build does not have,
                         two equal bits with bit 16 set, or a RAM held in
                         flops
   ====================  ==================================================  ====================

5.2 Address map
---------------

The 1 MiB address space holds a global block and one block per port, as
given in the following table. Port p's block starts at
``0x40000 + p * 0x10000``. Addresses that the table and sections 5.3 to
5.5 do not name are unmapped. The table gives the entry counts of the
default sizes, and entries at or above the build's ``ONUS_PER_PORT``,
``ALLOCS_PER_PORT``, ``WINDOWS_PER_PORT`` or ``PROFILES_PER_PORT`` are
unmapped.

.. table:: Address map

   ===================  ===================  ===========  ============================================
   Offset               Region               Access       Contents
   ===================  ===================  ===========  ============================================
   0x00000 to 0x000FF   Global registers     mixed        Section 5.3
   0x00100 to 0x00147   Activity window      RO           18 activity counters (section 14.5)
   Port + 0x0000        Port registers       mixed        Section 5.4, up to 0x00BF
   Port + 0x0100        Profiles             RW, shadow   4 words, one per profile
   Port + 0x0400        ONU table            RW, shadow   128 words, one per ONU
   Port + 0x0600        Window table         RW, shadow   64 entries of 2 words, at 8 bytes apart
   Port + 0x0800        ONU live state       RW, live     128 entries of 2 words (section 5.5)
   Port + 0x0C00        Supervisor window    RO, live     128 entries of 2 words (section 15.5)
   Port + 0x1000        Occupancy window     RO, live     512 entries of 2 words (section 7)
   Port + 0x2000        Credit window        RO, live     512 entries of 2 words (section 9)
   Port + 0x3000        Estimate window      RO, live     512 entries of 2 words (section 12)
   Port + 0x4000        SLA table            RW, shadow   512 entries of 5 words, at 32 bytes apart
   ===================  ===================  ===========  ============================================

Entry i of a window of two-word entries has word w at
``base + 8 * i + 4 * w``. SLA entry a has word w (0 to 4) at
``Port + 0x4000 + 32 * a + 4 * w``. The layouts of the table words are
given in section 6.1. Reads of a shadow table return the shadow bank,
which equals the active bank whenever the port's commit status is done.

5.3 Global registers
--------------------

The global registers are listed in the following table. Reset values are
taken at reset and again at no other time.

.. table:: Global registers

   =======  ====================  ======  ============  =========================================================
   Offset   Name                  Type    Reset         Fields
   =======  ====================  ======  ============  =========================================================
   0x000    ``BLOCK_ID``          RO      0x4744_4241   Block identifier ("GDBA")
   0x004    ``VERSION``           RO      0x0001_0001   [31:16] major, [15:0] minor
   0x008    ``SIZES0``            RO      parameters    [7:0] ``NUM_PORTS``, [15:8] ``PROFILES_PER_PORT``,
                                                        [23:16] ``WINDOWS_PER_PORT``
   0x00C    ``SIZES1``            RO      parameters    [15:0] ``ALLOCS_PER_PORT``, [31:16] ``ONUS_PER_PORT``
   0x010    ``SIZES2``            RO      parameters    [15:0] ``FRAME_WORDS``, [31:16] ``GRANTS_PER_LIST``
   0x014    ``STATUS``            RO      0             [0] ready (sweep ended), [11:8] commit busy of each
                                                        port, [19:16] interrupt pending of each port,
                                                        [20] global interrupt pending
   0x020    ``GLOBAL_IRQ``        W1C     0             [0] malformed hint (section 16), [1] corrected error,
                                                        [2] uncorrectable error (section 18.9)
   0x024    ``GLOBAL_IRQ_MASK``   RW      0x0000_0004   [2:0] enable of each ``GLOBAL_IRQ`` bit
   0x028    ``MALFORMED_HINTS``   RO, RC  0             [15:0] malformed hints counted (section 5.7)
   0x030    ``ACTIVITY_CLEAR``    WO      0             [0] write 1 to clear every activity counter
   0x040    ``SCRUB_INTERVAL``    RW      0x0001_28A1   [31:0] cycles from one scrub slot to the next, 0 for
                                                        none (section 18.7)
   0x044    ``ECC_CLEAR``         WO      0             [0] write 1 to clear every ``ECC_COUNT``,
                                                        ``SCRUB_WRITES`` and ``ECC_FIRST``
   0x048    ``ECC_FIRST``         RO      0             [11:0] word address, [13:12] lane, [22:16] RAM
                                                        instance, [31] valid (section 18.9)
   0x04C    ``SCRUB_WRITES``      RO      0             [15:0] scrub writes made, saturating
   0x050    ``ECC_TARGET``        RW      0             [11:0] word address, [13:12] lane, [22:16] RAM
                                                        instance (section 18.8)
   0x054    ``ECC_INJECT``        RW      0             [6:0] first bit, [14:8] second bit, [16] flip the
                                                        second bit too, [30] write 1 to cancel, reads 0,
                                                        [31] write 1 to start, reads 1 while the command
                                                        is pending
   0x060    ``ECC_COUNT[g]``      RO      0             [15:0] corrected, [31:16] uncorrectable, at
                                                        0x060 + 4g for g = 0 to 6 (section 18.9)
   =======  ====================  ======  ============  =========================================================

A write of 1 to ``ACTIVITY_CLEAR`` bit 0 clears all activity counters in
one cycle, so they always cover the same cycles. The reset value of
``SCRUB_INTERVAL`` is 75,937 cycles, and that of ``GLOBAL_IRQ_MASK``
enables the uncorrectable error interrupt alone. ``ECC_TARGET`` and bits
16:0 of ``ECC_INJECT`` read back as written, except that a write with bit
30 set stores nothing. A write with bits 31 and 30 both set is a cancel
and starts no command (section 18.8). The activity window
holds the counters in the order of the table of section 14.5, from the
cycles counter at 0x00100 to the supervisor group at 0x00144.

5.4 Port registers
------------------

Each port has the registers of the following table. Registers marked S are
shadowed: the host writes the shadow copy, reads return the shadow copy,
and the commit moves it to the active copy that the datapath uses
(section 6). Every shadow field is a field of ``port_cfg_t``, and the
active copy of the port is the ``o_port_cfg`` value seen by the other
units.

.. table:: Port registers

   =======  =====================  ======  =======  =========================================================
   Offset   Name                   Type    Reset    Fields
   =======  =====================  ======  =======  =========================================================
   0x000    ``PORT_ENABLE``        RW S    0        [0] ``enable``
   0x004    ``TIMING``             RW S    0        [15:0] ``cutoff``, [31:16] ``deadline``
   0x008    ``EQD_MAX``            RW S    0        [16:0] ``eqd_max``
   0x00C    ``GRANT_SIZES``        RW S    0        [15:0] ``min_grant``, [23:16] ``report_words``,
                                                    [31:24] ``mgmt_words``
   0x010    ``POLL``               RW S    0        [3:0] ``poll_log2``, [7:4] ``assured_poll_log2``,
                                                    [15:8] ``poll_slots``, [23:16] ``stale_frames``
   0x014    ``PROBE``              RW S    0        [15:0] ``probe_words``
   0x018    ``DISCOVERY``          RW S    0        [7:0] ``discovery_period``, [15:8] ``ranging_timeout``
   0x01C    ``SERIAL_WINDOW``      RW S    0        [15:0] ``serial_offset``, [31:16] ``serial_size``
   0x020    ``RANGING_WINDOW``     RW S    0        [15:0] ``ranging_offset``, [31:16] ``ranging_size``
   0x024    ``WAKE_THRESHOLD``     RW S    0        [23:0] ``wake_threshold``
   0x028    ``SUPERVISION``        RW S    0        [7:0] ``burst_tolerance``
   0x030    ``PLACED``             RO      0        [15:0] ``serial_start``, [31:16] ``ranging_start``,
                                                    active copy (section 6.3)
   0x034    ``EQD_LIMIT``          RO      0        [16:0] limit for live ``eqd`` writes (section 5.5)
   0x038    ``PORT_STATUS``        RO      0        [15:0] superframe count, [16] in sync, [17] solve
                                                    busy, [18] active bank
   0x03C    ``RANGING_RESULT``     RO      0        [16:0] delay, [23:17] ONU, [25:24] outcome: 0 none,
                                                    1 done, 2 out of range, 3 time-out (section 13.4)
   0x040    ``COMMIT``             WO      0        [0] write 1 to request a commit (section 6.4)
   0x044    ``COMMIT_STATUS``      RO      0        [1:0] state: 0 idle, 1 busy, 2 done, 3 rejected;
                                                    [3:2] step while busy: 0 queued, 1 walk, 2 swap
                                                    wait, 3 copy; [12:8] error code; [24:16] entry
   0x048    ``RANGING_COMMAND``    WO      0        [6:0] ONU to range (section 13.3)
   0x050    ``IRQ_STATUS``         W1C     0        [15:0] one bit per event (section 5.7)
   0x054    ``IRQ_MASK``           RW      0        [15:0] enable of each ``IRQ_STATUS`` bit
   0x080    ``EVENT_COUNT[e]``     RO, RC  0        [15:0] events counted, at 0x080 + 4e for e = 0 to 15
   =======  =====================  ======  =======  =========================================================

``PORT_STATUS`` shows the frame timer status of section 4.5 and the
``i_solve_busy`` input of the port. ``RANGING_RESULT`` shows the last
ranging outcome held by the discovery unit. The error code and entry of
``COMMIT_STATUS`` are valid while the state reads rejected and read 0
otherwise. A ``COMMIT`` write with bit 0 clear, or a ``RANGING_COMMAND``
write with no strobe on byte 0, does nothing.

Profiles are written at ``Port + 0x100 + 4 * k`` and are shadowed like the
S registers. The ``serial_start`` and ``ranging_start`` fields of
``port_cfg_t`` are written by the commit and shown in ``PLACED``. A commit
whose shadow ``enable`` is 0 runs no check and places no discovery window,
so ``PLACED`` reads 0 after it.

5.5 ONU live state
------------------

The live state of an ONU is outside the banks and takes effect at once. The
unit holds it in flops and gives it to the solver, placer, grant output,
power coordinator and discovery unit as ``onu_live_t``. Entry o of port p
is written and read as the two words of the following table.

.. table:: ONU live-state words

   =====  ======  ===============  ======  =======================================================
   Word   Bits    Field            Type    Meaning
   =====  ======  ===============  ======  =======================================================
   0      16:0    ``eqd``          RW      Equalization delay in words
   0      24      ``ranged``       RW      The ONU is ranged
   1      1:0     ``power``        RW      Power state (section 14.1)
   1      4       ``mgmt_req``     RW      Management slot requested
   1      8       wake request     WO      Write 1 to wake the ONU (section 14.2)
   1      12      ``awake``        RO      The ONU is awake
   =====  ======  ===============  ======  =======================================================

A write of word 1 writes ``power`` and ``mgmt_req`` and sets ``awake`` to
the wake request bit when the new power state is doze or sleep, and to 0
otherwise. Every live field resets to 0.

``EQD_LIMIT`` is the active ``eqd_max`` of the port. While the port's
commit status reads busy it is the smaller of the active and the shadow
``eqd_max``, so no delay written during a commit can exceed either. A host write of word
0 with an ``eqd`` above ``EQD_LIMIT`` is refused. The discovery unit checks
ranging results against the same limit, and the unit asserts that no
ranging write exceeds it.

Three writers meet on the live state: the host, the discovery unit with
ranging results (``eqd`` and ``ranged``) and the power coordinator with
``awake``. Host writes of port p are held from the cutoff of p until p's
list is complete or abandoned (``i_solve_busy`` high), ranging writes of p
from the cycle after the cutoff until then, and both while the power
coordinator clears the awake flags of p after the list completion
(``i_live_hold`` high, section 14.2). A held host write gets wait states
and the ranging write port of p is not ready. Host reads of the live state
are never held.

A host write takes effect as for any register (section 5.1), at the end
of the cycle before the one in which ``PREADY`` ends it. The discovery
unit offers a ranging result in the cycle after it accepts the result
from the burst-event stream (section 13.4), so the ranging write port is
also open in the cutoff cycle, which is the first cycle in which
``i_solve_busy`` of p is high after a cycle in which it was low: a result
accepted in the cycle before the cutoff is written in the cutoff cycle. No
reader of a solve reads the live state in its cutoff cycle (section 8.1),
so every host write and ranging result accepted before the cutoff is in
the value that the solve of that cutoff reads. The wakes of the reports
accepted before the cutoff are written before the solve starts (section
8.1), so the solve reads them too. The power coordinator's wake sweep that
starts at the cutoff reads ``awake`` only, which a ranging write does not
change (section 14.2).

The power coordinator's awake writes are never held. Its write port is
ready in every cycle after the initialization sweep, also while the
port's solve runs. The solver, the placer and the fallback still read one
value of an ONU's live state throughout a solve. A wake that a solve must
see comes from a report accepted before the cutoff, which is written
before the walk starts (section 7.5), and the clears of a solve are written
after its list completion (section 14.2).

Writes to different ONUs never interfere. When writes to one ONU meet in
one cycle they are applied in the order host, power coordinator, discovery
unit, so the discovery unit's fields win. The power coordinator's set of
``awake`` takes effect only while the power state is doze or sleep, after
any host write of the same cycle. A host write never meets an awake clear
of its port, because the clears are written while ``i_live_hold`` of the
port is high.

5.6 Live RAM windows
--------------------

The occupancy, credit, estimate and supervisor windows, and the activity
window, are answered by the unit that owns the state. The register unit
passes one read request at a time and holds it until the owner answers.
The owner serves the host at the lowest priority, in a cycle in which its
RAM is otherwise idle, so a host read never delays the datapath. An owner
answers within 8,000 cycles unless a report or usage-event stream delivers
a word in every cycle, which can hold a read until it times out. Without
such a stream, a solve of all four ports with its write-back holds the
state RAMs for about 7,100 cycles of a 38,880-cycle frame, which leaves a
margin.

A read that is not answered within 8,192 cycles of its request ends with
``PSLVERR`` and is counted as a live read time-out of its port. The
request is withdrawn in the same cycle, and an answer in that cycle still
completes the read. A read of the supervisor window clears the counters in
the word it returns, so each event is read exactly once. The word layouts
of the windows are given in the sections of their owners.

5.7 Events, counters and interrupts
-----------------------------------

Each port has 16 events. Every event has a 16-bit counter
(``EVENT_COUNT[e]``) and an interrupt status bit (``IRQ_STATUS`` bit e).
The events are listed in the following table.

.. table:: Port events

   ====  ========================  ==================  ============================================
   e     Event                     Source              Condition
   ====  ========================  ==================  ============================================
   0     Commit done               Register unit       The commit status becomes done
   1     Commit rejected           Register unit       The commit status becomes rejected
   2     Refused write             Register unit       A write refused while the commit is busy
   3     Live read time-out        Register unit       Section 5.6
   4     Sync error                Frame timer         Section 4.2
   5     Sync loss                 Frame timer         Section 4.5
   6     Ranging done              Discovery           Section 13.4
   7     Ranging failed            Discovery           Section 13.4
   8     Lost burst                Burst supervisor    Section 15.5
   9     Late burst                Burst supervisor    Section 15.5
   10    Rogue event               Burst supervisor    Section 15.5
   11    Malformed report          Report ingress      Section 16.1
   12    Burst-event error         Supervisor          Section 16.1
   13    Hint dropped              Report ingress      Section 7
   14    Fallback published        Grant output        Section 11
   15    Placer fault              Placer              Section 10
   ====  ========================  ==================  ============================================

The malformed input interrupt of section 16 is bit 11 for malformed
reports and bit 12 for burst-event errors. Each source gives at most one
pulse per event and cycle. The causes that belong to no port, the
malformed hint and the corrected and uncorrectable RAM errors of section
18.9, are bits of ``GLOBAL_IRQ`` and follow the same rules with
``GLOBAL_IRQ_MASK``.

A counter adds one for every pulse and saturates at 65,535. Counters are
read-to-clear: a read returns the count and clears it. When a read and a
pulse meet in one cycle, the read returns the count without that pulse and
the counter restarts at 1, so no event is lost or counted twice.

An interrupt status bit is set by every pulse of its event, whatever the
mask. A write of 1 clears it. When a pulse and a clear of the same bit meet
in one cycle, the bit stays set. ``o_irq`` is high in the cycle after one
or more bits are set in both a status register and its mask, and low in the
cycle after none are, so it rises two cycles after the pulse that sets an
unmasked bit.

5.8 Power coordinator interface
-------------------------------

The power coordinator (section 14) reads the ONU entries and live state of
its wake sweep from the register unit, holds live writes after a list
completion and puts the table RAMs to sleep. The ports of the register
unit that serve it are given in the following table. P is ``NUM_PORTS``.

.. table:: Ports toward the power coordinator

   ===========================  =====  ===============  ====================================================
   Port                         Dir    Width            Meaning
   ===========================  =====  ===============  ====================================================
   ``i_live_hold``              in     [P-1:0]          Hold host and ranging writes of the port's live
                                                        state (section 5.5)
   ``i_wake_write_valid``       in     [P-1:0]          Awake write of one ONU
   ``o_wake_write_ready``       out    [P-1:0]          High in every cycle after the initialization sweep
   ``i_wake_write_onu``         in     [P-1:0][6:0]     ONU of the write
   ``i_wake_write_awake``       in     [P-1:0]          1 wake (doze and sleep only), 0 clear
   ``i_power_read_valid``       in     1                Wake sweep read of one ONU
   ``o_power_read_ready``       out    1                Read taken. Low during the initialization sweep
                                                        and in a cycle in which the commit walk or
                                                        the background copy reads the ONU table
                                                        (section 6.11)
   ``i_power_read_port``        in     2                Port of the read
   ``i_power_read_onu``         in     7                ONU of the read
   ``o_power_read_entry``       out    ``onu_entry_t``  Active ONU entry, from the cycle after the read
   ``o_power_read_bad``         out    1                The entry reads as uncorrectable (section 18.6),
                                                        with the entry
   ``o_power_read_live``        out    ``onu_live_t``   Live state, from the cycle after the read
   ``o_commit_active``          out    1                A commit of some port is at step walk, swap wait or
                                                        copy
   ``o_shadow_access``          out    1                A host access to a shadow register, profile or
                                                        shadow table word is in its access phase
   ``i_active_tables_sleep``    in     1                Sleep of the active table banks
   ``i_shadow_tables_sleep``    in     1                Sleep of the shadow table banks
   ``o_scrub_interval``         out    32               ``SCRUB_INTERVAL`` as it reads (section 18.7)
   ``o_scrub_interval_write``   out    1                High in the cycle in which a host write of
                                                        ``SCRUB_INTERVAL`` takes effect
   ``i_scrub_slot``             in     1                ``o_scrub_slot``, high in the four cycles of each
                                                        scrub slot
   ===========================  =====  ===============  ====================================================

The register unit also meets the other owners of protected RAMs through
the ports of section 18.11.

The wake sweep reads the active bank in the shared ONU copy, which serves
the commit walk, the background copy and host reads as well, and has a
live read port of its own (section 6.11). It never waits for a solver,
placer or fallback read. A sweep read is not taken in a cycle in which the
commit walk or the background copy reads the ONU table, and the sweep
takes one cycle more for each such read. A walk reads the ONU table at
most ``ONUS_PER_PORT + ALLOCS_PER_PORT + WINDOWS_PER_PORT`` (704) times and
a copy 32 times. A read in the swap cycle of its port returns the old bank, like the
datapath reads (section 6.4). The live state returned is the one at the
start of the read cycle, without a write of that cycle.

``o_shadow_access`` is high in every cycle in which a host transfer is in
its access phase before ``o_pready``, after the initialization sweep, and
addresses an S register of section 5.4, a profile, or a word of the SLA,
ONU or window table. A transfer that the decoder answers with an error of
section 5.1 (unmapped, read-only or partial table write) does not count.
A shadow write refused while the commit is busy does count.

The SLA columns of a bank take the sleep input of the bank's group. The
active banks of all ports take ``i_active_tables_sleep`` and the shadow
banks take ``i_shadow_tables_sleep``, and a bank changes group at its swap.
The ONU, window and fallback RAMs hold both banks of their ports (section
6.11), so each of them sleeps only while both inputs are high. The register unit
accesses the table RAMs in the cases of the following table, and the
group's sleep input must be low in each of their cycles.
The unit asserts this for every case, and the RAM wrapper fails any access
to a sleeping RAM. The last column gives the condition of section 14.4
that keeps the group awake.

.. table:: Table RAM accesses

   ========================  ===============  ================================  ==============================
   Access                    Group            Cycles                            Awake through
   ========================  ===============  ================================  ==============================
   Initialization sweep      Active, shadow   Reset and the sweep (section 17)  The power coordinator's sweep
   Host shadow access        Shadow           ``o_shadow_access`` high          ``o_shadow_access``
   Commit walk               Shadow           Step walk                         ``o_commit_active``
   Phase table write         Active           Step walk (section 6.10)          ``o_commit_active``
   Background copy           Active, shadow   Step copy                         ``o_commit_active``
   SLA, ONU, window read     Active           The read cycle                    The reading unit's enable
   Fallback ONU read         Active           The read cycle                    The grant output's enable
   Phase table read          Active           The read cycle                    The solver's enable
   Wake sweep read           Active           The read cycle                    The power coordinator's sweep
   Scrub, repair, injection  Active, shadow   The four cycles of a slot         The power coordinator's slot
   ========================  ===============  ================================  ==============================

The phase table of section 6.10 holds both banks of every port in one
RAM, which takes ``i_active_tables_sleep``. The walk writes it only while
``o_commit_active`` is high, which keeps both table groups awake.

6. Tables and commit
====================

Each port has an active and a shadow bank of its configuration: the port
settings, four burst profiles, the ONU table, the window table and the SLA
table. The datapath reads only the active bank and the host writes only the
shadow bank. A commit checks the port's shadow bank as a whole and, if it
passes, makes it active at the port's next frame start. The SLA table of
each bank of each port is its own set of single-port RAMs, split into
32-bit columns. The ONU and window tables of all ports and both banks are
held in one-read one-write RAMs, one copy per reader, each addressed by
port, bank and index, so a bank swap changes one address bit of the port
(section 6.11). The settings and profiles of both banks are held in flops,
because every unit reads the active ones of all ports in every cycle.

6.1 Table entries
-----------------

Sizes and positions are in words. The SLA entry of an allocation has five
words, given in the following table. Word w is written at the address of
section 5.2.

.. table:: SLA entry

   =====  ======  =====================  ================================================================
   Word   Bits    Field                  Meaning
   =====  ======  =====================  ================================================================
   0      7:0     ``ce_circuits``        E1 circuits carried, 0 for none (section 6.2)
   0      15:8    ``ce_overhead``        Encapsulation overhead in bytes per packet
   0      22:16   ``onu``                ONU that owns the allocation
   0      29:28   ``tier``               Sharing tier: 0 none, 1 non-assured, 2 best-effort
   0      30      ``reporting``          The allocation sends occupancy reports
   0      31      ``enable``             The allocation exists
   1      19:0    ``assured_depth``      Assured bucket depth
   2      15:0    ``assured_rate``       Assured rate per frame, 0 for none
   2      31:16   ``peak_rate``          Peak rate per frame
   3      19:0    ``peak_depth``         Peak bucket depth
   3      31:24   ``weight``             Sharing weight, 1 to 255 when ``tier`` is not 0
   4      15:0    ``fixed_words``        Payload of a fixed window, or the payload that a
                                         latency-critical window must hold
   =====  ======  =====================  ================================================================

Bits 31:16 of word 4 hold the circuit-emulation size that the commit
computes (section 6.2). They read as 0 from the host, and the datapath sees
them in the ``ce_words`` field of ``sla_entry_t``. The walk writes them for
every allocation, as 0 unless the allocation owns an enabled fixed window
and its ``ce_circuits`` is above 0, so the walk of every commit rewrites
the whole size column of the shadow bank (section 18.6). The shadow bank
holds the values of the last walk even when that walk rejected the commit,
which changes nothing the host can read.

The ONU entry, the profile entry and the two words of a window entry are
given in the following table.

.. table:: ONU, profile and window entries

   ===============  ======  =================  ==========================================================
   Entry            Bits    Field              Meaning
   ===============  ======  =================  ==========================================================
   ONU              1:0     ``profile``        Burst profile of the ONU
   ONU              15:8    ``wake_phase``     Wake window phase (section 14.1)
   ONU              19:16   ``wake_log2``      Wake window period, log2 of frames, 0 to 8
   ONU              31      ``enable``         The ONU exists
   Profile          7:0     ``guard``          Guard time in words
   Profile          15:8    ``preamble``       Preamble in words
   Profile          23:16   ``delimiter``      Delimiter in words
   Window word 0    15:0    ``start``          First receive position, overhead included
   Window word 0    31:16   ``size``           Receive words, the owning ONU's overhead included
   Window word 1    8:0     ``alloc``          Allocation granted in the window
   Window word 1    15:9    ``onu``            ONU of that allocation
   Window word 1    22:16   ``phase``          Frame phase, below ``2^period_log2``
   Window word 1    26:24   ``period_log2``    Period, log2 of frames, 0 to 7
   Window word 1    30      ``kind``           0 fixed, 1 latency-critical
   Window word 1    31      ``enable``         The window exists
   ===============  ======  =================  ==========================================================

The overhead of an ONU is ``guard + preamble + delimiter`` of its profile.
A profile whose overhead is 0 is missing. ``H_max`` is the largest overhead
of the port's four profiles.

The port settings are the fields of ``port_cfg_t``. Their register
positions are given in section 5.4 and their ranges in section 6.5. The
settings used by the commit itself are listed in the following table.

.. table:: Settings used by the commit

   =======================  ======  ==============================================================
   Field                    Bits    Use
   =======================  ======  ==============================================================
   ``enable``               1       A commit with ``enable`` clear runs no check (section 6.4)
   ``cutoff``               16      Report cutoff position (section 4.3)
   ``deadline``             16      List deadline position (section 4.3)
   ``eqd_max``              17      Receive offset and the limit of every live delay
   ``min_grant``            16      Smallest grant piece
   ``report_words``         8       Poll size of a reporting allocation
   ``mgmt_words``           8       Management words of an ONU burst
   ``poll_slots``           8       Polls served in one frame at most
   ``probe_words``          16      Poll size of a non-reporting allocation
   ``discovery_period``     8       Frames between discovery frames, 0 for no discovery
   ``serial_offset``        16      Preferred start of the serial-number window
   ``serial_size``          16      Size of the serial-number window
   ``ranging_offset``       16      Preferred start of the ranging window
   ``ranging_size``         16      Size of the ranging window
   =======================  ======  ==============================================================

6.2 Circuit-emulation size
--------------------------

An allocation with ``ce_circuits`` n above 0 carries n emulated E1 circuits
as backhaul pseudowires. An E1 circuit carries one frame of 256 bits every
125 us ("Frame Structure Specification at 2048 kbit/s", section 4.0). A
window granted every P frames, with ``P = 2^period_log2``, therefore
carries 32 * P bytes per circuit, plus ``ce_overhead`` H bytes of
encapsulation per packet. The commit sizes the allocation's fixed grant as

``ce_words = n * ceil((32 * P + H) / 4) = n * (8 * P + ceil(H / 4))``

with P taken from the allocation's window. The value is held in the SLA
entry (section 6.1), so the datapath never multiplies. A value above
65,535 fails check 18, because no window can hold it.

6.3 Discovery window placement
------------------------------

When ``discovery_period`` is not 0, the commit places the two discovery
windows of the port in gaps of the window list, so they never overlap a
fixed or latency-critical window. The serial-number window is placed first,
at the smallest position p at or after ``serial_offset`` for which
positions p to ``p + serial_size - 1`` overlap no enabled window. This is
the first gap at or after the preferred offset that holds the window. The
ranging window is then placed the same way from ``ranging_offset``, with
the placed serial-number window counted as one more window. A window that
would end past ``FRAME_WORDS`` fails check 19. The results are the
``serial_start`` and ``ranging_start`` settings, which become active with
the rest of the bank. With ``discovery_period`` 0 both are 0.

Every enabled window counts, whatever its period and phase, so the
discovery windows keep their place in every frame.

6.4 Commit sequence
-------------------

A commit of port p runs the following steps. ``COMMIT_STATUS`` (section
5.4) shows the state and the step.

1. The host writes 1 to ``COMMIT`` bit 0. The status reads busy and
   queued from the next cycle, also when the walk starts in that cycle
   (step 2), and walk from the cycle after the walk's start.
2. The walk runs over p's shadow bank and makes the checks of section 6.5
   in the order of that table. One walk runs at a time, and each holds the
   walk slot for exactly ``COMMIT_SLOT`` (10,000) cycles, however long its
   checks take. A request that finds the slot free and no port queued
   starts its walk in the cycle after the request. Queued ports are served
   in port order, lowest first, in the cycle in which the slot is freed.
3. The outcome is shown when the slot ends. If a check failed, the status
   reads rejected with the error code and entry of the first failing
   check. Every table and register that the host reads is left as it was
   in both banks. The walk has still written the size words of the
   allocations whose entries it read (section 6.5) and, when it failed at
   a frame phase, the phase entries of the phases before that one
   (section 6.10). These words are in the shadow bank, no host access
   reaches them, and the next walk that passes writes them again.
4. If every check passes, the status reads swap wait. The banks swap in
   the first cycle from the end of the slot on in which ``i_solve_busy``
   of p is low and either the frame start strobe of p is high or p is not
   in sync (section 4.4).
5. From the cycle after that swap cycle the shadow bank is the active bank.
   ``o_bank_swap`` of p is high for that one cycle, and ``o_port_cfg``,
   ``o_profiles``, ``o_assured_allocs`` and every table read port of p
   give the new bank.
6. The status reads copy. The unit copies the new active tables into the
   new shadow bank and sends the configuration copy words of section 6.8.
7. When the copy ends, the status reads done.

A commit whose shadow ``enable`` is 0 runs no check, passes and places no
discovery window. A commit of a port that is disabled or out of sync swaps
when its slot ends.

The swap frame therefore follows from the request cycles alone. Let r be
the cycle before the one in which ``PREADY`` ends the ``COMMIT`` write.
The walk starts in cycle w = r + 1 when no walk holds the slot and no port
is queued, and otherwise in the cycle in which the slot is freed, each walk
holding it from its start cycle w through cycle w + 9,999. The outcome reads in
``COMMIT_STATUS`` from cycle w + 10,000, and a passed commit of an in-sync
port swaps at the first frame start strobe of p in cycle w + 10,000 or
later. The frame start strobe follows the accepted pulse on
``i_frame_sync[p]`` by one cycle (section 4.1). As an example, a request
in cycle r with the slot free swaps at the first frame start in cycle
r + 10,001 or later, and a request of a second port in the same cycle,
queued behind it, at the first frame start in cycle r + 20,001 or later.
The condition on ``i_solve_busy`` never delays the swap of an in-sync
port, because every solve completes its list or is abandoned by the
deadline (section 8.9).

The walk reads the 128 ONU entries, the 512 SLA entries and the 64 windows once each, then the
window list three times for the placement and once for each frame phase of
check 20. For every phase that passes checks 20 and 21 it writes the
phase entry of section 6.10 into the shadow bank's phase table, in the
cycle in which it makes the two checks, so the writes take no cycle of
their own. It ends within its slot of 10,000 cycles: at the default sizes
and with 128 frame phases it reads about 9,100 entries. The copy reads the
active SLA table in cycles in which the SLA read port does not read the
port, the ONU table in cycles in which the walk of another port does not
read it, and the window table in cycles in which the placer's window read
does not (section 6.11). Copies of different ports run one at a time (section 6.8), and
the timing of a copy is given there. The settings, the profiles, the
per-allocation enable and assured bits, the count A of section 6.7 and
the phase count of section 6.10 are moved in the swap cycle.

Requests that meet the commit are handled as given in the following table.

.. table:: Requests that meet a commit

   ==================================  ==================================================================
   Request                             Outcome
   ==================================  ==================================================================
   Commit request of p, p busy         Refused with PSLVERR and counted as a refused write (section 5.1)
   Shadow write of p, p busy           Refused with PSLVERR and counted, from the request cycle until
                                       the copy ends, so nothing unchecked can reach the active bank
   Shadow read of p                    Served, except during the walk and copy of p, when it waits
   Commit request of q while p walks   Queued. Its walk follows when p's slot ends
   Solve of p at the frame start       The swap waits for the next frame start with no solve running
   Datapath read in the swap cycle     Returns the old bank. Reads from the next cycle return the new one
   Wake sweep read of p                Served in its cycle from the active bank, like a datapath read
   Swaps of several ports in a cycle   The copies run one after another, in turn (section 6.8)
   Live delay write while p busy       Checked against the smaller of the active and the shadow
                                       ``eqd_max`` (section 5.5)
   Reset during a commit               The commit is lost and the banks are swept (section 17)
   ==================================  ==================================================================

Because the walk runs over the shadow bank only, a commit during a solve
has no effect on that solve. The solve that follows the swap is the first
to use the new bank.

The walk, the swap wait and the copy keep ``o_commit_active`` high, which
holds both table groups awake (section 5.8). A commit that waits in the
queue accesses no table and does not raise it.

6.5 Commit checks
-----------------

The walk makes the checks of the following table, in the order of its
rows. Settings checks give entry 0, except check 6, which gives the lowest
ONU that fails it. ONU, SLA and window checks are made entry by entry, in
index order, for enabled entries only, and give the index. Where several
checks fail on one entry the first row wins. The discovery check gives
entry 0 for the serial-number window and 1 for the ranging window. The
capacity checks give the frame phase.

.. table:: Commit checks and error codes

   ====  ==================  ==============================================================================
   Code  Check               Fails when
   ====  ==================  ==============================================================================
   1     Cutoff              ``cutoff < 4,000``, or ``deadline < cutoff + 6,000``
   2     Deadline            ``deadline > FRAME_WORDS - GRANTS_PER_LIST`` (38,624)
   3     Poll periods        ``assured_poll_log2 > poll_log2``
   4     Minimum grant       ``min_grant`` is 0
   5     Discovery sizes     ``discovery_period`` is not 0 and ``serial_size`` or ``ranging_size`` is 0
   6     Live delay          A ranged ONU of the port, enabled or not, has a live ``eqd`` above ``eqd_max``
   22    ONU unreadable      The ONU entry reads as uncorrectable (section 18.6)
   7     ONU profile         The ONU's profile is ``PROFILES_PER_PORT`` or above, or missing
   8     ONU wake            ``wake_log2 > 8``, or ``wake_phase >= 2^wake_log2``
   23    SLA unreadable      A word of the SLA entry reads as uncorrectable
   9     Allocation ONU      The allocation's ``onu`` is ``ONUS_PER_PORT`` or above, or its ONU is disabled
   10    Allocation tier     ``tier`` is 3, or ``tier`` is not 0 and ``weight`` is 0
   24    Window unreadable   A word of the window entry reads as uncorrectable
   11    Window allocation   The window's ``alloc`` is ``ALLOCS_PER_PORT`` or above, or disabled
   12    Window ONU          The window's ``onu`` is not the ``onu`` of its allocation
   13    Window shared       An earlier enabled window names the same allocation
   14    Window phase        ``phase >= 2^period_log2``
   15    Window order        ``start`` is below the previous enabled window's ``start``
   16    Window overlap      ``start`` is below the previous enabled window's ``start + size``
   17    Window frame        ``start + size > FRAME_WORDS``
   18    Window size         ``size`` is below the ONU's overhead plus the payload
   19    Discovery place     A discovery window finds no gap before the frame end (section 6.3)
   20    Guarantee           ``G > F(n)`` for frame phase n (section 6.6)
   21    Slots               ``E(n) > GRANTS_PER_LIST`` for frame phase n (section 6.7)
   ====  ==================  ==============================================================================

Checks 22 to 24 are made for every entry that the walk reads, enabled or
not, because an entry that cannot be read cannot be known to be disabled.
The walk also makes check 24 at each later read of a window, for the
placement and for each frame phase, and rejects the commit at the first
such read that fails, with the window as entry.

The walk reads the ONU entry of each enabled allocation again in the SLA
step, and the SLA entry and ONU entry of each enabled window's allocation
in the window step. A lane that reads as uncorrectable there rejects the
commit with code 22 and the ONU, or code 23 and the allocation, as entry.
On one allocation code 23 comes before 22. On one window the window's own
words are judged first, so code 24 comes before 23 and 23 before 22, and
all three come before checks 11 to 18, because the allocation and its ONU
are known only from readable window words.

The walk reads one entry per cycle and judges it one cycle after its read
in the ONU step, two in the SLA step and four in the window step. It issues
no read after the cycle in which a check fails, so a rejected walk has also
read the one, two or four entries after the failing one, with the ONU and
SLA reads that go with them. Each of these reads counts the lanes that it
uses (section 18.9), and one that finds a lane of the shared ONU copy or
window copy 1 uncorrectable requests a repair (section 18.7). Check 23 covers the five
SLA words that the walk reads. The size column is written by the walk and
not read by it. The walk writes the size word of allocation a as 0 in the
cycle after it reads a's entry, and writes ``ce_words`` over it when it
reaches a's fixed window, so a walk that runs to its end writes every size
word of the bank.

The payload of check 18 is ``ce_words`` for a fixed window whose
allocation has ``ce_circuits`` above 0, and ``fixed_words`` otherwise. A
window's ``onu`` field names the ONU of its allocation (check 12), which
check 9 has already found enabled with an existing profile, so the
datapath takes the overhead from it without an SLA read.

The cutoff rule leaves 6,000 cycles between the cutoff and the deadline,
the solve budget of four queued solves (section 8.11). It also places the
cutoff at least 4,000 cycles after the frame start, so that every wait
that a frame start brings ends before the cutoff. A port whose banks swap
at a frame start s ends its copy by cycle s + 2,646, which is the 2,057
cycles of four copies in turn and the 589 cycles by which a commit walk of
another port can hold their ONU words (section 6.8). Reads of an SLA table
by the credit engine add one cycle each. They come from the solves of the
table's port, which start at its cutoff, and from the walk of a solve
abandoned in Gather at its deadline, which runs to its end (section 8.9)
and, because the deadline rule leaves 256 cycles before the frame end,
reads at most 258 entries after its port's next frame start. The held FIFO
words and the poll sweep of the swap frame then take at most 561 cycles
more (sections 7.7 and 7.12), and the first walk entry leaves 3 cycles
after its start (section 7.8). This gives 3,210 cycles, and 3,984 with
three abandoned walks among the copies that the port waits for, so the
walk of a port never waits for a copy or a sweep of its own port unless
four ports missed their deadlines in Gather in one frame. A port at the
head of the solve queue then holds the ports behind it only for the words
of its FIFO (section 8.1). The list rebuild of section 18.4 starts during
a solve of its port and ends within 529 cycles, so it also ends before the
port's next cutoff. Check 1 takes the same 4,000 and 6,000 at every size
of section 2.1, so a build whose frame is shorter than 10,256 words
accepts no enabled port.

The deadline rule leaves 256 cycles after the deadline for the stream of
a full list. A list of e entries has been offered within e + 8 cycles
after the deadline (section 11.2), so with the latest deadline its last
entries can be offered in the first 8 cycles of the next frame. Together
the two rules give ``4,000 <= cutoff < deadline <= FRAME_WORDS - 256``,
within the range that section 4.3 requires.

``eqd_max`` has no range check of its own. A start field of 18 bits holds
``r + eqd_max - eqd`` for every receive position r below ``FRAME_WORDS``
and every 17-bit ``eqd_max``. Check 6 keeps every live delay within it.

6.6 Free capacity and guarantees
--------------------------------

The free capacity of frame n of a port is

``F(n) = FRAME_WORDS - R(n) - D(n) - S(n) * (H_max + mgmt_words + min_grant - 1)``

where:

- ``R(n)`` is the sum of ``size`` over the enabled windows reserved in
  frame n. A window is reserved in frame n when
  ``(n mod 2^period_log2) == phase``.
- ``D(n)`` is the sum of the sizes of the discovery windows open in
  frame n.
- ``S(n)`` is the number of split points in frame n. A split point is a run
  of reserved windows, or an open discovery window. A run is a largest set
  of windows reserved in frame n that follow one another in the window list
  with each starting exactly where the one before it ends.

The last term is the split reserve. A burst split at a split point can
lose one overhead, the management words of a first burst that is moved
past the split point, and up to one minimum grant less one word. The solver
uses the same formula with the discovery windows that are open in the
frame it schedules (section 8).

The guaranteed load G of a port is the sum of three terms:

- ``assured_rate`` over every enabled allocation,
- ``overhead + mgmt_words`` over every enabled ONU that has an enabled
  allocation with ``assured_rate`` above 0,
- ``poll_slots * (max(report_words, probe_words) + H_max + mgmt_words)``,
  the largest poll load of a frame.

Check 20 compares G with ``F(n)`` for each frame phase n from 0 to
``2^L - 1``, where L is the largest ``period_log2`` of the enabled windows,
with both discovery windows open when ``discovery_period`` is not 0. The
reservations repeat every ``2^L`` frames, so this covers every frame.
Sums are exact, with no saturation.

6.7 Slot rule
-------------

A list has ``GRANTS_PER_LIST`` (256) entries. In frame phase n a port needs
at most

``E(n) = W + S(n) + Dg + A + poll_slots``

entries, where W is the number of enabled windows (each has an entry in
every frame, placeholders included), ``S(n)`` is the split point count of
section 6.6, Dg is 2 when ``discovery_period`` is not 0 and 0 otherwise,
and A is the number of enabled allocations with ``assured_rate`` above 0.
Check 21 compares ``E(n)`` with 256 for the same phases as check 20, with
the discovery windows open. An open discovery window therefore counts once
as a split point and once as a grant.

The walk keeps the count A of a passed commit, and the swap makes it the
port's ``o_assured_allocs``, the A that the solver uses (section 8.3.1).
A commit whose shadow ``enable`` is 0 makes no count, so a disabled port
gives A = 0.

6.8 Configuration copy
----------------------

The report ingress and the traffic monitor keep some fields of the active
SLA and window tables in their own flops and RAMs (sections 7.12 and
12.1). After every bank swap of a port the register unit sends them the
new bank on two streams, one word per cycle each. The streams have no
ready, so a receiver takes every word in the cycle in which it is valid.
The words are taken from the background copy of section 6.4 as it reads
the new active bank:

- the SLA stream carries one word for every SLA entry of the port, in
  allocation order from 0 to 511. A disabled entry is sent too, with
  ``enable`` 0, so a receiver also learns of an allocation that the commit
  disabled. An entry whose word 0 reads as uncorrectable is sent with
  ``enable``, ``onu`` and ``reporting`` at 0, so that no receiver takes a
  field of a bad word (section 18.6).
- the latency-critical stream carries one word for every enabled window of
  kind latency-critical, in window order. A window that reads as
  uncorrectable in either of its two lanes sends no word, because its
  ``enable``, ``kind`` and ``alloc`` cannot be trusted (section 18.6).

The outputs of the register unit that carry the streams and the count A
are given in the following table. P is ``NUM_PORTS``.

.. table:: Configuration copy outputs

   ==========================  ================  ===============================================
   Output                      Width             Meaning
   ==========================  ================  ===============================================
   ``o_sla_copy_valid``        1                 One SLA entry of the new active bank
   ``o_sla_copy_port``         2                 Its port
   ``o_sla_copy_alloc``        9                 Its allocation
   ``o_sla_copy_enable``       1                 ``enable``
   ``o_sla_copy_onu``          7                 ``onu``
   ``o_sla_copy_reporting``    1                 ``reporting``
   ``o_lc_copy_valid``         1                 One enabled latency-critical window
   ``o_lc_copy_port``          2                 Its port
   ``o_lc_copy_alloc``         9                 The window's ``alloc``
   ``o_assured_allocs``        [P-1:0][9:0]      A of the active bank (section 6.7)
   ==========================  ================  ===============================================

Let s be the swap cycle of a port whose copy starts at once. SLA entry a
is then on the SLA stream in cycle ``s + 4 + a``, and window w, if it sends
a word, is on the latency-critical stream in cycle ``s + 4 + w``. The last
word leaves in cycle ``s + 515``, and the commit status reads done from
cycle ``s + 516``. Each datapath read of the port's SLA table during the
copy delays the SLA words that follow by one cycle. Each placer read of the
window table and each host write of a window word of another port delays
the window words that follow in the same way (section 6.11). The copy
also writes the 32 ONU words of the port, which it reads in cycles that
the commit walk of another port and host writes leave free (section 6.11).
A copy ends with its last write of an SLA, window or ONU word, which is SLA
entry 511 unless these reads and writes have delayed the ONU
words past it, and the status reads done from the cycle after. Every word of a swap
comes after the port's ``o_bank_swap`` pulse, so a receiver can clear the
latency-critical bits of the port at the pulse.

The copies of the ports share the two streams, so they run one at a time,
each port's words together. A port whose swap finds another copy running
waits, and the status reads copy meanwhile. When a copy ends, the waiting
ports start in turn, beginning with the port after the one that copied
last (after reset, port 0 comes first). The first words of a copy leave 3
cycles after the last write of the copy before it. When all four ports swap
in cycle s, SLA entry a of the k-th port in turn (k from 0 to 3) is sent in
cycle ``s + 4 + 514 * k + a``. A port waits for at most one copy of each
other port, so its streams end at most 2,057 cycles after its swap cycle,
plus one cycle for each datapath read that delays one of these copies, and
plus the cycles by which the ONU words of one of these copies outlast its
SLA words. The window words never pass SLA entry 511, because the 64
windows of a port, 256 placer reads in a frame and one host write in every
three cycles (section 5.1) fit in the 512 cycles of the SLA words. The ONU
words can pass it only while the commit walk of another port reads the
shared ONU copy, which it does for at most 704 cycles from the start of its
10,000-cycle slot. With host writes in one cycle of three as well, the
32 ONU reads of a copy end within 1,104 cycles of its start, at most 589
cycles after its SLA words, and only the copies that meet one walk are
delayed, by 589 cycles in all. Check 1 of section 6.5 places every port's
cutoff after the end of its copy.

No copy is sent after the initialization sweep. The sweep leaves every
entry of both banks disabled, which is what the receivers hold after their
own reset, and ``o_assured_allocs`` reads 0. A reset during a copy ends the
streams, and the receivers are reset with the register unit.

6.9 Active table reads
----------------------

The datapath reads the active bank through the read ports of the following
table. A shared read port (count 1) takes one read per cycle, with a port
number. A per-port read port exists once for each port. P is
``NUM_PORTS``, the latency is given in cycles, and the RAMs are those of
sections 6.10 and 6.11.

.. table:: Active table read ports

   =========================  =======  ==================  ======================  ========
   Read port                  Count    Reader              RAM read                Latency
   =========================  =======  ==================  ======================  ========
   ``i_sla_read_*``           1        Credit engine       SLA columns of the      2
                                                           port's active bank
   ``i_onu_read_*[0]``        1        Solver              ONU copy 0              1
   ``i_onu_read_*[1]``        1        Placer              ONU copy 1              1
   ``i_fallback_read_*[p]``   P        Grant output        Fallback copy of the    1
                                                           port
   ``i_power_read_*``         1        Wake sweep          Shared ONU copy         1
   ``i_window_read_*``        1        Placer              Window copy 0           1
   ``i_phase_read_*``         1        Solver              Phase table             1
   =========================  =======  ==================  ======================  ========

The per-port read ports have the signals of the following table. The
shared ports have the same signals with a port number, and the SLA port
returns a whole ``sla_entry_t``. The phase read port is given in section
6.10.

.. table:: Per-port read signals

   ===========================  =====  ============================  ===========================================
   Port                         Dir    Width                         Meaning
   ===========================  =====  ============================  ===========================================
   ``i_fallback_read_valid``    in     [P-1:0]                       ONU read of the port's fallback
   ``i_fallback_read_onu``      in     [P-1:0][6:0]                  ONU of the read
   ``o_fallback_read_entry``    out    [P-1:0] ``onu_entry_t``       Entry of the read
   ``o_fallback_read_bad``      out    [P-1:0]                       The entry reads as uncorrectable, with the
                                                                     entry (section 18.6)
   ===========================  =====  ============================  ===========================================

The data of a read is valid after the latency of its port and is held
until the next read of the same RAM. A read in the swap cycle of its port
returns the old bank (section 6.4). Every reader takes its data at the fixed latency and none of them
waits, except the wake sweep, which waits for its ready (section 5.8).
Every read port also returns an uncorrectable flag with the same latency,
``o_sla_read_bad``, ``o_onu_read_bad``, ``o_fallback_read_bad``,
``o_power_read_bad``, ``o_window_read_bad`` and ``o_phase_read_bad``. It is
set when a lane that the read returns is uncorrectable, for the SLA port a
lane of columns 0 to 4 only (section 18.1). The reader then acts as
section 18.6 gives, and the data are not used.

6.10 Phase table
----------------

The phase table keeps, for each bank of each port, the part of the free
capacity and of the list entries that the reserved windows take in each
frame phase. The solver reads one entry at every cutoff (section 8.3.1),
so no solve has to read the window table. The entry of phase n holds the
two values of the following table, with ``R(n)``, ``S(n)`` and W as in
sections 6.6 and 6.7, where ``S(n)`` counts the runs of reserved windows
only.

.. table:: Phase entry

   ===============  ======  ========================================================================
   Value            Bits    Formula
   ===============  ======  ========================================================================
   ``F0``           16      ``FRAME_WORDS - R(n) - S(n) * (H_max + mgmt_words + min_grant - 1)``
   ``WS``           8       ``W + S(n)``
   ===============  ======  ========================================================================

The walk of a commit computes both values for every phase n from 0 to
``2^L - 1`` of check 20 and writes them when the phase passes checks 20 and
21 (section 6.4). Because G is at least 0 and ``F(n)`` is at most ``F0``,
a phase that passes check 20 has ``0 <= F0 <= FRAME_WORDS``, so ``F0``
fits 16 bits. ``WS`` is at most 128. A walk that stops at a failing check
leaves entries of the shadow bank that no swap makes active.

Each bank also has a phase count L, the largest ``period_log2`` of its
enabled windows, and a filled flag. A passing walk sets the flag when it
ran check 20, which every commit with ``enable`` set does, and the swap
moves L and the flag with the bank. The entry of phase n of the active
bank is entry ``n mod 2^L``, since the reservations repeat every ``2^L``
frames. A bank whose flag is clear reads ``F0 = FRAME_WORDS`` and
``WS = 0``. Reset and the initialization sweep clear the flag and L of
both banks of every port, which matches their empty window tables.

The table is one RAM of ``NUM_PORTS * 2 * 128`` entries, addressed by port,
bank and phase. Walk writes go to the shadow bank of the walked port and
solver reads to the active bank of the read port, so a commit that walks
during a solve never touches the entries that the solve reads. The read
port is given in the following table. A read in the swap cycle of its
port returns the old bank, like the other datapath reads.

.. table:: Phase read port

   ==========================  =====  ======  ==============================================
   Port                        Dir    Width   Meaning
   ==========================  =====  ======  ==============================================
   ``i_phase_read_valid``      in     1       Phase entry read
   ``i_phase_read_port``       in     2       Port of the read
   ``i_phase_read_frame``      in     7       Frame phase, ``n mod 128``
   ``o_phase_read_free``       out    16      ``F0`` of phase ``n mod 2^L``, the cycle after
   ``o_phase_read_slots``      out    8       ``WS`` of the same entry
   ``o_phase_read_bad``        out    1       The entry reads as uncorrectable, with the entry
   ==========================  =====  ======  ==============================================

6.11 Table RAMs
---------------

The ONU and window tables are held in the RAMs of the following table.
Each is a one-read one-write RAM and holds both banks of all four ports,
except the fallback copies, which hold those of one port. The read port
serves the readers in the order given, the first first, and a reader that
cannot wait has a copy of its own. Every copy of a table takes every write
of that table, for its ports, in the same cycle.

.. table:: ONU and window RAMs

   ==============  ===========  ======================================  ======================================
   RAM             Words x      Readers, in priority order              Storage
                   bits
   ==============  ===========  ======================================  ======================================
   ONU copy 0      256 x 64     Solver                                  4 x ``fakeregfile_128x64``
   ONU copy 1      256 x 64     Placer                                  4 x ``fakeregfile_128x64``
   Shared ONU      256 x 64     Commit walk, background copy, wake      4 x ``fakeregfile_128x64``
                                sweep, host
   Fallback copy   64 x 64      Fallback of the port                    2 x ``fakeregfile_64x64`` per port
   Window copy 0   512 x 64     Placer, background copy, host           8 x ``fakeregfile_128x64``
   Window copy 1   512 x 64     Commit walk                             8 x ``fakeregfile_128x64``
   ==============  ===========  ======================================  ======================================

An ONU word holds the entries of four ONUs of one port and bank. Its
address is ``{port, bank, onu[6:2]}``, and the entry of ONU o is in bits
``16 * o[1:0] + 15`` down to ``16 * o[1:0]``. A stored entry holds the
fields of the ONU entry (section 6.1) as
``{enable, wake_log2, wake_phase, profile}`` in bits 14:0, and bit 15 is 0.
The bits given here are data bits. Each ONU entry and each host word of a
window is one codeword lane with check bits of its own (section 18.2), so
the stored words are 88 and 78 bits wide.
A window word holds one window entry as ``window_entry_t``, with host word
0 in bits 31:0 and host word 1 in bits 63:32, at address
``{port, bank, window}``. A fallback copy holds the ONU table of one port
at address ``{bank, onu[6:2]}``. Writes of one entry or host word use the
write mask of the RAM, so the other bits of the word keep their value.

The fallbacks of the four ports stream at one list entry per cycle in the
same cycles, and each must end within the 256 cycles that the deadline rule
leaves before the frame end (section 6.5). One shared read port would need
up to 1,024 cycles for four full lists, so each port has a fallback copy of
its own. A fallback copy is 4,096 bits, at which the RAM wrapper would use
flops, but it is placed in a register file, which is much smaller.

Each port has one bank bit, which is 0 after reset and changes in the swap
cycle. A datapath read addresses the active bank with the bank bit of the
read cycle, so a read in the swap cycle returns the old bank. Host reads,
host writes, the walk and the writes of the background copy address the
shadow bank.

The write port of a table serves, in this order:

1. the initialization sweep, which writes 0 to every word of every copy
   (both banks of all ports) in its first 128 (ONU and window copies) or 64
   (fallback) cycles (section 17.2). Host accesses wait until the sweep
   ends (section 5.1), so no host write meets it,
2. a host write of an ONU entry or a window word of port p, which is
   refused while p's commit is busy (section 6.4),
3. a write of the background copy,
4. a scrub, repair or injection write, which is dropped when one of the
   writes above takes the port (section 18.7).

The background copy reads a whole word of the new active bank, four ONU
entries or one window, and writes it whole to the same address in the new
shadow bank of every copy in the next cycle. It writes the corrected data
of each lane, encoded again, and the stored bits of a lane that reads as
uncorrectable, unchanged, so that the shadow bank keeps the error, and
requests a repair of the word it read (sections 18.6 and 18.7). It reads
the shared ONU copy
in the cycles in which the commit walk of another port does not, so the
ONU table of a port copies in 32 reads and waits for at most 704 walk
reads. It reads window copy 0 in the cycles in which the placer does not.
The placer reads each window of a port at most once per placement, so
placer reads delay a window copy by at most 256 cycles per frame. A copy
word whose write meets a host write is held for one cycle and written in
the next, and the copy of that table makes no read in the cycle of the
meeting. The latency-critical words of section 6.8 are sent in the cycle
in which their window word is written. The fallback copy of a port takes
the ONU writes of that port.

A host read of the ONU table uses the shared ONU copy in a cycle in which
no walk, copy or wake sweep read takes it. The walk takes each ONU entry in
the cycle after its read, so the other readers of the shared copy do not
disturb it. A host read of the window table uses window copy 0 in a cycle
in which neither the placer nor the background copy reads it.

No word is read and written in the same cycle. Datapath reads address the
active bank and every write but the sweep's addresses a shadow bank. The
walk of p never runs during the copy of p, host writes of p are refused
while p is busy, and host reads of p wait while p's walk or copy runs.

Every RAM registers its write port, so a write reaches the macros in the
cycle after the write port serves it, in every copy alike, and a write
taken while the RAM is awake completes whatever its sleep input is then.
No word is read in that later cycle either, except by a reader that meets
a scrub, repair or injection write of its word there. The RAM then drops
that write in that cycle, and the read returns the word as stored before
(section 18.7). A host read waits for one
cycle when its word was written in the cycle before, which can happen only
after the last word of the initialization sweep or of a copy. The walk,
the copy and the datapath never read a word in the cycle after its write.

A reset during a copy ends it, and the initialization sweep that follows
clears both banks of every port. The held copy word and the bank bits are
reset.

The SLA table stays one set of single-port RAMs per port and bank, as five
32-bit columns of 512 words and the circuit-emulation size column. Each
column word is one codeword lane, so a column is 39 bits wide (22 for the
size column) and takes five ``fakeram_512x8`` macros (three for the size
column). The background copy of the SLA table treats an uncorrectable
column word as the table copy does. Its
datapath reader is the credit engine, which cannot wait, and the commit
walk reads the shadow bank of a port in the same cycles, which cannot wait
either. One merged RAM of either kind cannot serve both reads, and two
merged copies in register files would take 256 macros against the 224
single-port ones, with the check bits of section 18.

The following state stays in flops, because it is read by many units in
every cycle: the settings and profiles of both banks, the per-allocation
enable and assured bits, and the ONU live state, which has seven read
ports (solver, placer, the four fallbacks and the wake sweep) besides its
writers.

7. Reports, hints and active lists
==================================

The report ingress (``gdb_report_ingress``) keeps, for every allocation, the
demand that the solver sees. Each port has its own ingress FIFO, occupancy
RAMs and two-level active list, so the four report streams are independent.
Reports and traffic-monitor activations enter the port's FIFO and are
applied one per cycle: a report writes the allocation's occupancy entry and
links the allocation if it has demand. At each frame start the port's poll
sweep links the enabled allocations that are due for a poll. At the cutoff
the solver walks the linked allocations (section 8.2), and after the list
is complete it writes the granted words back. One hint store, shared by the
ports, holds the latency-critical demand announced by the radio unit.

The sizes of this section are given in the following table.

.. table:: Ingress sizes

   ========================  =======  ==================================================
   Name                      Value    Meaning
   ========================  =======  ==================================================
   ``INGRESS_FIFO_DEPTH``    16       Words held per port (reports and activations)
   ``DECISION_LATENCY``      5        Cycles from a walk entry to its decision
   ========================  =======  ==================================================

7.1 Report stream
-----------------

Each port has a report stream of ``report_t`` words with the handshake of
section 3.2. One word can be accepted per port and cycle. The word's fields
are used as given in the following table.

.. table:: Report fields

   ==============  ===================================================================
   Field           Use
   ==============  ===================================================================
   ``alloc``       Allocation index within the port
   reserved        Must be zero (section 16.1)
   ``rx_tag``      Frame tag of the grant whose burst carried the report (section 7.3)
   ``occupancy``   Words left in the ONU's buffer after that burst
   ==============  ===================================================================

Every accepted word enters the port's ingress FIFO, which holds
``INGRESS_FIFO_DEPTH`` words. ``o_report_ready[p]`` is high while the FIFO
has room and falls when it is full. It is a registered output and never
depends on ``i_report_valid``. The FIFO is emptied at one word per cycle,
except while its poll sweep runs (section 7.7), from the port's bank swap
pulse until its SLA copy ends (section 7.12) and while a rebuild of its
lists runs (section 18.4). A word accepted in the port's cutoff cycle or
later waits in the FIFO until the freeze ends (section 7.5).
At full report load the ready therefore falls only in those times.

The traffic monitor's activations (section 12.4) enter the same FIFO. When
a report and an activation of one port arrive in the same cycle, the report
is taken and the activation waits.

A word is checked when it leaves the FIFO, in the order of the following
table. The first row that applies decides.

.. table:: Report checks

   =====================================  =================================  ==================================
   Condition                              Action                             Count
   =====================================  =================================  ==================================
   Reserved bits 11:9 not zero            Dropped                            Malformed reports (section 16.1)
   ``alloc >= ALLOCS_PER_PORT``           Dropped                            Malformed reports (section 16.1)
   Allocation disabled                    Dropped                            None
   Otherwise                              Written (section 7.3)              None
   =====================================  =================================  ==================================

7.2 Occupancy entry
-------------------

Each allocation has the state of the following table. The demand and its
stamp are held in one RAM, the in-flight grant in a second RAM, and the
per-allocation bits in flops. Reset clears the flops and the initialization
sweep clears the RAMs.

.. table:: Allocation state in the ingress

   ================  =====  ============  ================================================================
   Item              Bits   Held in       Meaning
   ================  =====  ============  ================================================================
   demand            24     Demand RAM    Outstanding demand: occupancy not yet covered by an issued grant
   stamp             16     Demand RAM    Superframe count of the port when the last report was accepted
   in-flight words   16     Flight RAM    Last grant written back for the allocation
   in-flight tag     4      Flight RAM    Frame tag of the frame that grant governs
   linked            1      Flops         The allocation is in its ONU's list
   poll              1      Flops         Poll mark (section 7.7)
   ================  =====  ============  ================================================================

7.3 Writing a report
--------------------

Let f be the report's ``rx_tag``, R its occupancy, and G and g the
allocation's in-flight words and tag. The report was sent before the
in-flight grant was used exactly when f is earlier than g, that is when
``d = (g - f) mod 16`` lies in 1 to 7. A report that leaves the FIFO in
cycle t is checked in cycle t and written in cycle t + 1, which is also the
cycle of its wake request (section 14.2). It is written as given in the
following table, whether or not it was held over a freeze.

.. table:: Report write

   ===============  ==================================  =============================================
   Case             demand                              in-flight words
   ===============  ==================================  =============================================
   d in 1 to 7      ``max(R - G, 0)``                   Unchanged
   d = 0 or 8-15    R                                   0, because the grant has been used
   ===============  ==================================  =============================================

In both cases the stamp is set to the superframe count that the port's
frame timer showed in the cycle the report was accepted, and the in-flight
tag is unchanged. When the written demand is not 0 and the allocation is
not linked, it is linked at the tail of its ONU's list (section 7.6)
without a poll mark.

Every written report of an allocation whose copied ``reporting`` bit is set
(section 7.12) also gives one pulse on ``o_written_valid[p]`` with the
allocation's ONU and the report's occupancy R. The power coordinator uses
it to wake the ONU (section 14.2).

7.4 Staleness
-------------

The walk of the solve started by the cutoff in frame c (c is the count in
the cutoff cycle) takes an entry with stamp s as stale when

``(c - s) mod 65536 > stale_frames``.

A stale entry is walked with demand 0, and its stored demand is set to 0 at
its decision (section 7.8). With ``stale_frames`` = 1, a report accepted in
frame c or c - 1 counts in the solve of frame c, and one accepted in frame
c - 2 or earlier does not. The age is exact up to 65,535 frames. A linked
allocation is walked in every solve, so its stale demand is cleared long
before the stamp could wrap, and an unlinked allocation always has demand 0.

7.5 Order of application and freeze
-----------------------------------

The ingress applies the words of a port in the order in which they were
accepted. The poll sweep of a frame start (section 7.7) is applied after
every word accepted before the frame start cycle, and before every word
accepted in that cycle or later. An activation is accepted in the cycle in
which the ingress takes it from the monitor's offer (section 12.4). The
link order therefore follows from the acceptance cycles of the reports and
activations and from the frame start cycles.

The cutoff strobe of port p freezes p's ingress. Words accepted before the
cutoff cycle, and a sweep whose frame start came before it, are applied
before the walk starts. Words accepted in the cutoff cycle or later are
held in the FIFO, and the stream's ready falls once the FIFO is full. The
freeze ends when the solver's ``busy`` for p falls (section 8.1), after the
write-back and the rotation of a completed solve, or when an abandoned solve
is dropped. The held words are then applied in order, each with the rule of
section 7.3. A frame start during the freeze puts its sweep in its place in
that order.

The freeze holds the report words and activations only. Hints are not held
(section 7.10), and the write-back and rotation are what the freeze waits
for. Because nothing else writes a frozen port's lists or occupancy, a
report never meets a walk, a decision or a write-back of its own port.

Activations meet a freeze in two ways, as given in the following table.
Let c be p's cutoff cycle and d the cycle of p's deadline strobe in the same
frame.

.. table:: Activations and the freeze

   ==================================================  ==========================================================
   Activation                                          Order of application
   ==================================================  ==========================================================
   Offered before the cutoff, taken in the freeze      Held in the FIFO in its place among the held reports, by
                                                       the cycle in which it was taken
   Marked in cycle c or later, or marked earlier and   Not offered before cycle d + 2. From then on the marked
   not yet offered                                     allocations of p are offered one at a time, lowest index
                                                       first (section 12.4), whether or not p is still frozen.
                                                       Each is taken in the first cycle in which it is offered,
                                                       ``o_report_ready[p]`` is high and ``i_report_valid[p]``
                                                       is low, and is applied after every word of p accepted
                                                       before that cycle
   ==================================================  ==========================================================

The release of the marks depends only on the deadline and on p's report
stream, which the ports show. It does not wait for ``busy``, so it is the
same when the write-back ends after cycle d and when a solve abandoned in
Gather at the deadline still walks. An activation taken while p is still
frozen waits in the FIFO behind the held words and is applied in its place
once the freeze ends. Note that the monitor has one offer for all ports, so
while an offer of p waits for room in p's FIFO, the marks of the other
ports wait as well.

7.6 Active lists
----------------

Each port has a ring of ONUs and, for every ONU in the ring, a list of its
linked allocations. The ring has a head ONU and a tail ONU. Every ONU list
has a head and a tail allocation. Both levels are circular: the entry after
a tail is its head. An ONU is in the ring exactly when at least one of its
allocations is linked.

An allocation is linked in three cases:

- a report written with non-zero demand finds it unlinked (section 7.3),
- an activation of the traffic monitor finds it unlinked, enabled and not
  reporting (section 12.4),
- the poll sweep finds it unlinked and enabled and due (section 7.7).

It is linked at the tail of its ONU's list, under the ONU of its copied SLA
entry (section 7.12). An ONU that enters the ring is linked at the tail of
the ring. The walk order is therefore the order of activation, from the
rotation point.

Only the walk unlinks. A decision with ``unlink`` removes the allocation
from its list, and an ONU whose last allocation leaves is removed from the
ring in the same walk. The walk runs from head to tail, so the predecessor
of every removed entry is known. The removed head of a list is followed by
its successor, and the predecessor of a removed tail becomes the tail.

7.7 Polling
-----------

At each frame start of port p the poll sweep links the allocations that are
due in the frame. Let c be the new superframe count (section 4.1),
``k = poll_log2`` and ``ka = assured_poll_log2``. Allocation a is due when

- ``(a mod 2^k) == (c mod 2^k)``, or
- its assured bit (section 7.12) is set and ``(a mod 2^ka) == (c mod 2^ka)``.

So every enabled allocation is due once in every ``2^k`` frames, and one
with an assured rate once in every ``2^ka`` frames. The due indices are
spread evenly over the period, ``ALLOCS_PER_PORT / 2^k`` in each frame.

The sweep links every due allocation that is enabled and unlinked, with
its poll mark set, in ascending index order. An allocation that is already
linked is left as it is and gets no mark. The sweep visits only the
allocations that it links, one per cycle. It can also spend cycles without
a visit, which the ports do not show, at most one for each group of 32
allocations, so at most ``ALLOCS_PER_PORT / 32`` (16) in one sweep. The
port's FIFO is not emptied while the sweep runs.

The sweep starts in the cycle after the frame start. When words accepted
before the frame start are still in the FIFO, it starts in the cycle after
the last of them leaves the FIFO, and when its frame start came during a
freeze, in the cycle after the freeze ends. It does not start from the
cycle of the port's ``o_bank_swap`` pulse (section 6.4) up to and
including the cycle of the port's last SLA copy word (entry 511, section
6.8), and a start that falls in that time moves to the cycle after it.
In the cycle in which it starts it finds the lowest allocation to link,
and it visits that allocation in the next cycle. In
each cycle of a visit it finds the next allocation above the visited one
and visits it in the following cycle. It pauses in every cycle in which the
port takes a write-back word, and from the port's bank swap pulse up to
and including the cycle of the port's last SLA copy word, and a visit that
falls in such a cycle moves to the next one. A sweep that starts in
cycle t therefore visits allocation a no later than cycle
``t + 1 + a + n + i``, where n is the number of pauses and i the number of
cycles without a visit before the visit.

A sweep that starts in cycle t and links m allocations ends at the
earliest in cycle ``t + m + n``, its last visit or, when it links nothing,
its start cycle, and at the latest 16 cycles later. The first word behind
it leaves the FIFO in the cycle after the end at the earliest, and up to 16
cycles after that earliest cycle, so its write and its wake request
(section 7.3) fall in a window of 17 cycles. Each later word leaves in the
cycle after the word before it at the earliest, so it is late by at most
as many cycles as the first word, and the words behind one sweep take
their delays from that one shift. The window matters only where a host
write meets a wake (section 14.2), because the words are applied in their
order whatever the shift.

The find works on groups of 32 allocations. A summary register holds one
bit per group, set when the group holds an allocation to link, and the
masks of k and ka are registered as well. Both are loaded in the cycle
before their use. The summary takes the count and the ``linked`` flags that
will hold in the cycle of use, and both take the settings, the ``enable``
bits and the assured bits of the cycle of loading. These differ from those
of the cycle of use only at a bank swap pulse, in which the sweep pauses.
An allocation is tested with the settings, the ``enable`` bit, the assured
bit and the ``linked`` flag of the cycle in which the sweep passes over it,
and again when it is visited. A due allocation is linked under the ONU that
the ingress copy holds in the cycle of its visit (section 7.12).

At a frame start that is also a bank swap of the port (section 6.4) the
settings and bits change in the cycle after the swap, which is the cycle of
the swap pulse, and the register unit then sends the new bank on the SLA
copy stream (section 6.8). The copied ONU of allocation a changes in the
cycle after its copy word. Because the sweep neither starts nor visits
from the swap pulse until the last SLA copy word of the port, every
allocation that a sweep links is linked under the ONU of the port's active
bank, whatever the cycles of the freeze, the FIFO and the copy. The copy
ends at most 2,057 cycles after the swap, plus one cycle for each datapath
read that delays it or a copy that it waits for and the cycles by which
their ONU words outlast their SLA words (section 6.8), and the sweep waits
as long. Check 1 of section 6.5 places the port's cutoff after the end of
the sweep, so the walk of the swap frame's solve does not wait for it. The port's FIFO waits with it (section 7.12). An
allocation that was linked before the swap under an ONU that its new entry
does not name is unlinked by the walk's ONU check (section 8.3.3).

A poll mark stays set until one of the following happens:

- a write-back word with ``poll_done`` set (section 7.9), which means the
  poll grant was published,
- a decision with ``unlink`` (section 7.8).

A marked allocation whose poll is not served keeps its mark and stays
linked, so it is offered again in the next solve (section 8.3.3). A frame
start during the freeze is swept when the freeze ends (section 7.5). If a
second frame start of the port comes before a pending sweep has run, only
the later sweep runs.

7.8 Walk
--------

The solver starts the walk of port p with a one-cycle pulse on
``i_walk_start`` and ``i_walk_start_port``. The ingress first applies the
words and the sweep that come before p's cutoff (section 7.5).
``o_cut_applied[p]`` is high from the cycle in which p is frozen, no word
accepted before its cutoff is left in its FIFO or in the stages that
write a word, no sweep before the cutoff waits or runs and no rebuild
runs, until the freeze ends. Every wake sent by such a word reaches the
power coordinator no later than the cycle in which ``o_cut_applied[p]``
rises. The solver starts a solve of p only while it is high (section 8.1).
The ingress then sends
one ``walk_entry_t`` per cycle, with no gaps, from the head ONU to the tail
ONU and, within each ONU, from the head to the tail of its list. The first
entry leaves 3 cycles after the start pulse at the earliest. A port with no
linked allocation gives one pulse on ``o_walk_empty`` instead, at the same
point. A walk ends with the decision of its last entry, and the next walk
start must not come before that, because decisions are taken for the port
of the last start. The fields of an entry are given in the following table.

.. table:: Walk entry

   ==============  ====================================================================
   Field           Value
   ==============  ====================================================================
   ``alloc``       Allocation index
   ``onu``         ONU whose list holds the allocation
   ``onu_first``   First entry of the ONU
   ``onu_last``    Last entry of the ONU
   ``last``        Last entry of the walk
   ``demand``      The entry's demand, or 0 when it is stale (section 7.4)
   ``poll``        The poll mark
   ==============  ====================================================================

The solver returns one ``walk_decision_t`` on ``i_decision_valid`` exactly
``DECISION_LATENCY`` (5) cycles after each entry, with the entry's
``alloc``. The ingress applies each decision in the cycle it arrives, as
given in the following table.

.. table:: Decision effects

   ==================  ==================================================================
   Item                Effect
   ==================  ==================================================================
   ``unlink``          Removed from the lists (section 7.6), poll mark cleared, demand 0
   ``clear``           Demand and in-flight words 0
   Stale entry         Demand 0
   None of these       Nothing
   ==================  ==================================================================

The decisions take effect during the walk, whatever happens to the solve
afterwards. The entries that the walk still has to send are never touched
by a decision, so the walk is not disturbed by its own unlinks.

An uncorrectable link ends the walk early, at the entry whose link it is,
which is sent with ``last`` and ``onu_last`` set (section 18.4). The port's
lists are then rebuilt before the next walk of the port, and the entries
after it are walked again from the next solve on.

7.9 Write-back and rotation
---------------------------

After the list is complete the solver sends the ``writeback_t`` words of the
port (section 8.8) on a valid and ready stream with ``i_writeback_port``.
``o_writeback_ready`` is high after the initialization sweep, so one word is
taken per cycle. A word for allocation a sets

- demand to ``max(demand - words, 0)``,
- in-flight words to ``words`` and in-flight tag to ``tag``,
- the poll mark to 0 when ``poll_done`` is set.

The stamp and the linked bit are unchanged.

After the last word the solver sends the rotation on a valid and ready
handshake with ``i_rotation_port``, ``i_rotation_left_out``,
``i_rotation_onu`` and ``i_rotation_alloc``. The rotation is applied in
the cycle after it is taken, or in the second cycle for a rotation to a
left-out allocation, and ``o_rotation_ready`` is low until then. The
rotation moves the head and the
tail of a circular list together, so the circular order never changes. The
cases are given in the following table.

.. table:: Rotation

   =============================================  ==================================================================
   Rotation                                       Effect on the next walk
   =============================================  ==================================================================
   Left-out flag set, allocation linked           Its ONU becomes the head ONU, and its ONU's list begins at it
   Left-out flag clear, or allocation unlinked    The head advances by one ONU (section 8.2). The ONU lists are unchanged
   =============================================  ==================================================================

The ONU of the rotation is the ONU the allocation was walked under. When
the head advances, the new head ONU is the first ONU after the old head
ONU, in walk order, that is still in the ring once the walk's unlinks are
applied. If the walk removed the old head ONU, the ring's head has already
moved to that ONU, and the rotation leaves it there. If the old head ONU is
the only ONU left, the head stays. An abandoned solve sends no rotation, and
the next walk starts at the head that the walk's unlinks left.

7.10 Hints
----------

The hint stream carries ``hint_t`` words with the handshake of section 3.2.
``o_hint_ready`` is high after the initialization sweep, so one hint is
taken per cycle, and hints are not held by a freeze or a copy. A hint is
checked in the cycle after it is accepted, against the latency-critical
bits of that cycle (section 7.12), in the order of the following table.
Its count pulse comes in the same cycle.

.. table:: Hint checks

   ==============================================  =========  =============================================
   Condition                                       Action     Count
   ==============================================  =========  =============================================
   Reserved bits 15:11 or 63:32 not zero           Dropped    Malformed hints (section 16.1)
   ``port >= NUM_PORTS``                           Dropped    Malformed hints (section 16.1)
   ``alloc >= ALLOCS_PER_PORT``                    Dropped    Malformed hints (section 16.1)
   Window check made and no latency-critical       Dropped    Hint dropped of the port (section 5)
   bit set for the allocation
   Otherwise                                       Stored     None
   ==============================================  =========  =============================================

A stored hint belongs to the next cutoff of its port: a hint accepted
before the cutoff cycle of the current frame belongs to this frame's
cutoff, and one accepted in the cutoff cycle or later to the next frame's
cutoff. A later hint of the same allocation for the same cutoff replaces the
earlier one.

The window check is made only when the bits of the check cycle are those
of the bank that the hint's solve uses. It is skipped, and the hint stored,
in two cases:

- the hint belongs to the next frame's cutoff, so a bank swap at the next
  frame start, or at the end of a commit slot while the port is out of
  sync, may come before its solve, and
- the hint's check cycle falls from the cycle of its port's
  ``o_bank_swap`` pulse up to and including the cycle of the port's last
  SLA copy word, while the port's latency-critical bits are being copied
  (section 7.12). A hint accepted in the frame start cycle of a swap frame
  is checked in the pulse cycle, so it is stored too.

Every hint that arrives before its cutoff and names a latency-critical
window of the bank that its solve uses is therefore stored. The placer
sizes only the latency-critical windows of that bank by a hint (section
10.4), so a hint stored without the check for an allocation that has no
such window sizes no grant, and it is not counted as dropped.

At the cutoff the hints that belong to it are latched for the solve. The
placer reads them through ``i_hint_read_valid``, ``i_hint_read_port`` and
``i_hint_read_alloc``, and ``o_hint_read_words`` gives the words in the next
cycle, or 0 when no hint belongs to that cutoff. The latched hints stay
readable until the port's next cutoff. Each latched hint sizes one frame
only. A frame start that follows a frame without a cutoff discards every
stored hint of the port, because no solve took them, and so does a hint of
that frame whose check falls in the frame start cycle. Time out of sync is
no frame, so the frame start of an acquisition follows the port's last
frame in sync, and the first frame start after reset follows a frame
without a cutoff. Hints stored before an acquisition therefore belong to
its first cutoff when the port's last frame in sync had its cutoff, and
are discarded at the acquisition otherwise.

7.11 Collisions
---------------

Requests that can meet on one allocation or resource are resolved as given
in the following table.

.. table:: Ingress collisions

   ===================================================  ====================================================================
   Requests                                             Outcome
   ===================================================  ====================================================================
   Report and activation of one port in one cycle       The report is accepted first, the activation waits a cycle
   Two reports of one allocation back to back           Applied in order. The second sees the first's demand and in-flight
                                                        words, through a bypass of the RAM that carries corrected data
                                                        (section 18.5)
   Report and write-back of one allocation              Cannot meet, because the report is held by the freeze
   Report and poll link of one allocation               Ordered by section 7.5. If the report links first, the sweep
                                                        finds the allocation linked and sets no mark. If the sweep links
                                                        first, the report writes the demand and the mark stays
   Report and decision of one allocation                Cannot meet, because the report is held by the freeze
   Hint and cutoff of its port in one cycle             The hint belongs to the next frame's cutoff
   Check of a hint in its cutoff cycle                  A hint accepted in the cycle before the cutoff is stored for that
                                                        cutoff in the cutoff cycle and latched with it
   Hint and placer read of one allocation in one cycle  The read returns the latched hint. The new hint is stored for a
                                                        later cutoff
   Copy word (7.12) and report of one allocation        The report uses the bits as they were before the cycle
   Window copy word or bank swap and hint               A hint checked from the swap pulse up to the port's last SLA copy
                                                        word is stored without the check (section 7.10). One accepted
                                                        in the cycle of the last SLA copy word is checked in the next
                                                        cycle against the complete bits of the new bank
   Write-back words of one allocation back to back      Applied in order, through the same bypass
   Host read and datapath use of a RAM                  The host waits for an idle cycle of the read port
   Scrub slot and any access of a RAM                   The access comes first (section 18.10)
   ===================================================  ====================================================================

7.12 Configuration copy
-----------------------

The ingress reads no table. It takes the enable and assured bits of every
allocation from the register unit's active bank as flop vectors, which
change in the cycle after a bank swap (section 6.4). The ONU, the
``reporting`` bit and the latency-critical bit are copied into the ingress
after every swap of a port, one word per cycle, through the inputs of the
following table.

.. table:: Configuration inputs

   =========================  ======================  ======================================================
   Input                      Width                   Meaning
   =========================  ======================  ======================================================
   ``i_alloc_enable``         [P-1:0][511:0]          ``enable`` of every allocation, active bank
   ``i_alloc_assured``        [P-1:0][511:0]          ``assured_rate`` is not 0, active bank
   ``i_bank_swap``            [P-1:0]                 Bank swap of p. Clears every latency-critical bit of p and
                                                      starts the copy of p, which ends with p's SLA entry 511
   ``i_sla_copy_valid``       1                       One SLA entry of the new active bank
   ``i_sla_copy_port``        2                       Its port
   ``i_sla_copy_alloc``       9                       Its allocation
   ``i_sla_copy_onu``         7                       ``onu``
   ``i_sla_copy_reporting``   1                       ``reporting``
   ``i_lc_copy_valid``        1                       One enabled latency-critical window of the new bank
   ``i_lc_copy_port``         2                       Its port
   ``i_lc_copy_alloc``        9                       Its allocation, whose latency-critical bit is set
   =========================  ======================  ======================================================

Every SLA entry of the port is sent after each swap, in allocation order,
and a disabled one with ``enable`` 0 (section 6.8). Until its copy word
arrives an allocation keeps its old ONU and ``reporting`` bit. So that no
word is applied with a mix of the two banks, no word leaves the port's
FIFO and the poll sweep neither starts nor visits from the cycle of the
port's ``o_bank_swap`` pulse up to and including the cycle of its last SLA
copy word (section 7.7). A report or activation that leaves the FIFO
before the pulse is applied with the ONU and ``reporting`` bit of the old
bank, and every word and poll link after the copy with those of the new
bank. This holds for words that a freeze holds across the swap as well.
Hints are not held. Until its window's copy word arrives an allocation's
latency-critical bit is clear, so the window check of a hint whose check
cycle falls from the pulse up to the last SLA copy word is skipped and the
hint is stored (section 7.10). The window words of a copy never pass its
SLA entry 511 (section 6.8), so in the cycles after the last SLA copy word
the bits are those of the new bank. The walk's
ONU check (section 8.3.3) unlinks an allocation linked before the swap
under an ONU that its new entry does not name, after which it is linked
again under the right one.

After a swap at a frame start the words held through the copy also wait
for the swap frame's sweep. All of this ends before the port's cutoff
(section 6.5), so the walk of the swap frame's solve does not wait for it. Let e be the cycle after the port's last SLA
copy word, which is the first cycle in which its ``COMMIT_STATUS`` reads
done unless the copy's ONU words end later (section 6.8). When no word accepted before the frame start is still in
the FIFO and the port is not frozen, the sweep starts in cycle e, and with
m links and n pauses the first word held through the copy leaves the FIFO
from cycle ``e + m + n + 1`` to cycle ``e + m + n + 17``. The words held behind it take their
delays from the same shift (section 7.7).

7.13 Host view
--------------

The host reads the occupancy window of a port (section 5.2), two words per
allocation, with the fields of the following table. The register unit
names the port, the allocation and the word (``i_host_read_word``) and
holds the request until ``o_host_read_done``. A read is taken in a cycle in
which the port makes no walk step and applies no FIFO word, poll link or
write-back word, and ``o_host_read_done`` is high with the 32-bit word 2
cycles after that cycle. Both window words hold fields of both RAMs, so
every host read reads and judges the allocation's demand and flight words.
When either is uncorrectable the answer is 0 with ``o_host_read_error``
(section 18.6). The linked flag and the poll mark come from flops, which
carry no code.

.. table:: Occupancy window entry

   ======  ======  ================================
   Word    Bits    Field
   ======  ======  ================================
   0       23:0    demand
   0       27:24   in-flight tag
   0       29      poll mark
   0       30      linked
   1       15:0    in-flight words
   1       31:16   stamp
   ======  ======  ================================

7.14 Unit ports
---------------

The ports of ``gdb_report_ingress`` besides the top-level report and hint
streams are given in the following table. P is ``NUM_PORTS``.

.. table:: Report ingress ports

   ===========================  =====  =====================  ============================================================
   Port                         Dir    Width                  Meaning
   ===========================  =====  =====================  ============================================================
   ``i_frame_status``           in     [P-1:0]                ``frame_status_t`` of each port (section 4.5)
   ``i_port_cfg``               in     [P-1:0]                Active ``port_cfg_t`` of each port
   ``i_busy``                   in     [P-1:0]                Solver ``busy`` of each port (section 8.1)
   ``i_activate_valid``         in     1                      Monitor activation (section 12.4)
   ``o_activate_ready``         out    1                      Activation taken
   ``i_activate_port``          in     2                      Its port
   ``i_activate_alloc``         in     9                      Its allocation
   ``i_walk_start``             in     1                      Walk start pulse
   ``i_walk_start_port``        in     2                      Port to walk
   ``o_walk_valid``             out    1                      Walk entry valid
   ``o_walk_entry``             out    ``walk_entry_t``       Walk entry
   ``o_walk_empty``             out    1                      The port has no linked allocation
   ``o_cut_applied``            out    [P-1:0]                The words before the port's cutoff are applied (section 7.8)
   ``i_decision_valid``         in     1                      Decision valid
   ``i_decision``               in     ``walk_decision_t``     Decision
   ``i_writeback_valid``        in     1                      Write-back word valid
   ``o_writeback_ready``        out    1                      Write-back word taken
   ``i_writeback_port``         in     2                      Its port
   ``i_writeback``              in     ``writeback_t``        Write-back word
   ``i_rotation_valid``         in     1                      Rotation valid
   ``o_rotation_ready``         out    1                      Rotation taken
   ``i_rotation_port``          in     2                      Its port
   ``i_rotation_left_out``      in     1                      An allocation was left out
   ``i_rotation_onu``           in     7                      ONU of the first allocation left out
   ``i_rotation_alloc``         in     9                      First allocation left out
   ``i_hint_read_valid``        in     1                      Placer hint read
   ``i_hint_read_port``         in     2                      Its port
   ``i_hint_read_alloc``        in     9                      Its allocation
   ``o_hint_read_words``        out    16                     Latched hint, the cycle after the read
   Copy inputs                  in                            Section 7.12
   ``i_host_read_valid``        in     1                      Occupancy window read, held until answered
   ``i_host_read_port``         in     2                      Its port
   ``i_host_read_alloc``        in     9                      Its allocation
   ``i_host_read_word``         in     1                      Word of the entry
   ``o_host_read_done``         out    1                      Answer pulse
   ``o_host_read_data``         out    32                     Window word (section 7.13)
   ``o_host_read_error``        out    1                      With the answer pulse: the word read as uncorrectable, so
                                                              the data are 0 and the transfer ends with ``PSLVERR``
                                                              (section 18.6)
   ``o_written_valid``          out    [P-1:0]                A report of a reporting allocation was written
   ``o_written_onu``            out    [P-1:0][6:0]           Its ONU
   ``o_written_occupancy``      out    [P-1:0][23:0]          Its occupancy
   ``o_report_malformed``       out    [P-1:0]                Pulse per malformed report
   ``o_hint_malformed``         out    1                      Pulse per malformed hint
   ``o_hint_dropped``           out    [P-1:0]                Pulse per hint dropped by the window check (section 7.10)
   ``i_sleep_occupancy``        in     1                      Sleep of every RAM of the unit (section 7.15)
   ``o_active``                 out    1                      The unit has work in this cycle (section 7.15)
   ``o_ram_active``             out    1                      The unit accesses a RAM in this cycle (section 7.15)
   ``o_init_done``              out    1                      The initialization sweep has ended
   Scrub and error ports                                      Scrub slot, injection and error report ports
                                                              (section 18.11)
   ===========================  =====  =====================  ============================================================

7.15 Activity and RAM sleep
---------------------------

The report ingress has no enable. It tells the power coordinator when it has
work through ``o_active`` (section 14.3) and when it accesses a RAM through
``o_ram_active``, and ``i_sleep_occupancy`` holds every RAM of the unit
asleep. These are the demand, flight and ONU copy
RAMs, the link and kept entry RAMs of each port, and the hint RAM. All of
them but the ONU copy are protected (section 18). All of them
belong to the occupancy group of section 14.4.

``o_active`` is high in every cycle in which one of the conditions of the
following table holds, and low in every other cycle. It depends on the
unit's flops and on its inputs in the same cycle.

.. table:: Ingress activity

   ===============================================================  ==============================================
   Condition                                                        Work done in the cycle
   ===============================================================  ==============================================
   The initialization sweep runs                                    RAM clears
   A report, activation or hint is taken                            FIFO write, hint register
   A hint is checked, in the cycle after it was taken               Hint RAM write
   A placer hint read                                               Hint RAM read
   A frame start or cutoff strobe of any port                       Sweep, freeze and hint slot flops
   A bank swap, an SLA copy word or a window copy word              Copied bits, ONU copy RAM write
   A FIFO word that neither the freeze nor a copy holds             Report or activation applied
   A word in its write stage                                        Occupancy and link RAM writes
   A demand word in its landing cycle (section 18.5)                Demand RAM write reaching the array
   A poll sweep that is free to start, or runs                      Poll links
   The solver's ``busy`` changes during a freeze                    End of the freeze
   A walk start, or the cycle in which a requested walk begins      Walk request flop, first read or empty pulse
   A walk, an empty-walk pulse or a decision pending                Link and occupancy RAM reads and writes
   A write-back word or rotation taken or being applied             Occupancy and link RAM writes
   A host read waits or is answered                                 Demand and flight RAM read
   A list rebuild runs (section 18.4)                               Link RAM writes
   A scrub slot (section 18.7)                                      Scrub reads and writes, injection
   ===============================================================  ==============================================

A port that only holds words in its FIFO during a freeze or a copy, or a
frame start that waits for the freeze to end or for the port's SLA copy,
gives no activity. A walk request gives none of its own while it waits
for the words and the sweep that come before its cutoff (section 7.5), so
a request that waits while the port's SLA copy holds them counts nothing
until the copy ends and its walk begins. The sweep's summary and mask
registers (section 7.7) are loaded in every cycle, and their contents change
only in cycles that the table counts as active.

``o_ram_active`` is high in every cycle in which the unit reads or writes
one of its RAMs, as given in the following table, and low in every other
cycle. Like ``o_active`` it depends on the flops and on the inputs of the
same cycle, and it is high only in active cycles. A cycle that only takes
a word into a FIFO, registers a hint or a write-back word, or changes the
sweep, freeze, walk request or hint slot flops accesses no RAM.

.. table:: Ingress RAM accesses

   ===============================================================  ==============================================
   Condition                                                        RAM access in the cycle
   ===============================================================  ==============================================
   The initialization sweep writes an entry                         Demand, flight and ONU copy RAM writes
   An SLA copy word of any port                                     ONU copy RAM write
   A report is applied                                              Flight and ONU copy RAM reads
   An activation or poll link is applied                            ONU copy RAM read
   A write-back word is applied                                     Demand RAM read
   A word in its write stage                                        Demand, flight and link RAM writes
   A demand word in its landing cycle (section 18.5)                Demand RAM write reaching the array
   A walk step                                                      Link, demand and flight RAM reads
   A decision                                                       Demand, flight, link and kept entry RAM
                                                                    writes
   A rotation taken from its register or being applied              Kept entry RAM read, link RAM write
   A host read is taken                                             Demand and flight RAM read
   A hint is stored                                                 Hint RAM write
   A placer hint read                                               Hint RAM read
   A list rebuild visits an allocation                              ONU copy RAM read
   A list rebuild links an allocation                               Link RAM write
   A cycle of a scrub slot (section 18.7)                           Scrub or injection read and write of each RAM
   ===============================================================  ==============================================

``i_sleep_occupancy`` must be low in every cycle in which ``o_ram_active``
is high, and may be high in any other cycle in which the occupancy group
has no other user. An access while it is high is an assertion failure of
the RAM wrappers. Read data stay at the outputs of the RAMs while asleep,
and the RAM contents are kept.

7.16 Reset
----------

Reset empties every FIFO, unlinks every allocation, clears every poll mark,
copied bit and stored hint, and ends any walk, freeze and sweep. The
initialization sweep (section 17.2) then writes 0 into every entry of the
demand, flight and ONU copy RAMs, and the all-zero codeword into every word
of the link, kept entry and hint RAMs. Every ready of the unit is low from the
first cycle in which ``i_rst_n`` is low until the sweep ends, and walk
starts, write-back words and rotations are not taken in that time.

8. Solve
========

The solver (``gdb_solver``) computes the dynamic grants of one port's next
frame. It walks the port's active list once, sizes every grant from the
allocation's demand and tokens, shares the rest of the frame by weighted
max-min, fills what rounding leaves, and sends the grants, grouped by ONU,
to the placer (section 10). Once the list is complete it writes the grants
back to the occupancy, the in-flight grants and the token buckets.

One pipeline serves the four ports, one port after another, and handles one
allocation or work entry per cycle. A solve runs the phases of the
following table.

.. table:: Solve phases

   ============  ===============================  ==================================================
   Phase         Visits                           Result
   ============  ===============================  ==================================================
   Gather        Every walk entry, in walk order  Grants and demands per allocation, walk decisions,
                                                  work entries, histograms, sharing pool
   Level         Histogram buckets                Treatment of each tier, water level L
   Count         Work entries                     Leftover
   Grant         Work entries                     Final grants, grant records to the placer
   Write-back    Work entries                     In-flight grants, poll marks, token debits, rotation
   ============  ===============================  ==================================================

Every quantity in this section is an unsigned integer number of words
unless it is called signed. ``min(a, b)`` and ``max(a, b)`` are taken on
the integer values.

8.1 Solve queue
---------------

The cutoff strobe of port p (section 4.3) puts p into the solve queue. The
queue serves ports in the order of their cutoffs, and cutoffs in the same
cycle in ascending port order. A port is solved only after the previous
solve has ended its write-back or has been dropped, because the ports share
the work RAM. A cutoff of a port whose previous solve has not ended is
ignored.

At the cutoff the solver takes the values of the following table. Nothing
else is latched. The tables of the active bank cannot change until the
port's next frame start (section 6), and the ONU live state is held from
the cutoff (section 5.5), so every read made during the solve returns the
value that stands when the solve starts: the value at the end of the
cutoff cycle with the wakes of the reports accepted before the cutoff,
which are written before the solve starts. The first read of a solve comes
after its cutoff cycle: the solve starts no earlier than the second cycle
after its phase read, which is made in the cutoff cycle at the
earliest.

.. table:: Values taken at the cutoff

   =====================  ==================================================================
   Value                  Source
   =====================  ==================================================================
   n                      Superframe count of the frame being scheduled, count + 1 (4.3)
   g                      Frame tag, ``n mod 16``
   Phase entry            ``F0`` and ``WS`` of phase n of the active bank (section 8.3.1)
   Discovery windows      Serial-number and ranging window open in frame n (section 13)
   =====================  ==================================================================

The phase entry is read from the phase table (section 6.10) in the cutoff
cycle, or in a later cycle when cutoffs of several ports meet, lowest port
first. An uncorrectable phase entry gives ``F0 = 0`` and
``WS = GRANTS_PER_LIST`` (section 18.6). Each phase read counts the one
lane of its entry in the error counters (section 18.9). A queued port is
solved once its free capacity is formed, in the second cycle after its
phase read, once the traffic monitor's
``o_settled`` of the port is high (section 12.3), and once the report
ingress's ``o_cut_applied`` of the port is high (section 7.8). A cutoff or an abandon of
p drops p's free capacity and any phase read of p that has not gone out,
so a solve of p uses only the free capacity read for its own cutoff. The
report ingress raises ``o_cut_applied`` once it has applied the words
accepted before the cutoff, so the wakes that they send to the live state
(section 14.2) are written before any reader of the solve, the placer's
window walk included, reads that state. The hints, the credit engine's
frame and the discovery flags are taken at the cutoff and need no wait.
The words before the cutoff are at most the ``INGRESS_FIFO_DEPTH`` (16)
words of the port's FIFO, because the copy and the poll sweep of the
port's frame start end before its cutoff (section 6.5), so a solve start
waits at most 16 cycles for them. A solve starts with the
walk start pulse (section 8.2), which also opens the port's build in the
placer and the grant output (sections 10 and 11). The
solver keeps the status bits of the following table for every port. Each
is high from the cutoff cycle on.

.. table:: Solve status per port

   ================  ========================================================  ==========================
   Bit               Falls                                                     Used by
   ================  ========================================================  ==========================
   ``busy``          When the write-back has ended or the solve is dropped     Ingress freeze (7.5),
                                                                               unit enable (14.3)
   ``solve_busy``    In the cycle after the placer reports the list complete,  Live-state hold (5.5)
                     or after the abandon
   ``gather_busy``   When the Gather phase has read its last estimate, or      Monitor hold (12.3)
                     when a queued solve is abandoned
   ================  ========================================================  ==========================

A one-cycle ``done`` pulse marks the end of the write-back of a completed
solve (section 14.2).

8.2 Walk
--------

The Gather phase asks the report ingress to walk the port's active list
(section 7). The walk runs from the head ONU to the tail ONU and, within an
ONU, from the head to the tail of its allocation list. Each ONU appears
once, and its allocations are contiguous. The ingress sends one
``walk_entry_t`` per linked allocation, with ``demand`` as section 7.4
gives it and ``poll`` the allocation's poll mark. The solver returns one
``walk_decision_t`` per entry, in the same order. The ingress applies the
decisions during the walk, whatever happens to the solve afterwards, with
the effects of section 7.8.

The walk starts where the previous completed solve of the port told it to
start. That solve reports its rotation after its write-back (section 8.8).
If an allocation was left out for want of a list entry (section 8.3.5),
the first one left out in walk order names the next start: its ONU becomes
the head ONU and that ONU's allocation list is rotated to begin at it.
Otherwise the head advances by one ONU: the next walk starts at the first
ONU after the old head ONU, in walk order, that is still in the ring once
the walk's unlinks are applied, or at the old head ONU when no other ONU
remains. For ring A, B, C with A's only allocation unlinked, the next walk
starts at B. Head and tail move together in both lists. An abandoned solve
reports no rotation, so the next walk starts at the head ONU that the
walk's unlinks left, which is the old head ONU unless the walk removed it
(section 7.9).

8.3 Gather
----------

8.3.1 Free capacity and reserved entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The free capacity F of frame n is computed exactly as section 6 gives it
for the commit check, with the windows reserved in frame n and the
discovery windows that section 13 opens in frame n. The solver takes the
reserved part from the phase entry of frame n (section 6.10) and adds the
open discovery windows:

``F = F0 - Dw - D * (H_max + mgmt_words + min_grant - 1)``

where D is the number of open discovery windows and Dw the sum of their
sizes, with ``H_max``, ``mgmt_words`` and ``min_grant`` of the active bank.
W is the number of enabled windows of the port (each has a list entry in
every frame, placeholders included) and S the split points of frame n, so
``W + S = WS + D``. F is signed. As in section 6.6, S includes every open
discovery window, so an open discovery window is counted once in S and
once in D, as in the slot rule of section 6.7. A ranging window is open
only in a discovery frame whose cutoff took a ranging command (section
13.3).

Extra-only allocations (section 8.3.5) may take at most

``X = max(0, GRANTS_PER_LIST - W - S - D - A - poll_slots)``

work entries, where A is the number of enabled allocations of the port
whose active SLA entry has a non-zero ``assured_rate``, counted by the
commit (section 6). For example, with W = 40, four runs of reserved
windows, the serial-number window open and no ranging command taken,
A = 120 and ``poll_slots`` = 1, S = 5 and D = 1, so
``X = 256 - 40 - 5 - 1 - 120 - 1 = 89``.

8.3.2 Eligibility and ONU charge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Eligibility of an ONU in frame n is that of section 14.1. The charge of
ONU o is

``h(o) = overhead(profile(o)) + (mgmt_req(o) ? mgmt_words : 0)``

where ``overhead`` is guard plus preamble plus delimiter of the ONU's
profile, and ``mgmt_req`` is the live flag. An ONU whose request is set
has it served in every list in which the ONU has at least one dynamic
grant. The solver does not clear the request.

The solver reads the ONU entry from ONU copy 0 once for every walk entry
with ``onu_first`` set, and each read counts the lane of that ONU
(section 18.9).

8.3.3 Allocation values
~~~~~~~~~~~~~~~~~~~~~~~

For each walk entry the solver reads the allocation's entitlement from the
credit engine (section 9): the active SLA entry and the assured tokens
``at`` and peak tokens ``pt``, refilled to frame n. An entry is skipped, and
gets the decision ``unlink`` and ``clear``, when its SLA entry is disabled,
reads as uncorrectable (section 18.6) or names another ONU than the one it
is walked under. An entry whose ONU entry reads as uncorrectable is taken
as an entry of an ineligible ONU. A skipped entry
takes no part in anything below.

Otherwise the values of the following table are formed in this order. The
demand of a reporting allocation is the walk's ``demand``. The demand of a
non-reporting one is its estimate ``floor(E / 16)`` (section 12.5). When
the ONU is not eligible, d and dm are formed as usual and every other value
is 0.

.. table:: Allocation values in Gather

   ======  ============================================================  ==============================
   Value   Formula                                                       Meaning
   ======  ============================================================  ==============================
   d       ``min(demand, 65535)``                                        Demand
   dm      ``min_grant`` when ``0 < d < min_grant``, else d              Demand with the minimum grant
   ta      ``at`` when ``assured_rate > 0``, else 0                      Assured tokens in use
   a       ``min(dm, ta, assured_rate)``                                 Assured grant
   c       ``min(dm, ta) - a``                                           Catch-up demand
   x       ``max(0, min(dm, pt) - min(dm, ta))`` for tier non-assured    Extra demand
           or best-effort, else 0
   w       ``max(weight, 1)``                                            Weight
   pg      ``report_words`` (reporting) or ``probe_words`` (not          Poll grant, when a poll is
           reporting)                                                    served
   ======  ============================================================  ==============================

A poll is served for an entry when its ONU is eligible, its ``poll`` mark
is set, dm is 0, pg is not 0 and fewer than ``poll_slots`` polls have been
served in this solve. Polls are served in walk order. An entry whose poll
is not served keeps its mark.

8.3.4 Walk decisions
~~~~~~~~~~~~~~~~~~~~

The decision of an entry is given by the following table. The first row
that applies decides.

.. table:: Walk decisions

   ================================================  ==========  =========
   Entry                                             ``unlink``  ``clear``
   ================================================  ==========  =========
   SLA entry disabled, bad or names another ONU      1           1
   d = 0 and ``poll`` mark clear                     1           0
   Any other                                         0           0
   ================================================  ==========  =========

Note that an entry of an ineligible ONU with demand stays linked, and so
does a marked entry whose poll was not served.

8.3.5 Work entries and slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An entry needs a work entry when a poll is served for it or
``a + c + x > 0``. It is an extra-only entry when it needs one, has
``assured_rate = 0`` and no poll grant. The entries that need one are
taken in walk order as follows:

- an entry that is not extra-only always gets a work entry,
- an extra-only entry gets one while fewer than X extra-only entries have
  one, and is left out otherwise.

A left-out entry keeps its demand, takes no part in the sums below and gets
no grant. The first entry left out names the rotation (section 8.2). The
commit guarantees that the work entries never exceed ``GRANTS_PER_LIST``.
Should a configuration break that guarantee, an entry that finds all
``GRANTS_PER_LIST`` work entries taken is left out as well.

8.3.6 Sums and sharing pool
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An ONU with at least one work entry is charged once, with h(o) taken off
the pool. It is a guaranteed ONU when one of its entries has ``a > 0`` or a
poll grant, and a sharing ONU otherwise. The two kinds are charged alike in
Gather and differ only in the hand-back of the Count phase (section 8.6).
After the last entry of the walk the solver forms the sums of the
following table over the work entries.

.. table:: Gather sums

   ======  =================================================================  ===========================
   Sum     Formula                                                            Meaning
   ======  =================================================================  ===========================
   G       sum of a, plus sum of pg                                           Guaranteed grants
   C       sum of h(o) over ONUs with a work entry                            ONU charges
   P       ``F - G - C``, signed                                              Sharing pool
   K       sum of c                                                           Catch-up demand
   Dn, Wn  sums of x and w over non-assured entries with ``x > 0``            Non-assured tier
   Db, Wb  sums of x and w over best-effort entries with ``x > 0``            Best-effort tier
   ======  =================================================================  ===========================

The pool therefore does not depend on the walk order.

8.4 Histogram buckets
---------------------

Each work entry with ``x > 0`` adds x and w to bucket ``b(x, w)`` of its
tier's histogram. Each tier has 47 buckets, 0 to 46, holding the sum of
demand ``Dh[b]`` and the sum of weight ``Wh[b]``. The bucket function uses
the leading-one position and the next bit of x and of w:

- ``px`` is the position of the highest set bit of x (0 to 15), and ``ax``
  is bit ``px - 1`` of x, or 0 when ``px = 0``,
- ``pw`` is the position of the highest set bit of w (0 to 7), and ``aw``
  is bit ``pw - 1`` of w, or 0 when ``pw = 0``,
- ``b(x, w) = 2 * (px - pw) + ax - aw + 15``.

Every entry of bucket b has ``x / w >= B(b)``. The representative value
B(b) is held in the 16.8 format of the level, as the integer
``Bfx(b) = 256 * B(b)`` given in the following table.

.. table:: Bucket representative values

   ================  =============================  ==============================
   Bucket b          ``Bfx(b)``                     First values
   ================  =============================  ==============================
   0                 0
   1, 3              1, 2
   even, 2 to 46     ``2^(b/2)``                    b = 2: 2, 4: 4, 6: 8, 32: 65536
   odd, 5 to 45      ``5 * 2^((b-5)/2)``            b = 5: 5, 7: 10, 9: 20, 29: 20480
   ================  =============================  ==============================

8.5 Level
---------

The Level phase decides how each sharing stage is served, in the order
catch-up, non-assured, best-effort, as given in the following table. A
stage is served whole when its demand fits, and every entry then gets its
full demand of that stage.

.. table:: Sharing stages

   ============================  ======================================================================
   Condition                     Treatment
   ============================  ======================================================================
   ``K <= P``                    Catch-up whole. ``Q1 = P - K``
   ``K > P``                     Catch-up in walk order from ``max(P, 0)`` (section 8.6). Both tiers get
                                 nothing
   ``Dn <= Q1``                  Non-assured whole. ``Q2 = Q1 - Dn``
   ``Dn > Q1``                   Non-assured at level, pool ``Q = Q1``. Best-effort gets nothing
   ``Db <= Q2``                  Best-effort whole
   ``Db > Q2``                   Best-effort at level, pool ``Q = Q2``
   ============================  ======================================================================

At most one tier is served at level, with its pool Q (``0 <= Q``). Its
buckets are scanned from 0 to 46 with

- ``Dbelow(b)``, the sum of ``Dh[j]`` for ``j < b``,
- ``Wfrom(b)``, the sum of ``Wh[j]`` for ``j >= b``,

and bucket b fits when ``256 * Dbelow(b) + Bfx(b) * Wfrom(b) <= 256 * Q``.
Bucket 0 always fits. The chosen bucket b* is the highest that fits, and
the level is

``L = floor(256 * (Q - Dbelow(b*)) / Wfrom(b*))``

an unsigned 24-bit value in 16.8 format. Each entry of the tier then gets

``t = min(x, floor(w * L / 256))``.

The sum of t over the tier never exceeds Q. When no tier is served at level
the scan and the division are skipped.

8.6 Count
---------

The Count phase visits the work entries in walk order and forms each
entry's share s, the words it gets from the sharing pool. The catch-up part
is c when catch-up is whole. Otherwise it is ``min(c, R)``, where R starts
at ``max(P, 0)`` and is reduced by every catch-up part in walk order. The
tier part is x for a tier served whole, t for the tier at level, and 0
otherwise. The share s is the sum of the two parts, and the base grant is

``gb = a + pg + s``

where pg is 0 for an entry without a poll grant. An ONU has a grant when
one of its entries has ``gb > 0``. Every guaranteed ONU has one. A sharing
ONU without a grant hands its charge back, and the leftover is

``R0 = P - (sum of s) + (sum of h(o) over sharing ONUs without a grant)``

which is signed.

When catch-up and both tiers are served whole, the solver skips the Count
phase. Every share is then ``c + x``, every sharing ONU has a grant and
every room of section 8.7 is 0, so ``R0 = P - K - Dn - Db`` and the Grant
phase fills nothing. The limit X and the ONU charges are applied in
Gather, before the Level phase, so the skip changes no work entry and no
charge, and the grants are those of the full sequence.

8.7 Grant
---------

The Grant phase visits the work entries in walk order again, recomputes gb
as in the Count phase and fills it from the leftover R, which starts at R0.
The room of an entry is ``c + x - s``, or 0 for an entry with a poll grant.
The fill f of an entry is worked out as follows:

- f is 0 when R is 0 or less, or when the room is 0,
- when the entry's ONU has a grant, or has already been charged by the
  fill, ``f = min(R, room)``, and R is reduced by f,
- otherwise, when ``R - h(o) >= max(min_grant, 1)``, R is first reduced by
  ``h(o)``, the ONU counts as charged, and then ``f = min(R, room)`` and R
  is reduced by f,
- otherwise f is 0 and the ONU is passed over for this entry.

The final grant is ``gf = gb + f``. Because the walk already starts at the
rotation, the fill order is the walk order. No further rounding is made,
so a grant limited by tokens, by the level or by the leftover can be
smaller than ``min_grant``.

Every work entry with ``gf > 0`` gives one ``grant_record_t`` to the placer,
in walk order, so the records of one ONU are contiguous. A work entry that
reads as uncorrectable in this or an earlier pass gives no record, and the
ONU marks below are set over the records that are sent (section 18.6). Its fields are
set as given in the following table.

.. table:: Grant record fields

   ==============  ====================================================================
   Field           Value
   ==============  ====================================================================
   ``alloc``       Allocation index
   ``onu``         ONU index
   ``words``       gf
   ``report``      1 when the allocation's SLA entry has ``reporting`` set
   ``mgmt``        1 on the first record of an ONU whose ``mgmt_req`` is set
   ``onu_first``   1 on the first record of an ONU
   ``onu_last``    1 on the last record of an ONU
   ``last``        1 on the last record of the list
   ==============  ====================================================================

A list without a dynamic grant is sent as one record with ``words``,
``onu_first`` and ``onu_last`` at 0 and ``last`` at 1. The placer places
no grant for it.

8.8 Write-back
--------------

When the placer reports the port's list complete, the solver visits the
work entries in walk order once more. For each it sends a ``writeback_t``
to the report ingress and a ``debit_t`` to the credit engine, with the
fields of the following table.

.. table:: Write-back words

   =====================  ==================================================================
   Field                  Value
   =====================  ==================================================================
   ``words``              gf
   ``tag``                g
   ``poll_done``          1 when the ``poll`` mark was set in the walk and ``gf > 0``
   ``assured_words``      0 for a poll grant, else ``min(gf, a + c)``
   ``peak_words``         0 for a poll grant, else gf
   =====================  ==================================================================

The ingress applies each write-back word to the allocation's demand,
in-flight grant and poll mark as section 7.9 gives, and the credit engine
applies each debit as section 9.4 gives. Allocations without a work entry
get no write-back word. After the last word the solver sends the rotation
of section 8.2, and the port's ``busy`` falls.

8.9 Abandon
-----------

The grant output abandons a port's solve at the deadline when the list is
not complete (section 11), and the frame timer does so when the port leaves
sync (section 4.4). A solve is abandoned only before the placer has
reported its list complete. After that the abandon is ignored and the
write-back runs to its end. When the list completes in the cycle of the
deadline, the list is complete and is published.

An abandoned solve writes nothing back: no write-back word, no debit and no
rotation. The action depends on where the solve stands, as given in the
following table.

.. table:: Abandon

   ===========================  ==========================================================================
   State                        Action
   ===========================  ==========================================================================
   Queued                       Removed from the queue
   Gather                       The walk runs to its end and every decision is sent, then the solve is
                                dropped
   Level, Count, Grant          Dropped at once. Records not yet accepted by the placer are discarded
   Waiting for the list         Dropped at once
   ===========================  ==========================================================================

``solve_busy`` falls in the cycle after the abandon, and ``busy`` falls when
the solve is dropped.

8.10 Unit interfaces
--------------------

The solver meets the other units through the handshakes of the following
table. A valid and ready pair transfers as in section 3.2. A fixed latency
means the answer is on the input exactly that many cycles after the
request, without a handshake.

.. table:: Solver handshakes

   ======================  ===================  ==================================================================
   Interface               Peer                 Protocol
   ======================  ===================  ==================================================================
   Walk start              Report ingress       One-cycle pulse with the port. Sent only while no walk is running
   Walk entries            Report ingress       Valid only, at most one per cycle, gaps allowed. The solver never
                                                stalls the walk. The final entry has ``last`` set. A port without
                                                linked allocations answers with one walk-empty pulse instead
   Walk decisions          Report ingress       Valid only, one per entry, exactly 5 cycles after the entry
   Write-back words        Report ingress       Valid and ready, in walk order
   Rotation                Report ingress       Valid and ready, once after the last write-back word: left-out
                                                flag, ONU and allocation of the new start
   Entitlement             Credit engine        Request with port and allocation, answer after 3 cycles, with
                                                ``i_entitle_bad`` (the engine's ``o_entitle_bad``) for an
                                                uncorrectable SLA entry
   Debits                  Credit engine        Valid and ready, in walk order
   Estimate                Traffic monitor      Request with port and allocation for every walk entry, answer E
                                                (section 12.2) after 1 cycle. ``o_estimate_used`` is high 4
                                                cycles after the request when the solver takes E as the demand
                                                (section 12.3)
   ONU entry and live      Register unit        Request with port and ONU, answer after 1 cycle, with the
                                                uncorrectable flag ``i_onu_read_bad``
   Phase entry             Register unit        Request with port and frame phase, answer after 1 cycle, with the
                                                uncorrectable flag ``i_phase_read_bad``
   Settled                 Traffic monitor      Level per port. The walk of p starts only while it is high
   Cut applied             Report ingress       Level per port. The solve of p starts only while it is high
   Discovery windows       Discovery unit       Serial-number and ranging open flags per port, valid from the
                                                cycle after the cutoff until the deadline
   Unit enable             Power coordinator    Enable in, activity out (section 14.3)
   Scrub and errors        Power coordinator,   The scrub slot, injection and error report ports of section 18.11,
                           register unit        for the work RAM
   Grant records           Placer               Valid and ready with the port. Ends with ``last``
   List complete           Placer               One-cycle pulse with the port
   Abandon                 Grant output         One-cycle pulse per port
   ======================  ===================  ==================================================================

8.11 Cycle budget
-----------------

A solve of a port with E walk entries and N work entries takes about
``E + N + N + N`` cycles for the four passes, or ``E + N + N`` when the
Count phase is skipped (section 8.6), plus about 90 cycles for the Level
phase when a tier is served at level, plus the placer's tail before the
write-back. The decode stage of the work RAM (section 18.3) adds one cycle
to each of the Count, Grant and Write-back passes. The first solve after a cutoff also waits 2 cycles for its
phase entry, or until the monitor has settled if that comes later (within
36 cycles, section 12.3), and each solve start waits at most 16 cycles
for the words of its port's FIFO (section 8.1). With four coincident cutoffs and 512
walk entries and 256 work entries per port, the last list is complete
about 5,300 cycles after the cutoffs when the placer completes each list at
once. That is within the 6,000 cycles that check 1 of section 6.5 leaves
before the deadline, in a frame in which every port swaps banks as in any
other, and within the 16,000 cycles of the requirements.

8.12 Worked examples
--------------------

The examples use ``min_grant = 4``, ``mgmt_words = 3``,
``report_words = 2``, ``probe_words = 6``, ``poll_slots = 1``, X large, all
ONUs eligible and all allocations reporting.

Example 1, best-effort at level. The ONUs and entries are given in walk
order in the following table, with their Gather values.

.. table:: Example 1 entries

   =====  =====  =====  =====  =====  ====  ======  ====  ====  ===  ===  =====  ===
   ONU    h      Alloc  d      rate   at    pt      Tier  w     pg   a    c      x
   =====  =====  =====  =====  =====  ====  ======  ====  ====  ===  ===  =====  ===
   3      10     20     500    100    150   600     NA    2     0    100  50     350
   3      10     21     900    0      0     2000    BE    1     0    0    0      900
   7      23     40     300    0      0     2000    NA    4     0    0    0      300
   7      23     41     0      0      0     2000    BE    1     2    0    0      0
   9      10     60     2      0      0     2000    BE    3     0    0    0      4
   9      10     61     700    0      0     2000    BE    2     0    0    0      700
   =====  =====  =====  =====  =====  ====  ======  ====  ====  ===  ===  =====  ===

ONU 7 has ``mgmt_req`` set and a profile overhead of 20, so h = 23.
Entry 41 has its poll mark set and gets the poll grant. Entry 60 has
d = 2, raised to dm = 4. ONUs 3 and 7 are guaranteed and ONU 9 is a
sharing ONU, so ``G = 100 + 2 = 102`` and ``C = 10 + 23 + 10 = 43``.
With F = 1201 the pool is P = 1056. Catch-up is whole (K = 50, Q1 = 1006),
non-assured is whole (Dn = 650, Q2 = 356) and best-effort is at level with
Q = 356 and Db = 1604.

The best-effort entries fall into buckets ``b(900, 1) = 34``,
``b(4, 3) = 16`` and ``b(700, 2) = 31``. Bucket 29 fits
(``256 * 4 + 20480 * 3 = 62464 <= 91136``) and bucket 30 does not
(``1024 + 32768 * 3 = 99328``), so b* = 29 with ``Dbelow = 4`` and
``Wfrom = 3``. The level is ``L = floor(256 * 352 / 3) = 30037``, and the
tier shares are 117, 4 and 234 (sum 355). The leftover is R0 = 1, and the
fill gives it to entry 21, the first with room. The final grants in walk
order are 500, 118, 300, 2, 4 and 234. The records of ONU 7 carry ``mgmt``
on entry 40.

Example 2, catch-up in walk order. Three ONUs with h = 10, 13 and 10 have
one entry each: entry 1 (a = 50, c = 150, x = 200, non-assured), entry 2
(x = 100, non-assured, ONU with ``mgmt_req``) and entry 3 (a = 60, c = 0,
x = 0). Then G = 110, C = 33, and with F = 280 the pool is P = 137, below
K = 150. Entry 1 gets the catch-up part 137, and both tiers get nothing. The
sharing ONU of entry 2 has no grant and hands back 13, so R0 = 13, and the
fill gives the 13 words to entry 1 (room 213). The final grants are 200, 0
and 60, and the list has two records.

Example 3, fill with an ONU charge. The Count phase ends with R0 = 25.
In walk order, entry 50 of a granted ONU has room 8, entry 60 of ONU 6
without a grant (h = 13) has room 30, and entry 80 of ONU 8 without a grant
(h = 6) has room 50. Entry 50 gets f = 8 (R = 17). ONU 6 is charged, since
``17 - 13 = 4 >= 4``, and entry 60 gets f = 4 (R = 0). Entry 80 gets
nothing. With R0 = 20 instead, entry 50 gets 8 (R = 12), ONU 6 is passed
over because ``12 - 13 < 4``, and ONU 8 is charged and entry 80 gets
f = 6.

8.13 Assured service
--------------------

An allocation with a non-zero ``assured_rate`` is backlogged in frame n
when, at the cutoff that schedules frame n, it is enabled, its ONU is
eligible in frame n, it is walked with a demand d (section 8.3.3) of at
least ``assured_rate``, and its
refilled assured tokens are at least ``assured_rate``. A backlogged
allocation receives its assured grant ``a = assured_rate`` in frame n,
because the commit guarantees that the guaranteed load fits the free
capacity of every frame (section 6.6). Over any 8 frames in which it is
backlogged and the port's list is published complete, it therefore
receives at least ``8 * assured_rate`` words. Note that the commit does
not check ``assured_depth >= assured_rate``, and an allocation whose depth
is below its rate is never backlogged.

9. Credit
=========

The credit engine (``gdb_credit_engine``) holds an assured and a peak token
bucket for every allocation, in one credit RAM per port. Refill is lazy. An
entry holds its tokens and the frame in which they were last refilled, and
each lookup by the solver refills the buckets for the frames elapsed since
then, returns them with the allocation's SLA entry and writes them back.
The write-back of a completed solve then debits what was granted. An
allocation that is not walked costs no access.

9.1 Credit entry
----------------

Each credit RAM entry has the fields of the following table. The
initialization sweep clears every entry.

.. table:: Credit entry

   ==================  =====  ==========================================================
   Field               Bits   Meaning
   ==================  =====  ==========================================================
   ``used``            1      The entry holds tokens. When clear, both buckets count as full
   ``stamp``           16     Superframe count of the frame the tokens were refilled to
   ``assured_tokens``  20     Assured bucket, in words
   ``peak_tokens``     20     Peak bucket, in words
   ==================  =====  ==========================================================

9.2 Lookup
----------

The solver looks up an allocation with a one-cycle request on
``i_lookup_valid``, ``i_lookup_port`` and ``i_lookup_alloc``. Every request
is taken, one per cycle, and the answer is on ``o_entitle_valid`` and
``o_entitle`` (``entitlement_t``) exactly 3 cycles later, with
``o_entitle_port`` and ``o_entitle_alloc`` repeating the request.

The engine reads the allocation's active SLA entry from the register unit
for every lookup and returns it unchanged in ``entitlement_t.sla``. That
includes the weight, the tier, ``fixed_words`` and the circuit-emulation
size that the commit computes (section 6.2). The engine adds nothing to
them.

Let n be the superframe count of the frame being scheduled, which the
engine takes at the port's cutoff as the count of the cutoff cycle plus 1
(section 4.3). For an entry with ``used`` set, the elapsed count is
``e = (n - stamp) mod 65536``, and the returned tokens are

``assured_tokens' = min(assured_tokens + assured_rate * e, assured_depth)``

``peak_tokens' = min(peak_tokens + peak_rate * e, peak_depth)``

computed without overflow. For an entry with ``used`` clear, the returned
tokens are ``assured_depth`` and ``peak_depth``. A credit entry that reads
as uncorrectable is taken as the all-zero entry, with ``used`` clear
(section 18.6). The entry is then written
as given in the following table.

.. table:: Entry written by a lookup

   ======================  ==================================================================
   SLA entry               Entry written
   ======================  ==================================================================
   Enabled                 ``used`` 1, ``stamp`` n, the returned tokens
   Disabled                ``used`` 0, so the allocation starts full when it is enabled again
   Uncorrectable           No entry is written, and the answer carries the bad flag
   ======================  ==================================================================

The elapsed count is exact up to 65,535 frames. A linked allocation is
looked up in every solve of its port, and every enabled allocation is
linked by a poll at least once in every ``2^poll_log2`` frames (at most
32,768, section 7.7), so while the port is solved in every frame no entry
of an enabled allocation ages past that. A port that goes without solves
for 65,536 frames or more can refill an entry by the count modulo 65,536.
A second lookup of the same allocation for the same frame refills nothing,
because e is 0.

9.3 Reset and commits
---------------------

After the initialization sweep every entry has ``used`` clear, so the first
lookup of an allocation finds both buckets full. A commit that changes an
allocation's rates or depths leaves its entry as it is. The next lookup
refills the frames elapsed since the stamp at the new rates and caps the
result at the new depths, so tokens above a lowered depth are cut at that
lookup. A commit that disables an allocation takes effect on the entry at
the next lookup, if the allocation is still walked, and the entry then
starts full when a later commit enables it.

9.4 Debit
---------

The solver's write-back sends one ``debit_t`` per work entry on a valid and
ready stream, with ``i_debit_port`` (section 8.8). A debit of an entry with
``used`` set lowers each bucket by its debit, not below 0:

``assured_tokens = max(assured_tokens - assured_words, 0)``

``peak_tokens = max(peak_tokens - peak_words, 0)``

and leaves ``stamp`` and ``used`` unchanged. A debit of an entry with
``used`` clear changes nothing, except that a debit of an entry read as
uncorrectable writes the all-zero entry, so the error leaves the RAM.

9.5 Timing and collisions
-------------------------

Each port's credit RAM takes one lookup or debit per cycle, and each
operation reads its entry in the cycle it is taken and writes it 3 cycles
later. The ports keep RAMs of their own, because a lookup of one port and a
debit of another are taken in the same cycle. Requests that meet are resolved as given in the following table.

.. table:: Credit collisions

   ===================================================  ======================================================================
   Requests                                             Outcome
   ===================================================  ======================================================================
   Lookup and debit of one port in one cycle            The lookup is taken. ``o_debit_ready`` is low and the debit waits
   Debit of an allocation with a lookup or debit of     The debit waits until that operation has written its entry, so it
   it taken in the previous 3 cycles                    sees the result
   Lookup of an allocation with a lookup or debit of    Not allowed. The solver's walk visits each allocation once, and its
   it taken in the previous 3 cycles                    write-back follows the walk by more than 3 cycles. An assertion
                                                        checks it
   Lookup or debit of different ports                   Independent, in the same cycle
   Host read and datapath use of a credit RAM           The host waits for a cycle with no lookup or debit of that port
   ===================================================  ======================================================================

The SLA read of a lookup goes to the register unit in the cycle of the
request, on ``o_sla_read``, ``o_sla_read_port`` and ``o_sla_read_alloc``,
and the entry must be on ``i_sla_read_entry`` 2 cycles later. The answer
leaves through one add, compare and select after the last register, so the
solver should register it before further logic.

9.6 Host view
-------------

The host reads the credit window of a port (section 5.2), two words per
allocation, with the stored fields of the following table. The tokens are
those of the last refill, not refilled to the current frame. The register
unit names the port, the allocation and the word (``i_host_read_word``) and
holds the request until ``o_host_read_done``. A read is taken in a cycle in
which the port's credit RAM has no lookup or debit, and
``o_host_read_done`` is high with the 32-bit word 2 cycles after that
cycle.

.. table:: Credit window entry

   ======  ======  ================================
   Word    Bits    Field
   ======  ======  ================================
   0       19:0    ``assured_tokens``
   0       31      ``used``
   1       19:0    ``peak_tokens``
   1       31:20   ``stamp`` bits 11:0
   ======  ======  ================================

9.7 Unit ports
--------------

The ports of ``gdb_credit_engine`` are given in the following table. P is
``NUM_PORTS``.

.. table:: Credit engine ports

   ========================  =====  =====================  ==================================================
   Port                      Dir    Width                  Meaning
   ========================  =====  =====================  ==================================================
   ``i_clk``, ``i_rst_n``    in     1                      Clock, synchronous active-low reset
   ``i_enable``              in     1                      Unit enable (section 9.8)
   ``i_sleep_credit``        in     1                      Sleep of the credit RAMs (section 9.8)
   ``i_frame_status``        in     [P-1:0]                ``frame_status_t`` of each port, for n
   ``i_lookup_valid``        in     1                      Lookup request
   ``i_lookup_port``         in     2                      Its port
   ``i_lookup_alloc``        in     9                      Its allocation
   ``o_entitle_valid``       out    1                      Answer, 3 cycles after the request
   ``o_entitle_port``        out    2                      Port of the answer
   ``o_entitle_alloc``       out    9                      Allocation of the answer
   ``o_entitle``             out    ``entitlement_t``      SLA entry and refilled tokens
   ``o_entitle_bad``         out    1                      The SLA entry read as uncorrectable, with the answer
                                                           (section 18.6)
   ``i_debit_valid``         in     1                      Debit valid
   ``o_debit_ready``         out    1                      Debit taken
   ``i_debit_port``          in     2                      Its port
   ``i_debit``               in     ``debit_t``            Debit
   ``o_sla_read``            out    1                      SLA read of the active bank
   ``o_sla_read_port``       out    2                      Its port
   ``o_sla_read_alloc``      out    9                      Its allocation
   ``i_sla_read_entry``      in     ``sla_entry_t``        SLA entry, 2 cycles after the read
   ``i_sla_read_bad``        in     1                      Columns 0 to 4 of the entry hold an uncorrectable lane,
                                                           with the entry (section 6.9)
   ``i_host_read_valid``     in     1                      Credit window read, held until answered
   ``i_host_read_port``      in     2                      Its port
   ``i_host_read_alloc``     in     9                      Its allocation
   ``i_host_read_word``      in     1                      Word of the entry
   ``o_host_read_done``      out    1                      Answer pulse
   ``o_host_read_data``      out    32                     Window word (section 9.6)
   ``o_host_read_error``     out    1                      With the answer pulse: the entry read as uncorrectable,
                                                           so the data are 0 (section 18.6)
   ``o_active``              out    1                      The engine has work in this cycle (section 9.8)
   ``o_init_done``           out    1                      The initialization sweep has ended
   Scrub and error ports                                   Scrub slot, injection and error report ports
                                                           (section 18.11)
   ========================  =====  =====================  ==================================================

9.8 Enable and RAM sleep
------------------------

The credit engine changes its flops and accesses its credit RAMs only in
cycles in which ``i_enable`` is high. While it is low, the answer and host
read outputs hold their values. ``o_active`` is high in every cycle in
which the engine must change a flop or access a RAM, as given in the
following table, and low in every other cycle. It depends on the engine's
flops and on its inputs in the same cycle, never on ``i_enable``.

.. table:: Credit engine activity

   =================================================  ================================================
   Condition                                          Work done in the cycle
   =================================================  ================================================
   The initialization sweep runs                      Credit RAM clears
   A lookup or debit is taken                         Credit RAM read
   One of the 3 cycles after a lookup or debit        Pipeline stages, and the RAM write in the third
   A cutoff strobe of any port                        Frame n of the port
   ``i_host_read_valid`` is high                      Credit RAM read and answer
   A cycle of a scrub slot (section 18.7)             Scrub or injection read and write
   One of the 2 cycles after the data of a counted    Error report stages (section 18.9)
   read leave a credit RAM
   =================================================  ================================================

``i_enable`` must be high in every cycle in which ``o_active`` is high, and
``i_sleep_credit`` must be low in every cycle in which ``i_enable`` is high.
The power coordinator meets both by enabling the engine while the engine or
the solver is active and waking the credit group with it (sections 14.3
and 14.4). A lookup or debit while ``i_enable`` is low is an assertion
failure, because the engine could not take it. A debit that waits for its
hazard (section 9.5) needs no enable of its own, because the operation it
waits for keeps the engine active.

9.9 Reset
---------

Reset ends every operation in flight, and the initialization sweep
(section 17.2) writes 0 into every entry. Until the sweep ends
``o_debit_ready`` is low and lookups are not allowed.

10. Placement
=============

The timeline placer (``gdb_placer``) turns the grant records of one solve
into the grant list of the scheduled frame. It lays the port's reserved
windows and the ONU bursts on the receive timeline of that frame, gives
each grant its transmit start, and writes the entries into the list buffer
that the grant output has open for the port (section 11). One solve is
placed at a time, in the order in which the solver serves the ports.

10.1 Receive timeline
---------------------

The receive timeline of a scheduled frame is the word positions 0 to
``FRAME_WORDS - 1`` at which upstream words reach the OLT. All placement
rules work on this timeline. A grant whose first payload word is received
at position r carries the transmit start

``start = r + eqd_max - eqd[o]``

where ``eqd_max`` is the port's setting and ``eqd[o]`` the live
equalization delay of the grant's ONU. Because a delay cannot exceed
``eqd_max`` (section 5.5), the start lies in 0 to
``FRAME_WORDS - 1 + eqd_max`` and fits the 18-bit field. Any receive
position can be used. A change of ``eqd[o]`` moves the starts of the ONU's
grants but not their receive positions, so it cannot push a burst into a
window.

Let n be the superframe count of the scheduled frame (section 4.3). The
placer takes n, the port settings, the profiles, the discovery state of
section 13 and the latched hints of section 7 at the start of the solve and
uses them throughout. The live state cannot change during a solve
(section 5.5).

10.2 Burst layout
-----------------

A burst of ONU o is received as one contiguous run of words. It starts with
the overhead of o's profile, ``h = guard + preamble + delimiter``. When the
burst carries the ONU's management slot, ``mgmt_words`` follow the
overhead. The payload of the burst's grants follows, back to back in list
order, each grant taking its size. The first payload word of a grant is its
receive position r.

A grant's size covers all that the allocation sends in it. When the report
flag is set, the allocation's report is sent in the last ``report_words``
words of the grant, and those words are part of the size, so the placer
adds nothing for the report flag. The management words are not part of a
grant. They are counted once per ONU and frame, in the ONU's first burst
only, and the ``mgmt`` flag is set on the first grant of that burst. The
burst of a window (section 10.4) carries no management slot.

A burst with grants of sizes w1 to wk therefore occupies
``h + m + w1 + ... + wk`` words, where m is ``mgmt_words`` for the ONU's
first burst when it carries the slot and 0 otherwise. The first word of the
burst is received at ``rx_position - m - h`` of its first entry.

10.3 Reserved items
-------------------

The reserved items of the scheduled frame are the windows that are
reserved in it and the discovery windows that are open in it. No burst may
overlap a reserved item.

A window table entry with ``enable`` set is reserved in frame n when
``n mod 2^period_log2 == phase``. This holds for fixed and
latency-critical windows alike, and a window is reserved whether or not it
is granted. A window whose phase does not match is free space in that
frame, and dynamic bursts may be placed over it.

In a discovery frame (section 13.1) the serial-number window occupies
``serial_start`` to ``serial_start + serial_size - 1``. When a ranging
command was taken, the ranging window occupies ``ranging_start`` to
``ranging_start + ranging_size - 1``. In other frames both are free space.
The commit keeps windows and discovery windows apart and inside the frame
(section 6).

The window walk takes the enabled window table entries in index order,
which is ascending start, and merges the open discovery windows into it by
start. A discovery window is taken before a window with a larger start,
and the serial-number window before the ranging window when it starts
first. This walk order is the order of the window and discovery entries in
the list. A window whose word reads as uncorrectable gives no entry, and
the gap between its readable enabled neighbours becomes reserved items
around the open discovery windows in it (section 18.6). The walk reads
every word of the port's window table, and a word that reads as
uncorrectable starts or extends a gap whatever its ``enable`` bit holds,
because that bit cannot be read either.

10.4 Window entries
-------------------

Each enabled window gives one list entry in each frame. The ONU o of a
window is the ``onu`` field of its window table entry, and h is the
overhead of o's profile. The entry is evaluated as given in the following
table.

.. table:: Window entry evaluation

   ===============  =====================================================================
   Item             Value
   ===============  =====================================================================
   Size, fixed      ``size - h`` of the window entry
   Size, latency    ``min(hint, size - h)``, where hint is the latched hint of the
   critical         window's allocation for frame n (section 7), 0 when there is none
   Receive          ``start + h`` of the window entry
   position
   Start            Section 10.1 with the live ``eqd[o]``
   Granted          The window is reserved in frame n, o is eligible in frame n
                    (section 14.1) and the size is not 0
   ===============  =====================================================================

A fixed window, circuit emulation included, is granted the whole window
less the overhead. The commit checks that this is at least the allocation's
fixed or circuit-emulation size (section 6). A window that is not granted
gives a placeholder entry, with ``placeholder`` set and all other fields
evaluated as in the table, so that a fallback can grant it later
(section 11.4). When the ONU entry of o reads as uncorrectable, the
window is not granted and its placeholder has size 0, so that no fallback
grants it, and the records of o are dropped (section 18.6). Such a
placeholder has ``profile`` 0, and its receive position and start take h
as the overhead of profile 0, because o's own profile cannot be read. It
is still a reserved item in exactly the frames in which section 10.3
reserves the window, so no burst is placed over the window then.
Placeholders are not streamed and are not bursts for the supervisor.

10.5 Placing the ONU bursts
---------------------------

The solver delivers its grant records in walk order, grouped by ONU
(section 8). A group is the records from one with ``onu_first`` set up to
the next such record. The placer keeps a cursor c, the first free receive
position, which starts at 0, and the next reserved item R, which starts at
``R.start`` and ends before ``R.end = R.start + R.size``. When no reserved
item is left, ``R.start`` is ``FRAME_WORDS``.

A record of s words (s greater than 0) is placed as follows. If an open
burst of its ONU precedes it, the header length d is 0. Otherwise the
record opens a burst and d is ``h + m``, with m as in section 10.2. Let
``r = c + d`` and ``a = R.start - r``.

- Fit: if ``r + s <= R.start``, the record is written as one entry at
  receive position r, and c becomes ``r + s``.
- Cut: otherwise, if ``a >= min_grant``, the first a words are written as
  one entry at r, which closes the burst. The rest is carried past R with
  ``s = max(s - a, min_grant)``.
- Move: otherwise nothing is written, the open burst is closed, and the
  whole record is carried past R. When the record was to open the ONU's
  first burst, its management slot is carried with it.

Carrying a record past R writes R's entry, sets c to ``R.end`` and takes
the next reserved item. The carried record is then placed again by the same
rules in a new burst with its own overhead, so it can be cut or moved again
at the next item. A record that is cut keeps its report flag on its last
piece only, and its management flag on its first piece only. The pieces of
one record share its allocation, and each piece has its own receive
position and start.

A record of 0 words is not placed. The solver sends one only to end a
solve that has no grant, with ``last`` set. After the record with ``last``
set has been placed, the remaining reserved and placeholder items are
written in walk order and the list is complete.

When no reserved item is left and ``r + s > FRAME_WORDS``, the record
cannot be placed (section 10.9).

10.6 Loss at a split point
--------------------------

A split point is a run of reserved items with no free word between them.
The words lost at one split point are at most

``h_max + mgmt_words + min_grant - 1``

where ``h_max`` is the largest overhead of the port's profiles. A cut
costs one overhead and the raise of the last piece, at most
``h_max + min_grant - 1``. A move within a burst leaves fewer than
``min_grant`` idle words and costs one overhead. A move of a burst before
it opens leaves fewer than ``h + m + min_grant`` idle words and costs no
extra overhead. The free capacity of sections 6.6 and 8 must reserve this
loss for each split point, so that the groups placed by the rules above end
inside the frame.

10.7 List order and marks
-------------------------

Entries are written at indices 0, 1, 2 and onward, in the order in which
the rules above produce them. Reserved items are written when the cursor is
carried past them or at the end of the list. A window that is not reserved
in the frame is written as soon as all items before it in walk order have
been written, so it follows the entry of the reserved item before it, or
opens the list. All other entries are therefore in ascending receive
position, and the entries of one burst are consecutive.

An entry's ``first_of_burst`` is set when it is a window, serial-number or
ranging entry, or when it opens a burst. Its ``last_of_burst`` equals the
``first_of_burst`` of the next entry in the list, and is set on the final
entry. Window, placeholder and discovery entries thus have both marks set.

10.8 Entry fields
-----------------

The fields of each kind of entry are given in the following table. The
``frame_tag`` of each entry is ``n mod 16``, and ``fallback`` is 0 in the
entries the placer writes.

.. table:: List entry fields written by the placer

   ================  ===================  =====================  ====================  ====================
   Field             Dynamic              Window                 Serial-number         Ranging
   ================  ===================  =====================  ====================  ====================
   ``kind``          0                    1                      2                     3
   ``alloc``         Record               Window entry           0                     0
   ``onu``           Record               Window entry           0                     Ranging ONU
   ``size``          Piece size           Section 10.4           ``serial_size``       ``ranging_size``
   ``rx_position``   r                    ``start + h``          ``serial_start``      ``ranging_start``
   ``start``         ``r + eqd_max -      ``rx_position +        ``serial_start +      ``ranging_start +
                     eqd[o]``             eqd_max - eqd[o]``     eqd_max``             eqd_max``
   ``profile``       ONU entry            ONU entry, 0 when it   0                     ONU entry, 0 when it
                                          is bad                                       is bad
   ``report``        Section 10.5         0                      0                     0
   ``mgmt``          Section 10.2         0                      0                     0
   ``placeholder``   0                    Not granted            0                     ONU entry bad
                                                                                       (section 18.6)
   ``window``        0                    Window index           0                     0
   ``period_log2``   0                    Window entry           0                     0
   ``phase``         0                    Window entry           0                     0
   ================  ===================  =====================  ====================  ====================

10.9 Faults
-----------

The commit and the solver reserve the losses of section 10.6 and one entry
for each window, split point, discovery grant and record (section 6), so
the two faults below cannot occur in a valid configuration. Each is
checked by an assertion in simulation and handled in the hardware as
follows.

- Truncation: a record cannot be placed before the end of the frame. It is
  not written, and the later records of the solve are dropped as well. The
  remaining reserved and placeholder items are still written.
- Overflow: an entry would be written at index ``GRANTS_PER_LIST`` or
  above. It is dropped, and so are the later entries of the solve.

In both cases the list is still completed with the entries written, and
the placer fault event of the port (section 5, event 15) is pulsed once
per solve, in the cycle after its first fault. A gap reserved for an
uncorrectable window word takes capacity that the solve counted, so a
truncation can follow it in a valid configuration. It is handled the same
way. The simulation assertion allows a truncation from the cycle after
the window walk takes the first uncorrectable window word of the solve
until the next solve start, and nowhere else. A truncation cannot come
earlier in such a solve, because a record is judged against the frame end
only after the walk has written its last item. An uncorrectable ONU entry
does not relax the assertion, because its windows keep their spans and
its dropped records only free capacity.

10.10 Abandon
-------------

When the grant output abandons a port's solve (section 11.3), the placer
stops placing it at once, writes nothing more for it and does not complete
its list. Records of the abandoned solve that are still offered are taken
and dropped.

A solve start discards every record and entry of earlier solves that the
placer still holds, so no gap is needed between an abandon and the next
start. A new solve can start in the cycle after an abandon, and its first
record can be offered in the cycle of its start.

10.11 Table reads
-----------------

The reads of one solve and what each counts in the error counters of
section 18.9 are given in the following table. A read of a table copy
that finds a lane uncorrectable also requests its repair (section 18.7),
and an ONU whose
entry is read several times in a solve counts a bad lane on every read.

.. table:: Table reads of a solve

   ==============  ======================================================  ====================================
   RAM             Reads                                                   Lanes counted
   ==============  ======================================================  ====================================
   Window copy 0   One for every window index of the port, enabled or      Both lanes of the window's word
                   not, in index order
   ONU copy 1      One for every enabled window whose word reads clean     The lane of the ONU
                   or corrected, one for the ranging ONU when the ranging
                   window is open, and one for every record with
                   ``onu_first`` set
   Hint            One for every enabled window whose word reads clean     As section 18.9 gives, only when the
                   or corrected                                            allocation has a hint for the cutoff
   ==============  ======================================================  ====================================

11. Grant output
================

The grant output (``gdb_grant_output``) holds two list buffers per port of
``GRANTS_PER_LIST`` entries each. The placer builds a port's next list in
one buffer while the other keeps the port's last good list. At the port's
deadline the grant output publishes the new list, or a fallback list made
from the last good one, and streams it to the port's framer.

11.1 List buffers
-----------------

Each port has two list buffers of its own, because the framer streams of
the four ports read their buffers in the same cycles. A list is good when
its build was complete at the deadline. The last good list of a port is the
good list published most recently. The free buffer is
the buffer that does not hold the last good list, and after reset, when
there is no good list, it is buffer 0.

A build of port p opens when the solver starts p's solve, and the placer
then writes into p's free buffer. A solve start in the deadline cycle, or
while the port is out of sync, opens no build. The build is closed by its
completion, by the port's deadline or by an abandon. Entry writes and the
completion of port p are taken only while p's build is open and are
ignored otherwise, so a late build cannot reach the last good list.

A build is complete when the placer reports its list complete, with its
number of entries, no later than the deadline cycle. A completion in the
deadline cycle counts.

The first good list after reset is therefore built in buffer 0, and every
later good list in the buffer that the good list before it does not hold,
so the k-th good list after reset is in buffer ``(k - 1) mod 2``. A missed
deadline, a fallback and an entry that reads as uncorrectable change none
of this. A list in which the stream meets an uncorrectable entry stays the
last good list, a fallback after it reads the same buffer and meets the
same entry, and the next build opens on the other buffer.

The list buffers are protected RAMs (section 18), so the grant output has
the scrub slot, injection and error report ports of section 18.11. The
grant output sweeps its buffers in the first 256 cycles of the
initialization sweep, one entry of every buffer per cycle, and holds
``o_list_write_ready`` low while an open build would write during it, so a
list write waits for the sweep's end. A build cannot open during the
block's sweep, so this matters only for the grant output on its own.

11.2 Publish and stream
-----------------------

At the deadline of frame k of port p, the grant output publishes the list
that governs frame k+1, with superframe count ``n = c + 1`` where c is the
count in the deadline cycle. When the build is complete, its buffer holds
the new last good list, which is published as it was built. Otherwise the
list is a fallback (section 11.3).

A published list is streamed on ``o_grant_data[p]`` in index order, one
entry per cycle under valid and ready. Placeholders are not streamed, and
a fallback streams only the entries that section 11.4 grants. An entry
that reads as uncorrectable is not streamed, nor is any later entry up to
the next entry that reads clean or corrected with ``first_of_burst`` set.
When the entry just before a bad entry is streamed, it is streamed with
``last_of_burst`` set, so its burst ends there. An entry is therefore
offered only after the read of the next entry of the list has returned,
or when it is the final entry (section 18.6).
``o_grant_last[p]`` is high with the final streamed entry, and
``o_grant_fallback[p]`` equals the ``fallback`` bit of the entry, which is
set in all entries of a fallback list. A list with no entry to stream gives
no transfer at all.

While ``o_grant_valid[p]`` is high and ``i_grant_ready[p]`` is low, the
data, last and fallback outputs hold their values. Each list entry takes
one cycle of the stream, streamed or not, so with ready held high a list of
e entries has been offered within ``e + 8`` cycles after the deadline. A
cycle in which the burst supervisor reads the buffer being streamed
(section 11.5) adds one cycle.

11.3 Missed deadline
--------------------

When the build of port p is not complete at the deadline, the grant output
pulses the port's abandon to the solver and the placer in the deadline
cycle, closes the build and pulses the fallback published event of the
port (section 5, event 14). The event is pulsed at every such deadline,
whether or not a fallback list can be published. The solver and the placer
drop the solve at once, and nothing of it is written back (section 8).

The fallback list is the last good list, stripped to its window entries
and evaluated again for frame n as given in section 11.4. The last good
list itself is never changed, so a fallback can follow any number of
missed deadlines in a row, each evaluated for its own frame. Without a
last good list, which is the case until the first good list after reset,
a missed deadline publishes nothing.

The fallback keeps the windows, sizes, receive positions and profiles of
the last good list even when a commit has changed the tables since, so the
windows of one fallback list never overlap. A window that a commit has
added since the last good list is not granted until the next good list.

11.4 Fallback evaluation
------------------------

Each entry of the last good list is read in index order while the fallback
streams. The entry is streamed when all of the following hold:

- its ``kind`` is 1 (window),
- ``n mod 2^period_log2 == phase`` with the entry's own fields,
- its ONU is eligible in frame n (section 14.1), with the ONU entry and the
  live state as they stand when the entry is read,
- its ``size`` is not 0,
- neither the entry nor the ONU entry of the fallback copy reads as
  uncorrectable (section 18.6).

An entry that reads as uncorrectable costs its own entry only, because
every entry that a fallback streams is a window entry with both marks set,
so the burst rule of section 11.2 drops nothing after it. Its ONU is not
read from the fallback copy, since the index is part of the bad entry, so
it counts nothing there and requests no repair. The burst supervisor reads
it as a placeholder (section 11.5).

The streamed word is the entry's grant with the changes listed in the
following table. Every other field, the latency-critical size included,
is that of the last good list.

.. table:: Fields changed by the fallback

   ===============  ===========================================================
   Field            Value
   ===============  ===========================================================
   ``start``        ``rx_position + eqd_max - eqd[o]``, with the live
                    ``eqd[o]`` and the active ``eqd_max`` when the entry is read
   ``frame_tag``    ``n mod 16``
   ``fallback``     1
   ===============  ===========================================================

The entries are evaluated in index order, up to eight streamed entries
ahead of the word on ``o_grant_data[p]``. A write of the ONU live state of
p that lands while the fallback streams therefore takes effect part way
through the list: the entries of the written ONU up to some index are
evaluated with the old value, and the later ones with the new value. The
``eqd``, ``power`` and ``awake`` fields count alike, so the write can change
a streamed ``start`` or whether an entry is streamed at all. Let w be the
cycle in which a host write ends with ``PREADY``, or the cycle after a
ranging or awake write is applied. The limits of the switch are given in
the following table.

.. table:: Live-state write during a fallback stream

   ===============================================================  =================================
   Entry of the written ONU                                         Value used
   ===============================================================  =================================
   Up to the last entry streamed in cycle w or before               Old
   After that, up to the eighth entry streamed after cycle w        Old or new, switching only once
   After the eighth entry streamed after cycle w                    New
   ===============================================================  =================================

The host write hold of section 5.5 ends when the solve is abandoned, so a
live-state write of p that waits at p's deadline lands at the start of the
fallback stream. A host that needs one value throughout a fallback list
must not write the live state of p between p's deadline and the end of p's
stream, and must have no such write waiting at the deadline. With
``i_grant_ready[p]`` held high the stream ends within the bound of section
11.2. Ranging and awake writes are not held during the stream, so they can
still split a fallback list.

11.5 Governing list
-------------------

A published list governs the frame that starts at the next frame start of
the port. A frame for which nothing was published has no governing list,
and neither has the frame in which the port acquires sync (section 15.4),
so a list published before the port lost sync governs no frame.
A list stays unchanged from its publication until the first build of the
port that opens after the end of the frame it governs, so the burst
supervisor can finish that frame after it ends (section 15.4).

The burst supervisor reads the list of the current frame or of the
previous frame by index, one entry per cycle, with the read data valid in
the next cycle. An entry of a frame governed by a fallback list reads with
``fallback`` set, and with ``placeholder`` set unless it was streamed. An
entry that reads as uncorrectable is given to the supervisor with
``placeholder`` set, and the supervisor groups the entries after it as
section 15.2 gives. Its
other fields read as stored in the last good list. A supervisor read of a
buffer is served first. A placer write or a stream read of the same buffer
in that cycle waits one cycle.

11.6 Late streams
-----------------

A framer may hold ready low for any time. A stream that has not ended at
the next frame start goes on to its end, and its list governs that frame
as usual. When the next deadline publishes while the previous stream of
the port is still running, the new list is streamed after the final entry
of the old one.

When a build opens on a buffer that is still being streamed, the stream
stops without ``o_grant_last``, and at most eight entries fetched before
the build opened are still delivered. A stream waiting to start on that
buffer is dropped. This takes a framer that holds a list for more than a
frame.

11.7 Port without frame timing and reset
----------------------------------------

A port that is disabled or out of sync has no deadline and publishes
nothing (section 4.4). A stream that has begun finishes. When the port
leaves sync while its build is open, the build is closed and the abandon is
pulsed in that cycle. The last good list is kept for a later fallback.

After reset no port has a last good list, a build, a governing list or a
stream, and all ``o_grant_valid`` outputs are low. The first list
published after reset is the first good list, because a missed deadline
before it publishes nothing.

No port is in sync during the initialization sweep (section 17.2). Reset
leaves every port out of sync and the sweep clears the active bank, so
every port is disabled (section 4.6), and ``in_sync`` is low while a port
is disabled. Only a commit can enable a port, and the commit register
cannot be written before the sweep ends, because an APB transfer is held
until then. The grant output therefore sees no deadline, frame start,
solve start or list write of any port during its sweep, and its list
buffers are cleared before a build can write them.

12. Traffic monitor
===================

An allocation whose active SLA entry has ``reporting`` low sends no
reports. The traffic monitor (``gdb_traffic_monitor``) estimates its demand
from the usage events of the port's burst receiver, which give the granted
and the used words of every grant. The solver takes the estimate in place
of the occupancy.

12.1 Usage events
-----------------

A usage event is a burst-event word of kind ``USAGE``. ``alloc`` names the
allocation, ``value_a`` is the granted payload g and ``value_b`` the used
payload u, both in words. ``rx_tag`` and ``onu`` are not used by the
monitor. The burst-event stream is split by kind as given in section 15.1,
and usage events enter the port's usage FIFO. An event whose ``onu`` or
``alloc`` is out of range is dropped and counted by the router and never
reaches the monitor (section 16.1). At the default sizes neither field
can be out of range.

An event with g = 0 or u > g is malformed (section 16). It is taken like
any other event, dropped without entering the FIFO, and counted as a
burst-event error of the port in the cycle after it was taken.

An event is applied when the allocation's copied ``enable`` bit is set and
its copied ``reporting`` bit is clear. An event for a disabled or reporting
allocation is dropped without being counted when it leaves the FIFO. The
monitor keeps these two bits per allocation as one monitored bit, taken
from the configuration copy that the register unit sends after every bank
swap (section 7.12). Until its copy word arrives an allocation keeps its
old bit. A copy word and an event of the same allocation that leaves the
FIFO in the same cycle meet as in section 7.11: the event uses the bit as
it was before the cycle.

12.2 Estimate
-------------

Each allocation has a 24-bit unsigned estimate E in the port's estimate
RAM, held in sixteenths of a word (20 integer bits, 4 fraction bits). The
initialization sweep clears it, and a commit leaves it as it is. The grant
was fully used when u = g. The monitor forms a target X and a shift k as
given in the following table.

.. table:: Estimate update

   ================  =================  =====  ==========================================
   Grant             Target X           k      Effect
   ================  =================  =====  ==========================================
   Fully used        32 * g             1      Raised halfway to twice the grant
   Not fully used    16 * u             2      Moved a quarter of the way to the use
   ================  =================  =====  ==========================================

With the step ``S = |X - E| >> k``, the new estimate is

- ``E + S`` when X > E,
- ``E`` when X = E, or when X < E and the grant was fully used,
- ``E - S`` when X < E and the grant was not fully used.

So a fully used grant never lowers the estimate, and the magnitude of every
step is truncated. X is at most 2,097,120 and E never exceeds the larger of
its old value and X, so no sum overflows 24 bits. The demand that the
solver takes is ``floor(E / 16)``.

As an example, an estimate of 0 fed by a fully used probe grant of 8 words
becomes 128 (8 words). A second fully used grant of 8 words gives
``128 + ((256 - 128) >> 1) = 192`` (12 words). A following grant of 12 words
of which 2 are used gives ``192 - ((192 - 32) >> 2) = 152`` (9 words).

12.3 Event FIFO and RAM access
------------------------------

Each port has a usage FIFO of ``USAGE_FIFO_DEPTH`` (32) events. Its ready
is high while the FIFO had room in the previous cycle, and low during the
initialization sweep. When the event at the head of the burst-event stream
is a usage event and the FIFO is full, the stream's ready is low
(section 15.1). The monitor applies the events of a port in the order of
acceptance, at most one per cycle, with one read and one write of the
estimate RAM per event. An event taken in cycle t leaves the FIFO in cycle
t + 1 at the earliest, its RAM word is registered in cycle t + 2, the new
estimate is formed in cycle t + 3 and written at the end of cycle t + 4.
Events of one allocation that follow each other closely are applied in
order without a gap, because the estimate being formed or written is
passed on to the next event.

The events of port p are held while the solver's ``gather_busy`` of p is
high, from p's cutoff cycle until p's Gather phase has read every estimate
or p's solve is abandoned. The events that were in the FIFO before the
cutoff cycle are still applied during the hold, and events taken in the
cutoff cycle or later wait for its end. ``o_settled[p]`` is high from the
cycle in which the last of the earlier events has been written until the
hold ends. It rises within ``USAGE_FIFO_DEPTH + 4`` cycles (36) of the
cutoff, and the solver must not read p's estimates before it. So the
solver reads the estimates as they stood after every event taken before the
cutoff cycle, and the reference model needs no cycle timing to know them.
The solver starts the walk of p only while ``o_settled[p]`` is high
(section 8.1).

The ports do not show the cycle in which the hold ends, but it is bounded.
The Gather phase reads the estimate of every walk entry, including each
entry whose allocation is enabled, does not report and names the ONU it is
walked under (section 8.3.3), whether or not that ONU is eligible, and it
reads it in the cycle in which the entry arrives or later. The walk starts 2 cycles after the
cutoff at the earliest, when the free capacity is formed (section 8.1), and
its first entry arrives 3 cycles after the start at the earliest (section
7.8), so entry i of the walk, counted from 0, arrives in cycle ``c + 5 + i``
or later, where c is the cutoff cycle. The bounds of the hold are given in
the following table, with i the last walk entry that reads an estimate.

.. table:: End of the usage-event hold

   ======================================  ==========================================================
   Event taken in cycle                    Treatment
   ======================================  ==========================================================
   c to ``c + 4 + i``, or c alone when     Held
   no entry reads an estimate
   After that, up to the deadline cycle    Held or applied at once
   of p or its first cycle without sync
   Later                                   Applied at once, after the events held
   ======================================  ==========================================================

A solve abandoned in Gather at its deadline walks to its end (section 8.9),
and its hold can then last past the deadline. The events are applied in the
order of acceptance wherever the hold ends, and the solve never reads an
event taken from the cutoff on, so the estimates and the list do not depend
on the end of the hold. A host read of the estimate window shows it: from
the cutoff until ``USAGE_FIFO_DEPTH + 4`` cycles after the last cycle of
the table's middle row, or after the end of such a walk, a read of an allocation's estimate returns its
value after every event taken before the cutoff and after any leading part
of the events taken from the cutoff on.

Each port has an estimate RAM of its own, because the usage events of the
four ports are applied in the same cycles. Access to a port's estimate RAM
has the priority solver, then monitor, then host. Because the monitor is held while its port's Gather phase runs, the
solver and the monitor never contend for one RAM. A solver lookup names the
port and the allocation, and the estimate E (all 24 bits) is on
``o_lookup_estimate`` in the next cycle, or 0 when the estimate reads as
uncorrectable. The solver looks up the estimate of every walk entry, and
takes E as the demand only for an entry whose SLA entry reads clean or
corrected, is enabled, does not report and names the ONU that the entry is
walked under. It tells the monitor so on ``i_lookup_used``, 4 cycles after
the lookup, and only such a lookup counts its errors (section 18.9). The
monitor is active in the cycle after every lookup, which clears its
lookup stage. A host read waits for a cycle in
which the port's RAM has no other read, and is answered in the next cycle
(section 12.6). An estimate that reads as uncorrectable is taken as 0 by
the solver and by the event being applied, which writes its new estimate
whole (section 18.6).

12.4 Activation
---------------

An allocation that the solver unlinks because its estimate is 0 sends no
reports and would never be walked again. It is polled (section 7) and
receives a probe grant of ``port_cfg_t.probe_words``, whose usage event
raises the estimate. After every applied event whose new estimate has
``floor(E / 16) > 0``, the monitor marks the allocation for an activation
into the port's ingress FIFO, the FIFO that also holds the reports and is
frozen from the cutoff until the solve's write-back ends (section 7). An
activation links an unlinked, enabled, non-reporting allocation at the tail
of its ONU without a poll mark, and does nothing to a linked one.

Each port has one mark per allocation. A mark set while the allocation is
already marked merges with it, so the estimate pipeline never waits for the
ingress. The monitor offers one activation at a time on its activation
stream. When the offer is free or taken, it takes the next one from a
released port, in turn from the port after the last one offered, and
within that port the marked allocation with the lowest index. The offer is made at the earliest in the
cycle after the mark is set, two cycles after the estimate is written, and
it is held until the ingress takes it, even if the port is frozen in the
meantime. When a report and an activation of one port reach the ingress
FIFO in the same cycle, the report is written first (section 7.11).

A port is released when it is outside its hold, which runs from its
cutoff cycle through its deadline cycle. Release is judged in the cycle in
which the monitor takes the allocation for its offer, the cycle before the
offer is made. An allocation taken in the cycle before its port's cutoff
is therefore offered in the cutoff cycle, and counts as offered before the
cutoff (section 7.5). The marks of a port in its hold
wait and compete from the cycle after its deadline, so the allocations
marked during the hold are offered lowest index first from two cycles
after the deadline. The solver's ``busy`` plays no part. An offer taken
while the ingress is still frozen waits in the FIFO, and the ingress
applies it after every word it held (section 7.5). A port that leaves sync
ends its hold in the same way, so its marks are offered from two cycles
after the first cycle without sync. Reset ends every hold.

12.5 What the solver reads
--------------------------

For a non-reporting allocation the Gather phase takes ``floor(E / 16)`` as
the demand. The staleness limit, the frame tags and the in-flight grant of
section 7 do not apply to it. A polled non-reporting allocation whose
demand is 0 receives a probe grant of ``port_cfg_t.probe_words`` words.

12.6 Host view
--------------

The host reads the estimate window of a port (section 5.2), two words per
allocation, with the fields of the following table.

.. table:: Estimate window entry

   ======  ======  ======================================
   Word    Bits    Field
   ======  ======  ======================================
   0       23:0    Estimate E in sixteenths of a word
   1       19:0    Demand ``floor(E / 16)``
   ======  ======  ======================================

Requests that meet on an estimate are resolved as given in the following
table.

.. table:: Monitor collisions

   ===================================================  ================================================================
   Requests                                             Outcome
   ===================================================  ================================================================
   Solver lookup and an event of the same port          The lookup reads, and the event leaves the FIFO a cycle later
   Host read and any other read of the port's RAM       The host read waits for a cycle without another read
   Host read and the write of the same estimate         The read returns the old value when both fall in one cycle
   Two events of one allocation back to back            Applied in order, the second sees the first's estimate
   Event taken in the cutoff cycle                      Applied after the hold (section 12.3)
   Copy word and an event of one allocation             The event uses the bit as it was before the cycle
   ===================================================  ================================================================

12.7 Unit ports
---------------

The ports of ``gdb_traffic_monitor`` are given in the following table. P is
``NUM_PORTS``.

.. table:: Traffic monitor ports

   ===========================  =====  ==================  =================================================
   Port                         Dir    Width               Meaning
   ===========================  =====  ==================  =================================================
   ``i_enable``                 in     1                   Unit enable (section 14.3)
   ``i_sleep``                  in     1                   Sleep of the estimate group (section 14.4)
   ``o_active``                 out    1                   The unit needs its enable in this cycle
   ``i_frame_status``           in     [P-1:0]             ``frame_status_t`` of each port
   ``i_gather_busy``            in     [P-1:0]             Solver ``gather_busy``, the event hold
   ``o_settled``                out    [P-1:0]             Events taken before the cutoff are written
   ``i_usage_valid``            in     [P-1:0]             Usage event from the burst-event router
   ``o_usage_ready``            out    [P-1:0]             Usage FIFO had room in the previous cycle
   ``i_usage_event``            in     [P-1:0][63:0]       ``burst_event_t`` of kind ``USAGE``
   ``o_usage_error``            out    [P-1:0]             Malformed usage event, one pulse each
   ``i_sla_copy_valid``         in     1                   Configuration copy word (section 7.12)
   ``i_sla_copy_port``          in     2                   Its port
   ``i_sla_copy_alloc``         in     9                   Its allocation
   ``i_sla_copy_enable``        in     1                   ``enable``
   ``i_sla_copy_reporting``     in     1                   ``reporting``
   ``i_lookup_valid``           in     1                   Solver estimate lookup
   ``i_lookup_port``            in     2                   Its port
   ``i_lookup_alloc``           in     9                   Its allocation
   ``o_lookup_estimate``        out    24                  Estimate E, the cycle after the lookup, 0 when it
                                                           reads as uncorrectable
   ``i_lookup_used``            in     1                   The solver took E of the lookup 4 cycles earlier
                                                           (section 12.3)
   ``o_activate_valid``         out    1                   Activation offer
   ``i_activate_ready``         in     1                   Activation taken by the ingress
   ``o_activate_port``          out    2                   Its port
   ``o_activate_alloc``         out    9                   Its allocation
   ``i_host_read_valid``        in     1                   Estimate window read, held until answered
   ``i_host_read_port``         in     2                   Its port
   ``i_host_read_alloc``        in     9                   Its allocation
   ``o_host_read_done``         out    1                   Answer pulse
   ``o_host_read_data``         out    64                  Window entry, word 1 in bits 63:32
   ``o_host_read_error``        out    1                   With the answer pulse: the estimate read as
                                                           uncorrectable, so the data are 0 (section 18.6)
   Scrub and error ports                                   Scrub slot, injection and error report ports
                                                           (section 18.11)
   ===========================  =====  ==================  =================================================

12.8 Reset
----------

Reset empties the usage FIFOs, clears every monitored bit and activation
mark, withdraws the activation offer and ends every hold. The
initialization sweep then writes the all-zero codeword into every
estimate. Until it ends the
usage readies are low and host reads wait.

13. Discovery and ranging
=========================

The discovery unit (``gdb_discovery``) opens two quiet windows on a port in
its discovery frames. In the serial-number window every ONU that is not yet
registered may answer. In the ranging window one ONU named by the host sends
a burst from which the burst receiver measures its equalization delay. The
unit writes the result into the ONU's live state (section 5) and marks the
ONU ranged.

13.1 Discovery frames
---------------------

Each port has an 8-bit discovery counter c, cleared by reset. Let D be
``port_cfg_t.discovery_period``. At every cutoff of the port, the frame
being scheduled is a discovery frame when D is not 0 and c = 0. The counter
is then updated to ``c + 1`` when ``c + 1 < D``, and to 0 otherwise. With
D = 0 no frame is a discovery frame and c is held at 0.

So with D = 1 every frame is a discovery frame, and with D = 8 every eighth
scheduled frame is one. The first cutoff after reset with D not 0
schedules a discovery frame. The counter advances at every cutoff, including one
whose list is later replaced by a fallback list. A port without cutoffs
(section 4.4) does not advance it.

13.2 Serial-number window
-------------------------

In every discovery frame the serial-number window is open. It occupies the
receive positions ``serial_start`` to ``serial_start + serial_size - 1``,
which the commit places (section 6). It is issued as one broadcast grant
with the following fields.

.. table:: Serial-number grant

   ==================  =======================================
   Field               Value
   ==================  =======================================
   ``kind``            2 (serial-number)
   ``alloc``, ``onu``  0
   ``start``           ``serial_start + eqd_max``
   ``size``            ``serial_size``
   ``profile``         0
   Flags               ``first_of_burst`` and ``last_of_burst``
                       set, others clear
   ==================  =======================================

The start follows the receive offset rule of section 10 with an
equalization delay of 0, which every unregistered ONU uses.

13.3 Ranging commands
---------------------

The host queues a ranging command by writing an ONU index to the port's
ranging command register (section 5). Each port has a queue of
``RANGING_QUEUE_DEPTH`` (8) commands. A write to a full queue is refused
with PSLVERR and queues nothing. A command for an ONU that is already
queued or being ranged is queued again, and that ONU is ranged twice.

At the cutoff that schedules a discovery frame, the command at the head of
the queue is taken when no ranging of the port is in progress. A command
written in the cutoff cycle itself is not yet seen by that cutoff. The
frame then also carries the ranging window of that ONU. A frame that is not a
discovery frame never carries one, and a discovery frame with no command
taken carries only the serial-number window. The ranging grant has the
following fields.

.. table:: Ranging grant

   ==================  =======================================
   Field               Value
   ==================  =======================================
   ``kind``            3 (ranging)
   ``alloc``           0
   ``onu``             The ONU of the command
   ``start``           ``ranging_start + eqd_max``
   ``size``            ``ranging_size``
   ``profile``         The ONU's profile
   Flags               ``first_of_burst`` and ``last_of_burst``
                       set, others clear
   ==================  =======================================

If the list is published complete at the deadline, the command leaves the
queue and the ranging of that ONU is in progress from the next cycle. If a
fallback list is published instead, which never carries discovery grants,
or nothing is published, the command stays at the head and is taken again
at the next discovery frame.

13.4 Ranging result
-------------------

The burst receiver sends a burst event of kind ``RANGING`` with the ONU in
``onu`` and the measured equalization delay in ``value_b``. Ranging events
are matched in the cycle in which they are accepted from the stream, and
the stream never holds them back (section 15.1). The first event for ONU o
while its ranging is in progress and before its result has been received
is the result. Any other ranging event, for an ONU that is not being ranged
or after the result was received, is dropped and counted in the port's
burst-event error counter (section 16).

The result is offered to the port's live state from the cycle after its
acceptance and held until the live state accepts it, which it does not
from the cycle after the port's cutoff until the port's list is complete or
abandoned, nor while the power coordinator holds the live state (section
5.5). It is applied in the first cycle from the cycle after its acceptance
in which ranging writes are accepted. A result accepted before the cutoff,
in the cycle before it included, is therefore applied by the end of the
cutoff cycle, and the solve of that cutoff uses it. The ranging stays in progress
until it has an outcome, so a received result that waits for the end of a
solve still keeps the next discovery frame from taking a command. A
ranging whose result is applied in the cutoff cycle is still in progress
for the window flags of that cutoff, so that discovery frame takes no
command either.

Let T be ``port_cfg_t.ranging_timeout`` of the active bank in the cycle of
publication, with 0 taken as 1. A commit that changes ``ranging_timeout``
while the ranging is in progress does not change its T. The outcome of a
ranging in progress for ONU o is given in the following table.

.. table:: Ranging outcome

   ============================================  ==================================================
   Event                                         Outcome
   ============================================  ==================================================
   Result applied with ``value_b`` at most the   ``eqd`` of o set to ``value_b``, ``ranged`` set,
   port's ``EQD_LIMIT`` (section 5.5)            ranging done interrupt
   Result applied with ``value_b`` above         Out of range. Live state unchanged, ranging
   ``EQD_LIMIT``                                 failed interrupt
   No result for o received before the           Time-out. Live state unchanged, ranging failed
   (T + 1)-th frame start after publication      interrupt
   ============================================  ==================================================

The limit is the one in force in the cycle the result is applied. The
first frame start after publication is the start of the discovery frame
itself, so with T = 1 the result must arrive during the discovery frame. A
result accepted in the cycle of the (T + 1)-th frame start still counts.
Every outcome ends the ranging. In the cycle after the outcome the ranging
done or ranging failed event of the port (section 5.7, events 6 and 7) is
pulsed, and the port's ranging result register holds the fields of the
following table.

.. table:: Ranging result register

   ==========  ==================  ==================================================
   Bits        Field               Value
   ==========  ==================  ==================================================
   16:0        Delay               ``value_b``, or 131,071 when ``value_b`` does not
                                   fit in 17 bits. 0 after a time-out
   23:17       ONU                 o
   25:24       Outcome             1 done, 2 out of range, 3 time-out
   ==========  ==================  ==================================================

A failed ranging leaves a ranged ONU with its old delay, so a ranged ONU
keeps its service while it is ranged again. Because live-state writes are
held during a solve, a new delay first applies to the solve that starts
after the write.

13.5 ONUs that are not ranged
-----------------------------

An ONU whose live ``ranged`` flag is clear is not eligible
(section 14.1). It receives no dynamic grant and no poll grant, its poll
marks stay set, and each of its windows is a placeholder in the list. The
only grants it may use are the serial-number window and its own ranging
window.

13.6 Placement
--------------

The commit places both discovery windows in gaps of the window list, so a
discovery window never overlaps a fixed or latency-critical window
(section 6). The placer issues them in discovery frames (section 10), and
they are free space in every other frame.

13.7 Reset and unit interfaces
------------------------------

Reset empties the command queues, clears the discovery counters, ends
every ranging in progress without an outcome and clears the result
registers. The discovery unit has no RAM and no unit enable (section 14.3).

The unit meets the other units through the signals of the following
table. All of them are per port.

.. table:: Discovery interfaces

   ======================  ===================  ==================================================================
   Interface               Peer                 Protocol
   ======================  ===================  ==================================================================
   Ranging command         Register unit        Valid with the ONU, and a ready that is high while the queue has
                                                room. A write that finds ready low is refused (section 5.1)
   Window flags            Solver, placer       Serial-number and ranging open flags and the ranging ONU, set in
                                                the cycle after each cutoff and held until the next one
   Publication             Grant output         The deadline strobe of the frame timer and the fallback published
                                                pulse of the same cycle
   Ranging events          Burst supervisor     Valid and ready, ready always high. The supervisor routes the
                                                ``RANGING`` words of the stream (section 15.1)
   Write-back              Register unit        Valid and ready with ONU, delay and ``ranged`` set. Ready is low
                                                from the cycle after the port's cutoff while its solve runs, and
                                                while the power coordinator holds the live state (section 5.5)
   Result and events       Register unit        Result register word, and one-cycle ranging done and ranging
                                                failed pulses
   Ranging errors          Burst supervisor     One-cycle pulse for every dropped ranging event, counted with the
                                                port's other burst-event errors (section 15.5)
   ======================  ===================  ==================================================================

14. Power
=========

The power coordinator (``gdb_power``) has two jobs. It holds the rules by
which sleeping ONUs are granted, and it keeps the scheduler's own units and
RAMs idle when they have no work, counting the cycles in which each is
enabled.

14.1 ONU power states and eligibility
-------------------------------------

The host sets the power state of every ONU in its live state (section 5).
The states are listed in the following table.

.. table:: ONU power states

   ======  ================  =============================================
   Value   State             Granted
   ======  ================  =============================================
   0       ``POWER_ACTIVE``  In every frame
   1       ``POWER_DOZE``    In its wake windows, and while awake
   2       ``POWER_SLEEP``   In its wake windows, and while awake
   3       ``POWER_OFF``     Never
   ======  ================  =============================================

ONU o is eligible in frame n, where n is the superframe count of the frame
being scheduled (section 4.3), when all of the following hold:

- its active ONU entry is enabled,
- its live ``ranged`` flag is set,
- its power state is not ``POWER_OFF``,
- its power state is ``POWER_ACTIVE``, or its ``awake`` flag is set, or
  ``(n mod 2^wake_log2) == wake_phase`` with ``wake_log2`` and
  ``wake_phase`` from its active ONU entry.

Frame n is a wake window of o when the last condition holds through the
phase match. A phase of ``2^wake_log2`` or more never matches. The solver,
the placer and the fallback of the grant output apply this rule to the ONU
entry and live state that they read from the register unit, so the rule
adds no read latency. The live state they read is the one that stands when
the walk reaches the ONU, and it cannot change for the rest of the solve
(section 14.2). An ineligible ONU receives no grant, and its windows are
placeholders.

Eligibility does not depend on discovery. An ONU that wakes with a full
buffer in a frame in which a quiet window opens is granted from the free
capacity left after the open discovery windows, like any other ONU, and
its burst is split around the windows where needed (section 10).

14.2 Waking
-----------

A doze or sleep ONU is woken by setting its ``awake`` flag, in one of two
ways:

- a report is written for an allocation whose copied ``reporting`` bit is
  set and whose copied ONU is o (section 7.12), with an occupancy above
  ``port_cfg_t.wake_threshold`` (strictly greater),
- the host writes the ONU's wake request (section 5).

Either sets ``awake`` only while the power state is ``POWER_DOZE`` or
``POWER_SLEEP``, and does nothing otherwise. The ingress reports every
written report of a reporting allocation with its ONU and occupancy
(section 7.3), and the power coordinator sends the wake to the live state
in the same cycle, so the flag is set at the end of the cycle in which the
report is written. A report accepted before the port's cutoff is written
before the walk starts (section 7.5), so its ONU is eligible in the frame
scheduled at that cutoff. A host wake request issued while the port's solve
runs waits for the end of the solve.

The wake follows the ingress's copy of the SLA table, not the active bank.
During the configuration copy after a swap, an allocation whose copy word
has not yet arrived keeps its old ONU and ``reporting`` bit, so a report
written then wakes the ONU under which the ingress links the allocation,
the ONU of the old bank, and is judged by the old ``reporting`` bit. A
report written after the allocation's copy word wakes the ONU of the new
bank. The threshold is always that of the active bank.

The ``awake`` flag of o is cleared in two cases:

- by a completed solve of its port whose scheduled frame is a wake window
  of o, because the ONU is eligible in that frame anyway and can report
  again from it,
- by any host write of o's power state.

The clear of a completed solve takes effect at its list completion, the
cycle in which the placer reports the list complete. It applies to every
ONU of the port that is awake in that cycle, including one woken by a
report in that cycle or earlier. An abandoned solve, or one dropped when the
port leaves sync, does not clear any flag.

The clears are made by a wake sweep and a drain. At every cutoff the power
coordinator reads the active ONU entry and the live state of each ONU of
the port, one ONU per cycle in ascending order, and marks the ONUs whose
frame n is a wake window and that are awake when read or are woken later
in the solve. Sweeps of several ports run one at a time, lowest port
first. After the list completion and the end of the port's sweep, the
marked ONUs are cleared one per cycle in ascending order. A wake that
arrives after the list completion is later than the clear, so its ONU is
removed from the marked ones and stays awake. From the cycle after the list
completion until the cycle in which the last clear is written, the power
coordinator holds the port's live state (``o_live_hold``): host writes of
the port's live state get wait states and ranging write-backs wait, as
during a solve (section 5.5). The hold lasts one cycle when the sweep has
ended and no marked ONU is left. When the register unit takes every sweep
read in its cycle, a sweep takes ``ONUS_PER_PORT + 2`` cycles and the hold
never lasts more than ``NUM_PORTS * (ONUS_PER_PORT + 2) + ONUS_PER_PORT + 2``
cycles (650).

The power coordinator's own awake writes are never held. A wake can only
come from a report accepted before the cutoff while the port's solve runs,
because the ingress is frozen from the cutoff, and the solve must see it.
The clears come only after the list completion. Requests that meet on one
ONU's ``awake`` flag are resolved as given in the following table.

.. table:: Awake collisions

   ============================================  ==========================================================
   Requests in one cycle                         Outcome
   ============================================  ==========================================================
   Report wake and list completion               The wake is applied, then cleared by the completion
   Report wake and a clear of another ONU        The wake is written, and the clear waits a cycle
   Report wake and the clear of the same ONU     The wake is written, and the clear is dropped
   Host write and report wake                    The host write is applied first (section 5.5)
   Host write and a clear                        Cannot meet, because the host write is held
   Cutoff and a pending clear of the port        Cannot meet, because cutoffs of a port are a frame apart
   ============================================  ==========================================================

A report that waited behind a poll sweep, and in particular one held
through an SLA copy, is written in a window of 17 cycles (sections 7.7 and
7.12), so a host write of its ONU's power state can meet its wake in
either order. Let w be the report's earliest write cycle and h the cycle of
the host write. The outcomes differ only when the write sets doze or sleep
without a wake request, and are given in the following table.

.. table:: Power write and a report wake in its window

   ============================  ===================================  ============================================
   Host write                    Order                                ``awake`` after both
   ============================  ===================================  ============================================
   h <= w                        Host write first                     1
   w < h <= w + 16               Either, by the sweep's shift         1 when the shift is at least h - w, else 0
   h > w + 16                    Report wake first                    0
   ============================  ===================================  ============================================

The delays of all words behind one sweep follow from one shift (section
7.7), so the outcomes of several such writes on a port agree with one
shift. A host that needs to know the
outcome reads ``awake`` after cycle ``w + 16``, or writes the power state
outside the window.

A report that also waited behind a list rebuild of its port (section 18.4)
takes the rebuild's pauses as well, up to 16 more cycles, so for it the
window is 33 cycles, w counts neither kind of pause, and every ``w + 16``
above reads ``w + 32``. The shift is then the sum of the pauses of the
sweep and of the rebuild.

14.3 Unit enables
-----------------

Every unit other than the register unit, the frame timers, the discovery
unit and the power coordinator has one enable. Its flops change only while
the enable is high, apart from their synchronous reset, and its RAMs are
accessed only then. The enable acts on the flops as a load enable, and no
clock of the block is gated. Each such unit drives an active output, which it
raises in every cycle in which one of its flops must change or one of its
RAMs must be accessed, including the cycle in which it takes a transfer or
a strobe. The output may depend on the
unit's inputs in the same cycle, never on its enable. The enable is high in
the same cycle as the active output of its unit, or of the unit it follows,
and in every cycle of reset after the first and of the initialization
sweep (section 17.2).
When the active output falls, the enable falls in the same cycle. The
conditions are given in the following table.

.. table:: Unit enables

   ===================  ======================================================================
   Unit                 Enabled while
   ===================  ======================================================================
   Solver               A solve is queued or running, from its cutoff cycle to the end of
                        its write-back or its abandonment
   Credit engine        The credit engine or the solver is active (section 9.8)
   Timeline placer      The solver is enabled, or the placer is active
   Report ingress       A report, activation or hint is taken or checked, the placer reads a
                        hint, a frame strobe, bank swap or copy word arrives, a FIFO word not
                        held by the freeze waits, a write, link, walk, write-back or rotation
                        is in progress, the poll sweep or a list rebuild runs, a scrub slot
                        runs, or a host read waits (section 7.15)
   Traffic monitor      A usage event is taken, a usage FIFO that is not held holds an event,
                        an event is being applied, an activation waits, a solver lookup or
                        a copy word arrives, a lookup was taken in the previous cycle, a
                        counted error waits to be reported (section 18.9), a host read
                        waits, or a cutoff, a deadline or a loss of sync starts or ends a
                        port's activation hold (section 12.4)
   Grant output         A list is being published, streamed or re-evaluated for a fallback
   Burst supervisor     Its event FIFO holds an event, or a frame close, list walk, counter
                        update or host read is in progress (section 15)
   ===================  ======================================================================

Every unit that owns a protected RAM (section 18.1) is active in the four
cycles of each scrub slot (section 18.7), which the power coordinator
announces to them with ``o_scrub_slot`` and ``o_scrub_start``, so the
solver, credit engine, traffic monitor, grant output and burst supervisor
are enabled in those cycles, and the placer with the solver. The power
coordinator also raises every enable and wakes every RAM group in those
cycles from its own slot flop, so no enable depends on a unit seeing the
slot. No unit keeps a scrub timer, so no unit is enabled between slots for
scrubbing.

The report ingress takes no enable input (section 7.15). Its enable is
counted by its activity counter. The occupancy group is woken by the
ingress RAM activity output instead, which is high only in the active
cycles in which the ingress accesses one of its RAMs.

14.4 RAM sleep
--------------

The RAMs form groups, each of which sleeps while none of its units is
enabled and no access to it is waiting. A group's sleep input is low in
every cycle in which one of its units is enabled, in the same cycle, so a
group is awake in every cycle in which its units access it. The occupancy
group is the exception for the report ingress, which wakes it only in the
cycles in which it accesses one of the group's RAMs. The RAM wrapper
asserts that no RAM is accessed while asleep. The ASAP7 macros need no
wake-up time. Every group is awake from the second cycle of reset until
the initialization sweep ends. The groups are listed in the following table.

.. table:: RAM groups

   ==================  =================================  =============================================
   Group               RAMs                               Awake while
   ==================  =================================  =============================================
   Occupancy           Occupancy, ONU copy, hint RAM,     Report ingress RAM access (section 7.15),
                       active list links                  or solver enabled
   Credit              Credit RAMs                        Credit engine enabled
   Estimate            Estimate RAMs                      Traffic monitor or solver enabled
   Work                Solver work RAM                    Solver enabled
   Active tables       Active SLA banks, the phase        Solver, credit engine, placer or grant output
                       table, and the table RAMs of       enabled, a commit or copy runs, or a wake
                       section 6.11                       sweep (section 14.2) runs
   Shadow tables       Shadow SLA banks, and the table    A host access to a shadow table waits or
                       RAMs of section 6.11               runs, or a commit or copy runs
   Lists               Grant list buffers                 Placer, grant output or burst supervisor
                                                          enabled
   Supervisor          Per-ONU burst counters             Burst supervisor enabled
   ==================  =================================  =============================================

Every group is also awake in the four cycles of each scrub slot
(section 18.7). The occupancy, credit, estimate and work groups are the
state RAMs.

14.5 Activity counters
----------------------

The power coordinator keeps 32-bit activity counters that the host reads
and clears together (section 5). Each counts the cycles in which its
condition held since the last clear and stops at its maximum value. Reset
clears them. The counters are listed in the following table, in the order
of the activity window.

.. table:: Activity counters

   =====  =======================  ===================================================================
   Word   Counter                  Counts cycles in which
   =====  =======================  ===================================================================
   0      Cycles                   Always
   1      Solver                   The solver is enabled
   2      Credit engine            The credit engine is enabled
   3      Report ingress           The report ingress is enabled
   4      Traffic monitor          The traffic monitor is enabled
   5      Timeline placer          The placer is enabled
   6      Grant output             The grant output is enabled
   7      Burst supervisor         The burst supervisor is enabled
   8      State RAMs               At least one state RAM group is awake
   9      Solve activity           The solver or the credit engine is enabled, or a state RAM group
                                   is awake
   10     Occupancy group          The occupancy group is awake
   11     Credit group             The credit group is awake
   12     Estimate group           The estimate group is awake
   13     Work group               The work group is awake
   14     Active tables group      The active tables group is awake
   15     Shadow tables group      The shadow tables group is awake
   16     Lists group              The lists group is awake
   17     Supervisor group         The supervisor group is awake
   =====  =======================  ===================================================================

A read of the activity window is answered in the cycle after the request,
with the value the counter held in the request cycle, which counts the
cycles before it. The clear pulse of ``ACTIVITY_CLEAR`` sets every counter
to 0 at the end of its cycle, so the clear cycle itself is not counted. A
read in the clear cycle returns the value before the clear.

The activity figure of the requirements is the solve activity counter
divided by the cycles counter over the measured frames. With a tenth
active, every allocation is enabled and one in ten has traffic. The cycles
of scrub slots are counted like any others, so the figure includes them.
At the reset value of ``SCRUB_INTERVAL`` they add about 4 cycles in 75,937.

The efficiency figure of the requirements is the sum of the sizes of a
list's dynamic and fixed-window grants, report words included, divided by
``FRAME_WORDS`` less the reserved latency-critical windows, the open
discovery windows and the overhead and management words of the bursts of
those grants.

14.6 Unit ports
---------------

The ports of ``gdb_power`` are given in the following table. P is
``NUM_PORTS`` and O is ``ONUS_PER_PORT``.

.. table:: Power coordinator ports

   ===========================  =====  ==================  =================================================
   Port                         Dir    Width               Meaning
   ===========================  =====  ==================  =================================================
   ``i_frame_status``           in     [P-1:0]             ``frame_status_t`` of each port (section 4.5)
   ``i_port_cfg``               in     [P-1:0]             Active ``port_cfg_t`` of each port
   ``i_written_valid``          in     [P-1:0]             Report written (section 7.3)
   ``i_written_onu``            in     [P-1:0][6:0]        Its ONU
   ``i_written_occupancy``      in     [P-1:0][23:0]       Its occupancy
   ``i_list_complete``          in     [P-1:0]             Placer list completion pulse
   ``i_abandon``                in     [P-1:0]             Grant output abandon pulse
   ``o_wake_write_valid``       out    [P-1:0]             Awake write to the live state, never held
   ``i_wake_write_ready``       in     [P-1:0]             Taken, must be high whenever valid is
   ``o_wake_write_onu``         out    [P-1:0][6:0]        ONU of the write
   ``o_wake_write_awake``       out    [P-1:0]             1 wake (doze and sleep only), 0 clear
   ``o_live_hold``              out    [P-1:0]             Hold host and ranging writes of the live state
   ``o_onu_read_valid``         out    1                   Wake sweep read, held until taken
   ``i_onu_read_ready``         in     1                   Read taken
   ``o_onu_read_port``          out    2                   Its port
   ``o_onu_read_onu``           out    7                   Its ONU
   ``i_onu_read_entry``         in     ``onu_entry_t``     Active ONU entry, the cycle after the read
   ``i_onu_read_live``          in     ``onu_live_t``      Live state, the cycle after the read
   ``i_onu_read_bad``           in     1                   The entry read as uncorrectable, with the entry
                                                           (section 18.6)
   ``i_<unit>_active``          in     1 each              Solver, credit, ingress, monitor, placer,
                                                           grant, supervisor (section 14.3)
   ``i_ingress_ram_active``     in     1                   An ingress RAM access in this cycle (section 7.15)
   ``i_commit_active``          in     1                   A commit walk, swap or copy runs
   ``i_shadow_access``          in     1                   A host access to a shadow table waits or runs
   ``o_<unit>_enable``          out    1 each              Unit enables, same seven units
   ``o_sleep_<group>``          out    1 each              Sleep of the eight groups of section 14.4
   ``i_scrub_interval``         in     32                  ``SCRUB_INTERVAL`` (section 18.7)
   ``i_scrub_interval_write``   in     1                   A host write of ``SCRUB_INTERVAL`` is taken in this
                                                           cycle. The new value is read from the next cycle
                                                           (section 18.7)
   ``o_scrub_slot``             out    1                   High in the four cycles of each scrub slot, to the
                                                           register unit and every unit of section 18.11
   ``o_scrub_start``            out    1                   High in the first cycle of each scrub slot, also
                                                           when slots follow each other without a gap
   ``i_activity_clear``         in     1                   ``ACTIVITY_CLEAR`` pulse
   ``i_host_read_valid``        in     1                   Activity window read, held until answered
   ``i_host_read_index``        in     5                   Counter word
   ``o_host_read_done``         out    1                   Answer pulse
   ``o_host_read_data``         out    32                  Counter value
   ===========================  =====  ==================  =================================================

14.7 Reset
----------

Reset clears the activity counters and every solve, sweep and drain in
progress, and ends any scrub slot. Because reset is synchronous, the first
reset cycle still shows ``o_scrub_slot`` and ``o_scrub_start`` as the slot
timing of the cycle before left them, a slot start included. Both are low
from the second reset cycle until the first slot after the sweep. The
units are in reset in that first cycle too, so a slot shown there counts
and writes nothing. The scrub timer starts again after the initialization
sweep, and the first slot starts in cycle ``512 + N`` (section 18.7). No awake clear of a solve that was running is made afterwards.
Every enable is high and every RAM group is awake in every cycle of reset
after the first and of the initialization sweep, because the register
unit's sweep writes table entry 0 in those reset cycles (section 17.2).
This holds also for a reset that comes after the sweep has ended. The
first reset cycle is left out because the enables are formed from flops
and not from ``i_rst_n``, and no unit needs its enable to take its reset.

15. Burst supervisor
====================

During frame n of a port the burst supervisor (``gdb_burst_supervisor``)
compares what the burst receiver sees with the list that governs frame n,
the list published at the deadline of frame n-1, complete or fallback. It
detects lost bursts, late bursts and rogue energy, and counts them per ONU
and per port.

15.1 Burst-event stream
-----------------------

Each port's burst-event stream carries the events of three units, and the
supervisor routes every accepted word by its kind as given in the
following table.

.. table:: Burst-event routing

   ====================================  ========================================  ======
   Kind                                  Destination                               Depth
   ====================================  ========================================  ======
   ``START``, ``END``, ``LOSS``,         Supervisor FIFO                           16
   ``IDLE_ENERGY``
   ``USAGE``                             Usage FIFO of the traffic monitor (12.3)  32
   ``RANGING``                           Discovery unit, matched at once (13.4)    none
   Other                                 None, malformed (16)                      none
   ====================================  ========================================  ======

``o_burst_event_ready[p]`` is low while the FIFO that the offered word
would enter is full, and high otherwise, including for a ``RANGING`` word
and a malformed word. Ready is computed from the FIFO levels of the
previous cycle and the kind of the word offered, so a full usage FIFO also
holds back the supervisor events behind it. The order of events within one
kind is kept. Ready is low while ``i_rst_n`` is low and during the
initialization sweep (section 17).

15.2 Expected bursts
--------------------

The bursts of the governing list are its non-placeholder entries of kind
dynamic or window, grouped from a ``first_of_burst`` entry to the next
``last_of_burst`` entry, in list order, which is ascending receive position
(section 10). A burst also ends before an entry with ``placeholder`` set.
That changes the grouping only at an entry read as uncorrectable
(section 11.5), because every other placeholder follows an entry with
``last_of_burst`` set. An entry that follows such an end without a
``first_of_burst`` of its own belongs to no burst. The expected
bursts are thus the bursts that the stream sent (section 11.2).
Serial-number and ranging entries are not bursts of the check. Burst i has the ONU ``o_i`` of its entries and the expected start

``E_i = rx_position - w - preamble - delimiter``

where ``rx_position`` is that of its first entry, ``preamble`` and
``delimiter`` come from the profile of that entry, and w is
``port_cfg_t.mgmt_words`` when the entry has its ``mgmt`` flag set and 0
otherwise. E_i is the receive position of the burst's first word, which
``START`` reports, because the guard is idle time. Let T be
``port_cfg_t.burst_tolerance`` and m the number of bursts.

The profiles, ``mgmt_words`` and T of a list are those of the active bank
in the cycle of the deadline that published it, which is the bank the list
was built with. The supervisor keeps them with the list for as long as it
checks the list, like the discovery windows of section 15.3. A commit that
swaps at the frame start of frame n therefore changes the check of frame
n+1 and later frames only, and the bursts of frame n, including those
matched or closed after the swap, are checked with the old settings.

15.3 Matching
-------------

The supervisor takes the port's events in order and keeps a cursor i on
the next burst that is not yet matched, starting at 0. An event whose
``value_a`` lies inside an open serial-number or ranging window of the
frame is dropped without being counted, because any ONU may answer there.
A window is open in the frame when its grant was in the complete list that
governs the frame, and it covers ``start`` to ``start + size - 1`` of the
settings at that list's deadline. A fallback list opens no window. The
other events are handled as follows.

``START`` at position s from ONU u. First, while ``i < m``,
``E_i + T < s`` and burst i cannot be this start, burst i is lost and i
advances. Burst i can be this start when ``o_i = u`` and either i is the
last burst or ``s < E_(i+1) - T``. Then:

- if ``i < m``, ``o_i = u`` and ``|s - E_i| <= T``, burst i is on time and
  i advances,
- if ``i < m``, ``o_i = u`` and ``s > E_i + T``, burst i is late and i
  advances,
- otherwise the start is rogue. This includes a start more than T words
  early, which leaves burst i expected.

``LOSS`` at position s from ONU u. The same skip is made first. If then
``i < m``, ``o_i = u`` and ``|s - E_i| <= T``, burst i is lost and i
advances. Otherwise the event matches nothing and is counted as a
burst-event error (section 16).

Every ``START`` that is not dropped opens a burst of its ONU, replacing
any burst still open. ``END`` from ONU u closes the open burst of u. An end
from another ONU, or with no burst open, is rogue. The position of an end
is not checked. The open burst is kept from frame to frame and forgotten
when the port leaves sync.

``IDLE_ENERGY`` is rogue for the port. It names no ONU.

Every burst is counted once, as on time, late or lost.

15.4 Frame close
----------------

Each event carries the tag of the frame in which it was received. The
supervisor checks frame n with the events tagged ``n mod 16``. Frame n is
closed at the first of the following:

- an event tagged ``(n + 1) mod 16`` is taken,
- the cutoff of frame n+1, after which the placer may reuse frame n's list
  buffer.

At the close, every burst from the cursor to the end is lost. The event
that closed the frame is then handled in frame n+1. An event tagged
neither the port's current frame nor the frame before it, or tagged a
frame that has closed, is stale. It is dropped and counted as a
burst-event error. The current frame of an event is the one whose frame
start strobe the port's timer gave last, in or before the cycle in which
the event is accepted (section 4), so an event tagged for a frame that has
not started yet is stale as well. An event accepted in the last cycle of
frame n, in which ``i_frame_sync[p]`` carries the pulse of frame n+1,
therefore belongs to frame n, and one accepted in the next cycle, which
has the frame start strobe, belongs to frame n+1. The supervisor matches an
event in the cycle after its acceptance at the earliest, and later while
the events ahead of it, a close or the walk of the list hold it, but that
wait never changes the current frame of the event.

A close at the cutoff reads entry j of frame n's list no later than j + 1
cycles after the cutoff, so it stays ahead of a placer that reuses the
buffer and writes entry j no earlier than j + 2 cycles after the cutoff
(section 11.5). An event whose matching has not ended at the cutoff
is taken again after the close, in frame n+1, and the bursts it had
already skipped stay lost.

A frame without a governing list is not checked, and events tagged for it
are dropped without being counted. This is the case for the frame in which
sync is acquired and for a frame after a missed deadline that had no last
good list (section 11.3). From reset or a loss of sync until the first
frame with a governing list starts, every start, end, loss and idle-energy
event is dropped without being counted.

When the port leaves sync, the cycle in which an event was accepted decides
whether it is checked. Every start, end, loss and idle-energy event
accepted while ``in_sync`` is high is checked in full, with the bursts it
skips and the frame it closes, and its outcomes are counted, also when the
supervisor reaches it after ``in_sync`` has fallen. Events accepted from
the cycle in which ``in_sync`` falls are dropped without being counted.
Once the events accepted before that cycle are checked, the supervisor
forgets its frames and the open burst, and their bursts that are not
counted by then are never counted. This drain ends at most 1,100 cycles
after ``in_sync`` falls. A commit that disables the port and swaps at the
frame start strobe in cycle S makes ``in_sync`` fall in cycle S+2
(sections 4.5 and 6.4), so the events accepted up to cycle S+1 are
checked. At a sync loss ``in_sync`` falls in the cycle of the fourth
missed wrap, so the events accepted up to the cycle before it are checked.

A pulse can acquire sync again before the drain ends. The drain then goes
on, and every event accepted before the loss is still checked in full. Let
n be the last frame that started before the loss. The acquisition starts
frame n+1 (section 4.1), which has no governing list, and the events that
still drain take its frame start as an ordinary one. Frame n is then the
frame before the current one, so its events are matched against its list
as before, and it is closed at the cutoff of frame n+1 if the drain is
still running then. That close counts the bursts of frame n from the
cursor on as lost, and an event tagged ``n mod 16`` that the supervisor
reaches after it is stale, including one whose matching had not ended at
the cutoff. The events accepted from the cycle in which ``in_sync`` falls
wait behind the drained ones. When the last event accepted before the
loss has been checked, the supervisor forgets frame n and the open burst
as at the end of any drain, and keeps frame n+1, so the bursts of frame n
that are not counted by then are never counted. The events behind are
then handled as after any acquisition. Those accepted out of sync, and
those accepted in frame n+1, are dropped without being counted and close
no frame. With a cutoff setting of at least 1,100 the drain always ends
before that cutoff, and the pulse changes no outcome of the drain.

15.5 Counters and interrupts
----------------------------

The outcomes are counted as given in the following table. Every counter is
16 bits, saturates at 65,535 and is cleared by the host (section 5). The
per-port counters are the port events of section 5.7.

.. table:: Supervisor counters

   ===================  ========  ===================  ======================================================
   Counter              Per ONU   Per port (event)     Incremented by
   ===================  ========  ===================  ======================================================
   Lost bursts          yes       yes (8)              A burst lost by skip, ``LOSS`` or close
   Late bursts          yes       yes (9)              A late start
   Rogue starts         yes       no                   A rogue ``START`` or ``END``, counted for its ONU
   Rogue events         no        yes (10)             A rogue ``START``, ``END`` or ``IDLE_ENERGY``
   Burst-event errors   no        yes (12)             Section 16.1, for every unit that takes burst events
   ===================  ========  ===================  ======================================================

Each per-port counter sets its interrupt with every increment. The
supervisor settles at most one outcome per port and cycle, so each of the
lost, late and rogue events is pulsed at most once a cycle. Burst-event
errors found in one cycle by several units (a malformed word, a stale or
unmatched supervisor event, a malformed usage event, a dropped ranging
event) are pulsed one per cycle in the cycles that follow, so every error
is counted once.

Each port keeps its per-ONU counters in a RAM of its own, because the
burst events of the four ports are matched in the same cycles. The per-ONU
counters are read through the supervisor window of the port (section 5.2),
entry o holding ONU o in the words of the following table.

.. table:: Supervisor window entry

   =====  ======  ===================  ============================================
   Word   Bits    Field                Meaning
   =====  ======  ===================  ============================================
   0      15:0    Lost bursts          Lost bursts of the ONU
   0      31:16   Late bursts          Late bursts of the ONU
   1      15:0    Rogue starts         Rogue starts and ends of the ONU
   1      31:16   reserved             Zero
   =====  ======  ===================  ============================================

A read returns the word and clears the counters in it. A counter word that
reads as uncorrectable is taken as zero, so an update restarts its
counters at zero, and a host read of it ends with ``PSLVERR``, reads 0 and
still clears the word (section 18.6). The counters are
updated by read-modify-write at one update per cycle, and the host read is
served in a cycle without an update, so an update and a read of the same
counter never meet. A read waits at most for the updates of one frame
close, which is far inside the bound of section 5.6.

15.6 Reset and unit interfaces
------------------------------

Reset empties the supervisor FIFOs and forgets every frame. The
initialization sweep clears the per-ONU counters of every port, and the
supervisor answers no host read before it ends.

The supervisor meets the other units through the signals of the following
table. All of them are per port except the host read and the unit enable.

.. table:: Supervisor interfaces

   ======================  ===================  ==================================================================
   Interface               Peer                 Protocol
   ======================  ===================  ==================================================================
   List views              Grant output         Validity, fallback flag and entry count of the lists governing
                                                the current and the previous frame, changing at the frame start
   List read               Grant output         Read with a previous-frame select and an entry index, entry in
                                                the next cycle. The read has priority over the placer and the
                                                stream (section 11.5)
   Discovery windows       Discovery unit       Window flags of the frame being scheduled, taken at the deadline
   Usage and ranging       Traffic monitor,     Valid and ready with the routed word
   words                   discovery unit
   Errors of other units   Traffic monitor,     One-cycle pulse per burst-event error found there
                           discovery unit
   Host read               Register unit        Valid with port, ONU and word, held until a one-cycle done with
                                                the data and an error flag, ``o_host_read_error``, set when the
                                                counter word read as uncorrectable (section 18.6)
   Port events             Register unit        One-cycle lost, late, rogue and burst-event error pulses
   Unit enable             Power coordinator    Activity out, enable and counter RAM sleep in (section 14.3)
   Scrub and errors        Power coordinator,   The scrub slot, injection and error report ports of section 18.11,
                           register unit        for the counter RAMs
   ======================  ===================  ==================================================================

16. Malformed and out-of-range input
====================================

The block checks every word it takes at its inputs. A malformed word is
accepted like any other word of its stream and then dropped without any
other effect. Fields that the kind of a word does not use are not checked,
with one exception: the ``onu`` field of every burst event of a known kind
is range-checked, ``USAGE`` and ``IDLE_ENERGY`` included, although the
monitor and the rogue rule do not use it. The burst receiver must put an
ONU in range into every event, 0 where the kind names none, so a value out
of range shows a faulty receiver. Every counter named below is 16 bits,
saturates at 65,535 and is cleared by the host (section 5). Every increment sets the interrupt of
the same row.

The ranges below follow the size parameters of section 2.1. At the default
sizes the 9-bit allocation and 7-bit ONU fields cannot leave their ranges,
so those checks matter for reduced builds only.

16.1 Input checks
-----------------

Every malformed or out-of-range input is listed in the following table.
The checks of a word are made in the order of the rows, and the first that
fails decides the counter, so one word is counted once.

.. table:: Malformed and out-of-range input

   ================  ===========================================  =================  ===============================  ===========================
   Input             Condition                                    Action             Counter                          Interrupt
   ================  ===========================================  =================  ===============================  ===========================
   Report            Reserved bits 11:9 not zero                  Dropped            Malformed reports (port)         Malformed input (port)
   Report            ``alloc >= ALLOCS_PER_PORT``                 Dropped            Malformed reports (port)         Malformed input (port)
   Hint              Reserved bits 15:11 or 63:32 not zero        Dropped            Malformed hints                  Malformed hint
   Hint              ``port >= NUM_PORTS``                        Dropped            Malformed hints                  Malformed hint
   Hint              ``alloc >= ALLOCS_PER_PORT``                 Dropped            Malformed hints                  Malformed hint
   Burst event       Kind 0 or 7 to 15                            Dropped            Burst-event errors (port)        Malformed input (port)
   Burst event       ``onu >= ONUS_PER_PORT``, any known kind     Dropped            Burst-event errors (port)        Malformed input (port)
   Burst event       ``alloc >= ALLOCS_PER_PORT`` (``USAGE``)     Dropped            Burst-event errors (port)        Malformed input (port)
   ``USAGE``         Granted words 0, or used above granted       Dropped            Burst-event errors (port)        Malformed input (port)
   ``RANGING``       No ranging of that ONU in progress           Dropped            Burst-event errors (port)        Malformed input (port)
   Supervisor event  Stale tag (section 15.4)                     Dropped            Burst-event errors (port)        Malformed input (port)
   ``LOSS``          Matches no expected burst (section 15.3)     Dropped            Burst-event errors (port)        Malformed input (port)
   Frame sync        Pulse not in place (section 4.2)             Ignored            Sync errors (port)               Sync error (port)
   Frame sync        Port disabled                                Ignored            None                             None
   APB access        Any error of section 5                       PSLVERR            As section 5                     As section 5
   ================  ===========================================  =================  ===============================  ===========================

A ``RANGING`` result above ``eqd_max`` is not malformed. It fails the
ranging (section 13.4). An ``END`` that closes no burst and an
``IDLE_ENERGY`` event are rogue events (section 15.3), not errors.

16.2 Input that is well formed but has no use
---------------------------------------------

Some words are well formed but refer to state that does not take them.
They are dropped without being counted, as given in the following table.

.. table:: Inputs dropped without count

   ========================================================  =========
   Input                                                     Section
   ========================================================  =========
   Supervisor events accepted while ``in_sync`` of the port  4.4, 15.4
   is low, disabled ports included, or tagged for a frame
   without a governing list
   ``USAGE`` for a disabled or reporting allocation          12.1
   Events inside an open discovery window                    15.3
   ========================================================  =========

Reports and hints that name a disabled allocation, or a hint for an
allocation without a latency-critical window, are handled in section 7.

Configuration that is out of range (a window outside the frame, a cutoff
after the deadline, a missing profile) is never seen by the datapath,
because the commit rejects it (section 6). A host write of an equalization
delay above the port's ``eqd_max`` is refused as given in section 5.

17. Reset and initialization
============================

The block has one clock and one reset, ``i_rst_n``, which is synchronous
and active low. Reset puts every control flop in its reset state. An
initialization sweep then writes zero into every word of every RAM, with
zero check bits in the protected RAMs, so the block never relies on the
power-up contents of a RAM and no read or scrub meets them. The block takes
no transfer from reset until the sweep ends.

17.1 Reset
----------

While ``i_rst_n`` is low the block behaves as given in the following
table. The state reached does not depend on how long reset is held, or on
what the block was doing when reset was asserted.

.. table:: Block while reset is asserted

   ====================  ==============================================================
   Output or state       Value
   ====================  ==============================================================
   ``o_pready``          Low. A transfer in progress is abandoned without a response
   ``o_pslverr``         Low
   ``o_prdata``          0
   ``o_irq``             Low
   Stream readies        Low (section 3.2)
   Internal readies      Low for the register unit's ranging, awake and wake sweep read
                         ports
   ``o_grant_valid``     Low. A list being streamed is abandoned
   Control flops         Their reset values
   ====================  ==============================================================

In the register unit, reset sets every register of section 5 to the reset
value given there. Both copies of the port settings and profiles are 0,
bank 0 of every port is active, every commit status reads idle, and every
ONU live state is 0 (not ranged, ``POWER_ACTIVE``, not awake, no
management request). Every event counter, interrupt status and mask is 0.
The configuration copy streams are idle and ``o_assured_allocs`` is 0.
``o_commit_active`` and ``o_shadow_access`` are low. No copy follows the
sweep, because the swept banks hold only disabled
entries, which the receivers of the copy also hold after their reset
(section 6.8).
The reset of the other units is given in their own sections. A write whose
transfer was in progress is lost, like every earlier write, because the
sweep clears the tables.

17.2 Initialization sweep
-------------------------

The sweep starts in the first cycle in which ``i_rst_n`` is high, called
cycle 0 here, and lasts ``INIT_SWEEP_CYCLES`` cycles, the larger of
``ALLOCS_PER_PORT`` and ``2 * GRANTS_PER_LIST`` (512). A protected RAM is
swept in slices, each of which has its own write port. In cycle c of the
sweep every slice that is deeper than c writes the all-zero codeword into
its word c, in all slices and every port at once. A RAM held in flops
writes zero into its entry c when it is deeper than c. No slice is deeper
than ``INIT_SWEEP_CYCLES``, so every word of every protected RAM is
written. The deep RAMs are swept in parallel slices: the phase table in
its 8 rows of 128 words, in the first 128 cycles, and the hint RAM in its
8 banks of 512 words, one for each port and cutoff slot (section 7.10), in
all 512 cycles. Each hint bank is a stack of 4 macros of 128 words, so its
sweep writes one macro of the stack at a time. The register unit clears
both banks of the SLA, ONU and window tables of every port in the same
way, so every table entry reads as disabled after the sweep. The sweep
uses no RAM read, so it takes the same number of cycles in every case.
The register unit's sweep also writes entry 0 in every cycle of reset after
the first, so both table sleep inputs must be low from the second reset
cycle until the sweep ends.

During the sweep the block is not ready:

- every stream ready is low,
- the grant streams are idle,
- an APB transfer is held in its access phase with ``o_pready`` low,
- ``STATUS`` bit 0 (ready) reads 0 once a transfer can read it.

The frame timers run during the sweep, but every port is disabled, because
the active settings are 0 (section 4.6).

17.3 First cycles after the sweep
---------------------------------

Cycle ``INIT_SWEEP_CYCLES`` (512) is the first cycle after the sweep. From
it every stream ready follows its unit's own rules and ``STATUS`` bit 0
reads 1. APB timing is as given in section 5.1, counted from that cycle:

- a register transfer whose access phase began during the sweep is served
  in cycle 512 and ends with ``o_pready`` high in cycle 513,
- a register transfer whose setup phase is in cycle 512 ends in cycle 514,
  after one wait state.

A transfer in the first cycle after the sweep has no other restriction. It
can write a table, request a commit or read any window.

18. Error correction of the RAMs
================================

Every array that the RAM wrappers place in macros at the product's sizes
holds its data with a single-error-correcting, double-error-detecting
(SECDED) code. The wrapper encodes every write and decodes every read, so
a single flipped bit in a codeword is corrected on every read and two
flipped bits are reported as uncorrectable. The owner of each RAM decides
what its readers do with an uncorrectable word (section 18.6). The power
coordinator grants scrub slots in which every protected RAM reads one word
and writes it back corrected, and in which a word of the ONU or window
table that is bad in one copy is repaired from another (section 18.7).
The host can count errors, find the first uncorrectable one and inject
errors of its own (sections 18.8 and 18.9).

The code belongs to the wrapper. An array that a build holds in flops, as
the reduced builds of the formal proofs do, has no check bits, no scrub and
no injection, and its readers never see an error.

18.1 Protected RAMs
-------------------

The protected RAMs at the product's sizes are listed in the following
table, with their owners, readers and writers. Words and bits are those of
one instance. The macros are the wrappers' choice for the data bits alone
(before) and for the codewords (after), as the wrappers' catalogue and
selection rule give them.

.. table:: Protected RAMs

   ====================  ========  =====  ===========  ================================  =====================================  ==============================  ==============================
   RAM                   Owner     Inst.  Words x      Readers                           Writers                                Macros before                   Macros after
                                          data bits
   ====================  ========  =====  ===========  ================================  =====================================  ==============================  ==============================
   SLA column 0 to 4     Register  40     512 x 32     Credit engine, commit walk,       Host, background copy                  2 x ``fakeram7_256x32``         5 x ``fakeram_512x8``
                                                       background copy, host
   SLA size column       Register  8      512 x 16     Background copy                   Commit walk, background copy           2 x ``fakeram_512x8``           3 x ``fakeram_512x8``
   ONU copies            Register  3      256 x 64     Section 6.11                      Host, background copy                  2 x ``fakeregfile_128x64``      4 x ``fakeregfile_128x64``
   Fallback copy         Register  4      64 x 64      Fallback of the port              Host, background copy                  1 x ``fakeregfile_64x64``       2 x ``fakeregfile_64x64``
   Window copy 0, 1      Register  2      512 x 64     Section 6.11                      Host, background copy                  4 x ``fakeregfile_128x64``      8 x ``fakeregfile_128x64``
   Phase table           Register  1      1,024 x 24   Solver                            Commit walk                            8 x ``fakeregfile_128x64``      8 x ``fakeregfile_128x64``
   Demand                Ingress   4      512 x 40     Write-back, walk, host            Report, decision, write-back           4 x ``fakeregfile_128x64``      4 x ``fakeregfile_128x64``
   Flight                Ingress   4      512 x 20     Report, walk, host                Report, decision, write-back           4 x ``fakeregfile_128x64``      4 x ``fakeregfile_128x64``
   Link                  Ingress   4      512 x 9      Walk                              Insert, decision, rotation, rebuild    4 x ``fakeregfile_128x64``      4 x ``fakeregfile_128x64``
   Kept entry            Ingress   4      512 x 17     Rotation                          Decision                               4 x ``fakeregfile_128x64``      4 x ``fakeregfile_128x64``
   Hint                  Ingress   1      4,096 x 16   Placer                            Hint store                             32 x ``fakeregfile_128x64``     32 x ``fakeregfile_128x64``
   Credit                Credit    4      512 x 57     Lookup, debit, host               Lookup, debit                          4 x ``fakeregfile_128x64``      4 x ``fakeregfile_128x64``
   Estimate              Monitor   4      512 x 24     Monitor, solver, host             Monitor                                4 x ``fakeregfile_128x64``      4 x ``fakeregfile_128x64``
   Work                  Solver    1      256 x 96     Count, Grant, Write-back          Gather, Grant                          4 x ``fakeregfile_128x64``      4 x ``fakeregfile_128x64``
   Grant list buffer     Grant     8      256 x 97     Stream, fallback, supervisor      Placer                                 3 x ``fakeram7_256x34``         1 x ``fakeram_256x128``
                         output
   Burst counters        Super-    4      128 x 48     Counter update, host              Counter update, host read              1 x ``fakeregfile_128x64``      1 x ``fakeregfile_128x64``
                         visor
   ====================  ========  =====  ===========  ================================  =====================================  ==============================  ==============================

All 96 instances together hold 46,848 words and 1,531,904 data bits, which
take 1,881,088 bits with their check bits. The macros go from 282 to 412,
and most of the increase is in the SLA columns. The SLA columns and the
ONU, fallback and window copies need more macros, because their codewords
no longer fit the macro width they used. The grant list buffers need
fewer, because one ``fakeram_256x128`` is the smallest choice for the
wider word. The other RAMs keep their macros, because their words already
used fewer bits than the macro has.

The size column of the SLA table holds ``ce_words``, which the commit walk
writes and no unit uses after the commit. The credit engine's SLA read
returns it with the other columns, but the engine neither judges nor
counts its flags. Synthesis of the released RTL removes its 16 macros, so
the released netlist has 266 of the 282. With the code the background copy
and the scrub read the column and act on its flags, so its 24 macros stay,
and all 412 are in the netlist of the SECDED build.

The following arrays are held in flops at the product's sizes and carry no
code: the ONU copy of the report ingress (512 x 7 per port), the grant
output's view of each list (512 x 1 per port), every FIFO of the block, the
ONU live state, the settings, profiles and per-allocation bits of both
banks, the histogram buckets of the solver, and the list, ring and poll
flops of the ingress. At other sizes every RAM of the table whose instance
holds at most 4,096 data bits is held in flops as well, except the
fallback copies.

18.2 Code
---------

Each word of a protected RAM is split into lanes, and each lane is one
codeword of a Hsiao code. A lane holds at most 64 data bits. A masked RAM
has one lane per write-mask lane, and each SLA column is one lane, so no
write ever needs a read. A lane of k data bits has r check bits, the least
r with ``2^(r-1) - r >= k``, which is the number of odd-weight columns of r
bits that have a weight of 3 or more. The lanes of each RAM are given in
the following table. Lane 0 holds the lowest data bits of the word.

.. table:: Lanes

   ====================  =========================  ==========  ============  ============
   RAM                   Lanes, data bits           Check bits  Codeword      Word stored
                                                    per lane    bits per      (bits)
                                                                lane
   ====================  =========================  ==========  ============  ============
   SLA column            1 x 32                     7           39            39
   SLA size column       1 x 16                     6           22            22
   ONU, fallback copies  4 x 16, one ONU entry      6           22            88
                         each
   Window copies         2 x 32, one host word      7           39            78
                         each
   Phase table           1 x 24                     6           30            30
   Demand                1 x 40                     7           47            47
   Flight                1 x 20                     6           26            26
   Link                  1 x 9                      5           14            14
   Kept entry            1 x 17                     6           23            23
   Hint                  1 x 16                     6           22            22
   Credit                1 x 57                     7           64            64
   Estimate              1 x 24                     6           30            30
   Work                  2 x 48, bits 47:0 and      7           55            110
                         95:48
   Grant list buffer     Lane 0 bits 48:0 (49),     7           56 and 55     111
                         lane 1 bits 96:49 (48)
   Burst counters        1 x 48                     7           55            55
   ====================  =========================  ==========  ============  ============

Bit i of a lane's codeword is data bit i for i below k and check bit
``i - k`` above. The lanes sit side by side in the stored word, lane 0 at
bit 0. Each data bit has a column of r bits, and check bit j is the even
parity of the data bits whose column has bit j set. The columns have the
following properties:

- every column has odd weight, at least 3,
- no two columns of a lane are equal,
- every weight below the largest one used gives all of its columns, and
  the columns of the largest weight are picked to balance the numbers of
  data bits that the check bits cover.

The specification gives these properties and leaves the choice of columns
to the encoder, because no port shows it. A host read returns corrected
data, an injection names stored bit positions (section 18.8), and every
column set with these properties corrects every single flip and flags
every double flip of a lane. All-zero data encode to all-zero check bits
with any such set.

The syndrome is the parity check of the stored codeword. A zero syndrome
is a clean read. A syndrome equal to a data column, or of weight 1, is
corrected by flipping that data or check bit. Any other non-zero syndrome
is uncorrectable, which covers every double flip, because two flips leave
a syndrome of even weight. Three or more flips in one lane, which only
several injections into one word can make, are flagged or miscorrected
depending on the columns, so their outcome is not specified and no test
makes them.

The encoder sits in the wrapper's write path, after the registered write
stage where the wrapper has one. The decoder sits on the read data after
the row select of the macros. Every read returns the corrected data with
two flags per lane, corrected and uncorrectable. A lane with the
uncorrectable flag returns its data bits as stored, and no reader uses
them (section 18.6).

18.3 Decode placement and read latency
--------------------------------------

The decoder is placed in the read cycle, so that the corrected word comes
out of the RAM with the latency the RAM has today, wherever the read path
has room for it. The room was measured at the slow corner. The read-data
slack of each RAM is the worst slack of the paths from its macros' outputs
in the synthesis netlist of ``gdb_top`` (``make synth``), timed again with
its constraints and ideal wires. The decoder delay is that of a decoder of
each lane width synthesized alone at the slow corner for speed, from its
input register to its output register less the clock-to-output time. A
read keeps its decoder in the read cycle when the slack less the decoder
delay is at least 700 ps. That keeps it above the 647 ps worst slack of the
whole released netlist with ideal wires, whose layout estimate is -23 ps,
so the decoder path is left the wire allowance of the block's other paths.
Otherwise the read takes one register stage of decode.

The figures and the result are given in the following table. Latency is
the number of cycles from the read to the corrected data, as the unit
sections give it.

.. table:: Decode placement

   ====================  ===========  ============  ==========  ==========  ============  =========
   RAM                   Widest lane  Read slack    Decoder     Remaining   Decode        Latency
                         (data bits)  (ps)          (ps)        (ps)
   ====================  ===========  ============  ==========  ==========  ============  =========
   SLA columns           32           2,129         370         1,759       Read cycle    2
   SLA size column       16           Not measured  341         Not known   Read cycle    2
   ONU copies            16           1,272         341         931         Read cycle    1
   Fallback copies       16           1,504         341         1,163       Read cycle    1
   Window copies         32           1,771         370         1,401       Read cycle    1
   Phase table           24           1,508         359         1,149       Read cycle    1
   Demand                40           1,310         425         885         Read cycle    1
   Flight                20           1,091         354         737         Read cycle    1
   Link                  9            2,207         305         1,902       Read cycle    1
   Kept entry            17           1,337         358         979         Read cycle    1
   Hint                  16           2,598         341         2,257       Read cycle    1
   Credit                57           1,614         457         1,157       Read cycle    1
   Estimate              24           2,227         359         1,868       Read cycle    1
   Work                  48           872           401         471         One stage     2
   Grant list buffer     49           1,897         426         1,471       Read cycle    1
   Burst counters        48           2,065         401         1,664       Read cycle    1
   ====================  ===========  ============  ==========  ==========  ============  =========

The decoder figures come from a scratch synthesis that no make target
repeats, so the build of the block confirms them with ``make synth``. The
SLA size column has no read slack, because the released netlist has no
path from its macros (section 18.1). Its word is read with the other
columns of the entry and decoded in the same cycle, and its readers, the
background copy and the scrub, take it at the latency of 2 of the SLA read
port (section 6.9). Its read path is timed first by the synthesis of the
SECDED build, and should it miss the rule of this section the column takes
a stage of decode that only those two readers see. The flight RAM is the
closest of the measured RAMs, 37 ps above the rule, and the layout must
confirm it. The macro choices of section 18.1 change the clock-to-output
time of the SLA, ONU, window and grant list macros, which these figures do
not include.

The work RAM takes one stage of decode, so a work entry read by the Count,
Grant or Write-back pass is used one cycle later than before. Each of those
passes grows by one cycle of pipeline fill, and no interface of the solver
changes.

On the write side the encoder adds 157 ps (link) to 239 ps (credit) to a
write-data path. Every write path has room for it except that of the demand
RAM, whose write data keep 753 ps of slack with ideal wires and 40 ps in
the layout estimate. The demand RAM therefore takes a registered write
stage with the encoder after it, as the masked table RAMs have, and its
writes reach the array one cycle after the write port takes it
(section 18.5).

18.4 Link walk
--------------

The walk of section 7.8 feeds the link read of one entry straight back as
the address of the next. The link decoder fits that loop (section 18.3),
so the corrected link is the next address, and the walk keeps one entry
per cycle with no cancelled or repeated read. The flags of a link read
are known in the cycle after the read, which is the cycle in which the
entry's walk entry leaves, so the entry's ``last`` and ``onu_last`` fields
can take them.

When the link read of an entry that is not the last of its ONU is
uncorrectable, the walk ends at that entry. The entry is sent with
``last`` and ``onu_last`` set, so the solver closes the ONU's group there,
no further read is issued, and the walk's decisions are applied as usual
up to that entry. The port's lists are then rebuilt as given below. The
link of the last entry of an ONU is not used (section 7.8), so an error in
it is neither counted nor acted on.

A rotation to a left-out allocation that is linked reads the kept entry of
that allocation in the cycle after the rotation is taken, unless the
rotation is taken and not applied (below). No other rotation reads a RAM,
and no rotation reads a link word, because the heads and tails of the
lists are held in flops. A rotation therefore has no link error to judge
or count. When its kept entry read is uncorrectable, the rotation is taken
and not applied, and the port's lists are rebuilt.

A rebuild of port p starts in the cycle after the decision of the walk's
last entry, or, after a bad kept entry, in the second cycle after the
rotation is taken, which is the cycle in which a rotation to a left-out
allocation would be applied (section 7.9). In its first cycle it empties
p's ring and every ONU list, keeps the ``linked`` flags and poll marks as
they are, and finds the lowest linked allocation with the find of the
poll sweep (section 7.7). It visits that allocation in the next cycle, and
in each cycle of a visit it finds the next linked allocation above it. An
allocation visited in cycle t is linked in cycle t + 1, at the tail of its
ONU's list under the ONU that the ingress copy (section 7.12) holds in
cycle t. Like the sweep it can spend a cycle without a visit, which the
ports do not show, at most one for each group of 32 allocations. With m
allocations linked and n such cycles, its last visit falls in cycle
``m + n`` of the rebuild, counting its first cycle as 0, and it ends with
its last link in cycle ``m + n + 1``, or in cycle 0 when no allocation is
linked. It therefore ends at most
``ALLOCS_PER_PORT + ALLOCS_PER_PORT / 32 + 1`` (529) cycles after it
starts. Because no allocation is linked or unlinked while it runs, no
group found by the find is empty when it is searched, so n is 0 in every
rebuild of the port.

While the rebuild runs, p's FIFO is not emptied (section 7.1), its poll
sweep does not start and its walk start waits, and the bounds of sections
7.7 and 7.12 count from its end. Nothing else pauses it. Write-back words
of p are applied beside it as usual, because they write no link and read
no ONU. A bank swap and SLA copy of p do not pause it either, so an
allocation visited during the copy is linked under the ONU of the old or
the new bank, as its copy word has or has not arrived. One linked under an
ONU that its new entry does not name is unlinked by the walk's ONU check
(section 8.3.3), as after a swap (section 7.12). The rotation of the solve
whose walk ended early is taken and not applied, because its kept entries
describe the old lists. No other rotation of p comes while the rebuild
runs, because p's next walk waits for its end. The new walk order is the
ascending order of the allocations within each ONU, with the ONUs in the
order of their lowest linked allocations, from the ONU of the lowest
linked allocation.

The link RAM of a port is written only by the port's own lists. The words
written by each operation are given in the following table. A link word
that no row writes keeps its contents, and with them any error, until the
scrub or a later write reaches it.

.. table:: Link RAM writes

   ================================================  ===============================================================
   Operation                                         Link word written
   ================================================  ===============================================================
   Link of an allocation at the tail of a list that  The old tail's word, with the new allocation. The first
   is not empty (report, activation, poll, rebuild)  allocation of an ONU writes no word
   Decision with ``unlink`` of an entry that has a   The predecessor's word, with the link read for the removed
   kept predecessor in its ONU                       entry, or 0 when that read was uncorrectable. When the
                                                     removed entry is its ONU's last, the predecessor becomes the
                                                     tail and the value is not used
   Rotation to an allocation that is not the first   The old tail's word, with the old head
   kept entry of its ONU
   Initialization sweep                              Every word, with 0
   Scrub, repair or injection write                  The word that the slot read
   ================================================  ===============================================================

A rebuild therefore writes the word of every linked allocation that is not
the last of its ONU in the new lists. The words of the other allocations
are neither read by a walk nor written by the rebuild, so an error left in
one of them is found by the scrub.

A decision also writes the words of its entry's allocation in the demand,
flight and kept entry RAMs, as given in the following table. Every such
write encodes its data again, so an error in a word that the decision
writes is gone after the write. A word that no row writes keeps its
contents and any error.

.. table:: Decision writes

   ==========  ================================  =================================================================
   RAM         Written when                      Data written
   ==========  ================================  =================================================================
   Demand      ``unlink`` or ``clear`` is set,   Demand 0, with the stamp as the walk read it
               or the entry is stale
   Flight      ``clear`` is set                  In-flight words 0, with the in-flight tag as the walk read it
   Kept entry  ``unlink`` is clear               ``onu`` is the ONU that the entry was walked under. ``first`` is
                                                 set when no earlier entry of that ONU was kept in the walk, and
                                                 ``previous`` is the last such entry, or 0 when ``first`` is set
   ==========  ================================  =================================================================

A stamp or tag that the walk read as uncorrectable is written as 0
(section 18.6). The stale test of section 7.4 takes the stamp as the walk
read it, so an entry whose demand word read as uncorrectable is stale
whenever the count c of that test is above ``stale_frames``, and its
demand word is then written whatever the decision. With c at or below
``stale_frames`` such a word is written only with ``unlink`` or
``clear``.

18.5 Bypasses
-------------

The ingress passes the demand and flight words of a report or write-back
to the next word of the same allocation through a bypass of the RAMs
(section 7.11), and the monitor passes an estimate being formed to the next
event of the same allocation (section 12.3). A bypass compares addresses
and forwards the corrected data that its stage holds, never a raw
codeword, and its own flags go with it. A word that the bypass serves
counts no error, because the RAM read it replaces is not used.

Each demand and flight RAM of the ingress has one bypass register. It
holds the last word that a datapath write (a report, a write-back, a
decision or the initialization sweep) put into the RAM, with its
allocation, until the next datapath write of that RAM replaces it. A
report or write-back of that allocation takes its old word from the
register however many cycles later it comes, not only when it follows at
once. A scrub, repair or injection write to any word of the RAM empties
the register in the cycle in which the RAM's write port takes it, so the
next update of every allocation reads the RAM and judges the word it
reads, the flipped word after an injection included.

The demand RAM's write stage (section 18.3) adds one cycle, the landing
cycle, in which a written word is on its way to the array. A demand word
is read by a write-back, a walk step and a host read. A read by any of
them in the landing cycle of the word takes the staged data through the
bypass, so no reader meets the write in the macro. Reports, activations
and poll links read no demand word (sections 7.15 and 18.6), so none of
them meets a landing cycle. When the staged write is a scrub, repair or
injection write, such a read withdraws it, so the word stays in the array
as it was (section 18.7). The read then takes the word as the scrub read
it, corrected, with the flags of that read, and counts them like a read of
the array. A scrub or injection read does not read a word in its landing
cycle (section 18.7). ``o_ram_active`` is
high in the landing cycle (section 7.15), so the occupancy group is awake
when the word reaches the array.

The flight RAM has no write stage, so a flight word has no landing cycle.
A write of the word reaches the array in the cycle in which the write port
takes it, and a read of the word in that cycle returns it as it was before
the write. A flight word is read by a report, a walk step and a host read.
A report that reads the flight word of its allocation in the cycle in
which the report before it writes that word is served by the bypass
register. A walk step never reads a word that is written in the same
cycle, because a decision writes only an allocation that the walk has
passed. A host read taken in the cycle in which a report, a write-back or
a decision writes the same allocation answers with the demand and flight
words as they were before that write, because the demand write lands one
cycle later.

18.6 Uncorrectable words
------------------------

No reader uses a lane that reads uncorrectable. What each reader does
instead is given in the following table. A reader that uses some lanes of
a word judges only those (an ONU entry is one lane of an ONU word, a host
read of a window word one lane of a window entry), and a reader that reads
several RAMs for one item treats the item as bad when any lane it uses is
bad. Every rule keeps the reservations of the frame at least as large as
the tables give, so no rule can lead to an overlap, to a grant that the
active tables do not give, to a grant outside a sleeping or unranged ONU's
windows, to a hang or an unbounded walk, or to a need for reset.

.. table:: Readers of an uncorrectable word

   ====================  ======================  ================================================================
   RAM                   Reader                  Action
   ====================  ======================  ================================================================
   SLA column 0 to 4     Credit engine lookup    The entitlement is marked bad. The solver treats the entry as
                                                 disabled (decision ``unlink`` and ``clear``, no grant), and the
                                                 engine writes no credit entry for the lookup
   SLA size column       Credit engine lookup    Not judged and not counted (section 18.1)
   SLA column 0 to 4     Commit walk             Commit rejected, code 23, entry the allocation
   SLA column 0          Background copy         The allocation's SLA copy word is sent with ``enable``, ``onu``
                                                 and ``reporting`` at 0 (section 6.8). The raw codeword is
                                                 written to the new shadow bank
   SLA column 1 to 4     Background copy         The raw codeword is written to the new shadow bank unchanged, so
                                                 the shadow reads uncorrectable too
   SLA size column       Background copy         The raw codeword is written to the new shadow bank unchanged,
                                                 and the walk of the next commit rewrites it
   ONU copy 0            Solver                  The ONU is not eligible in that solve, so its entries get no
                                                 grant and no poll, and keep their demand
   ONU copy 1            Placer                  The ONU's records are not placed, and its windows are written
                                                 as placeholders of size 0 and profile 0, each reserved in the
                                                 frames in which it is due (section 10.4). Its
                                                 ranging entry is written with ``placeholder`` set, so it is not
                                                 streamed and its span stays reserved, and the ranging ends
                                                 with a time-out (section 13.4)
   Shared ONU copy       Commit walk             Commit rejected, code 22, entry the ONU
   Shared ONU copy       Wake sweep              The ONU is marked for the awake clear as if frame n were one of
                                                 its wake windows (section 14.2)
   Shared ONU copy       Background copy         The raw lane is written to every copy's new shadow bank
                                                 unchanged
   Fallback copy         Fallback                The entries of that ONU are not streamed
   Window copy 0         Placer                  The window gives no entry, and the gap around it is reserved as
                                                 given below the table
   Window copy 0         Background copy         The raw lane is written unchanged, and no latency-critical copy
                                                 word is sent for the window (section 6.8)
   Window copy 1         Commit walk             Commit rejected, code 24, entry the window
   Phase table           Solver                  The solve takes ``F0 = 0`` and ``WS = GRANTS_PER_LIST``, so F is
                                                 0 or less and X is 0 (section 8.3.1). F is negative when a
                                                 discovery window is open, and the solve uses it as it uses any
                                                 negative F. It gives no catch-up, share, fill or extra-only
                                                 grant, and gives the assured and poll grants of section 8.3 as
                                                 usual
   Flight                Report                  The in-flight words and tag read as 0, so the demand is written
                                                 as R (section 7.3) and the flight word is written whole with 0.
                                                 A report reads no demand word, because it replaces the demand
                                                 and the stamp
   Demand                Write-back              The demand and stamp read as 0, so both are written as 0, and
                                                 the flight word is written as usual. A write-back reads no
                                                 flight word, because it replaces the words and the tag
   Demand or flight      Walk                    The entry's ``demand`` is 0
   Link                  Walk                    The walk ends at the entry, and the lists are rebuilt
                                                 (section 18.4)
   Kept entry            Rotation                The rotation is not applied, and the lists are rebuilt
                                                 (section 18.4)
   Hint                  Placer                  The hint reads as 0, so the window is not granted
   Credit                Lookup or debit         The entry reads as zero (``used`` clear), and the lookup or
                                                 debit writes its result, a debit of an unused entry writing
                                                 the zero entry
   Estimate              Monitor event           The estimate reads as zero, and the new estimate is written
   Estimate              Solver lookup           E is 0
   Work                  Count, Grant,           The work entry is dropped from that pass and every later pass
                         Write-back              of the solve, because the Grant pass never writes back an entry
                                                 that it read as uncorrectable. It gives no record, no
                                                 write-back word and no debit
   Grant list buffer     Stream                  The entry is not streamed, nor is any entry after it up to the
                                                 next entry that reads clean or corrected with
                                                 ``first_of_burst`` set. The entry streamed before it ends its
                                                 burst (section 11.2). The rest of the list is streamed
   Grant list buffer     Fallback                The entry is not streamed. The other entries are evaluated as
                                                 section 11.4 gives
   Grant list buffer     Burst supervisor        The entry is taken as a placeholder, which ends the burst being
                                                 grouped (section 15.2)
   Burst counters        Counter update          The word reads as zero, so its counters restart at zero
   Table or live RAM     Host read               The read ends with ``PSLVERR`` and reads 0 (section 5.1). A
                                                 supervisor read still clears its counter word, all three
                                                 counters of the ONU, since none of them can be trusted,
                                                 writing zero counters with their check bits
   ====================  ======================  ================================================================

The placer's gap rule for a window whose word is uncorrectable in window
copy 0 covers the window's real span whatever its bad word holds, because
the commit keeps the enabled windows of the port in ascending,
non-overlapping order in every copy. The gap runs from the end of the
readable enabled window before the bad one to the start of the readable
enabled window after it, with 0 and ``FRAME_WORDS`` at the ends of the
list. The window before the gap bounds it whether or not it is reserved in
the frame, because its end is all that a later bad word can be placed
after. Bad words in a row, enabled or not, share one gap, from the end of
the readable enabled window before the first of them to the start of the
one after the last. The open discovery windows that start inside the gap are placed
clear of every enabled window by the commit, so they keep their entries,
and the gap is split around them into reserved items without an entry:
from the gap's start to the first discovery window, between the two
discovery windows, and from the last discovery window to the gap's end.
An item of size 0 is left out. All items thus stay ascending and disjoint,
as section 10.5 takes them, and no serial-number or other grant is placed
over the bad window. As an example, with enabled windows at 1,000 to 1,199,
at 5,000 to 5,399 (bad) and at 9,000 to 9,099, and the serial-number
window open at 3,000 to 3,499, the placer reserves 1,200 to 2,999, places
the serial-number window, and reserves 3,500 to 8,999. It does so also in
a frame in which the window at 1,000 is not reserved, and dynamic bursts
may then lie over 1,000 to 1,199 but not over 1,200 to 8,999.

The gap items take free capacity that the solve counted, so records that
no longer fit are lost as a truncation of section 10.9, with its placer
fault event. A window whose ONU entry is bad in the placer's copy is
written with size 0, so that no fallback grants it (section 11.4). Records
dropped by these rules are written back like placed ones (section 8.8), as
after a truncation.

A bad SLA word in an active bank stays until a commit of the port swaps
it out and the background copy overwrites it, so its allocation has no
dynamic grant until then. Its windows are still granted, because the
placer reads only the window table and the ONU copy. A bad size word is
rewritten by the walk of every commit of the port, and the background copy
of a passing commit rewrites the other bank, so a bad size word never
outlasts one passing commit. A bad word in a shadow bank rejects every
commit that reads it until the host rewrites the entry. A bad phase entry
costs the shares and the fill of the frames of its phase until a commit of
the port swaps it out. Occupancy, credit, estimate and counter words are
rewritten by the next normal write of the word.

A lane of the ONU or window table that is uncorrectable in one copy and
readable in another is repaired from that copy in the next scrub slot in
which the table reads (section 18.7). The time until then has no strict
bound, because the table skips every slot in whose first cycle one of its
copies has another read, and the placer reserves the gap of a bad window
in every frame until the repair. As an example, let window w be bad in window copy 0 of the shadow
bank and clean in copy 1. A commit of the port passes, because its walk
reads copy 1, and the bank becomes active. The placer then reserves w's
gap in every frame until the repair, about two frames at the reset value
of ``SCRUB_INTERVAL`` when the table reads in the first slot after the
placer's read. The background copy of that commit has meanwhile written
the raw lane of w into both copies of the new shadow bank, so the next
commit is rejected with code 24 and entry w until the host rewrites w. A
lane that is uncorrectable in every copy stays until the host rewrites its
entry, or, in the active bank, until a commit swaps it out and the
background copy overwrites it.

A double error in one copy of the ONU or window table with the other
copies clean is otherwise handled by each reader on its own copy. In the
case of a bad window in the commit walk's copy only, the commit is
rejected, nothing reaches the active bank, and the repair lets the host's
next commit pass. In the case of a bad window in the placer's copy only,
the commit passes, and the placer reserves the gap, so no serial-number or
other grant is placed over the window.

An uncorrectable list entry ends the burst of the entries streamed before
it and drops the rest of that burst, so every streamed burst begins with
the entry that opened it in the placed list, with the overhead, management
slot and start of that entry, and ends no later than the placed burst.
Window, placeholder and discovery entries have both marks set
(section 10.7), so a bad one of them costs its own entry only. The burst
supervisor groups the entries it reads by the same rule, so it expects
exactly the streamed bursts when it reads the same flags as the stream. A
lane that gains its second flip between the stream's read and the
supervisor's read makes the supervisor expect less of that burst than was
streamed, so its lost, late and rogue counts can be wrong for that burst.
That case changes counts and no grant.

18.7 Scrubbing
--------------

A single flipped bit is corrected on every read but stays in the RAM, and
a word that is rarely read could gather a second one. Scrubbing reads
every protected word in turn and writes it back corrected. The power
coordinator times the scrub interval, ``SCRUB_INTERVAL`` (section 5.3),
and grants a scrub slot to every protected RAM at once when it expires.
No unit keeps a timer of its own, so no unit is enabled between slots.

Let e be the first cycle after the initialization sweep (cycle 512 of
section 17.3), or the cycle after a write of ``SCRUB_INTERVAL``, and N the
register's value. Slots start in cycles ``e + N``, ``e + 2N`` and onward,
so the first slot after reset starts in cycle ``512 + N``. The write cycle
is the cycle in which the register unit takes the write and raises
``i_scrub_interval_write`` of the power coordinator. The coordinator does
not read the register in that cycle, and times the slots by the new value
from cycle e. A slot that the old value would start in cycle e is not
started, and a slot that runs in the write cycle runs to its end. N = 0
grants no slot, so no scrub, repair or injection is made until the
register is written again. Values 1 to 3 act as 4, the slot length
``SCRUB_SLOT_CYCLES``.

The power coordinator drives ``o_scrub_slot`` high in the four cycles of
every slot and ``o_scrub_start`` high in the first cycle of every slot.
With N of 4 or less the slots follow each other without a gap, and
``o_scrub_slot`` stays high. The report ingress, credit engine, traffic
monitor, solver, grant output and burst supervisor therefore take the first
cycle of a slot from ``o_scrub_start``. The register unit counts the cycles
of ``o_scrub_slot`` from its rising edge modulo ``SCRUB_SLOT_CYCLES``,
which marks the same cycles because every slot lasts exactly four cycles.
Reset ends any slot (section 14.7).

The reset value scrubs every protected word about once a second: the hint RAM, the
deepest, takes 4,096 slots for one pass, which is 311,037,952 cycles at
the reset value of 75,937 when no slot is skipped. A RAM whose read port
is busy in the first cycle of every slot is never scrubbed. This can
happen when N is a multiple of ``FRAME_WORDS`` and every slot meets a read
that comes at the same word of every frame, so N should not be a multiple
of 38,880. The reset value is not.

A slot that starts in cycle s lasts from s to ``s + 3``. In those cycles the
solver, the credit engine, the traffic monitor, the grant output and the
burst supervisor are enabled, the report ingress is active, and every RAM
group is awake (section 14.4). The power coordinator raises every unit
enable and wakes every group in those cycles itself, whatever the active
outputs of the units (section 14.3). The activity counters count these cycles
like any other (section 14.5). At the reset value a slot comes about once
in two frames, so the slots add 4 cycles in 75,937 to each counter.

Each protected RAM keeps a scrub address, which is 0 after the
initialization sweep, except that the copies of a table share one. The ONU
table keeps one address ``{port, bank, onu[6:2]}`` for ONU copies 0 and 1,
the shared ONU copy and the fallback copies, and reads in a slot that word
of the three ONU copies and word ``{bank, onu[6:2]}`` of the fallback copy
of that port. The window table keeps one address ``{port, bank, window}``
for window copies 0 and 1. A table is scrubbed as one RAM, so its copies
read, skip and advance together. The slot uses each RAM as follows:

1. In cycle s the RAM reads the word at its scrub address, unless its read
   port takes another read in s, for a single-port RAM its port takes any
   other access in s, or a write of that word reaches the array in s. The
   grant list buffers are single-port RAMs, each buffer on its own, so a
   stream, supervisor or fallback read, a placer write or a sweep write of
   the buffer in s skips its slot. A
   table reads only when every copy that it reads can. Every other reader
   comes first, so a scrub never delays a datapath or host access. A RAM
   that does not read in s skips the slot and keeps its scrub address.
2. The word is decoded as every read is. Every lane with an error is
   counted, in every copy that reads it (section 18.9).
3. The RAM writes the word back in cycle ``s + L + 1``, where L is its read
   latency of section 18.3: ``s + 3`` for the SLA columns, the size column
   included, and the work RAM, and ``s + 2`` for every other RAM. A lane is
   rewritten when it is correctable, with its corrected data. In a table a
   lane that is uncorrectable in one copy and reads clean or corrected in
   another is rewritten too, with the corrected data of that other copy.
   Every other lane is written as it was stored. A copy is written only
   when at least one of its lanes is rewritten, so a clean word, or one
   whose only errors are uncorrectable in every copy that reads it, is not
   written.
4. The scrub address advances to the next word, wrapping at the RAM's
   depth, whether or not the write was made.

A read of a table copy by the solver, the placer, a fallback, the wake
sweep, the commit walk, the background copy or the host that finds a lane
uncorrectable requests a repair of its word, unless the table already has
one pending. The address of a fallback copy's word of port p is taken as
the ONU table address ``{p, bank, onu[6:2]}``. In the next slot in which
the table reads, it reads the word to repair instead of its scrub word,
with steps 1 to 3, and the scrub address does not advance. The request is
no longer pending from the cycle after that read. A request that finds
another pending is dropped, and the next read of the word, or the scrub
pass, finds the lane again.

A scrub or repair write is dropped in any of the following cases, and its
word is corrected on the next pass or the next request:

- the RAM's write port takes another write in the scrub write's cycle, or,
  for a single-port RAM such as a list buffer, its port takes any other
  access in that cycle,
- another write to the same word reaches the array in any cycle from the
  scrub read to the cycle in which the scrub write would reach it,
- a read of the same word falls in the cycle in which the scrub write would
  reach the array.

A scrub write therefore never blocks a datapath read and never undoes a
newer value. The masked table RAMs register their writes, so they meet
the last case in the cycle after their write port took the scrub write,
and withdraw it from the array in that cycle. A withdrawn write reaches
no copy, and ``SCRUB_WRITES`` does not count it. A write reaches the array in the cycle in which the write port
takes it, or one cycle later for the masked table RAMs and the demand RAM,
which register their writes, so every scrub write reaches the array by
cycle ``s + 3``. A scrub write goes to the copy, bank and port that it
read, and the scrub reads active and shadow words alike.

The report ingress applies these rules as follows. The hint RAM is one RAM
for the scrub, with one scrub address over its 4,096 words, although it is
built of 8 banks (section 17.2). A placer read of any bank in cycle s
therefore makes it skip the slot, and a hint store to any bank in the
cycle of its scrub write drops the write. The demand RAM's write port
takes the scrub write in cycle ``s + 2`` and the word reaches the array in
``s + 3``. A read of that word in ``s + 3`` is known only in that cycle, so
the demand RAM withdraws the staged write then (section 18.5), and it is
not counted in ``SCRUB_WRITES``. A scrub, repair or injection write of the
demand or flight RAM empties that RAM's bypass register (section 18.5).

``SCRUB_WRITES`` (section 5.3) adds one for every RAM instance that a scrub
or repair write reaches, so a repair of two copies adds two. Injection
writes add nothing. The register unit adds a write at the end of the cycle
after the one in which it reaches the array, as it adds errors
(section 18.9).

18.8 Error injection
--------------------

The host injects an error by naming one RAM instance, a word address, a
lane and one or two bit positions of that lane's codeword in
``ECC_TARGET`` and ``ECC_INJECT`` (section 5.3), and writing 1 to
``ECC_INJECT`` bit 31. The command is pending from the cycle after the
write. In the next slot in which the named RAM makes its read (step 1 of
section 18.7), it reads the named word instead of its scrub word, flips the
named bits of the stored codeword and writes the word back without
encoding it again, in the cycle in which a scrub write would be made. The
other lanes and bits are written as they were stored. An injection into
one copy of a table reads and writes that copy only, and the other copies
of the table skip the slot. The injection read counts no error and
corrects nothing, and no scrub address advances. The command stays pending
until its write reaches the array. ``ECC_INJECT`` bit 31 reads 1 up to
that cycle, the cycle of the owner's done pulse (section 18.11), and 0 from
the next cycle. A write that is dropped by the rules of section 18.7 is made again
in the next slot.

A write of ``ECC_INJECT`` with bit 30 set cancels a pending command and
stores nothing else. ``ECC_INJECT`` bit 31 reads 0 from the next cycle. An
injection write that the RAM's write port takes in the cycle of the cancel
or before it is made, and no later one is. A command that cannot complete,
because N is 0 or because its RAM skips every slot, is ended this way. With
no command pending, a write with bit 30 set stores nothing and starts no
command, whatever its other bits hold.

The RAM instances are numbered as given in the following table, where p is
the port and b the bank or buffer. The bank is the RAM's own bank 0 or 1,
of which the port's bank bit names the active one (section 6.11). A start
is refused (section 5.1) and does nothing when it names an instance, word,
lane or bit that the build does not have, or a RAM held in flops, or, with
bit 16 set, two equal bit positions. The second bit position is not used
when bit 16 is clear. Bit positions follow section 18.2, so a position of k
or more flips a check bit.

.. table:: RAM instances

   =============  ====================================  =======  ==========
   Instance       RAM                                   Words    Lanes
   =============  ====================================  =======  ==========
   0 to 47        SLA column c (0 to 4, 5 for the size  512      1
                  column) of bank b of port p, at
                  ``12 * p + 6 * b + c``
   48             ONU copy 0                            256      4
   49             ONU copy 1                            256      4
   50             Shared ONU copy                       256      4
   51 to 54       Fallback copy of port ``p - 51``      64       4
   55             Window copy 0                         512      2
   56             Window copy 1                         512      2
   57             Phase table                           1,024    1
   58 to 61       Demand RAM of port ``p - 58``         512      1
   62 to 65       Flight RAM of port ``p - 62``         512      1
   66 to 69       Link RAM of port ``p - 66``           512      1
   70 to 73       Kept entry RAM of port ``p - 70``     512      1
   74             Hint RAM                              4,096    1
   75 to 78       Credit RAM of port ``p - 75``         512      1
   79 to 82       Estimate RAM of port ``p - 79``       512      1
   83             Work RAM                              256      2
   84 to 91       Grant list buffer b of port p, at     256      2
                  ``84 + 2 * p + b``
   92 to 95       Burst counter RAM of port ``p - 92``  128      1
   =============  ====================================  =======  ==========

The word address of each RAM is given in the following table, most
significant field first. It is the address that ``ECC_TARGET`` names and
``ECC_FIRST`` reports.

.. table:: Word addresses

   ===========================  ============================  ====  ====================================================
   RAM                          Address                       Bits  Fields
   ===========================  ============================  ====  ====================================================
   SLA columns                  ``alloc``                     9     Allocation index of the port
   ONU copies 0, 1 and shared   ``{port, bank, onu[6:2]}``    8     Entry of ONU o in lane ``o[1:0]``
   Fallback copy                ``{bank, onu[6:2]}``          6     Entry of ONU o in lane ``o[1:0]``
   Window copies                ``{port, bank, window}``      9     Host word w of the window in lane w
   Phase table                  ``{port, bank, phase}``       10    Frame phase 0 to 127 (section 6.10)
   Demand, flight, link         ``alloc``                     9     Allocation index of the port
   Kept entry, credit           ``alloc``                     9     Allocation index of the port
   Estimate                     ``alloc``                     9     Allocation index of the port
   Hint                         ``{port, slot, alloc}``       12    The hints of the cutoff of frame c are in slot
                                                                    ``c mod 2``, where c is the superframe count of
                                                                    the frame in which that cutoff falls
   Work                         ``index``                     8     Work entry in walk order, 0 for the first
                                                                    (section 8.3.5)
   Grant list buffer            ``index``                     8     List entry index (section 10.7)
   Burst counters               ``onu``                       7     ONU of the port (section 15.5)
   ===========================  ============================  ====  ====================================================

An injection flips stored bits only, so a test can build a latent error
with one command, let a scrub pass correct it, and flip another bit of the
same word. One flip, a scrub of the word and a second flip leave a
correctable word. Two flips with no write of the word between them, or one
command with two bits, leave an uncorrectable one. Any write of the word
in between, by the host, the datapath or a scrub, encodes it again.

18.9 Error reporting
--------------------

Every lane that reads with an error on a read whose data is used, or on a
scrub or repair read, counts once. A read whose data is used is one that
section 18.6 judges, so a link of the last entry of an ONU, a hint word of
an allocation without a hint for the cutoff, the size column on a credit
engine lookup, and a lane that the reader does not use, count nothing.
Injection reads and the initialization sweep count nothing. A lane that a
reader finds and its repair read finds again counts twice. A lane is
counted in the cycle in which its corrected data leave the wrapper, and
the register unit adds it at the end of the next cycle, with the two
exceptions given below.

Whether data are used is decided for each reader as follows:

- A walk step uses the demand and flight words of every entry, including
  the entry of a non-reporting allocation. The solver takes the estimate
  as the demand of such an entry (section 8.3.3), but the ingress still
  tests its stamp for staleness (section 7.4), and its decision can write
  the stamp and tag back (section 18.4), so both reads count as they do
  for any other entry.
- A credit engine lookup counts its credit lane only when the SLA lanes of
  the lookup read clean or corrected. When they are uncorrectable, the
  engine uses nothing of the credit word (section 18.6), so its lane counts
  nothing and a correctable error in it stays. Because the SLA lanes are
  known one cycle after the credit data, every credit count of the engine,
  of lookups, debits, host reads and scrub reads alike, is made 2 cycles
  after its data leave the credit RAM.
- A solver lookup of an estimate counts only when the solver takes E as the
  demand (section 12.3). The solver tells the monitor 4 cycles after the
  lookup, so every count of the traffic monitor, of lookups, events, host
  reads and scrub reads alike, is made 3 cycles after its data leave the
  estimate RAM.
- An event read of the traffic monitor that a pass-on serves instead
  (section 12.3) counts nothing, because the event takes the passed-on
  estimate and not the read data.
- A work entry uses both lanes of its word, so the Count, Grant and
  Write-back passes judge both and count both. A pass counts the entries
  whose data it takes, so a read that an aborted pass drops counts nothing.
- A list buffer read by the stream, the fallback or the burst supervisor
  counts every lane of the entry read, including an entry that is dropped
  after an uncorrectable one (section 18.6), because its marks are
  judged.

``ECC_FIRST`` follows the cycle in which a lane is counted, so of two
uncorrectable lanes that different units read within 3 cycles of each
other, the one counted first is taken, which need not be the one read
first.

The register unit keeps a corrected and an uncorrectable counter for each
of the counting groups of the following table, in ``ECC_COUNT[g]``
(section 5.3). Each is 16 bits and saturates at 65,535, and every lane of a
cycle is added. The 58 instances of the table group hold 81 lanes, and every
lane that the group counts in a cycle is added, however many there are. A counter is cleared only by ``ECC_CLEAR`` and by reset.
The table RAMs hold both banks, so the active and shadow table groups of
section 14.4 count together.

.. table:: Counting groups

   ===  ==================  ==========================================================
   g    Group               RAM instances
   ===  ==================  ==========================================================
   0    Occupancy           58 to 74: demand, flight, link, kept entry, hint
   1    Credit              75 to 78
   2    Estimate            79 to 82
   3    Work                83
   4    Tables              0 to 57: SLA columns, ONU, fallback and window copies,
                            phase table
   5    Lists               84 to 91
   6    Supervisor          92 to 95
   ===  ==================  ==========================================================

``ECC_FIRST`` holds the instance, word address and lane of the first
uncorrectable lane since the last clear, and its valid bit. While the valid
bit is set it does not change. When several lanes are uncorrectable in the
cycle that sets it, the lowest instance is taken, then the lowest lane.

``GLOBAL_IRQ`` bit 1 is set in every cycle in which a corrected count is
added, and bit 2 in every cycle in which an uncorrectable count is added,
whether or not the counter has saturated. A write of 1 that clears one of
these bits in such a cycle leaves it set, as for every interrupt status
bit (section 5.7). Bit 1 is masked at reset and bit
2 is not (section 5.3).

``ECC_CLEAR`` clears every ``ECC_COUNT``, ``SCRUB_WRITES`` and
``ECC_FIRST`` at the end of its cycle. Errors and scrub writes added at the
end of the clear cycle itself are counted after the clear, so none is
lost.

18.10 Meetings
--------------

The cases in which a scrub, a repair, an injection, a host access and a
datapath access meet on one word or RAM are given in the following table.
A scrub read or write in the table stands for a repair or injection read
or write as well, unless the row names one. The order of any pair not
listed is free, because they touch different words, or different lanes of
one masked word whose writes do not meet.

.. table:: Scrub, injection and access meetings

   ========================================================  ================================================================
   Meeting                                                   Outcome
   ========================================================  ================================================================
   Scrub read and another read of the RAM in cycle s         The other read is served. The RAM skips the slot, and an
                                                             injection or repair stays pending
   Scrub read and any access of a single-port RAM in s       The access is served. The RAM skips the slot
   Scrub read and a write of its word landing in s           The write is made. The RAM skips the slot, so no word is read in
                                                             the cycle in which it is written
   Scrub write and another write taken in its cycle          The other write is served. The scrub write is dropped, and an
                                                             injection is made again in the next slot
   Scrub write and a single-port access in its cycle         The access is served, with the same outcome
   Host or datapath write of the word after the scrub read   When it reaches the array before the scrub write or with it, the
                                                             newer write stays. The scrub write is dropped, and an injection
                                                             is made again in the next slot
   Read of the word in the cycle the scrub write lands       The read returns the stored word before the scrub. The scrub
                                                             write is dropped, and an injection is made again
   Read of the word after an injection write                 The read decodes the flipped word: one flip corrects, two report
                                                             uncorrectable
   Injection and the scrub of the same RAM in one slot       The injection takes the slot. The scrub address stays
   Injection into a table copy and a pending repair          The injection takes the slot, and the repair stays pending
   Repair request while a repair of the table is pending     The new request is dropped (section 18.7)
   ``ECC_INJECT`` or ``ECC_TARGET`` written while pending    Refused with ``PSLVERR`` (section 5.1), the command unchanged,
                                                             unless the write to ``ECC_INJECT`` has bit 30 set, which cancels
                                                             the command (section 18.8)
   Bank swap or background copy during a slot                No effect on the slot. The copy's writes are newer writes of the
                                                             words they write
   Commit walk of a port during a slot                       The walk's reads come first. A shadow word is scrubbed only in a
                                                             slot in which its RAM has no walk read
   ``ECC_CLEAR`` and an error or scrub write in one cycle    The error or write is counted after the clear
   ``SCRUB_INTERVAL`` written during a slot                  The slot runs to its end. The next slot is timed from the cycle
                                                             after the write
   Reset during a slot or a pending injection                The slot, the command and any repair request are lost, and the
                                                             sweep clears every word
   ========================================================  ================================================================

18.11 Unit ports
----------------

Every unit that owns a protected RAM other than the register unit has the
ports of the following table: the report ingress, the credit engine, the
traffic monitor, the solver, the grant output and the burst supervisor.
They carry the scrub slot from the power coordinator, the injection
command from the register unit and the unit's counted errors back to it.

.. table:: Scrub, injection and error ports of a unit

   ==========================  =====  =====  ==================================================================
   Port                        Dir    Width  Meaning
   ==========================  =====  =====  ==================================================================
   ``i_scrub_slot``            in     1      ``o_scrub_slot`` of the power coordinator, high in the four
                                             cycles of each slot
   ``i_scrub_start``           in     1      ``o_scrub_start`` of the power coordinator, high in the first
                                             cycle of each slot. Every unit of this table makes its scrub
                                             reads in it
   ``i_inject_valid``          in     1      A command is pending, from the cycle after its start to the cycle
                                             of its done pulse or of its cancel, both included. No write port
                                             takes an injection write in a cycle in which it is low
   ``i_inject_instance``       in     7      RAM instance (section 18.8), held while valid
   ``i_inject_word``           in     12     Word address, held while valid
   ``i_inject_lane``           in     2      Lane, held while valid
   ``i_inject_first``          in     7      First bit position, held while valid
   ``i_inject_second``         in     7      Second bit position, held while valid
   ``i_inject_two``            in     1      Flip the second bit too, held while valid
   ``o_inject_done``           out    1      One-cycle pulse in the cycle in which the injection write
                                             reaches the array. Only the owner of the instance pulses
   ``o_ecc_corrected``         out    5      Lanes counted as corrected in this cycle (section 18.9)
   ``o_ecc_uncorrectable``     out    5      Lanes counted as uncorrectable in this cycle
   ``o_ecc_first_valid``       out    1      At least one lane is counted as uncorrectable in this cycle
   ``o_ecc_first_instance``    out    7      Lowest instance of those lanes
   ``o_ecc_first_word``        out    12     Word address of that instance's read
   ``o_ecc_first_lane``        out    2      Lowest uncorrectable lane of that read
   ``o_scrub_writes``          out    5      RAM instances that a scrub write reaches in this cycle
   ==========================  =====  =====  ==================================================================

The outputs describe the cycle in which the lanes are counted, the cycle
in which their corrected data leave the wrappers, or 2 cycles later for the
credit engine and 3 cycles later for the traffic monitor (section 18.9),
and are 0 in every cycle in which the unit has no such read. The most lanes that one unit can count
in a cycle are 17, in the scrub read cycle of the report ingress. The
register unit has one input for each of these outputs of each unit, named
``i_<unit>_ecc_corrected`` and so on with the unit names of section 14.6,
and drives the injection inputs of every unit from one set of outputs,
``o_inject_valid`` to ``o_inject_two``. It counts the errors of its own
table RAMs in the same way, and takes its own scrub slot on
``i_scrub_slot`` (section 5.8).

The register unit also takes the error flag of every live window answer
(section 5.6), as given in the following table.

.. table:: Live window read error of the register unit

   ==========================  =====  ======  ==================================================================
   Port                        Dir    Width   Meaning
   ==========================  =====  ======  ==================================================================
   ``i_host_read_error``       in     1 each  ``o_host_read_error`` of the occupancy, credit, estimate and
                                              supervisor window owners, high only with the owner's
                                              ``o_host_read_done``. A read answered with it high ends with
                                              ``PSLVERR`` and reads 0 (section 18.6). The activity window
                                              has none
   ==========================  =====  ======  ==================================================================
