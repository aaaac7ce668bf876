# Gatineau-DBA

Gatineau-DBA is the upstream bandwidth scheduler of a four-port 10-Gb/s
TDM-PON line card. It serves 2,048 allocations and 512 ONUs and builds a
complete grant list for every port in every 125 us frame. Fixed, assured,
non-assured, best-effort and latency-critical services are scheduled
together. The whole block runs on one 311.04 MHz clock, so one cycle is one
32-bit word of the upstream timeline. The target library is ASAP7.

## Block diagram

```
                 APB4 host                               radio unit hints
                     |                                          |
   +-----------------v-----------------+           +------------v-----------+
   |             gdb_regs              |  copy     |   gdb_report_ingress   |<-- reports [4]
   | shadow/active tables, commit,     |---------->| occupancy, active      |
   | ONU live state, counters, irq     |           | lists, polls, hints    |
   +--+-----------+-------------+------+           +---^--------+-----------+
      | settings  | table reads | live state           | walk   | activations
      |           |             |                       |        |
      |   +-------v--------+  +-v---------------+  +----v--------v--+   +-------------------+
 sync |   | gdb_frame_timer|  |   gdb_solver    |<->|gdb_credit_engine|   |gdb_traffic_monitor|
 [4]--+-->|  x4: position, |->| gather, level,  |  | token buckets   |   | demand estimate   |
      |   |  cutoff, dline |  | count, grant,   |<-------------------------| (usage events)    |
      |   +----------------+  | write-back      |  +-----------------+   +---------^---------+
      |                       +--------+--------+                                  |
      |   +----------------+           | grant records                             |
      +-->| gdb_discovery  |  +--------v--------+                        +---------+--------+
      |   | quiet windows, |->|   gdb_placer    |                        |gdb_burst_supervisor|<-- burst
      |   | ranging        |  | windows, bursts |                        | lost, late, rogue  |    events [4]
      |   +----------------+  +--------+--------+                        +---------^--------+
      |                                | list entries                              |
      |   +----------------+  +--------v---------+                                 |
      +-->|   gdb_power    |  | gdb_grant_output |---------------------------------+
          | eligibility,   |  | ping-pong lists, |--> grant lists [4]
          | enables, sleep |  | fallback         |
          +----------------+  +------------------+
```

## Features

- Four ports, 512 allocations, 128 ONUs, 4 burst profiles and 64 reserved
  windows per port, a grant list of up to 256 entries per port and frame.
- APB4 host port with shadow and active tables per port, an atomic commit
  at the port's frame start, consistency checks with error codes, and a C
  register header (`sw/gdb_regs.h`).
- Tiered solve (fixed, latency-critical, assured, non-assured, best-effort)
  with weighted max-min sharing through a divider-free histogram water
  level, one pipeline shared by the four ports.
- Latency-critical and fixed windows at fixed receive positions, ONU
  grouping with one burst overhead, per-ONU equalization delay through a
  per-port receive offset, splits around reserved windows.
- Ping-pong grant lists with a fallback that reissues the last good
  list's windows, re-evaluated for the new frame.
- Polling of idle allocations, latency-critical hints, a traffic monitor
  for non-reporting allocations, discovery and ranging, ONU power states,
  and burst supervision with counters and interrupts.
- Explicit unit enables and RAM sleep, with activity counters. A solve
  reads one entry of a per-phase charge table that the commit writes, so
  the work of a frame scales with the active allocations.
- ONU and window tables in one-read one-write register files that hold
  every port and both banks, with one copy for each reader that cannot
  wait. A commit holds a fixed walk slot, so the swap frame follows from
  the request cycle.
- A Hsiao SECDED code on every state RAM that maps to a macro (SLA banks,
  ONU, window, phase and fallback tables, occupancy, list links and kept
  entries, credit, estimate, hint, solver work, grant lists and burst
  counters), one codeword per lane of at most 64 bits. Each reader's
  answer to an uncorrectable word is specified so that it leads to no
  overlap, no grant outside the active tables and no hang, and a bad link
  rebuilds the port's lists in the background.
- Scrubbing in four-cycle slots timed by the power coordinator
  (`SCRUB_INTERVAL`, every word about once a second at reset), per-group
  saturating corrected and uncorrectable counters, the first uncorrectable
  RAM and address, two interrupt causes, and an injection command that
  flips one or two stored bits of a named RAM word in its next slot.

The specification is `doc/interface.rst`. The review findings and the tests
that cover them are in `doc/design_review.rst`, and the test plan is
`doc/test_plan.rst`. Tool versions and which tool runs each step are in
`tools/README.rst`.

## Tests and checks

CI (`.ci/run`) installs what it needs and runs these targets from the
repository root, which is also the command to use by hand. On a fresh
clone of commit 998cab0 with an empty HOME it passed in 3,507 s, on a
machine that was also running the 16 simulations of `make stability` for
its first 24 minutes (1,209 s on a quiet machine in the run before).

    make lint elab mutants formal coverage test

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build `rtl/<top>.f`, the building blocks and a few parameter sets, and a Verilator build check of every testbench |
| `make test` | Every unit test in `dv/unit/<name>/` and every top-level test in `dv/tests/` under the simulator, on fixed seeds and in parallel. `test_random_initial_state` and `test_reset_mid_traffic` run once from unknown values and, as `drawn_<name>@<seed>`, on four seeds from register and RAM values of `gdb_top` drawn from the seed |
| `make elab` | Synthesis reads each build and fails on any latch, combinational loop, undriven or multiply driven net |
| `make mutants` | The deliberate one-line faults of `dv/mutants/mutants.csv`, each on a copy of the tree against its unit test |
| `make formal` | The SymbiYosys proofs of `dv/formal/`, among them the proof of the Hsiao code at every data width from 1 to 64 (`make formal-secded` runs that one alone) |
| `make coverage` | Line and branch coverage of the RTL with Verilator over the unit and top-level tests |
| `make synth` | Synthesis of `gdb_top` (or `TOP=<unit>`) at the slow corner and 311.04 MHz, with a second timing run for hold (not in CI) |
| `make stability` | `test_target_stability` on seeds 1 to 6 and `test_random` on seeds 1 to 10, the 10,000 frames of each test split evenly over its seeds (1,667 and 1,000 frames), all 16 seeds side by side with one simulator thread each. `make stability-target` and `make stability-random` run one of the two tests (not in CI) |
| `make pnr` | Synthesis and layout of each block of `UNITS` (every unit by default, or `gdb_top` whole) on ASAP7 with the stock OpenROAD flow scripts, and a check of the flow's reports (not in CI) |
| `make equivalence` | Equivalence of each routed netlist of `make pnr` with its RTL (not in CI) |
| `make gate-level` | The synthesized netlist of each unit (`GATE_FROM=routed`: the routed one) from unknown values through reset, compared with the RTL, the unit tests of `GATE_UNIT_TESTS` on the netlist, and with `UNITS=gdb_top` the top-level tests of `GATE_TOP_TESTS` on the netlist of `make synth` (not in CI) |
| `make power` | The routed netlist of each unit of `UNITS` (or `gdb_top`) in place of its RTL under `test_target_activity`, with the switching activity of the test's two measurement windows (all allocations active, a tenth active), and its power at the typical corner from the routed layout, with the share of the RAM macros and of the pins annotated from the run (not in CI) |

## Measured results

The figures below are the requirements' targets and the values measured on
this tree. Each names the make target that measured it. The latency,
efficiency and activity figures were measured by `make test` on commit
4191fa8, whose RTL is that of this tree, with the scrubber on at its reset
interval (`SCRUB_INTERVAL` 75,937). They are the same as on the RTL before
the hint check, the ranging write in the cutoff cycle and the solve start
on the ingress's applied words.

