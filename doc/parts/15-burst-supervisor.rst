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
(section 10). Serial-number and ranging entries are not bursts of the
check. Burst i has the ONU ``o_i`` of its entries and the expected start

``E_i = rx_position - w - preamble - delimiter``

where ``rx_position`` is that of its first entry, ``preamble`` and
``delimiter`` come from the profile of that entry, and w is
``port_cfg_t.mgmt_words`` when the entry has its ``mgmt`` flag set and 0
otherwise. E_i is the receive position of the burst's first word, which
``START`` reports, because the guard is idle time. Let T be
``port_cfg_t.burst_tolerance`` and m the number of bursts. The profiles,
``mgmt_words`` and T are the active settings in the cycle the entry is
read.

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
burst-event error. The current frame is the one whose frame start the
port's timer gave last (section 4), so an event tagged for a frame that
has not started yet is stale as well.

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
event is dropped without being counted. When the port leaves sync the
supervisor stops in that cycle, and the bursts of the frames being
checked are not counted.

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

The per-ONU counters are read through the supervisor window of the port
(section 5.2), entry o holding ONU o in the words of the following table.

.. table:: Supervisor window entry

   =====  ======  ===================  ============================================
   Word   Bits    Field                Meaning
   =====  ======  ===================  ============================================
   0      15:0    Lost bursts          Lost bursts of the ONU
   0      31:16   Late bursts          Late bursts of the ONU
   1      15:0    Rogue starts         Rogue starts and ends of the ONU
   1      31:16   reserved             Zero
   =====  ======  ===================  ============================================

A read returns the word and clears the counters in it. The counters are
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
                                                the data
   Port events             Register unit        One-cycle lost, late, rogue and burst-event error pulses
   Unit enable             Power coordinator    Activity out, enable and counter RAM sleep in (section 14.3)
   ======================  ===================  ==================================================================
