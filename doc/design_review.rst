Design review
=============

The architecture was reviewed twice before its RTL was written, and each
later change of the architecture (the solve sequence, the table storage
and the SECDED code) once before its RTL, by reviewers who had no part in
it and worked from the requirements and the written design alone. The
cutoff rule of section 7 and the hint and live-write rules of section 8
were reviewed in the same way while their RTL changes were made. Each review worked concrete
cases through the design and recomputed its budgets, and reported only
faults it could show with a failing case. Each fault was fixed in the
specification, or the table gives the reason for no change. The column
"Covered by" names the top-level tests, unit tests and formal proofs that
exist and check each fix. The test plan describes each of them. Where
no test makes a check that a row of sections 5 and 6 calls for, the row
says "not covered" and names what is missing.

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

5. SECDED plan review
---------------------

The plan for a single-error-correcting, double-error-detecting code on the
state RAMs was reviewed before the specification took it in, by a reviewer
who had the requirements, the plan and the released specification. Its
findings and the way section 18 of the specification resolves each are
listed in the following table. The tests named are those of the SECDED
build in section 7 of the test plan.

.. table:: SECDED plan review

   ====  ========  ============================================================  ============================================================  ======================================
   Row   Severity  Failing case                                                  Fix or reason                                                 Covered by
   ====  ========  ============================================================  ============================================================  ======================================
   E1    High      The list walk feeds the link read back as its next address.   Decode placement is measured RAM by RAM (section 18.3). The   ``test_ecc_link_rebuild``,
                   A decode in that loop might not fit the cycle, and one more   link decoder fits the walk loop with the most room of any     ``tb_ingress`` (cut walk and rebuild),
                   cycle of latency would halve the walk rate and take the       RAM but the hint RAM, so the corrected link is the next       ``fv_ingress_rebuild``, and
                   tenth-active activity to about 5.9 percent against 6          address and the walk keeps one entry per cycle without the    ``test_target_activity`` and
                                                                                 planned cancel and reissue. An uncorrectable link ends the    ``test_target_latency`` on the SECDED
                                                                                 walk and rebuilds the lists (section 18.4)                    build. Not covered: the timing of the
                                                                                                                                               link decoder in the walk loop, which
                                                                                                                                               only synthesis measures
   E2    High      A double error in window copy 1 only makes the commit walk    Checks 22 to 24 reject a commit at any unreadable entry,      ``tb_regs_ecc`` (checks 22 to 24, a
                   skip a fixed window and place the serial-number window on     enabled or not, and at any later window read. A bad phase     window bad in copy 1 only),
                   its span, while the placer reads the window cleanly from      entry gives no free capacity, and the placer reserves the     ``test_ecc_table_copy_repair``,
                   copy 0 and places both                                        gap of a window it cannot read, split around the open         ``test_ecc_window_gap``,
                                                                                 discovery windows (section 18.6)                              ``tb_placer``,
                                                                                                                                               ``fv_placer_overlap.bad``, and
                                                                                                                                               ``test_ecc_phase_entry`` and
                                                                                                                                               ``tb_solver`` (bad phase entry)
   E3    High      A scrub write-back to a single-port SLA macro lands in the    The power coordinator times ``SCRUB_INTERVAL`` and grants     ``tb_power`` (slot timing, enables and
                   cycle of a credit lookup that cannot wait, or a read meets a  four-cycle slots that enable the owners and wake every        counts), ``test_ecc_scrub_meetings``,
                   write on a table RAM. A free-running scrub timer in each      group, counted in activity. Every other access comes first,   the drop rules in ``tb_regs_ecc``,
                   unit keeps it enabled in every cycle                          and a scrub write is dropped when it meets an access of its   ``tb_credit``, ``tb_ingress`` and
                                                                                 macro, a newer write or a read of its word (section 18.7)     ``tb_grant_output``,
                                                                                                                                               ``test_ecc_random``, and
                                                                                                                                               ``test_target_activity`` with the
                                                                                                                                               scrub at the reset value of
                                                                                                                                               ``SCRUB_INTERVAL``
   E4    Medium    The initialization sweep clears 512 entries of a few RAMs,    The sweep writes the all-zero codeword into every word of     ``test_ecc_cold_start``, whose
                   so the phase table, hint RAM and list RAMs keep power-up      every protected RAM, deep RAMs in parallel slices of their    power-up contents are the unknown
                   contents and the first scrub pass reports uncorrectable       macro rows, within the 512 cycles (section 17.2). Errors      values of the macro models and not
                   errors on every cold start                                    count only on reads whose data are used and on scrub reads    random ones, and ``tb_solver`` (a
                                                                                 (section 18.9)                                                scrub pass after the sweep)
   E5    Medium    Injection on the next write cannot build a latent error,      The command names an instance, word, lane and one or two      ``test_ecc_inject_scrub``,
                   because a second write replaces the whole codeword, so a      bits. The next slot of that RAM reads the word, flips the     ``test_ecc_error_reporting``,
                   scrub test passes with scrubbing removed. It reaches neither  stored bits and writes it back without encoding it (section   ``test_ecc_random``, the injection
                   active-bank words nor one copy of a table                     18.8)                                                         cases of the owners' unit tests, and
                                                                                                                                               the RAM wrapper tests (raw write path)
   ====  ========  ============================================================  ============================================================  ======================================

