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

The specification is `doc/interface.rst`. The review findings and the tests
that cover them are in `doc/design_review.rst`, and the test plan is
`doc/test_plan.rst`. Tool versions and which tool runs each step are in
`tools/README.rst`.

## Tests and checks

CI (`.ci/run`) installs what it needs and runs these targets from the
repository root, which is also the command to use by hand:

    make lint elab mutants formal coverage test

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build `rtl/<top>.f`, the building blocks and a few parameter sets, and a Verilator build check of every testbench |
| `make test` | Every unit test in `dv/unit/<name>/` and every top-level test in `dv/tests/` under the simulator, on fixed seeds and in parallel |
| `make elab` | Synthesis reads each build and fails on any latch, combinational loop, undriven or multiply driven net |
| `make mutants` | The deliberate one-line faults of `dv/mutants/mutants.csv`, each on a copy of the tree against its unit test |
| `make formal` | The SymbiYosys proofs of `dv/formal/` |
| `make coverage` | Line and branch coverage of the RTL with Verilator over the unit and top-level tests |
| `make synth` | Synthesis of `gdb_top` (or `TOP=<unit>`) at the slow corner and 311.04 MHz, with a second timing run for hold (not in CI) |
| `make stability` | `test_target_stability` on seeds 1 to 6 and `test_random` on seeds 1 to 10, the 10,000 frames of each test split evenly over its seeds (1,667 and 1,000 frames), all 16 seeds side by side with one simulator thread each. `make stability-target` and `make stability-random` run one of the two tests (not in CI) |
| `make pnr` | Synthesis and layout of each unit of `UNITS` on ASAP7 with the stock OpenROAD flow scripts, and a check of the flow's reports (not in CI) |
| `make equivalence` | Equivalence of each routed netlist of `make pnr` with its RTL (not in CI) |
| `make gate-level` | The synthesized netlist of each unit (`GATE_FROM=routed`: the routed one) from unknown values through reset, compared with the RTL, the unit tests of `GATE_UNIT_TESTS` on the netlist, and with `UNITS=gdb_top` the top-level tests of `GATE_TOP_TESTS` on the netlist of `make synth` (not in CI) |
| `make power` | The routed netlist of each unit of `UNITS` (or `gdb_top`) in place of its RTL under `test_target_activity`, with the switching activity of the test's two measurement windows (all allocations active, a tenth active), and its power at the typical corner from the routed layout, with the share of the RAM macros and of the pins annotated from the run (not in CI) |

## Measured results

The figures below are the requirements' targets and the values measured on
this tree. Each names the make target that measured it.

| Figure | Target | Measured | Target of measurement |
| --- | --- | --- | --- |
| Cycles from report cutoff to the last of four complete lists, all 2,048 allocations active and reporting | at most 16,000 | 3,744 | `make test` (`test_target_latency`) |
| Cycles from report cutoff to the last of four complete lists, all 2,048 allocations active and reporting, every port's cutoff inside its SLA copy | at most 16,000 | 3,828 (3,748 in the plain frames of the same test, cutoff at word 300) | `make test` (`test_target_latency_sla_copy`) |
| Granted payload of the words left after overhead, quiet and latency-critical windows, 64 active ONUs per port at overload | at least 95% | worst list 99.48%, mean 99.66% | `make test` (`test_target_efficiency`) |
| Solver, credit engine and state RAMs enabled, all allocations active | at most 35% | 19.27% | `make test` (`test_target_activity`) |
| Same, a tenth of the allocations active | at most 6% | 5.33% | `make test` (`test_target_activity`) |
| Fixed or latency-critical grants missed or moved over 10,000 random frames | 0 | 0 in `test_target_stability`, 10,000 frames without reconfiguration on the RTL of this release (60,016 checks passed, 0 failed, about 95 minutes at one thread on a loaded machine). The random test's 10,000 frames with reconfiguration have not all passed, see Known issues | `make stability` |
| RTL line and branch coverage over the unit and top-level tests | at least 90% | lines 99.9% (4344 of 4350), branches 99.4% (1411 of 1420). Covergroup bins 167 of 178 hit, 10 excluded with their reasons and 1 missed (`awake_by_report`), in a run before the sampler was corrected to count a report's wake when the model applies it, which is now after the report leaves the FIFO. The corrected sampler has not had a coverage run | `make coverage` |
| Formal proofs at two ports and eight list entries | non-overlap and fallback progress proved | Non-overlap of the placer's bursts and their frame bound are proved without a bound (1-induction), for any spacing of solve starts and abandons. Fallback progress, the stream of each list to its end and the fallback mark are proved without a bound (PDR). The list properties are proved to depth 17 only, and the absence of truncation under the free capacity is not proved. The slowest proof took 227 s of its 900 s on a loaded machine | `make formal` |
| Setup slack of `gdb_top` at the slow corner, 3,215 ps, synthesis layout estimate | at least 0 | +29.7 ps (path reports +7.4 ps, second timing run: setup +509.7 ps, hold +29.8 ps). The margin is thin, see Known issues | `make synth` |
| Size of `gdb_top` after synthesis | none | 585,488 cells, 112,304 flops, 266 RAM macros, 159,412 um2 | `make synth` |

