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
- 64 MSHRs with up to 8 merged targets each, 32 write-back entries and a 64-entry write tracker. A dirty victim
  is evicted only after its write-back and tracker entries are reserved.
- Learned reuse-distance replacement (predictor, 64 sampled sets, temporal-difference training, signed ETR,
  bypass) beside SRRIP on every line, chosen per partition by set dueling or forced by register.
- 16 partitions with way masks and minimum and maximum quotas, committed from shadow registers at an epoch
  boundary.
- Maintenance: clean and invalidate by address, by set and way or for the whole slice, way flush-and-disable
  under traffic, predictor flush, sampler rotation, an ECC scrubber, error records and an interrupt.
- AXI4 master with read and write ID pools and out-of-order returns, and APB4 registers as given in the
  Sweetfern-LLC slice interface (Register map) and `sw/include/sfl_regs.h`.

## Documents

The notes are kept in `doc/` and cited by title and section.

| title | contents |
| --- | --- |
| Sweetfern-LLC slice interface | ports, channels, ordering rules and registers |
| Integration | file lists, defines, RAM macros, clock and reset, constraints, bring-up and neighbours |
| Microarchitecture | units, pipeline, stalls, RAMs and their macro mapping |
| Design review | review findings, fixes and the tests that cover them |
| Protocol model | the Murphi models of the ordering and retry protocol |
| Test plan, Formal proofs, Mutation testing, Replacement quality | verification plan and results |
| Physical design | unit sizes, port budgets, layouts, full-size synthesis and gate-level runs |
| Continuous integration | how CI shares its jobs, and its measured run time |

## Build and test

CI runs `.ci/run`, which checks that every tool is present and then runs one make command, with `JOBS` set
to the number of cores unless given. The targets run side by side under one job limit
(Continuous integration, Jobs).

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
| `make model` | the Murphi models (outside CI, needs the Debian package `rumur`) |
| `make synth` | full-size synthesis and slow-corner timing with the OpenROAD flow (outside CI) |
| `make pnr` | every unit of the slice laid out at 256 sets to route and sign-off, those over 40,000 cells as their parts, one after another, then the layout table of those tops, `make gls-reset-slice` and `make gls-traffic-slice`, failing when any layout or check fails (outside CI) |
| `make pnr PNR_TOP=<top>`, `make pnr-units`, `make pnr-table` | layout of one unit or part, or of a list of units, at 256 sets to route and sign-off, and the table of their results (outside CI) |
| `make pnr-budgets` | per-unit port budgets from each unit's synthesized port timing, into `syn/constraint.sdc` (outside CI) |
| `make pnr-part-budgets PNR_PARENT=<unit>` | port budgets of the parts of a large unit, each laid out with `make pnr PNR_TOP=<part>` (outside CI) |
| `make gls`, `make gls-top GLS_UNITS="<units>"`, `make gls-reset`, `make gls-reset-slice`, `make gls-reset-probe`, `make gls-unit GLS_UNIT=<unit>` | gate-level runs on the 256-set unit netlists: top-level cases with the named units as gates, each unit's and the whole slice's reset from X in Icarus, the reset probes, or a unit test (outside CI) |
| `make gls-traffic-slice`, `make gls-traffic-rtl` | a directed test of writes with dirty victims, reads and a whole-slice clean through the mesh, AXI and APB ports of the whole 256-set slice, built from its 14 unit netlists in Icarus or from the RTL in Verilator (outside CI) |

`make pnr` covers the slice in 26 layouts at 256 sets, all from `syn/config.mk` and `syn/constraint.sdc`. Each unit
under 40,000 cells is laid out whole, and each of the four larger units (`sfl_ingress`, `sfl_mshr`, `sfl_data_array`
and `sfl_axi_master`) as its parts, so the logic of every unit lies in exactly one layout (Physical design, Units
over 40,000 cells). Every layout runs to its end, and one that stops, or whose summary is missing or does not read
PASS, fails the target. The gate-level checks then run on the 256-set unit netlists: one directed test through the
whole slice, and its reset from X with every control output known. `make pnr PNR_TOP=<top>` lays out one top, and
the whole slice only when it is named (`PNR_TOP=sfl_slice`) (Physical design, Layouts).

