8. Solve
========

The solver (``gdb_solver``) computes the dynamic grants of one port's next
frame. It walks the port's active list once, sizes every grant from the
allocation's demand and tokens, shares the rest of the frame by weighted
max-min, fills what rounding leaves, and sends the grants, grouped by ONU,
to the placer (section 10). Once the list is complete it writes the grants
back to the occupancy, the in-flight grants and the token buckets.

One pipeline serves the four ports, one port after another, and handles one
allocation or work entry per cycle. A solve runs the phases of the
following table.

.. table:: Solve phases

   ============  ===============================  ==================================================
   Phase         Visits                           Result
   ============  ===============================  ==================================================
   Gather        Every walk entry, in walk order  Grants and demands per allocation, walk decisions,
                                                  work entries, histograms, sharing pool
   Level         Histogram buckets                Treatment of each tier, water level L
   Count         Work entries                     Leftover
   Grant         Work entries                     Final grants, grant records to the placer
   Write-back    Work entries                     In-flight grants, poll marks, token debits, rotation
   ============  ===============================  ==================================================

Every quantity in this section is an unsigned integer number of words
unless it is called signed. ``min(a, b)`` and ``max(a, b)`` are taken on
the integer values.

8.1 Solve queue
---------------

The cutoff strobe of port p (section 4.3) puts p into the solve queue. The
queue serves ports in the order of their cutoffs, and cutoffs in the same
cycle in ascending port order. A port is solved only after the previous
solve has ended its write-back or has been dropped, because the ports share
the work RAM. A cutoff of a port whose previous solve has not ended is
ignored.

At the cutoff the solver takes the values of the following table. Nothing
else is latched. The tables of the active bank cannot change until the
port's next frame start (section 6), and the ONU live state is held from
the cutoff (section 5.5), so every read made during the solve returns the
value of the cutoff cycle.

.. table:: Values taken at the cutoff

   =====================  ==================================================================
   Value                  Source
   =====================  ==================================================================
   n                      Superframe count of the frame being scheduled, count + 1 (4.3)
   g                      Frame tag, ``n mod 16``
   Window scan            Free capacity F, window count, split points (section 8.3.1)
   Discovery windows      Serial-number and ranging window open in frame n (section 13)
   =====================  ==================================================================

A solve starts with the walk start pulse (section 8.2), which also opens the
port's build in the placer and the grant output (sections 10 and 11). The
solver keeps the status bits of the following table for every port. Each
is high from the cutoff cycle on.

.. table:: Solve status per port

   ================  ========================================================  ==========================
   Bit               Falls                                                     Used by
   ================  ========================================================  ==========================
   ``busy``          When the write-back has ended or the solve is dropped     Ingress freeze (7.5),
                                                                               unit enable (14.3)
   ``solve_busy``    In the cycle after the placer reports the list complete,  Live-state hold (5.5)
                     or after the abandon
   ``gather_busy``   When the Gather phase has read its last estimate, or      Monitor hold (12.3)
                     when a queued solve is abandoned
   ================  ========================================================  ==========================

A one-cycle ``done`` pulse marks the end of the write-back of a completed
solve (section 14.2).

8.2 Walk
--------

The Gather phase asks the report ingress to walk the port's active list
(section 7). The walk runs from the head ONU to the tail ONU and, within an
ONU, from the head to the tail of its allocation list. Each ONU appears
once, and its allocations are contiguous. The ingress sends one
``walk_entry_t`` per linked allocation, with ``demand`` as section 7.4
gives it and ``poll`` the allocation's poll mark. The solver returns one
``walk_decision_t`` per entry, in the same order. The ingress applies the
decisions during the walk, whatever happens to the solve afterwards, with
the effects of section 7.8.

The walk starts where the previous completed solve of the port told it to
start. That solve reports its rotation after its write-back (section 8.8).
If an allocation was left out for want of a list entry (section 8.3.5),
the first one left out in walk order names the next start: its ONU becomes
the head ONU and that ONU's allocation list is rotated to begin at it.
Otherwise the head advances by one ONU: the next walk starts at the first
ONU after the old head ONU, in walk order, that is still in the ring once
the walk's unlinks are applied, or at the old head ONU when no other ONU
remains. For ring A, B, C with A's only allocation unlinked, the next walk
starts at B. Head and tail move together in both lists. An abandoned solve
reports no rotation, so the next walk starts at the head ONU that the
walk's unlinks left, which is the old head ONU unless the walk removed it
(section 7.9).