## Size by unit

The table below gives the size of `gdb_top` and of each unit built on its
own, before and after the ONU and window tables moved from flops into
register-file RAMs (specification, section 6.11). The "before" column was
measured on the tree before that change, and the "after" column on this
tree, which also holds the phase table of the solve and the registered
write ports of the table RAMs. Units whose RTL did not change were not
synthesized again. All figures come from `make synth` (`TOP=<unit>`, or
`TOP=units`), as cells, flops, RAM macros and area in um2.

| Build | Before | After |
| --- | --- | --- |
| `gdb_top` | 1,148,588 / 267,548 / 240 / 235,741 | 585,488 / 112,304 / 266 / 159,412 |
| `gdb_regs` | 749,091 / 191,830 / 96 / 139,568 | 150,630 / 27,630 / 122 / 58,517 |
| `gdb_solver` | 44,546 / 7,676 / 4 / 6,896 | 36,579 / 7,273 / 4 / 6,046 |
| `gdb_power` | 10,513 / 1,739 / 0 / 1,304 | 10,524 / 1,739 / 0 / 1,314 |
| `gdb_report_ingress` | 279,511 / 51,132 / 96 / 63,482 | not synthesized again |
| `gdb_grant_output` | 22,893 / 5,393 / 24 / 12,020 | unchanged |
| `gdb_traffic_monitor` | 47,329 / 9,945 / 16 / 10,773 | unchanged |
| `gdb_burst_supervisor` | 19,128 / 4,314 / 4 / 3,756 | 21,961 / 5,046 / 4 / 4,156 |
| `gdb_placer` | 10,789 / 2,722 / 0 / 1,568 | 10,783 / 2,722 / 0 / 1,569 |
| `gdb_credit_engine` | 4,819 / 708 / 16 / 5,058 | unchanged |
| `gdb_discovery` | 2,662 / 624 / 0 / 364 | unchanged |
| `gdb_frame_timer` | 224 / 41 / 0 / 30 | unchanged |

The `gdb_burst_supervisor` row was synthesized again after the unit's frame
tags and its checking after a sync loss changed. The tree before that
change gave 21,424 / 4,938 / 4 / 4,081, so the change added 440 cells, 104
flops and 61 um2. It was synthesized again after its drain was made to
continue through an acquisition, which added 97 cells, 4 flops and 14 um2
to 21,864 / 5,042 / 4 / 4,142. The `gdb_solver` row was synthesized again after
the Gather kept one ONU charge sum. The tree before that change gave
36,685 / 7,292 / 4 / 6,063, so the change took 106 cells, 19 flops and 18
um2 off. The `gdb_placer` row was synthesized before and after
its position and size widths were derived from its frame, with the same
figures, and again after it clears its FIFOs at every solve start. The `gdb_top` row was measured on the RTL of this
release. The report ingress changed after its last synthesis at full size
by the hold of its FIFO and poll sweep during an SLA copy, and was not
synthesized on its own again.