Tools: Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys with bitwuzla and ABC, GNU make,
g++, Python 3, and ccache from Debian when it is installed. The gate-level runs also need Icarus Verilog, and
`synth`, `pnr` and `gls` need the OpenROAD flow scripts in `FLOW_HOME` with the ASAP7 platform.

## Measured results

Figures are for the default build (2,048 sets) unless stated. Rows marked (older RTL) were measured on
earlier RTL, and each such row says which.

| target | required | measured | make target |
| --- | --- | --- | --- |
| hit throughput, four requesters, random addresses, two reads per write, 4,096 lines resident | 0.95 requests per cycle | 0.992 | `make test` (`top/perf_hit_throughput`) |
| the same with every way of every set resident | 0.95 requests per cycle | 1.000 | `make test` (`top/perf_hit_throughput`) |
| idle read-hit latency, acceptance to first data beat | 14 cycles | 12 cycles | `make test` (`top/perf_read_hit_latency`) |
| streaming misses at a 120-cycle round trip, clean victims | 30 bytes per cycle | 30.26 | `make test` (`top/perf_stream_miss`) |
| the same with dirty victims | 30 bytes per cycle | 30.83 | `make test` (`top/perf_stream_dirty`) |
| configuration commit, accepted requests lost per commit | 4 | 0.0 | `make test` (`top/perf_commit_bubbles`) |
| the same counted as responses lost per commit | 4 | 4.0 | `make test` (`top/perf_commit_bubbles`) |
| way flush-and-disable at 50% load, a third of the lines dirty | 10,000 cycles | 4,418 | `make test` (`top/perf_way_disable`) |
| learned policy, share of the LRU-to-MIN miss gap closed, cyclic set at 1.25 times capacity, 256 sets | at least 50% | 95.5% (95.7% in the second half) | `make quality` |
| learned against SRRIP misses, stream over a resident set, 256 sets | at most +2% | -1.20% (+0.00% in the second half) | `make quality` |
| the same two targets at 2,048 sets, all seven families run | at least 50%, at most +2% | 95.6% (95.9% in the second half), and +0.00% in both windows against the model's and the RTL's SRRIP (older RTL, also before the AXI master's R index queue, the APB setup-phase fix and the commit drain's enable) | `make quality-full` |
| RTL line and branch coverage | 90% | 99.1% of line points, 99.2% of branch points | `make coverage` |
| test-plan cover points | all | 94 of 94 hit | `make coverage` |
| mutants killed or proved equivalent | all but two waived | 29 killed, 2 proved equivalent, 1 waived of 32 rows (30 drawn, 2 added by hand) | `make mutants` |
| slow-corner setup slack at 1,876 ps, full size, after synthesis | 0 ps or more | +139.8 ps, no failing endpoint, +307.7 ps between registers, 875,474 cells and 683 macros of 874,824 um2, worst path from the `axi_rid` input under its 560 ps budget into the read ID pool's next-ID register, 30 cells (older RTL, before the registered P1 lookups of the write-back buffer and response unit and the request store) | `make synth` |
| unit boundaries at 256 sets, each unit synthesized alone, 100 ps of route at each crossing | fit 1,876 ps | 100 of 100 fit, the tightest with +137 ps (+237 ps or more with no route) | `make pnr-budgets` |
| boundaries between the parts of the four units over 40,000 cells, 100 ps of route at each crossing | fit 1,876 ps | 48 of 48 fit, the tightest with +304 ps (MSHR file), +106 ps (data array) and +180 ps (ingress), the AXI master's two parts share no signal | `make pnr-part-budgets PNR_PARENT=<unit>` |
| the 26 unit and part layouts of `make pnr` at 256 sets to sign-off, setup and hold slack at WC and BC, router DRC violations, port delays referenced to a flop | 0 ps or more, none | 18 of 26 tops pass on the present RTL and budgets, among them `sfl_req_table` in its third attempt, `sfl_data_read` in its second and `sfl_wbb` in its second on the present RTL, with its repair margins. `sfl_partition_ctrl` passes under older budgets. `sfl_tag_pipe` misses by 23.4 ps on the present RTL in its fifth attempt, `sfl_data_way_group` misses (its detailed routing needs over 24 GB, and it is 447.3 ps short after global route), and five parts have no layout (Unit layouts, below) | `make pnr PNR_TOP=<top>` |
| whole 256-set slice from its 14 unit netlists of the present RTL (367,952 cells, 153 macros), started from X in Icarus: full-line writes of 20 lines into each of four sets, partial writes, a read of each of the 88 lines and a whole-slice clean | pass | pass, 88 reads and 92 completions checked, 88 AXI writes (66 before the clean, at least 16 required) and 73 AXI reads, the 88 lines matched in memory after the clean, 70,397 checks in 5,657 cycles | `make gls-traffic-slice` |
| the same test on the 256-set RTL in Verilator, with the bound checkers, on the RTL before the registered write-data read of the MSHR file and the starvation holds | pass | pass, the same counts, 70,409 checks in 5,662 cycles | `make gls-traffic-rtl` |
| whole 256-set slice from the same 14 unit netlists, reset from X in Icarus | control outputs known and low in reset, 32 and 32 credits | pass, 11 outputs known in each of 1,417 cycles, 32 and 32 credits | `make gls-reset-slice` |
| each unit netlist at 256 sets, reset from X in Icarus | listed control fields known and at their reset values | 14 of 14 units pass on the netlists of the present tree, 111 fields, 29,415 checks, and 7 of 7 reset probes caught on their own fields on an earlier set of netlists | `make gls-reset`, `make gls-reset-probe` |
| top-level cases with the 10 smaller units as gates (142,999 cells, 61 macros), netlists of the RTL before the registered write-data read and the starvation holds | pass | pass, `reads` (3,200 reads) and `dirty_victims` (1,004 reads, 1,796 completions, 240 write-backs), memory compared after a whole-slice clean and occupancy matched | `make gls-top GLS_UNITS="<units>" GLS_CASES="<cases>"`, `make gls` |
| top-level cases with the data array and MSHR file as gates (130,961 cells, 52 macros), and with the ingress and tag pipeline as gates (86,921 cells, 40 macros), on the netlists of the row above | pass | pass, `reads` and `dirty_victims` with the same figures, and `secondary_misses` (537 requests checked) | `make gls-top GLS_UNITS="<units>" GLS_CASES="<cases>"` |
| top-level cases with the data array, MSHR file or ingress alone as gates, and with the tag pipeline alone, older RTL, before the victim selector registered its order in P2 | pass | pass, `reads` and `dirty_victims` with each of the three, `secondary_misses` with the tag pipeline (533 requests checked) | `make gls-top GLS_UNITS="<units>" GLS_CASES="<cases>"` |
| gate-level unit test of the victim selector on its 8,492-cell netlist | pass | pass, 40,041 checks | `make gls-unit GLS_UNIT=victim_sel` |
| CI on 8 cores (`JOBS=4`, beside the synthesis of the gate-level netlists and the gate-level runs, on a tree that differs from the present one only in comments of `syn/config.mk` and in documents) | half an hour | 35.6 minutes (2,133 s), 142 minutes of CPU time, every target passed (154 tests with 129 top-level cases, 21 proofs), so about 71 minutes on 2 cores of its own by its CPU time (estimate), and 27.3 minutes with `JOBS=5` beside one layout on an older tree (93 minutes of CPU time) | `.ci/run` |
| CI on 2 cores (`JOBS=2`, `taskset -c 6,7`) | well inside two hours | 151.7 minutes (9,099 s), 175 minutes of CPU time, every target passed (120 tests with 95 top-level cases, 21 proofs), run beside a layout and a full-size synthesis that shared its two cores and left it 1.16 of them, so the wall time is an upper bound, and about 88 minutes on 2 cores of its own by its CPU time (estimate) (older tree, before the registered P1 lookups, the request store and the lookup and quota cases) | `.ci/run` |
| CI build folder at its peak, sampled every 30 s | under 3 GB | 1,355 MB on 8 cores, 1,189 MB on 2 cores (older tree), no precompiled header or object left | `.ci/run` |

