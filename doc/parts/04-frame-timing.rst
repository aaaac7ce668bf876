4. Frame timing
===============

Every port has its own frame timer (``gdb_frame_timer``). The timer follows
the framer's frame sync, counts the word position and the superframe count
of the port's upstream frame, and strobes the frame start, the report cutoff
and the list deadline. The other units take the port's timing from the
timer's status outputs and never look at ``i_frame_sync`` themselves.

4.1 Word position and frame start
---------------------------------

A frame is ``FRAME_WORDS`` (38,880) words long, one word per clock cycle.
The framer raises ``i_frame_sync[p]`` for one cycle at word 0 of port p's
upstream frame. Only the first cycle of a high period is taken as a pulse
(section 3.2). The timer registers the pulse, so its outputs lag the framer
by one cycle: in the cycle after a pulse that is accepted, the position
reads 0 and the frame start strobe is asserted.

The position then advances by one every cycle and wraps from 38,879 to 0.
It keeps running between pulses, so the timer carries the frame on its own
when a pulse is missing.

The superframe count is a 16-bit counter. It is incremented modulo 2^16 in
the cycle in which the frame start strobe is asserted, and it reads the new
value from that cycle on. Frame n of a port is the frame that starts when
the count becomes n, and the frame tag of frame n is ``n mod 16``. Reset
clears the count, so the first frame after reset is frame 1. The count is
held while the port is disabled or out of sync, and acquiring sync does not
clear it.

4.2 Sync check
--------------

A port that is enabled and in sync expects the next pulse in the cycle in
which its own position reads ``FRAME_WORDS - 1``, because that pulse puts
word 0 in the cycle where the position wraps anyway. Such a pulse is in
place. A pulse in any other cycle is misplaced. The timer never moves its
position on a misplaced pulse, to avoid shifting a frame whose list is
already published because of one glitch on the sync line. A framer whose
frame has really moved is followed through a loss of sync and a new
acquisition instead.

The timer keeps a count of consecutive wraps without a pulse, the miss
count. ``SYNC_LOSS_FRAMES`` is 4. The cases are listed in the following
table.

.. table:: Sync check

   ====================================  =====================================================  ==================  ==========
   Case                                  Action                                                 Sync error counted  Sync loss
   ====================================  =====================================================  ==================  ==========
   Pulse in place                        Frame start, count + 1, miss count cleared             no                  no
   Wrap without a pulse, miss count < 3  Frame start, count + 1, miss count + 1                 yes                 no
   Wrap without a pulse, miss count = 3  Port leaves sync, no frame start, miss count cleared   yes                 yes
   Pulse at any other position           Pulse ignored                                          yes                 no
   Out of sync, any pulse                Position 0, frame start, count + 1, port in sync       no                  no
   Port disabled, any pulse              Pulse ignored                                          no                  no
   ====================================  =====================================================  ==================  ==========

So a port leaves sync at the fourth wrap in a row that has no pulse, and the
three frames before it run on the timer alone. Every counted sync error
increments the port's sync error counter and sets the port's sync error
interrupt. Leaving sync sets the port's sync loss interrupt. A framer whose
frame has moved by d words, with d not a multiple of the frame, gives one
misplaced pulse and one missed wrap per frame until the loss, and the port
is back in sync at the first pulse after it, at most five frames after the
move.

An out-of-sync port takes the first pulse it sees, wherever its position
stands. While it waits the position keeps running and wrapping, and the
other units ignore it.

4.3 Cutoff and deadline
-----------------------

The cutoff strobe is asserted for one cycle when the port is in sync and
the position equals ``port_cfg_t.cutoff``. The deadline strobe is asserted
in the same way at ``port_cfg_t.deadline``. Both strobes also run in frames
that the timer carries without a pulse.

The cutoff of frame k starts the solve that schedules frame k+1, and the
deadline of frame k publishes the list that governs frame k+1. The frame
being scheduled therefore has the superframe count n = c + 1 (modulo 2^16),
where c is the count in the cutoff cycle, and its grants carry the tag
``n mod 16``. During frame k+1 the burst supervisor checks the arriving
bursts against that list (section 15).

