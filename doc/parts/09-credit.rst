9. Credit
=========

The credit engine (``gdb_credit_engine``) holds an assured and a peak token
bucket for every allocation, in one credit RAM per port. Refill is lazy. An
entry holds its tokens and the frame in which they were last refilled, and
each lookup by the solver refills the buckets for the frames elapsed since
then, returns them with the allocation's SLA entry and writes them back.
The write-back of a completed solve then debits what was granted. An
allocation that is not walked costs no access.

9.1 Credit entry
----------------

Each credit RAM entry has the fields of the following table. The
initialization sweep clears every entry.

.. table:: Credit entry

   ==================  =====  ==========================================================
   Field               Bits   Meaning
   ==================  =====  ==========================================================
   ``used``            1      The entry holds tokens. When clear, both buckets count as full
   ``stamp``           16     Superframe count of the frame the tokens were refilled to
   ``assured_tokens``  20     Assured bucket, in words
   ``peak_tokens``     20     Peak bucket, in words
   ==================  =====  ==========================================================

9.2 Lookup
----------

The solver looks up an allocation with a one-cycle request on
``i_lookup_valid``, ``i_lookup_port`` and ``i_lookup_alloc``. Every request
is taken, one per cycle, and the answer is on ``o_entitle_valid`` and
``o_entitle`` (``entitlement_t``) exactly 3 cycles later, with
``o_entitle_port`` and ``o_entitle_alloc`` repeating the request.

The engine reads the allocation's active SLA entry from the register unit
for every lookup and returns it unchanged in ``entitlement_t.sla``. That
includes the weight, the tier, ``fixed_words`` and the circuit-emulation
size that the commit computes (section 6.2). The engine adds nothing to
them.

Let n be the superframe count of the frame being scheduled, which the
engine takes at the port's cutoff as the count of the cutoff cycle plus 1
(section 4.3). For an entry with ``used`` set, the elapsed count is
``e = (n - stamp) mod 65536``, and the returned tokens are

``assured_tokens' = min(assured_tokens + assured_rate * e, assured_depth)``

``peak_tokens' = min(peak_tokens + peak_rate * e, peak_depth)``

computed without overflow. For an entry with ``used`` clear, the returned
tokens are ``assured_depth`` and ``peak_depth``. The entry is then written
as given in the following table.

.. table:: Entry written by a lookup

   ======================  ==================================================================
   SLA entry               Entry written
   ======================  ==================================================================
   Enabled                 ``used`` 1, ``stamp`` n, the returned tokens
   Disabled                ``used`` 0, so the allocation starts full when it is enabled again
   ======================  ==================================================================

The elapsed count is exact up to 65,535 frames. A linked allocation is
looked up in every solve of its port, and every enabled allocation is
linked by a poll at least once in every ``2^poll_log2`` frames (at most
32,768, section 7.7), so while the port is solved in every frame no entry
of an enabled allocation ages past that. A port that goes without solves
for 65,536 frames or more can refill an entry by the count modulo 65,536.
A second lookup of the same allocation for the same frame refills nothing,
because e is 0.

9.3 Reset and commits
---------------------

After the initialization sweep every entry has ``used`` clear, so the first
lookup of an allocation finds both buckets full. A commit that changes an
allocation's rates or depths leaves its entry as it is. The next lookup
refills the frames elapsed since the stamp at the new rates and caps the
result at the new depths, so tokens above a lowered depth are cut at that
lookup. A commit that disables an allocation takes effect on the entry at
the next lookup, if the allocation is still walked, and the entry then
starts full when a later commit enables it.

9.4 Debit
---------

The solver's write-back sends one ``debit_t`` per work entry on a valid and
ready stream, with ``i_debit_port`` (section 8.8). A debit of an entry with
``used`` set lowers each bucket by its debit, not below 0:

``assured_tokens = max(assured_tokens - assured_words, 0)``

``peak_tokens = max(peak_tokens - peak_words, 0)``

and leaves ``stamp`` and ``used`` unchanged. A debit of an entry with
``used`` clear changes nothing.

9.5 Timing and collisions
-------------------------

Each port's credit RAM takes one lookup or debit per cycle, and each
operation reads its entry in the cycle it is taken and writes it 3 cycles
later. Requests that meet are resolved as given in the following table.

.. table:: Credit collisions

   ===================================================  ======================================================================
   Requests                                             Outcome
   ===================================================  ======================================================================
   Lookup and debit of one port in one cycle            The lookup is taken. ``o_debit_ready`` is low and the debit waits
   Debit of an allocation with a lookup or debit of     The debit waits until that operation has written its entry, so it
   it taken in the previous 3 cycles                    sees the result
   Lookup of an allocation with a lookup or debit of    Not allowed. The solver's walk visits each allocation once, and its
   it taken in the previous 3 cycles                    write-back follows the walk by more than 3 cycles. An assertion
                                                        checks it
   Lookup or debit of different ports                   Independent, in the same cycle
   Host read and datapath use of a credit RAM           The host waits for a cycle with no lookup or debit of that port
   ===================================================  ======================================================================

