# Seaside-ACC

Seaside-ACC is a coherent device cache for a data-center accelerator card. It sits
between the accelerator's AXI4 engines and host memory, which it reaches over a
credited coherent link to a MESI home agent on the host. The D build adds
device-attached memory with per-page host or device bias. The block is written in
SystemVerilog for one clock at 533 MHz in the ASAP7 reference flow.

```
           AXI4 slaves (256-bit), one per port
      port 0     port 1    ...    port P-1
        |          |                 |        hints
   +----v----------v-----------------v----+ ------------+
   |  sea_port: burst split, merging,     |             |
   |  atomics, per-bank queues, ROBs      |       +-----v---------+
   +------------------+-------------------+       | sea_pf_walker |
                      |                           | sea_pf_stride |
               +------v------+                    +-----^---------+
               |  sea_xbar   |      prefetches, probes, | training
               +--+--+--+--+-+      answers             | events
                  |  |  |  |  <---------------------------+
   +--------------v--v--v--v-----------------------------+     APB4
   |  sea_bank x BANKS: S0..S6 tag pipeline, SECDED      |       |
   |  tag and data arrays, MSHRs, fill, wait and victim  |  +----v-----+
   |  buffers, held snoops, scrub, poison, line ops      |<-| sea_regs | --> irq
   +-----------+-----------------------------+-----------+  | sea_maint|
               |                             |              +----------+
      +--------v--------+          +---------v--------+
      | sea_host_agent  |<-------->| sea_devmem       |  D build: 512-bit
      +--------+--------+  host    | sea_bias         |  AXI4 master to
               |         requests  +---------+--------+  device memory
     d2h REQ, RSP, SNPRSP, DATA              |
     h2d RSP, SNP, DATA, REQ                 v
               v                       device memory
       host home agent
```

## Features

- Write-back, write-allocate, 64-byte lines, 48-bit addresses; 64 KiB to 2 MiB in
  4 to 16 ways and 1 to 8 banks; 1 to 8 AXI4 ports; 8 to 128 MSHRs.
- MESI with a home agent over credited REQ, RSP, SNP, SNPRSP and DATA channels at
  32 bytes a beat, with GrantPending snoops held only for the grant they name.
- AXI4 slaves with INCR and WRAP bursts, write merging, per-ID ordering, stream
  IDs, and fetch-add, swap and compare-swap on 32 and 64 bits.
- Seven-stage bank pipeline with tag compare, way select and ECC check in stages
  of their own; tree pseudo-LRU; secondary-miss merging; victim buffer that
  answers snoops.
- Line data held once on its way: store data, wait, fill, victim and response
  data in register-file macros, 256-bit response beats, no request queue in the
  crossbar.
- (39,32) SECDED on data words, two SECDED-protected tag copies, scrub, poison
  carried on every data path, error log and injection through APB.
- Clean, invalidate and clean-invalidate by address range and by set and way
  from APB, performed in the banks as line operations in each line's order.
- Stride prefetch engines keyed by stream ID with the confidence state machine,
  density and affinity of the prefetching dissertation (chapter 2, section 2.3),
  pointer walkers driven by AXI hints, prefetches that ask for shared lines only
  and yield MSHRs to demand misses, and coverage, accuracy and timeliness
  counters.
- D build: device memory behind a 512-bit AXI4 master, a bias table in device
  memory behind a 1,024-entry bias cache, flips to host and to device bias with
  separate software and host-triggered contexts, and host reads and writes of
  device memory over the link.

## State

This tree is not a release. Every unit is built and runs at the top level, and
`.ci/run` passes. The 533 MHz clock, the bank and port cell budgets, the CI
time aim and the layout are missed, the bank's S3 still acts on its
allocations in its own cycle, and one test fails as listed: the prefetch
coverage target at the smallest and largest H builds. `doc/known_issues.rst`
lists every open item: failing tests, missed targets and known weaknesses.

## Layout

