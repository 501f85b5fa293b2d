Physical design
===============

The slice is synthesized and timed whole at full size (``make synth``), and laid
out unit by unit at 256 sets (``make pnr PNR_TOP=<unit>``), because the 256-set
slice has about 360,000 cells (the sum of the unit table below) and does not route within the time a machine is
held. Every run uses the stock OpenROAD flow with ``syn/config.mk`` and
``syn/constraint.sdc``, at 1,876 ps, with the WC and BC corners of the ASAP7
PDK.

Units
-----

We took the cell count of every unit from a synthesis-only run at 256 sets
(``make budget-unit-<unit>``, which also measures the port timing below), and
lay the units out from the smallest up. Cell counts include the macros, and
areas are those of the synthesized netlist. The MSHR file and the tag pipeline
were synthesized on main at ``ee3579e``, with the join check in P2.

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
     - 3,270
     - 18
     - 5,396
   * - ``sfl_victim_sel``
     - 8,671
     - 0
     - 552
   * - ``sfl_maint``
     - 8,684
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
     - 12,888
     - 0
     - 1,670
   * - ``sfl_wbb``
     - 23,518
     - 10
     - 6,127
   * - ``sfl_tag_pipe``
     - 32,986
     - 30
     - 12,278
   * - ``sfl_axi_master``
     - 43,702
     - 0
     - 6,439
   * - ``sfl_ingress``
     - 57,285
     - 10
     - 10,512
   * - ``sfl_mshr``
     - 63,200
     - 4
     - 9,843
   * - ``sfl_data_array``
     - 79,801
     - 48
     - 107,015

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

A part with wide buses can have more ports than its die edge holds. The MSHR
file's fill engine has 6,478 ports, and its core at 40% gives a die of 323 um
around with 3,304 pin slots on M4 and M5, so its first layout stopped in pin
placement (PPL-0024). ``syn/pre_place.tcl`` now draws its core at 40% inside
a 55 um margin (``core_margins``), which gives a die of 187 um on a side and
7,720 slots. The standard cells keep their density, and every port gets up
to 55 um of wire to the core. A floorplan of the same netlist with the
margin placed all its pins (an OpenROAD run of ``initialize_floorplan`` and
``place_pins`` only). The margin is set there rather than in
``syn/config.mk``, because every edit of that file makes the gate-level
netlists' digest stale. A core at 9% would also have given enough slots,
but it spreads the logic over the die.

The pin placer spreads a unit's pins around its die. In the slice both ends
of a combinational path through a unit face the same neighbour, but laid out
alone the path can cross the die twice. ``syn/pre_place.tcl`` therefore places
the buses of such a path as one pin group on one edge, for the units it lists
by design name (``pin_groups``). It sets the group once the core exists and
before the pins are placed, and the database keeps it for the pin placement
step. The first entry is the write-back buffer's P1 lookup, whose 58 pins the
first layout spread over all four edges of its 128 um die. On that layout's
floorplan the group put them within 5.5 um of one another on one edge. The
file is not part of the gate-level netlists' digest, so the setting does not
make them stale.

Units over 40,000 cells
~~~~~~~~~~~~~~~~~~~~~~~

``sfl_axi_master``, ``sfl_data_array``, ``sfl_ingress`` and ``sfl_mshr`` have
not been laid out whole. The first layout of ``sfl_mshr`` ran an hour and a
half and stopped in clock tree synthesis, and a unit of this size needs
several hours from floorplan to sign-off here, with one layout at a time on a
shared machine. A smaller set count would not help much, because these units
hold per-entry and per-way logic rather than per-set state.

We lay them out in parts along their own module boundaries. A part is one
module instance of the unit, laid out as its own top (``make pnr
PNR_TOP=sfl_mshr_table``). ``syn/syn.mk`` names the parts of each unit
(``SFL_PARTS_<unit>``), and ``make pnr-part-budgets PNR_PARENT=<unit>``
budgets their ports with ``syn/port_budget.py --parent``:

- Every part is synthesized at 256 sets and its port timing taken, as for a
  unit (``make budget-unit-<part>``).
- A port between two parts is split from both parts' timing with 100 ps of
  route, as between units.
- A port wired straight to a port of the unit takes the unit's own budget for
  that bit, so that the parts meet the unit's neighbours as the unit does.
- A port that meets the unit's own logic between its parts (FIFOs, RAM
  wrappers, selects and registers in the unit's body) takes the budgets of the
  slice's own ports, 560 ps on each side, because that logic is not
  synthesized on its own. The unit's body is laid out in no part.

The budgets go into a generated block of ``syn/constraint.sdc`` per unit,
which the SDC applies when the design is one of the parts. The figures below
come from ``make pnr-part-budgets``, for the MSHR file on main 28940bc with
the unit budgets regenerated there, and for the ingress on main 9bf77a4
with the unit budgets of that commit. The MSHR file's block moved only on
``pipe_mshr_cmd_p3`` into the state table, by 55 to 95 ps, with the unit
budgets. The same run on the unit budgets before that regeneration writes
the block as it was committed, with 19 ps to spare on the fill engine's head
event, where these notes gave 84 ps. The ingress's block had been written
from the unit budgets of commit 019d0e5 with the middle split (Port
budgets), and its parts have now been synthesized again (the same cell
counts as on 37d4e03) and the block written anew.

.. list-table::
   :header-rows: 1
   :widths: 18 20 10 8 44

   * - Unit
     - Part
     - Cells
     - Macros
     - Boundaries between parts
   * - ``sfl_mshr``
     - ``sfl_mshr_table``
     - 30,973
     - 0
     - 5 boundaries, all fit (the tightest, the fill engine's head event
       into the table, with 19 ps to spare)
   * - ``sfl_mshr``
     - ``sfl_fill_engine``
     - 16,610
     - 0
     -
   * - ``sfl_ingress``
     - ``sfl_req_table``
     - 39,329
     - 0
     - 12 boundaries, 4 do not fit (-417 ps, below)
   * - ``sfl_ingress``
     - ``sfl_ingress_issue``
     - 4,800
     - 0
     -
   * - ``sfl_ingress``
     - ``sfl_maint_lock``
     - 2,166
     - 0
     -
   * - ``sfl_ingress``
     - ``sfl_wdb``
     - 444
     - 10
     -

The MSHR file's body holds the target-list RAM (its 4 macros) with its write
register and the 64-entry read request queue, about 15,500 cells. The
ingress's body holds the pending-write queue, the flit pairing, the two credit
returns and the error events, about 10,500 cells.

The ingress splits badly. Its issue decision runs in one cycle through three
of its parts: the request table's in-flight sets, the maintenance lock's
ready, the issue slot's pick and back into the request table. Along its own
module boundaries this chain crosses three boundaries and is 417 ps short
with 100 ps of route at each, and 117 ps short with none, so the request
table, the issue slot and the maintenance lock have to be laid out together.
The fourth, the request table's free entries into the issue slot, is 253 ps
short with route and 153 ps with none, because it starts from the tag
pipeline's request outcome, which arrives late in the unit's own budget (the
AXI read response chain under Combinational boundaries). On the unit budgets
of 019d0e5 the two were 502 ps and 483 ps short with route. The write-data
buffer has 1,145 ps to spare on its one boundary with them.

``sfl_axi_master`` and ``sfl_data_array`` have no module boundary to split
along. The AXI master is one module with its two ID tables (``sfl_ram_1r1w``,
64 entries each, built of flops) and its read FIFO, and the data array is one
module whose 16 ways of banks are a generate loop of ``sfl_ram_1p`` with
their selects, beside the ECC encoders and decoder. Parts of them need new
modules (groups of four ways, the ID tables with their lookups), which have
not been written, so they have no parts yet.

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
  boundary. The spare time of the worst path through a bit is shared equally
  among the units' parts of that path, where a unit's combinational path from
  an input to an output is a part of its own. Between two registers this
  splits the spare time at the middle. Along any path the splits then grow by
  at least the delay between them, so the budgets also add up through a
  unit's combinational paths.
- The budgets are written, rounded up to 5 ps, into the generated block of
  ``syn/constraint.sdc``, keyed on the design name. The SDC applies them only
  when the design is that unit.

Minimum delays are 35 ps on both sides of a unit boundary. A receiver assumes
its earliest input is a flop's clock-to-output with no logic, so every driver
must hold its outputs that long.

