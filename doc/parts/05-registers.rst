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
                         commit walk or background copy runs (section 6.4)
   Live write            A write of the ONU live state of port p waits while ``i_solve_busy``
                         of p is high, which ends at p's deadline at the latest (section 8),
                         and while ``i_live_hold`` of p is high after p's list completion
                         (section 14.2)
   Live RAM read         A read of an occupancy, credit, estimate, supervisor or activity window
                         waits for the owning unit's answer or its time-out (section 5.6)
   ====================  ==========================================================================

``PPROT`` is ignored, so every access is served whatever its protection
type. ``PSTRB`` is honoured byte by byte on register writes. A write with
no strobe set is a completed write that changes nothing. Table and
live-state words must be written whole.

A transfer ends with ``PSLVERR`` high, and then has no effect and reads 0,
in the cases of the following table. Reads of write-only registers and of
reserved bits return 0 without an error, and writes to reserved bits are
ignored.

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
   ====================  ==================================================  ====================

5.2 Address map
---------------

The 1 MiB address space holds a global block and one block per port, as
given in the following table. Port p's block starts at
``0x40000 + p * 0x10000``. Addresses that the table and sections 5.3 to
5.5 do not name are unmapped.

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
   0x004    ``VERSION``           RO      0x0001_0000   [31:16] major, [15:0] minor
   0x008    ``SIZES0``            RO      parameters    [7:0] ``NUM_PORTS``, [15:8] ``PROFILES_PER_PORT``,
                                                        [23:16] ``WINDOWS_PER_PORT``
   0x00C    ``SIZES1``            RO      parameters    [15:0] ``ALLOCS_PER_PORT``, [31:16] ``ONUS_PER_PORT``
   0x010    ``SIZES2``            RO      parameters    [15:0] ``FRAME_WORDS``, [31:16] ``GRANTS_PER_LIST``
   0x014    ``STATUS``            RO      0             [0] ready (sweep ended), [11:8] commit busy of each
                                                        port, [19:16] interrupt pending of each port,
                                                        [20] global interrupt pending
   0x020    ``GLOBAL_IRQ``        W1C     0             [0] malformed hint (section 16)
   0x024    ``GLOBAL_IRQ_MASK``   RW      0             [0] enable of ``GLOBAL_IRQ`` bit 0
   0x028    ``MALFORMED_HINTS``   RO, RC  0             [15:0] malformed hints counted (section 5.7)
   0x030    ``ACTIVITY_CLEAR``    WO      0             [0] write 1 to clear every activity counter
   =======  ====================  ======  ============  =========================================================

A write of 1 to ``ACTIVITY_CLEAR`` bit 0 clears all activity counters in
one cycle, so they always cover the same cycles. The activity window holds
the counters in the order of the table of section 14.5, from the cycles
counter at 0x00100 to the supervisor group at 0x00144.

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
``awake``. Host and ranging writes of port p are held from the cutoff of p
until p's list is complete or abandoned (``i_solve_busy`` high), and while
the power coordinator clears the awake flags of p after the list completion
(``i_live_hold`` high, section 14.2). A held host write gets wait states
and the ranging write port of p is not ready. Host reads of the live state
are never held.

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
must answer within 8,000 cycles. A solve of all four ports with its
write-back holds the state RAMs for about 7,100 cycles of a 38,880-cycle
frame, which leaves a margin.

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
pulse per event and cycle.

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
                                                        and in a cycle in which the fallback of port
                                                        ``i_power_read_port`` reads (section 6.9)
   ``i_power_read_port``        in     2                Port of the read
   ``i_power_read_onu``         in     7                ONU of the read
   ``o_power_read_entry``       out    ``onu_entry_t``  Active ONU entry, from the cycle after the read
   ``o_power_read_live``        out    ``onu_live_t``   Live state, from the cycle after the read
   ``o_commit_active``          out    1                A commit of some port is at step walk, swap wait or
                                                        copy
   ``o_shadow_access``          out    1                A host access to a shadow register, profile or
                                                        shadow table word is in its access phase
   ``i_active_tables_sleep``    in     1                Sleep of the active table banks
   ``i_shadow_tables_sleep``    in     1                Sleep of the shadow table banks
   ===========================  =====  ===============  ====================================================

The wake sweep reads ONU copy 2 of the active bank, which it shares with
the fallback reads of the grant output, and has a live read port of its
own (section 6.9). It never waits for a solver or placer read. A fallback
read cannot wait, so a sweep read of port p is not taken in a cycle in
which the fallback of p reads, and the sweep of p takes one cycle more for
each such read. A read in the swap cycle of its port returns the old bank, like the
datapath reads (section 6.4). The live state returned is the one at the
start of the read cycle, without a write of that cycle.

``o_shadow_access`` is high in every cycle in which a host transfer is in
its access phase before ``o_pready``, after the initialization sweep, and
addresses an S register of section 5.4, a profile, or a word of the SLA,
ONU or window table. A transfer that the decoder answers with an error of
section 5.1 (unmapped, read-only or partial table write) does not count.
A shadow write refused while the commit is busy does count.

Every RAM of a table bank takes the sleep input of its group. The active
banks of all ports take ``i_active_tables_sleep`` and the shadow banks take
``i_shadow_tables_sleep``, and a bank changes group at its swap. The
register unit accesses the table RAMs in the cases of the following
table, and the group's sleep input must be low in each of their cycles.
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
   Background copy           Active, shadow   Step copy                         ``o_commit_active``
   SLA, ONU, window read     Active           The read cycle                    The reading unit's enable
   Fallback ONU read         Active           The read cycle                    The grant output's enable
   Window scan read          Active           ``i_scan_read_valid`` high        ``i_window_scan``
   Wake sweep read           Active           The read cycle                    The power coordinator's sweep
   ========================  ===============  ================================  ==============================

The solver's window scan is the one read that the unit enables do not
cover. The solver scans the windows of port p for ``WINDOWS_PER_PORT``
cycles from the cycle after each cutoff strobe of p, and the scan goes on
when the solve is abandoned and the solver is disabled. The solver gives
an index but no read strobe, so the top level counts these cycles from the
cutoff strobe and drives ``i_scan_read_valid`` of p with the count. The OR
of the scan reads of all ports is the power coordinator's
``i_window_scan`` (section 14.4), which keeps the active tables awake.
