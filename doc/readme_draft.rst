Tetrad-MBIST
============

Tetrad-MBIST is a packet-addressed memory test, diagnosis and repair subsystem for a lane-sliced
vector processor tile, written in SystemVerilog. A tester reaches it through an IEEE 1149.1 TAP or a
32-bit parallel test port. Every command travels as a CRC-protected packet over a ring of node routers
to per-array march sequencers and memory wrappers, and every answer comes back as a packet on the
port that asked. The large build serves 64 arrays on 16 nodes and the small build 16 arrays on 4 nodes.

::

     tck domain  |                                clk domain (425 MHz)
                 |
   TAP --- async FIFOs --- framer T --+                                        +--> merge --> egress --+--> TAP
   (status       |                    +--> inject --> node 0 --> ... --> node N-1                      |
    snapshot)    |                    |      |    command and response channels                       +--> parallel port out
   parallel port in ------ framer P --+      |                                       ^
                 |                           v                                       |
                 |        root controller: power scheduler, repair and fuse controller, scan capture
                 |             |                   |                        |
                 |             |  sideband         |  repair chain          +--> fuse macro (serial)
                 |             |  (grants, budget, |  (every wrapper,
                 |             |   capture strobe, |   registered per node)
                 |             |   scan idle)      |
                 |             v                   v
                 |   node n: router, node controller, fail capture, redundancy analysis,
                 |           scan unit (8 chains), 4 x (march sequencer + memory wrapper + SRAM)

The specification is ``doc/interface.rst``, the microarchitecture is in ``doc/design.rst``, the test
plan in ``doc/verification.rst`` and the register header for software in ``include/tmb_regs.h``.

Features
--------

- IEEE 1149.1 TAP with IDCODE, BYPASS, a 34-bit PACKET register that tells the host in every scan
  whether its word was taken, and a STATUS snapshot that each capture reads whole.
- A 32-bit parallel test port at one word per clock each way.
- One framer per port with sync hunt, header checks, CRC-32 at 32 bits per clock, sequence and
  duplicate rules, address checks, an idle limit and error counters. A bad packet has no effect
  except its counter and one error response. Command packets are checked whole before they are
  injected, and scan data packets are cut through with a verdict on their tail.
- Egress reservations and per-port epochs, so a stopped reader never blocks the ring and a TAP reset
  drops stale answers.
- A ring of node routers with credit flow control on a command and a response channel, multicast,
  and a merge table that gives one answer per multicast.
- Node controllers that configure the algorithm, start in production or diagnosis mode and in the
  raw or repaired view, stop, resume, set breakpoints by row or by vector register and element, and
  read status, fail records and repair registers.
- March sequencers with up to 16 microcoded elements, four address orders, five data backgrounds,
  read-during-write on 1R1W arrays and retention pauses, at one operation per clock.
- Memory wrappers for single-port and 1R1W arrays (64 to 4,096 words, 16 to 144 bits, read latency 1
  or 2) with a two-entry spare-row CAM, two steered spare columns and a pipelined compare.
- Per-array fail FIFOs with slot reservation in diagnosis mode, stop by drain, exact resume and
  saturating fail counters.
- Redundancy analysis with must-repair lines and a failing-cell table per array during the test,
  then an exhaustive search over the six orders of spare types.
- A repair chain through every wrapper, loaded twice under a CRC check and read back after update,
  and a fuse controller with a compressed signature, (39,32) SECDED, two copies, program, verify and
  boot.
- Scan delivery to 8 chains per node at a quarter of the core clock, with double-buffered staging,
  one capture strobe for the whole block, and MISR or compare unload.
- A power scheduler at the root with a programmable budget and ranks, granting one array every two
  clocks.

The known issues, including the top-level tests that fail today and every missed target, are listed
in ``doc/known_issues.rst``.

Running
-------

::

  make lint              # Verilator -Wall and slang on both builds
  make elab              # synthesis read of both builds: no latch, loop, undriven or multiply driven net
  make test              # unit benches, reference-model checks and the top-level CI list
  make coverage          # the same tests on coverage builds, then line, branch and cover-point figures
  make formal            # the CI list of formal proofs
  make mutants           # every row of the mutant table against its test or its equivalence proof
  make model             # protocol models (outside CI)
  make test-top-long     # long top-level runs that measure the targets (outside CI)
  make test-framer-long  # frame lock on 100,000 corrupted packets per port (outside CI)
  make test-ra-long      # repair rate on 20,000 fault maps (outside CI)
  make formal-long       # deeper and full proofs (outside CI)
  make synth             # synthesis and timing of both builds (outside CI)
  make pnr               # layout of the small build, its report and equivalence checks (outside CI)
  make gate-small        # the small build's netlist under two tests and from X through reset (outside CI)

CI runs ``.ci/run``, which installs what the checks need and runs lint, elab, ``make test
COVERAGE=1`` with ``make coverage-report``, formal and every mutant row. The team's synthesis, layout,
simulation and equivalence tools are reached through ``tools/``, whose ``README.rst`` gives their
versions and which tool runs each step.

