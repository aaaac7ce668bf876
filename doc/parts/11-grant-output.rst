11. Grant output
================

The grant output (``gdb_grant_output``) holds two list buffers per port of
``GRANTS_PER_LIST`` entries each. The placer builds a port's next list in
one buffer while the other keeps the port's last good list. At the port's
deadline the grant output publishes the new list, or a fallback list made
from the last good one, and streams it to the port's framer.

11.1 List buffers
-----------------

A list is good when its build was complete at the deadline. The last good
list of a port is the good list published most recently. The free buffer is
the buffer that does not hold the last good list, and after reset, when
there is no good list, it is buffer 0.

A build of port p opens when the solver starts p's solve, and the placer
then writes into p's free buffer. A solve start in the deadline cycle, or
while the port is out of sync, opens no build. The build is closed by its
completion, by the port's deadline or by an abandon. Entry writes and the
completion of port p are taken only while p's build is open and are
ignored otherwise, so a late build cannot reach the last good list.

A build is complete when the placer reports its list complete, with its
number of entries, no later than the deadline cycle. A completion in the
deadline cycle counts.

11.2 Publish and stream
-----------------------

At the deadline of frame k of port p, the grant output publishes the list
that governs frame k+1, with superframe count ``n = c + 1`` where c is the
count in the deadline cycle. When the build is complete, its buffer holds
the new last good list, which is published as it was built. Otherwise the
list is a fallback (section 11.3).

A published list is streamed on ``o_grant_data[p]`` in index order, one
entry per cycle under valid and ready. Placeholders are not streamed, and
a fallback streams only the entries that section 11.4 grants.
``o_grant_last[p]`` is high with the final streamed entry, and
``o_grant_fallback[p]`` equals the ``fallback`` bit of the entry, which is
set in all entries of a fallback list. A list with no entry to stream gives
no transfer at all.

While ``o_grant_valid[p]`` is high and ``i_grant_ready[p]`` is low, the
data, last and fallback outputs hold their values. Each list entry takes
one cycle of the stream, streamed or not, so with ready held high a list of
e entries has been offered within ``e + 8`` cycles after the deadline. A
cycle in which the burst supervisor reads the buffer being streamed
(section 11.5) adds one cycle.

11.3 Missed deadline
--------------------

When the build of port p is not complete at the deadline, the grant output
pulses the port's abandon to the solver and the placer in the deadline
cycle, closes the build and pulses the fallback published event of the
port (section 5, event 14). The event is pulsed at every such deadline,
whether or not a fallback list can be published. The solver and the placer
drop the solve at once, and nothing of it is written back (section 8).

The fallback list is the last good list, stripped to its window entries
and evaluated again for frame n as given in section 11.4. The last good
list itself is never changed, so a fallback can follow any number of
missed deadlines in a row, each evaluated for its own frame. Without a
last good list, which is the case until the first good list after reset,
a missed deadline publishes nothing.

The fallback keeps the windows, sizes, receive positions and profiles of
the last good list even when a commit has changed the tables since, so the
windows of one fallback list never overlap. A window that a commit has
added since the last good list is not granted until the next good list.

11.4 Fallback evaluation
------------------------

Each entry of the last good list is read in index order while the fallback
streams. The entry is streamed when all of the following hold:

- its ``kind`` is 1 (window),
- ``n mod 2^period_log2 == phase`` with the entry's own fields,
- its ONU is eligible in frame n (section 14.1), with the ONU entry and the
  live state as they stand when the entry is read,
- its ``size`` is not 0.

The streamed word is the entry's grant with the changes listed in the
following table. Every other field, the latency-critical size included,
is that of the last good list.

.. table:: Fields changed by the fallback

   ===============  ===========================================================
   Field            Value
   ===============  ===========================================================
   ``start``        ``rx_position + eqd_max - eqd[o]``, with the live
                    ``eqd[o]`` and the active ``eqd_max`` when the entry is read
   ``frame_tag``    ``n mod 16``
   ``fallback``     1
   ===============  ===========================================================

11.5 Governing list
-------------------

A published list governs the frame that starts at the next frame start of
the port. A frame for which nothing was published has no governing list,
and neither has the frame in which the port acquires sync (section 15.4),
so a list published before the port lost sync governs no frame.
A list stays unchanged from its publication until the first build of the
port that opens after the end of the frame it governs, so the burst
supervisor can finish that frame after it ends (section 15.4).

The burst supervisor reads the list of the current frame or of the
previous frame by index, one entry per cycle, with the read data valid in
the next cycle. An entry of a frame governed by a fallback list reads with
``fallback`` set, and with ``placeholder`` set unless it was streamed. Its
other fields read as stored in the last good list. A supervisor read of a
buffer is served first. A placer write or a stream read of the same buffer
in that cycle waits one cycle.

11.6 Late streams
-----------------

A framer may hold ready low for any time. A stream that has not ended at
the next frame start goes on to its end, and its list governs that frame
as usual. When the next deadline publishes while the previous stream of
the port is still running, the new list is streamed after the final entry
of the old one.

When a build opens on a buffer that is still being streamed, the stream
stops without ``o_grant_last``, and at most eight entries fetched before
the build opened are still delivered. A stream waiting to start on that
buffer is dropped. This takes a framer that holds a list for more than a
frame.

11.7 Port without frame timing and reset
----------------------------------------

A port that is disabled or out of sync has no deadline and publishes
nothing (section 4.4). A stream that has begun finishes. When the port
leaves sync while its build is open, the build is closed and the abandon is
pulsed in that cycle. The last good list is kept for a later fallback.

After reset no port has a last good list, a build, a governing list or a
stream, and all ``o_grant_valid`` outputs are low. The first list
published after reset is the first good list, because a missed deadline
before it publishes nothing.
