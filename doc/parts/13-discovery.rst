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

The result is held until the port's live state accepts writes, which it
does not while the port's solve runs (section 5.5). It is applied in the
first cycle in which writes are accepted. The ranging stays in progress
until it has an outcome, so a received result that waits for the end of a
solve still keeps the next discovery frame from taking a command.

Let T be ``port_cfg_t.ranging_timeout``, with 0 taken as 1. The outcome of
a ranging in progress for ONU o is given in the following table.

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
                                                while the port's solve runs
   Result and events       Register unit        Result register word, and one-cycle ranging done and ranging
                                                failed pulses
   Ranging errors          Burst supervisor     One-cycle pulse for every dropped ranging event, counted with the
                                                port's other burst-event errors (section 15.5)
   ======================  ===================  ==================================================================