In `gdb_regs` the SLA banks take 96 single-port macros, the ONU and window
tables 14 register files, the fallback ONU copies 4 and the phase table 8.
The write stages of these nine ONU, window and fallback RAMs hold 1,227
flops. Before the change the ONU and window tables took 24 flop arrays of
4,096 bits and 32 of 2,048 bits.

## Layout

`gdb_top` is far past the 40,000 cells that one layout run takes, so it is
laid out unit by unit, each unit at full size where it fits and at a reduced
size, from its own parameters, where it does not. `make pnr` synthesizes
each unit as `make synth` does, takes the netlist through the stock OpenROAD
flow scripts for ASAP7 with `syn/config.mk`, and fails the unit on any miss
that `syn/check_layout.py` finds in the flow's reports. One configuration and
one constraint file (`syn/gdb_top.sdc`) serve every unit, with no timing
exception. Setup and hold are timed at the slow (WC) and fast (BC) corners of
the platform at 3,215 ps, and every port that a path reaches has its own
minimum and maximum delay. From the floorplan on, the virtual clock of the
port delays follows the built tree, so the ports of a unit are timed against
neighbours clocked as its own registers are. The tools of each step are
listed in `tools/README.rst`.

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

| Unit | Size taken | Cells | Macros | Setup WC | Hold WC | Setup BC | Hold BC | Router DRC | Routed nets | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `gdb_frame_timer` | Full | 317 | 0 | +1491.5 | +45.6 | +1815.4 | +20.3 | 0 | 351 of 351 | Equivalent (6 s) |
| `gdb_discovery` | Full | 4,401 | 0 | +463.1 | +25.0 | +809.9 | +20.1 | 0 | 4,662 of 4,662 | Equivalent (9 s) |
| `gdb_burst_supervisor` | Full | 26,535 | 4 | +463.1 | +31.2 | +801.4 | +19.1 | 0 | 28,130 of 28,130 | Equivalent (21 s) |
| `gdb_placer` | Full | 13,244 | 0 | +479.9 | +25.4 | +816.2 | +18.9 | 0 | 14,510 of 14,510 | Equivalent (36 s) |
| `gdb_grant_output` | Full | 29,296 | 24 | +625.8 | +30.7 | +864.3 | +19.1 | 0 | 30,426 of 30,426 | Equivalent (60 s) |
| `gdb_power` | Full | 11,486 | 0 | +141.2 | +30.0 | +714.9 | +20.2 | 0 | 11,759 of 11,759 | Equivalent (42 s) |
| `gdb_credit_engine` | Full | 8,708 | 16 | +562.9 | +27.2 | +846.4 | +20.3 | 0 | 10,221 of 10,221 | Equivalent (25 s) |
| `gdb_traffic_monitor` | `NUM_PORTS=2` | 25,485 | 8 | +732.3 | +28.7 | +920.9 | +19.6 | 0 | 25,720 of 25,720 | Equivalent (17 s), x of the reference free |
| `gdb_solver` | Full | 41,330 | 4 | +436.6 | +32.8 | +795.7 | +18.0 | 0 | 43,472 of 43,472 | Equivalent (146 s) |
| `gdb_report_ingress` | `PORTS=1 ALLOCS=256 ONUS=16` | 42,977 | 10 | +354.4 | +33.7 | +736.8 | +17.7 | 0 | 43,689 of 43,689 | Equivalent (39 s), x of the reference free |
| `gdb_regs` | `NUM_PORTS=1 ONUS_PER_PORT=16` | 55,553 | 29 | +535.0 | +31.2 | +798.4 | +17.7 | 0 | 56,729 of 56,729 | Equivalent (54 s), x of the reference free |

