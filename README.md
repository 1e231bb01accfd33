# Tetrad-MBIST

Tetrad-MBIST 1.0 is a packet-addressed memory test, diagnosis and repair subsystem for a 16-lane
vector processor tile, written in SystemVerilog. A tester reaches it through an IEEE 1149.1 TAP or a
32-bit parallel test port. Every command travels as a CRC-protected packet over a ring of node routers
to per-array march sequencers and memory wrappers, and every answer comes back as a packet on the port
that asked. The large build serves 64 arrays on 16 nodes and the small build 16 arrays on 4 nodes.

```
       tck domain  :  clk domain (425 MHz)
                   :
 TAP pins <--> TAP <--> TAP bridge <------------------ TAP responses from the egress
               IDCODE  2 gray-coded FIFOs,
               BYPASS  status snapshot
               PACKET      |
               STATUS      v
                   :   TAP framer --------+
                   :                      | checked packets
                   :                      v
 parallel in ------:-> parallel framer -> injection ---- root commands ----> root controller,
                   :       |              |  ^                               power scheduler,
                   :       |  ring        |  | scan tails                    repair and fuse
                   :       |  commands,   |  | return                        controller ----> fuse macro
                   :       |  scan data   v  |                                  |    |
                   :       |           node 0 -> node 1 -> ... -> node N-1      |    |
                   :       |              ^        ^                ^   |       |    |
                   :       |              +--------+--- sideband ---+---|-------+    |
                   :       |              +--------+- repair chain -+---|------------+
                   :       |                                            |
                   :       | error responses and                        | node responses
                   :       v reservations of both framers               v
 parallel out <----:---- egress <------- one answer per command ------ merge
                           ^
                           +------------ root controller's responses
```

The injection sends each checked packet either to the root controller or round the ring, and scan
data returns to it after the last node. The sideband carries the budget, the grants and the capture
strobe to every node and the power requests and scan-idle flags back, registered once at each end.
The repair chain runs from the repair controller through every memory wrapper of every node and back.
Each node holds the units below.

```
 node n, one lane partition with four array slots

   ring in --> ring router --> ring out        (command and response channels)
                 |    ^   |
        commands |    |   +--> scan data --> scan unit --> 8 scan chains
                 v    | responses
              node controller <-------- fail records, counters ----------+
                 |       |                                               |
    start, stop, |       | RUN_RA                                        |
    breakpoints  |       +--> redundancy search <--- fail summary ---+   |
                 v                                                   |   |
      4 x (march sequencer --> memory wrapper)                       |   |
                                 |   ^                               |   |
                                 |   +-- SRAM, functional ports,     |   |
                                 |       repair chain                |   |
                                 +------ compare results ------> redundancy intake per array,
                                                                 fail capture with a fail
                                                                 FIFO per array
```

The specification is the [interface specification](doc/interface.rst), the microarchitecture is in
the [design notes](doc/design.rst), the test plan in [Verification](doc/verification.rst), the timing
in [Timing](doc/timing.rst), the proofs in [Formal proofs](doc/formal.rst), the protocol models in
[Protocol models](doc/protocol_models.rst) and the design review in
[Design review](doc/design_review.rst). The register header for software is
[include/tmb_regs.h](include/tmb_regs.h).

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
  reset drops stale answers, also after the epoch wraps.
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
- A power scheduler at the root with a programmable budget and ranks, granting at most one array every
  two clocks.
- Redundancy analysis: must-repair lines and a failing-cell table per array during the test, then a
  search of 24 candidate allocations (the six orders of spare types on both spares of each kind),
  pipelined one candidate per clock and 41 clocks per array.
- A repair chain through every wrapper, registered at every node, loaded twice with a CRC check and read
  back after update, and a fuse controller with a compressed signature, (39,32) SECDED, two copies,
  program, verify and boot.
- Scan delivery to 8 chains per node at a quarter of the core clock, with a staged double buffer, one
  capture strobe for the whole block, a parked second capture so that loads go on while captures wait,
  and MISR or compare unload.
- ECC-protected arrays (slot 2 of both builds): a (72,64) Hsiao code on functional accesses, an ECC
  test view, syndrome events into a per-node log with counts, a first-uncorrectable register, error
  injection, the commands SET_ECC, CLEAR_ECC and READ_ECC, and `irq_ecc`. Open points are in the
  known issues (ECC-protected arrays).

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
make sim-checkers      # a few top-level tests of the small build in the team's simulator (outside CI)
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

Layout runs on the small build whole, from one flow configuration and one constraint file. The small
build is the reduced size of the design. It holds every unit and a slot whose array is built from SRAM
macros. The large build is synthesized and timed at full size, and is not laid out.

## Measured results

Each target is the figure of the Tetrad-MBIST requirements (Targets, and Verification and sign-off),
or of the specification where it sets one (the March C- overhead and the bound of a full run). A target
with no recorded figure says so.

