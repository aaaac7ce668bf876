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
depends on ``i_report_valid``. The FIFO is emptied at one word per cycle
except while the port is frozen (section 7.5) or its poll sweep runs
(section 7.7), so at full report load the ready falls only in those times.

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
``d = (g - f) mod 16`` lies in 1 to 7. A report is written as given in the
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

Activations meet a freeze in two ways, as given in the following table. Let
f be the first cycle in which the solver's ``busy`` of p is low after the
cutoff.

.. table:: Activations and the freeze

   ==================================================  ==========================================================
   Activation                                          Order of application
   ==================================================  ==========================================================
   Offered before the cutoff, taken in the freeze      Held in the FIFO in its place among the held reports, by
                                                       the cycle in which it was taken
   Marked during the freeze                            Not offered before cycle f. From f on, the marked
                                                       allocations of p are offered one at a time, lowest index
                                                       first (section 12.4), and each is taken in cycle f + 1 at
                                                       the earliest. So they follow every held word, in that
                                                       order, and come after a report of p accepted in the cycle
                                                       in which they are taken
   ==================================================  ==========================================================

The place of such an activation among the reports accepted after the freeze
therefore depends on cycle f, which is the end of the write-back (section
8.8) and not the publication of the list.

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
allocations that it links, one per cycle, so it takes as many cycles as it
makes links (none when it links nothing). The port's FIFO is not emptied
while the sweep runs.

The sweep starts in the cycle after the frame start. When words accepted
before the frame start are still in the FIFO, it starts in the cycle after
the last of them leaves the FIFO, and when its frame start came during a
freeze, in the cycle after the freeze ends. A start that falls in a cycle
in which the port's ``o_bank_swap`` pulse (section 6.4) is high moves to
the next cycle. In the cycle in which it starts it finds the lowest
allocation to link, and it visits that allocation in the next cycle. In
each cycle of a visit it finds the next allocation above the visited one
and visits it in the following cycle. It pauses in every cycle in which the
port takes a write-back word or its bank swap pulse is high, and a visit
that falls in such a cycle moves to the next one. A sweep that starts in
cycle t therefore visits allocation a no later than cycle ``t + 1 + a + n``,
where n is the number of pauses before the visit.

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
the swap pulse. The sweep starts in cycle ``s + 2`` at the earliest for a
swap in cycle s and uses the settings and bits of the new bank. The copied
ONU of allocation a changes in the cycle after its copy word, which comes
in cycle ``s + 4 + a`` at the earliest (section 6.8). When the sweep starts
in cycle ``s + 2`` and pauses for at most one cycle, it visits allocation a
no later than cycle ``s + 4 + a``. Every allocation it links is then linked
under its ONU of the old bank. When it starts later or pauses longer, an
allocation whose copy word came before its visit is linked under its new
ONU. In either case the walk's ONU check
(section 8.3.3) unlinks an allocation that is walked under an ONU its
active entry does not name.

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
words and the sweep that come before p's cutoff (section 7.5). It then sends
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
taken per cycle, and hints are not held by a freeze. A hint is checked in
the cycle after it is accepted, against the latency-critical bits of that
cycle, in the order of the following table. Its count pulse comes in the
same cycle.

.. table:: Hint checks

   ==============================================  =========  =============================================
   Condition                                       Action     Count
   ==============================================  =========  =============================================
   Reserved bits 15:11 or 63:32 not zero           Dropped    Malformed hints (section 16.1)
   ``port >= NUM_PORTS``                           Dropped    Malformed hints (section 16.1)
   ``alloc >= ALLOCS_PER_PORT``                    Dropped    Malformed hints (section 16.1)
   No latency-critical window (section 7.12)       Dropped    Hint dropped of the port (section 5)
   Otherwise                                       Stored     None
   ==============================================  =========  =============================================

A stored hint belongs to the next cutoff of its port: a hint accepted
before the cutoff cycle of the current frame belongs to this frame's
cutoff, and one accepted in the cutoff cycle or later to the next frame's
cutoff. A later hint of the same allocation for the same cutoff replaces the
earlier one.

