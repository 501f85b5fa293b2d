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
lay the units out from the smallest up. Cell counts include the macros, and
areas are those of the synthesized netlist.

.. list-table::
   :header-rows: 1
   :widths: 30 15 10 20

   * - Unit
     - Cells
     - Macros
     - Area (um2)
   * - ``sfl_predictor``
     - 1,890
     - 16
     - 4,618
   * - ``sfl_err_rec``
     - 4,605
     - 0
     - 688
   * - ``sfl_stash_rsp``
     - 3,272
     - 18
     - 5,396
   * - ``sfl_victim_sel``
     - 4,995
     - 0
     - 552
   * - ``sfl_maint``
     - 8,661
     - 0
     - 1,192
   * - ``sfl_sampler``
     - 11,584
     - 17
     - 6,026
   * - ``sfl_regs``
     - 12,740
     - 0
     - 1,612
   * - ``sfl_partition_ctrl``
     - 13,361
     - 0
     - 1,675
   * - ``sfl_wbb``
     - 23,518
     - 10
     - 6,127
   * - ``sfl_tag_pipe``
     - 33,940
     - 30
     - 12,339
   * - ``sfl_axi_master``
     - 43,702
     - 0
     - 6,439
   * - ``sfl_data_array``
     - 57,234
     - 48
     - 104,903
   * - ``sfl_ingress``
     - 57,285
     - 10
     - 10,512
   * - ``sfl_mshr``
     - 62,713
     - 4
     - 9,761

``make pnr-units PNR_UNITS="..."`` lays out a list of units one after another,
and ``make pnr-table`` collects their sign-off summaries into one table (unit,
cells, macros, area, utilization, worst setup and hold slack at WC and BC,
router DRC count, unrouted nets, result). A unit without a summary is a FAIL
row.

Floorplan
~~~~~~~~~

Every unit is drawn square at 40% core utilization with a 2 um halo around
each macro, except where ``syn/config.mk`` sets a core utilization for the
design by name. Units whose macros would take over half of the core get 25%:

- ``sfl_stash_rsp``, whose 18 register-file macros with their halos fill 61%
  of a core drawn at 40%. The macro placer left channels between macros no
  wider than two halos, which hold no standard-cell row. CTS put a dummy load
  cell at the clock pin of a macro in such a channel next to the core edge,
  and detailed placement found no free site within its search window of 27 um,
  so the first layout stopped with DPL-0036. With 25%, the same netlist passed
  clock tree synthesis with all 38 dummy loads placed (a trial from the
  earlier RTL's synthesis through CTS only).
- ``sfl_sampler``, whose 17 macros would fill 53% at 40%.

``sfl_predictor`` has macros that fill 63% of its core at 40%, but it passed
there and keeps that setting.

Units over 40,000 cells
~~~~~~~~~~~~~~~~~~~~~~~

``sfl_axi_master``, ``sfl_data_array``, ``sfl_ingress`` and ``sfl_mshr`` have
not been laid out. The first layout of ``sfl_mshr`` ran an hour and a half and
stopped in clock tree synthesis, and a unit of this size needs several hours
from floorplan to sign-off here, with one layout at a time on a shared
machine. A smaller set count would not help much, because these units hold
per-entry and per-way logic rather than per-set state. We propose to lay each
out in parts along its own module boundaries, with port budgets for the new
boundaries made the same way as those between units:

- ``sfl_mshr`` (10,615 flops, 4 macros): the state table
  (``sfl_mshr_table``), with its 64 entries and the lookup compares, as one
  part, and the fill engine (``sfl_fill_engine``) with the target-list RAM and
  the read request queue as the other.
- ``sfl_ingress`` (8,703 flops, 10 macros): the request table
  (``sfl_req_table``), the issue select with its age matrices
  (``sfl_ingress_issue``) together with the maintenance lock and credit
  returns, and the write-data buffer (``sfl_wdb``) with its RAM.
- ``sfl_data_array`` (1,373 flops, 48 macros): most of its cells are the
  16-way read select and the per-way write-data and address selects over
  576-bit words. One macro row already holds all 256 sets, so a smaller size
  saves neither macros nor cells. The banks (``sfl_ram_1p`` per way, with
  their selects) would be laid out in groups of four ways, and the ECC
  encoders, decoder and P4 to P7 stages as one more part. A group of ways
  needs a wrapper module that does not exist yet.
- ``sfl_axi_master`` (8,868 flops, no macro): the read and write ID tables
  (``sfl_ram_1r1w``, 64 entries each, below the macro threshold and so built
  of flops) as one part, and the channel logic with the read FIFO as the
  other.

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

With unit-level synthesis and 100 ps of route, 27 of the 97 boundaries do not
fit the period, and 14 do not fit even with no route. The worst are listed
below (``make pnr-budgets`` writes the whole table to
``build/syn/budget/boundaries.txt``, and the column with no route comes from
``syn/port_budget.py`` run on the same port timing with ``--route 0``). A
negative slack is split between the two sides, so both units fail on that
boundary by half of it.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Slack (ps)
     - With no route
     - Boundary and the chain through it
   * - -728
     - -328
     - victim selector P3 result to tag pipeline, occupancy update to
       partition controller, quota flags back to the tag pipeline and the
       victim request of P2 (four boundaries on one path)
   * - -574
     - -174
     - AXI read response through the MSHR join check into the tag pipeline's
       P3, hit-slot release to the stash unit and its wake-up event back to
       the ingress and tag pipeline (four boundaries)
   * - -555
     - -255
     - AXI read response through the MSHR join check into P3 and the request
       outcome to the ingress (three boundaries)
   * - -533
     - -133
     - data array stall request into the tag pipeline's stall, which reaches
       the P3 commands to other units
   * - -486
     - -286
     - MSHR lookup, tag pipeline P1 to the MSHR file and back
   * - -450
     - -130
     - tag pipeline P3 check into the MSHR file

These figures come from each unit synthesized alone, on the present RTL. The
tag pipeline's error event into the error record, which was 637 ps short, now
has 817 ps to spare, because the error record registers its inputs. The timing
restructure of the tag pipeline and victim selector took the worst chain from
-915 ps to -728 ps, while the chain through the hit-slot release went from
-499 ps to -574 ps. The last complete full-size synthesis of the whole slice,
which can optimize across unit boundaries, reported no failing path, so the
table shows what unit-by-unit layout can close rather than the timing of the
slice itself.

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
