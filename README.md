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
- Explicit unit enables and RAM sleep, with activity counters.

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
| `make stability` | The 10,000-frame runs of `test_target_stability` and of `test_random` on seed 1 (not in CI) |

## Measured results

The figures below are the requirements' targets and the values measured on
this tree. Each names the make target that measured it.

| Figure | Target | Measured | Target of measurement |
| --- | --- | --- | --- |
| Cycles from report cutoff to the last of four complete lists, all 2,048 allocations active and reporting | at most 16,000 | 4,728 | `make test` (`test_target_latency`) |
| Granted payload of the words left after overhead, quiet and latency-critical windows, 64 active ONUs per port at overload | at least 95% | worst list 99.48%, mean 99.65% | `make test` (`test_target_efficiency`) |
| Solver, credit engine and state RAMs enabled, all allocations active | at most 35% | 22.08% | `make test` (`test_target_activity`) |
| Same, a tenth of the allocations active | at most 6% | 6.58% (missed) | `make test` (`test_target_activity`) |
| Fixed or latency-critical grants missed or moved over 10,000 random frames | 0 | 0 (60,016 checks passed, run before the last two RTL changes, after which `make test` gives the same lists) | `make stability` |
| RTL line and branch coverage over the unit and top-level tests | at least 90% | lines 99.9% (4175 of 4181), branches 99.3% (1351 of 1360) | `make coverage` |
| Setup slack of `gdb_top` at the slow corner, 3,215 ps, synthesis layout estimate | at least 0 | +14.3 ps (second timing run: setup +393 ps, hold +32 ps) | `make synth` |
| Size of `gdb_top` after synthesis | none | 1,146,907 cells, 267,548 flops, 240 RAM macros, 235,621 um2 | `make synth` |

## Known issues

The list below holds every test that fails, every missed target, every
check that is not run and every weakness that is known. CI passes with them.

| Item | Reason |
| --- | --- |
| Activity with a tenth of the allocations active is 6.58%, against at most 6% (`test_target_activity`, listed as a known failure in `make test`) | Two attempts brought it from 8.42% through 7.01% (poll sweep visits only due allocations) to 6.58% (occupancy RAMs wake only for RAM accesses). The solver alone is enabled about 5.2% of cycles, because its walk scales with the linked allocations and the 64-cycle window scan precedes Gather. Overlapping the scan with Gather is the next step and is not built. The test's own configuration defines "a tenth active" (all allocations enabled, a tenth with traffic, polls every 16 frames), because the requirements do not |
| Timing margin of `gdb_top` is thin and rests on the synthesis layout estimate | `make synth` passes on the layout estimate (+14.3 ps), which a trial run through placement and clock tree matched on four units. The synthesis path reports, which assume unbuffered fan-out, still show -379 ps in the solver's level stage and -125 ps in the traffic monitor's estimate update. Layout has not been run on `gdb_top` |
| Reset feeds logic as data | Stream readies are gated by `i_rst_n` so that they are low in the first reset cycle, and the FIFOs gate valid and ready the same way. Synthesis times these paths from the reset input through its unbuffered tree (about -1.9 ns to the placer, -0.5 ns to the burst-event readies in the path reports). A registered reset, or an exception once the reset tree is built, has not been settled |
| `gdb_regs` is about 60% of the area | The ONU and window tables are kept as 128 x 32 and 64 x 64 flop arrays per copy and bank, at exactly the 4,096-bit limit of the RAM wrappers, so 56 copies of a 128 x 32 array are flops |
| Mutant M02 survives and is waived | The solver uses the guaranteed and the sharing ONU charges only as their sum, so moving one charge between them changes no output. No equivalence proof has been run |
| Placer formal proofs are bounded at depths 13 and 17, and the placer's absence of truncation under the free capacity is not proved | The runs did not converge, or did not pass depth 12 in ten minutes. Simulation checks the property through the placer's assertions. The solver's abort is not proved formally |
| A missed deadline can be forced only through a testbench hook | Four full solves end in about 4,700 cycles, inside the 6,000 cycles the commit reserves, so no legal configuration misses a deadline. The fallback tests hold the solver's record ready and the placer's record valid low from the testbench |
| The reference model still approximates the release of activations after a late write-back | Activations are released two cycles after the deadline and taken only in cycles without a report word, which the model follows exactly. A solve whose write-back ends after the deadline, or one abandoned in Gather at the deadline, delays the release to the cycle after the solver's busy falls, which no port shows, and the model takes that cycle from its cycle figures of the solve. The tests that force a missed deadline reach this case |
| A live-state write that lands while a fallback list streams | Entries not yet read see the new value. The specification does not hold such writes, and the tests do not exercise the case |
| Top-level tests for ranging, the traffic monitor and power wake (test plan rows 3.34 to 3.36) are not written | Their units have unit tests. `test_leftover_fill_overhead` could not be shown to reach an ONU without a grant of its own. The fill charge of such an ONU is checked on the reference model (its self-test, worked example 3) and by the random solves of the solver unit test, not by a directed test of the RTL |
| Cover points | 153 of 178 covergroup bins were hit in `make coverage`, 10 are excluded with their reasons in `dv/coverage_waivers.txt`, and 15 were missed (test plan, section 5.2). The run counted every frame pulse in place as misplaced, because the sampler read the timer one cycle late. The sampler was corrected afterwards and the run was not repeated. No top-level test issues ranging commands, stalls the burst-event or hint stream, drives a long sync pulse or disables a port in mid-frame |
| `test_random` has not run for 10,000 frames | `make stability` runs it, but the run takes hours and has not been made. `make test` runs six seeds of four frames each. Ranging commands, missed deadlines and reset are not part of its stimulus |
| `rtl/gdb_ingress_port.sv` holds about 660 lines of logic | It is over the house limit of about 600 lines, and the poll sweep should move into a module of its own |
| `make pnr`, equivalence of the routed netlist, the gate-level test and hold at the fast corner have not been run | These are release steps and are not built yet |
| Open specification questions | Whether a sleeping ONU's wake during a configuration copy goes to the copied ONU or the one in the active SLA entry, which profiles the supervisor uses when a commit lands while a frame is checked, and whether the ONU field of a usage event is range-checked in reduced builds |