Every unit meets the layout criteria: every net is routed, the router
leaves no DRC violation, and no setup or hold slack is negative at either
corner, so no path goes back to the RTL. The sizes were chosen as follows.

| Unit | Reason for the size taken |
| --- | --- |
| `gdb_solver` | Synthesis for layout gives 35,909 cells, so it is taken whole |
| `gdb_traffic_monitor` | 44,804 cells at four ports, so it is taken at two |
| `gdb_report_ingress` | 47,503 cells at one port with 512 allocations and 16 ONUs, and 40,073 at 256 allocations and 32 ONUs. At 256 allocations and 16 ONUs it has 36,971 cells. Its kept, demand, flight and hint RAMs stay in 10 register files there, and only the next-link RAM (256 words of 9 bits) falls below the 4,096 bits under which the RAM wrappers use flops |
| `gdb_regs` | 90,601 cells at one port with 128 ONUs and 42,934 with 32. At 16 ONUs it has 35,179 cells and 29 macros (20 SLA, 4 CE, 2 window, 2 phase and 1 fallback), and its three ONU table copies of 8 words are flops. Allocations stay at 512, because the CE banks fall to flops below that. The ONU table stays in register files only with 256 ONUs over all ports, and the smallest such build has 84,870 cells |

`gdb_discovery` has 1,845 ports for about 3,000 cells, so its floorplan is
drawn at 20% utilization instead of 45% to give the pins room. In the routed
register unit the hold repair added 15,463 buffers and the placement 2,325
at its ports, so it holds 55,553 cells against 35,179 after synthesis. With
the platform's abstract the macro pins of `gdb_burst_supervisor`,
`gdb_credit_engine` and `gdb_traffic_monitor` left 719, 2,384 and 1,256
router violations, and with the corrected copy none. The four register
files of `gdb_solver` routed clean with either abstract. The row of
`gdb_traffic_monitor` was measured after its activation release changed,
the row of `gdb_report_ingress` after the hold of its FIFO and poll sweep
from a bank swap to the end of the SLA copy, that of `gdb_burst_supervisor`
after its frame tags and its checking after a sync loss changed, the row of
`gdb_regs` after its ONU indices were narrowed one by one for the reduced
size, and the other rows on the same RTL of their units.

### Gate level

`make gate-level` starts the synthesized netlist of a unit from unknown
values, holds the inputs at zero through 16 reset cycles and checks every
output for 256 cycles after, on the netlist and on the RTL under the same
testbench. For every unit of the layout table, on the synthesized and on
the routed netlist, every output that the RTL sets at reset was known. The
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
| `gdb_regs` | `o_onu_read_data`, `o_window_read_data`, `o_fallback_read_entry`, `o_power_read_entry` |
| `gdb_top` | `o_grant_data`, `o_grant_last`, `o_grant_fallback` |

`gdb_burst_supervisor`, `gdb_frame_timer` and `gdb_power` leave no output
unknown. The unit test of `gdb_power` passed on its synthesized and on its
routed netlist (374,989 checks).