| result | target | measured | make target |
|---|---|---|---|
| core clock, synthesis of both builds at full size, slow corner | 425 MHz (2,353 ps), no negative setup slack | met: worst setup slack +141.7 ps in the small build and +145.0 ps in the large build | `make synth-small`, `make synth-large` |
| layout of the small build whole, `clk` at 2,353 ps and `tck` at 20,000 ps | every net routed, no router DRC violation, no negative setup or hold slack at the slow and fast corners, a minimum and maximum delay on every port, routed netlist equal to the RTL | met. 0 of 548,158 nets unrouted, 0 DRC violations, setup +776.83 ps (slow) and +1,344.30 ps (fast), hold +40.50 ps (slow) and +18.89 ps (fast), no port without both delays, synthesized netlist proved equal to the RTL and routed netlist to the synthesized one | `make pnr` |
| synthesized netlist of the small build (the netlist that was laid out) | one top-level test passes, every control output known after reset from X | met. `smoke`, `diag_full_rate` and `ecc_gate_traffic` (ECC functional traffic with injected single and double errors) pass, and the netlist leaves reset from X with all thirteen control outputs known, `irq_ecc` included, and finishes boot 2,334 clocks after reset. The large build's netlist has not been simulated | `make gate-small` |
| March C- on the 4,096-word array, large build | 10N plus at most 32 cycles from START to DONE, in both views | met. 10N+29 (40,989 cycles from the START's last word entering the port to `irq_done`) in the raw view in diagnosis mode and the repaired view in production mode | `make test` (`march_c_budget`) |
| repair rate on 20,000 random repairable fault maps from a fixed seed | at least 99% of the exhaustive solver | 99.88% (24 maps missed, each needing a failing spare line), on an earlier RTL whose redundancy search and bench are unchanged | `make test-ra-long` |
| repair rate through analysis, repair and rerun at top level, large build | at least 99% of the exhaustive solver | met. 320 of 320 solver-repairable maps repaired (100.00%), `repair_rate_top`, run alone after it reached the wall-clock guard in the last whole run of the long list (listed) | `make test-top-long` (`repair_rate_top`) |
| frame lock after 100,000 corrupted packets per port | at least 99.9% within two longest packets (520 words) | met as the bench counts, to the sync word of the first good packet accepted: 100.000% on both ports of the large build, worst 507 words on the parallel port and 277 on the TAP port. Counted to that packet's CRC word instead, 99.670% on the parallel port (worst 748 words), below the target (listed), and 100.000% on the TAP port (worst 284). Measured on an earlier RTL whose framers and bench are unchanged | `make test-framer-long` |
| scan load, large build, MISR unload | at least 95% of the bus's payload bits | 97.50% with 512-bit chains and 95.66% with 64-bit chains. With a READ_STATUS from the TAP as often as it carries one, 97.45% and 94.85% (missed, listed). Compare-mode unload is not measured. Both tests ran in the last whole run of the long list | `make test-top-long` (`scan_efficiency`, `scan_efficiency_status_reads`) |
| full large-build run | at most 110% of the model's lower bound, at the reset budget and two others | met. 100.1% at the reset budget of 2048, 100.2% at 1000 and 100.6% at 4096, `full_run_bound` in the last whole run of the long list | `make test-top-long` (`full_run_bound`) |
| lint, elaboration and tests | Verilator `-Wall` and slang clean, no unintended latch, loop, undriven or multiply driven net, every self-checking test passing | in the last CI run lint and elab passed and the tests passed 5,676 checks, with no known failure on the CI list. In the last whole run of the long list 192 of 195 runs passed, `scan_efficiency_status_reads` fails for the scan target above, and `repair_rate_top` and `tap_reset_pin_sweep_answers` seed 2 reached the 3,600 s wall-clock guard on a loaded machine (listed) | `make lint`, `make elab`, `make test` |
| line and branch coverage | 90% of lines and of branches, and the test plan's cover points | met. Small build in CI: 98.54% of lines (879 of 892) and 98.06% of branches (1,617 of 1,649), 300 of 303 cover points hit and the 3 others listed as known misses. Large build over the CI and long lists, on an earlier RTL (not repeated, listed): 98.17% of lines and 97.78% of branches (1,589 of 1,625), 291 of 295 points hit and 4 known misses | `make coverage`, `make coverage-long` |
| formal proofs | the properties simulation misses most easily, a bounded proof stating its depth | the 31 proofs of the CI list passed in the last CI run, the TAP epoch unit's among them (depths in Formal proofs, Results). Of `make formal-long`, all nine proofs passed on an earlier RTL whose asynchronous FIFO, ring router, merge table and framer are unchanged, among them `ring_router:path_small` to depth 16 in 638 s and `ring_router:tails_deep` to depth 20 in 550 s | `make formal`, `make formal-long` |
| mutants | 30 one-line faults, each killed or proved equivalent, at most two waived | 56 rows: 50 killed by their tests, 4 proved equivalent, 2 waived (rows that do not elaborate), in the last CI run | `make mutants` |
| protocol models | each model within five minutes | the ring model took 250 s of its 300 s limit (4,477,587 states) and the pipeline model 60 s (902,427 states), with `rumur` installed by the target. Both models' results are in Protocol models, Running the models. The models are unchanged since that run, and the ring model leaves out TAP resets and epochs | `make model` |
| CI time | half an hour on 8 cores, 90 minutes on 2 cores, at most 9,000 s of processor time | missed (listed). The last run took 47 minutes 7 s on 8 cores and 17,533 s of processor time, beside one other test job. A 2-core run was stopped after 112 minutes in its test stage, while the long list ran on the other six cores. The best whole 2-core run, before the ECC addition, took 80 minutes 6 s. Stage figures in Verification, Continuous integration | `.ci/run` |

The CI figures come from runs of `.ci/run` on clean clones, and the other figures from
the runs that the timing notes, the formal proofs document and the test plan describe. Every missed
target, unmet check, waiver and run not made is listed in [Known issues](doc/known_issues.rst).
