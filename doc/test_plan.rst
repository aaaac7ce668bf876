Test plan
=========

Gatineau-DBA is verified by a class-based top-level testbench, by unit
testbenches for the units that are hardest to reach from the ports, and by
formal proofs at small sizes. The top-level testbench models the four
framers, the burst receivers, the radio unit and ONU populations that
report, stay silent, sleep or go rogue. Its scoreboard holds the
transaction-level reference model, written from the specification, which
computes every frame's grant lists and every counter, and the lists are
compared entry by entry. Every test is self-checking, runs on fixed seeds
with assertions on, and ends with one line ``N passed, M failed``.

The status column says whether a test exists in the repository or is
planned. It records no result, except in section 7, whose status column
gives the outcome of one run on the SECDED build.

1. Invariant checkers
---------------------

The checkers below run in every top-level test on every published list
for which the reference model has computed the expected list. They are the
functions of ``dv/tb/gdb_check_invariants.sv``.

.. table:: Invariant checkers

   ====  ===================================  ===========================================================  ========
   No.   Checker                              Fails when                                                   Status
   ====  ===================================  ===========================================================  ========
   1.1   ``check_bursts``                     Two bursts of a port overlap on the receive timeline once    exists
                                              overhead and equalization delay are applied, a burst leaves
                                              the frame or meets a reserved window, or the grants plus
                                              overhead of a list exceed the frame
   1.2   ``check_eligibility``                A sleeping, deactivated or unranged ONU is granted outside   exists
                                              its windows
   1.3   ``check_windows``                    A fixed window in its phase, or a latency-critical window    exists
                                              that the model grants, is missing or moved
   1.4   ``check_assured``                    A backlogged assured allocation receives less than its rate  exists
                                              over any 8 frames in which it is backlogged and the list is
                                              complete
   ====  ===================================  ===========================================================  ========

2. Unit tests
-------------

Unit tests run from the repository root with the simulator's own file list
``dv/unit/<unit>/test.f``, and also compile under Verilator. Each compares
its unit with an independent model in the testbench. The unit tests are
listed in the following table.

.. table:: Unit tests

   ====  ============================  ===========================================================  ========
   No.   Testbench                     Checks                                                       Status
   ====  ============================  ===========================================================  ========
   2.1   ``tb_frame_timer``            Every output of three timers (frames of 100, 4 and 38,880    exists
                                       words) against an independent model in every cycle, with
                                       acquisition, pulses in place, misplaced and long pulses,
                                       flywheel frames, sync loss, a moved frame, disable in
                                       mid-frame, cutoff and deadline settings, a wrap of the
                                       superframe count, random pulse patterns, reset in traffic
                                       and a pulse in the first cycle after reset
   2.2   ``tb_regs``                   Register and table accesses against a model of the shadow    exists
                                       bank, reset values and the initialization sweep, decoder
                                       outcomes and byte strobes, every commit rejection and
                                       random faulty configurations, refused shadow writes during
                                       a commit, live-state hold-off and writer order, the read
                                       ports of the solver, placer, fallback and power unit
                                       through a commit, every phase entry of the active bank
                                       after each commit, configuration copies, counters and
                                       interrupts, and reset in mid-commit. Host reads held by
                                       the readers of the shared table RAMs, a background copy
                                       whose words meet host writes of another port, a reset in
                                       the middle of a copy and a table write held through the
                                       initialization sweep. An unmapped read held through the
                                       sweep, and a host read held through a copy whose window
                                       words placer reads delay past the last SLA word. A
                                       ranging write offered in the cutoff cycle is taken and read
                                       after it, and one offered a cycle later waits, with a host
                                       live write, for the end of the solve
   2.3   ``tb_ingress``                Report ingress against a list and occupancy model, with      exists
                                       reports, activations and hints on every port, the freeze
                                       and held words, walk decisions, unlinks, polls, ONU
                                       mismatch, write-back and rotation, configuration copies,
                                       RAM sleep and activity, and reset in mid-traffic. A
                                       directed case swaps a bank at a frame start during a
                                       freeze, with a delayed SLA copy and a cutoff in it, and
                                       checks that no word leaves the FIFO and no poll link is
                                       made before the last copy word, and that the activity
                                       output is low in the gaps of the copy while the walk
                                       request of the cutoff waits for it. The test prints how
                                       many poll sweep cycles had no visit. Its model checks each
                                       hint by the rule of section 7.10, and a second harness
                                       (``tb_ingress_hints``) drives hints cycle by cycle around a
                                       swap pulse, a copy's window words and last SLA word, a
                                       frame start and a cutoff, and reads the stored words back
   2.4   ``tb_credit``                 Credit engine against a token bucket model, with lookups,    exists
                                       debits of allocations in flight, long elapsed frame counts,
                                       table changes, host reads, the enable and RAM sleep
   2.5   ``tb_solver``                 Solver against a reference model of the solve, with worked   exists
                                       examples 1 and 2 of section 8.12, empty walks, queued
                                       ports, random and full-load solves, a level sweep over the
                                       bucket histogram, a cutoff while busy, abandons in every
                                       solver state, sync loss while the phase reads go out and
                                       reset in mid-traffic. Phase reads are answered from the
                                       model, the monitor settles after a random delay, and no
                                       estimate may be read before it. The model counts the
                                       fill charge, fill pass-over and hand-back paths it takes,
                                       and the test counts Grant passes that ran without Count.
                                       No solve starts while the ingress's cut-applied level of
                                       its port is low
   2.6   ``tb_placer``                 Timeline placer against a placement model of section 10.5,   exists
                                       with directed cuts, moves, raises to the minimum grant,
                                       off-phase windows, discovery windows, truncation and
                                       overflow, one record per cycle, an abandoned solve, a
                                       start in the cycle after a solve abandoned in the cycle
                                       after its own start, with records of an earlier abandoned
                                       solve still queued, and reset in mid-solve. The placer's
                                       bound assertions run through
                                       ``dv/formal/gdb_placer_sva.sv``
   2.7   ``tb_grant_output``           Grant output against a publish model, with the offer bound   exists
                                       of e + 8 cycles, a framer stalled past the next deadline,
                                       missed deadlines and fallback lists, a build that stops an
                                       open stream, sync loss with a build open and the unit
                                       enable. Its assertions run through
                                       ``dv/formal/gdb_grant_output_port_sva.sv``
   2.8   ``tb_burst_supervisor``       Burst supervisor against a reference model of one port,      exists
                                       with on-time, late, rogue, lost, early and closed bursts,
                                       discovery entries, placeholders, noise for other units,
                                       the initialization sweep and reset in traffic. Sync losses
                                       with events queued in the FIFO are followed by a pulse
                                       within the drain, at random and in two directed cases:
                                       a full FIFO held by a start that skips 30 bursts, whose
                                       drain ends before the cutoff of the acquisition frame,
                                       and one held by a start that skips 60 bursts, whose drain
                                       meets a cutoff two cycles after the acquisition
   2.9   ``tb_discovery``              Discovery unit against a reference model, with the           exists
                                       discovery schedule, a full command queue, a fallback that
                                       keeps the command, ranging done, time-out and out of range,
                                       random frames with reconfiguration, sync loss and reset
   2.10  ``tb_traffic_monitor``        Traffic monitor against a model of section 12.2, with the    exists
                                       worked example, usage events, activations that wait through
                                       a freeze, a cutoff that finds the FIFO full, host reads,
                                       configuration copies and reset in mid-traffic
   2.11  ``tb_power``                  Power coordinator against a reference model, with            exists
                                       eligibility, wake on backlog and host request, the end of
                                       the awake state, queued wake sweeps, unit enables, RAM
                                       sleep, counters and reset in mid-solve
   2.12  ``tb_top_smoke``              The whole block with one port and one grant, from the        exists
                                       initialization sweep through a commit to the streamed grant
   2.13  ``tb_ref_model``              Directed self-test of the reference model with hand-worked   exists
                                       cases, among them example 3 of section 8.12 (fill with an
                                       ONU charge), the second-review cases end to end, placement,
                                       fallback, the poll sweep of a swap frame and of the first
                                       frame after a reset held until the last SLA copy word, and
                                       the invariant checkers
   2.14  ``tb_gdb_ram_sp``             Single-port RAM wrapper in flop and macro shapes, random     exists
                                       reads and writes with spells of sleep
   2.15  ``tb_gdb_ram_1r1w``           Two-port RAM wrapper in flop and macro shapes, random        exists
                                       traffic with reads of the address being written
   2.16  ``tb_gdb_fifo``               Four FIFO shapes under random traffic, backpressure,         exists
                                       random clears and reset, each run full and empty and
                                       cleared with entries held and with a push in the same
                                       cycle
   2.17  ``tb_gdb_divider``            Divider quotients, saturation, latency, busy and reset in    exists
                                       five shapes
   2.18  ``tb_gdb_ram_1r1w_mask``      Two-port RAM wrapper with a bit write mask in the shapes of  exists
                                       ``tb_gdb_ram_1r1w``, with random masks
   2.19  ``tb_regs_onus``              Register unit at 16 ONUs per port: ONU tables made active    exists
                                       by commits, live states by ranging and wake writes, then
                                       both datapath ONU reads, the fallback reads, the four live
                                       reads and the wake sweep read in every cycle, each with its
                                       own port and ONU
   ====  ============================  ===========================================================  ========

3. Top-level tests
------------------

The top-level tests share one testbench and are selected by
``+TEST=<name>``. They are listed in the following table. The column
"Covers" names the row of the design review or the requirement that the
test covers.

