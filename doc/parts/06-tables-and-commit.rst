6. Tables and commit
====================

Each port has an active and a shadow bank of its configuration: the port
settings, four burst profiles, the ONU table, the window table and the SLA
table. The datapath reads only the active bank and the host writes only the
shadow bank. A commit checks the port's shadow bank as a whole and, if it
passes, makes it active at the port's next frame start. Each table bank is
its own RAM instance, split into 32-bit columns, so host writes, the
commit and datapath reads never contend for one RAM. The ONU table has
three copies in each bank and the window table two, which serve the read
ports of section 6.9. A write goes to every copy. The settings and
profiles of both banks are held in flops.

6.1 Table entries
-----------------

Sizes and positions are in words. The SLA entry of an allocation has five
words, given in the following table. Word w is written at the address of
section 5.2.

.. table:: SLA entry

   =====  ======  =====================  ================================================================
   Word   Bits    Field                  Meaning
   =====  ======  =====================  ================================================================
   0      7:0     ``ce_circuits``        E1 circuits carried, 0 for none (section 6.2)
   0      15:8    ``ce_overhead``        Encapsulation overhead in bytes per packet
   0      22:16   ``onu``                ONU that owns the allocation
   0      29:28   ``tier``               Sharing tier: 0 none, 1 non-assured, 2 best-effort
   0      30      ``reporting``          The allocation sends occupancy reports
   0      31      ``enable``             The allocation exists
   1      19:0    ``assured_depth``      Assured bucket depth
   2      15:0    ``assured_rate``       Assured rate per frame, 0 for none
   2      31:16   ``peak_rate``          Peak rate per frame
   3      19:0    ``peak_depth``         Peak bucket depth
   3      31:24   ``weight``             Sharing weight, 1 to 255 when ``tier`` is not 0
   4      15:0    ``fixed_words``        Payload of a fixed window, or the payload that a
                                         latency-critical window must hold
   =====  ======  =====================  ================================================================

Bits 31:16 of word 4 hold the circuit-emulation size that the commit
computes (section 6.2). They read as 0 from the host, and the datapath sees
them in the ``ce_words`` field of ``sla_entry_t``. The walk writes them for
every allocation that owns an enabled window, as 0 unless the window is
fixed and ``ce_circuits`` is above 0. For an allocation without a window
they are undefined. The shadow bank holds the value of the last walk even
when that walk rejected the commit, which changes nothing the host can
read.

The ONU entry, the profile entry and the two words of a window entry are
given in the following table.

.. table:: ONU, profile and window entries

   ===============  ======  =================  ==========================================================
   Entry            Bits    Field              Meaning
   ===============  ======  =================  ==========================================================
   ONU              1:0     ``profile``        Burst profile of the ONU
   ONU              15:8    ``wake_phase``     Wake window phase (section 14.1)
   ONU              19:16   ``wake_log2``      Wake window period, log2 of frames, 0 to 8
   ONU              31      ``enable``         The ONU exists
   Profile          7:0     ``guard``          Guard time in words
   Profile          15:8    ``preamble``       Preamble in words
   Profile          23:16   ``delimiter``      Delimiter in words
   Window word 0    15:0    ``start``          First receive position, overhead included
   Window word 0    31:16   ``size``           Receive words, the owning ONU's overhead included
   Window word 1    8:0     ``alloc``          Allocation granted in the window
   Window word 1    15:9    ``onu``            ONU of that allocation
   Window word 1    22:16   ``phase``          Frame phase, below ``2^period_log2``
   Window word 1    26:24   ``period_log2``    Period, log2 of frames, 0 to 7
   Window word 1    30      ``kind``           0 fixed, 1 latency-critical
   Window word 1    31      ``enable``         The window exists
   ===============  ======  =================  ==========================================================

The overhead of an ONU is ``guard + preamble + delimiter`` of its profile.
A profile whose overhead is 0 is missing. ``H_max`` is the largest overhead
of the port's four profiles.

The port settings are the fields of ``port_cfg_t``. Their register
positions are given in section 5.4 and their ranges in section 6.5. The
settings used by the commit itself are listed in the following table.