The SLA read of a lookup goes to the register unit in the cycle of the
request, on ``o_sla_read``, ``o_sla_read_port`` and ``o_sla_read_alloc``,
and the entry must be on ``i_sla_read_entry`` 2 cycles later. The answer
leaves through one add, compare and select after the last register, so the
solver should register it before further logic.

9.6 Host view
-------------

The host reads the credit window of a port (section 5.2), two words per
allocation, with the stored fields of the following table. The tokens are
those of the last refill, not refilled to the current frame. The register
unit names the port, the allocation and the word (``i_host_read_word``) and
holds the request until ``o_host_read_done``. A read is taken in a cycle in
which the port's credit RAM has no lookup or debit, and
``o_host_read_done`` is high with the 32-bit word 2 cycles after that
cycle.

.. table:: Credit window entry

   ======  ======  ================================
   Word    Bits    Field
   ======  ======  ================================
   0       19:0    ``assured_tokens``
   0       31      ``used``
   1       19:0    ``peak_tokens``
   1       31:20   ``stamp`` bits 11:0
   ======  ======  ================================

9.7 Unit ports
--------------

The ports of ``gdb_credit_engine`` are given in the following table. P is
``NUM_PORTS``.

.. table:: Credit engine ports

   ========================  =====  =====================  ==================================================
   Port                      Dir    Width                  Meaning
   ========================  =====  =====================  ==================================================
   ``i_clk``, ``i_rst_n``    in     1                      Clock, synchronous active-low reset
   ``i_enable``              in     1                      Unit enable (section 9.8)
   ``i_sleep_credit``        in     1                      Sleep of the credit RAMs (section 9.8)
   ``i_frame_status``        in     [P-1:0]                ``frame_status_t`` of each port, for n
   ``i_lookup_valid``        in     1                      Lookup request
   ``i_lookup_port``         in     2                      Its port
   ``i_lookup_alloc``        in     9                      Its allocation
   ``o_entitle_valid``       out    1                      Answer, 3 cycles after the request
   ``o_entitle_port``        out    2                      Port of the answer
   ``o_entitle_alloc``       out    9                      Allocation of the answer
   ``o_entitle``             out    ``entitlement_t``      SLA entry and refilled tokens
   ``i_debit_valid``         in     1                      Debit valid
   ``o_debit_ready``         out    1                      Debit taken
   ``i_debit_port``          in     2                      Its port
   ``i_debit``               in     ``debit_t``            Debit
   ``o_sla_read``            out    1                      SLA read of the active bank
   ``o_sla_read_port``       out    2                      Its port
   ``o_sla_read_alloc``      out    9                      Its allocation
   ``i_sla_read_entry``      in     ``sla_entry_t``        SLA entry, 2 cycles after the read
   ``i_host_read_valid``     in     1                      Credit window read, held until answered
   ``i_host_read_port``      in     2                      Its port
   ``i_host_read_alloc``     in     9                      Its allocation
   ``i_host_read_word``      in     1                      Word of the entry
   ``o_host_read_done``      out    1                      Answer pulse
   ``o_host_read_data``      out    32                     Window word (section 9.6)
   ``o_active``              out    1                      The engine has work in this cycle (section 9.8)
   ``o_init_done``           out    1                      The initialization sweep has ended
   ========================  =====  =====================  ==================================================

9.8 Enable and RAM sleep
------------------------

The credit engine changes its flops and accesses its credit RAMs only in
cycles in which ``i_enable`` is high. While it is low, the answer and host
read outputs hold their values. ``o_active`` is high in every cycle in
which the engine must change a flop or access a RAM, as given in the
following table, and low in every other cycle. It depends on the engine's
flops and on its inputs in the same cycle, never on ``i_enable``.

.. table:: Credit engine activity

   =================================================  ================================================
   Condition                                          Work done in the cycle
   =================================================  ================================================
   The initialization sweep runs                      Credit RAM clears
   A lookup or debit is taken                         Credit RAM read
   One of the 3 cycles after a lookup or debit        Pipeline stages, and the RAM write in the third
   A cutoff strobe of any port                        Frame n of the port
   ``i_host_read_valid`` is high                      Credit RAM read and answer
   =================================================  ================================================

``i_enable`` must be high in every cycle in which ``o_active`` is high, and
``i_sleep_credit`` must be low in every cycle in which ``i_enable`` is high.
The power coordinator meets both by enabling the engine while the engine or
the solver is active and waking the credit group with it (sections 14.3
and 14.4). A lookup or debit while ``i_enable`` is low is an assertion
failure, because the engine could not take it. A debit that waits for its
hazard (section 9.5) needs no enable of its own, because the operation it
waits for keeps the engine active.

9.9 Reset
---------

Reset ends every operation in flight, and the initialization sweep
(section 17.2) writes 0 into every entry. Until the sweep ends
``o_debit_ready`` is low and lookups are not allowed.
