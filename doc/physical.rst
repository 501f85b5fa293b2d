Physical design
===============

The slice is synthesized and timed whole at full size (``make synth``), and laid
out unit by unit at 256 sets (``make pnr PNR_TOP=<unit>``), because the 256-set
slice has about 315,000 cells and does not route within the time a machine is
held. Every run uses the stock OpenROAD flow with ``syn/config.mk`` and
``syn/constraint.sdc``, at 1,876 ps, with the WC and BC corners of the ASAP7
PDK.

Units
-----

We took the cell count of every unit from a synthesis-only run at 256 sets
(``make budget-unit-<unit>``, which also measures the port timing below), and
lay the units out from the smallest up. Cell counts include the macros.

.. list-table::
   :header-rows: 1
   :widths: 30 15 10 20

   * - Unit
     - Cells
     - Macros
     - Area (um2)
   * - ``sfl_predictor``
     - 1,884
     - 16
     - 4,618
   * - ``sfl_err_rec``
     - 2,421
     - 0
     - 292
   * - ``sfl_stash_rsp``
     - 3,270
     - 18
     - 5,395
   * - ``sfl_victim_sel``
     - 5,051
     - 0
     - 563
   * - ``sfl_maint``
     - 8,661
     - 0
     - 1,192
   * - ``sfl_sampler``
     - 10,400
     - 17
     - 5,907
   * - ``sfl_regs``
     - 12,659
     - 0
     - 1,602
   * - ``sfl_partition_ctrl``
     - 13,133
     - 0
     - 1,640
   * - ``sfl_wbb``
     - 23,518
     - 10
     - 6,127
   * - ``sfl_tag_pipe``
     - 30,824
     - 30
     - 11,992
   * - ``sfl_axi_master``
     - 43,690
     - 0
     - 6,438
   * - ``sfl_data_array``
     - 56,536
     - 48
     - 137,779
   * - ``sfl_ingress``
     - 57,828
     - 10
     - 10,609
   * - ``sfl_mshr``
     - 62,713
     - 4
     - 9,761

``make pnr-units PNR_UNITS="..."`` lays out a list of units one after another,
and ``make pnr-table`` collects their sign-off summaries into one table (unit,
cells, macros, area, utilization, worst setup and hold slack at WC and BC,
router DRC count, unrouted nets, result). A unit without a summary is a FAIL
row.

Port budgets
------------

The slice's own ports keep the budgets of the neighbour blocks, 560 ps on each
side. A port between two units gets a budget computed from both sides, so that
the driver's output delay, the route between the units and the receiver's input
delay add up to the period. ``make pnr-budgets`` produces them in three steps:

- Every unit is synthesized at 256 sets and timed with zero port delays
  (``syn/port_timing.tcl``). For each port bit this gives the time the unit
  needs on its side: input to register with setup, and register to output with
  clock to output. It also gives every combinational path from an input bit to
  an output bit.
- ``syn/port_budget.py`` joins the units as ``rtl/sfl_slice.sv`` connects them,
  bit by bit, with the error-event slices and the wake-up struct resolved from
  ``rtl/sfl_pkg.sv``. Each boundary bit gets its latest arrival and its earliest
  required time over every path through it, with 100 ps of route added at every
  boundary. The period is split at the middle of the spare time. Along any path
  the splits then grow by at least the delay between them, so the budgets also
  add up through a unit's combinational paths.
- The budgets are written, rounded up to 5 ps, into the generated block of
  ``syn/constraint.sdc``, keyed on the design name. The SDC applies them only
  when the design is that unit.

Minimum delays are 35 ps on both sides of a unit boundary. A receiver assumes
its earliest input is a flop's clock-to-output with no logic, so every driver
must hold its outputs that long.

A unit laid out on its own has its own clock tree, while its neighbours sit on
the same balanced tree. Its port delays are therefore taken from the clock at
one of its flops (``-reference_pin``). Without this, the insertion delay of the
unit's tree counts as a hold violation on every input. The first layout of
``sfl_mshr``, run before this change, stopped in clock tree synthesis for that
reason. The hold repair met 14,531 endpoints failing by up to 382 ps on the AXI
read data and reached its buffer limit.

Combinational boundaries
~~~~~~~~~~~~~~~~~~~~~~~~

Many boundaries are combinational on both sides. The lookups of the MSHR file
and the write tracker return to the tag pipeline in the same cycle, the victim
selector's P3 result feeds the tag pipeline's commit, and the partition
controller forwards the P3 occupancy update into the quota flags that P2 uses.
We considered the three choices for them:

- Laying the units out together would put the tag pipeline, victim selector,
  partition controller and MSHR file into one layout of over 110,000 cells,
  which does not route in the time a machine is held here.
- Registering a boundary is an RTL change of the pipeline, which belongs to
  the timing work and would change the cycle behaviour the tests check.
- We set each side's budget from the synthesized timing, as above. This keeps
  one SDC and makes every shortfall visible at the boundary where it is.