`make model` (outside CI) finds no error in either Murphi model with every fix in (`pipe.m` 17.4 million
states in 259 s, with the request outcome applied one cycle after P3), and each of the five variants with a
fix removed finds its counterexample.

The gate-level runs use unit netlists that the OpenROAD flow synthesized at 256 sets, because synthesis of the
whole 256-set slice as one netlist has not completed. The cell models carry no delays, so timing is not
simulated. The Verilator runs start from random rather than X values, and only seed 1 was run (Physical design,
Gate-level simulation).

### Unit layouts

The latest layout of each of the 26 tops of `make pnr`, from `make pnr PNR_TOP=<top>` at 256 sets, 1,876 ps,
WC and BC corners (Physical design, Layouts). Slacks are in ps and area in um2. Every layout of the present RTL
has its port delays referenced to a flop's clock pin and is timed under the present budgets. The older row of
`sfl_partition_ctrl` has no macros, so its reference was a flop as well.

| top | cells | macros | area | util. | WC setup | WC hold | BC setup | BC hold | DRC | unrouted | result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `sfl_predictor` | 3,623 | 16 | 4,862 | 41% | +9.7 | +67.4 | +173.2 | +17.0 | 0 | 0 | pass, present RTL and budgets |
| `sfl_stash_rsp` | 17,612 | 18 | 7,394 | 27% | +123.0 | +28.6 | +257.4 | +1.9 | 0 | 0 | pass, present RTL and budgets, after two misses on older RTL |
| `sfl_sampler` | 12,548 | 17 | 6,331 | 26% | +30.5 | +28.2 | +260.0 | +17.1 | 0 | 0 | pass, present RTL and budgets |
| `sfl_wbb` | 25,655 | 10 | 6,425 | 42% | +19.3 | +26.4 | +184.1 | +5.8 | 0 | 0 | pass, present RTL and budgets, second attempt on them, with its repair margins (the first missed BC hold by 0.3 ps with 27 max slew violations), laid out at 4f47f1c, whose `rtl/` and `syn/` differ from the present ones only in comments and a pin-group name that matched no port |
| `sfl_wdb` (ingress part) | 2,523 | 10 | 3,113 | 27% | +63.8 | +43.0 | +182.1 | +8.3 | 0 | 0 | pass, present RTL and budgets |
| `sfl_mshr_targets` (MSHR part) | 1,496 | 4 | 1,295 | 27% | +56.5 | +39.1 | +138.5 | +6.6 | 0 | 0 | pass, present RTL and budgets, second attempt |
| `sfl_fill_engine` (MSHR part) | 15,781 | 0 | 2,361 | 45% | +48.6 | +72.4 | +173.9 | +29.1 | 0 | 0 | pass, present RTL and budgets, second attempt (the first misses by 13.2 ps under them) |
| `sfl_err_rec` | 6,230 | 0 | 807 | 48% | +93.9 | +26.0 | +424.9 | +27.5 | 0 | 0 | pass, present RTL and budgets |
| `sfl_victim_sel` | 8,735 | 0 | 907 | 42% | +5.2 | +55.1 | +216.1 | +30.8 | 0 | 0 | pass, present RTL and budgets |
| `sfl_maint` | 10,091 | 0 | 1,386 | 43% | +65.3 | +30.0 | +179.5 | +29.1 | 0 | 0 | pass, present RTL and budgets |
| `sfl_partition_ctrl` | 15,538 | 0 | 1,823 | 46% | +31.9 | +37.7 | +299.4 | +21.8 | 0 | 0 | pass, present RTL, older budgets |
| `sfl_regs` | 16,079 | 0 | 1,877 | 47% | +3.2 | +27.4 | +160.6 | +26.2 | 0 | 0 | pass, present RTL and budgets |
| `sfl_data_write` (data array part) | 4,042 | 0 | 600 | 48% | +335.5 | +86.7 | +627.6 | +27.9 | 0 | 0 | pass, present RTL and budgets |
| `sfl_data_access` (data array part) | 6,283 | 0 | 804 | 51% | +26.6 | +16.9 | +143.1 | +8.2 | 0 | 0 | pass, present RTL and budgets |
| `sfl_data_read` (data array part) | 18,715 | 0 | 2,426 | 48% | +5.3 | +66.1 | +490.7 | +26.6 | 0 | 0 | pass, present RTL and budgets, second attempt (the first, on older RTL, missed by 9.9 ps) |
| `sfl_maint_lock` (ingress part) | 3,159 | 0 | 386 | 46% | +62.3 | +47.7 | +294.7 | +29.1 | 0 | 0 | pass, present RTL and budgets |
| `sfl_ingress_issue` (ingress part) | 540 | 0 | 66 | 50% | +97.2 | +12.5 | +107.7 | +6.0 | 0 | 0 | pass, present RTL and budgets, after a miss on older RTL |
| `sfl_ingress_mesh` (ingress part) | 11,589 | 0 | 1,649 | 41% | +24.5 | +12.5 | +63.3 | +6.0 | 0 | 0 | pass, present RTL and budgets |
| `sfl_req_table` (ingress part) | 39,112 | 0 | 5,158 | 44% | +56.0 | +37.8 | +161.9 | +31.4 | 0 | 0 | pass, present RTL and budgets, third attempt (the first two, on older RTL, missed by 55.3 ps and 26.9 ps) |
| `sfl_tag_pipe` | 37,380 | 30 | 13,007 | 42% | -23.4 | +12.5 | +92.6 | +0.6 | 0 | 0 | miss, present RTL and budgets, fifth attempt (the fourth, on older RTL, missed by 61.7 ps): WC setup on 8 endpoints from the victim's way index to the write-back address, and 3 max slew violations |
| `sfl_data_way_group` (data array part) | | 12 | 27,804 | 42% | -447.3 | | | | | | miss after two attempts on the present RTL and budgets, both stopped for lack of memory in detailed routing at 24.4 GB, WC setup after global route |
| `sfl_mshr_table`, `sfl_mshr_read_queue`, `sfl_req_store`, `sfl_axi_reader`, `sfl_axi_writer` | | | | | | | | | | | not laid out |