| folder | contents |
|---|---|
| `rtl/` | RTL by unit, file lists (`sea_h.f`, `sea_check.f`), bound checkers in `rtl/check/` |
| `dv/` | top-level testbench (`dv/tb/`), tests (`dv/tests/`), unit testbenches (`dv/unit/`) |
| `doc/` | interface specification, architecture, design review, verification plan, known issues |
| `model/` | Murphi protocol and pipeline models for rumur |
| `syn/` | OpenROAD flow configuration, constraints, macro simulation models |
| `sw/include/` | C register header |

## Build and test

The test command, which CI (`.ci/run`) runs target by target, is

    make lint elab test formal mutants coverage

`make lint` runs Verilator `-Wall` and slang on both builds at the smallest,
default and largest corners. `make elab` reads the design into Yosys and fails on
a latch, a combinational loop, or an undriven or multiply driven net. `make test`
runs the unit testbenches and the top-level tests of the CI list on fixed
seeds at `h_small`, `h_default`, `h_large`, `h_b8p8m8`, `d_small`, `d_default`
and `d_large` (`doc/verification.rst`, section Builds and corners). `make
regress` runs the same, the further unit testbench builds, the corners `h_m8`
and `h_b8m8`, and every further seed and corner entry of that section. The
builds of the smallest corners and of the unit testbenches carry Verilator's
line, branch and cover-property counters, and `make coverage` merges the data of the last
`make test` or `make regress` and reports the RTL's line and branch coverage
per unit and every cover point. `make formal` runs the SymbiYosys proofs.
`make mutants` applies the deliberate test bugs of `dv/mutants/mutants.tsv`
one at a time to copies of the tree and runs the test named for each.
`.ci/run` installs the packages it uses, runs `make lint`, `make elab` and
`make formal` beside `make test`, `make mutants` once the runners that give
its baselines have finished, and `make coverage` after `make test`, and prints
the wall and CPU time of each target and of the whole run. Every compile and
test run of these targets passes `scripts/mem_gate.sh`, which starts it only
when its memory fits within `MemTotal` less 3 GB and its cores (make jobs for
a compile, one for a test run) within `nproc` beside the others. Compiles go
through ccache, with its cache in `build/ccache`, so the mutant copies of the
tree recompile only the C++ files that a mutant changes.

`make model` runs the rumur models, `make synth` synthesizes the default H build
and times it at the slow corner, `make synth-stride` does the same for the
stride unit alone at 32 engines, `make synth-bank` for one bank alone at the
default H build, and `make synth-port` for one port alone.

`make pnr` places and routes the 64 KiB two-bank D build (`d_pnr`) at reduced
sizes and unit by unit. Its sizes are reduced from the interface
specification's layout corner: 4 ways for 8, 2 ports for 4, 8 MSHRs for 96, 4
stride engines for 16 and 1 walker for 4. They are reduced for cell count.
With the layout corner's engines and walkers the stride unit (42,696 cells) and
the walker (123,436) are each past 40,000 cells whole, and a bank would hold 48
MSHRs, twice the 24 of the default build, in which its fill and wait buffers
alone have 35,568 and 31,901 cells (`make synth` at h_default). The reduced
build is still past 40,000 cells, so it is also taken unit by unit. The
crossbar, the registers with the maintenance sequencer, the host agent, the
stride unit, the walker and the bias unit are each taken whole. The port, the
bank and the device memory path are past 40,000 cells and are taken as their
modules: the port's AR and AW front ends, order table, enqueue and read and
write reorder buffers, the bank's lookup and decision, data stages, fill, wait
and victim buffers and MSHR slice, and the device memory path's read, write
and host request parts. Each goes through its wrapper in `syn/units/` with one
configuration (`syn/pnr/config.mk`) and one constraint file
(`syn/constraints.sdc`). After the units, `make pnr` times the whole build's
netlist of `make synth-layout` at the slow corner and fails on negative setup
slack, because the unit runs time neither the paths between units nor the
glue of the port, the bank and the device memory path, which is not placed.
`make gate` synthesizes the whole `d_pnr` build (`make synth-layout`), checks
that its control outputs leave reset known from X in Icarus, and runs one
top-level test on the netlist. These do not run in CI.

