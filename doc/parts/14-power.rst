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

- a report is written for a reporting allocation whose active SLA entry
  names o, with an occupancy above ``port_cfg_t.wake_threshold``
  (strictly greater),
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

14.3 Unit enables
-----------------

Every unit other than the register unit, the frame timers, the discovery
unit and the power coordinator has one enable. Its flops change only while
the enable is high, and its RAMs are accessed only then. Each such unit
drives an active output, which it raises in every cycle in which one of its
flops must change or one of its RAMs must be accessed, including the cycle
in which it takes a transfer or a strobe. The output may depend on the
unit's inputs in the same cycle, never on its enable. The enable is high in
the same cycle as the active output of its unit, or of the unit it follows,
and in every cycle of reset and of the initialization sweep (section 17.2).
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
                        is in progress, the poll sweep runs, or a host read waits
                        (section 7.15)
   Traffic monitor      A usage event is taken, a usage FIFO that is not held holds an event,
                        an event is being applied, an activation waits, a solver lookup or
                        a copy word arrives, or a host read waits
   Grant output         A list is being published, streamed or re-evaluated for a fallback
   Burst supervisor     Its event FIFO holds an event, or a frame close, list walk, counter
                        update or host read is in progress (section 15)
   ===================  ======================================================================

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
wake-up time. Every group is awake during reset and the initialization
sweep. The groups are listed in the following table.

.. table:: RAM groups

   ==================  =================================  =============================================
   Group               RAMs                               Awake while
   ==================  =================================  =============================================
   Occupancy           Occupancy, ONU copy, hint RAM,     Report ingress RAM access (section 7.15),
                       active list links                  or solver enabled
   Credit              Credit RAMs                        Credit engine enabled
   Estimate            Estimate RAMs                      Traffic monitor or solver enabled
   Work                Solver work RAM                    Solver enabled
   Active tables       Active SLA, ONU, profile, window   Solver, credit engine, placer or grant output
                       banks                              enabled, a commit or copy runs, a wake sweep
                                                          (section 14.2) runs, or a solver window scan
                                                          (section 5.8) runs
   Shadow tables       Shadow banks                       A host access to a shadow table waits or
                                                          runs, or a commit or copy runs
   Lists               Grant list buffers                 Placer, grant output or burst supervisor
                                                          enabled
   Supervisor          Per-ONU burst counters             Burst supervisor enabled
   ==================  =================================  =============================================

The occupancy, credit, estimate and work groups are the state RAMs.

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
divided by the cycles counter over the measured frames.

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
   ``i_<unit>_active``          in     1 each              Solver, credit, ingress, monitor, placer,
                                                           grant, supervisor (section 14.3)
   ``i_ingress_ram_active``     in     1                   An ingress RAM access in this cycle (section 7.15)
   ``i_commit_active``          in     1                   A commit walk, swap or copy runs
   ``i_shadow_access``          in     1                   A host access to a shadow table waits or runs
   ``i_window_scan``            in     1                   A solver window scan of some port runs
   ``o_<unit>_enable``          out    1 each              Unit enables, same seven units
   ``o_sleep_<group>``          out    1 each              Sleep of the eight groups of section 14.4
   ``i_activity_clear``         in     1                   ``ACTIVITY_CLEAR`` pulse
   ``i_host_read_valid``        in     1                   Activity window read, held until answered
   ``i_host_read_index``        in     5                   Counter word
   ``o_host_read_done``         out    1                   Answer pulse
   ``o_host_read_data``         out    32                  Counter value
   ===========================  =====  ==================  =================================================

14.7 Reset
----------

Reset clears the activity counters and every solve, sweep and drain in
progress. No awake clear of a solve that was running is made afterwards.
Every enable is high and every RAM group is awake in every cycle of reset
and of the initialization sweep, because the register unit's sweep writes
table entry 0 in every reset cycle (section 17.2). This holds also for a
reset that comes after the sweep has ended.