With unit-level synthesis and 100 ps of route, 27 of the 96 boundaries do not
fit the period, and 18 do not fit even with no route. The worst are listed
below (``make pnr-budgets`` writes the whole table to
``build/syn/budget/boundaries.txt``). A negative slack is split between the two
sides, so both units fail on that boundary by half of it.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Slack (ps)
     - With no route
     - Boundary and the chain through it
   * - -915
     - -515
     - victim selector P3 result to tag pipeline, occupancy update to
       partition controller, quota flags back to the tag pipeline and the
       victim request of P2 (four boundaries on one path)
   * - -637
     - -537
     - tag pipeline error event into the error record, whose input logic
       takes 1,597 ps
   * - -588
     - -188
     - data array stall request to the tag pipeline
   * - -566
     - -366
     - MSHR lookup, tag pipeline P1 to the MSHR file and back
   * - -521
     - -321
     - AXI read response through the MSHR join check into the tag pipeline P3
   * - -499
     - -99
     - hit-slot release through the stash unit into the wake-up events

These figures come from each unit synthesized alone. The earlier full-size
synthesis of the whole slice, which can optimize across unit boundaries,
reported no failing path, so the table shows what unit-by-unit layout can
close rather than the timing of the slice itself. The budgets were made from
the RTL before the timing restructure of the tag pipeline and victim selector,
and must be regenerated with ``make pnr-budgets`` on the present RTL.

Tag pipeline chains
~~~~~~~~~~~~~~~~~~~

We shortened three of the chains of the tag pipeline without changing a
latency, a throughput target or an ordering rule. Every ``top/perf_*`` case
gives the same figure as before. ``make quality`` was not rerun.

- The partition controller takes the learned flags straight from the dueling
  selectors. Before, the P3 miss was forwarded into them, which put the miss
  decision, the selector compare and the P2 rank keys on one path through four
  boundaries. A policy choice can now lag one miss behind, which matters only
  with more than one request in flight, where the specification does not fix
  the victim. The quota flags are still forwarded.
- A set and way maintenance operation looks up the MSHR that reserves its way
  rather than the line its way holds. The lookup no longer waits for the tag
  RAM read and the way multiplexer, and it finds the same entry, because a
  reserved way holds its MSHR's line.
- P2 picks the uncorrectable way to repair and the fields of the tag error
  record, so the second occupancy decrement and the error event leave P3 from
  registers.

The unit figures below were taken with ``make budget-unit-<unit>
PNR_SET_BITS=8`` before and after, on the same machine and flow. Each is the
worst bit of the port group, in ps of the 1,876 ps target.

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Unit
     - Port timing
     - Before
     - After
   * - ``sfl_partition_ctrl``
     - register to ``part_flags``
     - 746.8
     - 201.6
   * - ``sfl_partition_ctrl``
     - ``pipe_part_update_p3`` to ``part_flags``
     - 570.4
     - 510.8
   * - ``sfl_partition_ctrl``
     - ``cfg`` to ``part_flags``
     - 615.7
     - no path
   * - ``sfl_tag_pipe``
     - register to ``pipe_mshr_lookup_p1``
     - 1,052.9
     - 326.1
   * - ``sfl_tag_pipe``
     - register to ``pipe_err_event``
     - 947.7
     - 424.7
   * - ``sfl_tag_pipe``
     - register to ``pipe_part_update_p3``
     - 854.1
     - 652.7
   * - ``sfl_tag_pipe``
     - ``victim_pipe_result_p3`` to register
     - 870.6
     - 756.6
   * - ``sfl_tag_pipe``
     - ``mshr_pipe_join_ok_p3`` to register
     - 683.2
     - 635.5
   * - ``sfl_mshr``
     - ``pipe_mshr_lookup_p1`` to ``mshr_pipe_lookup_p1``
     - 684.0
     - 714.4
   * - ``sfl_mshr``
     - ``axi_mshr_read_rsp`` to ``mshr_pipe_join_ok_p3``
     - 621.4
     - 728.1

The chains were then timed with ``syn/port_budget.py`` over the port timing of
every unit, the other units as synthesized from the same commit of main.

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Chain
     - Before, no route / 100 ps route (ps)
     - After (ps)
   * - victim selector P3 result, tag pipeline, partition controller, quota
       flags into P2
     - -368 / -768
     - +54 / -246
   * - MSHR lookup, tag pipeline P1 to the MSHR file and back
     - -254 / -454
     - +460 / +260
   * - tag pipeline error event into the error record
     - -384 / -504
     - -211 / -411
   * - AXI read response through the MSHR join check into P3, on to the
       response unit and the wake-up events
     - -275 / -626
     - -353 / -675