Tools: Verilator 5.052, slang, Yosys with read_slang, SymbiYosys, ccache, rumur (installed by
`make model`), the OpenROAD flow for `make synth` and `make pnr`, and Icarus Verilog
for the gate-level checks of `make pnr` and `make gate`.

## Measured results

Figures come from the tests and flows named in each row, on fixed seeds. The
figures a test checks make it fail below the target. The `make test` figures
at h_default and h_large are those of the current tree. The 8-MSHR and 8-bank
streaming and reuse figures and the flip bound come from the tree before its
latest bank changes, and are rerun by every `make test`.

| figure | target | measured | measured by |
|---|---|---|---|
| random single-beat hits, 4 ports, default build | at least 2.6 a cycle | 3.31 a cycle | `make test`, `perf_hit_rate` at h_default |
| random single-beat hits with one access in three a whole-word store, 4 ports, default build | at least 2.6 a cycle | 3.16 a cycle | `make test`, `perf_hit_rate_stores` at h_default |
| host read-data channel busy, 4-port streaming misses, 160-cycle latency, default build | at least 90% | 100.0% | `make test`, `perf_stream_miss` at h_default |
| streaming read data with 8 MSHRs | at least 2.88 bytes a cycle | 3.07 bytes a cycle | `make test`, `perf_stream_m8` at h_small |
| streaming read data with 8 banks and 8 MSHRs | at least 2.88 bytes a cycle | 3.07 bytes a cycle, an earlier tree | `make regress`, `perf_stream_b8m8` at h_b8m8 |
| streaming read data with 8 banks, 8 ports and 8 MSHRs | at least 2.88 bytes a cycle | 3.07 bytes a cycle | `make test`, `perf_stream_b8p8m8` at h_b8p8m8 |
| snoop answer, random suite, default build | at most 40 cycles | 20 cycles (1,000 snoops, seed 1) | `make test`, `rnd_coherence` at h_default |
| snoop answer, 8 snoops forwarding dirty lines of one bank, largest build | at most 40 cycles | 19 cycles | `make test`, `dir_snoop_dirty_burst` at h_large |
| MSHR reuse beyond the host latency, 8 MSHRs | at most 12 cycles | 10 cycles | `make test`, `perf_stream_m8` at h_small |
| MSHR reuse beyond the host latency, 4-port streaming misses, default build | at most 12 cycles | 11 cycles | `make test`, `perf_stream_miss` at h_default |
| MSHR reuse beyond the host latency, 400 store misses queued at once, one bank | at most 12 cycles | 7 cycles at 2, 8 and 24 MSHRs a bank; 9 cycles with two stores a line | `make test`, bank unit `dir_store_miss_reuse` and `dir_store_pair_reuse` |
| MSHR reuse beyond the host latency, two stores to each of 640 lines, smallest H build | at most 12 cycles | 10 cycles at the link | `make test`, `dir_fill_store_stream` at h_small |
| MSHR reuse, two stores to each of 640 lines of one bank from every port | at most 12 cycles | 7 cycles (10 at the link) at h_default, d_default and d_large; 9 cycles (12 at the link) at h_large | `make test`, `dir_store_stream_one_bank` at h_default and d_default; at h_large and d_large once, by `dv/run_top.sh` |
| port share during a snoop flood | at least 1 in 4 cycles | 0.34 accesses a cycle | `make test`, `dir_snoop_flood` at h_default |
| flip of a page with no misses in flight, smallest D build | at most T_flip, 1,016 cycles | 555 cycles (567 under a snoop flood) | `make test`, `perf_flip_bound` at d_small |
| flip with every victim entry but the spare one held by a DirtyEvict awaiting its WbAck | at most T_flip with the writeback latency: 1,203 cycles at d_small, 631 at d_default, 575 at d_large | 726, 369 and 297 cycles | `make test`, `perf_flip_bound` at d_small, d_default and d_large |
| maintenance range of 128 lines while flips run back to back under a snoop flood, smallest D build | at most T_range_flip, 27,633 cycles | 3,852 cycles | `make test`, `dir_maint_flips` at d_small (`dv/run_top.sh d_small dir_maint_flips:1`) |
| prefetch coverage, hinted lists and trees, default H build | at least 50% | 74.5% | `make test`, `perf_prefetch` at h_default |
| prefetch accuracy, same workload | at least 70% | 100% | `make test`, `perf_prefetch` at h_default |
| prefetch coverage and accuracy, same workload, smallest H build | at least 50% and 70% | 25.0% (missed, listed failure) and 99.1% | `make test`, `perf_prefetch` at h_small |
| prefetch coverage and accuracy, same workload, largest H build | at least 50% and 70% | 39.0% (missed, listed failure) and 100% | `make regress`, `perf_prefetch` at h_large |
| RTL line and branch coverage, with every cover point hit | at least 90% each, every unit | 99.7% and 98.8% (every unit at least 94.9%), 133 of 133 points | `make coverage` over one whole `.ci/run` |
| CI time, eight cores | at most 25 minutes | 20.7 minutes, 118 CPU minutes (about 59 minutes on two cores), on a machine with little else running | one whole `.ci/run` |
| worst setup slack at 533 MHz, slow corner, default H build, every unit | at least 0 ps | −472.1 ps (2,532 of 187,045 endpoints failing, 2,514 in the banks and 18 in the ports) | `make synth` |
| standard cells a bank, default H build | at most 80,000 | about 211,700 (846,918 for four), same tree | `make synth` |
| worst setup slack at 533 MHz, one bank with its hooks, default H build | at least 0 ps | −249.5 ps (553 of 27,818 endpoints failing), tree with S3's output register and registered free-entry picks, before the new fill path | `make synth-bank` |
| standard cells, one bank with its hooks, default H build | at most 80,000 | 190,467, same tree | `make synth-bank` |
| standard cells a port, default H build | at most 40,000 | about 45,700 (182,909 for four), same tree, with 32 write bursts a port | `make synth` |
| worst setup slack at 533 MHz, port in the whole default H build | at least 0 ps | −139.2 ps (bank wait-buffer allocation register through the crossbar into the port's store offer register), same tree | `make synth` |
| standard cells a port, port alone, default H build | at most 40,000 | 46,544 | `make synth-port` |
| worst setup slack at 533 MHz, slow corner, port alone, default H build | at least 0 ps | −324.6 ps (330 of 11,984 endpoints failing, every one at a crossbar port timed with 70% of the cycle outside) | `make synth-port` |
| standard cells, crossbar, host agent, registers, default H build | at most 20,000, 30,000, 6,000 | 17,851, 12,938, 6,781 (registers missed), same tree | `make synth` |
| worst setup slack at 533 MHz, stride unit alone at 32 engines, flow's memory limit unchanged | at least 0 ps | +176.1 ps, TNS 0, 0 of 12,148 endpoints failing (79,869 cells) | `make synth-stride` |
| standard cells, 64 KiB two-bank H build at the reduced layout sizes | none given | 400,800, an earlier tree | `scripts/synth.sh h_pnr` |
| place and route of the 64 KiB two-bank D build at the reduced layout sizes, every unit routed, no DRC, no negative slack at WC and BC, and no negative setup slack in the whole build's netlist | pass | not reached: only the registers were started, and they met setup and hold after clock tree synthesis (59 hold buffers) and global routing, and were stopped in detailed routing; the device memory write path is past 40,000 cells and the wait buffer and bank lookup fail the reset check; the whole build has no netlist yet, so its timing step has not run | `scripts/pnr.sh regs`, `scripts/synth.sh --unit <module> d_pnr` |

The clock is missed, and the bank, port and register cell budgets are
exceeded. The `make synth` figures come from the tree before the port's wrap return
mend and the bank's wait-list and flip changes that followed, and the
`make synth-bank` figures from a tree before the fill path offered its install
with the last waiter.
`doc/synthesis.rst` gives the per-unit figures and worst paths, and
`doc/known_issues.rst` lists these with every unfinished feature, every failing
test and every known weakness.