.. table:: Settings used by the commit

   =======================  ======  ==============================================================
   Field                    Bits    Use
   =======================  ======  ==============================================================
   ``enable``               1       A commit with ``enable`` clear runs no check (section 6.4)
   ``cutoff``               16      Report cutoff position (section 4.3)
   ``deadline``             16      List deadline position (section 4.3)
   ``eqd_max``              17      Receive offset and the limit of every live delay
   ``min_grant``            16      Smallest grant piece
   ``report_words``         8       Poll size of a reporting allocation
   ``mgmt_words``           8       Management words of an ONU burst
   ``poll_slots``           8       Polls served in one frame at most
   ``probe_words``          16      Poll size of a non-reporting allocation
   ``discovery_period``     8       Frames between discovery frames, 0 for no discovery
   ``serial_offset``        16      Preferred start of the serial-number window
   ``serial_size``          16      Size of the serial-number window
   ``ranging_offset``       16      Preferred start of the ranging window
   ``ranging_size``         16      Size of the ranging window
   =======================  ======  ==============================================================

6.2 Circuit-emulation size
--------------------------

An allocation with ``ce_circuits`` n above 0 carries n emulated E1 circuits
as backhaul pseudowires. An E1 circuit carries one frame of 256 bits every
125 us ("Frame Structure Specification at 2048 kbit/s", section 4.0). A
window granted every P frames, with ``P = 2^period_log2``, therefore
carries 32 * P bytes per circuit, plus ``ce_overhead`` H bytes of
encapsulation per packet. The commit sizes the allocation's fixed grant as

``ce_words = n * ceil((32 * P + H) / 4) = n * (8 * P + ceil(H / 4))``

with P taken from the allocation's window. The value is held in the SLA
entry (section 6.1), so the datapath never multiplies. A value above
65,535 fails check 18, because no window can hold it.

6.3 Discovery window placement
------------------------------

When ``discovery_period`` is not 0, the commit places the two discovery
windows of the port in gaps of the window list, so they never overlap a
fixed or latency-critical window. The serial-number window is placed first,
at the smallest position p at or after ``serial_offset`` for which
positions p to ``p + serial_size - 1`` overlap no enabled window. This is
the first gap at or after the preferred offset that holds the window. The
ranging window is then placed the same way from ``ranging_offset``, with
the placed serial-number window counted as one more window. A window that
would end past ``FRAME_WORDS`` fails check 19. The results are the
``serial_start`` and ``ranging_start`` settings, which become active with
the rest of the bank. With ``discovery_period`` 0 both are 0.

Every enabled window counts, whatever its period and phase, so the
discovery windows keep their place in every frame.

6.4 Commit sequence
-------------------

A commit of port p runs the following steps. ``COMMIT_STATUS`` (section
5.4) shows the state and the step.

1. The host writes 1 to ``COMMIT`` bit 0. The status reads busy and
   queued from the next cycle.
2. The walk runs over p's shadow bank and makes the checks of section 6.5
   in the order of that table. One walk runs at a time. Queued ports are
   served in port order, lowest first, when the walk of another port ends.
3. At the first failing check the walk stops, and the status reads
   rejected with the check's error code and its entry. Both banks are left
   as they were.
4. If every check passes, the status reads swap wait. The banks swap in
   the first cycle in which ``i_solve_busy`` of p is low and either the
   frame start strobe of p is high or p is not in sync (section 4.4).
5. From the cycle after that swap cycle the shadow bank is the active bank.
   ``o_bank_swap`` of p is high for that one cycle, and ``o_port_cfg``,
   ``o_profiles``, ``o_assured_allocs`` and every table read port of p
   give the new bank.
6. The status reads copy. The unit copies the new active tables into the
   new shadow bank and sends the configuration copy words of section 6.8.
7. When the copy ends, the status reads done.

A commit whose shadow ``enable`` is 0 runs no check, passes and places no
discovery window. A commit of a port that is disabled or out of sync swaps
as soon as its walk passes.

The walk reads the 128 ONU entries, the 512 SLA entries and the 64 windows once each, then the
window list three times for the placement and once for each frame phase of
check 20. It ends within 10,000 cycles of its start. The copy reads the
active SLA table in cycles in which the SLA read port does not read the
port, the ONU table in cycles in which the solver's ONU read does not, and
the window table in cycles in which the placer's window read does not
(section 6.9). Copies of different ports run one at a time (section 6.8), and
the timing of a copy is given there. The settings, the profiles, the
per-allocation enable and assured bits and the count A of section 6.7 are
moved in the swap cycle.

Requests that meet the commit are handled as given in the following table.

