Design review
=============

The architecture was reviewed twice before its RTL was written, and each
later change of the architecture (the solve sequence and the table storage)
once before its RTL, by reviewers who had no part in it and worked from the
requirements and the written design alone. Each review worked concrete
cases through the design and recomputed its budgets, and reported only
faults it could show with a failing case. Each fault was fixed in the
specification, or the table gives the reason for no change. The column
"Covered by" names the top-level tests, unit tests and formal proofs that
exist and check each fix. The test plan describes each of them.

1. First review
---------------

The findings of the first review are listed in the following table.

.. table:: First review

   ====  ========  ============================================================  ============================================================  ======================================
   Row   Severity  Failing case                                                  Fix                                                           Covered by
   ====  ========  ============================================================  ============================================================  ======================================
   R1    High      A drained allocation is unlinked with zero demand and, as     Every enabled allocation is linked with a poll mark once per  ``test_poll_drained_allocation``,
                   its reports ride only in its own grants, is never seen        poll period (shorter for assured ones) and gets a poll or     ``tb_ingress`` (poll marks)
                   again. A non-reporting allocation whose estimate falls to     probe grant. The commit and Gather budget the polls
                   zero is stranded alike, and an assured one misses its rate
   R2    High      At full load, window splits and the two discovery grants      One list entry is reserved per window, split point,           ``test_list_slots_full_load``,
                   take list entries that no rule counted. The 256-entry list    discovery grant, assured allocation and poll, in the commit   ``test_commit_rejects``,
                   overflows and windows near the frame end are lost             check and in Gather                                           ``tb_regs`` (capacity and slots)
   R3    High      The commit ignored lead-in, split reserves and management     One free-capacity formula serves commit and Gather. Assured   ``test_assured_late_in_walk``,
                   words, and Gather charged overheads of extra-only ONUs in     grants are capped by rate and guaranteed. Extra-only          ``tb_solver`` worked example 2,
                   walk order, so assured allocations late in the walk were      overheads come from the sharing pool and return to the        invariant ``check_assured``
                   cut every frame                                               leftover when the ONU ends with nothing
   R4    High      The walk began at the rotation ONU, which it could not        The ONU list is circular with head and tail, the walk runs    ``test_rotation_unlink_head``,
                   unlink without its predecessor. A later tail insert closed    head to tail, and rotation moves both together                ``tb_ingress`` (rotation)
                   a loop, Gather never ended and every frame fell back
   R5    High      Token and demand write-backs ran in the Grant phase, so a     A Write-back phase runs only after the list is complete,      ``test_deadline_in_grant_phase``,
                   deadline inside it debited grants that were never issued.     and a complete list is always published. A held report is     ``test_report_after_cutoff``,
                   A report held over the freeze restored demand already         written less the in-flight grant                              ``test_report_tag_rule``. Partly,
                   granted, so late ONUs were granted twice                                                                                    the missed deadline is forced
                                                                                                                                               through a testbench hook
   R6    High      The fallback reissued frame k's window grants for frame       Every window keeps an entry, placeholders included. The       ``test_fallback_reevaluates_windows``,
                   k+1. A period-2 circuit missed its phase, a deactivated ONU   fallback re-evaluates phase, eligibility and start from the   ``tb_grant_output``. Partly, the
                   kept its grant and a re-ranged ONU hit a neighbouring         live equalization delay                                       missed deadline is forced through a
                   latency-critical window                                                                                                     testbench hook
   R7    High      After a commit passed its walk, the host wrote an             Shadow writes are refused from the commit request until the   ``test_shadow_write_during_commit``,
                   overlapping window into the shadow before the swap, and the   background copy ends. The status reads done only after it     ``test_commit_during_solve``,
                   unchecked entry went live                                                                                                   ``tb_regs``
   R8    High      The placer could run past the frame end, because discovery    The split reserve is one maximum overhead plus the            ``test_split_reserve_frame_end``,
                   windows had no split reserve and a split costs up to one      management words plus one minimum grant less one word per     ``tb_placer``, proof
                   overhead plus one minimum grant less one word                 split point, and open discovery windows are split points      ``fv_placer_overlap.order``
                                                                                                                                               (unbounded). Partly, the
                                                                                                                                               non-truncation under the free
                                                                                                                                               capacity is not proved
   R9    Medium    Period-8 fixed windows were reserved every frame but used     Windows with a longer period are reserved only in frames of   ``test_fixed_period_windows``,
                   in one of eight, and each window was its own split point.     their phase, and a run of adjacent windows is one split       ``test_target_efficiency``
                   Granted payload can fall below 95 percent                     point
   R10   Low       Monitor activations bypassed the ingress freeze, and the      Activations pass through the frozen ingress FIFO. The commit  ``test_monitor_activation_freeze``,
                   deadline check ignored four queued solves                     requires a deadline late enough for four queued solves        ``test_deadline_four_queued_solves``,
                                                                                                                                               ``tb_traffic_monitor``
   ====  ========  ============================================================  ============================================================  ======================================

