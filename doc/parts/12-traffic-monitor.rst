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
and usage events enter the port's usage FIFO.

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
t + 1 at the earliest, and its estimate is written at the end of cycle
t + 3. Events of one allocation that follow each other closely are applied
in order without a gap, because the estimate being written is passed on to
the next event.

The events of port p are held while the solver's ``gather_busy`` of p is
high, from p's cutoff cycle until p's Gather phase has read every estimate
or p's solve is abandoned. The events that were in the FIFO before the
cutoff cycle are still applied during the hold, and events taken in the
cutoff cycle or later wait for its end. ``o_settled[p]`` is high from the
cycle in which the last of the earlier events has been written until the
hold ends. It rises within ``USAGE_FIFO_DEPTH + 3`` cycles (35) of the
cutoff, and the solver must not read p's estimates before it. So the
solver reads the estimates as they stood after every event taken before the
cutoff cycle, and the reference model needs no cycle timing to know them.
At the default sizes the window scan of the solve (section 8.3.1) takes 64
cycles before the walk starts, which covers the 35 cycles.

Access to a port's estimate RAM has the priority solver, then monitor, then
host. Because the monitor is held while its port's Gather phase runs, the
solver and the monitor never contend for one RAM. A solver lookup names the
port and the allocation, and the estimate E (all 24 bits) is on
``o_lookup_estimate`` in the next cycle. A host read waits for a cycle in
which the port's RAM has no other read, and is answered in the next cycle
(section 12.6).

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
stream. When the offer is free or taken, it takes the next one from a port
whose ingress is not frozen (the solver's ``busy`` is low), in turn from
the port after the last one offered, and within that port the marked
allocation with the lowest index. The offer is made at the earliest in the
cycle after the mark is set, two cycles after the estimate is written, and
it is held until the ingress takes it, even if the port is frozen in the
meantime. When a report and an activation of one port reach the ingress
FIFO in the same cycle, the report is written first (section 7.11).

The marks of a frozen port wait. They compete from the first cycle in which
the port's ``busy`` is low, so the allocations marked during a freeze are
offered lowest index first after it, and the ingress applies them after
every word it held (section 7.5).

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
   ``i_busy``                   in     [P-1:0]             Solver ``busy``, the ingress freeze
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
   ``o_lookup_estimate``        out    24                  Estimate E, the cycle after the lookup
   ``o_activate_valid``         out    1                   Activation offer
   ``i_activate_ready``         in     1                   Activation taken by the ingress
   ``o_activate_port``          out    2                   Its port
   ``o_activate_alloc``         out    9                   Its allocation
   ``i_host_read_valid``        in     1                   Estimate window read, held until answered
   ``i_host_read_port``         in     2                   Its port
   ``i_host_read_alloc``        in     9                   Its allocation
   ``o_host_read_done``         out    1                   Answer pulse
   ``o_host_read_data``         out    64                  Window entry, word 1 in bits 63:32
   ===========================  =====  ==================  =================================================

12.8 Reset
----------

Reset empties the usage FIFOs, clears every monitored bit and activation
mark, withdraws the activation offer and ends every hold. The
initialization sweep then writes 0 into every estimate. Until it ends the
usage readies are low and host reads wait.