| Figure | Target | Measured | Target of measurement |
| --- | --- | --- | --- |
| Cycles from report cutoff to the last of four complete lists, all 2,048 allocations active and reporting | at most 16,000 | 3,748 with the scrubber at its reset interval (3,744 before the SECDED code) | `make test` (`test_target_latency`) |
| Cycles from report cutoff to the last of four complete lists, all 2,048 allocations active and reporting, all four ports swapping banks at one frame start, every cutoff at 4,000, the earliest that the commit allows | at most 16,000 | 3,720 | `make test` (`test_target_latency_swap_frame`) |
| Granted payload of the words left after overhead, quiet and latency-critical windows, 64 active ONUs per port at overload | at least 95% | worst list 99.48%, mean 99.67% (99.48% and 99.66% before the SECDED code) | `make test` (`test_target_efficiency`) |
| Solver, credit engine and state RAMs enabled, all allocations active | at most 35% | 21.05%, scrub slots included (19.27% before the SECDED code) | `make test` (`test_target_activity`) |
| Same, a tenth of the allocations active | at most 6% | 5.77%, scrub slots included (5.33% before the SECDED code) | `make test` (`test_target_activity`) |
| Fixed or latency-critical grants missed or moved over 10,000 random frames | 0 | 0 in `test_target_stability` on commit 63ef81c, the RTL before the hint check, the ranging write in the cutoff cycle and the solve start on the ingress's applied words, with the scrubber at its reset interval: 10,002 frames without reconfiguration on four ports, each port with a bank of the random configuration class held for the run, as six seeds of 1,667 frames at one simulator thread each. 50,401 fixed and 106,415 latency-critical windows were due, none missed, moved, resized or unexpected, and 271,614 checks passed and 0 failed. On the RTL of this tree (commit 301c0e0) `make stability` was started for both tests at once and stopped after 71 minutes on a loaded machine, with 6,400 frames of `test_target_stability` run (177,743 checks passed, 0 failed, none missed or moved) and 6,500 of `test_random` (149,511 checks passed, 1 failed: the reference model's wake-order point of seed 7, Known issues). `test_random`'s 10,000 reconfiguring frames have not passed, see Known issues | `make stability` (`make stability-target`) |
| RTL line and branch coverage over the unit and top-level tests | at least 90% | lines 99.6% (5,799 of 5,823), branches 99.4% (1,887 of 1,898), in the CI run of commit 998cab0, without the three RAM wrapper tests (Known issues). Covergroup bins 209 of 225 hit, 10 excluded with their reasons, 6 missed: the dropped scrub write of every error group but the table group | `make coverage` |
| Formal proofs at two ports and eight list entries | non-overlap and fallback progress proved | Non-overlap of the placer's bursts and their frame bound are proved without a bound (1-induction), for any spacing of solve starts and abandons and with the read-bad flags of the placer's table reads free in every cycle. Also without a bound, no list entry comes from a window word that read uncorrectable, no span of a list lies over an enabled window whose word read uncorrectable, and no burst or window lies in the gap that such a word opens between the readable windows around it. Fallback progress, the stream of each list to its end and the fallback mark are proved without a bound (PDR). The list properties are proved to depth 17 only, and the absence of truncation under the free capacity is not proved. The poll sweep's bound of one cycle without a visit for each group of 32 allocations is proved without a bound (k-induction) at 64 allocations, assuming that no frame start or bank swap meets a running sweep. Every single flip of a codeword of each data width from 1 to 64 is proved corrected and every double flip flagged (`fv_secded`). The slowest of the 140 proof tasks took 266 s of its 900 s in the CI run of commit 998cab0, on a machine that was also running the 16 stability simulations (32 s in the run before, on a quiet machine) | `make formal` |
| Setup slack of `gdb_top` at the slow corner, 3,215 ps, synthesis layout estimate | at least 0 | +1.1 ps (path reports -362.0 ps, second timing run: setup +279.0 ps, hold +29.8 ps, see Size by unit) | `make synth` |
| Setup and hold slack of `gdb_top` laid out whole, WC and BC, 3,215 ps | at least 0 | WC setup +253.3 ps, hold +38.8 ps, BC setup +724.6 ps, hold +15.9 ps, 710,394 of 710,394 nets routed, no router DRC violation, no pin over a slew or capacitance limit, on the RTL before the SECDED code (commit 08ec48e), not laid out again on this tree (see Known issues) | `make pnr UNITS=gdb_top` |
| Size of `gdb_top` after synthesis | none | 679,382 cells, 124,173 flops, 412 RAM macros, 190,762 um2 | `make synth` |
| Power of the routed units, typical corner (TT, 0.7 V, 25 C), all allocations active | none | From 0.024 mW (`gdb_frame_timer`) to 29.46 mW (`gdb_credit_engine`, 97.9% in its 16 RAM macros), for eight of the eleven units, see Power, on their layouts before the SECDED code. The whole block and three units were not measured, and no layout of this tree was | `make power UNITS=<unit>` |

## Size by unit

The table below gives the size of `gdb_top` and of each unit built on its
own, before and after the Hsiao code was added to every RAM together with
its scrubbing, error injection and error reporting (specification, section
18). The "before" column repeats the figures that the README of the main
branch gives at commit 4943bf0, which were measured on trees of that branch
without the code. The "after" column was measured on the RTL of commit
5f8341c, which the next commit, a testbench change, keeps. `gdb_top` was
built with `make synth` and each unit with `make synth TOP=<unit>`, one
build at a time. The figures are cells, flops, RAM macros and area in um2.

| Build | Before | After |
| --- | --- | --- |
| `gdb_top` | 585,286 / 112,564 / 266 / 159,510 | 681,252 / 124,163 / 412 / 190,676 |
| `gdb_report_ingress` | 279,511 / 51,132 / 96 / 63,482 | 305,780 / 53,176 / 96 / 66,686 |
| `gdb_regs` | 150,630 / 27,630 / 122 / 58,517 | 202,008 / 34,680 / 268 / 78,523 |
| `gdb_traffic_monitor` | 47,329 / 9,945 / 16 / 10,773 | 49,496 / 10,581 / 16 / 11,180 |
| `gdb_solver` | 36,579 / 7,273 / 4 / 6,046 | 39,241 / 7,729 / 4 / 6,424 |
| `gdb_grant_output` | 22,893 / 5,393 / 24 / 12,020 | 37,057 / 6,559 / 8 / 15,984 |
| `gdb_burst_supervisor` | 21,961 / 5,046 / 4 / 4,156 | 25,635 / 5,354 / 4 / 4,619 |
| `gdb_placer` | 10,947 / 2,715 / 0 / 1,588 | 11,352 / 2,771 / 0 / 1,641 |
| `gdb_power` | 10,524 / 1,739 / 0 / 1,314 | 10,787 / 1,775 / 0 / 1,343 |
| `gdb_credit_engine` | 4,819 / 708 / 16 / 5,058 | 8,722 / 1,206 / 16 / 5,649 |
| `gdb_discovery` | 2,662 / 624 / 0 / 364 | 2,614 / 624 / 0 / 360 |
| `gdb_frame_timer` | 224 / 41 / 0 / 30 | 220 / 41 / 0 / 30 |

Not every "before" figure is of the final main tree. Those of the grant
output, traffic monitor, credit engine, discovery and frame timer were
measured before the ONU and window tables moved into register files, a
change that left their RTL as it was. The report ingress was not
synthesized on its own after that change and after the hold of its FIFO
and poll sweep during an SLA copy, so its figure is of an older ingress.
The main branch's layout of it gave 329,518 cells after layout. The RTL of
the discovery unit and the frame timer is the same on both trees, and
their figures still differ by 48 and 4 cells.