8.3 Gather
----------

8.3.1 Free capacity and reserved entries
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The free capacity F of frame n is computed exactly as section 6 gives it
for the commit check, with the windows reserved in frame n and the
discovery windows that section 13 opens in frame n. In the same scan the
solver counts W, the enabled windows of the port (each has a list entry in
every frame, placeholders included), S, the split points of frame n, and
D, the open discovery windows. F is signed. As in section 6.6, S includes
every open discovery window, so an open discovery window is counted once
in S and once in D, as in the slot rule of section 6.7. A ranging window
is open only in a discovery frame whose cutoff took a ranging command
(section 13.3).

Extra-only allocations (section 8.3.5) may take at most

``X = max(0, GRANTS_PER_LIST - W - S - D - A - poll_slots)``

work entries, where A is the number of enabled allocations of the port
whose active SLA entry has a non-zero ``assured_rate``, counted by the
commit (section 6). For example, with W = 40, four runs of reserved
windows, the serial-number window open and no ranging command taken,
A = 120 and ``poll_slots`` = 1, S = 5 and D = 1, so
``X = 256 - 40 - 5 - 1 - 120 - 1 = 89``.

8.3.2 Eligibility and ONU charge
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Eligibility of an ONU in frame n is that of section 14.1. The charge of
ONU o is

``h(o) = overhead(profile(o)) + (mgmt_req(o) ? mgmt_words : 0)``

where ``overhead`` is guard plus preamble plus delimiter of the ONU's
profile, and ``mgmt_req`` is the live flag. An ONU whose request is set
has it served in every list in which the ONU has at least one dynamic
grant. The solver does not clear the request.

8.3.3 Allocation values
~~~~~~~~~~~~~~~~~~~~~~~

For each walk entry the solver reads the allocation's entitlement from the
credit engine (section 9): the active SLA entry and the assured tokens
``at`` and peak tokens ``pt``, refilled to frame n. An entry is skipped, and
gets the decision ``unlink`` and ``clear``, when its SLA entry is disabled
or names another ONU than the one it is walked under. A skipped entry
takes no part in anything below.

Otherwise the values of the following table are formed in this order. The
demand of a reporting allocation is the walk's ``demand``. The demand of a
non-reporting one is its estimate ``floor(E / 16)`` (section 12.5). When
the ONU is not eligible, d and dm are formed as usual and every other value
is 0.

.. table:: Allocation values in Gather

   ======  ============================================================  ==============================
   Value   Formula                                                       Meaning
   ======  ============================================================  ==============================
   d       ``min(demand, 65535)``                                        Demand
   dm      ``min_grant`` when ``0 < d < min_grant``, else d              Demand with the minimum grant
   ta      ``at`` when ``assured_rate > 0``, else 0                      Assured tokens in use
   a       ``min(dm, ta, assured_rate)``                                 Assured grant
   c       ``min(dm, ta) - a``                                           Catch-up demand
   x       ``max(0, min(dm, pt) - min(dm, ta))`` for tier non-assured    Extra demand
           or best-effort, else 0
   w       ``max(weight, 1)``                                            Weight
   pg      ``report_words`` (reporting) or ``probe_words`` (not          Poll grant, when a poll is
           reporting)                                                    served
   ======  ============================================================  ==============================

A poll is served for an entry when its ONU is eligible, its ``poll`` mark
is set, dm is 0, pg is not 0 and fewer than ``poll_slots`` polls have been
served in this solve. Polls are served in walk order. An entry whose poll
is not served keeps its mark.

8.3.4 Walk decisions
~~~~~~~~~~~~~~~~~~~~

The decision of an entry is given by the following table. The first row
that applies decides.

.. table:: Walk decisions

   ================================================  ==========  =========
   Entry                                             ``unlink``  ``clear``
   ================================================  ==========  =========
   SLA entry disabled or names another ONU           1           1
   d = 0 and ``poll`` mark clear                     1           0
   Any other                                         0           0
   ================================================  ==========  =========

