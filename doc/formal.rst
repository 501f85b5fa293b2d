Formal proofs
=============

We prove with SymbiYosys the properties that random simulation reaches least
often: word order in the queues, credit conservation, the age order of the
pick, same-line order and the set interlock in ingress, exclusive line
ownership in the MSHR table and across the tag pipeline, MSHRs and write
tracker, the lifetime of write-back and tracker entries, the retry sleep and
readiness of request-table entries, and four progress bounds (issue, the
starvation hold, the fill engine head and the clean drain).
Every proof runs on one unit inside a small harness under ``dv/formal``. The
harness drives the unit ports freely and constrains them with ``assume`` to
the rules its neighbours keep by contract. A bound checker module holds the
shadow model and the properties.

Each checker carries every property twice. Under ``SFL_FORMAL`` it is an
immediate assertion, which is the form SymbiYosys reads. Otherwise it is a
concurrent assertion, and the ``.f`` lists in ``dv/formal`` bind the checker
into the unit testbench so that Verilator runs the same property in
simulation. Where the formal form watches one symbolic line or entry, fixed at
the start and otherwise free, the simulation form keeps the same rule for
every line or entry.

Running
-------

``make formal`` runs every proof, ``JOBS`` at a time (``FORMAL_JOBS``). A
proof passes only when SymbiYosys reports PASS within ``FORMAL_TIMEOUT``
(900 s). A failed, undecided (UNKNOWN) or timed-out proof fails the target.
``make formal-sim`` builds and runs the unit testbenches with the concurrent
forms bound in. Work folders go to ``build/formal``, one for each task,
because two tasks of one ``.sby`` file that share a prefix also share its
status database, and SymbiYosys then stops with a database I/O error when both
start at once.

All 21 proofs passed in the last 8-core CI run (``.ci/run``), on the RTL
before the request table took the pick from the issue slot. The three ingress
proofs pass on the present RTL and harnesses, and CI on the present tree has
not been run.

Wall-clock time depends on the load of the host, so we give the CPU time
SymbiYosys reports for each task, solver included. The rows of the MSHR table,
write-back buffer and tag pipeline tasks come from runs of those tasks on the
present RTL with ``FORMAL_TIMEOUT`` raised to 3,600 s or more, on a host at a
load of 30 to 50 on 8 cores, so their wall-clock times are far above what a
host of their own gives. The three ingress rows come from runs on the present
RTL with the default time-out, three at a time, at a load of about 20 on 8
cores. The other rows come from one run of ``make formal`` with
``FORMAL_JOBS=2`` and ``FORMAL_TIMEOUT=5000`` on a shared host.

.. list-table::
   :header-rows: 1

   * - Task
     - CPU
     - Wall clock
   * - ``fifo`` (three depths), ``credits4``, ``age_matrix__n4``
     - 5 s
     - 36 s
   * - ``credits32``
     - 74 s
     - 448 s
   * - ``age_matrix__n5``
     - 30 s
     - 203 s
   * - ``mshr_table__count`` (induction)
     - 40 s
     - 106 s
   * - ``mshr_table__prove``
     - 252 s
     - 627 s
   * - ``wbb__offer``, ``wbb__queue``
     - 9 s, 21 s
     - 65 s, 150 s
   * - ``wbb__entries``
     - 220 s
     - 1,115 s
   * - ``wbb__slots``, ``wbb__tracker``, ``wbb__count``
     - 57 s, 39 s, 29 s
     - 390 s, 244 s, 140 s
   * - ``ingress__bmc``
     - 122 s
     - 198 s
   * - ``req_table__prove``
     - 153 s
     - 238 s
   * - ``tag_pipe__prove``
     - 208 s
     - 505 s
   * - ``ingress_issue__prove``
     - 47 s
     - 98 s
   * - ``fill_engine__prove``, ``maint__prove``
     - 23 s
     - 88 s

The sum of the tasks moves by about a fifth between runs of the same code.
The MSHR table's induction takes the most CPU, 252 s.

