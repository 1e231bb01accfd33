# Tetrad-MBIST

Tetrad-MBIST 1.0 is a packet-addressed memory test, diagnosis and repair subsystem for a 16-lane
vector processor tile, written in SystemVerilog. A tester reaches it through an IEEE 1149.1 TAP or a
32-bit parallel test port. Every command travels as a CRC-protected packet over a ring of node routers
to per-array march sequencers and memory wrappers, and every answer comes back as a packet on the port
that asked. The large build serves 64 arrays on 16 nodes and the small build 16 arrays on 4 nodes.

```
   tck domain |                              clk domain (425 MHz)
              |
 TAP --- async FIFOs --- framer T --+                                       +--> merge --> egress --+--> TAP
 (status      |                     +--> inject --> node 0 --> ... --> node N-1                    |
  snapshot)   |                     |      |    command and response channels                      +--> parallel port out
 parallel port in ------ framer P --+      |                                      ^
              |                            v                                      |
              |        root controller: power scheduler, repair and fuse controller, scan capture
              |             |                   |                         |
              |             |  sideband         |  repair chain           +--> fuse macro (serial)
              |             |  (grants, budget, |  (every wrapper,
              |             |   capture strobe, |   registered per node)
              |             |   scan idle)      |
              |             v                   v
              |   node n: router, node controller, fail capture, redundancy analysis,
              |           scan unit (8 chains), 4 x (march sequencer + memory wrapper + SRAM)
```

The specification is [doc/interface.rst](doc/interface.rst), the microarchitecture is in
[doc/design.rst](doc/design.rst), the test plan in [doc/verification.rst](doc/verification.rst), the
timing in [doc/timing.rst](doc/timing.rst) and the proofs in [doc/formal.rst](doc/formal.rst). The
register header for software is [include/tmb_regs.h](include/tmb_regs.h).

## Features

- IEEE 1149.1 TAP with IDCODE, BYPASS, a 34-bit PACKET register with per-scan word acceptance, and a
  STATUS snapshot that every capture reads whole, whatever the host does with TCK, crossing to the
  core clock through gray-coded FIFOs.
- A 32-bit parallel test port at one word per clock each way.
- One framer per port: sync hunt, header checks, CRC-32 at 32 bits per clock, sequence and duplicate
  rules, address checks, idle limit, error counters, one error response per bad packet and no other
  effect. Command packets are stored whole and checked before they are injected. Scan data packets are
  cut through with a verdict on their tail. A packet of n words takes n + 2 clocks of its port.
- Egress reservations per port and per-port epochs, so a stopped reader never blocks the ring and a TAP
  reset drops stale answers.
- A ring of node routers with credit flow control on a command and a response channel, store-and-forward
  commands, cut-through scan data, multicast and a merge table for one answer per multicast.
- Node controllers that run the node commands in order: algorithm configuration, start in production or
  diagnosis mode and raw or repaired view, stop, resume, breakpoints by row or by vector register and
  element, status, fail records with peek and acknowledge, repair registers.
- March sequencers with up to 16 microcoded elements, four address orders, five data backgrounds,
  read-during-write on 1R1W arrays and retention pauses, at one operation per clock.
- Memory wrappers for single-port and 1R1W arrays (64 to 4,096 words, 16 to 144 bits, read latency 1 or
  2) with a registered test request, a two-entry spare-row CAM, two steered spare columns and a
  pipelined compare.
- Per-array fail FIFOs with slot reservation in diagnosis mode, stop by drain and exact resume, and
  saturating fail counters.
- A power scheduler at the root with a programmable budget and ranks, granting one array every two
  clocks.
- Redundancy analysis: must-repair lines and a failing-cell table per array during the test, then an
  exhaustive search over the six orders of spare types per node, pipelined one candidate per clock.
- A repair chain through every wrapper, registered at every node, loaded twice with a CRC check and read
  back after update, and a fuse controller with a compressed signature, (39,32) SECDED, two copies,
  program, verify and boot.
- Scan delivery to 8 chains per node at a quarter of the core clock, with a staged double buffer, one
  capture strobe for the whole block, a parked second capture so that loads go on while captures wait,
  and MISR or compare unload.

## Running

```
make lint      # Verilator -Wall, slang and the format check on both builds
make elab      # synthesis read of both builds: no latch, loop, undriven or multiply driven net
make test      # unit benches, reference-model checks and the top-level CI lists
make coverage  # the same tests on coverage builds, then line, branch and cover-point figures of the small build
make formal    # the CI list of formal proofs
make mutants   # every row of the mutant table against its test, its equivalence proof or its waiver
make model     # protocol models (outside CI)
make test-top-long     # long top-level runs that measure the targets, and the large build's other runs (outside CI)
make coverage-long     # coverage of the large build over the CI and long lists (outside CI)
make test-framer-long  # frame lock on 100,000 corrupted packets per port (outside CI)
make test-ra-long      # repair rate on 20,000 fault maps (outside CI)
make formal-long       # deeper and full proofs (outside CI)
make synth             # synthesis and timing of both builds (outside CI)
make pnr               # layout of the small build whole, its report and equivalence checks (outside CI)
make sim-checkers-ci   # the top-level CI list of the small build in the team's simulator (outside CI)
make gate-small        # the small build's netlist under two tests and from X through reset (outside CI)
```