Note that an entry of an ineligible ONU with demand stays linked, and so
does a marked entry whose poll was not served.

8.3.5 Work entries and slots
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An entry needs a work entry when a poll is served for it or
``a + c + x > 0``. It is an extra-only entry when it needs one, has
``assured_rate = 0`` and no poll grant. The entries that need one are
taken in walk order as follows:

- an entry that is not extra-only always gets a work entry,
- an extra-only entry gets one while fewer than X extra-only entries have
  one, and is left out otherwise.

A left-out entry keeps its demand, takes no part in the sums below and gets
no grant. The first entry left out names the rotation (section 8.2). The
commit guarantees that the work entries never exceed ``GRANTS_PER_LIST``.
Should a configuration break that guarantee, an entry that finds all
``GRANTS_PER_LIST`` work entries taken is left out as well.

8.3.6 Sums and sharing pool
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An ONU with at least one work entry is charged once. It is a guaranteed
ONU when one of its entries has ``a > 0`` or a poll grant, and a sharing
ONU otherwise. After the last entry of the walk the solver forms the sums
of the following table over the work entries.

.. table:: Gather sums

   ======  =================================================================  ===========================
   Sum     Formula                                                            Meaning
   ======  =================================================================  ===========================
   G       sum of a, plus sum of pg, plus sum of h(o) over guaranteed ONUs    Guaranteed part
   C       sum of h(o) over sharing ONUs                                      Sharing ONU charges
   P       ``F - G - C``, signed                                              Sharing pool
   K       sum of c                                                           Catch-up demand
   Dn, Wn  sums of x and w over non-assured entries with ``x > 0``            Non-assured tier
   Db, Wb  sums of x and w over best-effort entries with ``x > 0``            Best-effort tier
   ======  =================================================================  ===========================

The pool therefore does not depend on the walk order.

8.4 Histogram buckets
---------------------

Each work entry with ``x > 0`` adds x and w to bucket ``b(x, w)`` of its
tier's histogram. Each tier has 47 buckets, 0 to 46, holding the sum of
demand ``Dh[b]`` and the sum of weight ``Wh[b]``. The bucket function uses
the leading-one position and the next bit of x and of w:

- ``px`` is the position of the highest set bit of x (0 to 15), and ``ax``
  is bit ``px - 1`` of x, or 0 when ``px = 0``,
- ``pw`` is the position of the highest set bit of w (0 to 7), and ``aw``
  is bit ``pw - 1`` of w, or 0 when ``pw = 0``,
- ``b(x, w) = 2 * (px - pw) + ax - aw + 15``.

Every entry of bucket b has ``x / w >= B(b)``. The representative value
B(b) is held in the 16.8 format of the level, as the integer
``Bfx(b) = 256 * B(b)`` given in the following table.

.. table:: Bucket representative values

   ================  =============================  ==============================
   Bucket b          ``Bfx(b)``                     First values
   ================  =============================  ==============================
   0                 0
   1, 3              1, 2
   even, 2 to 46     ``2^(b/2)``                    b = 2: 2, 4: 4, 6: 8, 32: 65536
   odd, 5 to 45      ``5 * 2^((b-5)/2)``            b = 5: 5, 7: 10, 9: 20, 29: 20480
   ================  =============================  ==============================

8.5 Level
---------

The Level phase decides how each sharing stage is served, in the order
catch-up, non-assured, best-effort, as given in the following table. A
stage is served whole when its demand fits, and every entry then gets its
full demand of that stage.

.. table:: Sharing stages

   ============================  ======================================================================
   Condition                     Treatment
   ============================  ======================================================================
   ``K <= P``                    Catch-up whole. ``Q1 = P - K``
   ``K > P``                     Catch-up in walk order from ``max(P, 0)`` (section 8.6). Both tiers get
                                 nothing
   ``Dn <= Q1``                  Non-assured whole. ``Q2 = Q1 - Dn``
   ``Dn > Q1``                   Non-assured at level, pool ``Q = Q1``. Best-effort gets nothing
   ``Db <= Q2``                  Best-effort whole
   ``Db > Q2``                   Best-effort at level, pool ``Q = Q2``
   ============================  ======================================================================