CI runs ``make -j`` with one job for each core, so on a 2-core machine a proof
shares the cores with one other job and should get about one core. A task
stays within 900 s as long as it gets more than its CPU time divided by 900 of
a core: 0.28 of a core for ``mshr_table__prove``, 0.24 for ``wbb__entries``,
0.23 for ``tag_pipe__prove``, 0.17 for ``req_table__prove`` and 0.14 for
``ingress__bmc``. Load from outside CI can starve a task that far, and
``mshr_table__prove`` is then the first to fail.

Sizes
-----

The entry counts of the request table (32), MSHR table (64), write-back buffer
(32) and tracker (64) are package constants, so those units are proved at full
size. To keep the solvers fast the ingress harness draws addresses from eight
lines in four sets (line address bits 0, 1 and 11 free), so that every set is
shared by two lines, and the issue harness fills 16 of the 32 request-table
entries. The library blocks (``sfl_fifo``, ``sfl_age_matrix``,
``sfl_credit_return``) take parameters and are proved at small sizes.
``SFL_SET_BITS`` keeps its default of 11.

The tag pipeline is proved as a cut. Its tag and replacement RAMs are replaced
by ``dv/formal/cut/sfl_ram_1r1w.sv``, whose read word is a free input of the
harness in every cycle, so the proof holds for any RAM contents. The victim
selector, predictor, partition flags, configuration and stall requests are
the harness. The harness drives the free word through a hierarchical
assignment. The word must come from a harness input, because a net left
undriven for Yosys to fill gives the solver states that no RAM word can
produce (a way that matched without being valid).

Count trees
-----------

A free count that a unit keeps by increments equals the number of its idle
entries, but a k-induction step does not see this in practice. It would have
to show that a population count of 64 bits falls by one when the bit at a free
index is cleared, and neither bitwuzla nor abc pdr decides that fact alone
within 5 minutes.
The bound checker therefore keeps a heap of shadow counters over the entry
bits (``dv/formal/sfl_count_tree.sv``). Node n sits over nodes 2n and 2n+1,
each leaf is one entry bit, and every counter moves by one when a bit under it
is set or cleared. The checker asserts that each counter equals the sum of its
two children and never exceeds its number of leaves, and that the unit's count
equals both the root counter and the sum of the bits added up in the same tree
shape. Each of these rules follows from the same rules one cycle earlier, one
node at a time, so 1-induction closes. The tree counts only allocations and
releases, so the other assertions of the task must show that an allocation
takes an idle entry and a release a live one.

The write-back buffer keeps three trees: over its idle write-back entries, its
idle tracker entries, and the entries whose data waits in the send queue. The
last one bounds the queue's own count, so a push never meets a full queue.

Tasks that assume each other
----------------------------

The write-back buffer is proved by six 1-inductions. Each task asserts one
group of rules and assumes the rules of other tasks, because a single task
holding every rule, and the send queue part of a split into three tasks, stay
undecided after 3.5 minutes of solver CPU. The tasks are:

* ``wbb__offer``: the offered write-back entry is idle whenever any entry is
  idle, so an allocation takes an idle entry.
* ``wbb__queue``: the send queue count equals the queued entries (a count
  tree), the queue is full only when every entry is queued, and its tail is
  the head plus the count.
* ``wbb__entries``: a filled entry is busy, a queued entry sits inside the
  queue window at the slot recorded when its data was written into the data
  RAM, with its own index and tracker index, and the send slot holds a filled
  entry under that entry's tracker index. The environment's record of entries
  that wait for data equals the busy entries without data, less the one whose
  data sits in the data array's P6 register, which the harness models.
* ``wbb__slots``: every slot of the queue window holds a queued entry that
  recorded that slot.
* ``wbb__tracker``: the offered tracker entry is idle whenever any is idle, the
  live and freed tracker vectors equal the shadow, a sent tracker entry is
  live, and each busy write-back entry owns a live, unsent tracker entry whose
  recorded owner is that write-back entry. A write request leaves under a
  live tracker entry that has not been sent. The environment's record of sent
  tracker entries equals the shadow.
