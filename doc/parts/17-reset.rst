17. Reset and initialization
============================

The block has one clock and one reset, ``i_rst_n``, which is synchronous
and active low. Reset puts every control flop in its reset state. An
initialization sweep then writes zero into every entry of every RAM, so
the block never relies on the power-up contents of a RAM. The block takes
no transfer from reset until the sweep ends.

17.1 Reset
----------

While ``i_rst_n`` is low the block behaves as given in the following
table. The state reached does not depend on how long reset is held, or on
what the block was doing when reset was asserted.

.. table:: Block while reset is asserted

   ====================  ==============================================================
   Output or state       Value
   ====================  ==============================================================
   ``o_pready``          Low. A transfer in progress is abandoned without a response
   ``o_pslverr``         Low
   ``o_prdata``          0
   ``o_irq``             Low
   Stream readies        Low (section 3.2)
   Internal readies      Low for the register unit's ranging, awake and wake sweep read
                         ports
   ``o_grant_valid``     Low. A list being streamed is abandoned
   Control flops         Their reset values
   ====================  ==============================================================

In the register unit, reset sets every register of section 5 to the reset
value given there. Both copies of the port settings and profiles are 0,
bank 0 of every port is active, every commit status reads idle, and every
ONU live state is 0 (not ranged, ``POWER_ACTIVE``, not awake, no
management request). Every event counter, interrupt status and mask is 0.
The configuration copy streams are idle and ``o_assured_allocs`` is 0.
``o_commit_active`` and ``o_shadow_access`` are low. No copy follows the
sweep, because the swept banks hold only disabled
entries, which the receivers of the copy also hold after their reset
(section 6.8).
The reset of the other units is given in their own sections. A write whose
transfer was in progress is lost, like every earlier write, because the
sweep clears the tables.

17.2 Initialization sweep
-------------------------

The sweep starts in the first cycle in which ``i_rst_n`` is high, called
cycle 0 here, and lasts ``INIT_SWEEP_CYCLES`` cycles, the larger of
``ALLOCS_PER_PORT`` and ``2 * GRANTS_PER_LIST`` (512). In cycle c of the
sweep every unit writes zero into entry c of each RAM that it owns, for
every RAM deeper than c, and every port at once. The register unit clears
both banks of the SLA, ONU and window tables of every port in the same
way, so every table entry reads as disabled after the sweep. The sweep
uses no RAM read, so it takes the same number of cycles in every case.
The register unit's sweep also writes entry 0 in every cycle of reset, so
both table sleep inputs must be low from reset until the sweep ends.

During the sweep the block is not ready:

- every stream ready is low,
- the grant streams are idle,
- an APB transfer is held in its access phase with ``o_pready`` low,
- ``STATUS`` bit 0 (ready) reads 0 once a transfer can read it.

The frame timers run during the sweep, but every port is disabled, because
the active settings are 0 (section 4.6).

17.3 First cycles after the sweep
---------------------------------

Cycle ``INIT_SWEEP_CYCLES`` (512) is the first cycle after the sweep. From
it every stream ready follows its unit's own rules and ``STATUS`` bit 0
reads 1. APB timing is as given in section 5.1, counted from that cycle:

- a register transfer whose access phase began during the sweep is served
  in cycle 512 and ends with ``o_pready`` high in cycle 513,
- a register transfer whose setup phase is in cycle 512 ends in cycle 514,
  after one wait state.

A transfer in the first cycle after the sweep has no other restriction. It
can write a table, request a commit or read any window.