.. table:: Top-level tests

   ====  ======================================  ==============================================================  ======================  ========
   No.   Test                                    Checks                                                          Covers                  Status
   ====  ======================================  ==============================================================  ======================  ========
   3.1   ``test_end_to_end``                     Four ports with mixed populations, reports in and lists out,    Main path               exists
                                                 compared with the model
   3.2   ``test_commit_rejects``                 Every commit check of section 6 rejects its case with its       Commit checks           exists
                                                 code and first failing entry, check 1 also at cutoff 3,999,
                                                 a cutoff of 4,000 with a deadline 6,000 after it passes,
                                                 requests that meet a busy commit, and the active bank stays
                                                 as it was
   3.3   ``test_commit_during_solve``            Commits requested one cycle before the cutoff, at it, and 40    Corner case             exists
                                                 and 3,000 cycles after it, and eight requests whose walk slot
                                                 ends from a few cycles before a frame start to a few after
                                                 it, pass, refuse shadow writes, and the lists stay equal to
                                                 the model
   3.4   ``test_shadow_write_during_commit``     Shadow writes between commit request and copy end get PSLVERR   R7                      exists
   3.5   ``test_commit_moves_allocation``        A linked allocation moved to another ONU gets nothing, is       S3                      exists
                                                 unlinked and relinks under its new ONU
   3.6   ``test_report_after_cutoff``            Reports from eight cycles before the cutoff to seven after it   Corner case, R5         exists
                                                 reach the right solve, less the in-flight grant
   3.7   ``test_report_tag_rule``                Reports with every tag distance 0 to 15 against the in-flight   S6                      exists
                                                 grant, before and after the cutoff
   3.8   ``test_hint_cutoff``                    Hints within three cycles of the cutoff on either side size     Hints                   exists
                                                 the latency-critical windows of the right frame
   3.9   ``test_poll_drained_allocation``        Drained reporting and non-reporting allocations are polled      R1                      exists
                                                 and seen again within one poll period
   3.10  ``test_polls_while_asleep``             Five polls fall due per frame with ``poll_slots`` of four, and  S4                      exists
                                                 the polls of a dozing ONU stay marked for its wake frames
   3.11  ``test_list_slots_full_load``           64 windows, split points, discovery grants in every frame,      R2                      exists
                                                 polls and assured allocations at overload never overflow the
                                                 list
   3.12  ``test_assured_late_in_walk``           Assured allocations at the end of the walk receive their rate   R3                      exists
   3.13  ``test_rotation_unlink_head``           Unlinking ONUs at the head and inserting at the tail keep the   R4                      exists
                                                 ring acyclic and every solve inside its deadline
   3.14  ``test_rotation_left_out_allocation``   The walk after a list-entry shortage starts at the first        S5                      exists
                                                 allocation left out
   3.15  ``test_leftover_fill_overhead``         The fill charges overhead and management words to an ONU with   S1, in part             exists
                                                 no grant and skips it below one minimum grant
   3.16  ``test_deadline_in_grant_phase``        A deadline inside the Grant phase leaves occupancy and credits  R5                      exists
                                                 untouched
   3.17  ``test_fallback_missed_deadline``       A missed deadline publishes the fallback list with its marker   Corner case             exists
   3.18  ``test_fallback_repeated``              Two, three and ten missed deadlines in a row, then recovery     Corner case             exists
   3.19  ``test_fallback_reevaluates_windows``   Fallback window entries follow phase, eligibility and the live  R6                      exists
                                                 equalization delay
   3.20  ``test_split_reserve_frame_end``        Splits around windows and open discovery windows packed into    R8                      exists
                                                 the last 2,000 words never run past the frame end
   3.21  ``test_fixed_period_windows``           Fixed windows of period 1 to 128 are granted only in their      R9                      exists
                                                 phase, and adjacent pairs of windows split a burst once
   3.22  ``test_monitor_activation_freeze``      Activations during a freeze wait in the ingress FIFO            R10                     exists
   3.23  ``test_deadline_four_queued_solves``    Four coincident cutoffs all complete before the deadline that   R10                     exists
                                                 the commit accepts
   3.24  ``test_receive_offset_reach``           ONUs from equalization delay 0 to ``eqd_max``, including the    S2                      exists
                                                 20 km case, with no lead-in
   3.25  ``test_wake_in_discovery_frame``        An ONU woken by host requests before every cutoff is granted    Corner case             exists
                                                 in the frames that open a quiet window, around the window
   3.26  ``test_eqd_change_against_lc_window``   Equalization-delay changes next to latency-critical windows,    Corner case             exists
                                                 which keep their positions, and a refused delay above the
                                                 limit
   3.27  ``test_report_fifo_full``               Full report FIFOs on every port hold ready low and lose no      Backpressure            exists
                                                 report
   3.28  ``test_grant_backpressure``             Random ready and long stalls on every grant stream, lists       Backpressure            exists
                                                 complete and in order
   3.29  ``test_reset_mid_traffic``              Reset in mid-traffic on every stream, and an APB access and a   Reset                   exists
                                                 stream word in the first cycle after reset. Runs from unknown
                                                 values and, as ``drawn_test_reset_mid_traffic``, from drawn
                                                 values on seeds 3, 7, 9 and 21
   3.30  ``test_random_initial_state``           The block leaves reset with known registers and produces lists  Reset                   exists
                                                 equal to the model, with assertions on. One run starts every
                                                 register and RAM word of ``gdb_top`` unknown, and the runs
                                                 ``drawn_test_random_initial_state`` on seeds 3, 7, 9 and 21
                                                 start them from values drawn from the seed, in two states, so
                                                 that a power-up 1 is tried as well as a 0
   3.31  ``test_sync_loss``                      Sync loss on one port while another runs, its counts and        Section 4               exists
                                                 interrupts, and acquisition of a moved frame
   3.32  ``test_malformed_inputs``               Reports and hints with reserved bits, burst events of           Section 16              exists
                                                 reserved kinds, malformed usage events, a ranging result with
                                                 no ranging, starts tagged ahead and for a closed frame, a loss
                                                 one word past the tolerance and two misplaced sync pulses are
                                                 dropped and counted, with their interrupts
   3.33  ``test_burst_supervisor``               Bursts as granted, lost bursts, late starts and energy after    Section 15              exists
                                                 the last burst, counted per ONU, and frame close
   3.34  ``test_ranging``                        Serial-number windows every second frame, placed behind a       Section 13              exists
                                                 latency-critical window, ranging done for a new ONU and for a
                                                 ranged ONU whose fixed window moves with the new delay, out of
                                                 range, time-out, a command kept over a fallback in a discovery
                                                 frame and a full queue, with the result register, live state,
                                                 counters and interrupt read over APB
   3.35  ``test_traffic_monitor``                Estimates of silent allocations that use all, part and none of  Section 12              exists
                                                 their grants rise, fall and hold, read over APB against the
                                                 rules and the model, usage events taken from the cutoff cycle
                                                 while the hold is certain, in four frames, and the activation
                                                 of a drained allocation that is refilled. The cutoff is at
                                                 word 4,000, behind a fixed window that ends 20 words before it
   3.36  ``test_power_wake``                     Doze and sleep ONUs granted only in their wake windows, a       Section 14              exists
                                                 sleeping ONU woken by its own report and a dozing ONU by the
                                                 host, both granted from the next frame and cleared after their
                                                 next wake window, and the activity counters with every port
                                                 disabled, on an idle port and over a frame
   3.37  ``test_circuit_emulation_sizes``        E1 circuit windows of period 1 to 128 are granted at their      Requirements            exists
                                                 exact size, and a window one word short is rejected
   3.38  ``test_wake_report_discovery_frame``    A dozing ONU woken by its own full-buffer report in a wake      Corner case             exists
                                                 window is granted in the next frame, a discovery frame with
                                                 serial-number and ranging windows, with its bursts clear of
                                                 both
   3.39  ``test_supervision_populations``        Reporting, silent, sleeping and rogue ONUs on four ports with   Section 15              exists
                                                 lost and late bursts, idle energy and rogue starts and ends,
                                                 and the counters, per-ONU windows and interrupt causes read
                                                 and cleared twice against the model
   3.40  ``test_fill_charge_without_grant``      Light ONUs of weight 1 get no share beside heavy ONUs whose     S1                      exists
                                                 weights exceed the frame, and the leftover fill charges the
                                                 overhead of at least one of them in every solve
   3.41  ``test_wake_during_copy``               Wake reports in the configuration copy after a swap wait        Section 14              exists
                                                 behind the sweep, wake the new ONU and follow the new
                                                 reporting bit, with the threshold of the active bank
   3.42  ``test_supervisor_settings_at_commit``  A commit of new preambles, management words and burst           Section 15              exists
                                                 tolerance swaps at the start of frame n, whose bursts are
                                                 checked with the old settings, and frame n+1 with the new
   3.43  ``test_burst_event_onu_range``          Usage and idle-energy events with ONU fields from 0 to 127 are  Section 16              exists
                                                 applied and never counted as errors
   3.44  ``test_ranging_limit_during_commit``    A ranging result below the active but above the shadow          Section 13              exists
                                                 ``eqd_max`` of a running commit is out of range, ``EQD_LIMIT``
                                                 reads the smaller value, and a result within the new limit is
                                                 taken after the commit
   3.45  ``test_random``                         Random banks on one to four ports, faulty banks rejected with   Sections 5 to 16        exists
                                                 the code and entry of the commit-check model, new banks
                                                 committed at random positions, random traffic, ranging
                                                 commands with every outcome, live-state writes, forced
                                                 missed deadlines in random frames, on one port or on two or
                                                 more ports in one hold, with empty fallback lists among them,
                                                 and resets under traffic, with every list, result and counter
                                                 compared with the model
   3.46  ``test_stream_stalls``                  Report, burst-event, usage and hint words offered through       Sections 12, 15, 17     exists
                                                 reset and the sweep wait 512 cycles and are taken and counted
                                                 in cycle 512, and 48 usage events sent at the cutoff fill the
                                                 usage FIFO after 32 and leave the estimates equal to the model
   3.47  ``test_table_read_at_copy_end``         A window read held through the sweep reads the swept word one   Section 6.11            exists
                                                 cycle late, and ONU and SLA reads held through a copy, with
                                                 and without a queued walk of another port, read the copied
                                                 words
   3.48  ``test_list_entries_exhausted``         300 backlogged allocations with no window, discovery, assured   Section 8.3.5           exists
                                                 rate or poll slot fill all 256 work entries and lists of 256
                                                 entries, and the others are left out
   3.49  ``test_fallback_four_ports``            Four frame-aligned ports with lists of 256 entries that end in  T1, section 11          exists
                                                 64 windows miss the latest deadline together, each fallback
                                                 ends within e + 8 cycles, activations are offered two cycles
                                                 after the deadline, and a delay write lands mid-stream
   3.50  ``test_frame_sync_pulses``              Pulses three cycles long from the acquisition on count once, a  Section 4               exists
                                                 pulse in mid-frame and one rising a cycle early count as sync
                                                 errors without moving the frame, a pulse a cycle late in the
                                                 swap cycle of a disable still counts, and the disabled port
                                                 holds its count, ignores pulses and supervisor events and
                                                 takes the first pulse after it is enabled again
   3.51  ``test_supervisor_discovery_window``    Starts, ends, losses and idle energy inside the serial-number   Section 15              exists
                                                 window, on its first and last words included, and inside a
                                                 ranging window are dropped without a count, and idle energy
                                                 one word outside the serial-number window is rogue
   3.52  ``test_swap_sweep_onu``                 Allocations due for a poll in a swap frame, half of them moved  Sections 7.7, 7.12      exists
                                                 to other ONUs, are polled under the ONUs of the new bank in
                                                 the next list, moved allocations reported before the swap
                                                 pulse and a linked one are unlinked, those reported after it
                                                 are granted under their new ONUs, and the polls are checked
                                                 again after a reset whose first frame start falls in the copy
   3.53  ``test_supervisor_port_disable``        Starts, ends, losses and idle energy taken one per cycle from   Sections 4.4, 15        exists
                                                 the cycle before a frame start to three cycles after it, with
                                                 no commit and with a commit that disables the port in that
                                                 frame start, and around the wrap at which the port loses sync,
                                                 are checked up to the cycle before the port leaves sync and
                                                 dropped from it, per port and per ONU
   3.54  ``test_burst_event_onu_out_of_range``   At 16 ONUs per port, events of every known kind naming ONU 16   Section 16              exists
                                                 or 127 are dropped and counted as burst-event errors, and the
                                                 same kinds naming ONU 15 take their usual course
   3.55  ``test_activation_release_cutoff``      A usage event of an unlinked silent allocation taken at every   Section 12.4            exists
                                                 offset from 12 cycles before a cutoff to 3 after it, and a
                                                 report of another allocation of its ONU after the cutoff. The
                                                 activation is linked before the walk from offset -7 down, held
                                                 in the freeze ahead of the report at -6, and offered after the
                                                 deadline behind the report from -5 up
   3.56  ``test_fallback_empty_late``            Solves held past their deadlines whose complete and fallback    Sections 11.3 to 11.5   exists
                                                 lists are both empty, the first one before any good list,
                                                 publish nothing but count the fallback event, write nothing
                                                 back and leave the rotation, which decides the head ONU of the
                                                 next wake frame
   3.57  ``test_fallback_two_ports``             One hold makes two ports miss together. The second port's       Sections 8.9, 11.3      exists
                                                 solve waits behind the first, walks when the first is dropped
                                                 at its deadline and misses its own. One fallback streams
                                                 windows and the other is empty
   3.58  ``test_supervisor_sync_pulse_drain``    Sixteen supervisor events taken in the 16 cycles before a sync  Sections 4.4, 15.4      exists
                                                 loss, held behind a start that skips about 120 bursts, and a
                                                 pulse 2 or 40 cycles after the loss, inside their drain. All
                                                 of them are counted, per port and per ONU, with the interrupt
                                                 bits
   3.59  ``test_power_write_after_copy``         A report of a doze ONU held through the SLA copy, and a power   Sections 7.7, 14.2      exists
                                                 write of that ONU in each cycle from two before the earliest
                                                 write of its wake to two after the latest, in 21 commits of
                                                 the same bank and 21 that alternate with a bank without half
                                                 the polled allocations, and in four frames without a commit,
                                                 with ``awake`` read after the window against the model
   3.60  ``test_swap_frame_deadline``            Four aligned ports with full solves whose banks all swap at     Sections 6.5, 8.11      exists
                                                 one frame start, the first port to solve copying last. Cutoff
                                                 1 with deadline 6,001 and cutoff 3,999 with deadline 9,999
                                                 are rejected with code 1 on every port. At cutoff 4,000 and
                                                 deadline 10,000 every solve busy falls before its deadline in
                                                 the swap frame and the frames around it, with no fallback and
                                                 every list equal to the model
   3.61  ``test_hint_copy``                      Four aligned ports swap at one frame start. Hints of latency-   Sections 7.10, 7.12     exists
                                                 critical windows from the frame start cycle up to each
                                                 window's copy word, and after the previous cutoff for a
                                                 window only in the new bank, size their windows in the swap
                                                 frame's list, and hints without a window around the last SLA
                                                 copy word are stored or dropped as section 7.10 gives, with
                                                 event 13 counted exactly
   3.62  ``test_ranging_cutoff``                 Ranging results accepted in each of the last four cycles        Sections 5.5, 13.4      exists
                                                 before a cutoff start every grant of the ONU with the new
                                                 delay in that cutoff's list, results in the cutoff cycle and
                                                 after it reach the next list, a queued command waits a
                                                 discovery frame behind a result written in the cutoff cycle,
                                                 and host live writes on either side of the cutoff
   3.63  ``test_wake_cutoff_backlog``            A dozing ONU's report accepted one and four cycles before the   Sections 8.1, 14.2      exists
                                                 cutoff behind 0 to 15 words in its port's FIFO wakes the ONU
                                                 for that cutoff's list, whose first window is the ONU's fixed
                                                 window, and one accepted in the cutoff cycle for the next
   ====  ======================================  ==============================================================  ======================  ========

