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
planned. It records no result.

1. Invariant checkers
---------------------

The checkers below run in every top-level test, on every published list
and every grant stream.

.. table:: Invariant checkers

   ====  ===================================  ===========================================================  ========
   No.   Checker                              Fails when                                                   Status
   ====  ===================================  ===========================================================  ========
   1.1   ``check_no_overlap``                 Two bursts of a port overlap on the receive timeline once    planned
                                              overhead and equalization delay are applied
   1.2   ``check_frame_capacity``             Grants plus overhead of a list exceed the frame              planned
   1.3   ``check_eligible_only``              A sleeping, deactivated or unranged ONU is granted outside   planned
                                              its windows
   1.4   ``check_assured_rate``               A backlogged assured allocation receives less than its rate  planned
                                              over any 8-frame window
   ====  ===================================  ===========================================================  ========

2. Unit tests
-------------

Unit tests run from the repository root with the simulator's own file list
``dv/unit/<unit>/test.f``, and also compile under Verilator.

.. table:: Unit tests

   ====  ======================  ===========================================================  ========
   No.   Testbench               Checks                                                       Status
   ====  ======================  ===========================================================  ========
   2.1   ``tb_frame_timer``      Every output of three timers (frames of 100, 4 and 38,880    exists
                                 words) against an independent model in every cycle:
                                 acquisition, pulses in place, misplaced and long pulses,
                                 flywheel frames, sync loss, a moved frame, disable in
                                 mid-frame, cutoff and deadline settings, a wrap of the
                                 superframe count, random pulse patterns, reset in traffic
                                 and a pulse in the first cycle after reset
   ====  ======================  ===========================================================  ========

3. Top-level tests
------------------

The top-level tests are listed in the following table. The last column
names the row of the design review or the requirement that the test
covers.

.. table:: Top-level tests

   ====  ======================================  ==============================================================  ======================  ========
   No.   Test                                    Checks                                                          Covers                  Status
   ====  ======================================  ==============================================================  ======================  ========
   3.1   ``test_end_to_end``                     Four ports, reports in and lists out, against the model         Main path               planned
   3.2   ``test_commit_rejects``                 Every commit check of section 6 rejects its case and reports    Commit checks           planned
                                                 the first failing entry, and both banks stay as they were
   3.3   ``test_commit_during_solve``            A commit requested in every solve phase swaps only at the       Corner case             planned
                                                 next frame start, and the running solve uses the old bank
   3.4   ``test_shadow_write_during_commit``     Shadow writes between commit request and copy end get PSLVERR   R7                      planned
   3.5   ``test_commit_moves_allocation``        A linked allocation moved to another ONU gets nothing, is       S3                      planned
                                                 unlinked and relinks under its new ONU
   3.6   ``test_report_after_cutoff``            A report after the cutoff reaches the following solve only,     Corner case, R5         planned
                                                 less the in-flight grant
   3.7   ``test_report_tag_rule``                Reports with every tag distance 0 to 15 against the in-flight   S6                      planned
                                                 grant
   3.8   ``test_hint_cutoff``                    A hint before the cutoff sizes the next frame's window, one     Hints                   planned
                                                 after it the frame after
   3.9   ``test_poll_drained_allocation``        Drained reporting and non-reporting allocations are polled      R1                      planned
                                                 and seen again within one poll period
   3.10  ``test_polls_while_asleep``             Polls due while an ONU sleeps stay marked, at most              S4                      planned
                                                 ``poll_slots`` are served per frame
   3.11  ``test_list_slots_full_load``           64 windows, splits and discovery grants at full load never      R2                      planned
                                                 overflow the list
   3.12  ``test_assured_late_in_walk``           Assured allocations at the end of the walk receive their rate   R3                      planned
   3.13  ``test_rotation_unlink_head``           Unlinking the head ONU and inserting at the tail keep the ring  R4                      planned
                                                 acyclic and Gather bounded
   3.14  ``test_rotation_left_out_allocation``   The walk after a list-entry shortage starts at the first        S5                      planned
                                                 allocation left out
   3.15  ``test_leftover_fill_overhead``         The fill charges overhead and management words to an ONU with   S1                      planned
                                                 no grant and skips it below one minimum grant
   3.16  ``test_deadline_in_grant_phase``        A deadline inside the Grant phase leaves occupancy and credits  R5                      planned
                                                 untouched
   3.17  ``test_fallback_missed_deadline``       A missed deadline publishes the fallback list with its marker   Corner case             planned
   3.18  ``test_fallback_repeated``              Two, three and ten missed deadlines in a row, then recovery     Corner case             planned
   3.19  ``test_fallback_reevaluates_windows``   Fallback window entries follow phase, eligibility and the live  R6                      planned
                                                 equalization delay
   3.20  ``test_split_reserve_frame_end``        Splits around windows and open discovery windows never run      R8                      planned
                                                 past the frame end
   3.21  ``test_fixed_period_windows``           Fixed windows of period 2 to 128 are reserved only in their     R9                      planned
                                                 phase, and adjacent windows split once
   3.22  ``test_monitor_activation_freeze``      Activations during a freeze wait in the ingress FIFO            R10                     planned
   3.23  ``test_deadline_four_queued_solves``    Four coincident cutoffs all complete before the deadline that   R10                     planned
                                                 the commit accepts
   3.24  ``test_receive_offset_reach``           ONUs from equalization delay 0 to ``eqd_max``, including the    S2                      planned
                                                 20 km case, with no lead-in
   3.25  ``test_wake_in_discovery_frame``        An ONU waking with a full buffer in the frame a quiet window    Corner case             planned
                                                 opens is granted around the window
   3.26  ``test_eqd_change_against_lc_window``   An equalization-delay change pushes an ONU group against a      Corner case             planned
                                                 latency-critical window, which keeps its position
   3.27  ``test_report_fifo_full``               Full report FIFOs on every port hold ready low and lose no      Backpressure            planned
                                                 report
   3.28  ``test_grant_backpressure``             Random ready on every grant stream, lists complete and in       Backpressure            planned
                                                 order
   3.29  ``test_reset_mid_traffic``              Reset in mid-traffic on every stream, and an APB access and a   Reset                   planned
                                                 stream word in the first cycle after reset
   3.30  ``test_random_initial_state``           The block started from random flop values leaves reset with     Reset                   planned
                                                 every control output known and runs the end-to-end test
   3.31  ``test_sync_loss``                      Sync loss and acquisition on one port while the others run,     Section 4               planned
                                                 with the abandoned solve and the ungoverned frame
   3.32  ``test_malformed_inputs``               Every row of the malformed-input table, counters and            Section 16              planned
                                                 interrupts
   3.33  ``test_burst_supervisor``               On-time, late, lost and rogue bursts, stale events and frame    Section 15              planned
                                                 close
   3.34  ``test_ranging``                        Discovery schedule, ranging done, out of range, time-out, full  Section 13              planned
                                                 queue and a fallback in a discovery frame
   3.35  ``test_traffic_monitor``                Estimate arithmetic, the held events and activation             Section 12              planned
   3.36  ``test_power_wake``                     Wake windows, wake on backlog and host request, clearing of     Section 14              planned
                                                 the awake flag, unit enables and RAM sleep
   3.37  ``test_circuit_emulation_sizes``        Fixed sizes of E1 circuits for periods 1 to 128 and several     Requirements            planned
                                                 encapsulation overheads
   ====  ======================================  ==============================================================  ======================  ========