* ``wbb__count``: both free counts equal the idle entries, through the two
  idle trees.

The argument is an induction over cycles on a trace that keeps the contract.
Suppose every rule holds up to cycle n - 1.

* The offer, queue, entries and slots tasks assume each other's rules only
  one cycle late, through a flop reset to one. They give their own rules at
  cycle n from rules that held before n, so a first violation at n would need
  a violation before n.
* The tracker task assumes the rules of the first four in the same cycle, and
  the count task those of all five. None of the first five assumes a rule of
  a later task, so the rules of cycle n follow in that order. The environment
  records of waiting entries and sent tracker entries are rules of the
  entries and tracker tasks, and are assumed in the same pattern.
* The first five tasks allocate while an entry of each kind is idle, where the
  contract allocates while both free counts are non-zero. The free counts and
  the idle entries are registers, so whether they are equal at cycle n does
  not depend on the allocation of cycle n. The same trace without that
  allocation reaches the same state at n. It keeps the environment of the
  first five tasks before n, where the counts equal the idle entries, and at
  n, where it does not allocate. So the rules of the first five tasks hold at
  n on it, and the count task gives the equality at n. The original trace
  then keeps that environment at n as well. The two rules the count task
  assumes that name the allocation of cycle n (the allocated entries are
  idle) hold trivially on the trace without it.

Every rule except the two environment records is also a concurrent assertion
of ``sfl_wbb_life_chk``, so the unit testbench checks them in simulation.

Properties
----------