At most one tier is served at level, with its pool Q (``0 <= Q``). Its
buckets are scanned from 0 to 46 with

- ``Dbelow(b)``, the sum of ``Dh[j]`` for ``j < b``,
- ``Wfrom(b)``, the sum of ``Wh[j]`` for ``j >= b``,

and bucket b fits when ``256 * Dbelow(b) + Bfx(b) * Wfrom(b) <= 256 * Q``.
Bucket 0 always fits. The chosen bucket b* is the highest that fits, and
the level is

``L = floor(256 * (Q - Dbelow(b*)) / Wfrom(b*))``

an unsigned 24-bit value in 16.8 format. Each entry of the tier then gets

``t = min(x, floor(w * L / 256))``.

The sum of t over the tier never exceeds Q. When no tier is served at level
the scan and the division are skipped.

8.6 Count
---------

The Count phase visits the work entries in walk order and forms each
entry's share s, the words it gets from the sharing pool. The catch-up part
is c when catch-up is whole. Otherwise it is ``min(c, R)``, where R starts
at ``max(P, 0)`` and is reduced by every catch-up part in walk order. The
tier part is x for a tier served whole, t for the tier at level, and 0
otherwise. The share s is the sum of the two parts, and the base grant is

``gb = a + pg + s``

where pg is 0 for an entry without a poll grant. An ONU has a grant when
one of its entries has ``gb > 0``. Every guaranteed ONU has one. A sharing
ONU without a grant hands its charge back, and the leftover is

``R0 = P - (sum of s) + (sum of h(o) over sharing ONUs without a grant)``

which is signed.

8.7 Grant
---------

The Grant phase visits the work entries in walk order again, recomputes gb
as in the Count phase and fills it from the leftover R, which starts at R0.
The room of an entry is ``c + x - s``, or 0 for an entry with a poll grant.
The fill f of an entry is worked out as follows:

- f is 0 when R is 0 or less, or when the room is 0,
- when the entry's ONU has a grant, or has already been charged by the
  fill, ``f = min(R, room)``, and R is reduced by f,
- otherwise, when ``R - h(o) >= max(min_grant, 1)``, R is first reduced by
  ``h(o)``, the ONU counts as charged, and then ``f = min(R, room)`` and R
  is reduced by f,
- otherwise f is 0 and the ONU is passed over for this entry.

The final grant is ``gf = gb + f``. Because the walk already starts at the
rotation, the fill order is the walk order. No further rounding is made,
so a grant limited by tokens, by the level or by the leftover can be
smaller than ``min_grant``.

Every work entry with ``gf > 0`` gives one ``grant_record_t`` to the placer,
in walk order, so the records of one ONU are contiguous. Its fields are
set as given in the following table.

.. table:: Grant record fields

   ==============  ====================================================================
   Field           Value
   ==============  ====================================================================
   ``alloc``       Allocation index
   ``onu``         ONU index
   ``words``       gf
   ``report``      1 when the allocation's SLA entry has ``reporting`` set
   ``mgmt``        1 on the first record of an ONU whose ``mgmt_req`` is set
   ``onu_first``   1 on the first record of an ONU
   ``onu_last``    1 on the last record of an ONU
   ``last``        1 on the last record of the list
   ==============  ====================================================================

A list without a dynamic grant is sent as one record with ``words``,
``onu_first`` and ``onu_last`` at 0 and ``last`` at 1. The placer places
no grant for it.

8.8 Write-back
--------------

When the placer reports the port's list complete, the solver visits the
work entries in walk order once more. For each it sends a ``writeback_t``
to the report ingress and a ``debit_t`` to the credit engine, with the
fields of the following table.

.. table:: Write-back words

   =====================  ==================================================================
   Field                  Value
   =====================  ==================================================================
   ``words``              gf
   ``tag``                g
   ``poll_done``          1 when the ``poll`` mark was set in the walk and ``gf > 0``
   ``assured_words``      0 for a poll grant, else ``min(gf, a + c)``
   ``peak_words``         0 for a poll grant, else gf
   =====================  ==================================================================

