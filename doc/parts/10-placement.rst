10. Placement
=============

The timeline placer (``gdb_placer``) turns the grant records of one solve
into the grant list of the scheduled frame. It lays the port's reserved
windows and the ONU bursts on the receive timeline of that frame, gives
each grant its transmit start, and writes the entries into the list buffer
that the grant output has open for the port (section 11). One solve is
placed at a time, in the order in which the solver serves the ports.

10.1 Receive timeline
---------------------

The receive timeline of a scheduled frame is the word positions 0 to
``FRAME_WORDS - 1`` at which upstream words reach the OLT. All placement
rules work on this timeline. A grant whose first payload word is received
at position r carries the transmit start

``start = r + eqd_max - eqd[o]``

where ``eqd_max`` is the port's setting and ``eqd[o]`` the live
equalization delay of the grant's ONU. Because a delay cannot exceed
``eqd_max`` (section 5.5), the start lies in 0 to
``FRAME_WORDS - 1 + eqd_max`` and fits the 18-bit field. Any receive
position can be used. A change of ``eqd[o]`` moves the starts of the ONU's
grants but not their receive positions, so it cannot push a burst into a
window.

Let n be the superframe count of the scheduled frame (section 4.3). The
placer takes n, the port settings, the profiles, the discovery state of
section 13 and the latched hints of section 7 at the start of the solve and
uses them throughout. The live state cannot change during a solve
(section 5.5).

10.2 Burst layout
-----------------

A burst of ONU o is received as one contiguous run of words. It starts with
the overhead of o's profile, ``h = guard + preamble + delimiter``. When the
burst carries the ONU's management slot, ``mgmt_words`` follow the
overhead. The payload of the burst's grants follows, back to back in list
order, each grant taking its size. The first payload word of a grant is its
receive position r.

A grant's size covers all that the allocation sends in it. When the report
flag is set, the allocation's report is sent in the last ``report_words``
words of the grant, and those words are part of the size, so the placer
adds nothing for the report flag. The management words are not part of a
grant. They are counted once per ONU and frame, in the ONU's first burst
only, and the ``mgmt`` flag is set on the first grant of that burst. The
burst of a window (section 10.4) carries no management slot.

A burst with grants of sizes w1 to wk therefore occupies
``h + m + w1 + ... + wk`` words, where m is ``mgmt_words`` for the ONU's
first burst when it carries the slot and 0 otherwise. The first word of the
burst is received at ``rx_position - m - h`` of its first entry.

10.3 Reserved items
-------------------

The reserved items of the scheduled frame are the windows that are
reserved in it and the discovery windows that are open in it. No burst may
overlap a reserved item.

A window table entry with ``enable`` set is reserved in frame n when
``n mod 2^period_log2 == phase``. This holds for fixed and
latency-critical windows alike, and a window is reserved whether or not it
is granted. A window whose phase does not match is free space in that
frame, and dynamic bursts may be placed over it.

In a discovery frame (section 13.1) the serial-number window occupies
``serial_start`` to ``serial_start + serial_size - 1``. When a ranging
command was taken, the ranging window occupies ``ranging_start`` to
``ranging_start + ranging_size - 1``. In other frames both are free space.
The commit keeps windows and discovery windows apart and inside the frame
(section 6).

The window walk takes the enabled window table entries in index order,
which is ascending start, and merges the open discovery windows into it by
start. A discovery window is taken before a window with a larger start,
and the serial-number window before the ranging window when it starts
first. This walk order is the order of the window and discovery entries in
the list.

10.4 Window entries
-------------------

Each enabled window gives one list entry in each frame. The ONU o of a
window is the ``onu`` field of its window table entry, and h is the
overhead of o's profile. The entry is evaluated as given in the following
table.

.. table:: Window entry evaluation

   ===============  =====================================================================
   Item             Value
   ===============  =====================================================================
   Size, fixed      ``size - h`` of the window entry
   Size, latency    ``min(hint, size - h)``, where hint is the latched hint of the
   critical         window's allocation for frame n (section 7), 0 when there is none
   Receive          ``start + h`` of the window entry
   position
   Start            Section 10.1 with the live ``eqd[o]``
   Granted          The window is reserved in frame n, o is eligible in frame n
                    (section 14.1) and the size is not 0
   ===============  =====================================================================

A fixed window, circuit emulation included, is granted the whole window
less the overhead. The commit checks that this is at least the allocation's
fixed or circuit-emulation size (section 6). A window that is not granted
gives a placeholder entry, with ``placeholder`` set and all other fields
evaluated as in the table, so that a fallback can grant it later
(section 11.4). Placeholders are not streamed and are not bursts for the
supervisor.

10.5 Placing the ONU bursts
---------------------------

The solver delivers its grant records in walk order, grouped by ONU
(section 8). A group is the records from one with ``onu_first`` set up to
the next such record. The placer keeps a cursor c, the first free receive
position, which starts at 0, and the next reserved item R, which starts at
``R.start`` and ends before ``R.end = R.start + R.size``. When no reserved
item is left, ``R.start`` is ``FRAME_WORDS``.