Tests 3.41 to 3.43 check rules that once were open questions of the
specification: the wake of a report during a configuration copy, the
settings with which the supervisor checks a list, and the range check of
the ONU field of burst events. At the default sizes the seven-bit ONU field
always names an ONU, so test 3.43 checks only that every value passes.
Test 3.54 runs on a build of the testbench whose ``gdb_top`` has 16 ONUs
per port, given by the harness parameter ``DUT_ONUS_PER_PORT`` in the
Makefile's ``TEST_ARGS``, and the reference model is built with the same
count. ``make coverage`` builds the testbench at the package sizes, so it
leaves that test out.

Test 3.45 runs in ``make test`` on seeds 1 to 7 and 12 for four frames
each, and in ``make stability`` for 10,000 frames split over ten seeds
(section 4.2).
Seed 7 resets the block and forces a missed deadline, and seed 12 has one
ranging done and one failed on a single port. In seeds 4 and 6 a hold makes
two ports miss their deadlines together, and in seed 4 the fallback lists
of both held solves are empty. A hold is still cancelled when it would
delay a solve of another port whose deadline falls less than 6,000 cycles
after the hold, or when the solver has not been idle for 1,000 cycles,
because the model does not time a delayed solve closely enough to tell
whether it completes. Its
stimulus is described in section 3.1.

The framer model can hold its pulse for several cycles and add pulses at
given cycles, which tests 3.32 and 3.50 use. The scoreboard expects one
list between two pulses, so these tests pause that check over a pulse in
mid-frame. A commit swaps the banks of an in-sync port in its frame start
cycle, and the new enable is active from the next cycle, so test 3.50 stops
the timer one word into a frame. ``tb_frame_timer`` drops the enable at
other positions.

The commit accepts no deadline that four queued solves can miss, so tests
3.16 to 3.19 and 3.49 force each missed deadline through a testbench hook.
The hook holds the solver's record ready and the placer's record valid low
for the chosen frames, and the reference model is told of each hold.

Test 3.47 sets up a read of the window word that the sweep writes last in
the first cycle after reset. The read must return 0 after 514 wait states,
the two of a table read held through the sweep and one more because its
word was written in the cycle before. In the copy cases a read is held
until the copy ends and must return the copied word, but the ports do not
show that it was served in the cycle right after the last copy word.

Test 3.52 judges the list that follows each swap frame from the
specification alone. Every due allocation must have exactly one poll of
``report_words`` under its new ONU, and no other grant. Four moved
allocations reported 60 cycles before the frame sync must get no grant,
because the walk finds them under their old ONU, and four reported 40
cycles after it must get one grant under their new ONU, except one that
the poll of the frame before still holds linked under its old ONU, which
the walk unlinks. Sixteen more are
reported one per cycle from 8 cycles before the frame sync, so the words
on either side of the swap pulse are judged by the scoreboard, which
compares every list with the model. In the second phase the block is reset
and the port is out of sync, so its commit swaps when the walk slot ends.
The request is timed so that this is about 60 cycles before a frame sync,
and the first frame start then falls in the copy, before the copy words of
the due allocations.

Test 3.53 sends every event tagged for a frame that stays open, and names
ONUs without bursts, so each checked event has one outcome that does not
depend on the list.

Test 3.49 runs without burst events, because a supervisor read of the
buffer being streamed lengthens the stream. Port 0 writes the delay of one
window ONU after 20 entries of its fallback have streamed. The entries of
that ONU must take the old delay up to the write, the new one from the
ninth entry after it and change once in between (specification, section
11.4). The test checks that list itself, and the other lists are compared
with the model.

Test 3.15 could not be shown to reach an ONU that had no grant of its own.
Test 3.40 reaches that case of design review row S1 in every solve. The
reference model counts the ONUs that the fill charges without a grant of
their own in every complete list it publishes, and the test requires at
least one per list, with every list equal to the block's.

3.1 Random stimulus
~~~~~~~~~~~~~~~~~~~

The random test draws a bank per port from ``gdb_rand_port_config``. The
class holds scalar random fields only, and ``post_randomize`` builds the
tables from them, because array constraints are not portable between the
simulators. Its constraints and the table builder are given in the
following table.

.. table:: Random bank

   ========================  ====================================================================
   Part                      Drawn
   ========================  ====================================================================
   Timing                    Cutoff 4,000 to 32,624, deadline 6,000 or more after it, at most
                             38,624. A fault aimed at check 1 draws a cutoff below 4,000 or a
                             deadline less than 6,000 after the cutoff
   Sizes                     ``eqd_max`` 0 to 70,000 (kept over later commits of the port),
                             ``min_grant``, report, management and probe words, stale frames,
                             wake threshold, burst tolerance, ranging time-out
   Polls                     ``poll_log2`` 0 to 8, ``assured_poll_log2`` not above it, 0 to 48
                             poll slots
   Discovery                 Period 0 to 16, windows of 16 to 900 words at random offsets
   Profiles                  Four profiles, each with an overhead of at least one word
   ONUs                      1 to 128, random profile, wake period 1 to 256 frames and phase,
                             live delay up to ``eqd_max``, a share unranged, and shares in doze,
                             sleep and off. A share of them is silent or rogue
   Allocations               1 to 512 on random ONUs in a shuffled order: fixed, circuit-
                             emulation and latency-critical window owners, assured, assured with
                             sharing, non-assured and best-effort, with random rates, depths,
                             weights, reporting bits and loads
   Windows                   Up to 24 fixed (period up to 128 frames), 4 circuit-emulation
                             (period up to 16) and 16 latency-critical windows in start order,
                             with random gaps and a share placed back to back
   ========================  ====================================================================

The builder then repairs the bank until the commit-check model of
``dv/tb/gdb_ref_commit.sv`` passes it. It halves the assured rates, then
the poll slots, then drops windows, and drops discovery when it finds no
gap. A share of the draws (30 percent for later commits, 15 percent for
extra commits at the start) then plants one fault aimed at one of the 21
checks. The expected code and entry are computed by the model from the
whole shadow bank and the live state that the walk sees, so a fault that
an earlier check catches is judged correctly.

The first commit of a port is made while the port is out of sync, at the
position that ``align_commit`` picks. Later commits of an in-sync port are
requested at random positions, a third of them so that the walk slot ends
within eight cycles of a frame start. After a passed commit the test
writes the live state of the new bank at once, so its power writes can
meet the wakes of the reports that the port's FIFO held through the copy
and the swap frame's poll sweep. Either order is allowed within the window
of section 7.7, and when a write falls there the test reads the ONU's
``awake`` flag once the window has passed, and the model takes the order
the flag shows if the window allows it. The random live-state writes of
the frames are read back in the same way. Traffic is drawn again for every
port and frame from ``gdb_rand_traffic``: the share of allocations whose
load changes, the loads, the hint share, grant backpressure and stalls,
gaps in the report and burst-event streams, lost and late bursts and the
usage of silent allocations. Backpressure is left off on ports whose
deadline lies in the last 3,000 words of the frame.

Each port and frame can also carry the host events of the following
table, each with its own share, which a plusarg of the same name sets.
Resets are drawn per frame of the run instead, at most one in every four
frames.