4. Measured targets
-------------------

Each measured target has its own test, run by ``make test``, which prints
the figure with its configuration and fails when the target is missed.

.. table:: Measured targets

   ====  ============================  =======================================================================  ========
   No.   Test                          Target                                                                   Status
   ====  ============================  =======================================================================  ========
   4.1   ``test_target_latency``       All four lists complete within 16,000 cycles of the cutoff, with all     planned
                                       2,048 allocations active and reporting
   4.2   ``test_target_efficiency``    Granted payload at least 95 percent of the free words under overload     planned
                                       with 64 active ONUs per port
   4.3   ``test_target_activity``      Solver, credit engine and state RAMs enabled in at most 35 percent of    planned
                                       cycles with all allocations active, and 6 percent with a tenth
   4.4   ``test_target_stability``     10,000 random frames without reconfiguration, no fixed or                planned
                                       latency-critical allocation missed or moved
   ====  ============================  =======================================================================  ========

5. Formal and other runs
------------------------

The runs below complete the plan.

.. table:: Other runs

   ====  ===================  ===============================================================  ========
   No.   Make target          Content                                                          Status
   ====  ===================  ===============================================================  ========
   5.1   ``make formal``      Non-overlap on the placer and grant output, fallback progress    planned
                              on the grant output and solver abort, two ports and eight
                              allocations, each bounded proof with its depth
   5.2   ``make coverage``    90 percent of lines and branches and every cover point below     planned
   5.3   ``make mutants``     30 one-line faults, each against the test that catches it        planned
   ====  ===================  ===============================================================  ========

6. Cover points
---------------

The cover points below are counted from the coverage data of the top-level
tests, and the unit tests count those of their own unit.

.. table:: Cover points

   ====  ======================  ====================================================================
   No.   Area                    Bins
   ====  ======================  ====================================================================
   6.1   Frame timing            Acquisition, pulse in place, misplaced pulse, long pulse, flywheel
                                 frames 1 to 3, sync loss, disable in mid-frame, cutoff equal to
                                 deadline, superframe count wrap
   6.2   Commit                  Each rejection reason, commit request in each solve phase, shadow
                                 write refused, swap on a port without frame start
   6.3   Reports and hints       Report in each phase of the freeze, tag distance 0 to 15, FIFO full
                                 with valid held, hint before and after the cutoff
   6.4   Solve                   Tier served whole and partly, leftover fill, ONU skipped by the fill,
                                 list entries exhausted, rotation from a left-out allocation, ONU
                                 mismatch in Gather, polls beyond ``poll_slots``
   6.5   Fallback                One, two and three or more in a row, placeholder, window dropped by
                                 phase, by eligibility, and moved by an equalization-delay change
   6.6   Power                   Each power state in and out of its wake window, awake set by report
                                 and by host, awake cleared by write-back, wake in a discovery frame
   6.7   Discovery               Discovery frame with and without ranging, each ranging outcome,
                                 full ranging queue, command kept over a fallback
   6.8   Burst supervisor        On time, late, lost by skip, by ``LOSS`` and by close, rogue start,
                                 end and idle energy, stale event, event inside a discovery window
   6.9   Traffic monitor         Raise, lower, no change on a fully used grant, activation, FIFO full,
                                 events held during Gather
   6.10  Malformed input         Every row of the malformed-input table
   6.11  Streams                 Backpressure on every stream, ready low during the initialization
                                 sweep
   6.12  Reset                   Reset in each solve phase, APB access and stream word in the first
                                 cycle after reset
   ====  ======================  ====================================================================
