Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least
often: word order in the queues, credit conservation, the age order of the
pick, same-line order and the set interlock in ingress, exclusive line
ownership in the MSHR table, and the lifetime of write-back and tracker
entries. Every proof runs on one unit inside a small harness under
``dv/formal``. The harness drives the unit ports freely and constrains them
with ``assume`` to the rules its neighbours keep by contract. A bound checker
module holds the shadow model and the properties.

Each checker carries every property twice. Under ``SFL_FORMAL`` it is an
immediate assertion, which is the form SymbiYosys reads. Otherwise it is a
concurrent assertion, and the ``.f`` lists in ``dv/formal`` bind the checker
into the unit testbench so that Verilator runs the same property in
simulation.

Running
-------

``make formal`` runs every proof, two at a time (``FORMAL_JOBS``), and took
five and a half minutes on the loaded host described below. A proof passes
only when SymbiYosys reports PASS within ``FORMAL_TIMEOUT`` (420 s). A failed,
undecided (UNKNOWN) or timed-out proof fails the target. ``make formal-sim``
builds and runs the unit testbenches with the concurrent forms bound in. Work
folders go to ``build/formal``.

Sizes
-----

The entry counts of the request table (32), MSHR table (64), write-back buffer
(32) and tracker (64) are package constants, so those units are proved at full
size. To keep the solvers fast the ingress harness draws addresses from eight
lines in four sets (line address bits 0, 1 and 11 free), so that every set is
shared by two lines. The library blocks (``sfl_fifo``, ``sfl_age_matrix``,
``sfl_credit_return``) take parameters and are proved at small sizes.
``SFL_SET_BITS`` keeps its default of 11.

Properties
----------

The induction and PDR results hold for every depth. A BMC result holds for
every trace of the stated number of steps, counting the reset cycle as the
first. Run times were measured on a shared host under heavy load (load
average about 30 on 8 cores) and will be shorter on an idle machine.

.. list-table::
   :header-rows: 1

   * - Unit and size
     - Properties
     - Engine
     - Result
     - Time
   * - ``sfl_fifo``, depth 1, 3 and 4, 3-bit words
     - The head word equals the head of a shift-register model, so nothing is
       lost, duplicated or reordered. The count equals the model count.
     - abc pdr
     - proved
     - 2 s each
   * - ``sfl_credit_return``, 4 credits with one free a cycle, and 32 credits
       with three frees a cycle (the write-data channel)
     - Credits held by the counter, returned and in flight, and spent by the
       mesh and not yet freed, always add up to the credit count. No credit is
       returned before initialization ends.
     - abc pdr
     - proved
     - 1 s, 17 s
   * - ``sfl_age_matrix``, 4 and 5 entries
     - The pick is a live request, a live request always gets a pick, and no
       live request that arrived earlier is passed over (a rank model of
       arrival order).
     - abc pdr
     - proved
     - 2 s, 12 s
   * - ``sfl_mshr_table``, 64 entries
     - No two live entries hold one line. Target and read counts stay in
       range, and a live entry holds a target. The any-free level and the free
       index agree with the idle entries. A join is offered only to a pending
       entry of the same line with a free target place that the fill engine
       does not claim in that cycle. A released entry is idle in the next
       cycle.
     - smtbmc bitwuzla, 1-induction
     - proved
     - 111 s
   * - ``sfl_mshr_table``, 64 entries
     - The free count equals the number of idle entries.
     - smtbmc bitwuzla
     - BMC, 12 steps
     - 64 s
   * - ``sfl_wbb``, 32 write-back and 64 tracker entries
     - The offered write-back and tracker entries are never live when
       allocated. The free counts equal the idle entries. The live and freed
       tracker vectors equal a shadow kept from allocations and B responses, so
       a B frees exactly its own entry. A write request leaves only for an
       entry whose data arrived, under its own tracker entry, and once per
       tracker life.
     - abc bmc3
     - BMC, 12 steps
     - 87 s
   * - ``sfl_ingress``, 32 entries
     - An entry is never picked while an older entry of its line is in the
       table. No two operations of one set are between pick and P3 (requests
       and maintenance operations). An entry is picked only while live and
       not in flight, a request is never written over a live entry, the table
       holds exactly the accepted and not yet done requests, and the op at P0
       carries the line of its entry.
     - smtbmc bitwuzla
     - BMC, 10 steps
     - 202 s