.. table:: Requests that meet a commit

   ==================================  ==================================================================
   Request                             Outcome
   ==================================  ==================================================================
   Commit request of p, p busy         Refused with PSLVERR and counted as a refused write (section 5.1)
   Shadow write of p, p busy           Refused with PSLVERR and counted, from the request cycle until
                                       the copy ends, so nothing unchecked can reach the active bank
   Shadow read of p                    Served, except during the walk and copy of p, when it waits
   Commit request of q while p walks   Queued. Its walk follows when p's walk ends
   Solve of p at the frame start       The swap waits for the next frame start with no solve running
   Datapath read in the swap cycle     Returns the old bank. Reads from the next cycle return the new one
   Wake sweep read of p                Served in its cycle from the active bank, like a datapath read
   Swaps of several ports in a cycle   The copies run one after another, in turn (section 6.8)
   Live delay write while p busy       Checked against the smaller of the active and the shadow
                                       ``eqd_max`` (section 5.5)
   Reset during a commit               The commit is lost and the banks are swept (section 17)
   ==================================  ==================================================================

Because the walk runs over the shadow bank only, a commit during a solve
has no effect on that solve. The solve that follows the swap is the first
to use the new bank.

The walk, the swap wait and the copy keep ``o_commit_active`` high, which
holds both table groups awake (section 5.8). A commit that waits in the
queue accesses no table and does not raise it.

6.5 Commit checks
-----------------

The walk makes the checks of the following table, in the order of its
rows. Settings checks give entry 0. ONU, SLA and window checks are made
entry by entry, in index order, for enabled entries only, and give the
index. Where several checks fail on one entry the first row wins. The
discovery check gives entry 0 for the serial-number window and 1 for the
ranging window. The capacity checks give the frame phase.

.. table:: Commit checks and error codes

   ====  ==================  ==============================================================================
   Code  Check               Fails when
   ====  ==================  ==============================================================================
   1     Cutoff              ``cutoff`` is 0, or ``deadline < cutoff + 6,000``
   2     Deadline            ``deadline > FRAME_WORDS - GRANTS_PER_LIST`` (38,624)
   3     Poll periods        ``assured_poll_log2 > poll_log2``
   4     Minimum grant       ``min_grant`` is 0
   5     Discovery sizes     ``discovery_period`` is not 0 and ``serial_size`` or ``ranging_size`` is 0
   6     Live delay          A ranged ONU of the port, enabled or not, has a live ``eqd`` above ``eqd_max``
   7     ONU profile         The ONU's profile is ``PROFILES_PER_PORT`` or above, or missing
   8     ONU wake            ``wake_log2 > 8``, or ``wake_phase >= 2^wake_log2``
   9     Allocation ONU      The allocation's ``onu`` is ``ONUS_PER_PORT`` or above, or its ONU is disabled
   10    Allocation tier     ``tier`` is 3, or ``tier`` is not 0 and ``weight`` is 0
   11    Window allocation   The window's ``alloc`` is ``ALLOCS_PER_PORT`` or above, or disabled
   12    Window ONU          The window's ``onu`` is not the ``onu`` of its allocation
   13    Window shared       An earlier enabled window names the same allocation
   14    Window phase        ``phase >= 2^period_log2``
   15    Window order        ``start`` is below the previous enabled window's ``start``
   16    Window overlap      ``start`` is below the previous enabled window's ``start + size``
   17    Window frame        ``start + size > FRAME_WORDS``
   18    Window size         ``size`` is below the ONU's overhead plus the payload
   19    Discovery place     A discovery window finds no gap before the frame end (section 6.3)
   20    Guarantee           ``G > F(n)`` for frame phase n (section 6.6)
   21    Slots               ``E(n) > GRANTS_PER_LIST`` for frame phase n (section 6.7)
   ====  ==================  ==============================================================================

The payload of check 18 is ``ce_words`` for a fixed window whose
allocation has ``ce_circuits`` above 0, and ``fixed_words`` otherwise. A
window's ``onu`` field names the ONU of its allocation (check 12), which
check 9 has already found enabled with an existing profile, so the
datapath takes the overhead from it without an SLA read.

The cutoff rule leaves 6,000 cycles between the cutoff and the deadline,
the solve budget of four queued solves (section 8). The deadline rule
leaves at least 256 cycles after the deadline, so a full list streams
before the frame ends when the framer takes one entry per cycle. Together
they give ``1 <= cutoff < deadline <= FRAME_WORDS - 1``, as section 4.3
requires.