.. table:: Random host events

   =====================  =====  ===================================================================
   Event                  Share  Drawn
   =====================  =====  ===================================================================
   Ranging command        25%    One command for a random ONU of the bank at a random later position
   (``RANGING_PCT``)             of the frame. The ONU's receiver answers with a delay within
                                 ``EQD_LIMIT`` (55%), up to 1,000 above it (15%) or anywhere above
                                 it up to the 24-bit maximum (10%), or not at all (20%)
   Live-state writes      30%    One to four writes at random later positions, each of the delay
   (``LIVE_PCT``)                word (a delay within ``EQD_LIMIT``, or above it in 15% of the
                                 writes, ``ranged`` set in 90%) or of the power word (random power
                                 state, management request and wake request)
   Missed deadline        8%     The solver's records are held from the port's cutoff until 64 to
   (``STALL_PCT``)               264 cycles past its deadline, through the hook of tests 3.16 to 3.19
   Reset                  8%     At a random cycle of the frame after a segment of frames, held for
   (``RESET_PCT``)               1 to 20 cycles, with a read of ``BLOCK_ID`` at its release in half
                                 of the resets, after which every port is configured again
   =====================  =====  ===================================================================

No host access starts from the frame start in which a missed deadline is
planned until half a frame after the hold ends, and a ranging command,
live-state write or commit in flight cancels the hold. This keeps every
live-state write out of fallback streams, which the reference model does
not yet follow. The hold is also cancelled when any port is ranging, when
a port other than the held one has commands that a discovery frame can
take, when a solve that the hold delays would end less than 6,000 cycles
before its deadline, when the model's solver was busy in the 1,000 cycles
before the hold, or when the fallback list of the held deadline would
hold no window of an active ONU. The solver must be idle because the model
delays another port's running solve by the whole hold, also when its
records went out before the hold, and would then take back the walk of
the held solve that the block made. That list is made from the last good
list, which is the list published at the previous deadline whenever that
build was complete, also when it had nothing to stream. An empty fallback
list streams nothing, and the model would then have to tell it from an
empty complete list by its cycle figures, so after each hold the test
checks that the model's fallback list of that deadline is not empty.
Writes of the delay word and ranging commands leave out ONUs that are
queued for ranging or being ranged. Banks draw ``ranging_timeout`` freely,
also on a port that is ranging, so a swap can change the value while a
ranging is in progress. A command is expected to be refused
exactly when the port has no discovery frames and eight commands queued.
A port with discovery frames gets no command while seven are queued,
because a command can leave the queue during the write. Runs of 16 frames
or fewer, as in ``make test``, draw discovery periods of one or two frames
and ranging time-outs of at most two, send a ranging command in 50% of the
frames and plan a missed deadline in 20%, so that rangings end within the
run and a hold finds its conditions more often.

Every list is compared with the model as before. Every live-state write
is read back, and a delay above ``EQD_LIMIT`` must be refused. After
every ranging outcome, the ranging result register and the live state of
the ranged ONU are compared with the model at the next frame start of the
port, unless an outcome falls between the reads. At the end of every
segment the event counters of ranging done, ranging failed and fallback
and their interrupt bits are compared with the model, each port 2,000
words before its cutoff. A port that is still ranging there is skipped,
and the test prints how many were skipped. ``make stability`` sets
``RESET_PCT`` to 2.

4. Measured targets
-------------------

Each measured target has its own test, which prints the figure with its
configuration and fails when the target is missed. The tests are listed in
the following table with the make target that runs them.

.. table:: Measured targets

   ====  ==================================  ===============================================================  ==================  ========
   No.   Test                                Target                                                           Make target         Status
   ====  ==================================  ===============================================================  ==================  ========
   4.1   ``test_target_latency``             All four lists complete within 16,000 cycles of the cutoff,      ``make test``       exists
                                             with all 2,048 allocations active and reporting
   4.2   ``test_target_efficiency``          Granted payload at least 95 percent of the free words under      ``make test``       exists
                                             overload with 64 active ONUs per port
   4.3   ``test_target_activity``            Solver, credit engine and state RAMs enabled in at most 35       ``make test``       exists
                                             percent of cycles with all allocations active, and 6 percent
                                             with a tenth
   4.4   ``test_target_stability``           10,000 random frames without reconfiguration on four ports,      ``make stability``  exists
                                             no fixed or latency-critical allocation missed or moved
   4.5   ``test_target_latency_swap_frame``  Target 4.1 in a frame in which all four ports swap their banks   ``make test``       exists
                                             at one frame start, with the cutoff of every port at word
                                             4,000, the earliest that the commit checks allow, and every
                                             SLA copy ended before it. The last list must also be complete
                                             within the 6,000 cycles that the cutoff rule leaves before the
                                             earliest deadline
   ====  ==================================  ===============================================================  ==================  ========

The figures of the latest ``make test`` run on this tree are given in the
following table. ``make test`` runs test 4.4 for 12 frames on seed 1 only,
and its figure comes from ``make stability`` (section 4.2).

.. table:: Measured figures

   ====  ============================  =======================================================================
   No.   Test                          Figure measured by ``make test``
   ====  ============================  =======================================================================
   4.1   ``test_target_latency``       3,744 cycles from the cutoff to the last of four lists, against 16,000
   4.2   ``test_target_efficiency``    Worst list 99.48 percent and mean 99.66 percent, against 95 percent
   4.3   ``test_target_activity``      19.27 percent with all allocations active, against 35 percent, and
                                       5.33 percent with a tenth active, against 6 percent
   4.5   ``test_target_latency_``      3,720 cycles from the cutoff to the last of four lists in the frame
         ``swap_frame``                in which all four ports swap their banks, against 16,000
   ====  ============================  =======================================================================

The figures are from the ``make test`` run of ``.ci/run`` on a fresh
clone of this tree before its last model and document changes, which took
19 unit tests and 71 top-level runs (64 tests, ``test_random`` on eight
seeds), all passed. Test 4.5 was changed after that run, and its figure
comes from its own run on seed 1. In its swap frame the status of the
last port read done 2,071 cycles after the swap, well before the cutoff,
and its plain frames gave 3,732 cycles.

4.1 Stability test
~~~~~~~~~~~~~~~~~~

Test 4.4 draws one bank for each of the four ports from
``gdb_rand_port_config`` (section 3.1). Every bank must be legal and must
keep at least one fixed, one circuit-emulation and one latency-critical
window after its repair, or it is drawn again, up to 20 times. The draw
also asks for discovery frames, which the repair may still drop, and for
at least 5 percent silent, 2 percent rogue, 5 percent dozing and 5 percent
sleeping ONUs. Each bank is committed once, and the live state of its ONUs
is written once after the commit. Neither changes for the rest of the run,
and no ranging command, live-state write, forced missed deadline or reset
follows. Hints are on, and the traffic of every port is drawn again in
every frame from ``gdb_rand_traffic`` as in test 3.45, with backpressure
left off on the same ports. Each seed draws its own banks and frame
phases.

Every list is compared with the model as in the other tests. From the
second frame after the last port is configured, each enabled window of
the bank is also judged on its own in every list, by the rules of the
following table, where h is the overhead of the window ONU's profile.

.. table:: Window checks of test 4.4

   ===================  =====================================================================
   Check                Rule
   ===================  =====================================================================
   Due                  Reserved in the frame, its ONU eligible (specification, section
                        14.1) and its size not 0. The tables and the written live state
                        decide eligibility, except for a dozing or sleeping ONU outside its
                        wake window, which is eligible only while awake, where the model's
                        eligibility at the walk is taken
   Size                 ``size - h`` for a fixed window. For a latency-critical window the
                        smaller of that and the words of the last hint taken for the
                        frame's cutoff (section 7.10), 0 without a hint. The test samples
                        the hint stream itself and assigns each hint to a cutoff by the
                        position of the cycle in which it was taken
   Missed               A due window has no grant in the list
   Moved                A grant starts elsewhere than ``start + h + eqd_max - eqd[o]``
                        (sections 10.1 and 10.4), than the model's grant or than its own
                        first grant of the run, or names another ONU
   Resized              A grant differs in size from the size above or from the model's
   Unexpected           A window is granted when it is not due
   Model                The model omits a due window of an ONU that the tables make
                        eligible, or grants a window that is not due
   ===================  =====================================================================

A list with no entry to stream gives no transfer (specification, section
11.2), so a frame in which nothing is streamed passes only when the
model's list of its deadline is empty, and otherwise fails in the
scoreboard. The windows of a frame whose complete list the model expects
empty are judged by the same rules, as those of a list with no entry. The
test also fails when the lists streamed on a port and its frames with an
empty list together number fewer than the frames less one, when a list
differs from the model, or when no fixed or no latency-critical window was
due in the whole run. It prints for each port the lists streamed and
matched, the frames with an empty list and the windows due, and the figure
as the sum of missed, moved, resized and unexpected windows. A
probe on a copy of the test wrote a new delay to the ONU of one window in
the fifth frame of a 10-frame run. The block and the model moved the grant
alike, and the test failed on each of the five grants after the write,
against the start of the first grant. A second probe assigned the hints
taken in the last two cycles before each cutoff to the next cutoff. The
block and the model still agreed, and the test failed on 57
latency-critical sizes in 12 frames, so its reading of the hint rule
agrees with the block's to the cycle.

4.2 Stability run
~~~~~~~~~~~~~~~~~

``make stability`` runs test 4.4 and test 3.45 for 10,000 frames each.
Test 4.4 runs as seeds 1 to 6 of 1,667 frames and test 3.45 as seeds 1 to
10 of 1,000 frames, with ``RESET_PCT`` at 2. Each seed is one job with one
simulator thread, and all 16 jobs run side by side. ``make
stability-target`` and ``make stability-random`` run one of the two tests.
The split rests on the speeds in the following table, measured on short
runs with one simulator thread on a machine of eight cores that other work
held at a load average of 25 to 40. The CPU time counts the simulator's
helper threads as well, which add most in the first frames of a run.

.. table:: Speed of the stability tests

   ==========================  ============================  ===================  ==================
   Test                        Run                           CPU time per frame   Frames per minute
   ==========================  ============================  ===================  ==================
   ``test_target_stability``   Seed 5, frames 100 to 400     0.90 s               67 of CPU time,
                                                                                  41 of wall time
   ``test_target_stability``   Seed 3, frames 100 to 300     0.66 s               91 of CPU time,
                                                                                  94 of wall time
   ``test_target_stability``   Seeds 4, 6 and 7, first 42    2.1 to 2.4 s         25 to 28 of CPU
                               frames after configuration                         time
   ``test_random``             Seed 4, frames 100 to 300     1.53 to 1.73 s       37 of CPU time,
                                                                                  26 of wall time
   ``test_random``             Seed 3, runs of 240 and 40    1.97 s               30 of CPU time
                               frames compared
   ==========================  ============================  ===================  ==================

Configuration and the first frames add 80 to 140 s of CPU time to a seed
of test 4.4 and about 250 s to a seed of test 3.45. Taking 0.8 s and 1.7 s
per frame, a seed of test 4.4 holds about 1,450 s of CPU time and a seed
of test 3.45 about 1,950 s. At least eight jobs are left until the last
seed of test 4.4 ends, so the eight cores stay busy, and the whole run is
expected to take about 60 minutes (28,200 s of CPU time over eight cores).
The limit of each job is three hours.