In `gdb_regs` the SLA banks take 224 macros of 512 by 8 bits (28 for each
port and bank, against 12 before the code), the ONU and window
tables 28 register files (14 before), the fallback ONU copies 8 register
files of 64 words (4 before) and the phase table 8. In `gdb_top` the
register unit holds 268 macros, the report ingress 96, the credit engine
and the traffic monitor 16 each, the grant output 8 and the solver and the
supervisor 4 each. The grant output takes 8 macros of 256 by 128 bits,
against 24 before.

The following table gives the timing of each build of the "after" column,
in ps: the layout estimate of the synthesis, its path reports with ideal
clocks and wires by fan-out, and the second timing run of the netlist for
setup and hold. `make synth` fails a build on a negative estimate or a
negative hold slack of the second run, not on the path reports.

| Build | Estimate | Path reports | Setup, second run | Hold, second run |
| --- | --- | --- | --- | --- |
| `gdb_top` | +13.1 | -265.4 | +366.9 | +29.8 |
| `gdb_report_ingress` | +39.4 | +37.8 | +276.8 | +31.9 |
| `gdb_regs` | +37.6 | +58.4 | +674.8 | +27.3 |
| `gdb_traffic_monitor` | +5.6 | +141.9 | +431.9 | +53.3 |
| `gdb_solver` | +38.5 | +131.3 | +329.1 | +28.8 |
| `gdb_grant_output` | +43.6 | +49.9 | +289.7 | +41.2 |
| `gdb_burst_supervisor` | +56.3 | +92.1 | +228.1 | +19.8 |
| `gdb_placer` | +37.1 | +52.7 | +351.1 | +44.3 |
| `gdb_power` | +22.1 | +49.3 | +200.0 | +47.6 |
| `gdb_credit_engine` | +26.9 | +6.3 | +221.1 | +44.3 |
| `gdb_discovery` | +592.3 | +655.0 | +687.4 | +44.3 |
| `gdb_frame_timer` | +1328.6 | +1343.2 | +1394.5 | +45.1 |

Before the code `gdb_top` gave +44.4 ps on the estimate, +210.1 ps in the
path reports and +670.0 and +29.8 ps in the second run. Its path reports
now miss. All 200 endpoints that they list are negative, and they fall
into two groups, both ending in the report ingress.

- -265.4 ps, port 1: from the row select register of the in-flight RAM's
  read (`u_occupancy.u_flight_ram`) through the row multiplexer of the read
  data and a chain of XOR and adder cells into the write data of the link
  RAM (`u_lists.u_next_ram`, data bit 10, all four macro rows).
- -248.8 ps: from the read index of the placer's window FIFO
  (`u_placer.u_windows.u_window_fifo`) to the read address pins of bank 0
  of the hint RAM (`u_ingress.u_hints`). Its last gate drives 32 macro
  pins (174 fF) at a slew of 2,456 ps.

Built on its own, the report ingress meets its path reports with +37.8 ps,
and there the worst endpoint on the link RAM's write data has +255.7 ps,
from another start point. The first group therefore shows only in the
flat build, and the cause was not traced.

The estimate, which times placed wires and the clock tree, lists neither
group among its worst paths. Its worst, +13.1 ps, runs from the row select
register of a credit RAM's read to the credit engine's elapsed-time
register. The second run, with ideal clocks and no wire load, gives its
worst on the placer to hint RAM path at +366.9 ps. The paths were read
from the reports and were not traced through the RTL beyond their ends.

`make synth` on the RTL of commit dc985d5, whose register unit also
rejects a cutoff below 4,000, gave `gdb_top` 681,284 cells, +0.9 ps on the
estimate, -243.5 ps in the path reports and +388.4 and +29.8 ps in the
second run. Its worst path report ran from the row select register of port
0's in-flight RAM read through the read data into the write data of the
same RAM.

`make synth` on the RTL of this tree (commit 301c0e0), with the hint
module's copy flag, the ranging write in the cutoff cycle and the solve
start on the ingress's applied words, gives `gdb_top` 679,382 cells,
124,173 flops, 412 RAM macros and 190,762 um2, +1.1 ps on the estimate,
-362.0 ps in the path reports and +279.0 and +29.8 ps in the second run.
The worst estimate runs from the row select register of port 1's kept
entry RAM read to the poll sweep's index register of the same port. The
worst path report, -362.0 ps, and the worst setup path of the second run
are again the placer's window FIFO read index to the read address of bank
0 of the hint RAM, whose last gate drives 32 macro pins at a slew of
2,457 ps. The hint module's change does not touch that address, which the
placer's read and the scrub select as before, so the move from the
in-flight RAM group to this one follows synthesis, and was not traced
further.

## Layout

`gdb_top` is laid out whole and flat, and every unit is laid out on its own
at full size, with every RAM in the macro that the product uses.
`make pnr` synthesizes each block of `UNITS` as `make synth` does, takes
the netlist through the stock OpenROAD flow scripts for ASAP7 with
`syn/config.mk`, and fails the block on any miss that `syn/check_layout.py`
finds in the flow's reports. `make pnr UNITS=gdb_top LAYOUT_CORES=4` lays
out the whole block. One configuration and one constraint file
(`syn/gdb_top.sdc`) serve every block, with no timing exception. Setup and
hold are timed at the slow (WC) and fast (BC) corners of the platform at
3,215 ps, and every port that a path reaches has its own minimum and
maximum delay. From the floorplan on, the virtual clock of the port delays
follows the built tree, and from global routing on each corner is timed in
a timing mode of its own, so that the virtual clock follows the tree of
that corner. The tools of each step are listed in `tools/README.rst`.

A block passes when every net is routed, the router leaves no DRC or
antenna violation, no setup or hold slack is negative at either corner, and
no pin is over its slew, capacitance or fan-out limit at either corner. The
slew and capacitance limits are those of the libraries. Neither the
libraries nor the constraints set a fan-out limit, so no pin can break one,
and the check lists the largest fan-out of a signal net instead. The check
also reports the clock skew at each corner, the largest between two
registers joined by a path, with the common part of the tree and the clock
uncertainty taken off. A block of more than 600,000 cells after synthesis
is refused before the flow starts.

The flow repairs slew and load after global routing before its last timing
repair, whose buffers then drive their loads unchecked. `make pnr`
therefore repairs slew and load once more at the end of global routing
(`syn/layout_route_limits.tcl`), with 40% of each slew limit and 20% of
each load limit in hand, and repairs hold again behind the buffers it adds.
After detailed routing the router repairs hold, slew and load on extracted
parasitics in one more round, and keeps it only if it gains. Without these
steps `gdb_grant_output` ended with 14 pins over the slew limit, all at
small hold buffers before macro data pins, and the first flat layout of
`gdb_top`, with a tenth of each limit in hand, with 73 pins at up to 446 ps
against 320 ps.

In one timing mode the virtual clock takes a single latency for both
corners, from the soonest arrival of the fast tree to the last early
arrival of the slow one, and every port then pays the gap between the two
trees as hold. After clock tree synthesis of `gdb_regs` its tree reached
the registers between 280 and 337 ps at BC and between 457 and 533 ps at
WC. In one mode 6,905 endpoints missed hold before repair, 6,204 of them
output ports, with a worst of -195.1 ps. With a mode for each corner 55
endpoints missed, none of them an output, with a worst of -18.8 ps. A
neighbouring block meets the unit at the same corner, so the modes time the
ports as the product does. The flow loads the slow corner alone, and the
steps before global routing time that corner only. The repair at the end of
clock tree synthesis would see one mode, so it is skipped, and the first
timing repair is that of global routing.

The first layout of `gdb_regs`, in one mode, stopped its hold repair at
-202.8 ps on its ports after 42,745 buffers and left a global routing
overflow of 113,779 tracks. With the modes, at the common 45% utilization
and 0.60 density, the repair after global routing added 5,910 buffers, and
the global routes ended 223 tracks over the adjusted capacity with free
tracks left, so the overflow came from the hold buffers. A layout at the
35% and 0.50 of `gdb_top` also met every criterion (WC +273.4 and +50.6 ps,
BC +848.5 and +17.6 ps), with less setup slack and more skew, so the unit
keeps the common floorplan.