2. Second review
----------------

The second review took the architecture with the fixes above. Its findings
are listed in the following table.

.. table:: Second review

   ====  ========  ============================================================  ============================================================  ======================================
   Row   Severity  Failing case                                                  Fix                                                           Covered by
   ====  ========  ============================================================  ============================================================  ======================================
   S1    High      The leftover fill gave words to an ONU whose overhead had     Before the fill serves an ONU with no grant in the frame,     ``test_fill_charge_without_grant``
                   been handed back, so its burst carried an overhead that no    its overhead and management words are taken from the          (a model counter shows the case in
                   budget held and the frame overran                             leftover, and the ONU is skipped if less than one minimum     every list), ``tb_solver`` random
                                                                                 grant would remain. The pool is signed                        solves, ``tb_ref_model`` example 3
   S2    High      The lead-in of ``EQD_MAX`` at the frame start cost about 8    Each port has a receive offset ``eqd_max``. A burst received  ``test_receive_offset_reach``,
                   percent of the frame at 1 km and left no frame at all for     at r carries the start ``r + eqd_max - eqd``, so every        ``test_target_efficiency``
                   20 km                                                         receive position is usable and there is no lead-in
   S3    High      A commit moved a linked allocation to another ONU, and the    In Gather an allocation whose SLA entry names another ONU,    ``test_commit_moves_allocation``,
                   walk still served it inside the old ONU's burst               or that is disabled, gets nothing, is unlinked and loses its  ``tb_ingress`` and ``tb_solver``
                                                                                 demand, so a report or poll relinks it under the right ONU    (ONU mismatch)
   S4    High      Polls that fell due while an ONU slept were lost, or all      A poll mark stays until its poll grant is published. At most  ``test_polls_while_asleep``
                   came at its wake window together and overflowed the list      ``poll_slots`` polls are served per frame in walk order, and
                                                                                 the others, and polls of ineligible ONUs, stay marked
   S5    Medium    The rotation skipped the ONU that ran out of list entries,    The next walk starts at the first allocation left without     ``test_rotation_left_out_allocation``,
                   so its later allocations never reached an entry               an entry, rotating its ONU's circular allocation list to      ``tb_ingress`` (rotation)
                                                                                 begin there. With none left out the head advances one ONU
   S6    High      Reports that arrived after the freeze but before the next     Every grant carries the frame tag of its frame and every      ``test_report_tag_rule``,
                   frame were written whole, and their data was granted again    report the tag of the grant that carried it. A report is      ``test_report_after_cutoff``
                                                                                 written less the in-flight grant when its tag is earlier
                                                                                 than the grant's
   ====  ========  ============================================================  ============================================================  ======================================

3. Review of the solve sequence
-------------------------------

The window scan that each solve ran at its cutoff was replaced by the phase
table of the commit walk, and the Count phase is skipped when every sharing
stage is served whole. A third reviewer took the requirements and the
written change alone. Its findings are listed in the following table.

.. table:: Review of the solve sequence

   ====  ========  ============================================================  ============================================================  ======================================
   Row   Severity  Failing case                                                  Fix or reason                                                 Covered by
   ====  ========  ============================================================  ============================================================  ======================================
   V1    Medium    Four cutoffs meet and port 3 loses sync before its phase      Fixed in the text and the RTL. A cutoff or an abandon of a    ``tb_solver`` (sync loss 0 to 3
                   read goes out. A passed commit swaps, the late read sets the  port drops its free capacity and any read not yet sent, and   cycles after the cutoffs),
                   port ready with the new bank, and if ready lasted until the   a solve uses only the capacity read for its own cutoff. An    assertion ``a_ready_not_pending``,
                   next cutoff the solve would take the capacity of the wrong    assertion holds that no port is ready while its read waits    ``test_sync_loss``
                   frame phase
   V2    Medium    With the scan gone a solve starts two cycles after the        No change beyond the monitor. The ingress applies the words   ``test_report_after_cutoff``,
                   cutoff. Reports, hints or credit updates accepted just        accepted before the cutoff before it starts the walk, and it  ``test_report_fifo_full``,
                   before the cutoff might not yet be written                    holds the walk request until then. Hints, the credit          ``test_hint_cutoff``,
                                                                                 engine's frame and the discovery flags are taken at the       ``tb_solver`` (random settle delay
                                                                                 cutoff. The estimates are the one value that needed the scan  and an estimate read check)
                                                                                 as a cover, so the walk now waits for the monitor's
                                                                                 ``o_settled``
   V3    Medium    With 300 sharing allocations, X = 256 and every stage         No change. The limit X and the ONU charges are applied in     ``tb_solver`` (Grant passes without
                   whole, a skipped Count pass would let every ONU count as      Gather, before Level, so the left-out entries have no work    Count, with left-out entries
                   granted and more grants than list entries could result        entry and take no part in the sums. The text now says so      against the model)
   ====  ========  ============================================================  ============================================================  ======================================