``eqd_max`` has no range check of its own. A start field of 18 bits holds
``r + eqd_max - eqd`` for every receive position r below ``FRAME_WORDS``
and every 17-bit ``eqd_max``. Check 6 keeps every live delay within it.

6.6 Free capacity and guarantees
--------------------------------

The free capacity of frame n of a port is

``F(n) = FRAME_WORDS - R(n) - D(n) - S(n) * (H_max + mgmt_words + min_grant - 1)``

where:

- ``R(n)`` is the sum of ``size`` over the enabled windows reserved in
  frame n. A window is reserved in frame n when
  ``(n mod 2^period_log2) == phase``.
- ``D(n)`` is the sum of the sizes of the discovery windows open in
  frame n.
- ``S(n)`` is the number of split points in frame n. A split point is a run
  of reserved windows, or an open discovery window. A run is a largest set
  of windows reserved in frame n that follow one another in the window list
  with each starting exactly where the one before it ends.

The last term is the split reserve. A burst split at a split point can
lose one overhead, the management words of a first burst that is moved
past the split point, and up to one minimum grant less one word. The solver
uses the same formula with the discovery windows that are open in the
frame it schedules (section 8).

The guaranteed load G of a port is the sum of three terms:

- ``assured_rate`` over every enabled allocation,
- ``overhead + mgmt_words`` over every enabled ONU that has an enabled
  allocation with ``assured_rate`` above 0,
- ``poll_slots * (max(report_words, probe_words) + H_max + mgmt_words)``,
  the largest poll load of a frame.

Check 20 compares G with ``F(n)`` for each frame phase n from 0 to
``2^L - 1``, where L is the largest ``period_log2`` of the enabled windows,
with both discovery windows open when ``discovery_period`` is not 0. The
reservations repeat every ``2^L`` frames, so this covers every frame.
Sums are exact, with no saturation.

6.7 Slot rule
-------------

A list has ``GRANTS_PER_LIST`` (256) entries. In frame phase n a port needs
at most

``E(n) = W + S(n) + Dg + A + poll_slots``

entries, where W is the number of enabled windows (each has an entry in
every frame, placeholders included), ``S(n)`` is the split point count of
section 6.6, Dg is 2 when ``discovery_period`` is not 0 and 0 otherwise,
and A is the number of enabled allocations with ``assured_rate`` above 0.
Check 21 compares ``E(n)`` with 256 for the same phases as check 20, with
the discovery windows open. An open discovery window therefore counts once
as a split point and once as a grant.

The walk keeps the count A of a passed commit, and the swap makes it the
port's ``o_assured_allocs``, the A that the solver uses (section 8.3.1).
A commit whose shadow ``enable`` is 0 makes no count, so a disabled port
gives A = 0.

6.8 Configuration copy
----------------------

The report ingress and the traffic monitor keep some fields of the active
SLA and window tables in their own flops and RAMs (sections 7.12 and
12.1). After every bank swap of a port the register unit sends them the
new bank on two streams, one word per cycle each. The streams have no
ready, so a receiver takes every word in the cycle in which it is valid.
The words are taken from the background copy of section 6.4 as it reads
the new active bank:

- the SLA stream carries one word for every SLA entry of the port, in
  allocation order from 0 to 511. A disabled entry is sent too, with
  ``enable`` 0, so a receiver also learns of an allocation that the commit
  disabled.
- the latency-critical stream carries one word for every enabled window of
  kind latency-critical, in window order.

The outputs of the register unit that carry the streams and the count A
are given in the following table. P is ``NUM_PORTS``.

.. table:: Configuration copy outputs

   ==========================  ================  ===============================================
   Output                      Width             Meaning
   ==========================  ================  ===============================================
   ``o_sla_copy_valid``        1                 One SLA entry of the new active bank
   ``o_sla_copy_port``         2                 Its port
   ``o_sla_copy_alloc``        9                 Its allocation
   ``o_sla_copy_enable``       1                 ``enable``
   ``o_sla_copy_onu``          7                 ``onu``
   ``o_sla_copy_reporting``    1                 ``reporting``
   ``o_lc_copy_valid``         1                 One enabled latency-critical window
   ``o_lc_copy_port``          2                 Its port
   ``o_lc_copy_alloc``         9                 The window's ``alloc``
   ``o_assured_allocs``        [P-1:0][9:0]      A of the active bank (section 6.7)
   ==========================  ================  ===============================================