The induction and PDR results hold for every depth. A BMC result holds for
every trace of the stated number of steps, counting the reset cycle as the
first. The Time column gives the wall-clock time of one run of each task,
which varies with the load of the host. The CPU times of every task are under
Running.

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
       cycle. The fields registered for the fill engine's first walk cycle
       are those of the entry at the head of the R FIFO a cycle earlier.
     - smtbmc bitwuzla, 1-induction
     - proved
     - 111 s
   * - ``sfl_mshr_table``, 64 entries
     - The free count equals the number of idle entries, for any lines. A
       shadow count tree over the idle bits (see Count trees) holds at every
       node.
     - smtbmc bitwuzla, 1-induction
     - proved
     - 212 s (23 s of CPU)
   * - ``sfl_wbb``, 32 write-back and 64 tracker entries
     - The offered write-back and tracker entries are never live when
       allocated. The free counts equal the idle entries. The live and freed
       tracker vectors equal a shadow kept from allocations and B responses, so
       a B frees exactly its own entry. A write request leaves only for an
       entry whose data arrived, under its own tracker entry, and once per
       tracker life.
       The helper rules of the six tasks (see Tasks that assume each other)
       are proved with them.
     - smtbmc bitwuzla, 1-induction, six tasks
     - proved
     - 348 s for the six tasks, two at a time (170 s of CPU, ``wbb__entries``
       346 s and 87 s of CPU)
   * - ``sfl_ingress``, 32 entries
     - An entry is never picked while an older entry of its line is in the
       table. No two operations of one set are between pick and P3 (requests
       and maintenance operations). An entry is picked only while live and
       not in flight, a request is never written over a live entry, the table
       holds exactly the accepted and not yet done requests, and the op at P0
       carries the line of its entry.
     - smtbmc bitwuzla
     - BMC, 10 steps
     - 198 s
   * - ``sfl_req_table`` and ``sfl_req_store``, 32 entries, one watched entry
     - An entry is ready exactly when initialization is done and the entry is
       live, not in flight, holds its write data, is not asleep, has no older
       live entry of its line, shares its set with no other entry in flight
       and is not blocked by the maintenance lock, whose block comes from its
       registered stages. The table applies an outcome one cycle after P3. A
       retried entry sleeps from a retry whose named event came neither in the
       P3 cycle nor in the cycle after, until the first cycle that event
       comes, so it is ready again once its event has come and no order rule
       holds it.
     - smtbmc bitwuzla, 1-induction
     - proved
     - 238 s (153 s of CPU)
   * - ``sfl_tag_pipe`` cut, full size
     - A line is never installed in the tag RAM, allocated an MSHR (bypass
       fetches included) or written through while an MSHR or a tracker entry
       holds it. While the MSHR hold is set, no other operation takes the last
       free MSHR, and while the write-back hold is set no other operation
       takes the last free write-back or tracker entry. In the cycle after a
       retry for lack of a class whose entry is in the hold's ahead mask, no
       operation takes the last free entry of that class. Apart from that
       cycle, the holding entry retries for lack of an MSHR only when none is
       free, and for lack of a write-back entry only when the free entries do
       not exceed those kept for maintenance. The holds are a free input of
       the cut.
     - smtbmc bitwuzla, 2-induction
     - proved
     - 109 s
   * - ``sfl_req_pick`` (the request table's pick), 32 entries of which 16
       are filled, with the maintenance lock's slot share as a harness model
     - The ready entries are passed over only in a slot that a held
       maintenance operation wins, and never in two enabled slots in a row. A
       ready entry is issued within 2(k + 1) enabled slots, where k is the
       number of entries that arrived before it and are still in the table,
       unless it leaves the ready set or an entry picked during its wait
       becomes ready again.
     - smtbmc bitwuzla, 2-induction
     - proved
     - 98 s (47 s of CPU)
   * - ``sfl_fill_engine``
     - The R beat at the head of the fill engine is popped within 16
       consecutive cycles in which every output of the engine is taken.
       Fill-response credits are conserved (free, owed to reads not yet
       pushed, and held by the queue add up to 8). A walk takes its credits
       as its first target issues.
     - smtbmc bitwuzla, 18-induction
     - proved
     - 129 s on a loaded host
   * - ``sfl_maint``, full size
     - During a clean's drain the engine waits for exactly the tracker entries
       that were live in the last walk cycle and have not been freed since. The
       drain ends in the cycle after the last of them is freed, and never
       earlier.
     - smtbmc bitwuzla, 2-induction
     - proved
     - 2 s

The ingress run also carries the credit checker on both mesh channels and the
rank checker on the pick's age matrix, with the real table and buffer frees in
place of the harness rules. In ten steps the first credit arrives in the
third cycle, so a trace holds a handful of requests and never fills the
table.

Progress bounds
---------------

The bounds are stated in cycles that meet the fairness conditions below, and
each condition is written as an assumption or built into the checker's count.

* Issue. The count runs over cycles with ``pipe_stall`` and the commit hold
  low. An entry older than the waiting one that is picked once cannot be
  picked again in the same wait, so a retry that comes back ready at once
  restarts the wait. Maintenance takes at most every other enabled slot while
  a request is ready, so the wait is below 2(k + 1) slots, which is 64 slots
  for a full table. The proof runs with 16 entries.
* Starvation hold. The hold makes every other operation see one MSHR (or one
  write-back and tracker entry) fewer, so once an entry of the class frees it
  stays free until the holding entry reaches P3 again, and there it does not
  retry for lack of that class unless an older entry retried for lack of it
  in the cycle before. The proof covers the pipe. That each hold
  names the oldest entry marked for its class is asserted in simulation by
  ``sfl_req_table_wait_chk`` and checked by the ingress testbench, and is not
  proved. That the holding entry is issued again rests on the issue bound and
  on its other waits (a tracker hit or a join that fails) ending, which are
  not proved.
* Fill engine. A cycle counts when the data array takes a fill, the write-data
  buffer grants a read and the fill-response queue gives back a held slot.
  The harness keeps the head R beat until it is popped and its MSHR's target
  and read counts stable (the entry is closed to joins from its first cycle at
  the head), gives every entry one to eight targets of which exactly its read
  count are reads, and frees a response slot only after its push. Cycles that
  are not fair restart the count, so the bound holds from any state those
  cycles leave. A BMC with the bound set to 12 finds a wait of 12 fair
  cycles, so the worst case lies between 12 and 15.
* Clean drain. No assumption is made on tracker events. The bound is one
  cycle after the freed pulse of the last awaited tracker entry, which is the
  cycle after its B response. That every B arrives is the AXI slave's part of
  the progress rule in "Sweetfern-LLC slice interface", section Data and
  ordering.

Exclusive ownership across units
--------------------------------

The rule is that the tag pipeline never installs a line that an MSHR or a
live write-tracker entry holds. It is proved on ``sfl_tag_pipe`` alone, with
the RAMs cut as above, under these contracts of its neighbours:

* Ingress keeps the set interlock: the op at P0 shares no set with an op in P1
  to P3. The ingress BMC proves this for ten steps.
* The MSHR table reports a hit for a lookup of a line while an MSHR holds it,
  and an MSHR holds its line from the cycle after P3 allocates it to the cycle
  after its freed pulse.
* The tracker reports a hit for a lookup of a line while a tracker entry holds
  it, from the cycle after P3 allocates it to its B response. The freed pulse
  comes in the cycle after the B.
* Only P3 allocates MSHRs and tracker entries. This holds by construction of
  the slice, where P3 is the only source of both commands.

Lookup results for other lines, join checks, free counts and indices are free.
The checker watches one free line, and the proof needs helper invariants that
are proved with it: ops in P1 to P3 have distinct sets, each stage's set, tag
and request class match its op, a matching way is valid and holds the tag, the
commit preparation that P2 registers into P3 equals what the preparation logic
makes of the P3 stage record, and an op of the watched line that missed both
lookups finds neither holder when it reaches P2 or P3. A victim's write-back and a maintenance clean allocate a
tracker entry for a line read from the tag RAM, which the cut leaves free, so
a second tracker entry for one line is not excluded by this proof. The
slice-level checker below covers that case in simulation.

Slice-level checker
-------------------

``rtl/chk/sfl_slice_chk.f`` is the checker list of the top-level build. It
binds the unit checkers, among them ``sfl_victim_sel_chk`` (the victim is
always eligible) and ``sfl_mshr_chk`` (an allocation never takes a line a live
MSHR holds, and a lookup matches at most one MSHR), and
``sfl_slice_own_chk``, which reads the MSHR table, the tracker and the P3 tag
write of the real slice:

* a tag write that installs a line never does so while an MSHR or a live
  tracker entry holds the line,
* an MSHR allocation never takes a line a live tracker entry holds,
* a write-back or write-through reservation never takes a line an MSHR or a
  live tracker entry holds, so one line never has a fetch and a write, or two
  writes, outstanding on AXI,
* a tag write to a way that a live MSHR has reserved keeps that MSHR's line
  in it.

An install is a tag write of a valid word into a way that did not hold the
same line valid, so hit, join and clean writes do not count as installs.
ECC repair writes are not checked.

The top-level harness is built with this list in ``make test``, and every
case of the last CI run (124 top-level cases, on the present RTL) passes with
all checkers on. The harness fails a case on any assertion message, so none
of these rules fired.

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
* ``sfl_req_pick``: a request table of 16 entries accepts into a free
  entry, an entry is ready only while live and not in flight, and an outcome
  comes only for an entry in flight. Readiness is otherwise free, as are
  stall, hold and maintenance. The slot share (a held operation wins unless
  it took the previous slot and a request is ready, and a first-cycle
  operation goes only into a slot no request wants) is decided in
  ``sfl_maint_lock`` and, for the pick, in ``sfl_req_table`` from the lock's
  registers. The harness carries its own copy of that rule and drives the
  pick's win input from it, so the lock's and the table's implementation of
  it is checked only in simulation, by the progress checker bound into the
  pick in the ingress testbench (``tb_sfl_ingress_issue_progress.f``). The
  checker counts an enabled slot with a ready entry and no pick as a
  maintenance slot, because the pick does not see the lock's grant. The
  induction rests on helper invariants that are proved with the bound: the
  age matrix and the checker's record of the table hold the live entries,
  the matrix holds them in a strict order, the checker's arrival model
  agrees with it, and a closed wait window holds no count, limit or picks.
* ``sfl_mshr_table``: an allocation takes the offered entry for a line that
  no live entry holds, and a join follows a successful check of the same
  entry, line and write flag, which the checker holds for P3 from the check
  made in P2. No command comes in a cycle the pipe stalls, and none names the
  line of a valid P2 check (the set interlock). The checker proves the
  registered result equal to the whole check made in P3. The table itself
  claims the entry of the head R beat while it is pending, the head names a
  pending or draining entry that is closed to joins, the walk ends only on a draining entry and the release only
  on a writing one. For the induction the allocation is gated by the
  any-free level in place of the free count. The count task proves the two
  equal for every depth, with the line rule dropped.
* ``sfl_wbb``: allocations take the offered indices while both free counts
  are non-zero, P5 data comes once for each reserved entry, and a B comes
  once for each write request that completed. AXI ready is free. Every task
  but ``wbb__count`` allocates while an entry of each kind is idle in place of
  the free counts, which ``wbb__count`` proves to be the same condition.
* ``sfl_tag_pipe``: the contracts listed under exclusive ownership. A B is
  never for the tracker entry allocated in the same cycle.
* ``sfl_fill_engine``: the rules listed under progress bounds. Data-array
  ready and write-data grant are free.
* ``sfl_maint``: every input is free.
* ``sfl_req_table``: a request is accepted only while the table has space,
  and an outcome comes only for an entry that was picked and has had no
  outcome since. The pick's age order is replaced by a stand-in
  (``dv/formal/cut/sfl_age_matrix.sv``) whose answer is any set of the
  requesting entries, so the table picks only ready entries but can pick
  several in one cycle, and the proof holds for any order among them. Requests, write-data
  pairing, the lock's block, win and set match, initialization and wake
  events are free.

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

The progress and ownership checks were run the same way, in BMC mode unless
stated:

* ``sfl_tag_commit`` taking no notice of a tracker hit: the write-through
  assertion of the tag pipeline cut fails at step 8.
* ``sfl_tag_commit`` without the MSHR hold term in its resource check: the
  hold assertion (no other operation takes the last free MSHR) fails at step
  5.
* ``sfl_maint_lock`` never recording that maintenance took the previous
  slot, so that it wins every slot it asks for: the harness carries its own
  copy of the rule, so this was run in simulation. The progress checker
  bound into the pick stops ``tb_sfl_ingress_issue_progress`` on its message
  that maintenance took two slots in a row over a ready entry.
* ``sfl_age_matrix`` picking the youngest requesting entry in place of the
  oldest, under the issue proof with 16 entries: the induction fails
  (UNKNOWN), and an 8-step BMC of the same harness fails at step 4 on the
  helper that only entries older than the waiting one are picked during its
  wait.
* ``sfl_maint`` never clearing a pending tracker entry on its freed pulse: the
  drain assertion is not proved (induction fails, result UNKNOWN). A BMC
  cannot reach a drain, because the initialization sweep alone takes more than
  2,048 cycles.
* ``sfl_fill_engine`` issuing a walk's first target only when the free
  credits exceed its read count: the wait bound is not proved (induction
  fails, result UNKNOWN).

The induction of the MSHR free count was run the same way:

* ``sfl_mshr_table`` adding one to the free count on a release that meets an
  allocation in the same cycle: the count task is not proved (induction
  fails, result UNKNOWN), and the same task as a 12-step BMC fails at step 5
  on the free count against both the root counter and the idle entries.

The write-back tasks were run the same way, each against a copy of ``sfl_wbb``
with one fault. SymbiYosys reports a failed induction as UNKNOWN, and a BMC
of the same task, with the same helper rules and assumptions, gives the trace:

* The lowest-free search leaving out write-back entry 31: ``wbb__offer`` fails
  its induction on the rule that the offered entry is idle while any entry is
  idle. A trace needs 31 allocations first, and no BMC deep enough to show it
  was run.
* The next tracker index taken from the free entries without leaving out the
  entry being allocated: ``wbb__tracker`` fails its induction, and its BMC
  fails at step 2, both on the rule that the offered tracker entry is idle.
* A write-back free count that misses a release meeting an allocation in the
  same cycle: ``wbb__count`` fails its induction, and its BMC fails at step 5
  on the free count against both the idle entries and the root counter.
* Data that arrives in a cycle that launches a request is not pushed into the
  send queue: ``wbb__queue`` fails its induction, and its BMC fails at step 4,
  both on the queue count against the root counter and the queued entries.
* The send queue recording the tracker index offered for allocation in place
  of the filled entry's: ``wbb__entries`` fails its induction, and its BMC
  fails at step 3, both on the rule that a queued entry's slot holds its own
  index and tracker index.
* The send queue also pushing in every cycle in which a write request is
  taken: ``wbb__slots`` fails its induction, and its BMC fails at step 5, both
  on the rule that every slot of the window holds a queued entry that recorded
  it.

The tracker and count faults were run on a split of the tasks in which the
rules of ``wbb__entries`` and ``wbb__slots`` form one task, and the
inductions of the last two faults on ``wbb__queue`` without its full-queue
rule. Those tasks assert the same rules as the present ones, under fewer
assumptions. The other runs are of the present tasks.

The request-table proof was run against copies of ``sfl_req_table`` with one
fault each, as an 8-step BMC of the same harness:

* An entry that sleeps after every retry, even when its event comes in the
  outcome cycle: the BMC fails at step 4 on the rule that the watched entry's
  sleep equals the record, and the induction fails (UNKNOWN) on the same
  rule. With only the ready rule asserted, the BMC fails at step 4 on it.
* An entry that never records a later entry of its set, because its
  same-set bit for the new entry comes from the compare of the new entry's
  own slot: the BMC fails at step 3 on the same-set rule.
* The same-line compare at acceptance counting an entry that is done in
  that cycle: the BMC fails at step 4 on the line-order rule.
* Readiness without the in-flight term: the BMC fails at step 3 on the rule
  that a ready entry is live and not in flight.
* Write-data pairing that writes the whole request from the mesh port in
  place of the buffer index: the BMC fails at step 3 on the rule that a live
  entry's address equals the record.

The slice-level checker was run against the tracker-hit fault above at the
top level, as mutant M31 (Mutation testing, Rows added by hand).
``top/dirty_victims`` fails at cycle 2,449 on the assertion of
``sfl_slice_own_chk`` that no line is installed while a write tracker entry
holds it, with no other failure before it. The same fault is caught by the
cut proof, whose rule the slice checker repeats on the real MSHR table and
tracker.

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
       ``sfl_age_matrix_rank_chk``, ``sfl_fifo_order_chk``,
       ``sfl_req_table_wait_chk``
   * - ``tb_sfl_ingress_issue_progress.f``
     - ``sfl_ingress_issue_progress_chk`` (bound into ``sfl_req_pick``)
   * - ``tb_sfl_mshr_table.f``
     - ``sfl_mshr_table_chk``, ``sfl_fifo_order_chk``
   * - ``tb_sfl_fill_engine_progress.f``
     - ``sfl_fill_engine_progress_chk``
   * - ``tb_sfl_wbb_life.f``
     - ``sfl_wbb_life_chk``, ``sfl_fifo_order_chk``
   * - ``tb_sfl_tag_pipe_own.f``
     - ``sfl_tag_pipe_own_chk``
   * - ``tb_sfl_maint_drain.f``
     - ``sfl_maint_drain_chk``

The set interlock is also asserted in ``sfl_ingress_chk``, which the ingress
testbench binds on its own.

``sfl_req_table_wait_chk`` keeps its own record of every entry's retry
sleep, write data and older entries of its line, and asserts that an entry is
ready exactly when initialization is done and the entry is live, was not
accepted in the previous cycle, is not in flight, holds its write data, is not asleep, has no older live entry of its
line, shares its set with no other entry in flight (the entry picked in the
previous cycle counts as in flight) and is not blocked by the maintenance
lock. The table applies an outcome one cycle after P3, and an entry sleeps
from a retry whose named event came neither in the P3 cycle nor in the cycle
after, until the first cycle that event comes. The ingress testbench, which retries
about 30% of its outcomes with every wait kind, passes with it bound, and so
do its helper rules for every entry. With ``sfl_req_table`` changed in a copy
to sleep after every retry, even when the event comes in those two cycles,
the same test stops on the checker's message that an entry is not ready
although its event came. The checker also marks the entries that retried for
lack of an MSHR or of a write-back and tracker entry and counts acceptances.
It asserts that the table's age slots hold every live entry once, in
acceptance order, that their marks equal its own, and that each starvation
hold names the marked entry accepted first. The hold's ahead mask must hold
exactly the live entries accepted before that entry, or every live entry when
none is marked. With ``sfl_req_table`` changed in a copy to count the holder
in its own MSHR mask, the ingress test stops on the checker's ahead message.
These rules are checked in simulation only.

The proof (``req_table__prove``) watches one entry, fixed from the first
cycle and otherwise free. Its helper rules are proved with it. The watched
entry's sleep and write data equal the record, and so do its wait kind and
index while it sleeps. Its line-order row equals the record's and names only
live entries. In the cycle after its acceptance the row is still empty, and
the store's registered line matches over the live entries other than the
watched one equal the record's row. Its same-set row holds exactly the other
live entries of its set, and the table's record of the entry accepted in the
previous cycle equals the checker's. Every live entry's address in the store equals the record's (a rule
of the harness, which holds both modules), an entry in flight is live, a ready
entry is live and not in flight, and the in-flight vector equals the one the
checker registers and the harness's record of picks. The proof maps the
store's requests to flops (``memory_map`` in ``req_table.sby``), because the
induction was still undecided after 18 minutes of CPU with them held as an SMT
array.
The induction needs about 4 minutes of CPU (Running). The task uses
bitwuzla, because with yices it is undecided after 8 minutes of CPU and abc
pdr stops with an error after 6 minutes.