`gdb_top` is drawn at 35% utilization and placed at a density of 0.50
(`LAYOUT_FLOORPLAN_gdb_top`), where the units take 45% and 0.60. At 45% and
0.60 its global routes kept an overflow of 2,256 tracks after the router's
30 extra iterations, which the detailed router then cleared. The flat run
has a time limit of its own (`LAYOUT_TIMEOUT_gdb_top`, 14,400 s).

The platform's abstract of the register file macro `fakeregfile_128x64`
starts its M4 power stripes 24 nm from the M4 signal pins on its left edge,
closer than the 40 nm that M4 needs at a convex corner, and the router's
access to those pins then meets the stripes. `make pnr` therefore takes the
abstract of that macro from a copy that `syn/fix_macro_abstract.py` writes
into the unit's build folder at run time. In the copy the 88 VDD and VSS
stripes run from 0.100 um to 8.260 um, the inset of the macro's M4
obstruction, instead of from 0.048 um to 8.312 um. Apart from two comment
lines at its head, nothing else is changed. The Liberty view stays the
platform's. The script refuses a platform
abstract whose size, pins, stripes or obstruction differ from what it
expects, so a changed platform stops the layout instead of being patched.
Because the macro has no layout of its own, the abstract is the only record of
its stripes, and a real register file in its place must keep the same
clearance.

The table below gives the figures of `make pnr`, except the last column,
which is that of `make equivalence`. Slack and skew are in ps. The skew is
that of the setup check. The commit on which each row was measured follows
the table. Rows measured before the SECDED code are named as such there.
Of those, only `gdb_top` has RTL that the code changed (Known issues).

| Block | Cells | Macros | Setup WC | Hold WC | Setup BC | Hold BC | Skew WC | Skew BC | Router DRC | Routed nets | Slew, capacitance and fan-out | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `gdb_top` | 703,040 | 266 | +253.3 | +38.8 | +724.6 | +15.9 | 310.9 | 172.2 | 0 | 710,394 of 710,394 | 0, 0, 0 (largest fan-out 64) | No answer, see Known issues |
| `gdb_report_ingress` | 343,908 | 96 | +47.9 | +34.7 | +605.3 | +8.6 | 50.1 | 36.1 | 0 | 349,605 of 349,605 | 0, 0, 0 (64) | Equivalent (169 s) |
| `gdb_regs` | 275,665 | 268 | +332.2 | +57.7 | +773.4 | +7.8 | 53.0 | 38.4 | 0 | 279,079 of 279,079 | 0, 0, 0 (64) | Equivalent (124 s) |
| `gdb_traffic_monitor` | 52,267 | 16 | +314.2 | +41.0 | +756.3 | +19.0 | 27.4 | 17.4 | 0 | 52,902 of 52,902 | 0, 0, 0 (64) | Equivalent (29 s) |
| `gdb_solver` | 43,554 | 4 | +445.8 | +37.6 | +824.8 | +19.3 | 22.2 | 15.7 | 0 | 45,537 of 45,537 | 0, 0, 0 (64) | Equivalent (23 s) |
| `gdb_grant_output` | 42,761 | 8 | +169.2 | +53.9 | +699.3 | +17.9 | 31.5 | 17.3 | 0 | 43,985 of 43,985 | 0, 0, 0 (64) | Equivalent (21 s) |
| `gdb_burst_supervisor` | 28,486 | 4 | +136.8 | +33.2 | +673.7 | +18.4 | 20.2 | 11.9 | 0 | 30,165 of 30,165 | 0, 0, 0 (62) | Equivalent (17 s) |
| `gdb_placer` | 13,227 | 0 | +580.7 | +44.9 | +921.5 | +17.7 | 14.6 | 9.1 | 0 | 14,597 of 14,597 | 0, 0, 0 (55) | Equivalent (13 s) |
| `gdb_power` | 11,721 | 0 | +110.9 | +54.5 | +750.5 | +22.4 | 13.7 | 8.1 | 0 | 12,004 of 12,004 | 0, 0, 0 (64) | Equivalent (9 s) |
| `gdb_credit_engine` | 11,970 | 16 | +208.1 | +42.2 | +703.8 | +19.6 | 20.5 | 15.5 | 0 | 13,622 of 13,622 | 0, 0, 0 (57) | Equivalent (7 s) |
| `gdb_discovery` | 3,307 | 0 | +583.8 | +43.8 | +896.6 | +19.4 | 13.4 | 8.5 | 0 | 3,575 of 3,575 | 0, 0, 0 (46) | Equivalent (7 s) |
| `gdb_frame_timer` | 315 | 0 | +1407.7 | +57.4 | +1796.9 | +20.2 | 1.2 | 1.3 | 0 | 349 of 349 | 0, 0, 0 (39) | Equivalent (3 s) |

The rows were measured as follows. Every equivalence run but that of the
solver requires the netlist to agree whatever an x of the reference holds.
The solver's reference holds x where the read index of its five-entry
write-back and debit FIFOs would pass the end, and its run lets such an x
take any value (see `tools/README.rst`).

- `gdb_top`: on commit 08ec48e, before the SECDED code, with the placer's
  parallel fit tests, the timing modes and both repair steps, on four
  cores. The commits after it up to the SECDED code add only assertions to
  the RTL, so their netlist is the same. The flow took 5,513 s after
  synthesis and at most 13.6 GB, in detailed routing. Its
  clock skew at WC, 310.9 ps, is larger than the 117.7 ps of the earlier
  flat layout in one timing mode, and the cause was not traced.
- `gdb_report_ingress`, `gdb_regs` and `gdb_solver`: on the RTL of commit
  301c0e0, which is the RTL of this tree, with the SECDED code, commit
  check 1's minimum cutoff, the hint module's copy flag, the ranging write
  in the cutoff cycle and the solve start on the ingress's applied words,
  the modes and both repair steps, two layouts at a time on two cores each
  on a machine that was also running the tests. Synthesis gave 302,769,
  211,139 and 38,995 cells, and the flows took 1,378, 1,304 and 110 s after
  it. The solver's equivalence run lets an x of its reference take any
  value, as before. The setup slack of the ingress at WC, +47.9 ps, is the
  thinnest of the table.
- `gdb_traffic_monitor`: on the RTL of commit 713874f, whose monitor RTL
  this tree keeps, with the SECDED code, the monitor's activity only while
  a counted error waits, the modes and both repair steps, on two cores. The
  flow took 51 s after synthesis.
- `gdb_grant_output`, `gdb_burst_supervisor`,
  `gdb_placer`, `gdb_power` and `gdb_credit_engine`: on the RTL of commit
  5f8341c, which this tree keeps but for assertions of the RAM wrappers, with the SECDED code, the modes and both repair steps, on one
  core each and two layouts at a time. The flows took 107 to 257 s after synthesis.
- `gdb_solver`: on the RTL of commit 5f8341c, an earlier layout with the
  SECDED code, the first equivalence run, in which an x of the reference
  had to match every value, gave no answer after 731 s, so the runs since
  let such an x take any value.
- `gdb_frame_timer` and `gdb_discovery`: on commit e1553c8, before the
  SECDED code, with the modes and both repair steps, on one core each.
  Their RTL is the same on this tree.

### Timing of the whole block

The flat layout times every path of the block at once: the paths between
units, those within each unit, the reset tree from `i_rst_n` and the ports.
The layout described here is that of commit 08ec48e, before the SECDED
code.
The worst paths that the flow's final report gives are listed in the
following table, in ps.