The ingress applies each write-back word to the allocation's demand,
in-flight grant and poll mark as section 7.9 gives, and the credit engine
applies each debit as section 9.4 gives. Allocations without a work entry
get no write-back word. After the last word the solver sends the rotation
of section 8.2, and the port's ``busy`` falls.

8.9 Abandon
-----------

The grant output abandons a port's solve at the deadline when the list is
not complete (section 11), and the frame timer does so when the port leaves
sync (section 4.4). A solve is abandoned only before the placer has
reported its list complete. After that the abandon is ignored and the
write-back runs to its end. When the list completes in the cycle of the
deadline, the list is complete and is published.

An abandoned solve writes nothing back: no write-back word, no debit and no
rotation. The action depends on where the solve stands, as given in the
following table.

.. table:: Abandon

   ===========================  ==========================================================================
   State                        Action
   ===========================  ==========================================================================
   Queued                       Removed from the queue
   Gather                       The walk runs to its end and every decision is sent, then the solve is
                                dropped
   Level, Count, Grant          Dropped at once. Records not yet accepted by the placer are discarded
   Waiting for the list         Dropped at once
   ===========================  ==========================================================================

``solve_busy`` falls in the cycle after the abandon, and ``busy`` falls when
the solve is dropped.

8.10 Unit interfaces
--------------------

The solver meets the other units through the handshakes of the following
table. A valid and ready pair transfers as in section 3.2. A fixed latency
means the answer is on the input exactly that many cycles after the
request, without a handshake.

.. table:: Solver handshakes

   ======================  ===================  ==================================================================
   Interface               Peer                 Protocol
   ======================  ===================  ==================================================================
   Walk start              Report ingress       One-cycle pulse with the port. Sent only while no walk is running
   Walk entries            Report ingress       Valid only, at most one per cycle, gaps allowed. The solver never
                                                stalls the walk. The final entry has ``last`` set. A port without
                                                linked allocations answers with one walk-empty pulse instead
   Walk decisions          Report ingress       Valid only, one per entry, exactly 5 cycles after the entry
   Write-back words        Report ingress       Valid and ready, in walk order
   Rotation                Report ingress       Valid and ready, once after the last write-back word: left-out
                                                flag, ONU and allocation of the new start
   Entitlement             Credit engine        Request with port and allocation, answer after 3 cycles
   Debits                  Credit engine        Valid and ready, in walk order
   Estimate                Traffic monitor      Request with port and allocation, answer E (section 12.2) after
                                                1 cycle
   ONU entry and live      Register unit        Request with port and ONU, answer after 1 cycle
   Window entry            Register unit        One read port per port, index in, entry after 1 cycle
   Discovery windows       Discovery unit       Serial-number and ranging open flags per port, valid from the
                                                cycle after the cutoff until the deadline
   Unit enable             Power coordinator    Enable in, activity out (section 14.3)
   Grant records           Placer               Valid and ready with the port. Ends with ``last``
   List complete           Placer               One-cycle pulse with the port
   Abandon                 Grant output         One-cycle pulse per port
   ======================  ===================  ==================================================================

8.11 Cycle budget
-----------------

A solve of a port with E walk entries and N work entries takes about
``E + N + N + N`` cycles for the four passes, plus about 90 cycles for the
Level phase when a tier is served at level, plus the placer's tail before
the write-back. The first solve after a cutoff also waits about 70 cycles
for the window scan. With four coincident cutoffs and 512 walk entries and
256 work entries per port, the last list is complete about 5,400 cycles
after the cutoffs when the placer completes each list at once, within the
16,000 cycles of the requirements.

8.12 Worked examples
--------------------

The examples use ``min_grant = 4``, ``mgmt_words = 3``,
``report_words = 2``, ``probe_words = 6``, ``poll_slots = 1``, X large, all
ONUs eligible and all allocations reporting.

Example 1, best-effort at level. The ONUs and entries are given in walk
order in the following table, with their Gather values.