The MSHR pair compare runs over every pair of entries in simulation and over
one free pair, fixed from the first cycle, in the proof.

Not proved
----------

* An unbounded or deeper result for ingress. Its 10-step BMC has taken from
  122 s to 370 s of CPU with bitwuzla. In bitwuzla alone the first ten steps
  took about 210 s of CPU and the eleventh about 260 s more, so an 11-step
  task would need about twice the CPU of the present one. The task therefore
  stays at ten steps. For
  abc bmc3 the AIGER conversion of the harness grows past 4 GB in Yosys
  before the solver starts. Induction is covered under the set interlock
  below.
* The issue bound for more than 16 filled entries. The proof holds for
  every depth, with 16 of the 32 request-table entries in use. With 8 and 12
  entries it takes 14 s and 35 s of CPU. With 32 entries Yosys has not
  finished elaborating the harness's transitivity rule (32 cubed terms) after
  10 minutes.
* The set interlock as an unbounded property, which the ownership proof
  assumes. It is proved for ten steps in ingress and checked in simulation.
  We wrote helper invariants for a 1-induction on ``sfl_ingress`` (every
  stage from P0 to P3 agrees with the table, the lock and the checker's
  window, a ready entry meets no set in flight, the lock's compares hold for
  live entries) and a pair lemma for the same-set matrix and the age order.
  Neither was decided after 3 minutes of solver CPU, and a PDR run with the
  first helper set was undecided after 8 minutes of CPU. Those helpers are
  not in the tree.
* A second tracker entry for a line already in the tracker, from a victim or a
  clean. The cut leaves tag RAM contents free, so this is checked only in
  simulation by ``sfl_slice_own_chk``.
* That a retried entry is issued again. The starvation hold is proved in the
  pipe, and the issue bound holds only while the entry is ready. That a
  retried entry sleeps only until its event and is then ready unless an order
  rule holds it is proved on ``sfl_req_table``. That the named event comes,
  and that the order rules release the entry, are not proved.
* Write-data pairing in ingress (the k-th flit with the k-th write), the fill
  engine walk order, and the response unit queues.