## Known issues

Open items, each with its reason. `dv/known_issues.txt` lists the tests that fail today and stay in the suite.

- Layout is done unit by unit at 256 sets with per-unit port budgets, because the 256-set slice has about 370,000 cells (Physical design, Units).
- `sfl_partition_ctrl` passed its layout under budgets older than the present ones and has not been laid out again (Unit layouts).
- Plain `make pnr` fails today: `sfl_tag_pipe` and `sfl_data_way_group` miss and five parts have no layout (Unit layouts).
- `sfl_data_way_group` missed after two attempts on the present RTL: its detailed routing was stopped for lack of memory at 24.4 GB on eight threads and on four, and after global route it is 447.3 ps short from the access part's bank selects to a macro's chip enable, which needs a registered boundary between the access part and the way groups (Physical design, Misses and unfinished layouts).
- `sfl_tag_pipe` misses by 23.4 ps of WC setup on the present RTL and budgets in its fifth attempt, on 8 paths from the victim's way index (`victim_pipe_result_p3`) through the P3 commit to the write-back address (`pipe_wbb_alloc_p3`), with 3 max slew violations. The victim selector now registers its pick and the commit forms its commands ahead of the resource checks, which took the miss from 61.7 ps, but the victim result, the commit and the write-back buffer still share one cycle, so these paths need a registered boundary (Physical design, Misses and unfinished layouts).
- The four units over 40,000 cells have not been laid out whole, because each needs several hours from floorplan to sign-off (Physical design, Units over 40,000 cells).
- Five parts (`sfl_mshr_table`, `sfl_mshr_read_queue`, `sfl_req_store`, `sfl_axi_reader` and `sfl_axi_writer`) have no layout yet, because the host runs at most two layouts at once within its memory and the tops with misses were laid out first (Physical design, Misses and unfinished layouts).
- The reset synchronizer of `sfl_slice` (two flops) belongs to no unit, so it is in no layout (Physical design, Layouts).
- Eight parts and `sfl_regs` have ports with less than 100 ps inside them under the present budgets, the least +19.4 ps in the maintenance lock from `pipe_stall` to `ingress_maint_op_taken`, and the issue slot once missed its layout on a path with over 150 ps inside it in synthesis before the pick moved into the request table, so the part margins of `make pnr-part-budgets` do not settle a layout (Physical design, Units over 40,000 cells).
- The full-size synthesis (+139.8 ps) is of RTL several changes older than the present (the registered P1 lookups, the request store, the registered part boundaries, the request table's own pick, the starvation holds, the acceptance taken off the table's long chains, the registered victim pick, the commit's early commands and the read part's write-back data register), and its `check_setup` report was not read, because a run needs memory that the layouts held (Physical design, Full-size synthesis).
- The worst full-size path (+139.8 ps, from `axi_rid` into the read ID pool's next-ID register) lies within 10% of the period under the 560 ps budget that the slice gives its AXI inputs, so it depends on the interconnect leaving the slice at least that much of the cycle (Physical design, Full-size synthesis).
- The gate-level top-level runs and the victim selector's gate-level unit test are of netlists of the RTL before the MSHR target lists registered their write-data read and before the starvation holds, which differ from the present netlists in the MSHR file, ingress, tag pipeline, victim selector, data array and write-back buffer (Physical design, Gate-level simulation).
- The whole slice in gates has run only the one directed traffic test in Icarus, because the flat Verilator build of the top-level harness with every unit as gates did not finish Verilating in two attempts and its hierarchical build ran out of memory. In the harness at most two of the ingress, tag pipeline, data array and MSHR file have run as gates at once, and the runs of each of them alone are of netlists older than the present RTL (Physical design, Gate-level simulation).
- A run with the tag pipeline as gates can only use `secondary_misses`, because the harness cannot read the tags from gates (Physical design, Gate-level simulation).
- The build and check scripts (Python, Tcl, shell and make files outside `rtl/`) come to about 4,300 lines, because they hold the checks' own logic: the mutant runner with its job sharing, the budget split and the gate-level netlist checks.
- CI on 2 cores took 151.7 minutes, past the two-hour limit, on an older tree beside a layout and a full-size synthesis that left it 1.16 of its two cores. The present tree has not been run on 2 cores, and its CPU time gives about 71 minutes there (estimate), while the CPU time of much the same tests has varied by a third between runs (Continuous integration, Run time).
- The pipeline model and its starvation variant take 259 s and 212 s of the five-minute limit that `make model` sets, so a busy host can time them out (Protocol model, Runs).
- The ingress ordering rules are proved only to 10 steps, which never fill the request table, because an 11th step doubles the CPU time and a 1-induction of the set interlock was not decided (Formal proofs, Not proved).
- The ownership proof on the tag pipeline cut assumes that bounded set interlock, so it cannot exclude two tracker entries for one line, which only the slice checker covers in simulation (Formal proofs, Exclusive ownership across units).
- That a retried entry is issued again is not proved, because only its sleep and readiness rule is proved, not that its named event comes or that the order rules release it (Formal proofs, Not proved).
- That each starvation hold names the oldest entry that retried for lack of its class is checked in simulation only, and the pipeline model does not model the holds' choice of entry (Formal proofs, Protocol model).
- The request table sets a new entry's ahead bits beside the holds' search and enables each age slot on its own, which relies on the live slots being packed from slot 0 and free slots carrying no mark. Only the simulation checker covers those two facts, not the table's proof (Microarchitecture, Ingress).
- A unit's port delays are referenced to one of its flops, so each port budget also carries the skew between that flop's clock and that of the flop the port path meets, up to about 80 ps in the response unit after CTS (Physical design, Port budgets).
- The SDC sets no clock uncertainty, derate or clock transition, and the RAM macros have typical-corner timing only, used at WC and BC, so several slacks of a few picoseconds carry no margin for jitter or variation (Integration, Constraints).
- Four proofs took over 900 s of wall-clock time on a host at a load of 30 to 50, so the default time-out can fail them on a loaded host (Formal proofs, Running).
- A two-bit tag error that flips the raw valid bit or partition field moves the wrong occupancy counter, which the record flags as `OCC_SUSPECT`.
- An uncorrectable way that a miss overwrites as its victim has its raw owner decremented without a record of its own, so `MULTIPLE` is set.
- A `TAG_UE` record gives set and way but no line address, because the stored tag is the damaged word.
- `MAINT_STATUS.WB_ERROR` is also set by an error B response in the cycle before the `MAINT_CMD` access or in that cycle, as the interface specification states.
- A line whose tag word takes an uncorrectable error while its fetch is outstanding is lost with the writes merged into the fetch at the first lookup of its set (`DIRTY_LOSS`), because the fill writes only the data, as the interface specification gives (Poison and ECC).
- Set dueling trails the better forced policy at 256 sets by 32.9% (cyclic), 11.3% (alternating phases), 6.7% (aliased signatures) and 4.6% (partition mix), because 32 leader sets per policy are one set in eight at that size (Replacement quality, Set dueling).
- At 2,048 sets dueling trails by 12.9% on alternating phases, where the selector follows the previous phase, and by 8.9%, 4.1% and 1.0% on cyclic, partition mix and aliased signatures (older RTL) (Replacement quality, Set dueling).
- On aliased signatures the forced learned policy takes 17.6% more misses than SRRIP and 2.2% more than LRU at 256 sets, and 11.0% and 5.3% at 2,048 sets (older RTL), and no target covers that family (Replacement quality, The learned policy on aliased signatures).
- `make quality-full` takes 43 minutes of CPU time and 28 minutes with `JOBS=2`, and a family can take 17 to 25 minutes on a busy host (Replacement quality, Run time).
- The soak's random traffic seldom replaces a way disable or enable before it is seen done, and at the CI seeds never hits the `WB_ERROR` window (9 times over the 24 seeds 301 to 324 of `make soak`), so `top/soak_replaced_way` and `top/soak_wb_error_window` drive both (Test plan, Soak).
- No bound checker asserts `WB_ERROR` or the disabled-way mask, so each of the four faults planted in copies of the RTL was caught in CI by a testbench check, two only by the directed cases (Test plan, Planted faults).
- The write-back checks cannot see a duplicate write-back that leaves the line's bytes and poison as they were, because such a write carries no later version of the line (Test plan, Invariants of the random cases).
- Lines in the scope of an invalidate under traffic go unchecked until the next quiet point, because the invalidate may drop a write completed before it or keep a later one (Test plan, Soak).
- The whole-slice invalidate runs at quiet points only, because under traffic it would leave every written line unknown until the next one (Test plan, Soak).
- The CI soak seeds turn the cache over only 1.28 to 1.44 times at seed 1, against 4.99 to 5.67 times on the 24-phase seeds 401 to 416 of `make soak` (Test plan, Soak).
- A data granule found uncorrectable keeps its stored word until it is written, so two more flipped bits in it can decode as a correctable word and lose its poison, because SECDED detects at most two flipped bits in a word (Test plan, Soak).