The budgets used to split every boundary at the middle of its spare time.
That gave a unit's combinational path between two boundaries of one chain no
margin at all, however much the chain had, because each end took half. With
the rounding to 5 ps such a path was budgeted 6 to 9 ps below its own
synthesized delay. Two layouts missed on exactly such a path: the response
unit's second layout on its P1 partition lookup (-66.8 ps, on a chain with
747 ps to spare), and the write-back buffer's first on its P1 lookup
(-160.8 ps after global route, on a chain with 419 ps to spare). ``syn/port_budget.py`` now shares the spare time by parts,
which leaves every split between two registers as it was. The worst margin of
each unit's combinational paths, with the port timing of the table under
Combinational boundaries (``1876 - input budget - output budget - delay``):

.. list-table::
   :header-rows: 1
   :widths: 22 48 15 15

   * - Unit
     - Worst combinational path
     - Middle split (ps)
     - Shared by parts (ps)
   * - ``sfl_wbb``
     - ``pipe_wbb_lookup_p1`` to ``wbb_pipe_lookup_p1``
     - -9.1
     - +130.9
   * - ``sfl_stash_rsp``
     - ``pipe_rsp_opcode_p1`` to ``rsp_pipe_partition_p1``
     - -6.4
     - +178.6
   * - ``sfl_predictor``
     - ``cfg_live`` to ``pred_pipe_row_p2``
     - +305.8
     - +550.8
   * - ``sfl_axi_master``
     - ``wbb_axi_write_req_valid`` to ``axi_wbb_write_req_ready``
     - +105.2
     - +320.2
   * - ``sfl_data_array``
     - ``pipe_stall`` to the write-data buffer read
     - +13.4
     - +8.5
   * - ``sfl_tag_pipe``
     - ``mshr_pipe_join_ok_p3`` to ``pipe_ingress_outcome_p3``, on the AXI
       read chain
     - -8.9 (another path)
     - -128.0
   * - ``sfl_mshr``
     - ``axi_mshr_read_rsp`` to ``mshr_pipe_join_ok_p3``, on the same chain
     - -6.4 (another path)
     - -129.2

A chain that is short now fails in each of its units by its share, where the
two end units took half each before. The AXI read chain (-493 ps before the AXI master's
own index queue) gave the AXI master -123.6 ps on ``axi_mshr_read_rsp`` and
the ingress -124.4 ps on ``pipe_ingress_outcome_p3``, where they had -248.6
and -249.4 ps. The ends of
chains with spare time get less than before: the sampler's P3 access input
keeps 60.8 ps (was 120.8) and the partition controller's occupancy update
55.7 ps (was 85.7). The layouts that passed ran on the middle split. ``syn/port_budget.py`` now
checks that every combinational path whose two boundary bits fit gets at
least its own delay between its splits before rounding, and stops otherwise.
On the port timing of main 28940bc that holds for all 7,878 such paths, the
least margin being 1.9 ps (the ingress's write-data buffer read into its
grant, on a chain with 12 ps to spare). The earlier port timing had 5,613
such paths with the same least margin. With the shares reversed on purpose,
the check stops on the response unit's partition lookup.

With the budgets regenerated on main 28940bc (Combinational boundaries) the
margins in the table above are the same, except the predictor's, which falls
from +550.8 to +455.8 ps. Its row output now takes 890 ps of output budget
where it took 765 ps, because the chains through the victim selector
changed when it registered its order. The partition controller's occupancy
update keeps 123.3 ps, where it kept 55.7 ps.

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
  the timing work and would change the cycle behaviour the tests check. We
  did it where the receiving unit could take the extra cycle without moving
  a latency or throughput target: the maintenance unit's retried operation,
  the sampler's P3 access, the response unit's slot release and the victim
  selector's order in P2. The boundaries in the table below stay
  combinational.
- We set each side's budget from the synthesized timing, as above. This keeps
  one SDC and makes every shortfall visible at the boundary where it is.

With unit-level synthesis and 100 ps of route, 6 of the 97 boundaries do not
fit the period, and 3 do not fit even with no route. They lie on two chains,
and every boundary of a chain has the chain's slack. The table lists each of
them (``make pnr-budgets`` writes the whole table to
``build/syn/budget/boundaries.txt``, and the column with no route comes from
``syn/port_budget.py`` run on the same port timing with ``--route 0``). A
negative slack is shared among the units' parts of its chain (Port budgets),
so each unit on the chain fails by its share.