4. Table storage review
-----------------------

The table storage of section 6.11 of the specification replaced the flop
copies of the ONU and window tables. Its plan was reviewed before its RTL
was written, by a reviewer who had only the requirements and the plan. The
findings are listed in the following table.

.. table:: Table storage review

   ====  ========  ============================================================  ============================================================  ======================================
   Row   Severity  Failing case                                                  Fix or reason                                                 Covered by
   ====  ========  ============================================================  ============================================================  ======================================
   T1    Medium    The plan put the fallback ONU reads of all ports on one       Each port keeps a fallback copy of its ONU table, a 64 x 64   ``tb_regs`` (fallback reads of every
                   read port. Four frame-aligned ports that miss their           register file, so the four fallbacks read in parallel at one  port in every cycle and through a
                   deadlines together need up to 1,024 cycles for four full      entry per cycle as before. A swap during a late fallback      commit),
                   lists against the 256 that the deadline rule leaves, so       stream is unchanged: the fallback reads the ONU entry as it   ``test_fallback_missed_deadline``,
                   the last lists miss their frame                               stands (section 11.4)                                         ``test_fallback_reevaluates_windows``,
                                                                                                                                               ``test_fallback_four_ports`` (four
                                                                                                                                               full fallback lists at once)
   T2    Medium    The plan did not say what happens to a host table write       No change. Every host access waits with ``PREADY`` low until  ``tb_regs`` (a table write set up
                   that meets the initialization sweep on the write port, so     the sweep ends (section 5.1), so no host write meets the      in the first cycle after reset and
                   a write in the first cycles after reset could be lost         sweep. The plan says so, and the unit asserts that no host    read back), assertion
                                                                                 table access comes during the sweep                           ``a_no_host_in_sweep``
   T3    Low       The ONU copy read ONU copy 0 only in cycles without a         The copy reads the shared ONU copy, where only the walk of    ``tb_regs`` (copy streams with 100
                   solver read, so a copy that starts during four solves could   another port comes first, at most 704 reads. Placer reads     datapath reads, copies beside host
                   take about 12,000 cycles, with host writes refused all the    delay a window copy by at most 256 cycles per frame. A host   writes)
                   while                                                         read of a port waits from its swap until its copy ends, the
                                                                                 time in the copy queue included (section 5.1)
   T4    Low       The flop count of the old tables was quoted as 56 arrays of   The figure is corrected to 24 arrays of 4,096 bits and 32 of  None needed
                   4,096 bits. The window arrays hold 2,048 bits, so the total   2,048 bits where the README quotes it
                   is 163,840 bits
   ====  ========  ============================================================  ============================================================  ======================================

5. Budgets
----------

The first review recomputed the cycle budget of four coincident solves
(about 5,000 cycles before the Write-back phase was added, and about 5,900
with it, against 16,000), the activity at full load (about 25 percent
against 35), one subtract and a sign mux per
loop-carried sum, one stage for the weight-times-level multiply, 16-bit
weight sums under the 256-entry limit, 24-bit demand sums and a 16.8 level.
All of them held in the review's figures. The activity with a tenth of the allocations active
(about 4.8 to 5 percent against 6) has the least margin and is measured by
``test_target_activity``.

The window scan of each solve and the Count pass of solves without a
level are gone since the review of section 3. On the current tree
``test_target_latency`` measures 3,744 cycles from the cutoff to the last
of four lists against 16,000, and ``test_target_activity`` measures 19.27
percent with all allocations active against 35, and 5.33 percent with a
tenth active against 6.