The first run of the split, on commit 500dafe, shared the machine with
layout and other simulations at a load average of 15 to 38. The ten seeds
of test 3.45 were stopped after 69 to 178 frames to make room, with no
failed check. The six seeds of test 4.4 took about 60 to 115 minutes. Five
passed, and seed 4 failed only its count of streamed lists on port 1,
with no window missed, moved, resized or unexpected in any seed. Port 1
of that seed has frames whose complete list the model expects empty, and
such a frame streams nothing. The first of them was frame 11, in which
none of the three fixed windows is reserved and the two latency-critical
windows had no hint for the cutoff, so no window was due, and the model's
solve granted no traffic. The count then took in the frames whose list
the model expects empty. Seed 4 of 1,667 frames passed
on commit 1886938 with 32,005 checks in 38 minutes, beside one other seed
at a load average of 16 to 21. Port 1 streamed 1,528 lists, all matched,
and had 146 frames with an empty complete list, in none of which a window
was due. Seed 1 of 300 frames passed on the same commit with 7,358
checks. The other four seeds were not run again.

5. Formal proofs, coverage and mutants
--------------------------------------

The runs below complete the plan. Each has its own make target.

.. table:: Other runs

   ====  ===================  ===============================================================  ========
   No.   Make target          Content                                                          Status
   ====  ===================  ===============================================================  ========
   5.1   ``make formal``      Seven proofs and two cover runs on the placer and the grant      exists
                              output at two ports and eight list entries and on the poll
                              sweep at 64 allocations, each task of ``dv/formal/*.sby``
                              one run
   5.2   ``make coverage``    Line and branch coverage of ``rtl/*.sv`` over the unit and       exists
                              top-level tests merged, target 90 percent, and the cover
                              points of section 6
   5.3   ``make mutants``     87 one-line faults of ``dv/mutants/mutants.csv``, each run       exists
                              against the unit test named for it
   ====  ===================  ===============================================================  ========

5.1 Formal proofs
~~~~~~~~~~~~~~~~~

The proofs are listed in the following table. The rebuild and code rows
are from the ``make formal`` step of the CI run of commit 1dcf450, in which
all 140 tasks passed and the slowest took 134 s. The grant-output and poll
sweep rows are from an earlier ``make formal`` run, in which the nine
proofs then listed passed in 5 min 34 s with two jobs while other work
loaded the eight cores of the machine to a load average of about 16 to 19.
The four placer rows are from runs of those tasks alone
(``make build/formal/fv_placer_overlap.<task>.result``), two at a time, at a
load average of about 25 to 50, and all four passed. The run times are
wall-clock times against the limit of 900 s. The
grant-output proofs use two ports and lists of eight entries, the placer
proofs a frame of 64 words, two windows, four ONUs and lists of eight
entries per port, and the poll sweep proofs 64 allocations.

.. table:: Formal proofs

   ====================================  ==========  =====  ==============================================================  ========
   Proof                                 Kind        Depth  Property                                                        Run time
   ====================================  ==========  =====  ==============================================================  ========
   ``fv_placer_overlap.order``           Unbounded   NA     Every occupied span of a list starts at or after the end of     154 s
                                         (1-ind.)           the one before it, with the burst overhead and management
                                                            words ahead of its first payload word, and ends inside the
                                                            frame
   ``fv_placer_overlap.bad``             Unbounded   NA     No entry comes from a window word that read uncorrectable,      149 s
                                         (1-ind.)           no occupied span of a list overlaps an enabled window whose
                                                            word read uncorrectable, due in the frame or not, and no
                                                            burst or window lies in the gap around such a word, from the
                                                            readable enabled window before it to the one after it
   ``fv_placer_overlap.list``            Bounded     17     Reads and writes stay in the solve's port, entries are          146 s
                                                            written at consecutive indices, an abandon stops the placer
                                                            at once, and a complete list holds every window and open
                                                            discovery window once, less the windows whose word read
                                                            uncorrectable
   ``fv_placer_overlap.reach``           Cover       38     A list of eight entries completes, at step 19 at the            178 s
                                                            earliest, and a second one, at step 37. A list of a solve
                                                            that read an enabled window uncorrectable completes, at step
                                                            16, and a burst is written past the span of such a window,
                                                            at step 14. A start follows a solve abandoned in the cycle
                                                            after its own start, whose start found entries of an
                                                            abandoned solve held, at step 5
   ``fv_grant_output_progress.build``    Unbounded   NA     Abandon and fallback event come exactly in the deadline cycle   7 s
                                         (PDR)              of an incomplete build, and writes never reach the last good
                                                            list
   ``fv_grant_output_progress.stream0``  Unbounded   NA     A list published on port 0 streams to its end within 24         117 s
                                         (PDR)              cycles, and within 18 cycles in which neither the framer nor
                                                            the supervisor holds it up, with the list's fallback mark on
                                                            every word and last on the final one
   ``fv_grant_output_progress.stream1``  Unbounded   NA     The same on port 1                                              135 s
                                         (PDR)
   ``fv_grant_output_progress.offer``    Unbounded   NA     With the framer always ready and no supervisor reads, a list    122 s
                                         (PDR)              of e entries published to an idle port is offered in full
                                                            within e + 8 cycles of its deadline
   ``fv_ingress_poll_sweep.bound``       Unbounded   NA     A poll sweep spends at most one cycle without a visit for       12 s
                                         (4-ind.)           each group of 32 allocations, in total and within each group
   ``fv_ingress_poll_sweep.reach``       Cover       12     A sweep whose first visit meets the link of the word applied    7 s
                                                            in its start cycle, and which then links another allocation,
                                                            ends at step 5
   ``fv_ingress_rebuild.bound``          Unbounded   NA     A list rebuild at 64 allocations links one linked allocation    10 s
                                         (k-ind.)           in every cycle, in ascending order, and makes its last link
                                                            within 67 cycles
   ``fv_ingress_rebuild.reach``          Cover       NA     A rebuild that links allocations of both groups and ends        4 s
   ``fv_secded.<task>_<width>``          Unbounded   NA     At each data width from 1 to 64, a single flip is corrected     at most
                                         (PDR)              and a double flip flagged (128 tasks, 229 s in all)             4 s
   ====================================  ==========  =====  ==============================================================  ========

The spans are receive spans. A grant's transmit start adds the offset
``eqd_max - eqd`` of its ONU to the receive position (section 10.1), so
spans that do not overlap on the receive timeline do not overlap at the
OLT once every ONU's equalization delay is applied.

The placer's positions and sizes are as wide as its frame needs, so the
proof build at 64 words carries 9-bit positions and 7-bit sizes where the
full frame keeps 18 and 16 bits. The order task is proved by 1-induction.
Its assertions are strengthening invariants of the wrapper, proved together
with the obligations, which state the following.

- The solve context in the placer equals the model's, and the tables keep
  the narrow values they were loaded with.
- The entry count, the indexes of the held and write entries and the
  written count agree, and the held and write entries are in order, inside
  the frame and never ahead of the cursor (of the reserved item's start
  while a cut piece waits to be carried).
- The burst length, least length and overhead of the current record, of
  the staged records and of the group values match their profile.
- The records in the placer, oldest first, follow the solver's stream:
  groups open and close in order, later records continue the ONU of the
  group, nothing follows the last record, and the records taken equal those
  finished, current and still held.
- The window walk's FIFOs, stages and reads hold windows of the solve's
  table, in index and start order, with no enabled window skipped, each
  blocking item and every window and discovery window still to come at or
  after the cursor, and the discovery windows in start order.
- Every entry held in the FIFOs of the window walk carries the current
  epoch, because each start clears them. The placer's intake and staged
  FIFOs, which the start also clears, carry no epoch.

No proof constrains the spacing of solve starts and abandons, so a start
may follow an abandon in the next cycle. The placer once tagged its FIFO
entries with a one-bit epoch alone, and an entry of a solve abandoned two
starts earlier then counted as current again. The reach task also covers
that spacing (``HAZARD``): a start that finds entries of an abandoned solve
held, a solve abandoned in the cycle after its own start, and a further
start.

In every placer task the read-bad flags of the window and ONU reads are
free in every cycle, and so are the data of a bad read. The wrapper marks a
window as read bad when a window read returns with the flag, in the first
enabled cycle after the read, whatever the walk then does with the word. A
read issued together with an abandon of the solve's port is not marked. The
bad task proves the handling of uncorrectable window words of section 18.6
of the specification, by 1-induction with the order invariants taken as
assumptions, which the order task proves on the same model. The gap of a
marked window runs from the end of the last enabled window before it that
is not marked to the start of the first such window after it, with 0 and
the frame end at the ends, and a window not read yet counts as unmarked, so
a gap grows as later words read bad. The obligations are the following.

- No entry comes from a marked window.
- No span written, held or waiting to be written overlaps an enabled marked
  window.
- No burst or window entry written, held or waiting to be written overlaps
  the gap of a marked window, enabled or not. Only the open discovery
  windows may lie in a gap.
- Everything written or held when a bad word of an enabled window returns
  ends at or before that window's start, and every burst and window written
  or held when any bad word returns ends at or before the start of its gap.

The task's own invariants state that the wrapper's read in flight is the
walk's, that the marks agree with the bad bits of the words in the window
FIFO, that a marked window no longer queued lies behind the walk's next
read, that no marked window is the last window taken or in the hold, write
or walk registers, and that the span of an enabled marked window lies
behind the cursor, or ahead of it and covered by an open gap, a gap item or
its own queued word, with every other item of the walk clear of it. For the
gaps they state that no space left free between the cursor, the items of
the walk and the point up to which the walk has decided (the end of the
last window taken, the open gap's cursor, the start of a readable head
window, or the frame end once the windows are exhausted) lies in a gap,
that an open gap has a marked window behind the walk's next read, that the
gap of every such window is open or reserved up to its end with the window
after it read, and that the last burst or window written or held ends at or
before the gap start of the lowest window not read yet. The order task does
not need these invariants and leaves them out. No task checks what the
placer writes for a window or ranging entry whose ONU word reads bad (a
placeholder of size 0), which ``tb_placer`` checks in simulation.

Two planted faults were run on copies of ``gdb_placer_windows``. In the
first, the walk drops a bad word that reads as disabled, instead of taking
it as the marker of a gap. The bad task then ends with a failed induction
step and is not proved, and a bounded run of the wrapper's bad-word
obligations alone finds a burst over the enabled window at step 9. With a
mark taken from the walk's own push of the word, as the wrapper first had
it, the bad task passed on that copy. In the second, a gap starts 4 words
after the end of the readable window before it. With enabled windows held
at least 8 words apart, so that the hole never meets the bad window, a
bounded run to depth 12 passes the obligations on the bad window's span
and fails the gap obligation at step 9.

The invariants of the held and write entries, the entry count and the group
state also run in ``tb_placer`` and the top-level tests as concurrent
assertions of ``gdb_placer``, and the placer properties as concurrent
assertions through ``dv/formal/gdb_placer_sva.sv``.

Three properties are not proved. For the placer's absence of truncation
under the free capacity of the solve, the wrapper holds further invariants,
selected with ``CAPACITY``. They state that the cursor, the remaining length
of the current record, the cost of the records still held, the reserved
items ahead and one split loss for each split point ahead fit in the cost
taken plus the reserved words of the frame, that the entries written and
still to come fit the list, that reserved items already passed lie behind
the cursor, and that the dynamic words written and still held cover the
record words. 1-induction over these and the order invariants together was
stopped after 18 minutes without an answer. With the order invariants taken
as assumptions, 1-induction reached its time-out of 25 minutes, and PDR had
proved 11 of the 37 assertions after 20 minutes, both on the loaded machine.
No capacity task is therefore in ``make formal``. The list properties are
proved to depth 17 only, short of one complete list of eight entries, and
the solver's abort has no proof.

The poll sweep proof takes ``gdb_ingress_poll`` at 64 allocations, two
groups of 32, in a wrapper that stands for the port around it. As in
``gdb_ingress_port``, stage A takes a write-back word, else the sweep's
link while the sweep runs, else a FIFO word, and stage B links one cycle
later. The FIFO words, their allocations and whether they link, the
write-back words, the hold from a bank swap to the end of its copy, the
sweep starts and the unlinks are free. The wrapper assumes what the port
and its frame timing give: no word leaves the FIFO in a start cycle, a
start comes neither in a frame start cycle nor in the first cycle after
reset, the settings and the enable and assured bits change only in a held
cycle, and no frame start or change of the bits meets a running sweep. A
cycle without a visit is a cycle of a running sweep that is neither a
pause nor a link. The bound task proves that a sweep has at most one such
cycle for each group, in total and within each group. Its strengthening
invariants state the following.

- The search registers follow the visited allocation, and an idle sweep
  holds them at their start values.
- A running sweep always has a visit pending.
- Only the first visit of a sweep can find its allocation no longer due,
  because it was linked by the word in stage B in the start cycle. Every
  later visit links, because stage B then holds the sweep's own link of a
  lower allocation.
- A sweep therefore has at most one cycle without a visit.

The reach task covers a sweep whose first visit meets the link of that
word and which then links another allocation. The same two bounds run in
every unit and top-level test as concurrent assertions of
``gdb_ingress_poll``. On a copy of the sweep whose scan mask keeps the
visited allocation, a bounded run of the wrapper fails the bound of each
group at step 6, and ``tb_ingress`` fails on both assertions. A bounded run of the wrapper that allows one frame
start or change of the bits during a running sweep (``DISTURB``) finds two
cycles without a visit in one group, which stays inside the total bound
but not inside the bound of each group. A running sweep takes no
write-back word, because write-back words come only after the walk, which
waits for a sweep of a frame start before the cutoff, and a sweep of a frame
start in the freeze waits for the freeze to end. It links at most 512 allocations, and it starts once
the freeze, the SLA copy and the words ahead of it allow, well before the
port's next frame start or bank swap. That a running sweep meets neither
is therefore reasoned and not proved, and the run is not in ``make
formal``.

5.2 Coverage
~~~~~~~~~~~~

The figures of the latest ``make coverage`` run, made by ``.ci/run`` on
a fresh clone of commit 998cab0, are given in the following table. The run
merges the unit tests and the top-level tests, with ``test_random`` on its
eight seeds and ``test_ecc_random`` on its three, over ``rtl/*.sv``. The
three RAM wrapper tests are left out, because they do not run under
Verilator (README, Known issues), and so are the runs from drawn start
values, which repeat tests that it runs. It took 1,874 s, on a machine
that was also running the stability simulations for most of the CI run
(597 s in the run before, on a quiet machine).

.. table:: Coverage

   ========================  ====================================  ==========
   Measure                   Measured                              Target
   ========================  ====================================  ==========
   Lines                     99.6 % (5799/5823)                    90 %
   Branches                  99.4 % (1887/1898)                    90 %
   Covergroup bins           209 of 225 hit, 10 excluded, 6        All
                             missed
   ========================  ====================================  ==========

The missed bins are the dropped scrub write of every error group but the
table group. The one write that a test drops on purpose with its counts
following the model is that of an SLA word in ``test_ecc_random``. Every other
bin is hit or excluded with its reason. The bins that earlier runs missed
are reached by tests 3.46, 3.48, 3.50 and 3.51 and the new phase of test
3.32 (frame timing, malformed inputs, supervisor events in a discovery
window and on a stale list, the full usage FIFO, exhausted list entries and
the stream stalls).

5.3 Mutants
~~~~~~~~~~~

The mutant table holds 87 rows: 27 of the first draw, the 30 of the
second (M31 to M60), 27 of the third, which was drawn on the lines that
SECDED added (M61 to M90), and M91 to M93. Rows M02, M26 and M28 of the
first draw and M67, M76 and M80 of the third have left the table, because
their lines are gone or were rewritten, and M91 to M93 hold the faults
that replaced the last three. The Mutants document gives each reason.

The last full run of ``make mutants``, made by ``.ci/run`` on a fresh clone
of commit 998cab0, killed 85 mutants and waived M88 and M90, whose faults
cannot change anything that the specification defines. None survived.

6. Cover points
---------------

The cover points below are counted by the covergroups of the top-level
testbench in ``dv/tb/gdb_tb_coverage.svh``. They are sampled by
``dv/tb/gdb_tb_sampler.svh`` from the words at the ports, from the register
model's accesses, and from the reference model's state before and after
each edge and as each list ends. ``make coverage`` counts the bins from the
coverage data of the Verilator runs, and a bin is either hit or excluded
by a line of ``dv/coverage_waivers.txt`` that gives its reason.

.. table:: Cover points

   ====  ======================  ======================================================================  ==================================
   No.   Area                    Bins                                                                    Covergroups
   ====  ======================  ======================================================================  ==================================
   6.1   Frame timing            Acquisition, pulse in place, misplaced pulse, long pulse, flywheel      ``frame_timing_cg``
                                 frames 1 to 3, sync loss, disable in mid-frame, cutoff equal to
                                 deadline, superframe count wrap
   6.2   Commit                  Each rejection code 1 to 21, commit request before the cutoff, in the   ``commit_code_cg``,
                                 solve and after the deadline, shadow write refused, swap at a frame     ``commit_request_cg``,
                                 start, swap on a port without sync, swap within 64 cycles of the end    ``commit_cg``
                                 of the walk slot, walk queued behind another port
   6.3   Reports and hints       Report in each frame phase and port, while the ingress is frozen and    ``report_cg``, ``hint_cg``,
                                 not, tag distance 0 to 15, FIFO full with valid held, hint before and   ``stall_cg``
                                 after the cutoff
   6.4   Solve                   Non-assured and best-effort tiers served whole and at a level,          ``solve_cg``
                                 leftover fill, ONU skipped by the fill, list entries exhausted, extra
                                 slots exhausted, ONU mismatch in Gather, polls beyond ``poll_slots``
   6.5   Fallback                One, two and three or more in a row, placeholder, window dropped by     ``fallback_cg``,
                                 phase, by eligibility, and moved by an equalization-delay change, each  ``fallback_entry_cg``,
                                 grant kind with and without the fallback mark                           ``grant_cg``
   6.6   Power                   Each power state in and out of its wake window, awake set by report     ``power_state_cg``, ``power_cg``
                                 and by host, awake cleared, wake in a discovery frame
   6.7   Discovery               Discovery frame with and without ranging, each ranging outcome, full    ``discovery_cg``
                                 ranging queue, command kept over a fallback
   6.8   Burst supervisor        On time, late, lost by skip, by ``LOSS`` and by close, rogue start,     ``supervisor_cg``
                                 rogue end and idle energy, stale event, event inside a discovery
                                 window
   6.9   Traffic monitor         Raise, lower, no change on a fully used grant, activation, FIFO full,   ``monitor_cg``
                                 events held during Gather
   6.10  Malformed input         Every row of the malformed-input table                                  ``malformed_cg``
   6.11  Streams                 Backpressure on every stream, and a stall within the initialization     ``stall_cg``
                                 sweep
   6.12  Reset                   Reset in each frame phase, APB access in the first cycle after reset    ``reset_cg``
   ====  ======================  ======================================================================  ==================================

The bins excluded are given in the following table with their reasons.

.. table:: Excluded bins

   ======================================================  ==================================================================
   Bin                                                     Reason
   ======================================================  ==================================================================
   Dynamic, serial-number and ranging grants with the      A fallback list holds window entries only
   fallback mark (``grant_cg``)
   Cutoff equal to deadline (6.1)                          Commit check 1 keeps the deadline 6,000 words after the cutoff.
                                                           ``tb_frame_timer`` sets them equal
   Superframe count wrap (6.1)                             It takes 65,536 frames, more than any top-level run.
                                                           ``tb_frame_timer`` wraps the count
   Report and hint allocation, hint port, event ONU and    The fields cannot leave their ranges at the default sizes
   usage allocation out of range (6.10)
   ======================================================  ==================================================================

Several bins are sampled from the model rather than the ports. An outcome
of the burst supervisor is attributed to the event taken in the same edge,
so a burst lost by a frame close is counted when the event of the next
frame closes it. An event inside a discovery window is judged after the
model has taken it, against the list of the event's own frame, and a loss
with a stale tag counts as a stale event, not as a loss without a match.
A usage event counts as held during Gather when the model holds it. The
model holds an event only from the cutoff cycle to the cycle before the
earliest arrival of the last walk entry whose estimate is read (enabled,
not reporting and under its own ONU), where the specification makes the
hold certain, and ends the hold there. The raise, lower and no-change bins
skip an event that the model held, and one for an allocation that the
monitor drops. The fill skipping an ONU is inferred from the final state of the model's
solve, and the ranging outcomes from changes of the model's ranging
result.

7. Tests of the SECDED build
----------------------------

The tests below belong to the SECDED build of section 18 of the
specification, and each covers the rows of the design review named in its
"Covers" column. In the top-level tests every error is made through the
injection command of section 18.8, and the reference model predicts the
lists, counters and interrupts that follow, except where a row says
otherwise. The unit tests drive the read flags of other units as inputs,
and the RAM wrapper tests write flipped codewords through the raw write
port. A row says what its test leaves out of the check that the design
review asks for.

The status column gives the outcome of one run of ``make lint test`` on
commit f634142 of the SECDED build, and for the proofs that of the
``make formal`` step of the CI run of commit 1dcf450, which passed all 140
proof tasks. It reads "built" for a test or proof that passed and "built,
fails (known issue)" for one that failed. In that run lint passed all 114 checks and all 23 unit
tests passed. All 16 top-level SECDED runs ended (``test_ecc_random``
counts once for each seed), and one of them, ``test_ecc_scrub_meetings``,
failed, because the traffic monitor stayed active one cycle after each
slot. The monitor was then corrected to stay active only while a counted
error waits (specification, section 14.3), and the test passed in a run of
its own on the corrected RTL, so its row reads "built". The report ingress
then took its slot start from the power coordinator. Tests 7.30 and 7.31
were added after the run and passed in runs of their own.

The proofs are given in the following table.

.. table:: SECDED proofs

   ====  ==============================  ================================================================  ======================  ============================
   No.   Test                            Drives and checks                                                 Covers                  Status
   ====  ==============================  ================================================================  ======================  ============================
   7.1   ``fv_secded``                   The encoder and decoder at every data width from 1 to 64, in a    Section 18.2            built
                                         flip task and a decode task for each width (``make
                                         formal-secded``). The flip task proves that flipping any bit of
                                         any word changes the syndrome by that bit's column alone. The
                                         decode task takes that lemma as an assumption and proves that a
                                         codeword of any data has a zero syndrome and decodes clean, that
                                         any single flip gives the data with the corrected flag, and that
                                         any two flips give the uncorrectable flag. The harness holds no
                                         state, so PDR closes each task at its first frame. Zero check
                                         bits for zero data are not asserted (``tb_secded`` checks them)
   7.2   ``fv_ingress_rebuild``          ``gdb_ingress_poll`` at 64 allocations in two groups of 32, with  E1, C15                 built
                                         holds and write-back words free and no link or unlink during a
                                         rebuild. From any set of linked allocations, the bound task
                                         proves by k-induction that a rebuild links one linked allocation
                                         in every cycle, in ascending order, ends once every linked
                                         allocation is linked, and makes its last link within 67 cycles
                                         (64 + 64 / 32 + 1). The reach task covers a rebuild that links
                                         allocations of both groups and ends. A port's 512 allocations
                                         are run only in ``tb_ingress``
   7.3   ``fv_placer_overlap.bad``       The placer at two ports, a frame of 64 words, two windows, four   E2, C7                  built
                                         ONUs and lists of eight entries, with the read-bad flags free in
                                         every cycle and free data on a bad read. It proves by
                                         1-induction that no entry comes from a window word that read
                                         bad, that nothing is placed over the span of an enabled window
                                         whose word read bad, due in the frame or not, and that no burst
                                         or window lies in the gap around such a word. The invariants of
                                         the order task are taken as assumptions, so the task rests on
                                         that task's proof
   ====  ==============================  ================================================================  ======================  ============================

The unit tests are given in the following table.

.. table:: SECDED unit tests

   ====  ==============================  ================================================================  ======================  ============================
   No.   Test                            Drives and checks                                                 Covers                  Status
   ====  ==============================  ================================================================  ======================  ============================
   7.4   ``tb_secded``                   The encoder and decoder at 16 data widths from 1 to 64, which     Section 18.2            built
                                         hold every lane width of section 18.2 but the 49 bits of list
                                         buffer lane 0. The check width, zero check bits for zero data,
                                         every single and every double flip of random data in two rounds,
                                         the column properties (odd weight of 3 or more, weight-one check
                                         columns, all distinct, every lighter weight used in full, rows
                                         balanced to one bit) and the decode of every syndrome value.
                                         Width 49 is proved by ``fv_secded`` only
   7.5   ``tb_gdb_ram_sp``,              Each wrapper in the shapes of the protected RAMs and in flops,    E5, section 18.3        built
         ``tb_gdb_ram_1r1w``,            with the decoder in the read cycle and after a stage: the SLA,
         ``tb_gdb_ram_1r1w_mask``        size and list buffer RAMs on the single-port wrapper, the phase,
                                         demand, flight, link, kept entry, hint, credit, work and counter
                                         RAMs on the one-read one-write wrapper, and the ONU, fallback
                                         and window copies on the masked one. In four words of each,
                                         every single and double flip of every lane is written through
                                         the raw write port and read back with its data, lane flags,
                                         stored codeword and latency. Raw and encoded lanes are mixed
                                         under random lane masks, the macro counts are checked, and a
                                         staged write of the masked wrapper is cancelled in its landing
                                         cycle, with and without a read of its word. The flips do not
                                         pass through the injection command, which the owners' tests
                                         drive, and no read meets the landing cycle of a one-read
                                         one-write write stage (``tb_ingress`` covers the demand RAM's)
   7.6   ``tb_regs_ecc``                 The table RAMs through the injection command. An SLA scrub write  E2, C1 to C4, C9, C18   built
                                         lands in s + 3, a phase table scrub write and an ONU repair
                                         write in s + 2. One flip, a scrub and a second flip read
                                         corrected, two flips read uncorrectable with ``PSLVERR``, and
                                         double errors that only the scrub finds are counted in active,
                                         shadow and size columns. Checks 22 to 24 reject bad disabled and
                                         enabled entries and a window read after the window step. The
                                         walk and the copy rewrite the size words, of which two are read
                                         back. An SLA word 0 and a latency-critical window word made bad
                                         after the walk are sent disabled or left out by the copy,
                                         written raw into the new shadow bank, and reject the next commit
                                         until the host writes them. Reads of the walk, solver, placer
                                         and fallback get a repair from a clean copy, and a request made
                                         while one is pending is dropped. A host write landing on the
                                         scrub word skips the slot, a host write and a reader in the
                                         landing cycle drop an injection, lanes past a RAM's own are
                                         refused, and 40 corrected lanes are counted in one cycle. The
                                         shared scrub address of the table copies is not checked
   7.7   ``tb_regs_traffic``,            ``tb_regs_traffic`` checks the error registers with byte          C10, C14, C17, C18,     built
         ``tb_regs``                     strobes, the ``SCRUB_INTERVAL`` output, the counters, causes and  C20
                                         ``o_irq``, ``ECC_FIRST`` and its tie rule, saturation,
                                         ``ECC_CLEAR`` in a cycle with errors and scrub writes, and the
                                         injection's start, fields, refusals (two equal bits among them),
                                         busy, done, cancel and reset. The error ports of the other units
                                         are driven by the testbench. In ``tb_regs`` a live window read
                                         answered with the owner's error flag ends with ``PSLVERR`` and 0
                                         and counts no time-out
   7.8   ``tb_ingress``                  In its ``tb_ingress_ecc`` part, at the product's sizes: one flip  E1, C5, C15, C16        built
                                         and one double error in every one of the 17 RAMs and a check-bit
                                         flip in each link RAM, found by the scrub with their counts,
                                         scrub writes and done pulses, instance 64 named first for the
                                         flight RAM of port 2, hint words of both slots, and commands
                                         cancelled before and in the write cycle. A host read in s skips
                                         the slot, and a host read in s + 2, a report landing in s + 1
                                         and a host read in the demand landing cycle drop the scrub
                                         write. A bad link ends the walk at its entry with ``last`` and
                                         ``onu_last``, the rebuild links in ascending order within the
                                         bound of section 18.4 with no FIFO word applied, and a report
                                         taken during it waits. A bad kept entry drops its rotation and
                                         rebuilds, a bad demand word is walked as 0, and a bad flight
                                         word ends a host read with the error flag and is rewritten whole
                                         by a report. Write-back words back to back, a host read and a
                                         walk read in the demand landing cycle, ``o_ram_active`` high in
                                         every landing cycle, a bad hint word read as 0 by the placer and
                                         an unused one not counted, and the link of a tail's predecessor
                                         written at its unlink. The rebuild's pauses are not measured
   7.9   ``tb_solver``                   A bad phase entry solved as the model gives it with F0 = 0 and    E4, C4, C6              built
                                         WS = 256, which leaves assured or poll grants, a bad ONU entry
                                         solved as a disabled ONU, and bad entitlements solved as
                                         disabled entries, decisions included. Two flips in a work entry
                                         after the Gather wrote it, in a solve with no level and in one
                                         with a level: the entry leaves every later pass, every pass that
                                         reads it counts its lane, and the first error names it. A scrub
                                         pass after the sweep counts nothing, and the work RAM's scrub
                                         counts in s + 2 and writes in s + 3, cycle by cycle. Not
                                         covered: a walk ended early at a bad link, which no case gives
                                         the solver
   7.10  ``tb_placer``                   A bad window word with the serial-number and ranging windows in   E2, C7, C19             built
                                         its gap and records carried past it gives no entry of the window
                                         and no burst over the gap. A gap to the frame end, two bad words
                                         in a row, a gap from the end of a window that is not due, a bad
                                         word of a disabled window, bad ONU entries (a window placeholder
                                         of size 0, a ranging placeholder, the ONU's records not placed),
                                         a due window of a bad ONU entry kept with profile 0, and random
                                         solves with bad words. Every list is compared entry by entry
                                         with the placement model
   7.11  ``tb_grant_output``             A list of 19 entries with bad first, middle and last entries of   C8, C13                 built
                                         bursts, two bad entries in a row, a bad window entry and one
                                         corrected entry, injected before the deadline. The streamed list
                                         is the prefixes of the placed bursts, each ending with
                                         ``last_of_burst``, and the counts and first errors name every
                                         bad read. The supervisor view shows bad entries as placeholders,
                                         a fallback from the list skips the bad window and the window of
                                         an ONU whose fallback entry is bad, a supervisor read in the
                                         scrub write's cycle drops the write, and two scrub passes write
                                         the corrected entry once. That an entry waits for the read of
                                         the next one is seen only in the streamed values
   7.12  ``tb_burst_supervisor``         Random lists in which a dynamic entry read as bad comes as a      C8, C14                 built
                                         placeholder, so grouping ends there and a bad first entry leaves
                                         no burst to expect. Counter words of port 0 made bad by
                                         injection: a host read of a bad word ends with the error flag,
                                         reads 0 and clears the word, a bad word restarts at zero on the
                                         next update, a corrected word keeps its count, a scrub pass
                                         writes only the flipped word, and a command cancelled after its
                                         slot's read writes nothing. Scrub slots on clean words count
                                         nothing
   7.13  ``tb_credit``                   Random traffic with scrub slots every 53 cycles that find only    E3, C3, C10             built
                                         clean words and meet the lookups. A second engine driven by
                                         injection: one flip corrected and counted on every read, two
                                         flips read as the zero entry by a lookup and by a debit, which
                                         write their result, a bad SLA entry giving the bad flag and no
                                         credit write, a credit flip under a bad SLA entry not counted, a
                                         host read of a bad word ending with the error and 0, scrub
                                         writes in s + 2 and none for an uncorrectable word, a slot
                                         skipped for a lookup write landing on the scrub word in s, and
                                         scrub writes dropped by a lookup write in the write cycle and
                                         between the read and the write. Every cycle's error report is
                                         compared with the expected one. The engine has no flag of the
                                         size column, so this test does not judge the column
   7.14  ``tb_power``                    Slot timing against a model with ``SCRUB_INTERVAL`` at 0, 1 to    E3                      built
                                         5, random values and the reset value (two slots), a write of
                                         ``SCRUB_INTERVAL`` in each cycle of a slot, reset in each cycle
                                         of a slot, the enables and group wakes of every slot cycle, and
                                         activity counters that count 4 cycles a slot with every unit
                                         idle, at intervals 2, 4, 10 and 37
   7.15  ``tb_traffic_monitor``          A bad estimate is taken as 0 by the solver's lookup and by an     C10                     built
                                         event, which writes its new estimate whole, also for two events
                                         back to back and for one behind events of another allocation. A
                                         host read of a bad estimate ends with the error flag and 0, and
                                         a scrub pass cleans a corrected estimate while a bad one stays
   ====  ==============================  ================================================================  ======================  ============================

The top-level tests are given in the following table.

.. table:: SECDED top-level tests

   ====  ==============================  ================================================================  ======================  ============================
   No.   Test                            Drives and checks                                                 Covers                  Status
   ====  ==============================  ================================================================  ======================  ============================
   7.16  ``test_ecc_inject_scrub``       One RAM of every counting group on the idle port 3 while port 0   E5, C18, C21            built
                                         carries traffic: an SLA column and a size column, ONU copy 1, a
                                         fallback copy, window copy 0, the phase table and the demand,
                                         link, hint, credit, estimate, work, list buffer and counter
                                         RAMs. In one word of each, one flip, a scrub and a flip of
                                         another bit leave a corrected word, two flips with no write
                                         between them (the second a check bit) and one command of two
                                         bits leave an uncorrectable one, which a table copy repairs and
                                         the same flips take out elsewhere. A host write between two
                                         flips of an SLA word, and a double error in the active SLA word
                                         of a served allocation with its lists and ``o_irq``. After each
                                         step the counters, ``ECC_FIRST``, ``SCRUB_WRITES`` (which the
                                         model counts without the injection writes) and ``GLOBAL_IRQ``
                                         are compared with the model. Busy, refused and cancelled
                                         commands are in ``test_ecc_error_reporting``, and the header's
                                         ``GDB_ECC_INJECT_ONE`` is not used
   7.17  ``test_ecc_cold_start``         Traffic on ports 0 and 2 from reset, with the unknown power-up    E4                      built
                                         contents of the macro models standing in for random ones, so a
                                         word that the sweep missed would read unknown flags.
                                         ``SCRUB_INTERVAL`` at 4 for one pass of the hint RAM (16,384
                                         cycles and 1,000 more). No error is counted, no scrub write is
                                         made, ``o_irq`` stays low and the lists match the model. Random
                                         power-up contents are not driven
   7.18  ``test_ecc_scrub_meetings``     With no port enabled, the activity counters of the units and      E3, C3, C4              built
                                         groups that only the slots enable count exactly the slot cycles.
                                         Then back-to-back slots (``SCRUB_INTERVAL`` at 4) under traffic
                                         on port 0, so every access falls in some cycle s to s + 3 of a
                                         slot: credit lookups and debits, reports and write-backs, live
                                         window reads, host SLA, ONU and window writes, a commit walk and
                                         its background copy, with single flips in the words that these
                                         accesses write. Every list matches the model, the commit passes,
                                         and a pass after a clear counts no error and makes no scrub
                                         write. The model does not give the writes dropped and made under
                                         traffic, so they are not counted, and which slot cycle each
                                         access meets is not observed. In the run, the counters of the
                                         monitor (4) and of the estimate group (12) read 100 cycles where
                                         20 slots give 80, and the test fails. A later change keeps the
                                         monitor active only while a counted error waits, and this
                                         section gives no run of the test on it
   7.19  ``test_ecc_sla_size_column``    Double errors in the size words of one allocation in the active   C1                      built
                                         bank and one in the shadow bank, both served by the solve alone.
                                         Both keep their grants and nothing is counted, and a commit of
                                         an unrelated change leaves every size word clean. A size word
                                         made bad after a second commit's walk is copied raw into the new
                                         shadow bank, its allocation keeps its grants, and a third commit
                                         clears both banks. The lists are compared with the model
   7.20  ``test_ecc_sla_copy_stream``    A double error in word 0 of an SLA entry of a dozing ONU's        C2                      built
                                         allocation, made in the shadow bank after the commit walk and
                                         before the swap. The copy word is sent disabled, reports far
                                         above the wake threshold wake no ONU, the invariant checkers see
                                         no grant to the ONU outside its wake windows, and the next
                                         commit is rejected with code 23 at the entry until the host
                                         writes it again
   7.21  ``test_ecc_demand_landing``     Reports outside any solve with the occupancy group otherwise      C5                      built
                                         asleep, each with a host read of the same word started one cycle
                                         later than the last, and in five frames reports accepted in the
                                         last three cycles before the cutoff at word 4,000, which the
                                         walk start waits for, so that host and walk reads pass the
                                         landing cycle. No wrapper assertion fires, the reads return the
                                         old or the new word and never the old after the new, the
                                         reports are accepted in the cycles placed, and the lists match
                                         the model. The ports do not show which read met the landing
                                         cycle
   7.22  ``test_ecc_phase_entry``        A double error in phase entry 0 of the active bank of port 0,     C6                      built
                                         which has no window, with the slots stopped. The lists of three
                                         solves match the model, which gives the assured and poll grants
                                         alone, a first commit swaps the entry out and a second writes it
                                         again. The test does not itself check that assured or poll
                                         grants appear
   7.23  ``test_ecc_window_gap``         A double error in window 1 of window copy 0 in the active bank,   E2, C7                  built
                                         with the serial-number window in the gap and slow slots, so that
                                         the placer reads the word first. The lists match the model,
                                         which reserves the gap and carries the records past it, the
                                         invariant checkers see no overlap, and the model repairs the
                                         window and grants it again. No ranging window is opened, so a
                                         ranging window in a gap is covered by ``tb_placer`` alone
   7.24  ``test_ecc_list_burst_marks``   Double errors in the first, a middle and the last entry of        C8, C13                 built
                                         multi-entry bursts, and in a later frame in two adjacent entries
                                         and in a window entry, of built lists before their deadline. The
                                         streamed lists, the supervisor's counts and the error registers
                                         match the model. The invariant checkers are off for the two
                                         damaged lists
   7.25  ``test_ecc_table_copy_repair``  Double errors in window copy 1 and then in the shared ONU copy    E2, C9                  built
                                         of the shadow bank. A commit over the bad copy is rejected with
                                         the model's code and entry, the next slot repairs the word from
                                         a clean copy, and the commit then passes. A bad shadow SLA word
                                         rejects two commits until the host writes it. A bad entry in ONU
                                         copy 0 of the active bank leaves its ONU without grants in one
                                         solve and is repaired. Not covered here: ONU copy 1
                                         (``test_ecc_ranging_onu``), window copy 0
                                         (``test_ecc_window_gap``), the fallback copies, and a lane
                                         spread into every copy by the background copy (``tb_regs_ecc``)
   7.26  ``test_ecc_link_rebuild``       A double error in the link of the first allocation of an ONU      E1, C15, C16            built
                                         list of two entries or more, after the write-back and with the
                                         slots stopped. The model's walk ends there and rebuilds the
                                         lists, the lists of the next frames match the model, and the
                                         counters, ``ECC_FIRST`` and ``o_irq`` agree. Not covered:
                                         ``last`` and ``onu_last`` of the cut walk, which do not reach
                                         the ports (``tb_ingress`` checks them), a bad kept entry,
                                         reports held through the rebuild, and host power writes in the
                                         widened window of section 14.2
   7.27  ``test_ecc_error_reporting``    Read-back, read-only and write-only registers. Refused starts     C10, C11, C14, C17,     built
                                         (instances 96 and 127, words, lanes and bits past a RAM's own,    C20
                                         two equal bits), a start at the largest bit of a list lane that
                                         stays pending with ``SCRUB_INTERVAL`` at 0, writes refused while
                                         it is pending, a cancel with and without a command, and no flip
                                         after the cancel. One double error in the last lane of each of
                                         the 96 instances, found by the scrub, with ``ECC_FIRST`` decoded
                                         by its fields and ``o_irq`` checked. The tie of three ONU lanes
                                         read together, a later error leaving the first in place,
                                         ``ECC_CLEAR`` in the cycle whose count is added, corrected
                                         errors under the interrupt masks, and host reads with
                                         ``PSLVERR`` of shadow SLA, ONU and window words and of the
                                         occupancy, credit, estimate and supervisor windows, the
                                         supervisor read still clearing its word. Each error word lies
                                         just ahead of its scrub address, and the header's address macros
                                         are not used
   7.28  ``test_ecc_ranging_onu``        A double error in the entry of an unranged ONU in ONU copy 1 of   C9, C19                 built
                                         the active bank, made before the cutoff of the discovery frame
                                         that takes its ranging command. The ranging times out with the
                                         model's result and events, the lists match the model, whose
                                         ranging entry is a placeholder that is not streamed, the
                                         placer's read gets the entry repaired, and a second command then
                                         ranges the ONU
   7.29  ``test_ecc_random``             The traffic, commits, ranging and missed deadlines of             E3, E5, C3, C9, C10     built
         (seeds 1 to 3)                  ``test_random`` on up to three ports without resets, while
                                         single and double flips go one at a time into every counting
                                         group, in words that no traffic reader reaches, and a host write
                                         is timed to drop a scrub write of an SLA word of the idle port.
                                         After each step the counters, ``ECC_FIRST``, ``SCRUB_WRITES``
                                         and ``GLOBAL_IRQ`` are compared with the model, with extra
                                         counts allowed where the block dropped a scrub write that the
                                         model did not, and every list is compared throughout. No flip
                                         changes a list, so no datapath read of a bad word is made. In
                                         the run, seeds 1, 2 and 3 made 194, 219 and 262 steps at scrub
                                         intervals of 7, 8 and 6 cycles
   7.30  ``test_ecc_occupancy_readers``  A double error in the demand or the flight word of a served       Section 18.6            built
                                         allocation, placed before a report or, with the solver's records
                                         held, between the walk and the write-back. A report counts a bad
                                         flight word and not a bad demand word, a write-back the reverse,
                                         and both write the words again. The error registers and both
                                         occupancy window words match the model, and so do the lists
   7.31  ``test_ecc_link_writes``        At overload with assured rates on the first allocation of each    Section 18.4            built
                                         ONU alone, a single flip in the link of an ONU's tail before a
                                         rotation to an allocation that is not the first of its ONU,
                                         which the rotation writes and the next walk reads clean, and a
                                         double error in the link of the highest allocation of an ONU
                                         whose list does not end with it, which ends the walk and which
                                         the rebuild leaves bad, so a scrub pass counts it. Counts and
                                         lists match the model
   ====  ==============================  ================================================================  ======================  ============================

The measured targets run on the SECDED build with the scrub at the reset
value of ``SCRUB_INTERVAL``, which neither test changes, so
``test_target_activity`` counts the slot cycles among the active ones and
``test_target_latency`` includes the stage of the work RAM. Both passed in
the run above, with the figures given in the following table.

.. table:: Measured targets of the SECDED build

   ============================================  ============  ===========  ===================================================
   Figure                                        Measured      Target       Make target
   ============================================  ============  ===========  ===================================================
   Solve activity, all allocations active        21.05 %       35 %         ``make build/test/top/test_target_activity.result``
   Solve activity, a tenth of allocations        5.77 %        6 %          ``make build/test/top/test_target_activity.result``
   active
   Cycles from the cutoff to the complete list,  3,748         16,000       ``make build/test/top/test_target_latency.result``
   worst solve
   ============================================  ============  ===========  ===================================================

Synthesis of the SECDED build, which times the decode placement of section
18.3 and the read path of the size column, is not part of that run, and
its result is not given here. Section 5.3 gives the mutants of the SECDED
lines.
