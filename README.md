# Sweetfern-LLC system-cache slice

A 2 MiB, 16-way, memory-side system-cache slice in SystemVerilog. The slice sits behind the mesh's address
hash, serves a credit-based mesh port upstream, fetches and writes back lines through a 512-bit AXI4 master,
and is configured over APB4. It is written for one 533 MHz clock on ASAP7.

```
        mesh request / write data                           APB4
                  |                                           |
           +------v------+    maintenance ops          +------v------+
           |   ingress   |<----------------------------| registers,  |
           | request tbl |                 +-----------+ err records |
           +------+------+                 |           +-------------+
                  | one issue slot         |
           +------v------+   +-------------v+   +-------------+
           | tag pipeline|<->| victim select|<->| partitions  |
           |   P0 .. P3  |   +--------------+   +-------------+
           +--+---+---+--+<-> predictor + sampler
              |   |   |
     +--------+   |   +----------+
     v            v              v
 +--------+  +---------+   +------------+
 | data   |  | MSHRs + |   | write-back |
 | array  |  | fill    |   | + tracker  |
 | P4..P7 |  | engine  |   +-----+------+
 +---+----+  +----+----+         |
     |            |        +-----v------+
 +---v------------v--+     | AXI4       |<--> memory
 | stash + response  |     | master     |
 +---------+---------+     +------------+
           |
     mesh response
```

## Features

- 2,048 sets by 16 ways of 64-byte lines, SECDED on tags and per 64-bit data granule, poison carried per
  granule on every channel.
- One issue slot per cycle into a tag pipeline of pick, P0 to P7, with a set interlock, same-line ordering from
  acceptance to commit, and retry with named wake-up events.
- 64 MSHRs with up to 8 merged targets each, 32 write-back entries and a 64-entry write tracker; a dirty victim
  is evicted only after its write-back and tracker entries are reserved.
- Learned reuse-distance replacement (predictor, 64 sampled sets, temporal-difference training, signed ETR,
  bypass) beside SRRIP on every line, chosen per partition by set dueling or forced by register.
- 16 partitions with way masks and minimum and maximum quotas, committed from shadow registers at an epoch
  boundary.
- Maintenance: clean and invalidate by address, set and way, or the whole slice, way flush-and-disable under
  traffic, predictor flush, sampler rotation, ECC scrubber, error records and an interrupt.
- AXI4 master with read and write ID pools and out-of-order returns; APB4 registers described in
  `doc/interface.rst` and `sw/include/sfl_regs.h`.

## Documents

| document | contents |
| --- | --- |
| `doc/interface.rst` | ports, channels, ordering rules, registers: everything a verifier needs |
| `doc/microarchitecture.rst` | units, pipeline, stalls, RAMs and their macro mapping |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `doc/protocol_model.rst` | the Murphi models of the ordering and retry protocol |
| `doc/test_plan.rst`, `doc/formal.rst`, `doc/mutants.rst`, `doc/quality.rst` | verification plan and results |

## Use

The test command, which CI runs (`.ci/run`, which also checks that every tool is present):