Layout runs the small build whole, which is the reduced size of the design: it holds every unit and a
slot built from SRAM macros (494,918 cells, 8 macros). The large build is synthesized and timed only.

Measured results
----------------

Each target below is the requirements' figure. A figure marked "earlier RTL" was measured before the
latest changes to the framer, the TAP bridge, the march sequencer, the memory wrapper, the redundancy
intake and the merge table, and has not been measured again. The CI figures come from the last
``.ci/run`` on a clean clone.

.. list-table::
   :header-rows: 1
   :widths: 20 20 38 14 8

   * - result
     - target
     - measured
     - make target
     - RTL
   * - core clock at the slow corner, synthesis
     - 425 MHz (2,353 ps), no negative setup slack
     - missed: large build -37.7 ps at 5 endpoints in the redundancy intake, small build -64.1 ps at 4
       endpoints in the ring router. Synthesis's layout estimate gives +9 ps and +49 ps
     - ``synth-large``, ``synth-small``
     - current
   * - TCK
     - 50 MHz, asynchronous to ``clk``
     - the TAP and its crossing have at least 849.7 ps of slack in both builds
     - ``synth-large``, ``synth-small``
     - current
   * - layout of the small build at both corners
     - every net routed, no router DRC violation, no negative setup or hold slack, routed netlist
       equal to the RTL
     - every net routed, 0 DRC violations, hold +15.38 ps (slow) and +13.03 ps (fast), setup
       +1,001.07 ps (fast). Setup missed by 91.36 ps at the slow corner. Routed netlist equal to the
       synthesized one, the proof against the RTL undecided after 4,000 s. The run was stopped in the
       GDS merge, so no GDS exists
     - ``pnr``
     - earlier RTL
   * - synthesized netlist, small build
     - one top-level test, and every control output known after reset from X
     - passes ``smoke`` and ``diag_full_rate``, and leaves reset from X with every control output
       known and boot done. The large build's netlist has not been simulated
     - ``gate-small``
     - current
   * - March C- on the 4,096-word array, large build
     - 10N+32 cycles from START
     - 10N+29 in the raw view (diagnosis) and in the repaired view (production). In the last CI run
       ``march_c_budget`` passed its 10N+32 check on the current RTL
     - ``test-top`` (``march_c_budget``)
     - earlier RTL
   * - frame lock after 100,000 corrupted packets per port
     - 99.9% within 520 words
     - 100.000% on both ports (worst 509 words on the parallel port and 271 on the TAP port), counted
       to the sync word of the first accepted packet. Counted to that packet's CRC word the parallel
       port reaches 99.654% (worst 754 words), below the target
     - ``test-framer-long``
     - current
   * - repair rate on 20,000 random repairable maps
     - 99% of the exhaustive solver
     - 99.88% (24 misses, each needing a failing spare line). The CI run of 4,000 maps passed the
       target on the current RTL
     - ``test-ra-long``
     - earlier RTL
   * - repair rate through the whole flow at top level, large build
     - 99% of the exhaustive solver
     - 100.00% (320 of 320 repairable maps)
     - ``test-top-long`` (``repair_rate_top``)
     - earlier RTL
   * - scan load with MISR unload, large build
     - 95% of the bus's payload bits
     - 95.66% with 64-bit chains and 97.50% with 512-bit chains. With a READ_STATUS from the TAP as
       often as it carries one, 94.85% with 64-bit chains (missed) and 97.45% with 512-bit chains
     - ``test-top-long`` (``scan_efficiency``, ``scan_efficiency_status_reads``)
     - current
   * - full large-build run
     - 110% of the model's lower bound
     - 100.1% at budget 2048, 100.2% at 1000 and 100.7% at 4096
     - ``test-top-long`` (``full_run_bound``)
     - earlier RTL
   * - line and branch coverage over the benches and the top-level CI list
     - 90% of lines and of branches in each build, and the test plan's cover points
     - large build 98.50% of lines and 97.20% of branches, small build 99.00% and 97.66%. Cover points
       226 and 231 of 234 hit, the rest listed as known misses with their reasons
     - ``coverage``
     - current
   * - formal proofs
     - the properties that simulation misses most easily, a bounded proof stating its depth
     - the 29 tasks of the CI list passed in the last CI run: 12 full proofs, 8 bounded proofs (depths
       in ``doc/formal.rst``) and 9 covers. ``formal-long`` fails on ``async_fifo:reach``, which needs 66 steps and
       reached step 64 in its 3,600 s limit
     - ``formal``, ``formal-long``
     - current
   * - mutants
     - 30 one-line faults, each killed or proved equivalent, at most two waived
     - 43 rows, 39 killed by their tests and 4 proved equivalent, none waived
     - ``mutants``
     - current
   * - CI time
     - half an hour for the whole run
     - missed: test stage 3,730 s of wall time, proofs 2,162 s beside it, mutants 1,982 s after it,
       on 8 cores shared with synthesis and other runs
     - ``.ci/run``
     - current

In the last CI run ``random_traffic`` failed on the small build and ``repair_flow`` on the large
coverage build reached the harness's wall-clock guard. Both are listed in the known issues.