A record of s words (s greater than 0) is placed as follows. If an open
burst of its ONU precedes it, the header length d is 0. Otherwise the
record opens a burst and d is ``h + m``, with m as in section 10.2. Let
``r = c + d`` and ``a = R.start - r``.

- Fit: if ``r + s <= R.start``, the record is written as one entry at
  receive position r, and c becomes ``r + s``.
- Cut: otherwise, if ``a >= min_grant``, the first a words are written as
  one entry at r, which closes the burst. The rest is carried past R with
  ``s = max(s - a, min_grant)``.
- Move: otherwise nothing is written, the open burst is closed, and the
  whole record is carried past R. When the record was to open the ONU's
  first burst, its management slot is carried with it.

Carrying a record past R writes R's entry, sets c to ``R.end`` and takes
the next reserved item. The carried record is then placed again by the same
rules in a new burst with its own overhead, so it can be cut or moved again
at the next item. A record that is cut keeps its report flag on its last
piece only, and its management flag on its first piece only. The pieces of
one record share its allocation, and each piece has its own receive
position and start.

A record of 0 words is not placed. The solver sends one only to end a
solve that has no grant, with ``last`` set. After the record with ``last``
set has been placed, the remaining reserved and placeholder items are
written in walk order and the list is complete.

When no reserved item is left and ``r + s > FRAME_WORDS``, the record
cannot be placed (section 10.9).

10.6 Loss at a split point
--------------------------

A split point is a run of reserved items with no free word between them.
The words lost at one split point are at most

``h_max + mgmt_words + min_grant - 1``

where ``h_max`` is the largest overhead of the port's profiles. A cut
costs one overhead and the raise of the last piece, at most
``h_max + min_grant - 1``. A move within a burst leaves fewer than
``min_grant`` idle words and costs one overhead. A move of a burst before
it opens leaves fewer than ``h + m + min_grant`` idle words and costs no
extra overhead. The free capacity of sections 6.6 and 8 must reserve this
loss for each split point, so that the groups placed by the rules above end
inside the frame.

10.7 List order and marks
-------------------------

Entries are written at indices 0, 1, 2 and onward, in the order in which
the rules above produce them. Reserved items are written when the cursor is
carried past them or at the end of the list. A window that is not reserved
in the frame is written as soon as all items before it in walk order have
been written, so it follows the entry of the reserved item before it, or
opens the list. All other entries are therefore in ascending receive
position, and the entries of one burst are consecutive.

An entry's ``first_of_burst`` is set when it is a window, serial-number or
ranging entry, or when it opens a burst. Its ``last_of_burst`` equals the
``first_of_burst`` of the next entry in the list, and is set on the final
entry. Window, placeholder and discovery entries thus have both marks set.

10.8 Entry fields
-----------------

The fields of each kind of entry are given in the following table. The
``frame_tag`` of each entry is ``n mod 16``, and ``fallback`` is 0 in the
entries the placer writes.

.. table:: List entry fields written by the placer

   ================  ===================  =====================  ====================  ====================
   Field             Dynamic              Window                 Serial-number         Ranging
   ================  ===================  =====================  ====================  ====================
   ``kind``          0                    1                      2                     3
   ``alloc``         Record               Window entry           0                     0
   ``onu``           Record               Window entry           0                     Ranging ONU
   ``size``          Piece size           Section 10.4           ``serial_size``       ``ranging_size``
   ``rx_position``   r                    ``start + h``          ``serial_start``      ``ranging_start``
   ``start``         ``r + eqd_max -      ``rx_position +        ``serial_start +      ``ranging_start +
                     eqd[o]``             eqd_max - eqd[o]``     eqd_max``             eqd_max``
   ``profile``       ONU entry            ONU entry              0                     ONU entry
   ``report``        Section 10.5         0                      0                     0
   ``mgmt``          Section 10.2         0                      0                     0
   ``placeholder``   0                    Not granted            0                     0
   ``window``        0                    Window index           0                     0
   ``period_log2``   0                    Window entry           0                     0
   ``phase``         0                    Window entry           0                     0
   ================  ===================  =====================  ====================  ====================

10.9 Faults
-----------

The commit and the solver reserve the losses of section 10.6 and one entry
for each window, split point, discovery grant and record (section 6), so
the two faults below cannot occur in a valid configuration. Each is
checked by an assertion in simulation and handled in the hardware as
follows.

- Truncation: a record cannot be placed before the end of the frame. It is
  not written, and the later records of the solve are dropped as well. The
  remaining reserved and placeholder items are still written.
- Overflow: an entry would be written at index ``GRANTS_PER_LIST`` or
  above. It is dropped, and so are the later entries of the solve.

In both cases the list is still completed with the entries written, and
the placer fault event of the port (section 5, event 15) is pulsed once
per solve, in the cycle after its first fault.

10.10 Abandon
-------------

When the grant output abandons a port's solve (section 11.3), the placer
stops placing it at once, writes nothing more for it and does not complete
its list. Records of the abandoned solve that are still offered are taken
and dropped.