```
make lint elab test quality coverage formal formal-sim mutants
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every build in `rtl/*.f` (the slice and each unit), waivers in `rtl/lint/verilator.vlt` |
| `make elab` | Yosys (`read_slang`) finds no latch, combinational loop, undriven or multiply driven net |
| `make test` | unit tests in `dv/unit/`, the reference model's self-test, and the top-level cases in `dv/top/` |
| `make quality` | the adversarial trace families through the RTL against LRU, SRRIP and MIN from the model |
| `make coverage` | line, branch and cover-point coverage of the RTL over all tests |
| `make formal`, `make formal-sim` | SymbiYosys proofs, and the same properties as SVA in Verilator |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make model` | the Murphi models (outside CI; needs the Debian package `rumur`) |
| `make synth` | full-size synthesis and slow-corner timing with the OpenROAD flow (outside CI) |
| `make pnr` | layout of a 256-set build, or of one unit with `PNR_TOP`, to route (outside CI) |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with bitwuzla and ABC, GNU make, g++,
Python 3; for `synth` and `pnr` the OpenROAD flow scripts in `FLOW_HOME` with the ASAP7 platform.

## Measured results

Figures from the targets named beside them, on the default build (2,048 sets) unless stated.

| target | required | measured | make target |
| --- | --- | --- | --- |
| hit throughput, four requesters, random addresses, two reads per write, 4,096 lines resident | 0.95 requests per cycle | 0.991 | `make test` (`top/perf_hit_throughput`) |
| the same with every way of every set resident | 0.95 requests per cycle | 1.000 | `make test` (`top/perf_hit_throughput`) |
| idle read-hit latency, acceptance to first data beat | 14 cycles | 10 cycles | `make test` (`top/perf_read_hit_latency`) |
| streaming misses at a 120-cycle round trip, clean victims | 30 bytes per cycle | 30.26 | `make test` (`top/perf_stream_miss`) |
| the same with dirty victims | 30 bytes per cycle | 30.95 | `make test` (`top/perf_stream_dirty`) |
| configuration commit, accepted requests lost per commit | 4 | 0.0 | `make test` (`top/perf_commit_bubbles`) |
| the same counted as responses lost per commit | 4 | 3.8 | `make test` (`top/perf_commit_bubbles`) |
| way flush-and-disable at 50% load, a third of the lines dirty | 10,000 cycles | 4,400 | `make test` (`top/perf_way_disable`) |
| learned policy, share of the LRU-to-MIN miss gap closed, cyclic set at 1.25 times capacity (256-set build) | at least 50% | 95.6% | `make quality` |
| learned against SRRIP misses, stream over a resident set (256-set build) | at most +2% | -1.1% | `make quality` |
| RTL line and branch coverage | 90% | 98.9% of line points, 99.6% of branch points | `make coverage` |
| test-plan cover points | all | 89 of 89 hit | `make coverage` |
| mutants killed or proved equivalent | all but two waived | 27 killed, 2 proved equivalent, 1 waived | `make mutants` |
| slow-corner setup slack at 1,876 ps, full size, after synthesis | 0 ps or more | +90.6 ps, no failing endpoint | `make synth` |

`make model` (outside CI) finds no error in either Murphi model with every fix in, and each of the five
variants with a fix removed finds its counterexample.

The replacement-quality figures are from the 256-set build so that each trace runs at full length within CI.
A hand run of the same traces on the 2,048-set build, with the earlier predictor reset value of 32, gave
96.2% of the gap closed and +2.4% against SRRIP; that run has not been repeated with the present value.

## Known issues

Open items, each with its reason. Tests that fail would be listed in `dv/known_issues.txt`; none does today.

- Layout (`make pnr`) of the 256-set slice was started once and stopped after its floorplan, because about
  315,000 cells do not route within the time a machine is held here. One unit (`sfl_predictor`, 256 sets)
  was taken to route by hand with the same config and SDC: no router DRC violation, setup slack +155 ps
  (WC) and +621 ps (BC), hold slack +82 ps (WC) and +8 ps (BC). No other unit has been laid out.
- The synthesis timing (`make synth`: 824,347 cells and 683 macros at 2,048 sets) is taken before placement,
  with high-fanout nets buffered and no wire load, so the +90.6 ps margin is thin. The worst path runs from the
  victim selector's P3 register to the tag RAM write data, 44 cells deep. Hold has not been checked on a
  placed design.
- The synthesized netlist has not been simulated, so the gate-level run from X in Icarus has not been done.
- Formal proofs at full size are bounded for the ingress ordering rules (10 steps), the write-back buffer
  (12 steps) and the MSHR free count (12 steps). Exclusive ownership of a line is proved for the MSHR table
  given that the tag pipeline never allocates a line an MSHR holds, which is checked only in simulation. No
  progress bound is proved.
- CI took about 45 minutes on this machine (8 cores), above the half hour aimed at. Coverage and mutants
  rebuild every test, and take most of it.
- The top-level harness cannot inject tag errors, so the stuck-tag review case is covered by the tag pipeline
  unit test only, and no test writes a way enable during the flush of the same way.
- One operation reports one tag error: an uncorrectable way hides a correctable one in the same set, which is
  corrected but not counted. Likewise a data line with an uncorrectable granule does not count its corrected
  granules.
- The sampler's drop counters (training updates or accesses lost when its queues are full) are not visible in
  a register. With one request in flight nothing is dropped.
- On the aliased-signature trace family the learned policy takes about 27% more misses than SRRIP. No target
  covers that family.
- The data macros hold 576-bit words on three 256-bit macros, so a quarter of the data macro bits are unused.