Let s be the swap cycle of a port whose copy starts at once. SLA entry a
is then on the SLA stream in cycle ``s + 4 + a``, and window w, if it sends
a word, is on the latency-critical stream in cycle ``s + 4 + w``. The last
word leaves in cycle ``s + 515``, and the commit status reads done from
cycle ``s + 516``. Each datapath read of the port's SLA table during the
copy delays the SLA words that follow by one cycle, and each placer read
of its window table delays the window words that follow in the same way. A copy ends with its last word, which is SLA entry 511 unless
window reads have delayed the window words past it. Every word of a swap
comes after the port's ``o_bank_swap`` pulse, so a receiver can clear the
latency-critical bits of the port at the pulse.

The copies of the ports share the two streams, so they run one at a time,
each port's words together. A port whose swap finds another copy running
waits, and the status reads copy meanwhile. When a copy ends, the waiting
ports start in turn, beginning with the port after the one that copied
last (after reset, port 0 comes first). The first words of a copy leave 3
cycles after the last word of the copy before it. When all four ports swap
in cycle s, SLA entry a of the k-th port in turn (k from 0 to 3) is sent in
cycle ``s + 4 + 514 * k + a``. A port waits for at most one copy of each
other port, so its streams end at most 2,057 cycles after its swap cycle,
plus one cycle for each datapath read that delays one of these copies.

No copy is sent after the initialization sweep. The sweep leaves every
entry of both banks disabled, which is what the receivers hold after their
own reset, and ``o_assured_allocs`` reads 0. A reset during a copy ends the
streams, and the receivers are reset with the register unit.

6.9 Active table reads
----------------------

The datapath reads the active bank through the read ports of the following
table. A shared read port (count 1) takes one read per cycle, with a port
number, and reads the RAM of that port. A per-port read port exists once
for each port and reads only the RAM of its port. P is ``NUM_PORTS``, and
the latency is given in cycles.

.. table:: Active table read ports

   =========================  =======  ==================  ======================  ========
   Read port                  Count    Reader              RAM read                Latency
   =========================  =======  ==================  ======================  ========
   ``i_sla_read_*``           1        Credit engine       SLA columns             2
   ``i_onu_read_*[0]``        1        Solver              ONU copy 0              1
   ``i_onu_read_*[1]``        1        Placer              ONU copy 1              1
   ``i_fallback_read_*[p]``   P        Grant output        ONU copy 2              1
   ``i_power_read_*``         1        Wake sweep          ONU copy 2              1
   ``i_window_read_*``        1        Placer              Window copy 0           1
   ``i_scan_read_*[p]``       P        Solver window scan  Window copy 1           1
   =========================  =======  ==================  ======================  ========

The per-port read ports have the signals of the following table. The
shared ports have the same signals with a port number, and the SLA port
returns a whole ``sla_entry_t``.

.. table:: Per-port read signals

   ===========================  =====  ============================  ===========================================
   Port                         Dir    Width                         Meaning
   ===========================  =====  ============================  ===========================================
   ``i_scan_read_valid``        in     [P-1:0]                       Window read of the solver's scan of the port
   ``i_scan_read_index``        in     [P-1:0][5:0]                  Window of the read
   ``o_scan_read_data``         out    [P-1:0] ``window_entry_t``    Entry of the read
   ``i_fallback_read_valid``    in     [P-1:0]                       ONU read of the port's fallback
   ``i_fallback_read_onu``      in     [P-1:0][6:0]                  ONU of the read
   ``o_fallback_read_entry``    out    [P-1:0] ``onu_entry_t``       Entry of the read
   ===========================  =====  ============================  ===========================================

The data of a read is valid after the latency of its port and is held
until the next read of the same RAM. A read in the swap cycle of its port returns
the old bank (section 6.4). Every reader takes its data at the fixed
latency and none of them waits, except the wake sweep.

Reads of different RAMs never meet, so the solver's scans of all ports
can run in the same cycles, beside the placer's reads. Two requests meet on
one RAM in two cases. The background copy reads the SLA columns and copy 0
of the ONU and window tables only in cycles in which the port's datapath
read of that RAM is idle (section 6.4). The fallback and the wake sweep
share ONU copy 2 of a port, and the fallback read is served. A wake sweep
read of port p is not taken in a cycle in which the fallback of p reads
(section 5.8).