The reviewer found these sound: all-zero data encoding to all-zero check
bits, a codeword per write-mask lane, the scrub drop rule between writes,
the background copy encoding corrected data again, a credit word read as
zero costing at most one bucket, the 16,000-cycle budget with a two-cycle
walk, full-load activity under 35 percent, and the two new interrupt causes
fitting the global interrupt register.

6. SECDED specification review
------------------------------

Section 18 of the specification and its edits of the earlier sections were
then reviewed by a reviewer who had only the requirements and the
specification. The findings, 2 High, 9 Medium and 10 Low, are listed in
the following table in that order. The tests are named as in section 5.

.. table:: SECDED specification review

   ====  ========  ============================================================  ============================================================  ======================================
   Row   Severity  Failing case                                                  Fix or reason                                                 Covered by
   ====  ========  ============================================================  ============================================================  ======================================
   C1    High      A double error in the SLA size column of an allocation        The credit engine neither judges nor counts the size column   ``test_ecc_sla_size_column``,
                   without a window is never read or rewritten by the walk, yet  (section 18.1). The walk writes the size word of every        ``tb_regs_ecc`` (size column not
                   every credit lookup judged it, so the allocation lost every   allocation, so every commit rewrites the column and a         judged, size words rewritten by the
                   dynamic grant until reset                                     passing commit's background copy rewrites the other bank      walk and the copy, two of them read
                                                                                 (sections 6.1 and 18.6)                                       back)
   C2    High      Word 0 of an SLA entry turns uncorrectable between the walk   An entry whose word 0 reads as uncorrectable is sent on the   ``test_ecc_sla_copy_stream``,
                   and the background copy. The copy stream sends its raw bits,  copy stream with ``enable``, ``onu`` and ``reporting`` at 0   ``tb_regs_ecc`` (copy stream)
                   the ingress copies a wrong ONU with ``reporting`` set, and a  (sections 6.8 and 18.6)
                   report wakes that sleeping ONU outside its windows
   C3    Medium    A scrub read in cycle s meets a registered host table write,  A RAM skips the slot when a write of its scrub word reaches   ``tb_regs_ecc`` (host write landing in
                   or a credit or demand write, that reaches the same word in    the array in s, and an injection or repair stays pending      s, injection kept pending),
                   s. The macro's result is not given, so false error counts     (sections 18.7 and 18.10)                                     ``tb_credit`` (lookup write landing in
                   and interrupts can follow                                                                                                   s), ``test_ecc_scrub_meetings``
   C4    Medium    The SLA columns have a read latency of 2, yet the scrub       The scrub write is made in ``s + L + 1`` for read latency L,  ``tb_regs_ecc`` (SLA write in s + 3,
                   wrote them back in s + 2, which needs an untimed path from    so in s + 3 for the SLA columns, the size column and the      table writes in s + 2), ``tb_solver``
                   decode to the macro or leaves the drop window unclear         work RAM, and the drop rules use that cycle (section 18.7)    (work RAM in s + 3),
                                                                                                                                               ``test_ecc_scrub_meetings``. Not
                                                                                                                                               covered: the cycle of the size
                                                                                                                                               column's scrub write
   C5    Medium    The demand RAM's new write stage lands a report in t + 2,     ``o_ram_active`` is high in the landing cycle, and every      ``tb_ingress`` (landing cycle,
                   outside ``o_ram_active``, so the group may sleep. A walk or   reader of the word in that cycle takes the staged data        ``o_ram_active``),
                   host read of the word in t + 2 meets the landing write,       through the bypass. The scrub skips the word (sections 7.15   ``test_ecc_demand_landing``
                   which the bypass covered for FIFO words only                  and 18.5)
   C6    Medium    A bad phase entry was said to give no dynamic grant and no    The text is corrected. The solve takes F0 = 0 and WS = 256,   ``test_ecc_phase_entry``,
                   poll, but section 8 still gives the assured and poll grants   so F is 0 or less and X is 0. It gives no catch-up, share,    ``tb_solver`` (bad phase entry)
                   with F0 = 0, so the model could not follow both               fill or extra-only grant, and its assured and poll grants
                                                                                 fit because check 20 held for the real phase (section 18.6)
   C7    Medium    The gap item of an unreadable window covered an open          The gap is split into reserved items around the open          ``tb_placer`` (gap split around both
                   discovery window. A record carried past the gap set the       discovery windows that lie in it, so all items stay           discovery windows),
                   cursor to its end, and the discovery window then moved the    ascending and disjoint (section 18.6, with a worked example)  ``fv_placer_overlap.bad``,
                   cursor backwards, so later records landed inside the gap                                                                    ``test_ecc_window_gap`` (serial-number
                                                                                                                                               window only)
   C8    Medium    A bad first entry of a multi-entry burst left the rest        The stream drops the bad entry and every entry after it up    ``test_ecc_list_burst_marks``,
                   without ``first_of_burst`` and management slot, and a bad     to the next readable ``first_of_burst``, and ends the burst   ``tb_grant_output``,
                   last entry left the burst open into the next ONU's burst      at the streamed entry before it. Every streamed burst is a    ``tb_burst_supervisor``
                                                                                 prefix of a placed one. The supervisor ends a burst at a
                                                                                 placeholder, so it expects the streamed bursts (sections
                                                                                 11.2 and 15.2)
   C9    Medium    A double error in one table copy of a shadow bank goes live   The copies of the ONU and window tables share one scrub       ``test_ecc_table_copy_repair``,
                   with a passing commit, is never rewritten from the clean      address and read together, and a lane bad in one copy is      ``tb_regs_ecc`` (repairs, a lane
                   copies and spreads through the background copy, so a fixed    written from a copy that reads it. A reader that finds a bad  spread into both window copies),
                   window is missed for a whole configuration period             lane requests a repair in the next slot. A lane spread into   ``test_ecc_error_reporting`` (ONU
                                                                                 every copy of the shadow bank still rejects the next commit   copies read together),
                                                                                 until the host rewrites it (sections 18.6 and 18.7)           ``test_ecc_ranging_onu``
   C10   Medium    The scrub slot, the scrub interval, the error reports, the    Ports are added to sections 5.8, 6.9, 6.10, 7.14, 8.10, 9.7,  ``test_ecc_error_reporting``,
                   injection command, the host read error and the read flags     11.1, 12.7, 14.6 and 15.6, and the common scrub, injection    ``tb_regs_traffic``, and the unit
                   had no unit ports, so no unit test could be written           and error ports are given in section 18.11                    tests of the owners (``tb_ingress``,
                                                                                                                                               ``tb_credit``, ``tb_traffic_monitor``,
                                                                                                                                               ``tb_solver``, ``tb_grant_output``,
                                                                                                                                               ``tb_burst_supervisor``, ``tb_power``)
   C11   Medium    The word addresses of the hint, phase, kept entry and work    Section 18.8 gives every word address, with the hint slot     ``test_ecc_error_reporting`` (a word
                   RAMs were not given, so a test could not target a hint or     rule, and the host header has a macro for each composite      of every instance), ``tb_ingress``
                   decode ``ECC_FIRST``                                          address                                                       (hint words of both slots). Not
                                                                                                                                               covered: the address macros of the
                                                                                                                                               host header, which no test compiles
   C12   Low       The size column macros were said to be removed by synthesis,  The text says that the 24 macros stay. The read slack is not  Not covered by a test. The read path
                   but the scrub and the copy read them, and their read path     measured, because the released netlist has no such path, and  is timed by ``make synth`` on the
                   has no timing figure                                          the synthesis of the SECDED build must time it (section       SECDED build, whose result is not
                                                                                 18.3)                                                         recorded here
   C13   Low       A table cell of section 18.6 ended in the middle of a         The stream and fallback rows are rewritten in full            ``test_ecc_list_burst_marks``,
                   sentence                                                                                                                    ``tb_grant_output`` (stream and
                                                                                                                                               fallback)
   C14   Low       Section 5.1 said that a transfer with ``PSLVERR`` has no      Section 5.1 states the exception                              ``test_ecc_error_reporting``,
                   effect, while an uncorrectable supervisor read still clears                                                                 ``tb_burst_supervisor``
                   its word
   C15   Low       The list rebuild was missing from the FIFO stall list, the    The rebuild is added to sections 7.1, 7.15 and 14.3, its      ``tb_ingress`` (rebuild order and
                   ingress enable row and the RAM access table, and its pauses   pauses are bounded like the sweep's, and section 14.2 widens  bound, FIFO held),
                   could move a held report's wake beyond the 17-cycle window    the window to 33 cycles for a report held behind a rebuild    ``fv_ingress_rebuild``,
                   of section 14.2                                                                                                             ``test_ecc_link_rebuild``. Not
                                                                                                                                               covered: the ingress enable during a
                                                                                                                                               rebuild and the 33-cycle window of
                                                                                                                                               section 14.2
   C16   Low       The entry at which an uncorrectable link ends the walk        It carries both (sections 7.8 and 18.4)                       ``tb_ingress`` (last entry of the cut
                   carried ``last`` but not ``onu_last``                                                                                       walk), ``test_ecc_link_rebuild``
                                                                                                                                               (lists after the cut)
   C17   Low       The refusal of two equal bit positions was unclear with bit   Equal positions are refused only with bit 16 set, and the     ``tb_regs_traffic`` (bit 0 alone, an
                   16 clear, where ``GDB_ECC_INJECT_ONE(0)`` sends two zero      second position is not used otherwise (section 18.8)          unused second field, equal bits),
                   fields                                                                                                                      ``test_ecc_error_reporting`` (equal
                                                                                                                                               bits refused)
   C18   Low       Whether injection writes count in ``SCRUB_WRITES``, and what  Injection writes count nothing, and a write is added at the   ``tb_regs_traffic`` (clear in the
                   happens when a scrub write meets ``ECC_CLEAR``, was not       end of the cycle after it lands, like an error, so one added  cycle of scrub writes),
                   given                                                         in the clear cycle counts after the clear (sections 18.7 and  ``tb_regs_ecc`` (injection writes not
                                                                                 18.9)                                                         counted), ``test_ecc_inject_scrub``
   C19   Low       The ranging grant had no profile when the ranging ONU's       The ranging entry is written as a placeholder, so it is not   ``test_ecc_ranging_onu``,
                   entry is uncorrectable in the placer's copy                   streamed and its span stays quiet, and the ranging ends with  ``tb_placer`` (ranging placeholder)
                                                                                 a time-out (section 18.6)
   C20   Low       A pending injection could not be cancelled and never          ``ECC_INJECT`` bit 30 cancels a pending command, and section  ``tb_regs_traffic`` (cancel),
                   completes with ``SCRUB_INTERVAL`` at 0 or with slots that     18.7 warns against an interval that is a multiple of the      ``test_ecc_error_reporting`` (cancel
                   always meet a busy read port                                  frame length                                                  of a command pending with
                                                                                                                                               ``SCRUB_INTERVAL`` at 0),
                                                                                                                                               ``tb_ingress`` and
                                                                                                                                               ``tb_burst_supervisor`` (cancels near
                                                                                                                                               the write). Not covered: the warning
                                                                                                                                               on the interval, which advises the
                                                                                                                                               host and sets no behaviour
   C21   Low       Section 18.8 required no scrub write between two flips,       The text says no write, by the host, the datapath or a scrub  ``test_ecc_inject_scrub`` (a host
                   while any write of the word encodes it again                                                                                write and a scrub between flips),
                                                                                                                                               ``tb_regs_ecc``. Not covered: a
                                                                                                                                               datapath write between two flips
   ====  ========  ============================================================  ============================================================  ======================================

The reviewer recomputed and found sound the check widths of every lane and
the column supply of the code, the macro counts and bit totals, the
register field widths, the scrub interval and its share of the activity
figures, the decode placement figures, the three cycles that the work RAM's
decode stage adds to a solve, the sweep and rebuild bounds, the scrub drop
rules against every writer, the reader rules, the commit recovery with
codes 22 to 24, the counters and interrupts, and reset during a slot or an
injection.

7. Review of the cutoff rule
----------------------------

Check 1 of the commit now also rejects a cutoff below 4,000, so that the
configuration copy, held FIFO words and poll sweep of a frame start end
before the cutoff (specification, section 6.5). Before it, four aligned
ports with a cutoff of 1 whose banks all swapped at one frame start missed
a deadline, because the walk at the head of the solve queue waited for its
port's copy while the ports behind it waited too. The change was reviewed
by a reviewer who had only the requirements and the changed sections of
the specification with the sections they cite. The findings, 3 High, 6
Medium and 3 Low, are listed in the following table. K11 and K12 lie
outside the change, and K11 was mended later (section 8).

.. table:: Cutoff rule review

   ====  ========  ============================================================  ============================================================  ======================================
   Row   Severity  Failing case                                                  Fix or reason                                                 Covered by
   ====  ========  ============================================================  ============================================================  ======================================
   K1    High      Another port's commit walk reads the shared ONU copy for 704  A copy ends with its last SLA, window or ONU write, the       Not covered: no test runs a copy
                   cycles from s - 1, so the swapping port's 32 ONU reads end    status reads done after it, and the next copy starts after    during the ONU reads of another port's
                   near s + 735, while the text had the copy end and the status  it (sections 6.8, 6.11, 7.12). The register unit already      walk
                   read done at s + 516, and a host write at s + 600 could be    keeps the copy running until its ONU words are written, so
                   overwritten                                                   no host write is lost
   K2    Medium    The cutoff argument counted only the port's own SLA reads.    Section 6.5 counts every copy the port waits for, the 589     ``test_swap_frame_deadline`` (copies
                   With an abandoned walk in the copy that runs first, a later   cycles of ONU words held by one walk and at most 258 reads    end 515 to 2,057 cycles after the
                   port's copy ends about 260 cycles later, and 512 reads for    of each abandoned walk, which check 2 bounds: 3,210 cycles,   swap), assertion
                   each of four copies would exceed 4,000                        and 3,984 with three abandoned walks                          ``a_copy_before_cutoff`` of the
                                                                                                                                               register unit in every simulation. Not
                                                                                                                                               covered: abandoned walks into a swap
                                                                                                                                               frame
   K3    Medium    With the deadline at 38,624 only 255 cycles follow it, and a  No change of check 2. Section 6.5 says that the last entries  Not covered
                   full list is offered within e + 8 cycles, so its last         of a full list after the latest deadline can be offered in
                   entries reach the next frame                                  the first 8 cycles of the next frame, and the README lists
                                                                                 it
   K4    Medium    The 5,300 cycles of four full solves assume that the placer   No bound is given. The budget rests on measurement, and the   ``test_swap_frame_deadline`` (last
                   completes each list at once, and the text bounds no placer    README lists it                                               solve 4,816 to 4,932 cycles after the
                   tail                                                                                                                        cutoff on three seeds, against 6,000),
                                                                                                                                               ``test_deadline_four_queued_solves``
   K5    High      A solve abandoned in Gather at 38,624 walks on past the       No change here, because it needs a deadline missed in         Not covered
                   frame start at which its port swaps, so up to 258 entries     Gather. The README lists it
                   are judged on the new bank and an allocation can be unlinked
                   that the old bank keeps
   K6    Medium    Section 7.1 said that the FIFO is not emptied while the port  Section 7.1 says that only words accepted in the cutoff       ``test_report_after_cutoff``
                   is frozen, which read literally holds the words before the    cycle or later wait for the end of the freeze
                   cutoff that the walk waits for
   K7    Medium    The window copy bound assumed one host write in three cycles  Section 6.8 cites the three cycles of a table write of        Not covered: no test writes window
                   with no source, and at one in two the window words pass SLA   section 5.1                                                   words of another port during a copy
                   entry 511
   K8    Low       The monitor settles within 35 cycles in section 8.11 and      Section 8.11 gives 36, as section 12.3 does                   Text only
                   within 36 in section 12.3
   K9    Low       Section 4.3 said that the active bank changes only at a       Section 4.3 says at a frame start while the port is in sync.  Text only
                   frame start, while a port out of sync swaps at its slot end   The row of section 6.4 for a solve at the frame start stays,
                                                                                 as the outcome should such a solve occur
   K10   Low       Check 1 takes fixed constants, so a build with a frame        Section 6.5 says so. No shipped or test build has such a      Text only
                   shorter than 10,256 words can commit no enabled port          frame
   K11   High      A hint of a latency-critical allocation that arrives during   Outside this change. Mended since: section 7.10 skips the     ``test_hint_copy``,
                   its port's copy, before the cutoff, may be dropped, against   window check of a hint checked during its port's copy         ``tb_ingress_hints``
                   the requirement that a hint before the cutoff is granted in   (section 8 of this document)
                   the next frame
   K12   Medium    An activation is taken only in a cycle without a report of    Outside this change. No change here, and the README lists it  Not covered
                   its port, and the monitor has one offer for all ports, so a
                   report stream held valid in every cycle stops the
                   activations of every port
   ====  ========  ============================================================  ============================================================  ======================================

The reviewer recomputed and found sound the 2,057 cycles of four copies
in turn, the 561 cycles of the held FIFO words and the sweep, the 3 cycles
to the first walk entry, the 529 cycles of a rebuild and its end before the
next cutoff, a swap while out of sync followed by an acquisition, sync loss
and reacquisition, the range of settings that the checks leave, the
window copy of 491 cycles at one host write in three, and the 6,000-cycle
budget up to the placer's tail, for aligned and unaligned cutoffs.

8. Review of the hint and live-write rules
------------------------------------------

Two faults were mended together. A hint checked between its port's bank
swap and its window's copy word found the port's latency-critical bit
clear and was dropped, and a ranging result accepted in the cycle before a
cutoff reached the live state only after that cutoff's solve. The window
check of a hint is now skipped, and the hint stored, for a hint of the next
frame's cutoff and for one checked during its port's copy (specification,
section 7.10), and the ranging write port is open in the cutoff cycle
(section 5.5). The changed sections were reviewed by a reviewer who had
only the requirements and those sections with the sections they cite.
Row L14 was found while the RTL was read for the claims of section 5.5.
The findings are listed in the following table.

.. table:: Hint and live-write review

   ====  ========  ============================================================  ============================================================  ======================================
   Row   Severity  Failing case                                                  Fix or reason                                                 Covered by
   ====  ========  ============================================================  ============================================================  ======================================
   L1    High      A latency-critical or fixed window of an ONU in doze or       No change. The requirements give a sleeping ONU grants only   Not covered
                   sleep is a placeholder outside the ONU's wake windows, even   in its wake windows, and the host sets the power state. The
                   with a hint, so the service misses in those frames            README lists it
   L2    Medium    Section 5.5 named only ``i_solve_busy`` and ``i_live_hold``   Section 5.5 opens the port in the first cycle of              ``tb_regs`` (ranging write in the
                   as holds, which close the port in the cutoff cycle, and the   ``i_solve_busy`` after a low cycle, and the row of section    cutoff cycle and one cycle later),
                   row of section 13.7 left out the live hold                    13.7 names the live hold                                      ``test_ranging_cutoff``, assertions
                                                                                                                                               of ``gdb_regs_live``
   L3    Medium    A fallback list keeps the latency-critical sizes of the       No change. The fallback reissues the last good list's         Not covered
                   last good list, so the hints of the abandoned cutoff size     windows with their sizes (section 11.4). The README lists it
                   no grant
   L4    Medium    A disabled port in sync would swap at its slot end inside a   No change. A disabled port is out of sync and has no cutoff   Text only
                   frame, after the check of its hints                           (section 4.4)
   L5    Medium    The hint-dropped count misses every hint of the next          No change in this mend. Section 7.10 says which hints are     ``tb_ingress_hints``
                   frame's cutoff and every hint checked during a copy, so it    checked and counted. The README lists it
                   depends on the timing of a wrong hint
   L6    Medium    The wake sweep and the discovery flags are formed from the    Section 5.5 says that the sweep reads ``awake`` only, and     ``test_ranging_cutoff`` (a command
                   cutoff cycle, in which a ranging write can now land           section 13.4 that a ranging applied in the cutoff cycle is    queued behind a result written in the
                                                                                 in progress for that cutoff's flags                           cutoff cycle waits a discovery frame)
   L7    Low       Section 8.1 said that a solve reads the value of the end of   Section 8.1 adds the wakes of the reports accepted before     Text only
                   the cutoff cycle, which leaves out the wakes written later    the cutoff, written before the solve starts
   L8    Low       A hint checked in its cutoff cycle had no stated outcome      A row of section 7.11 stores and latches it for that cutoff   ``test_hint_cutoff``,
                                                                                                                                               ``tb_ingress_hints``
   L9    Low       ``solve_busy`` did not say that it falls when a solve is      No change. A solve is abandoned when its port leaves sync     Not covered
                   dropped at a sync loss                                        (section 4.4), and ``solve_busy`` falls after an abandon
                                                                                 (section 8.1). Its rise at an ignored cutoff was not
                                                                                 examined
   L10   Low       Section 6.8 let the window words pass SLA entry 511 and also  Section 6.8 lets only the ONU words pass it. The hint module  Assertion ``a_window_word_in_copy`` of
                   said that they never do, and the end of the skipped check     asserts that no window copy word comes after its port's       the hint module in every simulation.
                   rests on it                                                   last SLA copy word                                            Not covered: no test loads the copy
                                                                                                                                               to its bound
   L11   Low       The row of section 7.11 on a copy word and a hint still said  The row says that such a hint is stored without the check.    Text only
                   that the hint sees the new bits                               The rows on a copy word and a report, and section 14.2 on a
                                                                                 report during the copy, stay: the FIFO hold makes them
                                                                                 unreachable, and they give what the block would do
   L12   Low       A reset of the ingress alone would clear its bits until the   No change. One reset serves the block, and the receivers are  Text only
                   next commit                                                   reset with the register unit (section 6.8)
   L13   Low       A hint accepted while its port is out of sync is stored or    No change. Section 7.10 gives both outcomes, by whether the   Not covered
                   discarded by whether the last frame in sync had its cutoff    last frame in sync had its cutoff
   L14   High      The placer's window walk starts with the solve, which could   The solve of a port starts only once the ingress's            ``test_wake_cutoff_backlog``,
                   start before the ingress had applied a report accepted        ``o_cut_applied`` of the port is high (sections 7.8 and 8.1)  ``tb_solver``
                   before the cutoff behind five or more words, so a dozing
                   ONU woken by that report could get a placeholder
   ====  ========  ============================================================  ============================================================  ======================================

The reviewer recomputed and found sound the skipped check from the frame
start cycle of a swap frame to the cycle after the last SLA copy word, the
need to skip the check for every hint of the next frame's cutoff, the copy
timing of section 6.8 for one port and four in turn, the window copy of 491
cycles, the ONU words' 589 cycles, a ranging result accepted in the cycle
before the cutoff and written in the cutoff cycle against the solver's
first read two or more cycles later, host writes held from the cutoff
cycle, the limit in force when a commit meets the cutoff, and the live hold
of at most 650 cycles, which never meets the next cutoff.

9. Budgets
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
level are gone since the review of section 3. On the SECDED build,
with the scrubber at its reset interval, ``test_target_latency`` measures
3,748 cycles from the cutoff to the last of four lists against 16,000, and
``test_target_activity`` measures 21.05 percent with all allocations active
against 35, and 5.77 percent with a tenth active against 6 (3,744, 19.27
and 5.33 before the code).
