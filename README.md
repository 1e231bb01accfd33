# Tetrad-MBIST

Tetrad-MBIST is a packet-addressed memory test, diagnosis and repair subsystem for a 16-lane vector
processor tile, written in SystemVerilog. A tester reaches it through an IEEE 1149.1 TAP or a 32-bit
parallel test port. Every command travels as a CRC-protected packet over a ring of node routers to
per-array march sequencers and memory wrappers, and every answer comes back as a packet on the port
that asked.

```
   tck domain  |                              clk domain (425 MHz)
               |
 TAP --- async FIFOs --- framer T --+                                     +--> merge --> egress --+--> TAP
               |                    +--> inject --> node 0 --> ... --> node N-1                   |
 parallel port in ------ framer P --+       |     command and response channels                  +--> parallel port out
               |                            v
               |                     root controller, power scheduler
               |                            |  sideband: budget, grants, requests
               |
               |   node n: router, node controller, fail capture, 4 x (march sequencer + memory wrapper + SRAM)
```

The large build serves 64 arrays on 16 nodes and the small build 16 arrays on 4 nodes. The
specification is [doc/interface.rst](doc/interface.rst), the microarchitecture is in
[doc/design.rst](doc/design.rst), and the test plan in [doc/verification.rst](doc/verification.rst).
The register header for software is [include/tmb_regs.h](include/tmb_regs.h).

## Features

- IEEE 1149.1 TAP with IDCODE, BYPASS, a 34-bit PACKET register with per-scan word acceptance, and a
  STATUS snapshot that every capture reads whole, whatever the host does with TCK, crossing to the
  core clock through gray-coded FIFOs.
- A 32-bit parallel test port at one word per clock each way.
- One framer per port: sync hunt, header checks, CRC-32 at 32 bits per clock, sequence and duplicate
  rules, address checks, idle limit, error counters, one error response per bad packet and no other
  effect. Command packets are stored whole and checked before they are injected. Scan data packets are
  cut-through with a verdict on their tail. A packet of n words takes n + 2 clocks of its port.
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
  back after update, and a fuse controller with a compressed signature, (39,32) SECDED, two copies, program, verify and boot.
- Scan delivery to 8 chains per node at a quarter of the core clock, with a staged double buffer, one
  capture strobe for the whole block, loads of the next two patterns staged while captures wait, and
  MISR or compare unload.

The known issues, including the top-level tests that fail today, are listed in
[doc/known_issues.rst](doc/known_issues.rst).

## Running

```
make lint      # Verilator -Wall and slang on both builds
make elab      # synthesis read of both builds: no latch, loop, undriven or multiply driven net
make test      # unit benches, reference-model checks and the top-level suite
make coverage  # the same tests on coverage builds, then line, branch and cover-point figures of the small build
make formal    # the short list of formal proofs
make mutants   # every row of the mutant table against its test, its equivalence proof or its waiver
make model     # protocol models (outside CI)
make test-top-long  # long top-level runs that measure the targets, and the large build's other runs (outside CI)
make coverage-long  # coverage of the large build over the CI and long lists (outside CI)
make test-framer-long  # frame lock on 100,000 corrupted packets per port (outside CI)
make test-ra-long      # repair rate on 20,000 fault maps (outside CI)
make formal-long    # deeper and full proofs (outside CI)
make synth     # synthesis and timing of both builds (outside CI)
make pnr       # layout of the small build whole, its report and equivalence checks (outside CI)
make sim-checkers-ci  # the top-level CI list of the small build in the team's simulator (outside CI)
make gate-small       # the small build's netlist under one test and from X through reset (outside CI)
```

The test command is `.ci/run`, which installs what the checks need and runs lint, elab,
`make test COVERAGE=1` with `make coverage-report`, formal and every mutant row. `make test` alone runs
the same tests on plain builds. In CI the large build runs only the top-level tests of what the small
build lacks (its array shapes, 16 nodes, 128 chains and budget), so its coverage is measured by
`make coverage-long`. With 8 cores or more, lint, elab and the proofs run on one core beside
the tests, and the coverage report runs beside the mutants. In CI the frame-lock check runs on 5,000
packets per port and the repair-rate check on 4,000 maps; the figures below come from the long targets. The team's synthesis, layout, simulation and equivalence tools are
reached through [tools/](tools/README.rst), which also describes the simulator and gate-level runs.

## Measured results

| result | target | measured | make target |
|---|---|---|---|
| March C- on the 4,096-word array, large build | 10N+32 cycles from START | 10N+29 in both the raw view (diagnosis) and the repaired view (production), counted from the START packet's last word entering the port | `make test-top` (`march_c_budget`) |
| frame lock after 100,000 corrupted packets per port | 99.9% within 520 words | 100.000% on both ports, worst 509 words | `make test-framer-long` |
| repair rate on 20,000 random repairable maps | 99% of the exhaustive solver | 99.88% | `make test-ra-long` |
| repair rate through the whole flow at top level, large build | 99% of the exhaustive solver | 100.00% (320 of 320 repairable maps) | `make test-top-long` (`repair_rate_top`) |
| scan load with MISR unload, large build | 95% of the payload bits | 95.66% with 64-bit chains and 97.50% with 512-bit chains. With a READ_STATUS from the TAP as often as it carries one, 94.85% with 64-bit chains (missed, listed) and 97.45% with 512-bit chains | `make test-top-long` (`scan_efficiency`, `scan_efficiency_status_reads`) |
| full large-build run | 110% of the model's lower bound | 100.1% at budget 2048, 100.2% at 1000, 100.7% at 4096 | `make test-top-long` (`full_run_bound`) |
| setup at the slow corner, 2,353 ps, synthesis | no negative slack | large build missed by 37.7 ps in the redundancy intake, small build by 64.1 ps in the ring router (listed); layout estimates +9 ps and +49 ps, see doc/timing.rst | `make synth-large`, `make synth-small` |
| layout of the small build whole, 2,353 ps and 20,000 ps at the slow and fast corners | every net routed, no DRC violation, no negative setup or hold slack, routed netlist equal to the RTL | every net routed, 0 DRC violations, hold +15.38 ps (slow) and +13.03 ps (fast), setup +1,001.07 ps (fast), setup missed by 91.36 ps at the slow corner, equal to the synthesized netlist but not proved equal to the RTL (listed) | `make pnr` |
| line and branch coverage of the RTL over the benches and the top-level lists | 90% of lines and of branches in each build | small 99.00% of lines and 97.66% of branches over the CI list, 231 of 234 cover points hit and the rest listed as known misses; large 98.50% and 97.20%, 226 of 234, over its former CI list (`make coverage-long` not yet run) | `make coverage`, `make coverage-long` |

The scan figures were measured on the current RTL. The top-level repair rate and the full-run figures
come from the long list on the RTL before the latest changes to the framer, the TAP bridge, the march
sequencer, the memory wrapper and the merge table, and the layout figures from one run of
`make pnr` on that RTL, so neither has been measured on the current RTL. Layout runs on the small
build whole, which holds every unit and a slot built from SRAM macros; the large build is synthesized
and timed only.

The known issues are in [doc/known_issues.rst](doc/known_issues.rst).