.. list-table::
   :header-rows: 1
   :widths: 10 10 36 44

   * - Slack (ps)
     - With no route
     - Boundary
     - Chain, each unit's part on the worst bit
   * - -366
     - -66
     - ``axi_mshr_read_rsp``, AXI master to MSHR file
     - AXI read response (328 ps from the AXI master's register), the MSHR
       file's join check against the fill engine head (480 ps), the tag
       pipeline's request outcome (224 ps) and the ingress's request table
       (910 ps from ``pipe_ingress_outcome_p3[0]`` to its registers)
   * - -366
     - -66
     - ``mshr_pipe_join_ok_p3``, MSHR file to tag pipeline
     - the same chain
   * - -366
     - -66
     - ``pipe_ingress_outcome_p3``, tag pipeline to ingress
     - the same chain
   * - -31
     - +269
     - ``data_pipe_stall_req``, data array to tag pipeline
     - stall request (212 ps from the data array's register), the tag
       pipeline's ``pipe_stall`` (304 ps), the ingress's maintenance grant
       (503 ps to ``ingress_maint_op_taken``) and the maintenance unit
       (588 ps to its registers)
   * - -31
     - +269
     - ``pipe_stall``, tag pipeline to data array, ingress and victim selector
     - the same chain
   * - -31
     - +269
     - ``ingress_maint_op_taken``, ingress to maintenance unit
     - the same chain

These figures come from each unit synthesized alone at 256 sets. All 14
units were synthesized again on main 28940bc, one at a time, with ``make
budget-unit-<unit> PNR_SET_BITS=8``. The budgets before that mixed the port
timing of several commits, and the victim selector's was of commit eed1424,
before it registered its order in P2 (commit 18f97d8). Its second layout ran
on those budgets (Layouts). Every other unit's RTL was unchanged since its
earlier budget run except for comments. The budgets moved only on the chains
that pass through the victim selector (its own ports, the tag pipeline's P2
and P3 ports, the partition controller's ports, the configuration buses, the
predictor's row and force flag, and the P3 inputs of the data array, MSHR
file, write-back buffer, maintenance unit and ingress). Every other budget
came out the same, as did the margins in the table under Port budgets apart
from the predictor's. The victim result, 72 ps
short before, now has 105 ps to spare (305 ps with no route), because it
leaves 342 ps after the victim selector's register where it took 522 ps.
With its own budgets every port of the victim selector fits at synthesis,
the result with 34.5 ps, ``pipe_part_update_p3`` with 67.3 ps and
``pipe_victim_req_p2`` with 87.2 ps.

The budgets in ``syn/constraint.sdc`` were then written by ``python3
syn/port_budget.py build/syn/budget rtl/sfl_slice.sv rtl/sfl_pkg.sv
syn/constraint.sdc --route 100``, with every unit's ``ports.tsv`` in
``build/syn/budget``.

The AXI master then gave the MSHR index of its R FIFO a queue of its own
(Microarchitecture, MSHRs and fills), so the head's index leaves a small
multiplexer instead of the buffer tree of the 521-bit beat select. In
``make budget-unit-sfl_axi_master PNR_SET_BITS=8`` the index left the unit
328 ps after its register, where it took 455 ps, and the unit grew from
43,702 to 43,869 cells. The AXI read chain went from -493 to -366 ps (-193
to -66 ps with no route). The unit budgets and the MSHR file's part budgets
were written again with that one ``ports.tsv`` replaced. The other ports of
the AXI master moved by up to about 30 ps between the two syntheses, which no
other boundary noticed. The ingress part budgets were written afterwards,
on these unit budgets (Units over 40,000 cells).

Checking the join in P2 took the P3 check off the chains. Its boundary
(``pipe_mshr_check_p2``) now has 762 ps to spare, where the P3 check was
472 ps short, and the P3 command into the MSHR file went from -197 ps to
+83 ps. The AXI read chain went from -653 ps to -493 ps (-353 to -193 ps
with no route). The MSHR file's part fell from 728 to 480 ps, while the tag
pipeline's grew from 136 to 224 ps. The largest part is now the ingress's,
910 ps from the outcome into its request table. The stall chain, which had
19 ps to spare, is now 31 ps short, because the tag pipeline's path from the
stall request to ``pipe_stall`` grew from 246 to 304 ps. Unit synthesis moves
a path by up to about 100 ps from one netlist to the next (AXI read response
chain below), so a chain within that of zero is not settled by these figures.

The maintenance unit registers a retried operation before its retry store,
which took its outcome boundary from -208 ps to +116 ps. The sampler registers
its P3 access at its input (489.4 ps to 35.2 ps), which took that boundary
from -309 ps to +35 ps. The stash and response unit registers the P3 slot
release (commit e1a4040, 278.4 ps to 35.2 ps), which took that boundary from
-113 ps to +130 ps. The victim selector now selects each partition's
registered quota compare by the P3 update itself, so the partition controller
has no path from the update to the quota flags and left the chain. Before the
error record registered its inputs and the chains below were shortened, 27
boundaries did not fit with route and 14 without. The victim and partition
chain was then -728 ps, the hit-slot release -574 ps, the data array stall
request -533 ps and the error event -504 ps. The last complete full-size
synthesis of the whole slice, which can optimize across unit boundaries,
reported no failing path, so the table shows what unit-by-unit layout can
close rather than the timing of the slice itself.

The error record's side of its boundary takes 275.2 ps from ``err_events`` to
a register, where it took 1,544.9 ps, and the unit's worst register-to-register
path is 1,020.3 ps (``make budget-unit-sfl_err_rec PNR_SET_BITS=8``, the last
figure read with OpenSTA ``report_checks`` on the same netlist). The events
are registered before they are decoded and the correctable counts of the
eight sources are added in a tree, so the status, record, counters and
``slice_irq`` change one cycle later than before. The unit grows from 327 to
688 um2 of cell area, most of it the 720 event flops.

The hit-slot chain was -574 ps before the stash and response unit registered
its freed pulse. ``make budget-unit-sfl_stash_rsp PNR_SET_BITS=8`` gives 393.3 ps from a
register to ``rsp_hit_slot_freed`` before the change and 113.6 ps after, and
the 56.1 ps path from ``pipe_rsp_slot_release_p3`` through the unit is gone.
The chain therefore ends at the release input, which takes 278.4 ps. The pulse
comes one cycle later, which a retried entry still sees (Microarchitecture,
Ordering and retry). The rest of the chain still meets the tag pipeline's
other P3 outputs.

The stall request was -533 ps before the data array changed. A P7 write that meets a P4 read of its bank is now held for a cycle,
and the stall is requested in that cycle from the held write's flop and the
fill starvation flop (Microarchitecture, Stalls and bypasses).
``make budget-unit-sfl_data_array PNR_SET_BITS=8`` gives 212.0 ps from a
register to ``data_pipe_stall_req``, where it took 370.5 ps. The cost is
22,567 standard cells (57,186 to 79,753) and about 2,100 um2 of standard-cell
area (36%), which is 2% of the unit's area with its 48 macros (104,903 to
107,015 um2), both from the same two runs. The fill data input takes 801.1 ps
(was 730.6), ``pipe_stall`` 743.9 ps (was 707.9) and ``data_mshr_fill_ready``
353.2 ps (was 323.3), from the held write's place in the bank selects.

The data array's side alone cannot close this boundary. In an earlier budget
run, on the RTL before the latest tag pipeline changes, the tag pipeline
passed the stall on to ``pipe_part_update_p3`` in 360 ps, into the victim and
partition chain, and to ``pipe_err_event`` in 342 ps, which now meets a
register. Once the first of these is cut, the binding path is ``pipe_stall``
back into the data array, ingress and victim selector. In that run it left
294 ps for the data array side (707 ps needed at ``pipe_stall``, less
313.5 ps through the tag pipeline and 100 ps of route), which 212.0 ps fits
and 370.5 ps did not. We note two further steps that were not taken:

- A stall request flop of its own would save about 110 ps more. The held
  write's flop also drives every bank select, and its buffer tree is on the
  path.
- ``pipe_stall`` also runs through the data array into the write-data buffer
  read, and on through the ingress grant into the MSHR file and the AXI
  master. The data array drops its buffer read in a stall cycle because the
  ingress grants the fill engine only when the data path does not read. If
  the ingress granted the fill engine on its own stall request,
  ``pipe_stall`` would leave that chain. That is an ingress change.

Tag pipeline chains
~~~~~~~~~~~~~~~~~~~

We shortened three of the chains of the tag pipeline without changing a
latency, a throughput target or an ordering rule. Every ``top/perf_*`` case
gives the same figure as before. ``make quality`` in the CI run at commit
4871a15, after these changes, gave 95.5% of the LRU-to-MIN gap closed and
-1.18% against SRRIP.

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
     - After the tag pipeline changes (ps)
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

The "After" column was taken before the error record registered its inputs.
With that change (budgets of commit 60edc22) the error event boundary had
960 ps to spare with route and 1,160 ps with none, and the AXI read chain read
-353 ps with no route and -653 ps with route. The MSHR lookup fit with 260 ps
to spare, although the set and way compare added 30 ps inside the MSHR file.
The join check has since moved to P2, with the figures under Combinational
boundaries.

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

Joint layout tops
~~~~~~~~~~~~~~~~~

A boundary that no split of the period can close is either restructured in
RTL or laid out inside one top. A joint layout top wraps two units wired as
``rtl/sfl_slice.sv`` wires them. It is flow collateral in ``syn/`` and not
product RTL, and ``syn/config.mk`` reads it only when it is the top. Its
ports take the budgets of the units' ports of the same name and direction
(the ``joint_tops`` list in ``syn/constraint.sdc``), so it meets its
neighbours exactly as the two units do, and a port between the two units is
inside it and has no budget.

A joint top is checked like a unit. ``make lint`` and ``make elab`` read it
with the file lists and bound checkers of its units (``SFL_JOINT_<top>`` in
``syn/syn.mk``), so a port renamed in a unit stops the lint rather than a
layout an hour later. The SDC counts the budget bits of the top as it applies
them and prints the count. A bit that is not a port of the top, or is a port
of the other direction, stops a layout (``make pnr`` runs the flow with
``SFL_BUDGET_CHECK=strict``), unless one unit of the top drives that bus and
another receives it, which puts the bus inside the top. The same check applies
to a unit or part laid out alone, where every bit must match. Any other run
of the flow prints the count and the first such bits and goes on, because the
synthesis that measures port timing (``make budget-unit-<unit>``) or writes a
gate-level netlist runs before the budgets of new RTL exist. Before this, such
a bit was skipped without a message, so budgets made from older RTL could go
unnoticed.

The first is ``sfl_joint_victim_part``, the victim selector and the
partition controller, which takes the quota flags inside (``make pnr
PNR_TOP=sfl_joint_victim_part``). Synthesized alone at 256 sets it has
2,256 um2 of cell area, and its path from ``pipe_part_update_p3`` through the
quota flags to the victim selector's stage register takes 914.7 ps, where
the two units took 511 and 452 ps with a boundary and its route between them.
The tag pipeline still sits between the victim result and the occupancy
update, so the chain keeps three boundaries. ``make pnr-joint-boundaries``
times the slice with the joint top in place of its units (on the port timing
of commit 60edc22 and the joint top's own). The chain then reads -130 ps with
100 ps of route and +70 ps with none, against -246 ps and +54 ps for the units
alone. A joint top of the two units therefore cannot close the chain on its
own. That needs the tag pipeline in the same top, or the quota flags
restructured in RTL.

The quota flags were then restructured (commit eed1424, under Combinational
boundaries), which takes the partition controller off the chain, so the
joint top was not laid out. It now also feeds the occupancy update to the
victim selector, as the slice does. Since the victim selector registered its
order in P2, the victim result fits with 105 ps to spare (Combinational
boundaries).

Full-size synthesis
-------------------

``make synth`` synthesizes the 2,048-set slice through the flow and times the
netlist with OpenSTA at the WC corner, once high-fanout nets are buffered with
no wires (``syn/sta_report.tcl``). The last run is of main at 28940bc, which
holds the timing changes merged since ``37d4e03``: the maintenance unit's
retry register, the sampler's input register, the response unit's registered
slot release, the victim selector's own quota select and its registered order
in P2, and the MSHR join check in P2. It ran on one core beside a layout, a CI
run and other builds, at a load of about 25, and took 54 minutes with a peak
resident size of 4.7 GB in its largest process (``/usr/bin/time -v``). The
run of ``37d4e03`` took about two hours at a load of 20 to 30, most of it in
Yosys and ABC. We have not looked into why the last run was faster.

.. list-table::
   :header-rows: 1
   :widths: 28 24 24 24

   * - Figure
     - ``make synth`` at 28940bc
     - ``make synth`` at ``37d4e03``
     - ``make synth`` at ``90c439f``
   * - Worst setup slack
     - +161.9 ps, no failing endpoint
     - +160.2 ps, no failing endpoint
     - +181.3 ps, no failing endpoint
   * - Worst slack, register to register
     - +196.9 ps
     - +160.2 ps
     - +181.3 ps
   * - Worst slack, input to register
     - +161.9 ps
     - +172.8 ps
     - +209.9 ps
   * - Worst slack, register to output
     - +920.8 ps
     - +916.3 ps
     - +958.0 ps
   * - Standard cells, after buffering
     - 977,514 (107,212 um2)
     - 967,658 (106,325 um2)
     - 809,375 (89,655 um2)
   * - Macros
     - 683 (256 of 256x256, 128 of 256x64, 299 register files),
       874,824 um2
     - 683, 874,824 um2
     - 683 (256 of 256x256, 128 of 256x64, 299 register files), 874,824 um2
   * - Run time, peak memory
     - 54 minutes, 4.7 GB
     - about two hours, not recorded
     - not recorded

The worst path of the 28940bc run enters at ``axi_bid`` with the 560 ps
input budget of the slice's own ports, and runs through the AXI master's
write ID lookup into its write pool register (``write_pool_q``), 27 cells
deep, among them a chain of eight OA211 gates. Its worst register-to-register
path is inside the data array, from one bit of the error-event register
(``err_event_d``) into the P6 line register, 40 cells deep. The worst path of
the ``37d4e03`` run ran inside the data array, from one bit of the same
register through the buffer tree of its ten-way fanout into the P6 stage
register, 44 cells deep. In the ``90c439f`` run it ended in the registered
error event the unit sends out, 41 cells deep. The ``37d4e03`` run has
158,283 more standard cells than the ``90c439f`` run, and the 28940bc run
9,856 more than the ``37d4e03`` run. The timing changes between the commits
added registers and selects in several units, but we have not broken the
growth down by unit. The run before these, of the RTL before the tag word
moved into P2, had +90.6 ps and 824,347 cells.

The macro area is the same in all three runs, because the RAM tiling has not
changed since the 576-bit data word was put across two wide tiles and one
narrow tile (Microarchitecture, RAMs). By the liberty areas of the last run the
data array's 384 tiles take 792,542 um2 of the 874,824 um2 and the 299
register files 82,281 um2. The standard cells take 107,212 um2, 11% of the
cell area.

Gate-level simulation
---------------------

Synthesis of the whole 256-set slice has not completed, while every unit
synthesizes, so we simulate the slice as unit netlists. Each netlist is the
flow's synthesis result (``1_2_yosys.v``) of one unit at 256 sets with
``syn/config.mk``. The ``gls`` targets synthesize a missing netlist themselves
into the build folder, one unit per job, so they also work from a clean clone.
``GLS_NETLIST_DIR`` names another folder laid out as the flow writes it.
``GLS_UNITS`` names the units, or ``all``.

Before synthesis starts, the netlist rule writes a digest of the unit's
sources, which is kept beside the netlist (``1_2_yosys.digest``). It is a
SHA-256 over the unit name, the size, ``syn/config.mk``, the unit's file list
(``rtl/<unit>.f``), the lists it includes and every file they name, and it
records the commit the tree was at. Every ``gls`` target checks it against the
tree before the netlist is used, and stops with the files that differ, or when
the digest is missing. A netlist is therefore never simulated against other
RTL. The file list is the one slang elaborates the unit from for its port
types, which fails on any module the list leaves out. ``syn/constraint.sdc`` is
not part of the digest, because synthesis takes its clock period from
``syn/config.mk`` and the port budgets rewrite the constraint file. The
versions of the flow scripts and of Yosys are not part of it either. A netlist
written by ``make budget-unit-<unit>`` has no digest and is refused.

The netlist's ports are the RTL's packed struct ports flattened to vectors.
Before a netlist is used, ``dv/gls/gls_prep.py`` checks every port against
slang's elaboration of the unit's RTL at the same size, by name, direction and
width. The parameters of a unit (``AxiIdBits`` of the AXI master and the
registers) are declared in its netlist at their synthesized values, and a
build that gives another value stops at elaboration.

- ``make gls-top GLS_UNITS="<units>" GLS_CASES="<cases>"`` builds the
  top-level harness of ``dv/top`` at 256 sets with those units as gates and the
  rest of the slice in RTL, and runs the cases. The checkers bound into a
  replaced unit are left out, and so is the slice's ownership checker once the
  tag pipeline, MSHR file or write-back buffer is gates, because it reads
  inside them. Verilator takes every combinational cell from the platform
  models (``*RVT*.v`` and ``empty.v``) and the two flops the netlists use
  (``DFFASRHQNx1`` and ``DFFHQx4``) from ``dv/gls/sfl_gls_flops.v``, because
  it turns the table primitives of the platform's flop models into code for
  every instance. The Verilated model is compiled at ``-O0``.
  ``GLS_HIERARCHY=--hierarchical`` Verilates each netlist as a block of its
  own, for runs with many units. It has not been run to the end (see
  below).
- With the tag pipeline in gates, the harness's backdoor finds no tag RAM, so
  every case that ends with a whole-slice clean fails its occupancy check.
  Those runs use ``secondary_misses``, which checks every read against the
  harness's memory but has no final clean. ``apb_reset_values`` expects the
  ``PARAMS`` value of 2,048 sets and fails at 256, and the cases that compare
  against the reference model (``exact_*``, ``write_through``, ``bypass``)
  build it for 2,048 sets, so none of them is used here.
- ``make gls-reset`` runs a testbench per unit netlist in Icarus. The checks
  and sequence are in ``dv/gls/sfl_gls_reset_unit.svh``, and the rest is
  generated from the unit's ports and the control fields that
  ``dv/gls/controls.txt`` lists for it (valids, readies, credits, grants, enables, free counts and
  interrupt-like outputs). The platform's cell models and the macro models of
  ``dv/gls/macros`` start every net, flop and macro word at X. Every input is
  zero and ``rst_n`` is low from time zero. The clock is held low for 20 ns and
  the fields are checked once, which tests the asynchronous reset alone. The
  clock then runs for 8 cycles in reset and 256 after the release. Each field
  must be known at every falling edge, and at its listed value until the first
  falling edge after the release. The values are the reset values of the
  interface specification's registers and of the RTL's reset branches.
- ``make gls-reset-slice`` runs ``dv/gls/sfl_gls_reset_tb.sv`` the same way on
  the whole slice, built from all 14 unit netlists joined by the slice's own
  RTL wiring and reset synchronizer. It checks the 11 control outputs of the
  slice ports (credits, valids, readies, ``apb_pready``, ``apb_pslverr`` and
  ``slice_irq``), which must be low in reset and known in every cycle, and
  that 32 request and 32 write-data credits come back within 1,408 cycles
  after the release.
- ``make gls-reset-probe`` shows that the reset check can fail. For each
  ``<unit>:<field>`` of ``GLS_PROBES`` it ties the reset pin of the flop
  nearest to that field high in a copy of the netlist, and passes only when
  the testbench then reports an error.
- ``make gls-unit GLS_UNIT=<unit>`` runs a unit's own test from ``dv/unit`` on
  that unit's netlist, checked and prepared as above, without its bound
  checker.

``make gls`` runs the three reset targets on every unit, and ``gls-top`` with
the 10 units of ``GLS_TOP_DEFAULT`` as gates, the most units that have run
together to the end.

The unit netlists have been synthesized at 256 sets by ``make
gls-netlists``, which writes each digest before its synthesis. Two sets have
been used.

- The first set was synthesized from main at ``b003239``, three units at a
  time, in 26 minutes at a load of about 10. The RTL, the file lists and
  ``syn/config.mk`` of every unit were unchanged from ``b003239`` to main at
  ``ee3579e``, and every digest matched that tree. Main at ``18f97d8``
  registers the victim selector's order over the ways in P2, so the victim
  selector's netlist of that set no longer matches the tree and every
  ``gls`` target refuses it. The set is no longer kept.
- The present set carries the RTL and ``syn/config.mk`` of main at
  ``2ed9def``. Eleven of its netlists were synthesized for main at
  ``28940bc``, and the sources of those units are unchanged up to
  ``2ed9def``. Their digests record commit ``944ab3c`` for the victim
  selector, ``12ed10c`` for the data array and MSHR file, and ``0295bae`` for
  the other eight units. These three commits differ from ``28940bc`` only in
  the documents and ``dv/gls/gls.mk``. The victim selector took 6 minutes
  alone, and the other 13 units of that run took 45 minutes, at most three at
  a time on three cores shared with other jobs at a load of 25 to 37.
- Three netlists were synthesized again after their RTL changed, one at a
  time at a load of about 4 to 12. The register block was synthesized from
  ``ff9d759``, after main at ``6a53dcf`` took an APB access phase that met no
  setup phase as the setup. The AXI master was synthesized from ``910f3ee``,
  after main at ``9f8b5a2`` moved the R FIFO's MSHR index into a queue of its
  own. The tag pipeline was synthesized from ``2ed9def``, after main at that
  commit changed the enable of the commit drain's flop. Each took under
  two minutes.

The flow's own make runs each synthesis with ``-j1``, because its Makefile
names the netlist and the SDC file as two targets of one recipe, and a
parallel make started the same synthesis twice.

Between the two sets the netlists of the victim selector, tag pipeline,
AXI master and register block changed. The other 10 have the same cell and
macro counts. The present netlists hold 364,491 standard cells and 153 macros.

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 8 46

   * - Unit
     - Cells, ``b003239``
     - Cells, present RTL
     - Macros
     - Reset from X in Icarus, present RTL (``make gls-reset``)
   * - ``sfl_ingress``
     - 57,275
     - 57,275
     - 10
     - PASS, 8 fields, 2,120 checks
   * - ``sfl_tag_pipe``
     - 32,956
     - 32,659
     - 30
     - PASS, 20 fields, 5,300 checks
   * - ``sfl_victim_sel``
     - 8,671
     - 8,492
     - 0
     - PASS, 3 fields, 795 checks
   * - ``sfl_partition_ctrl``
     - 12,888
     - 12,888
     - 0
     - PASS, 2 fields (768 bits), 530 checks
   * - ``sfl_data_array``
     - 79,753
     - 79,753
     - 48
     - PASS, 7 fields, 1,855 checks
   * - ``sfl_mshr``
     - 63,196
     - 63,196
     - 4
     - PASS, 11 fields (80 bits), 2,915 checks
   * - ``sfl_wbb``
     - 23,508
     - 23,508
     - 10
     - PASS, 8 fields (208 bits), 2,120 checks
   * - ``sfl_axi_master``
     - 43,702
     - 43,869
     - 0
     - PASS, 11 fields, 2,915 checks
   * - ``sfl_predictor``
     - 1,874
     - 1,874
     - 16
     - PASS, 5 fields, 1,325 checks
   * - ``sfl_sampler``
     - 11,805
     - 11,805
     - 17
     - PASS, 3 fields (34 bits), 795 checks
   * - ``sfl_maint``
     - 8,684
     - 8,684
     - 0
     - PASS, 13 fields (43 bits), 3,445 checks
   * - ``sfl_stash_rsp``
     - 3,264
     - 3,264
     - 18
     - PASS, 5 fields, 1,325 checks
   * - ``sfl_regs``
     - 12,740
     - 12,619
     - 0
     - PASS, 11 fields (292 bits), 2,915 checks
   * - ``sfl_err_rec``
     - 4,605
     - 4,605
     - 0
     - PASS, 4 fields (47 bits), 1,060 checks

Every unit passes on the present netlists, 111 fields (1,531 bits) and 29,415
checks in all, each in 265 checks per field over 8 cycles of reset and 256
after it. The first set passed with the same counts.

The victim selector's unit test was run on the tree at ``12ed10c``, whose
RTL, ``dv/gls`` and ``dv/unit`` files are those of main at ``28940bc``, and
its netlist has not changed since. The other runs were repeated after each
netlist was synthesized again, with every digest checked by the target. The
runs at ``ff9d759``, ``910f3ee`` and ``2ed9def`` shared five cores with other
jobs at a load of about 4 to 13, and the earlier ones shared three to five
cores at a load of 15 to 37. The last runs, on the tree at ``2ed9def``, used
the present set. The runs at ``910f3ee`` used it
with the tag pipeline of ``0295bae``, those at ``ff9d759`` also with the AXI
master of ``12ed10c``, and those at ``0295bae`` and ``446ccde`` also with the
register block of ``0295bae``, before its change. Every run at every tree
passed with the same check counts.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Run on the present netlists
     - Result
   * - ``make gls-unit GLS_UNIT=victim_sel``
     - PASS, 40,041 checks of the victim selector test on its 8,492-cell
       netlist, in 8 minutes, on the tree at ``12ed10c``. Not repeated,
       because that netlist has not changed.
   * - ``make gls-reset``
     - PASS, 14 of 14 units (table above), in under 3 minutes, on the tree at
       ``2ed9def``. Also at ``910f3ee`` and ``ff9d759``, with the tag
       pipeline alone at ``2ed9def`` (``GLS_UNITS=sfl_tag_pipe``), and in two
       commands at ``0295bae``.
   * - ``make gls-reset-probe``
     - PASS, 7 of 7 probes caught (``slice_irq``, ``slice_req_credit``,
       ``axi_arvalid``, ``slice_rsp_valid``, ``apb_pready``, the victim
       selector's ``found`` and the partition occupancy), each as an X at
       the check before the first clock edge, on the tree at ``2ed9def``.
       Also at ``910f3ee``, ``ff9d759`` and ``0295bae``.
   * - ``make gls-reset-slice``
     - PASS, with the figures of the run on the first set (below), in
       9 minutes on the tree at ``2ed9def``. Also at ``910f3ee`` (8 minutes),
       ``ff9d759`` (9 minutes) and ``446ccde`` (14 minutes, after two runs
       there were killed when the machine ran short of memory, with two
       layouts holding 17 GB of its 23 GB, once in simulation and once while
       Icarus compiled the slice, at about 2.9 GB).
   * - ``make gls-top GLS_UNITS="<the 10 units of GLS_TOP_DEFAULT>"
       GLS_CASES="reads dirty_victims"``
     - PASS, both cases, with these 10 units as gates (131,608 cells, 61
       macros) and the same figures as the run on the first set (below), in
       11 minutes on the tree at ``2ed9def``. Also at ``910f3ee`` (9 minutes),
       ``ff9d759`` (131,441 cells, 12 minutes) and ``446ccde`` (131,562
       cells, 16 minutes, 7 CPU minutes of them Verilating, after a first try
       there was killed in Verilation when the machine ran short of memory).

The runs below used the netlists of ``b003239``. ``make gls-reset`` and
``make gls-reset-probe`` were run on the tree at ``b003239``, the others on
the tree at ``ee3579e`` (``make gls-reset-slice`` on both, with the same
result), whose unit sources, slice wiring and ``dv/gls`` files are those of
``b003239``, with every digest checked by the target. They ran on four cores
shared with other jobs at a load of about 30, where one top-level build of
the 10 units took 34 minutes. Only the runs marked as repeated were made
again on the present netlists. The others were not, for lack of time and
memory on a shared machine, and the top-level harness has changed since
``ee3579e`` (new closure cases and soak checks).

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Run on the netlists of ``b003239``
     - Result
   * - ``make gls-reset-slice``, the whole slice from all 14 netlists
     - PASS. The 11 control outputs are known in each of 1,417 cycles and low
       in reset, and 32 request and 32 write-data credits come back, the
       first 1,028 cycles after the release. The run took 9 minutes.
       Repeated.
   * - ``make gls-reset-probe``
     - PASS, 7 of 7 probes caught. Repeated.
   * - ``make gls-top GLS_UNITS="sfl_victim_sel sfl_err_rec sfl_predictor
       sfl_stash_rsp sfl_maint sfl_regs sfl_sampler sfl_partition_ctrl
       sfl_wbb sfl_axi_master" GLS_CASES="reads dirty_victims"``
       (``GLS_TOP_DEFAULT``)
     - PASS, both cases, with these 10 units as gates (131,741 cells, 61
       macros) and the ingress, tag pipeline, data array and MSHR file in
       RTL. ``reads`` checked 3,200 reads against the harness's memory,
       compared a whole-slice clean of 4,160 cycles with memory and matched
       the occupancy of the 878 valid lines, in 10,406 cycles.
       ``dirty_victims`` checked 974 reads and 1,826 completions, compared
       240 write-backs (240 AXI writes) and then the whole-slice clean with
       memory, and matched the occupancy of 240 lines, in 13,207 cycles.
       Repeated.
   * - ``make gls-top GLS_UNITS="sfl_data_array sfl_mshr" GLS_CASES="reads
       dirty_victims"``
     - PASS, both cases, with the data array and the MSHR file as gates
       together (142,949 cells, 52 macros) and every other unit in RTL, with
       the figures of the 10-unit run above. Its Verilation took 16 CPU
       minutes against 7 and 3 for the two units alone, and debugger
       samples found it in the loop described below.
   * - ``make gls-top GLS_UNITS="sfl_ingress sfl_tag_pipe"
       GLS_CASES=secondary_misses``
     - PASS, with the ingress and the tag pipeline as gates together (90,231
       cells, 40 macros) and every other unit in RTL, with the figures of the
       tag pipeline alone below.
   * - ``make gls-top GLS_UNITS=sfl_tag_pipe GLS_CASES=secondary_misses``
     - PASS, with the tag pipeline as gates (32,956 cells, 30 macros) and
       every other unit in RTL. 358 reads and 175 completions were checked,
       and each of the 20 bursts of eight reads to one missing line made
       exactly one AXI read, in 21,013 cycles.
   * - ``make gls-top GLS_UNITS=sfl_data_array GLS_CASES="reads
       dirty_victims"``
     - PASS, both cases, with the data array as gates (79,753 cells, 48
       macros) and every other unit in RTL, with the figures of the 10-unit
       run above.
   * - ``make gls-top GLS_UNITS=sfl_mshr GLS_CASES="reads dirty_victims"``
     - PASS, both cases, with the MSHR file as gates (63,196 cells, 4 macros)
       and every other unit in RTL, with the same figures.
   * - ``make gls-top GLS_UNITS=sfl_ingress GLS_CASES="reads
       dirty_victims"``
     - PASS, both cases, with the ingress as gates (57,275 cells, 10 macros)
       and every other unit in RTL, with the same figures.
   * - ``make gls-top GLS_UNITS=all GLS_CASES=secondary_misses``, flat
     - Not finished, stopped by us in Verilation (see below).
   * - ``make gls-unit GLS_UNIT=victim_sel``
     - PASS, 40,041 checks of the victim selector test on its 8,671-cell
       netlist. Repeated.

The following was not done or is not covered:

- On the present netlists, ``make gls`` as one command was not run,
  because its parts were run one by one (its last step is the 10-unit
  ``gls-top`` run above, with ``reads`` only by default). The top-level runs
  with the data array and MSHR file together, with the ingress and tag
  pipeline together, and with each of the four large units alone were not
  repeated, for lack of time and memory. Their results are those of the
  netlists of ``b003239`` on the tree at ``ee3579e``.
- The top-level harness has not run with every unit as gates. A flat build
  (``make gls-top GLS_UNITS=all GLS_CASES=secondary_misses JOBS=1``, at
  ``-O0``, functions split at 2,000 statements) was started on the tree at
  ``ee3579e``. Verilator's memory rose to 3.5 GB in its first 4 minutes and
  stayed there. After 47 minutes, 22 of them on a core, it had not finished
  Verilating, and we stopped it because it could not be compiled and run in
  the time left. The whole Verilation of the 10-unit build took 10 CPU
  minutes, so the flat build has a stage that grows faster than the design.
  Every debugger sample we took over its last 25 minutes stopped in one
  loop that counts a linked list of about 5,000 to 21,000 entries, which
  looks like the edge list of one graph vertex of very high fanout, counted
  again at each step. If that stage grows with the square of the design, the Verilation
  needs about 75 CPU minutes (estimated, not run). A machine with a free
  core for about two hours and 4 GB, or a Verilator without that stage,
  should finish it. The hierarchical build (``GLS_HIERARCHY=--hierarchical``)
  was tried once before. Its planning run
  grew to 3.4 GB and was killed (signal 9, most likely out of memory, as the
  machine then had less than 1 GB free). The make that Verilator had started
  carried on and Verilated all 14 blocks, two at a time, in 54 minutes, each
  block's run parsing every netlist again (about 2.4 GB and one to seven CPU
  minutes each). Its C++, about 200 MB, had begun to compile when it was
  stopped at 61 minutes. Verilator's generated makefile also ran the error
  record's block twice at once under ``-j 2``. Icarus cannot take the
  harness's place, because the harness is C++ built around the Verilated
  model.
- Of the ingress, tag pipeline, data array and MSHR file, two have run as
  gates at once (the data array with the MSHR file, and the ingress with the
  tag pipeline), but never three or four. With the tag pipeline in gates the harness cannot read the tags, so it ran only
  ``secondary_misses``, which has no final clean and writes nothing back to
  memory. Only ``reads``, ``dirty_victims`` and ``secondary_misses`` were run
  on gates.
- The reset check reads only the listed control fields, not data outputs.
  A flop left out of reset is seen only when its X reaches a listed field.
  On the earlier tag pipeline netlist, tying off the reset of the flop
  nearest to ``pipe_data_cmd_p3.valid`` (``stage_p3_q[1061]``) left that
  field known, because reset flops mask it, so the check passed.
- The probes were run on unit netlists only, not on the whole slice.
- The Verilator flop models are two-state, so X start is checked only in
  Icarus, and the Verilator runs start from random values.
- The runs were made with seed 1 only.
- The digest covers the whole of ``syn/config.mk``, so an edit there that
  does not shape a unit netlist (a joint layout top) still makes every
  netlist be synthesized again.

Results
-------

Sign-off reports
~~~~~~~~~~~~~~~~

``syn/pnr_check.tcl`` extracts the parasitics of the routed layout and writes
these reports into the top's report folder:

- ``summary.txt``, with the cells, macros, area, utilization, unrouted nets,
  router DRC count, worst and total slack of setup and hold at each corner,
  and the result.
- ``<corner>_setup_paths.txt`` and ``<corner>_hold_paths.txt``, the 50 worst
  endpoints of the clock's path group, sorted by slack. The reset's recovery
  and removal checks go to ``<corner>_recovery_paths.txt`` and
  ``<corner>_removal_paths.txt``. Before, one file per corner held ten paths
  of each group, and the reset's group came first.
- ``setup_by_boundary.txt``, the worst setup path and the count of failing
  endpoints of the register-to-register paths and of every input and output
  bus at each corner. It tells a failure on a port budget from one in the
  unit's own logic.

The layout queue keeps every layout's report folder with its ``pnr.log`` and
the commit it ran on, and an earlier attempt of a top is kept beside it as
``<top>.attempt<N>``, with a ``note.txt`` where its reports were lost. ``make
pnr-table PNR_REPORTS=<folder>`` gives a row to every attempt. A top whose
second attempt also fails is a MISS with its best setup slack.

Layouts
~~~~~~~

Each layout ran ``make pnr PNR_TOP=<unit>`` at 256 sets on the commit in its
row. The rows are those ``make pnr-table PNR_REPORTS=<folder>`` writes
(``build/syn/reports/pnr/table.rst``) from the kept reports of each layout,
with a row per attempt. The reports of the earlier layouts and of those run
since main 28940bc were kept in different folders, so the two tables were
joined by hand, with the MISS rows the tool gives for two failed attempts.
The table leaves out the units that have not been laid out. The first
attempts of ``sfl_err_rec`` and ``sfl_stash_rsp`` left no reports, and
their rows give the reason kept in their notes. The write-back buffer's
runs did not finish, and their rows were written by hand, because the tool
would count each as a failed attempt. The predictor's layout predates
the record of commits.

.. list-table::
   :header-rows: 1
   :widths: 18 7 6 7 6 8 8 8 8 5 6 10 22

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
     - Commit
     - Result
   * - ``sfl_victim_sel`` (attempt 1)
     - 6,123
     - 0
     - 665
     - 48
     - -388.6
     - +43.1
     - -142.8
     - +35.3
     - 0
     - 0
     - main 90c439f
     - FAIL (WC setup slack -388.6 ps, BC setup slack -142.8 ps)
   * - ``sfl_victim_sel`` (attempt 2)
     - 9,087
     - 0
     - 967
     - 44
     - -124.4
     - +42.9
     - +112.0
     - +31.4
     - 0
     - 0
     - main 28940bc
     - FAIL (WC setup slack -124.4 ps)
   * - ``sfl_victim_sel`` (attempt 3)
     - 8,892
     - 0
     - 933
     - 43
     - +0.6
     - +50.2
     - +173.5
     - +31.1
     - 0
     - 0
     - main 9bf77a4
     - PASS
   * - ``sfl_partition_ctrl``
     - 15,538
     - 0
     - 1,823
     - 46
     - +31.9
     - +37.7
     - +299.4
     - +21.8
     - 0
     - 0
     - main 1b51cfd
     - PASS
   * - ``sfl_wbb`` (first run, not finished)
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     - main ee3579e
     - not finished (cut off by a machine restart after global route, where WC setup slack was -160.8 ps, no sign-off result)
   * - ``sfl_wbb`` (second run, not finished)
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     - main 28940bc
     - not finished (stopped by the memory guard in detailed routing, after global route at -45.1 ps of WC setup slack, no sign-off result)
   * - ``sfl_wbb`` (third run, not finished)
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     - main 28940bc
     - not finished (stopped in the second iteration of detailed routing, with 4,504 violations left and 10.7 GB resident, to free memory, no sign-off result)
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
     -
     - PASS
   * - ``sfl_sampler``
     - 12,583
     - 17
     - 6,333
     - 26
     - +3.1
     - +28.0
     - +46.3
     - +4.6
     - 0
     - 0
     - main 28940bc
     - PASS
   * - ``sfl_maint`` (attempt 1)
     - 9,875
     - 0
     - 1,353
     - 46
     - -163.6
     - +27.4
     - -78.4
     - +28.7
     - 0
     - 0
     - main 86866b9
     - FAIL (WC setup slack -163.6 ps, BC setup slack -78.4 ps)
   * - ``sfl_maint`` (attempt 2)
     - 9,591
     - 0
     - 1,323
     - 43
     - +18.8
     - +36.3
     - +69.3
     - +28.4
     - 0
     - 0
     - c21cd39
     - PASS
   * - ``sfl_stash_rsp`` (attempt 1)
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     - FAIL (no sign-off summary: stopped in clock tree synthesis (DPL-0036, a dummy load found no site between macros at 40% utilization), reports not kept)
   * - ``sfl_stash_rsp`` (attempt 2)
     - 7,367
     - 18
     - 5,842
     - 27
     - -94.7
     - +0.4
     - +26.1
     - -85.1
     - 0
     - 0
     - main 37d4e03
     - FAIL (WC setup slack -94.7 ps, BC hold slack -85.1 ps)
   * - ``sfl_stash_rsp``
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     - MISS (2 attempts failed, best setup slack -94.7 ps in sfl_stash_rsp (attempt 2))
   * - ``sfl_regs``
     - 16,182
     - 0
     - 1,883
     - 47
     - +10.9
     - +42.4
     - +165.4
     - +27.8
     - 0
     - 0
     - main a580e82
     - PASS
   * - ``sfl_err_rec`` (attempt 1)
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     - FAIL (no sign-off summary: routed with no DRC violation, WC setup -140.7 ps from err_events into the error status on the RTL before its inputs were registered, reports not kept)
   * - ``sfl_err_rec`` (attempt 2)
     - 6,237
     - 0
     - 808
     - 48
     - +80.9
     - +26.4
     - +440.6
     - +27.0
     - 0
     - 0
     - main a580e82
     - PASS

   * - ``sfl_fill_engine`` (attempt 1)
     -
     -
     -
     -
     -
     -
     -
     -
     -
     -
     - main 28940bc
     - FAIL (no sign-off summary: stopped in pin placement (PPL-0024, 6,478 ports for 3,304 pin slots on a die of 323 um around at 40% utilization))

Every unit by its state:

- ``sfl_predictor`` passes. It ran with the budgets of the earlier RTL, whose
  predictor ports are unchanged.
- ``sfl_err_rec`` passes in its second layout, on main a580e82 with the
  budgets of commit 60edc22: +80.9 ps of setup slack at WC and +440.6 ps at
  BC, hold +26.4 ps and +27.0 ps, every net routed and no router DRC
  violation. The first layout failed WC setup by 140.7 ps from
  ``err_events[91]`` into the error status, before the error record
  registered its inputs.
- ``sfl_regs`` passes in its first layout, on main a580e82 with the budgets
  of commit 60edc22: +10.9 ps of setup slack at WC and +165.4 ps at BC, hold
  +42.4 ps and +27.8 ps, every net routed and no router DRC violation. It
  took 66 minutes, most of it in detailed routing, which started from 3,968
  violations.
- ``sfl_stash_rsp`` is a miss. The first layout stopped in clock tree
  synthesis (DPL-0036, see Floorplan). The second, at 25% utilization, routes
  every net with no router DRC violation but fails WC setup by 94.7 ps and BC
  hold by 85.1 ps. Its register-to-register paths have 1,010.7 ps to spare at
  WC, and every failure is on a port (``setup_by_boundary.txt`` of the
  present check, rerun on the same routed database):

  - ``pipe_rsp_slot_release_p3`` into the slot count, -94.7 ps at 5
    endpoints. The boundary is 113 ps short at synthesis, because the tag
    pipeline drives the release at 1,611 ps. The unit now registers the
    release (commit e1a4040), and the boundary has 130 ps to spare.
  - The P1 partition lookup, combinational from ``cfg``,
    ``pipe_rsp_opcode_p1`` and ``pipe_rsp_partition_p1`` to
    ``rsp_pipe_partition_p1``, -66.8 ps at 4 endpoints, although it had
    747 ps to spare at synthesis. At 25% the die is wide and the ports at
    the two ends of the path lie far apart.
  - The write data of the hit and fill queues' macros from
    ``data_rsp_push_p5``, -39.7 ps of setup at WC and -85.1 ps of hold at BC.
    The macros' clock arrives 144 ps after the registers' clock at BC.
    Clock tree synthesis builds the macro clock pins into a tree of their
    own, puts four of the 25 fF clock pins on one leaf buffer, and its
    latency balancing inserted no delay buffer, so the last stage to a macro
    clock pin alone takes 168.8 ps. Hold repair after global route stopped
    29.6 ps short, routing added the rest, and the hold buffers it did insert
    cost setup on the same inputs. A trial of clock tree synthesis with one
    macro per leaf buffer (``-macro_clustering_size 2``) made hold worse
    (-104 ps before repair, which then stopped at its buffer limit). We have
    not found the clock tree setting for a third attempt.

- ``sfl_victim_sel`` passes in its third layout, on main 9bf77a4 with the
  regenerated budgets: +0.6 ps of setup slack at WC and +173.5 ps at BC,
  hold +50.2 ps and +31.1 ps, every net routed and no router DRC violation,
  in 44 minutes on three cores with a peak of 3.8 GB. Its tightest paths
  are the result output (+0.6 ps), ``pipe_part_update_p3`` (+11.4 ps) and
  ``pipe_victim_req_p2`` (+23.4 ps), and its register-to-register paths
  have 1,587.8 ps to spare. The first two layouts failed. Both routed every
  net with no router DRC violation and met hold at both corners, and every
  failure of both is on a port.

  - The first, on main 90c439f with the budgets of commit 9c49164, failed
    by 388.6 ps at WC and 142.8 ps at BC on the three ports of the victim
    and partition chain: ``pipe_victim_req_p2`` (-383.1 ps, 122 endpoints),
    ``victim_pipe_result_p3`` (-388.6 ps, 18) and ``part_flags`` (-134.9 ps,
    47). Its register-to-register paths had 1,542.3 ps to spare at WC. The
    victim selector has since selected the quota compares itself (commit
    eed1424), and folds its classes and ranks into one registered order in
    P2 so that P3 only picks the way (commit 18f97d8).
  - The second, on main 28940bc, which holds both changes, fails WC setup
    by 124.4 ps and passes at BC (+112.0 ps). The result output has
    49.1 ps to spare and the register-to-register paths 1,627.8 ps. Two
    inputs into the P2 order register fail: ``pipe_victim_req_p2[195]``
    (-124.4 ps at one endpoint) and ``pipe_part_update_p3`` (-96.1 ps at
    134). The budgets of main were generated from the victim selector's
    port timing of eed1424, before the order was registered, and give these
    inputs up to 1,555 ps and 1,200 ps. ``make budget-unit-sfl_victim_sel
    PNR_SET_BITS=8`` on 28940bc gives 423.8 ps from the request bit and
    789.7 ps from ``pipe_part_update_p3[42]`` to the register, so the two
    fail by 102.8 ps and 113.7 ps before placement. Budgets regenerated
    from the unit's own port timing had been made for this layout on a
    branch (commit c4aa3ce, middle split) but did not reach main. This
    layout therefore measured stale budgets rather than the RTL. With the
    budgets now regenerated from every unit's port timing on main 28940bc
    (Combinational boundaries), every port of the unit fits at synthesis,
    the tightest being the result with 34.5 ps. The third layout, above,
    ran on them.

- ``sfl_maint`` failed its first layout (-163.6 ps at WC, -78.4 ps at BC) on
  main 86866b9 with the budgets of commit 212bb92. Its own logic has
  889.5 ps to spare at WC, and every failure is on a port: the busy bit of
  ``maint_status`` (-163.6 ps, a flop, an inverter and the output buffer,
  whose output budget of 1,885 ps left the unit no time at all),
  ``pipe_maint_outcome_p3`` into the retry store (-120.0 ps at 616
  endpoints) and ``ingress_maint_op_taken`` (-37.7 ps at 103). The outcome's
  boundary was 208 ps short at synthesis, because its retry bit drove the
  enable and data select of all eight retry slots. The maintenance unit now
  registers a retried operation before it joins the retry store (commit
  788d9e2), which takes the retry
  bit from 407.0 ps to 61.9 ps and the boundary to +116 ps (``make
  budget-unit-sfl_maint PNR_SET_BITS=8``). The budgets were regenerated with
  it. The tightest maintenance boundary is now ``ingress_maint_op_taken``,
  with 28 ps to spare at synthesis. The second layout, of that RTL with those
  budgets (commit c21cd39, whose maintenance RTL is that of main),
  passes with +18.8 ps of setup slack at WC and +69.3 ps at BC, and hold met
  at both corners by 36.3 ps and 28.4 ps.
- ``sfl_partition_ctrl`` passes in its first layout, on main 1b51cfd with the
  budgets of commit 0b40b34: +31.9 ps of setup slack at WC and +299.4 ps at
  BC, hold +37.7 ps and +21.8 ps, every net routed and no router DRC
  violation, in 41 minutes. It has had no path from the occupancy update to
  the quota flags since commit eed1424. Its tightest path is the occupancy
  update into the occupancy counters (``pipe_part_update_p3[46]``, +31.9 ps),
  and its register-to-register paths have 718.8 ps to spare at WC. The
  budgets regenerated for the MSHR join check in P2 give that input bit 15 ps
  more than the layout had.
- ``sfl_sampler`` met a boundary 309 ps short at ``pipe_sampler_access_p3``
  (the tag pipeline drives it at 1,706 ps and the sampler needed 489 ps to
  its registers). The sampler now registers the access at its input (commit
  46928ab), which leaves the boundary 35 ps to spare. Its first layout, on
  main 28940bc at 25% utilization, passes with +3.1 ps of setup slack at WC
  and +46.3 ps at BC, hold +28.0 ps and +4.6 ps, every net routed and no
  router DRC violation, in 77 minutes with a peak of 8.3 GB (on two cores,
  with another layout beside it for most of the run). Its tightest path is
  that registered access input (``pipe_sampler_access_p3[53]``, a port
  wire and the input flop), and its register-to-register paths have
  43.8 ps to spare at WC, from a row RAM macro's read data into the
  evaluation register. The budgets of main 9bf77a4 give that input bit
  30 ps more than the layout had.
- ``sfl_wbb`` has not finished a layout. The first, on main ``ee3579e``
  with the budgets of commit 0b40b34 (the middle split), was cut off by a
  restart of the machine after global route and left no sign-off result, so
  we count it as not finished rather than failed. After global route its
  setup slack at WC was -160.8 ps (total -855 ps, of which the report names
  only the worst path), on the P1 lookup from ``pipe_wbb_lookup_p1`` to
  ``wbb_pipe_lookup_p1``, the combinational path that the middle split left
  9 ps short of its own delay, and whose pins lay on all four edges. The
  second, on main 28940bc with the lookup pins in one group and the budgets
  shared by parts (+130.9 ps of margin on that path), did not finish
  either. Another layout was started beside it, and the machine's memory
  guard stopped its detailed route at 30% with 7.9 GB resident (signal 9).
  After global route it had -45.1 ps of WC setup slack (the repair's own
  estimate was -25.8 ps at 25 endpoints), on the write data from
  ``data_wbb_data_p5`` into the data RAM macros. The path is the port's
  wire, an input buffer and its wire to the macro pin, 176 ps where the
  synthesized port timing of the bus needs at most 68 ps, with an input
  budget of 1,665 ps and the macros' clock 30 ps ahead of the reference
  flop's. The pin of that bit lies 4.9 um from its macro's pin, but the
  macro stands against the die edge, with only its halo and the core margin
  between, where no standard-cell row is. The port's input buffer was
  therefore placed 27.6 um away on the far side of the macro, and both
  wires run around it. Of the bus's 590 port loads, 558 lie more than
  20 um from their pins (read from the routed database after global
  route). The macro placer puts the 10 data macros at the die edges and the
  pin placer then puts each bit next to its macro. Pins kept off the edge
  behind a macro (a pin constraint set after macro placement) or macros
  kept off the edges (the macro placer's boundary weight) would remove the
  detour. We have not tried either. The P1 lookup was no longer the worst path. A third run of the
  same commit reached the same global route figures. Its detailed route
  left 7,988 violations after the first iteration and had 4,504 left at
  70% of the second, when it was stopped at 10.7 GB resident to free
  memory for other work on the machine. The write-back buffer therefore
  needs a layout with the machine to itself, of about an hour and 11 GB.
- ``sfl_tag_pipe`` has not been laid out. It meets both short chains under
  Combinational boundaries, so it is expected to fail on its share of each:
  128.0 ps from ``mshr_pipe_join_ok_p3`` to ``pipe_ingress_outcome_p3`` on
  the AXI read chain and 13.3 ps from ``data_pipe_stall_req`` to
  ``pipe_stall`` on the stall chain, with either the budgets of main or
  those regenerated on 28940bc. A layout still shows whether its own logic
  and its other ports close at 33,000 cells. Its tightest paths through the
  victim selector's boundaries keep 86 to 94 ps at synthesis with the
  regenerated budgets, and kept 30 to 148 ps with those of main, so it is
  held for the regenerated budgets. The late select of its
  commit decision (commit 02808e7) was taken back on main (commits ef96e59
  and fa21fef), so the tag pipeline's RTL on main 28940bc is that of
  ``ee3579e``.
- ``sfl_mshr`` stopped in clock tree synthesis in its first layout, with
  560 ps on every port, as described under Port budgets. It and the other
  three units over 40,000 cells are not laid out. Their parts (Units over
  40,000 cells) are budgeted. The MSHR file's fill engine (16,610 cells),
  whose boundaries with the state table fit with 19 ps to spare, is the
  first part to be laid out. Its first layout, on main 28940bc, stopped in
  pin placement after 2 minutes, because its 6,478 ports need a die of at
  least 622 um around (Floorplan). Its second needs the core margin of
  ``syn/pre_place.tcl`` on main.

A small unit takes 14 to 66 minutes from synthesis to sign-off at a load
of about 25 (``sfl_err_rec`` 14 minutes, ``sfl_stash_rsp`` 51 minutes,
``sfl_regs`` 66 minutes, ``sfl_maint`` 53 minutes on two cores, most of it in
detailed routing), ``sfl_partition_ctrl`` took 41 minutes, and the victim
selector's second layout 37 minutes on four cores with a peak of 4.3 GB.
The queue ran on a clone of main 28940bc until the budgets regenerated
there were merged, and now runs on main 9bf77a4. Detailed routing took 7 to
11 GB for the write-back buffer and the sampler, so two layouts beside each
other and the other work on the machine ran it out of memory. The victim
selector's third layout passed on the regenerated budgets, and the fill
engine's second attempt is running. The tag pipeline and the write-back
buffer are not queued.
