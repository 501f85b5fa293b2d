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
  the interface specification (Sweetfern-LLC slice interface, Register map) and `sw/include/sfl_regs.h`.


## Documents

| document | contents |
| --- | --- |
| `doc/interface.rst` | ports, channels, ordering rules, registers: everything a verifier needs |
| `doc/microarchitecture.rst` | units, pipeline, stalls, RAMs and their macro mapping |
| `doc/design_review.rst` | review findings, fixes and the tests that cover them |
| `doc/protocol_model.rst` | the Murphi models of the ordering and retry protocol |
| `doc/test_plan.rst`, `doc/formal.rst`, `doc/mutants.rst`, `doc/quality.rst` | verification plan and results |
| `doc/physical.rst` | unit sizes, port budgets, cross-unit timing chains, layout and gate-level results |
| `doc/ci.rst` | how CI builds and runs the tests, and its measured times |

## Use

The test command, which CI runs (`.ci/run`, which also checks that every tool is present, with `JOBS` the
number of cores unless given). The targets run side by side and share the one job limit (Continuous integration, Jobs):

```
make -j$JOBS -k --output-sync=target mutants test coverage formal quality formal-sim lint elab
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every build in `rtl/*.f` (the slice and each unit), waivers in `rtl/lint/verilator.vlt` and in-line beside the signals they cover, each with its reason, and `verible-verilog-format` (default style) leaves every file under `rtl/` unchanged |
| `make elab` | Yosys (`read_slang`) finds no latch, combinational loop, undriven or multiply driven net |
| `make test` | unit tests in `dv/unit/`, the reference model's self-test, and the top-level cases in `dv/top/`, each built once with assertions, bound checkers and coverage |
| `make quality` | the adversarial trace families through the 256-set RTL, forced learned, forced SRRIP and dueling, against LRU, SRRIP and MIN from the model |
| `make coverage` | line, branch and cover-point coverage from the runs of `make test` |
| `make formal`, `make formal-sim` | SymbiYosys proofs, and the same properties as SVA in Verilator |
| `make mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each against its test |
| `make soak SOAK_SEEDS="..."` | the soak case on more seeds and longer than in CI (outside CI) |
| `make quality-full` | the quality families on the 2,048-set RTL with traces scaled to it (outside CI) |
| `make model` | the Murphi models (outside CI; needs the Debian package `rumur`) |
| `make synth` | full-size synthesis and slow-corner timing with the OpenROAD flow (outside CI) |
| `make pnr PNR_TOP=<unit>`, `make pnr-units`, `make pnr-table` | layout of one unit or a list of units at 256 sets to route and sign-off, and the table of their results (outside CI) |
| `make pnr-budgets` | per-unit port budgets from each unit's synthesized port timing, into `syn/constraint.sdc` (outside CI) |
| `make pnr-part-budgets PNR_PARENT=<unit>`, `make pnr-joint-boundaries` | port budgets of the parts of a large unit, each laid out with `make pnr PNR_TOP=<part>`, and the boundary table with a joint layout top of two units in their place (outside CI) |
| `make gls`, `make gls-top GLS_UNITS="<units>"`, `make gls-reset`, `make gls-reset-slice`, `make gls-unit GLS_UNIT=<unit>` | gate-level runs on the 256-set unit netlists: top-level cases with the named units as gates, each unit's and the whole slice's reset from X in Icarus, or a unit test (outside CI) |

Tools: Verilator 5.052, slang, Verible (`verible-verilog-format`), Yosys with `read_slang`, SymbiYosys with
bitwuzla and ABC, GNU make, g++, Python 3, and ccache from Debian when it is installed; Icarus Verilog for
`gls`; for `synth`, `pnr` and `gls` the OpenROAD flow scripts in `FLOW_HOME` with the ASAP7 platform.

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
| way flush-and-disable at 50% load, a third of the lines dirty | 10,000 cycles | 4,446 | `make test` (`top/perf_way_disable`) |
| learned policy, share of the LRU-to-MIN miss gap closed, cyclic set at 1.25 times capacity (256-set build) | at least 50% | 95.5% (95.7% in the second half), on main at `28940bc` | `make quality` |
| learned against SRRIP misses, stream over a resident set (256-set build) | at most +2% | -1.19% (+0.00% in the second half), on main at `28940bc` | `make quality` |
| the same two targets on the 2,048-set build | at least 50%, at most +2% | 95.6% (95.9% in the second half), and +0.00% in both windows against both the model's and the RTL's SRRIP, on main at `28940bc` with all seven families run (Replacement quality, Results at 2,048 sets) | `make quality-full` |
| RTL line and branch coverage | 90% | 98.9% of line points, 99.2% of branch points (CI run at `129c117`) | `make coverage` |
| test-plan cover points | all | 89 of 89 hit | `make coverage` |
| mutants killed or proved equivalent | all but two waived | 29 killed, 2 proved equivalent, 1 waived of 32 rows (30 drawn, 2 added by hand) | `make mutants` |
| slow-corner setup slack at 1,876 ps, full size, after synthesis | 0 ps or more | +161.9 ps, no failing endpoint (977,514 cells, 683 macros of 874,824 um2), on main at `28940bc` | `make synth` |
| unit layouts at 256 sets to sign-off, setup and hold slack at WC and BC, router DRC violations | 0 ps or more, none | 7 of 14 units pass (`sfl_predictor`, `sfl_regs` on its RTL before the APB setup-phase fix, `sfl_partition_ctrl`, `sfl_sampler`, `sfl_err_rec` and `sfl_maint` in their second layouts, and `sfl_victim_sel` in its third, +0.6 ps WC, on budgets regenerated after its second ran on budgets made from its earlier RTL), `sfl_stash_rsp` is a miss after two attempts (best WC setup -94.7 ps), `sfl_wbb` has no finished layout (three runs stopped before sign-off, none by the design), 5 not laid out; the MSHR file's fill engine failed a first attempt in pin placement (Unit layouts, below) | `make pnr PNR_TOP=<unit>`, `make pnr-table` |
| whole 256-set slice from its 14 unit netlists (364,491 cells, 153 macros, present RTL, synthesized from `944ab3c`, `12ed10c`, `0295bae`, `ff9d759`, `910f3ee` and `2ed9def`, run on the tree at `2ed9def`; repeated after each of the register block's, AXI master's and tag pipeline's changes, and the same at `446ccde` before them and on the netlists of `b003239`), reset from X in Icarus | control outputs known and low in reset, 32 and 32 credits | pass, 11 outputs in each of 1,417 cycles, 32 and 32 credits | `make gls-reset-slice` |
| each unit netlist (256 sets, present RTL, synthesized from `944ab3c`, `12ed10c`, `0295bae`, `ff9d759`, `910f3ee` and `2ed9def`, which carry the RTL of main at `2ed9def`), reset from X in Icarus | listed control fields known and at their reset values | 14 of 14 units pass, 111 fields, 29,415 checks; 7 of 7 reset probes caught; both on the tree at `2ed9def` and repeated after each netlist was synthesized again (the same on the netlists of `b003239`) | `make gls-reset`, `make gls-reset-probe` |
| top-level cases with unit netlists in place of their RTL (256 sets) | pass | pass: `reads` and `dirty_victims` with 10 of the 14 units as gates, on the present netlists at `2ed9def` (131,608 cells, 61 macros; 3,200 reads, then 974 reads, 1,826 completions and 240 write-backs checked, memory compared after a whole-slice clean, occupancy matched), repeated after each of the register block's, AXI master's and tag pipeline's changes, with the same figures at `446ccde` before them and on the netlists of `b003239`. On the netlists of `b003239` only, run on the tree at `ee3579e`: the same two cases with the data array and the MSHR file as gates together (142,949 cells, 52 macros) and with each of them or the ingress alone, and `secondary_misses` with the ingress and the tag pipeline as gates together (90,231 cells, 40 macros) and with the tag pipeline alone (533 requests checked). Not run with every unit as gates | `make gls-top GLS_UNITS="<units>" GLS_CASES="<cases>"` (runs in Physical design, Gate-level simulation), `make gls` |
| gate-level unit test of the victim selector on its 8,492-cell netlist (256 sets, synthesized from `944ab3c`, with the victim order registered in P2) | pass | pass, 40,041 checks | `make gls-unit GLS_UNIT=victim_sel` |
| CI, `.ci/run` on this machine with 8 cores | half an hour | 24.7 minutes (1,484 s) and 138 minutes of CPU time with the targets side by side, every target passed (106 tests with 81 top-level cases, 21 proofs, 29 mutants killed, 2 proved equivalent, 1 waived), at `2ed9def`, with a unit layout and gate-level runs at lower priority on the same machine (Continuous integration, Run time) | `.ci/run` |
| CI on 2 cores (`JOBS=2`, `taskset -c 6,7`) | well inside two hours | 53.3 minutes and 103 minutes of CPU time with the targets side by side, every target passed (102 tests, 29 mutants killed, 2 proved equivalent, 1 waived), at `28940bc`, the first run with the mutant runner's slot fix, before four top-level cases and six proofs were added (about 71 minutes expected for `2ed9def` from its CPU time, by estimate and not by run); cores 6 and 7 ran the run's own processes 97% of the time and stood idle for 1.0 core-minute, with the load average of the whole machine about 27 (Continuous integration, Run time) | `.ci/run` |
| CI build folder at its peak, sampled every 30 s | under 3 GB | 1,519 MB in the 8-core run at `2ed9def` (955 MB at the end), 1,229 MB in the 2-core run at `28940bc`, no precompiled header or object left | `.ci/run` |

### Unit layouts

Each unit's latest layout from `make pnr PNR_TOP=<unit>` at 256 sets, 1,876 ps, WC and BC corners, as
`make pnr-table` reads its sign-off reports (every attempt is in Physical design, Layouts). Slacks are in ps,
area in um2. Apart from comments, the RTL of each unit is that of its commit, except where the result says
otherwise.

| unit | commit | cells | macros | area | util. | WC setup | WC hold | BC setup | BC hold | DRC | unrouted | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `sfl_predictor` | before commits were recorded | 3,546 | 16 | 4,846 | 41% | +14.6 | +47.4 | +211.9 | +9.6 | 0 | 0 | pass |
| `sfl_err_rec` (second) | `a580e82` | 6,237 | 0 | 808 | 48% | +80.9 | +26.4 | +440.6 | +27.0 | 0 | 0 | pass |
| `sfl_stash_rsp` (second) | `37d4e03` | 7,367 | 18 | 5,842 | 27% | -94.7 | +0.4 | +26.1 | -85.1 | 0 | 0 | miss after two attempts, before its slot release was registered |
| `sfl_victim_sel` (third) | `9bf77a4` | 8,892 | 0 | 933 | 43% | +0.6 | +50.2 | +173.5 | +31.1 | 0 | 0 | pass |
| `sfl_maint` (second) | `c21cd39` | 9,591 | 0 | 1,323 | 43% | +18.8 | +36.3 | +69.3 | +28.4 | 0 | 0 | pass |
| `sfl_sampler` | `28940bc` | 12,583 | 17 | 6,333 | 26% | +3.1 | +28.0 | +46.3 | +4.6 | 0 | 0 | pass |
| `sfl_partition_ctrl` | `1b51cfd` | 15,538 | 0 | 1,823 | 46% | +31.9 | +37.7 | +299.4 | +21.8 | 0 | 0 | pass |
| `sfl_regs` | `a580e82` | 16,182 | 0 | 1,883 | 47% | +10.9 | +42.4 | +165.4 | +27.8 | 0 | 0 | pass, on the RTL before the APB setup-phase fix |
| `sfl_wbb` | `28940bc` | | | | | | | | | | | no finished layout: three runs stopped before sign-off, none by the design |
| `sfl_tag_pipe` | | | | | | | | | | | | not laid out |
| `sfl_mshr` (as its parts) | | | | | | | | | | | | not laid out; the fill engine's first attempt stopped in pin placement, the whole unit's first layout in clock tree synthesis |
| `sfl_axi_master`, `sfl_ingress`, `sfl_data_array` | | | | | | | | | | | | not laid out (over 40,000 cells) |

`make model` (outside CI) finds no error in either Murphi model with every fix in, and each of the five
variants with a fix removed finds its counterexample.

Error injection, the soak and the invariants run in `make test`. Fourteen top-level cases plant correctable and
uncorrectable errors in the tag RAM, data banks, predictor and sampler through a test-side backdoor bound into
the RAM models, two more drive AXI error responses and mesh protocol errors beside four requesters, and six soak seeds run every feature at once with one reset in mid-traffic, planting sampler and predictor upsets while traffic runs. Six more cases cover errors that coincide (an AXI read error on a fill with tag or data ECC errors in its line, three errors driven in one cycle at the ports), error B responses during a way disable and a whole-slice clean, saturation of the corrected-tag count, APB accesses to every address under traffic, and a reset during or just after each maintenance command and during the initialization sweep. Four more cases
check the first cycle after each of four resets in mid-traffic (two cases, with an APB access, requests and
write-data flits without credits, and a single response credit), a failed fetch that each kind of cache command
meets, and writes to the read-only fields of registers that also hold writable ones. Every random case
ends with a whole-slice clean, compares memory with the data checker's shadow and compares `OCCUPANCY` with
the tagged lines, and every case fails a write-back of a line that was not dirtied since its previous one.

Gate-level runs use unit netlists that the OpenROAD flow synthesized at 256 sets, because synthesis of the
whole 256-set slice as one netlist has not completed. Two sets have been used. The first was synthesized from
main at `b003239` (364,921 cells, 153 macros), and its digests match main at `ee3579e` but not the present
tree, whose victim selector registers its victim order in P2 (commit `18f97d8`). On the first set the whole
slice, built from all 14 netlists and its RTL wiring, leaves reset from X in Icarus with its 11 control
outputs known. In Verilator, top-level cases ran with the 10 smaller units as gates, with the data array and
the MSHR file together, with the ingress and the tag pipeline together, and with each of the ingress, tag
pipeline, data array and MSHR file alone. The present set carries the RTL of main at `2ed9def` (364,491 cells, 153
macros), with the victim selector, register block, AXI master and tag pipeline synthesized again after their
RTL changed. On it, every unit leaves reset from X with its
control fields known, the reset probes are caught, the whole slice leaves reset with its control outputs known
and the victim selector's unit test passes. The top-level cases ran with the 10 smaller units as gates, and
the other top-level runs were not repeated, for lack of time and memory on the shared machine. The cell models
carry no delays, so timing is not simulated, the Verilator runs start from random rather than X values, and
only seed 1 was run (Physical design, Gate-level simulation).

## Known issues

Open items, each with its reason. `dv/known_issues.txt` lists the tests that fail today and stay in the suite.

- Layout is done unit by unit at 256 sets from one config and SDC, with per-unit port budgets, because the
  256-set slice has about 360,000 cells (Physical design, Units). `sfl_predictor`, `sfl_regs`,
  `sfl_partition_ctrl`, `sfl_sampler`, `sfl_err_rec`, `sfl_maint` and `sfl_victim_sel` pass
  `make pnr PNR_TOP=<unit>`, each with every net routed and no router DRC violation: the error record in its
  second layout now that it registers its inputs (setup +80.9 ps WC and +440.6 ps BC, hold +26.4 ps and +27.0
  ps), the registers in their first, before the APB setup-phase fix (setup +10.9 ps WC and +165.4 ps BC, hold +42.4 ps and +27.8 ps), the
  maintenance unit in its second now that it registers a retried operation (setup +18.8 ps WC and +69.3 ps BC,
  hold +36.3 ps and +28.4 ps) and the partition controller in its first (setup +31.9 ps WC and +299.4 ps BC,
  hold +37.7 ps and +21.8 ps). The sampler passes in its first, now that it registers its P3 access (setup
  +3.1 ps WC and +46.3 ps BC, hold +28.0 ps and +4.6 ps, at 25% utilization). `sfl_stash_rsp` is a miss after
  two attempts (best WC setup -94.7 ps, BC hold -85.1 ps). Its slot release input met a boundary 113 ps short,
  which the unit now registers, and its macros' clock tree arrives 144 ps after its registers' tree, which
  hold repair does not absorb. `sfl_victim_sel` passes in its third layout (setup +0.6 ps WC and +173.5 ps BC,
  hold +50.2 ps and +31.1 ps). The first failed by 388.6 ps on the victim and quota chain. The second, on the
  RTL that registers the victim order in P2, failed only on two inputs into that register (-124.4 ps), whose
  budgets on main were generated from the unit's port timing before the change. The third ran on budgets
  regenerated from every unit's port timing. `sfl_wbb` has no finished layout: the first was cut off by a
  machine restart after global route (WC setup -160.8 ps there), the second was stopped by the memory guard in
  detailed routing while another layout ran beside it (-45.1 ps after global route, on the write data into its
  RAM macros), and a third was stopped in detailed routing at 10.7 GB to free memory. It needs about an hour
  and 11 GB with the machine to itself. The MSHR file's fill engine, the first part of a large unit, stopped
  in pin placement, because its 6,478 ports need a die edge twice that of its core at 40%. Its core now sits
  inside a 55 um margin. A second attempt reached placement but has no result. `sfl_tag_pipe` has not been laid out. Every
  attempt and its cause is in Physical design, Layouts (`make pnr-table`).
- Unit-level port timing (`make pnr-budgets`, every unit synthesized again on main `28940bc`) finds 6 of 97
  unit boundaries that do not fit 1,876 ps with 100 ps of route at each, and 3 that do not fit even with no
  route. They lie on two chains: the AXI read response through the MSHR file's join check and the tag
  pipeline's request outcome into the ingress (-366 ps with route, -66 ps without, since the AXI master keeps
  its R FIFO's MSHR index in a queue of its own; -493 and -193 ps before), and the data array's
  stall request through `pipe_stall` and the ingress into the maintenance unit (-31 ps, +269 ps). The victim
  result, 72 ps short before, has 105 ps to spare since the victim selector registered its order in P2. The
  budgets split a chain's spare time equally among its units' parts. The split at the middle of each
  boundary, used for every layout before main `28940bc`, left a unit's combinational path in mid-chain no
  margin. The response unit's second layout failed on such a path among others (-66.8 ps), and the
  write-back buffer's unfinished first layout was 160.8 ps short on one after global route (Physical design,
  Port budgets). The budgets on main before this regeneration still held the victim selector's port timing
  from before its registered order, so its second layout failed on them. Whole-slice synthesis optimizes
  across these boundaries, so the chains need registering or a joint layout before the tag pipeline, MSHR
  file and ingress can close alone (Physical design, Combinational boundaries). A joint layout top of two
  units is prepared (`syn/`), but the one tried, the victim selector with the partition controller, would not
  close its chain alone.
- The four units over 40,000 cells (`sfl_axi_master`, `sfl_data_array`, `sfl_ingress`, `sfl_mshr`) have not
  been laid out whole, because one of them needs several hours from floorplan to sign-off on this machine
  with one layout at a time. The MSHR file and the ingress are budgeted as parts along their own module
  boundaries (`make pnr-part-budgets PNR_PARENT=<unit>`, then `make pnr PNR_TOP=<part>`), but no part has
  finished a layout. The first tried, the MSHR file's fill engine, stopped in pin placement on its 6,478
  ports. The ingress's request table, issue slot and maintenance lock share a one-cycle chain that is 417 ps
  short across their three boundaries, so they must be laid out together, and the AXI master and the
  data array have no module boundary to split along (Physical design, Units over 40,000 cells).
- `make synth` passes with +161.9 ps of setup slack at the slow corner before placement (977,514 cells, 683
  macros), on main at `28940bc`, which holds the timing changes merged since the run before it. The AXI
  master's own R index queue, the register block's APB setup-phase fix and the commit drain's enable came
  after it and have not been synthesized at full size. The run took
  54 minutes on one core at a load of about 25, with a peak of 4.7 GB in its largest process. Its worst path
  runs from `axi_bid` through the AXI master's write ID lookup into its write pool, 27 cells deep, and its
  worst register-to-register path (+196.9 ps) is inside the data array, from an error-event register into the
  P6 line register, 40 cells deep. The macros take 874,824 um2, nine tenths of the cell area, as in the two
  runs before. The data array's 384 tiles take 792,542 um2 of it, with the 576-bit data word across two wide
  tiles and one narrow tile (Physical design, Full-size synthesis, and Microarchitecture, RAMs).
- CI on 2 cores was last run at `28940bc` (53.3 minutes, 103 minutes of CPU time), before four top-level cases
  and six proofs were added. The 8-core run at `2ed9def` took 138 minutes of CPU time, so we expect about 71
  minutes on 2 cores, by estimate and not by run. The CPU time of much the same tests has varied by a third
  between runs on this shared machine (Continuous integration, Run time).
- The top-level harness has not run with every unit as gates. A flat Verilator build of all 14 unit netlists
  held 3.5 GB and had not finished Verilating after 47 minutes (22 CPU minutes) on four cores shared at a load
  of about 30, so we stopped it. The 10-unit build Verilates in about 10 CPU minutes, so one of Verilator's
  stages grows faster than the design, and by that rate the flat build needs about 75 CPU minutes of Verilation,
  by estimate and not by run. An earlier hierarchical build was killed in its planning run (signal 9, most
  likely out of memory) and stopped while compiling (Physical design, Gate-level simulation). With the tag
  pipeline in gates the harness cannot read the tags, so such a run can only use `secondary_misses`. Every unit
  has passed a top-level case as gates. Of the ingress, tag pipeline, data array and MSHR file, two have run as
  gates at once (the data array with the MSHR file, and the ingress with the tag pipeline), but never three or
  four. Those runs with the larger units as gates are of the unit netlists synthesized from main at
  `b003239`, which match main at `ee3579e` but not the present victim selector, tag pipeline, AXI master or
  register block, and every `gls` target refuses a netlist whose digest differs from the tree. They have not
  been repeated. The present netlists carry the RTL of main at `2ed9def`, with the register block, AXI master
  and tag pipeline synthesized again after their changes at `6a53dcf`, `9f8b5a2` and `2ed9def`. After each of
  those the unit and whole-slice resets, the reset probes and the 10-unit top-level cases were run again, and
  all passed at `2ed9def`. The victim selector's unit test ran at `12ed10c` on its netlist, which has not changed.
- Formal: the issue-slot progress bound is proved for every depth by 2-induction, with 16 request-table
  entries in use. The MSHR free count is proved for every depth by 1-induction over a shadow count tree, and
  the write-back buffer by six 1-inductions that assume each other's rules (see "Formal proofs", section
  Tasks that assume each other). The ingress ordering rules are still bounded to 10 steps, which never fill
  the request table, an 11th step would double the proof's CPU time, and a 1-induction of the set interlock
  with helper invariants was not decided.
  The ownership proof on the tag pipeline cut therefore still assumes a set interlock proved only to 10 steps,
  and cannot exclude two tracker entries for one line, which only the slice checker covers in simulation. That
  a retried entry is issued again is not proved. Its sleep and readiness rule is proved on the request table by
  1-induction, but not that its named event comes or that the order rules release it. With the host at a load of 20
  to 30, four proofs of `make formal` can exceed the default 900 s time-out (`wbb__entries` took 346 s in one run and
  937 s in another), and `req_table__prove` took 880 s. On a 2-core CI machine a proof should get about one core, and
  none needs more than 0.41 of a core to finish in time. The last 2-core CI run (`28940bc`) came before the
  write-back tasks were split and the request-table proof was added (see "Formal proofs", section Running). In
  the 8-core CI run at `2ed9def` all 21 proofs passed.
- A two-bit tag error that flips the raw valid bit or partition field moves the wrong occupancy counter,
  which the record flags as `OCC_SUSPECT`. The same holds for an uncorrectable way that a miss overwrites as
  its victim, whose raw owner is decremented without a record of its own (`MULTIPLE` is set). A `TAG_UE`
  record gives set and way but no line address, because the stored tag is the damaged word.
- `MAINT_STATUS.WB_ERROR` is also set by an error B response taken in the cycle before the `MAINT_CMD`
  access, or in that cycle, as the interface specification states.
- Set dueling trails the better forced policy on several families. On main at `28940bc` at 256 sets
  (`make quality`) it takes 32.9% more misses on the cyclic family, 11.3% on alternating phases, 6.7% on
  aliased signatures and 4.6% on the partition mix, over the whole trace, mostly because 32 leader sets per
  policy are one set in eight at that size. At 2,048 sets (`make quality-full`, same commit) it takes 12.9%
  more on alternating phases, where the selector follows the previous phase, 8.9% on cyclic, 4.1% on the
  partition mix and 1.0% on aliased signatures.
- On the aliased-signature family the forced learned policy takes 17.6% more misses than SRRIP and 2.2% more
  than LRU at 256 sets (`make quality`), and 11.0% more than SRRIP and 5.3% more than LRU at 2,048 sets
  (`make quality-full`), both on main at `28940bc`. Dueling takes 1.0% more than SRRIP there at 2,048 sets.
  No target covers that family.
- `make quality-full` took 43 minutes of CPU and 28 minutes of wall time with `JOBS=2` on five cores on main
  at `28940bc`. On a loaded host a family gets about a quarter of a core and takes 17 to 25 minutes.
- If the way of a line being fetched takes an uncorrectable tag error while its R beat is held, the fill does
  not rewrite the tag word, so the next lookup loses the line with a write already completed to its requester
  (recorded with `DIRTY_LOSS`). The interface specification allows this, as it allows losing any dirty line to a
  tag UE. It does not say whether a stash over an uncorrectable data granule records a `DATA_UE`, and
  `top/err_fill_error_then_ecc` accepts either.
- The soak's random traffic seldom reaches two branches of its checks: a way disable or enable replaced by the
  next command before it was seen done (twice in seeds 107 to 112, both disables) and an error B response in
  the cycle before the `MAINT_CMD` access or in it (never). `top/soak_wb_error_window` and
  `top/soak_replaced_way` reach both through the soak's own checks and fail if they do not. Each of the three
  tightened checks failed with its own message on faults planted on the observation side of a copy of the
  harness (Test plan, Soak, Planted faults). Of four faults planted in copies of the RTL, each was caught
  in CI, but a shifted `WB_ERROR` window and a lost disabled-way update of a replaced disable only by the
  directed cases, and `WB_ERROR` cleared by a predictor command only by the random seeds. No bound checker
  asserts `WB_ERROR` or the disabled-way mask, so every catch came from a testbench check.
- Unit port timing moves by up to about 100 ps between two syntheses of nearly the same RTL, so a boundary
  with less margin (`ingress_maint_op_taken`, 28 ps) can fail in layout. The budgets of the parts of a large
  unit do not check the unit's own logic between its parts. The Verible format check of `make lint` reads
  `rtl/` only, so the joint layout top in `syn/` is linted and elaborated but its format is not checked.
- The soak's write-back check cannot see a duplicate write-back that leaves the line's bytes and poison
  unchanged. Lines touched by an invalidate under traffic go unchecked until the next quiet point, the
  whole-slice invalidate runs at quiet points only, and the CI seeds turn the cache over 1.29 to 1.39 times
  at seed 1 (5.15 to 5.48 times on the 24-phase seeds 101 to 112 of `make soak`).