| Check | Slack | Path |
| --- | --- | --- |
| Setup WC | +253.3 | `i_burst_event_data` into a delay register of the discovery unit |
| Setup BC | +724.6 | `i_burst_event_data` to `o_burst_event_ready` |
| Hold WC | +38.8 | `i_burst_event_data` into the traffic monitor's usage FIFO |
| Hold BC | +15.9 | A write-data flop of a fallback ONU register file into the macro, in the register unit |

The earlier flat layout of commit e4d122e, in one timing mode, was read by
path kind: between units +495.1 ps setup and +19.5 ps hold at BC, within
one unit +429.3 ps and +9.7 ps, from `i_rst_n` to flops +801.8 ps and
+94.2 ps, and from `i_rst_n` to `o_prdata` +172.7 ps. This layout was not
read by path kind.

### Power

`make power` puts the routed netlist of a unit in place of its RTL under
`test_target_activity`, takes the switching activity of the test's two
measurement windows (all allocations active, a tenth active) and gives the
power of the routed layout at the typical corner (TT, 0.7 V, 25 C). The
following table gives the figures in mW for the units that were laid out
before the SECDED code, on those layouts, every pin annotated from the
run. No layout of the SECDED build has been measured for power. The
macro column is the share of the fake RAM macros, whose Liberty views
charge clock energy at every edge (Known issues).

| Unit | All active | Internal | Switching | Leakage | RAM macros | A tenth active |
| --- | --- | --- | --- | --- | --- | --- |
| `gdb_credit_engine` | 29.456 | 27.159 | 0.234 | 2.063 | 28.837 (97.9%) | 29.450 |
| `gdb_solver` | 11.083 | 9.730 | 0.832 | 0.521 | 7.209 (65.0%) | not finished |
| `gdb_burst_supervisor` | 9.815 | 8.714 | 0.582 | 0.519 | 7.209 (73.5%) | 9.835 |
| `gdb_placer` | 1.322 | 1.036 | 0.285 | 0.002 | none | 1.317 |
| `gdb_power` | 0.907 | 0.719 | 0.187 | 0.002 | none | not finished |
| `gdb_discovery` | 0.307 | 0.241 | 0.065 | 0.000 | none | 0.307 |
| `gdb_frame_timer` | 0.024 | 0.019 | 0.005 | 0.000 | none | 0.024 |

The runs of a tenth active on `gdb_solver` and `gdb_power` did not finish in the session (an earlier layout gave 11.07 and 0.905 mW), the register unit's run was not made, and the report
ingress, traffic monitor and grant output had no routed layout in the
build when the power runs were made. The flat `gdb_top` was not measured
(Known issues).

### Gate level

The reset checks of `gdb_regs`, `gdb_report_ingress`, `gdb_solver` and
`gdb_traffic_monitor` ran on their routed netlists of this tree (Layout).
The other netlist runs below were made on netlists of the tree before the
SECDED code. `make gate-level` starts the
synthesized netlist of a unit from unknown values, holds the inputs at zero through 16 reset cycles and checks every
output for 256 cycles after, on the netlist and on the RTL under the same
testbench. For every unit of the layout table, on the routed netlist of
its row (`GATE_FROM=routed`) and on the synthesized netlist of an earlier
tree, every output that the RTL sets at reset was known. The
outputs left unknown in both are words and indexes of registers without a
reset, each qualified by a valid that is known, or read data that follows
a read request by one cycle. They are listed in the following table.

| Unit | Outputs unknown after reset in the netlist and the RTL |
| --- | --- |
| `gdb_discovery` | `o_ranging_onu`, `o_live_onu`, `o_live_eqd` |
| `gdb_placer` | Read and write ports, indexes and entries |
| `gdb_grant_output` | `o_grant_data`, `o_grant_last`, `o_grant_fallback`, `o_onu_read_index`, `o_supervisor_entry` |
| `gdb_credit_engine` | `o_entitle`, `o_entitle_port`, `o_entitle_alloc`, `o_host_read_data` |
| `gdb_traffic_monitor` | `o_lookup_estimate` (taken in the cycle after a lookup), `o_host_read_data` |
| `gdb_solver` | `o_debit`, `o_decision`, `o_entitle_alloc`, `o_estimate_alloc`, `o_onu_read_index`, `o_phase_read_frame`, `o_record`, `o_rotation_alloc`, `o_rotation_left_out`, `o_rotation_onu`, `o_writeback` |
| `gdb_report_ingress` | `o_written_onu`, `o_written_occupancy` (qualified by `o_written_valid`), and `o_hint_read_words` in the RTL |
| `gdb_regs` | `o_onu_read_data`, `o_window_read_data`, `o_fallback_read_entry`, `o_power_read_entry`, and the uncorrectable flag of each |
| `gdb_top` | `o_grant_data`, `o_grant_last`, `o_grant_fallback` |

`gdb_burst_supervisor`, `gdb_frame_timer` and `gdb_power` leave no output
unknown. The unit test of `gdb_power` passed on its synthesized and on its
routed netlist (374,989 checks).

`make gate-level UNITS=gdb_top` takes the flat netlist of `gdb_top` from
`make synth` (585,488 cells, 112,304 flops, 266 RAM macros). The netlist
run was made before the SECDED code, on a tree whose RTL differs from that
of the netlist only in one supervisor expression split over two lines, and
whose synthesis gave the same figures. On that netlist the reset check (2,048 checks, with the same
three data outputs unknown as on the RTL), `top_smoke` (15 checks) and
`test_end_to_end` (`GATE_TOP_TESTS=test_end_to_end`, 115 checks) passed, in
22 minutes at two simulator threads on a loaded machine. The other rows of
the following table ran on the netlist of an earlier tree, before the
traffic monitor's activation release and this release's copy hold and
supervisor changes (592,148 cells), next to the same tests on the RTL of
that tree. There the two tests of the default list took 23 and 44 minutes
at one thread, and `test_random` took 35 minutes at three threads.

| Test | Testbench | Result on the netlist | Result on the RTL |
| --- | --- | --- | --- |
| `top_smoke` | Unit test, one port and one grant | 15 passed, 0 failed | 15 passed, 0 failed |
| `test_end_to_end` | Top-level, four ports, six frames of lists against the model | 115 passed, 0 failed | 115 passed, 0 failed |
| `test_reset_mid_traffic` | Top-level, resets under traffic and register reads after them | 142 passed, 0 failed | 142 passed, 0 failed |
| `test_random` on seed 1 (`GATE_TOP_TESTS=test_random@1`) | Top-level, random configurations of four ports and seven commits | 169 passed, 0 failed | 169 passed, 0 failed |

`make gate-level GATE_FROM=routed UNITS=gdb_top` takes the routed flat
netlist of the Layout table (commit 08ec48e, 703,040 cells) instead. On it
the reset check left the same three data outputs unknown as on the RTL
(2,048 checks), `top_smoke` passed (15 checks), and with
`GATE_TOP_TESTS="test_end_to_end test_random@1"` `test_end_to_end` passed
(115 checks) in about 60 minutes at three simulator threads on a loaded
machine. `test_random` on seed 1 ran 327,375 cycles on the routed netlist,
through four commits and their lists with no failed check, and stopped at
its first forced missed deadline, whose record hold needs ports of the
solver that the flat netlist does not keep (see below). A second run with
the forced misses off (`TEST_ARGS_test_random=+STALL_PCT=0`) did not finish
in the session.

The netlist is flat, so the top-level testbench is built without the hook
that holds the solver's record ready (`GDB_NETLIST`), and stops a test at
its first request for a stall. `test_fallback_missed_deadline` and
`test_ranging` stall a solve through the hook, so they do not run on the
netlist. In a netlist copy with one gate of `o_grant_data` inverted,
`top_smoke` failed on the grant word (14 passed, 1 failed), so the netlist
run does see the streamed grants.