`make gate-level UNITS=gdb_top` takes the flat netlist of `gdb_top` from
`make synth` (585,488 cells, 112,304 flops, 266 RAM macros). The netlist
run was made from the tree of the stability run, whose RTL differs from this
release only in one supervisor expression split over two lines, and whose
synthesis gave the same figures. On that netlist the reset check (2,048 checks, with the same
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
| Timing margin of `gdb_top` after synthesis is thin | `make synth` passes with +29.7 ps on the layout estimate and +7.4 ps in the synthesis path reports, which assume unbuffered fan-out (second timing run: setup +509.7 ps, hold +29.8 ps). The worst estimated path runs in the register unit, from the port register of the commit walk through a fan-out of 267 loads into the capacity sum of the walk. The worst reported path runs in the placer, from its first-entry flag through an adder chain into the ready of its staged FIFO. The worst paths move between units as the synthesis of the rest of the block changes: on the tree before this release's copy hold the worst path ran in the report ingress, from the allocation register of the write stage through fan-outs of 171 and 323 loads into the poll summary (+10.7 ps), and with the copy hold but without the supervisor's changes the estimate read +62.3 ps and the path reports -0.2 ps. A variant of the ingress that registers the hit of its in-flight bypass from the read address and applies the list insert last raised the ingress alone from +189.2 ps to +367.7 ps between registers (`make synth TOP=gdb_report_ingress`), but gave +48.2 ps on the layout estimate of `gdb_top` with the worst path moved into the solver, so it is not in this release. Every unit meets timing in its own layout, but `gdb_top` is not laid out whole, so the paths between units and the full-size fan-outs are not timed after layout |
| Reset input timing rests on an assumed synchronizer placement | `i_rst_n` reaches only flop resets and one gate at each stream ready, `o_grant_valid`, the APB response and `o_irq`, and `syn/gdb_top.sdc` gives it an input delay of a tenth of the period, on the assumption that the reset synchronizer sits at the block's edge. The reset tree is left to layout, which has not been run on `gdb_top` |
| The SLA banks of `gdb_regs` stay 96 single-port macros, one set per port and bank | The credit engine and the commit walk read them in the same cycles and neither can wait, so one merged RAM cannot serve them, and two merged copies in register files would take 192 macros (specification, section 6.11). The ONU live state also stays in flops, because seven readers take it in parallel |
| `gdb_top` holds 266 RAM macros, 26 more than before the table storage change | The ONU and window tables, which were flops, now take 14 register files, the fallback ONU copies 4 and the phase table 8. The credit, occupancy, list, estimate, grant-list and counter RAMs of the other units stay one per port, because their readers or writers serve the four ports in the same cycles (specification, section 6.11), so no merge lowered the count |
| Every commit walk holds a fixed slot of 10,000 cycles | The slot makes the swap frame follow from the request cycle (specification, section 6.4), at the cost of up to 10,000 cycles on every commit. The longest walk, with 128 frame phases, takes 9,133 cycles (`tb_regs`) |
| The placer's absence of truncation under the free capacity is not proved, and its list properties only to depth 17 | Non-overlap and the frame bound are proved without a bound (`fv_placer_overlap.order`). For truncation the proof wrapper holds invariants of the capacity left (cursor, records held, reserved items and split losses ahead, entries still to come). 1-induction over them gave no answer in 18 minutes, with the order invariants assumed it reached its 25-minute time-out, and PDR had proved 11 of 37 assertions after 20 minutes, on a loaded machine. These two attempts are the misses, and no capacity task is in `make formal`. The list properties stay bounded at depth 17, short of the first complete list at step 19. Simulation checks truncation and overflow through the placer's assertions. The solver's abort is not proved formally |
| A missed deadline can be forced only through a testbench hook | Four full solves end in about 3,750 cycles, inside the 6,000 cycles the commit reserves, so no legal configuration misses a deadline. The fallback tests hold the solver's record ready and the placer's record valid low from the testbench |
| The end of the usage-event hold is bounded, not fixed | The specification (section 12.3) holds every event taken from the cutoff cycle to the cycle before the earliest arrival of the last walk entry that reads an estimate, and applies every event taken after the deadline or the first cycle without sync at once, unless a solve abandoned in Gather still walks. The reference model ends the hold at the earliest end and accepts an estimate read that misses a trailing part of the events taken from the cutoff on, until 36 cycles after the deadline. A block that ended the hold within about 40 cycles of the deadline would offer the activations of the held events later than the model does, and the model does not follow a hold past the deadline. No test makes Gather run that late. `test_traffic_monitor` sends three usage events from the cutoff cycle in four frames, and the model held all 12 for certain. No planted fault has shown that the test catches a block that does not hold them |
| A poll sweep may spend up to 16 cycles without a visit | The specification (sections 7.7, 7.12 and 14.2) lets a poll sweep spend at most one cycle without a visit for each group of 32 allocations. A word that waits behind a sweep, such as a report held through an SLA copy, therefore leaves the FIFO in a window of 17 cycles, and a host power write of its ONU in that window may meet the report's wake in either order. `test_power_write_after_copy` writes the power state in each cycle from two before to two after the window, in 42 commits and 4 frames without a commit, and the block wrote every wake one cycle after the earliest cycle. No test drives a sweep that could need more cycles without a visit. The bound was read against the sweep's RTL only in part. A scan that picks an allocation which a word applied in the same cycle links (the last word before the sweep starts, or a write-back word during the sweep, if it links) leads to a visit that links nothing, and whether such visits can push a sweep past 16 cycles without a link has not been settled The reference model accepts either order and learns it from the `awake` flag, which the tests read after the window, and a cutoff that finds the order open fails. `test_random` on its eight seeds and four more had no power write inside a window, so only the directed test reaches the open order |
| The cover bin `awake_by_report` was missed in the last coverage run | The sampler counted the bin when the model showed the ONU awake in the cycle of the report's acceptance, and the model now writes the wake in the cycle after the report leaves the FIFO (specification, section 7.3). The sampler now counts the model's report wakes instead, and `make coverage` has not been run on it |
| `test_random` has not passed its 10,000 frames with reconfiguration | `make stability` runs them as ten seeds of 1,000 frames with one simulator thread each, about 5.5 hours of CPU time at 2 s a frame. In this tree's run the ten seeds were stopped after 69 to 178 frames each (1,002 frames in all, no check failed), so that the stability test and CI could finish in the time the machine had. On the previous release, seeds 1 and 7 of 1,250 frames passed, and the other six differed at points that were traced to the reference model and corrected since: the order of a report's wake and a host power write (sections 7.7 and 14.2, now checked by `test_power_write_after_copy`), the judgement of an activation's release (section 12.4, `test_activation_release_cutoff`) and the hold of a solve after a forced missed deadline (sections 11.3 to 11.5, `test_fallback_empty_late`, `test_fallback_two_ports`). A run of seed 3 with 24 frames and commit and live-write shares of 60%, which differed on the model of the previous release, passed on this tree (1,464 checks). `make test` runs eight seeds of four frames each, with ranging, live-state writes, forced missed deadlines and resets in part of them |
| The reference model judges a held solve late from the record hold alone | A solve that the model has not written back and whose records the testbench holds in its deadline cycle publishes the fallback at the deadline (sections 11.3 to 11.5), also when its complete and fallback lists are both empty. The model delays a solve that is running when a hold starts by the whole hold, even one whose records had all gone out, and it does not time a delayed solve closely enough to tell whether one whose deadline falls within 6,000 cycles after the hold completes. `test_random` therefore holds only with the solver idle for 1,000 cycles and cancels such holds. It misses the deadlines of two or three ports in one hold and publishes empty fallback lists, and `test_fallback_empty_late` and `test_fallback_two_ports` check both cases directly |
| The equivalence of `gdb_traffic_monitor` at `NUM_PORTS=2` lets an x of the reference take any value | The reference reads the estimate at a lane index past the two lanes, which gives x and which only the reduced size allows. Under the common job the checker gave no answer twice (exit 2 after 1,057 s, and at the budget of 1,500 s with the reset named). The job of this unit lets such an x take any value (Tools of the project, section 3.5), and `make equivalence` then passed in 52 s. The netlist is not compared where the reference is x |
| `gdb_top` is not laid out whole, and three units are laid out only at reduced sizes | `make pnr` refuses a block of more than 40,000 cells, so `gdb_top` (585,488 cells, `make synth`) is taken unit by unit and the paths between units are not laid out. `gdb_traffic_monitor` is taken at two ports, and `gdb_report_ingress` (279,511 cells at full size before the table storage change) and `gdb_regs` (150,630 cells, `make synth`) at one port. In these two units the RAMs below 4,096 bits fall to flops, so the next-link RAM of the report ingress and the three ONU table copies of the register unit are flops in their layouts, where the full size holds them in register files. The register unit is also laid out with 16 ONUs of live state in place of 128 per port. No size under the limit keeps the ONU table in register files, since that needs 256 ONUs over all ports and the smallest such build has 84,870 cells. The fallback copies of `gdb_regs` use `fakeregfile_64x64`, whose stripes start 72 nm from its pins and are taken as the platform gives them |
| The equivalence of `gdb_report_ingress` and `gdb_regs` at one port lets an x of the reference take any value | At one port the RTL reads per-port arrays past their end for port numbers that do not exist at that size, which gives x. The findings of the reference list 10 such reads in the report ingress and 28 in the register unit, all of arrays of one port, and the same 28 before and after the register unit's ONU indices were narrowed. Under the common job the checker gave no answer for either unit at the budget of 1,800 s. Their jobs let such an x take any value (Tools of the project, section 3.5), and `make equivalence` then passed in 39 s and 54 s. The netlist is not compared where the reference is x |
| Port timing in layout is at unit level | The virtual clock of the port delays follows each unit's own tree, so the ports of a unit are timed against neighbours with the same tree. One latency spans both corners, as the router warns, so the port paths read somewhat worse than they are. The paths between units are not timed in any layout |
| `gdb_grant_output` ends the flow with 8 pins over the slew limit | The check lists slew and capacitance figures but does not fail on them, since the layout criteria do not name them |
| Gate-level scope | The netlist runs of `make gate-level` are at zero delay and take no delays from layout, so they check the logic of each netlist and not its timing. Every unit of the layout table and `gdb_top` leave reset with every output that the RTL sets known. The unit tests on netlists are `gdb_power`, which passes on its synthesized and routed netlists, and `top_smoke`, which passes on the netlist of `gdb_top`. The other unit tests set parameters of the unit or bind assertions into its inner modules, so they do not run on a netlist as they are. The `gdb_grant_output` test passed on its netlist in a diagnostic run, from a copy of the testbench without the parameter override and the bound assertions (22,978 checks). Of the top-level tests only `test_end_to_end`, `test_reset_mid_traffic` and `test_random` on seed 1 have run on the netlist of `gdb_top`, which is the netlist of synthesis because `gdb_top` is not laid out whole. `test_fallback_missed_deadline` and `test_ranging` cannot run on it, because their stall of a solve forces ports of the solver and the placer, which the flat netlist does not keep. The testbench stops them at the stall |
| The supervisor's drain bound of 1,100 cycles is shown by reasoning only | Section 15.4 bounds the drain after a sync loss or disable at 1,100 cycles, from the FIFO depth and two list walks with their bursts. An assertion checks it in every simulation. The longest drain in the supervisor unit test was 59 cycles, and no test builds the worst case of full lists and a full FIFO |
| The power of the RAM macros is the platform's placeholder | The fake macros' Liberty views charge clock energy at every edge whatever the enables, add 129 uW of leakage each and have no sleep state, so the macro share of `make power` does not show RAM sleep |
| Power hardly follows activity | Flops are clocked in every cycle behind load enables (specification, section 14.3), and no clock is gated. Under `make power`, `gdb_power` fell from 0.907 to 0.905 mW and `gdb_solver` from 11.08 to 11.07 mW between all and a tenth of allocations active, while the solve activity fell from 19.27% to 5.33% of cycles, so the clock tree and the flops' clock pins take nearly all of the power outside the macros. Clock gating inserted by synthesis from the load enables has not been tried |
| The placer's own timing estimate is thin after the FIFO clear | `make synth TOP=gdb_placer` passes with +5.1 ps on the layout estimate (before the clear: +74.2 ps), on the input-to-output path from the solve port through the start decode to the hint read. The path reports gain (+174.1 ps) and the setup slack is +373.5 ps. The epoch tags of the placer's FIFO entries are kept as a second check at the FIFO heads, although the clear makes them redundant |