The ingress run also carries the credit checker on both mesh channels and the
rank checker on both age matrices, with the real table and buffer frees in
place of the harness rules. In ten steps the first credit arrives in the
third cycle, so a trace holds a handful of requests and never fills the
table.

Harness rules
-------------

The assumptions are the unit contract and nothing more, except where noted.

* ``sfl_ingress``: the maintenance engine holds an op unchanged until it is
  taken, initialization done stays high once raised, and ``pipe_stall`` is
  high whenever ingress requests a stall. A model of P1 to P3 advances when
  the stall is low, and every request that reaches P3 with the stall low gets
  its outcome in that cycle, with retry, wait kind and wait index free. Mesh
  traffic, hold, stall and wake events are free. The write-data read and free
  ports are idle, so no buffer entry is freed within the trace.
* ``sfl_mshr_table``: an allocation takes the offered entry for a line that
  no live entry holds, and a join follows a successful recheck of the same
  entry, line and write flag. The fill engine claims on the head R beat of a
  pending entry, as ``sfl_fill_engine`` does, the head names a pending or
  draining entry, the walk ends only on a draining entry and the release only
  on a writing one. For the induction the allocation is gated by the
  any-free level in place of the free count. The count task proves the two
  equal within its depth.
* ``sfl_wbb``: allocations take the offered indices while both free counts
  are non-zero, P5 data comes once for each reserved entry, and a B comes
  once for each write request that completed. AXI ready is free.

Checking the checks
-------------------

Every proof was run once against a copy of the RTL with one bug put in, and
each bug was found:

* ``sfl_fifo`` with the head pointer held when a push meets a pop: the order
  assertion fails at step 5.
* ``sfl_req_table`` without the same-line term in the ready vector: the order
  assertion fails at step 5.
* ``sfl_req_table`` without the same-set term: the set interlock assertion
  fails.
* ``sfl_mshr_table`` with the claim term dropped from the join check: the
  join assertion is not proved (induction fails, result UNKNOWN).
* ``sfl_wbb`` offering the tracker entry that is being allocated: the
  allocation assertion fails at step 2.

Concurrent forms in simulation
------------------------------

The concurrent assertions run in the unit testbenches with Verilator through
``make formal-sim``. Every one of these tests passes.

.. list-table::
   :header-rows: 1

   * - Test list
     - Bound checkers
   * - ``tb_sfl_fifo_order.f``
     - ``sfl_fifo_order_chk``
   * - ``tb_sfl_age_matrix_rank.f``
     - ``sfl_age_matrix_rank_chk``
   * - ``tb_sfl_ingress_order.f``
     - ``sfl_ingress_order_chk``, ``sfl_credit_return_chk``,
       ``sfl_age_matrix_rank_chk``, ``sfl_fifo_order_chk``
   * - ``tb_sfl_mshr_table.f``
     - ``sfl_mshr_table_chk``, ``sfl_fifo_order_chk``
   * - ``tb_sfl_wbb_life.f``
     - ``sfl_wbb_life_chk``, ``sfl_fifo_order_chk``

The set interlock is also asserted in ``sfl_ingress_chk``, which the ingress
testbench binds on its own. The MSHR pair compare runs over every pair of
entries in simulation and over one free pair, fixed from the first cycle, in
the proof.

Not proved
----------

* Exclusive line ownership across the slice. The table keeps lines apart
  only if the pipe never allocates a line that an MSHR holds. That rule rests
  on the P1 lookup, the P3 recheck and the set interlock together, and the tag
  pipeline is too large for these engines. It is covered by the Murphi
  cycle model and by simulation.
* Unbounded results for ingress and the write-back buffer. k-induction on
  ``sfl_wbb`` fails without further invariants on the send queue, and the
  ingress BMC becomes slow past ten steps.
* The MSHR free count beyond twelve steps. The count compare over 64 entries
  defeats induction.
* Progress bounds, such as a woken entry being picked within a number of
  cycles, and the starvation rule of the pipe.
* Write-data pairing in ingress (the k-th flit with the k-th write), the fill
  engine walk, and the response unit queues.