.. table:: Example 1 entries

   =====  =====  =====  =====  =====  ====  ======  ====  ====  ===  ===  =====  ===
   ONU    h      Alloc  d      rate   at    pt      Tier  w     pg   a    c      x
   =====  =====  =====  =====  =====  ====  ======  ====  ====  ===  ===  =====  ===
   3      10     20     500    100    150   600     NA    2     0    100  50     350
   3      10     21     900    0      0     2000    BE    1     0    0    0      900
   7      23     40     300    0      0     2000    NA    4     0    0    0      300
   7      23     41     0      0      0     2000    BE    1     2    0    0      0
   9      10     60     2      0      0     2000    BE    3     0    0    0      4
   9      10     61     700    0      0     2000    BE    2     0    0    0      700
   =====  =====  =====  =====  =====  ====  ======  ====  ====  ===  ===  =====  ===

ONU 7 has ``mgmt_req`` set and a profile overhead of 20, so h = 23.
Entry 41 has its poll mark set and gets the poll grant. Entry 60 has
d = 2, raised to dm = 4. ONUs 3 and 7 are guaranteed and ONU 9 is a
sharing ONU, so ``G = 100 + 2 + 10 + 23 = 135`` and ``C = 10``.
With F = 1201 the pool is P = 1056. Catch-up is whole (K = 50, Q1 = 1006),
non-assured is whole (Dn = 650, Q2 = 356) and best-effort is at level with
Q = 356 and Db = 1604.

The best-effort entries fall into buckets ``b(900, 1) = 34``,
``b(4, 3) = 16`` and ``b(700, 2) = 31``. Bucket 29 fits
(``256 * 4 + 20480 * 3 = 62464 <= 91136``) and bucket 30 does not
(``1024 + 32768 * 3 = 99328``), so b* = 29 with ``Dbelow = 4`` and
``Wfrom = 3``. The level is ``L = floor(256 * 352 / 3) = 30037``, and the
tier shares are 117, 4 and 234 (sum 355). The leftover is R0 = 1, and the
fill gives it to entry 21, the first with room. The final grants in walk
order are 500, 118, 300, 2, 4 and 234. The records of ONU 7 carry ``mgmt``
on entry 40.

Example 2, catch-up in walk order. Three ONUs with h = 10, 13 and 10 have
one entry each: entry 1 (a = 50, c = 150, x = 200, non-assured), entry 2
(x = 100, non-assured, ONU with ``mgmt_req``) and entry 3 (a = 60, c = 0,
x = 0). Then G = 130, C = 13, and with F = 280 the pool is P = 137 < K =
150. Entry 1 gets the catch-up part 137, and both tiers get nothing. The
sharing ONU of entry 2 has no grant and hands back 13, so R0 = 13, and the
fill gives the 13 words to entry 1 (room 213). The final grants are 200, 0
and 60, and the list has two records.

Example 3, fill with an ONU charge. The Count phase ends with R0 = 25.
In walk order, entry 50 of a granted ONU has room 8, entry 60 of ONU 6
without a grant (h = 13) has room 30, and entry 80 of ONU 8 without a grant
(h = 6) has room 50. Entry 50 gets f = 8 (R = 17). ONU 6 is charged, since
``17 - 13 = 4 >= 4``, and entry 60 gets f = 4 (R = 0). Entry 80 gets
nothing. With R0 = 20 instead, entry 50 gets 8 (R = 12), ONU 6 is passed
over because ``12 - 13 < 4``, and ONU 8 is charged and entry 80 gets
f = 6.

8.13 Assured service
--------------------

An allocation with a non-zero ``assured_rate`` is backlogged in frame n
when, at the cutoff that schedules frame n, it is enabled, its ONU is
eligible in frame n, it is walked with a demand d (section 8.3.3) of at
least ``assured_rate``, and its
refilled assured tokens are at least ``assured_rate``. A backlogged
allocation receives its assured grant ``a = assured_rate`` in frame n,
because the commit guarantees that the guaranteed load fits the free
capacity of every frame (section 6.6). Over any 8 frames in which it is
backlogged and the port's list is published complete, it therefore
receives at least ``8 * assured_rate`` words. Note that the commit does
not check ``assured_depth >= assured_rate``, and an allocation whose depth
is below its rate is never backlogged.