## Known issues

The list below holds every test that fails, every missed target, every
check that is not run and every weakness that is known. CI passes with them.

| Item | Reason |
| --- | --- |
| The synthesis path reports of `gdb_top` miss, and its layout estimate is thin | `make synth` on the RTL of this tree (commit 301c0e0) gives +1.1 ps on the layout estimate, which the target judges, and -362.0 ps in the synthesis path reports (second timing run: setup +279.0 ps, hold +29.8 ps), the worst on the placer's window FIFO read index to the hint RAM's read address. On the RTL of commit dc985d5 it gave +0.9 and -243.5 ps, on that of commit 5f8341c +13.1 and -265.4 ps, and before the SECDED code +44.4 and +210.1 ps. The path reports miss in the occupancy RAMs of the report ingress, from the read of the in-flight and demand RAMs into their own write data, and on commit 5f8341c also from the placer's window FIFO read index to the read address of the ingress hint RAM, whose last gate drives 32 macro pins. The groups are listed under Size by unit. The RTL was not changed for them, and no layout of the whole block has timed them (Layout) |
| Reset input timing rests on an assumed synchronizer placement | The flat layout of `gdb_top` builds and times the reset tree with every other path, and its worst slacks (WC setup +253.3 ps, hold +15.9 ps at BC) bound the reset paths too. The earlier flat layout, read by path kind, gave from `i_rst_n` a WC setup slack of +801.8 ps to flops and +172.7 ps to outputs, and +94.2 ps of hold. These rest on the input delay of a tenth of the period in `syn/gdb_top.sdc`, that is on a reset synchronizer at the block's edge |
| The whole block was not laid out with the SECDED code | The Layout table gives `gdb_top` as laid out before the SECDED code, which changed its RTL. Every unit whose RTL the code changed was laid out again on this tree and met every criterion. The whole block was not laid out on this tree, and `make pnr UNITS=gdb_top` would now refuse it, because its 679,382 cells after synthesis on this tree exceed the limit of 600,000 (`LAYOUT_MAX_CELLS`) |
| The solver's equivalence lets an x of its reference take any value | With the SECDED code the write-back and debit FIFOs of the solver hold five entries, and the reference written from the RTL gives x where their 3-bit read index would pass the end. With every value of such an x to be matched, `make equivalence UNITS=gdb_solver` gave no answer on the routed netlist after 731 s, and the same job run by hand gave none on the synthesized netlist (802 s) nor with the reset named (at its budget of 1,800 s). With such an x taken as any value the routed netlist was proved equivalent in 44 s. The proof therefore says nothing of the read data in a state whose read index is past the fifth entry. The index is reset to zero and wraps after the fifth entry (`gdb_fifo`), so no such state follows a reset, but that rests on reading the RTL and not on the proof |
| The SLA banks of `gdb_regs` stay single-port macros, one set per port and bank | They take 224 macros with the SECDED code and took 96 before it. The credit engine and the commit walk read them in the same cycles and neither can wait, so one merged RAM cannot serve them, and two merged copies in register files would take 192 macros (specification, section 6.11). The ONU live state also stays in flops, because seven readers take it in parallel |
| `gdb_top` holds 412 RAM macros, 146 more than before the SECDED code | The check bits widen every RAM. The SLA banks went from 96 to 224 macros of 512 by 8 bits, and the ONU and window tables from 14 to 28 register files and the fallback copies from 4 to 8 (Size by unit). Before the code, the ONU and window tables, which had been flops, took 14 register files, the fallback ONU copies 4 and the phase table 8. The credit, occupancy, list, estimate, grant-list and counter RAMs of the other units stay one per port, because their readers or writers serve the four ports in the same cycles (specification, section 6.11), so no merge lowered the count |
| Every commit walk holds a fixed slot of 10,000 cycles | The slot makes the swap frame follow from the request cycle (specification, section 6.4), at the cost of up to 10,000 cycles on every commit. The longest walk, with 128 frame phases, takes 9,133 cycles (`tb_regs`) |
| The placer's absence of truncation under the free capacity is not proved, and its list properties only to depth 17 | Non-overlap and the frame bound are proved without a bound (`fv_placer_overlap.order`). For truncation the proof wrapper holds invariants of the capacity left (cursor, records held, reserved items and split losses ahead, entries still to come). 1-induction over them gave no answer in 18 minutes, with the order invariants assumed it reached its 25-minute time-out, and PDR had proved 11 of 37 assertions after 20 minutes, on a loaded machine. These two attempts are the misses, and no capacity task is in `make formal`. The list properties stay bounded at depth 17, short of the first complete list at step 19. Simulation checks truncation and overflow through the placer's assertions. The solver's abort is not proved formally |
| The tests force every missed deadline through a testbench hook, and the solve budget rests on measurement | Commit check 1 places every cutoff at least 4,000 cycles after the frame start and 6,000 before the deadline (specification, section 6.5), so the configuration copy, held FIFO words and poll sweep of a frame start end before the cutoff. In `test_swap_frame_deadline`, four aligned ports whose banks all swap at one frame start, with full solves, cutoff 4,000 and deadline 10,000, the last solve ended 4,816 to 4,932 cycles after the cutoff on three seeds. No legal configuration was seen to miss a deadline, but the specification bounds neither the placer's tail before a list completes nor the copies of a swap frame after four ports missed their deadlines in Gather in one frame (4,242 cycles against the 4,000), so the budget is measured, not proved. The fallback tests hold the solver's record ready and the placer's record valid low from the testbench |
| A solve abandoned in Gather walks on across its port's bank swap | The walk of a solve abandoned at the deadline runs to its end (specification, section 8.9), up to 258 entries past the next frame start, and the swap waits only for the list's completion or abandon. Entries walked after the swap are judged on the new bank, so an allocation whose ONU the commit changed can be unlinked with its demand at a cycle the ports do not show. It needs a deadline missed in Gather, and no test makes one at a swap |
| A latency-critical or fixed window of a dozing or sleeping ONU is a placeholder outside its wake windows | The requirements give a sleeping ONU grants only in its wake windows, and the specification makes such an ONU ineligible outside them unless a report or a host request has woken it (sections 10.4, 14.1 and 14.2). A hint alone does not wake it, so a hinted window of such an ONU is not granted in those frames. The host decides the power state. Found in the design review (row L1) and not changed |
| A fallback list ignores the hints of its own cutoff | A list published as fallback reissues the windows of the last good list with their latency-critical sizes (specification, section 11.4), so the hints latched for the abandoned cutoff size no grant, and a hint of an earlier frame sizes one again. It needs a missed deadline. Found in the design review (row L3) and not changed |
| The hint-dropped count leaves out hints that are stored unchecked | A hint of the next frame's cutoff and one checked during its port's configuration copy are stored without the window check (specification, section 7.10), so such a hint for an allocation without a latency-critical window is never counted, and whether a wrong hint is counted depends on when it arrives. Found in the design review (row L5) and not changed |
| A report stream valid in every cycle holds back the activations of every port | An activation is taken only in a cycle in which its port's report valid is low, and the traffic monitor has one offer for all ports (specification, section 7.5), so a framer that offers a report in every cycle on one port stops the activations of all four. No test holds a report valid that long |
| A full list after the latest deadline streams into the next frame | The deadline rule leaves 256 cycles after a deadline of 38,624, and a list of e entries is offered within e + 8 cycles after the deadline (specification, sections 6.5 and 11.2), so the last entries of a full list can be offered in the first 8 cycles of the frame that it governs. No test streams a full list from that deadline |
| The end of the usage-event hold is bounded, not fixed | The specification (section 12.3) holds every event taken from the cutoff cycle to the cycle before the earliest arrival of the last walk entry that reads an estimate, and applies every event taken after the deadline or the first cycle without sync at once, unless a solve abandoned in Gather still walks. The reference model ends the hold at the earliest end and accepts an estimate read that misses a trailing part of the events taken from the cutoff on, until 36 cycles after the deadline. A block that ended the hold within about 40 cycles of the deadline would offer the activations of the held events later than the model does, and the model does not follow a hold past the deadline. No test makes Gather run that late. `test_traffic_monitor` sends three usage events from the cutoff cycle in four frames, and the model held all 12 for certain. No planted fault has shown that the test catches a block that does not hold them |
| A report behind a poll sweep and a host power write may meet in either order | The specification (sections 7.7, 7.12 and 14.2) lets a poll sweep spend at most one cycle without a visit for each group of 32 allocations. A word that waits behind a sweep, such as a report held through an SLA copy, therefore leaves the FIFO in a window of 17 cycles, and a host power write of its ONU in that window may meet the report's wake in either order. The sweep's RTL spends at most one such cycle in a sweep, when the word applied in its start cycle links the allocation that the start picked, and write-back words never link. `make formal` proves the bound, in total and for each group, at 64 allocations (`fv_ingress_poll_sweep`), assuming that no frame start or bank swap meets a running sweep. That assumption rests on reasoning about the frame timing, and with one of them allowed a bounded run found two such cycles in one group. `gdb_ingress_poll` asserts both bounds in every simulation. The ingress unit test met 2 such cycles, and `test_power_write_after_copy`, `test_swap_sweep_onu`, `test_wake_during_copy`, `test_polls_while_asleep`, `test_poll_drained_allocation` and `test_random` on seeds 1 and 3 met none. `test_power_write_after_copy` writes the power state in each cycle from two before to two after the window, in 42 commits and 4 frames without a commit, and the block wrote every wake one cycle after the test's earliest cycle. In all 46 sweeps of that test the block wrote the first word behind the sweep in the specification's earliest cycle, so that one cycle does not come from the sweep. It may be an offset between the cycle the test gives for a host write and the cycle the block applies it, and it was not traced further. The reference model accepts either order and learns it from the `awake` flag, which the tests read after the window, and a cutoff that finds the order open fails. `test_random` on its eight seeds and four more had no power write inside a window, so only the directed test reaches the open order |
| `test_random` has not passed its 10,000 frames with reconfiguration | `make stability-random` ran ten seeds of 1,000 frames (10,000 frames, +RESET_PCT=2) on commit d027296, at one simulator thread each in about 30 minutes. Eight seeds passed. 230,849 checks passed and 4 failed, on two seeds, one point each. Seed 3 found the ranging result accepted in the cycle before a cutoff and applied after its solve, which the register unit now writes in the cutoff cycle (`test_ranging_cutoff`). Seed 7 failed its check of a host power write against a report wake, where the block was right (specification, sections 5.1 and 14.2): after the SLA copy of port 0, a sleep write that cleared ONU 1's awake flag ended 15 cycles after a first wake and 4 cycles before a second wake of the same ONU behind the same sweep was written, and a read ended by `PREADY` in the cycle after that write returned awake 0, as the value of the cycle before. The reference model had applied the second wake already and closed the open order of the first, and it also takes a host write's cycle as its `PREADY` edge rather than the cycle before. Neither model point is mended. On the RTL of this tree (commit 301c0e0) `make stability` was stopped after 400 to 900 frames of each seed (6,500 frames). Seed 7 failed the same check of ONU 1's awake flag after a host power write on port 0, in the same cycle, and no other check failed. Seed 3 ran 700 of its 1,000 frames (20,299 checks) without a failure. The frame of its earlier failure was not recorded, so whether it was reached again is not known. The random test's eight seeds of `make test` pass |
| The reference model judges a held solve late from the record hold alone | A solve that the model has not written back and whose records the testbench holds in its deadline cycle publishes the fallback at the deadline (sections 11.3 to 11.5), also when its complete and fallback lists are both empty. The model delays a solve that is running when a hold starts by the whole hold, even one whose records had all gone out, and it does not time a delayed solve closely enough to tell whether one whose deadline falls within 6,000 cycles after the hold completes. `test_random` therefore holds only with the solver idle for 1,000 cycles and cancels such holds. It misses the deadlines of two or three ports in one hold and publishes empty fallback lists, and `test_fallback_empty_late` and `test_fallback_two_ports` check both cases directly |
| Port timing of the laid-out blocks rests on a virtual clock | The ports of `gdb_top` and of each unit laid out on its own are timed against a virtual clock that follows the tree, from global routing on in a timing mode of its own for each corner. A neighbouring block is not modelled beyond its port delays |
| Gate-level scope | The reset checks of the routed `gdb_regs`, `gdb_report_ingress`, `gdb_solver` and `gdb_traffic_monitor` were made on this tree, and every other netlist run on a netlist of the tree before the SECDED code. The netlist runs of `make gate-level` are at zero delay and take no delays from layout, so they check the logic of each netlist and not its timing. Every unit of the layout table and `gdb_top` leave reset with every output that the RTL sets known. The unit tests on netlists are `gdb_power`, which passes on its synthesized and routed netlists, and `top_smoke`, which passes on the netlist of `gdb_top`. The other unit tests set parameters of the unit or bind assertions into its inner modules, so they do not run on a netlist as they are. The `gdb_grant_output` test passed on its netlist in a diagnostic run, from a copy of the testbench without the parameter override and the bound assertions (22,978 checks). Of the top-level tests only `test_end_to_end`, `test_reset_mid_traffic` and `test_random` on seed 1 have run on the netlist of synthesis of `gdb_top`, and `test_end_to_end` on its routed flat netlist, with `test_random` on seed 1 there up to its first forced missed deadline (Gate level). `test_fallback_missed_deadline` and `test_ranging` cannot run on it, because their stall of a solve forces ports of the solver and the placer, which the flat netlist does not keep. The testbench stops them at the stall |
| The supervisor's drain bound of 1,100 cycles is shown by reasoning only | Section 15.4 bounds the drain after a sync loss or disable at 1,100 cycles, from the FIFO depth and two list walks with their bursts. An assertion checks it in every simulation. The longest drain in the supervisor unit test was 59 cycles, and no test builds the worst case of full lists and a full FIFO |
| The power of the RAM macros is the platform's placeholder | The fake macros' Liberty views charge clock energy at every edge whatever the enables, add 129 uW of leakage each and have no sleep state, so the macro share of `make power` does not show RAM sleep |
| Power hardly follows activity | Flops are clocked in every cycle behind load enables (specification, section 14.3), and no clock is gated. Under `make power`, `gdb_power` fell from 0.907 to 0.905 mW and `gdb_solver` from 11.08 to 11.07 mW between all and a tenth of allocations active, while the solve activity fell from 19.27% to 5.33% of cycles, so the clock tree and the flops' clock pins take nearly all of the power outside the macros. Clock gating inserted by synthesis from the load enables has not been tried |
| The placer's own timing estimate varies between synthesis runs | `make synth TOP=gdb_placer` passes with +75.4 ps on the layout estimate, on the input-to-output path from the solve port through the port decode to the ONU read index (path reports +142.2 ps, second timing run: setup +399.1 ps, hold +44.3 ps). Three runs on RTL of this tree that did not change that path gave +45.0, +128.7 and +17.4 ps, so the figure follows synthesis more than the RTL. With the SECDED code it gave +37.1 ps, from the solve port to `o_hint_read` (path reports +52.7 ps, second timing run: setup +351.1 ps, hold +44.3 ps). The window walk's FIFOs keep their epoch tags |
| The flat `gdb_top` has no equivalence proof | Every unit's routed netlist is proved equal to its RTL, but `make equivalence UNITS=gdb_top` gives no answer on the flat netlist. The RTL reference keeps the 16 `fakeram_512x8` macros of the SLA size column as black boxes, while synthesis of `gdb_top` removes them, because no unit reads the size column after the commit, and the checker stops at a box with no partner (exit 2 after 28 s). With those cells dropped from both designs (`ignored_cells`), their read data are undriven in the reference and still compared, and the job is refused (exit 4). Neither run reached the proof, and the second setup is not kept. A reference that drops the unread column as synthesis does, or a build of the column that keeps it read, is still to be found |
| Layout steps before global routing time the slow corner alone | The flow loads the WC libraries alone, and the hook that makes a timing mode for each corner runs from global routing on. The repair at the end of clock tree synthesis is skipped (`SKIP_CTS_REPAIR_TIMING=1`), because in one mode it would pay the gap between the two corners' trees at every port, so setup and hold are first repaired on global routes. The hook was tried on `gdb_credit_engine` and then used for every row of the Layout table |
| Code repeats itself in places | The duplicates check lists, among others: the reduced-ONU register test harness, which repeats about 90 lines of the register unit test's harness; the macro catalogue and selection functions, repeated in the three RAM wrappers; the three wrapper unit tests, which share their drivers; drain cases of the supervisor unit test; and the poll sweep proof wrapper, which repeats the 11 lines of the sweep's count of cycles without a visit so that the proof and the simulation assertion count alike. With the SECDED code it also lists the injection target decode of the register unit's code block, which repeats one shape per RAM kind; the drivers of the three wrapper tests; the read and scrub plumbing of the one-read one-write and masked wrappers; the table store's RAM and scrub modules; the scrub, injection and error port lists of the units (credit engine and traffic monitor alike); and their wiring in `gdb_top`. The error flag assertions of the three wrappers, which judge a decode stage's flags in the cycle after each load, repeat one block as well. The ingress test's second harness for hints (`tb_ingress_hints`) repeats the signal declarations and port list of the report ingress from its ECC harness and the reset and clock blocks of other unit tests. None was merged |
| No fan-out limit binds the layout | Neither the libraries nor the constraints set one, so the check lists the largest fan-out of a signal net (64 in the final `gdb_top`) |
| `make power` has not run on the whole block or on four units | It takes any unit and `gdb_top`. It ran on the seven units of the Power table, on their layouts before the SECDED code, and on no layout of this tree. The run on the flat `gdb_top` was started and stopped before its netlist run, to leave the machine to the netlist tests and the CI run, the register unit's run was not made in the session, and the report ingress, traffic monitor and grant output had no routed layout in the build when the power runs were made, so the block and those four units have no power figure |
| The reference model does not follow every meeting and reader of the ingress RAMs | The model places its reads of the demand, flight, link and hint RAMs at the cycles of its solve and report steps, which are not exact, and takes every RAM to read in every scrub slot and every scrub write to be made unless a host write of the word drops it. It therefore does not see a read of a demand word in the landing cycle of its scrub write (specification, section 18.7), which in the block withdraws the write, counts the error once more on that read and once more on the next pass, and leaves `SCRUB_WRITES` unchanged until the retry. It also does not see a placer hint read that makes the hint RAM skip a slot, a hint store that drops its scrub write, or a report or write-back that reaches a scrubbed word and drops its write. The tests that check counts under traffic stop the slots while such a reader comes, place their flips where none comes, or poll the block's counts up to the model's. The model does not judge the placer's hint reads (sections 18.6 and 18.9), and no test places a flip in a hint word that the placer reads. The specification now gives the readers of a demand or flight word in the cycle of its write (section 18.5), that a rotation reads no link word (section 18.4), the demand, flight and kept entry words that a decision writes and with what data (section 18.4), and that the walk's demand and flight reads of a non-reporting entry count their errors (section 18.9). The reference model does not yet follow these points, and it does not encode the demand, flight or kept entry words again on a decision |
| The reference model counts a phase read only in a solve that runs | The specification counts every phase read of the solver in the error counters (sections 8 and 18.9). The model judges the phase entry only inside a solve that runs, so a phase read whose free capacity a later cutoff or abandon drops may not be counted by it. Whether any test meets that case was not checked |
| Two timing points of the reference model around copies and held ranging results | The model times each port's configuration copy by section 6.8 without the SLA reads of a solve abandoned in Gather that can delay it, so in such a frame a hint checked next to the last SLA copy word could be judged against a different end of the copy than the block's. It also applies a ranging result held through a solve at its estimate of the write-back end, while the specification applies it at the list completion or the end of the live hold (sections 5.5 and 13.4), so a read of `RANGING_RESULT` or of the ranging events in the cycles between could differ. Lists are not affected, and no test reads in that time |
| The solver unit test's settle model never draws its delay | `tb_solver` means to raise the monitor's settled level a random number of cycles after each cutoff, but its condition for loading the delay never holds, because the solver's busy output already includes the cutoff, so the level only follows the Gather phase. The level of the ingress's applied words is modelled with a random delay and works |
| Three points of the report ingress found by reading its RTL are not settled | A report whose flight words are already 0 skips its flight write, so a corrected error in that word stays until the scrub or a later write reaches it, and section 7.3 does not say whether the word is written. `o_ram_active` is high in the cycle of a rotation that touches no RAM, which the condition table of section 7.15 allows and its sentence on cycles without a RAM access does not. A flight word read in the cycle of its write returns the old word (section 18.5), which rests on the macro's simulation model alone: no wrapper assertion covers a RAM without a write stage, and the macro's own views were not checked. None of the three was simulated on purpose |
| Several SECDED tests check less than the test plan first asked | The test plan (section 7) gives for each SECDED test what it leaves out. Among them: `test_ecc_random` flips only words that no traffic reader reaches, so no datapath read of a bad word is made at random; `test_ecc_link_rebuild` drives a bad link but no bad kept entry, no reports held through the rebuild and no host power writes in the widened window; `test_ecc_cold_start` starts the macros from unknown contents, not random ones; and the design review's rows E1 (timing of the link decoder, given by `make synth` only), C4 (the cycle of the size column's scrub write), C11 (the header's address macros), C20 (the interval warning) and C21 (a datapath write between two flips) have no test |
| The RAM wrapper tests do not run under Verilator, so `make coverage` leaves them out | `tb_gdb_ram_sp`, `tb_gdb_ram_1r1w` and `tb_gdb_ram_1r1w_mask` drive eight code testers each from tasks that wait on clock edges. Under Verilator's timing they read wrong data from the first reads (with nonblocking drives) or stop advancing within 300 s (with blocking drives), while the same tests pass under the simulator in `make test` and the wrappers pass every top-level coverage run. The cause was not traced, and the three tests are kept out of the coverage runs (`COVERAGE_SKIPPED` in `dv/coverage.mk`), so the wrappers' lines are counted from the other tests only |
| Six error cover bins are missed | The cover point of each error group and outcome, sampled from the host's reads of the error registers, reaches every outcome of every group except a dropped scrub write outside the table group (groups 0 to 3, 5 and 6). The one scrub write that a test drops on purpose with its counts following the model is that of an SLA word in `test_ecc_random`, and the writes dropped under traffic in `test_ecc_scrub_meetings` are not counted there, because the model does not give them. `make coverage` reports the misses and does not fail on them |
| `test_target_stability` takes some of its expectations from the reference model | The eligibility of a dozing or sleeping ONU outside its wake window depends on its awake flag, which reports set and list completions clear (specification, section 14.2), so the test takes it from the model's walk. The superframe count that decides reservations and wake windows is also the model's, confirmed only modulo 16 by the frame tags. A fault that the block and the model share there would not be seen. Whether a frame's list is empty is also the model's judgement. The windows of such a frame are judged against the tables and the hints, but the absence of traffic grants in it rests on the model alone, and a frame with an empty fallback list is not judged window by window, as no streamed fallback is |