The test command is `.ci/run`, which installs what the checks need and runs lint, elab,
`make test COVERAGE=1` with `make coverage-report`, formal and every mutant row. `make test` alone runs
the same tests on plain builds. In CI the large build runs only the top-level tests of what the small
build lacks (its array shapes, 16 nodes, 128 chains and budget), so its coverage is measured by
`make coverage-long`. In CI the frame-lock check runs on 5,000 packets per port and the repair-rate
check on 4,000 maps, and the figures below come from the long targets. The team's synthesis, layout,
simulation and equivalence tools are reached through [tools/](tools/README.rst), which gives their
versions and which tool runs each step.

Layout runs on the small build whole, which is the reduced size of the design. It holds every unit and
a slot whose array is built from SRAM macros. The large build is synthesized and timed only.

## Measured results

Each target is the requirements' figure.

| result | target | measured | make target |
|---|---|---|---|
| core clock at the slow corner, synthesis | 425 MHz (2,353 ps), no negative setup slack | met in both builds: large +167.7 ps, small +80.8 ps, no negative slack; synthesis's layout estimates +5 ps and +12 ps | `make synth-large`, `make synth-small` |
| layout of the small build whole, 2,353 ps and 20,000 ps at the slow and fast corners | every net routed, no DRC violation, no negative setup or hold slack, routed netlist equal to the RTL | every net routed, 0 DRC violations, setup +756.80 ps (slow) and +1,367.38 ps (fast), hold +34.47 ps (slow) and +17.62 ps (fast), synthesized netlist proved equal to the RTL and routed netlist to the synthesized one | `make pnr` |
| synthesized netlist of the small build | one top-level test passes, every control output known after reset from X | `smoke` and `diag_full_rate` pass, every control output known and boot done 2,334 clocks after reset | `make gate-small` |
| March C- on the 4,096-word array, large build | 10N+32 cycles from START | 10N+29 in the raw view (diagnosis) and the repaired view (production), counted from the START packet's last word entering the port | `make test-top` (`march_c_budget`) |
| frame lock after 100,000 corrupted packets per port | 99.9% within 520 words | 100.000% on both ports, worst 509 words | `make test-framer-long` |
| repair rate on 20,000 random repairable maps | 99% of the exhaustive solver | 99.88% | `make test-ra-long` |
| repair rate through the whole flow at top level, large build | 99% of the exhaustive solver | 100.00% (320 of 320 repairable maps) | `make test-top-long` (`repair_rate_top`) |
| scan load with MISR unload, large build | 95% of the payload bits | 95.66% with 64-bit chains and 97.50% with 512-bit chains. With a READ_STATUS from the TAP as often as it carries one, 94.85% with 64-bit chains (missed, listed) and 97.45% with 512-bit chains | `make test-top-long` (`scan_efficiency`, `scan_efficiency_status_reads`) |
| full large-build run | 110% of the model's lower bound | 100.1% at budget 2048, 100.2% at 1000, 100.6% at 4096 | `make test-top-long` (`full_run_bound`) |
| line and branch coverage | 90% of lines and of branches, and the test plan's cover points | small build 98.76% of lines and 97.61% of branches, 231 of 234 cover points hit and the 3 others listed as known misses; the large build's `make coverage-long` has not run (listed) | `make coverage`, `make coverage-long` |
| formal proofs | the properties simulation misses most easily, a bounded proof stating its depth | the 28 tasks of the CI list pass (depths in doc/formal.rst); in `make formal-long` 7 of 9 pass and 2 reached their time limits undecided on a loaded machine (listed) | `make formal`, `make formal-long` |
| mutants | 30 one-line faults, each killed or proved equivalent, at most two waived | 45 rows: 39 killed by their tests, 4 proved equivalent, 2 waived (rows that do not elaborate) | `make mutants` |
| CI time | half an hour on 8 cores, 90 minutes on 2 cores, at most 9,000 s of processor time | missed: on 2 cores 104 minutes and 11,723 s of processor time (test stage 4,275 s wall and 7,949 s processor, proofs 307 s and 608 s, mutants 1,567 s and 3,034 s); no whole run on 8 cores of the final lists (listed) | `.ci/run` |

Every figure comes from a run of the current RTL. The long list (`make test-top-long`) ran whole and
passed, 118 tests, with `scan_efficiency_status_reads` as its one known failure. The CI figures come
from one `.ci/run` on a clean clone pinned to 2 cores.

The known issues, with every missed target, unmet check and waiver, are listed in
[doc/known_issues.rst](doc/known_issues.rst).