The victim chain is now limited by the quota flags. Its parts are the victim
selector's pick (497 ps), the tag pipeline from the victim to the decrement
(415 ps), the partition controller's select of the forwarded compares
(511 ps) and the victim selector's eligibility classes (451 ps). Each part is
a few levels of logic behind a wide fanout. Closing the last 250 ps would take
either a cycle between the P3 update and the P2 eligibility, which breaks the
quota rule for back-to-back misses (design review DR-7), or a joint layout of
the tag pipeline, victim selector and partition controller.

The error event chain is now limited by the error record's input logic. The
MSHR lookup fits with 260 ps to spare, although the set and way compare added
30 ps inside the MSHR file.

The AXI read response chain was not changed, and it came out 78 ps worse. The
MSHR file's path from the AXI head to the join check went from 621 to 728 ps
although its logic is the same, so unit synthesis moves this path by about
100 ps from one netlist to the next. The join check needs the R beat
at the head of the fill engine in the same cycle, because the engine claims
the entry there and reads its final target count. Registering the head would
delay every fill by a cycle and change the claim rule that the protocol model
checks (design review DR-2). The tag pipeline's part of the chain is the
decision after the join check (636 ps to the RAM write port) and the slot
release (286 ps). The rest lies in the AXI master, the MSHR file's compare of
the head against the checked entry (621 ps, most of it fanout buffering of the
head index) and the response unit.

Gate-level simulation
---------------------

``make gls`` simulates the 256-set slice as synthesized by the flow from
``syn/config.mk`` (``GLS_NETLIST`` may name an existing netlist of the same
size). The netlist is read with the ASAP7 cell models of the flow
(``*RVT*.v`` and ``empty.v``) and macro models.

- ``make gls-reset`` runs ``dv/gls/sfl_gls_reset_tb.sv`` in Icarus. Every net
  and every macro word starts at X, with the macro models of ``dv/gls/macros``.
  ``rst_n`` is low from time zero for 8 cycles and is then released with every
  valid low and every data input at zero. The testbench checks at every
  falling edge that the 11 control outputs (credits, valids, readies,
  ``apb_pready``, ``apb_pslverr`` and ``slice_irq``) are known, that they are
  low while in reset, and that 32 request and 32 write-data credits come back
  within 1,408 cycles after reset.
- ``make gls-top`` builds the top-level harness of ``dv/top`` on the netlist
  without the bound checkers and runs one case (``reads`` by default), whose
  reads are checked against the harness's memory.
- ``make gls-unit GLS_UNIT=<unit>`` runs a unit's own test from ``dv/unit`` on
  that unit's netlist at 256 sets, without its bound checker. This is the
  fallback when the slice netlist is out of reach.

Note that the testbench of ``gls-reset`` was checked against a stand-in model
of the slice ports only, where it passes and fails as intended (an X on
``slice_irq``, or 19 credits instead of 32).

Results
-------

Layout results are collected by ``make pnr-table`` and gate-level results by
the ``gls`` targets.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Run
     - Result
   * - ``make gls-unit GLS_UNIT=victim_sel``
     - PASS, 40,041 checks of the victim selector test on its 5,051-cell
       netlist
   * - ``make gls-reset``
     - not run, the 256-set slice synthesis for it was stopped unfinished
   * - ``make gls-top``
     - not run, for the same reason

``make pnr PNR_TOP=sfl_err_rec``, with the per-unit budgets, routes with no
unrouted net and no router DRC violation, and fails setup at WC on the
``err_events`` boundary, which is 637 ps short at synthesis.
``make pnr PNR_TOP=sfl_predictor`` passes: every net routed, no router DRC
violation, and positive setup and hold slack at both corners. It ran on the
present RTL with the budgets of the earlier RTL, whose predictor ports are
unchanged. ``make pnr PNR_TOP=sfl_stash_rsp`` stopped in clock tree synthesis, where
detailed placement could not place one clock-tree load cell (DPL-0036) among
the unit's 18 macros. That was its first attempt, and no other setting was
tried.

.. list-table::
   :header-rows: 1
   :widths: 16 8 7 8 7 9 8 9 8 5 8

   * - Unit
     - Cells
     - Macros
     - Area (um2)
     - Util. (%)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - DRC
     - Unrouted
   * - ``sfl_err_rec``
     - 3,432
     - 0
     - 375
     - 52
     - -140.7
     - +36.6
     - +407.1
     - +24.5
     - 0
     - 0
   * - ``sfl_predictor``
     - 3,546
     - 16
     - 4,846
     - 41
     - +14.6
     - +47.4
     - +211.9
     - +9.6
     - 0
     - 0

The worst WC path runs from ``err_events[91]`` into the error status. The first
layout of ``sfl_mshr``, with 560 ps on every port, stopped in clock tree
synthesis as described above, and no other unit reached its sign-off check.

The following was not done:

- Only ``sfl_err_rec`` and ``sfl_predictor`` were laid out to their sign-off
  check. One layout runs at a
  time on the machine, and the first ``sfl_mshr`` layout took the first hour
  and a half.
- The budgets and layouts are of the RTL before the timing restructure. They
  were not repeated on it.