At the cutoff the hints that belong to it are latched for the solve. The
placer reads them through ``i_hint_read_valid``, ``i_hint_read_port`` and
``i_hint_read_alloc``, and ``o_hint_read_words`` gives the words in the next
cycle, or 0 when no hint belongs to that cutoff. The latched hints stay
readable until the port's next cutoff. Each latched hint sizes one frame
only. A frame start that follows a frame without a cutoff discards every
stored hint of the port, because no solve took them, and so does a hint of
that frame whose check falls in the frame start cycle.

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
                                                        words, through a bypass of the RAM
   Report and write-back of one allocation              Cannot meet, because the report is held by the freeze
   Report and poll link of one allocation               Ordered by section 7.5. If the report links first, the sweep
                                                        finds the allocation linked and sets no mark. If the sweep links
                                                        first, the report writes the demand and the mark stays
   Report and decision of one allocation                Cannot meet, because the report is held by the freeze
   Hint and cutoff of its port in one cycle             The hint belongs to the next frame's cutoff
   Hint and placer read of one allocation in one cycle  The read returns the latched hint. The new hint is stored for a
                                                        later cutoff
   Copy word (7.12) and report of one allocation        The report uses the bits as they were before the cycle
   Window copy word or bank swap and hint               The hint is checked in the next cycle, so it sees the new bits
   Write-back words of one allocation back to back      Applied in order, through the same bypass
   Host read and datapath use of a RAM                  The host waits for an idle cycle of the read port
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
   ``i_bank_swap``            [P-1:0]                 Bank swap of p. Clears every latency-critical bit of p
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
arrives an allocation keeps its old ONU and ``reporting`` bit, so for up
to the length of the copy a report or a poll may link an allocation under
the old ONU, and a hint may be dropped. The walk's ONU check (section
8.3.3) unlinks an allocation walked under the wrong ONU, after which it is
linked again under the right one.

7.13 Host view
--------------

The host reads the occupancy window of a port (section 5.2), two words per
allocation, with the fields of the following table. The register unit
names the port, the allocation and the word (``i_host_read_word``) and
holds the request until ``o_host_read_done``. A read is taken in a cycle in
which the port's demand and flight RAMs have no other read, and
``o_host_read_done`` is high with the 32-bit word 2 cycles after that
cycle.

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
   ``o_written_valid``          out    [P-1:0]                A report of a reporting allocation was written
   ``o_written_onu``            out    [P-1:0][6:0]           Its ONU
   ``o_written_occupancy``      out    [P-1:0][23:0]          Its occupancy
   ``o_report_malformed``       out    [P-1:0]                Pulse per malformed report
   ``o_hint_malformed``         out    1                      Pulse per malformed hint
   ``o_hint_dropped``           out    [P-1:0]                Pulse per hint without a latency-critical window
   ``i_sleep_occupancy``        in     1                      Sleep of every RAM of the unit (section 7.15)
   ``o_active``                 out    1                      The unit has work in this cycle (section 7.15)
   ``o_ram_active``             out    1                      The unit accesses a RAM in this cycle (section 7.15)
   ``o_init_done``              out    1                      The initialization sweep has ended
   ===========================  =====  =====================  ============================================================

7.15 Activity and RAM sleep
---------------------------

The report ingress has no enable. It tells the power coordinator when it has
work through ``o_active`` (section 14.3) and when it accesses a RAM through
``o_ram_active``, and ``i_sleep_occupancy`` holds every RAM of the unit
asleep. These are the demand, flight and ONU copy
RAMs and the active list links of each port, and the hint RAM. All of them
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
   A FIFO word that the freeze does not hold                        Report or activation applied
   A word in its write stage                                        Occupancy and link RAM writes
   A poll sweep that is free to start, or runs                      Poll links
   The solver's ``busy`` changes during a freeze                    End of the freeze
   A walk start, a walk, an empty-walk pulse or a decision pending  Link and occupancy RAM reads and writes
   A write-back word or rotation taken or being applied             Occupancy and link RAM writes
   A host read waits or is answered                                 Demand and flight RAM read
   ===============================================================  ==============================================

A frozen port that only holds words in its FIFO, or a frame start that
waits for the freeze to end, gives no activity. The sweep's summary and mask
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
   A report, activation, poll link or write-back word is applied    Demand, flight and ONU copy RAM reads
   A word in its write stage                                        Demand, flight and link RAM writes
   A walk step                                                      Link, demand and flight RAM reads
   A decision                                                       Demand, flight and link RAM writes
   A rotation taken from its register or being applied              Link RAM read and write
   A host read is taken                                             Demand and flight RAM read
   A hint is stored                                                 Hint RAM write
   A placer hint read                                               Hint RAM read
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
demand, flight and ONU copy RAMs. Every ready of the unit is low from the
first cycle in which ``i_rst_n`` is low until the sweep ends, and walk
starts, write-back words and rotations are not taken in that time.