The commit (section 6) keeps the settings in the range
``1 <= cutoff < deadline <= FRAME_WORDS - 1``. The timer itself does not
check them. A setting outside the frame gives no strobe, and equal settings
give both strobes in one cycle. The settings come from the active bank,
which changes only at a frame start, so the strobes of one frame always
use one setting.

4.4 Port disabled or out of sync
--------------------------------

A port whose ``port_cfg_t.enable`` is low is disabled. Its timer holds the
position at 0, is out of sync, ignores pulses without counting them, clears
its miss count and holds its superframe count. When the port is enabled it
is out of sync until its first pulse.

A port that is disabled or out of sync has no frame start, cutoff or
deadline strobe. The other units react as listed below.

.. table:: Effect of a port without frame timing

   ====================  ==========================================================================
   Unit                  Behaviour
   ====================  ==========================================================================
   Solver                Queues no solve. A solve that is queued or running when the port leaves
                         sync is abandoned without write-back (section 8)
   Grant output          Publishes no list, not even a fallback list. A stream that has begun
                         finishes (section 11)
   Burst supervisor      Stops checking in the cycle the port leaves sync and drops start, end,
                         loss and idle-energy events uncounted until the first governed frame
                         (section 15)
   Ingress and monitor   Take reports, hints and usage events as usual. Nothing is frozen, because
                         no cutoff occurs
   Discovery             The discovery schedule and the ranging time-out hold, because they advance
                         on cutoffs and frame starts (section 13)
   ====================  ==========================================================================

The frame that starts when sync is acquired has no governing list. The
first governed frame is the one after it, whose list is published at the
first deadline after the acquisition. A passed commit of a port that is
disabled or out of sync cannot wait for a frame start, so section 6 swaps
that port's banks without one.

4.5 Status outputs
------------------

Each timer drives one ``frame_status_t`` to the other units, and a sync
error pulse (``o_sync_error``) and a sync loss pulse (``o_sync_loss``) to
the register unit. All of them are
registered outputs. Their meaning in each cycle is given in the following
table.

.. table:: Frame timer outputs

   ===============  ======  ==================================================================
   Field            Width   Meaning in the cycle
   ===============  ======  ==================================================================
   ``frame_start``  1       Word 0 of a frame. The position reads 0 and the count is new
   ``cutoff``       1       The position equals the cutoff setting, port in sync
   ``deadline``     1       The position equals the deadline setting, port in sync
   ``in_sync``      1       The port is enabled and in sync
   ``position``     16      Word position, one cycle behind the framer. 0 while disabled
   ``count``        16      Superframe count, changes only in a frame start cycle
   sync error       1       One counted sync error (section 4.2)
   sync loss        1       The port left sync in this cycle
   ===============  ======  ==================================================================

``in_sync`` falls in the cycle in which the frame start would have been
asserted at a loss, and in the cycle after ``enable`` falls. It rises with
the frame start of an acquisition. When sync is lost the sync loss pulse
and the sync error pulse of the fourth missed wrap are asserted in the same
cycle. The strobes are never asserted while ``in_sync`` is low.

4.6 Reset
---------

Reset clears the position, the superframe count and the miss count, and
leaves every port out of sync. The active bank is cleared by the
initialization sweep (section 17), so every port is disabled until its
first commit.

4.7 Host view
-------------

The host can read the following per-port items (section 5).

.. table:: Frame timing items seen by the host

   =====================  ======  ===============================================================
   Item                   Width   Meaning
   =====================  ======  ===============================================================
   In-sync status         1       ``in_sync`` of the port
   Superframe count       16      ``count`` of the port
   Sync error counter     16      Counted sync errors, saturating at 65,535
   Sync error interrupt   1       Set on every counted sync error
   Sync loss interrupt    1       Set when the port leaves sync
   =====================  ======  ===============================================================
