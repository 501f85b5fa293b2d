Microarchitecture
=================

The slice is built around one tag pipeline with a single issue slot per cycle.
Every operation that reads or changes tag state goes through that slot, and
every such change happens in one stage, P3. Data always moves as whole 64-byte
lines, one line per cycle on each data path. Sizes are parameters, so the
256-set place-and-route build is the same RTL with ``SFL_SET_BITS`` set to 8.
Port behaviour is given in the Sweetfern-LLC slice interface.

Units
-----

The top level ``sfl_slice`` (``rtl/sfl_slice.sv``) holds the reset
synchronizer and one instance of each unit below, connected by name. Each unit
folder has a ``files.f``, and ``rtl/<unit>.f`` builds the unit on its own with
the package and the common library.

.. list-table::
   :header-rows: 1
   :widths: 22 18 26 34

   * - Unit
     - Folder
     - Modules
     - Job
   * - Ingress arbiter
     - ``ingress``
     - ``sfl_ingress``, ``sfl_ingress_mesh``, ``sfl_req_table``,
       ``sfl_req_pick``, ``sfl_req_store``, ``sfl_ingress_issue``,
       ``sfl_maint_lock``, ``sfl_wdb``, ``sfl_credit_return``
     - request and write-data credits, the 32-entry request table with its
       same-line and same-set order, retry waits and starvation holds, the
       pick stage, the set interlock for maintenance, the write-data buffer
       and its read port
   * - Tag pipeline
     - ``tag_pipe``
     - ``sfl_tag_pipe``, ``sfl_tag_ecc``, ``sfl_tag_resolve``,
       ``sfl_tag_prepare``, ``sfl_tag_commit``, ``sfl_tag_update``,
       ``sfl_repl_update``, ``sfl_commit_drain``
     - P0 to P3, tag and replacement-state RAMs, tag SECDED and hit search,
       policy choice, the P3 decision, tag and replacement-state writes, the
       commit drain
   * - Victim selector
     - ``repl``
     - ``sfl_victim_sel``
     - eligibility classes and rank matrix in P2, class pick, ranking and
       bypass in P3
   * - Predictor
     - ``repl``
     - ``sfl_predictor``
     - lookup and training copies of the reuse-distance table, the reset and
       flush sweeps, the SRRIP force
   * - Sampler
     - ``repl``
     - ``sfl_sampler``
     - 64 sampled sets of 32 entries, expiry, match and replacement, the
       training queue
   * - Partition controller
     - ``partition``
     - ``sfl_partition_ctrl``
     - occupancy, miss and dueling counters, registered quota compares for
       every step of the next update
   * - Data array
     - ``data``
     - ``sfl_data_array``, ``sfl_data_access``, ``sfl_data_way_group``,
       ``sfl_data_way``, ``sfl_data_read``, ``sfl_data_write``,
       ``sfl_data_line_enc``, ``sfl_data_line_dec``
     - P4 to P7, 16 way banks, SECDED per granule, byte merge, poison, the fill
       write port
   * - MSHR file
     - ``mshr``
     - ``sfl_mshr``, ``sfl_mshr_table``, ``sfl_mshr_targets``,
       ``sfl_mshr_read_queue``, ``sfl_fill_engine``
     - 64 fetches with up to 8 targets each, address and set CAMs, the P3 join
       check, the AR request queue, the fill engine F0 to F5
   * - Write-back buffer
     - ``wbb``
     - ``sfl_wbb``
     - 32 write-back entries holding data until the W handshake, the 64-entry
       write tracker holding the line address until B, the tracker CAM
   * - AXI4 master
     - ``axi``
     - ``sfl_axi_master``, ``sfl_axi_reader``, ``sfl_axi_writer``,
       ``sfl_axi_id_table``
     - read and write ID pools and ID tables, AR, AW and W issue, the R FIFO,
       R and B matching, stray beat filter
   * - Stash and response unit
     - ``rsp``
     - ``sfl_stash_rsp``, ``sfl_rsp_queue``
     - stash partition override, hit-response slots, hit-response and
       fill-response queues, response credits
   * - Maintenance engine
     - ``maint``
     - ``sfl_maint``, ``sfl_maint_issue``, ``sfl_maint_timer``
     - initialization sweep, clean and invalidate walks, way disable and
       enable, predictor flush, sampler rotation, scrubber, the maintenance
       status
   * - Registers
     - ``regs``
     - ``sfl_regs``
     - APB4 slave, shadow, active and live configuration, commit request,
       maintenance command
   * - Error records
     - ``regs``
     - ``sfl_err_rec``
     - error status, first-error record, correctable counters, interrupt

Shared pieces are in ``rtl/common``: the SECDED encoder and decoder, the FIFO,
the age matrix, the round-robin arbiter, the RAM wrappers ``sfl_ram_1p`` and
``sfl_ram_1r1w``, and the reset synchronizer. ``rtl/sfl_pkg.sv`` holds the
sizes and the structs that cross unit boundaries, and the tag pipeline and MSHR
file have private packages for their stage records. Assertions are in bound
checkers under ``rtl/chk``, one per unit and one per common module.

Pipeline
--------

Operations that take the issue slot are mesh requests from the request table,
maintenance and walk operations, scrub operations and initialization writes.
Fills never take it. The maintenance engine takes the slot whenever it has an
operation ready, unless it took the previous slot and a request is ready, so it
gets at least every other slot while it has work. In the cycle an operation is
first presented, it can go only if no request is in flight or ready, which
lets the sweep after reset take every slot. From its second cycle it waits
only for the requests and operations of its own set.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - I
     - the request table picks the oldest entry of its registered ready
       vector, or the maintenance operation takes the slot, and the issue slot
       registers the grant
   * - P0
     - reads the granted request from the request store, reserves a
       hit-response slot for every mesh request, drives the tag and
       replacement-state read addresses
   * - P1
     - 16 tag words come out, SECDED check and tag compare (``sfl_tag_ecc``),
       MSHR line and set CAMs, write tracker CAM, stash override, predictor row
       read by group and folded signature. A set and way operation looks up
       the MSHR that reserves its way, so the lookup does not wait for the tag
       RAM.
   * - P2
     - policy and leader set (``sfl_tag_resolve``), predictor row decoded,
       eligibility classes from the forwarded quota flags and the pairwise rank
       matrix folded into one order over the 16 ways, one-hot victim pick,
       bypass prediction, MSHR join check of the entry found in P1, the parts
       of the P3 decision that do not need the victim (``sfl_tag_prepare``),
       registered
   * - P3
     - registered victim and join check, resource check and reservation,
       decision
       (``sfl_tag_commit``), tag and replacement-state writes, counter and
       sampler updates, outcome back to ingress or maintenance, hit-response
       slot released unless the operation responds
   * - P4
     - data array read of the hit line, the dirty victim or the line to clean
       or scrub, write-data buffer read
   * - P5
     - SECDED decode and correction, byte merge of write data, hit response
       and victim or write-through data registered in the data array,
       write-data buffer entry freed, data error event
   * - P6
     - SECDED encode of the line to be written, hit response into the
       hit-response queue's input register, write-back RAM write
   * - P7
     - data array write for write hits, full-line write misses, stashes and
       in-place corrections, hit-response queue RAM write

P3 is the single point of decision. An operation either commits everything it
changes there or retries with nothing changed, and later stages only move
data. Configuration is read only in P1 to P3, so an operation sees one
configuration epoch. A stall holds I to P4 together, while P5 to P7 keep
draining.

The victim is the last input of P3 to settle, so only the way of a tag write
waits for it. ``sfl_tag_prepare`` builds in P2 the word the operation will
write and its check bits, the valid and dirty masks, and the hit and
maintenance ways. The victim reaches P3 one-hot. Each way's write select takes
that way's own dirty bit against the write-back resources, so the victim's
state is not reduced to one bit on the way to the write mask. The tag RAM write
enable is the OR of the way selects, so a miss that retries with no repair to
make does not enable the RAM.

The victim's found and bypass flags and its one-hot way come straight from the
victim selector's P2 register, and its way index and SRRIP aging are formed
from that register in P3.

The commit forms its MSHR, data and write-back commands ahead of the resource
checks, which gate only the valid bits and the reservations. The MSHR command
allocates exactly when the operation found no MSHR at P1, so its kind and index
do not wait for the checks either. The victim's line is selected by a decode of
its way index rather than by the one-hot, which keeps the one-hot's loads to
the selects on the path into the counters. The data command's line and the
write-back address share that select, joined with the line of a way known since
P2 by a select that does not wait for the victim.

The write tracker CAM and the stash override answer in P1, but neither reads
the tag pipeline's P1 register. The tag pipeline sends the P0 values it is
about to load (``pipe_wbb_lookup_p0``, ``pipe_rsp_opcode_p0`` and
``pipe_rsp_partition_p0``), and the write-back buffer and the response unit
each load their own copy with the same enable, ``!pipe_stall``. The copy
therefore holds the op in P1 in every cycle, also through a stall. The 64-entry
compare and the override start from a flop of their own unit, and only the
answer crosses back to the tag pipeline, which registers it into P2.
The compare reads the tracker as it stands in that cycle, so an entry
allocated at P3 or freed by B is seen by the compare of the next cycle,
stalled or not. A bound checker on the slice compares both
copies with the tag pipeline's P1 fields in every cycle.

Both response queues register a push at their input and write their RAM one
cycle later, because the queue macros' clock arrives well after the clock of
the registers. The pointers and count still move in the push cycle, so a
response can be popped in the cycle after its push. The RAM then
returns the old word, and the queue answers from a bypass register loaded
from the input register in that cycle.

Measured latency and throughput are given in Sweetfern-LLC system-cache
slice, Measured results.

Stalls and bypasses
-------------------

The pipeline has exactly these.

- Set interlock. Two operations to one set are never between I and P3 at
  once. The request table applies a P3 outcome in the next cycle, from a
  register, so an entry of the set becomes ready in the cycle after an older
  request's P3 and is picked two cycles after that P3 at the earliest. Behind
  a maintenance operation it becomes ready in the P3 cycle and is picked one
  cycle later. There is no tag or
  replacement-state forwarding, and none is needed. The younger operation
  reads tags after the older one wrote them, and reaches P4 after the older
  one's P7 write. ``sfl_maint_lock`` applies the same rule between
  maintenance operations and table entries.
- Bank conflict. When a P4 read and a P7 write meet in one way bank, the read
  goes ahead and the write is held for one cycle, in which the pipeline
  stalls and the held write is made. A P7 write that meets the held write in
  its bank is held in turn. The stall request thus comes from a flop rather
  than from the bank compare.
  The held write cannot be read stale, because the set interlock keeps a
  younger operation of the same set two cycles behind the older one's P7.
- Fill port bound. Fills write a way bank only in cycles that neither P4, P7
  nor a held write uses it. P4 counts as using its bank whenever it holds a
  read, also in a stall cycle, so the fill port does not wait for
  ``pipe_stall``. Once a fill has waited 16 cycles, the data array requests a
  stall until the fill is written, and P4 no longer counts. That takes at
  most 5 cycles, because P5 to P7 and the held write still drain during the
  stall and each may hold the bank. A one-cycle stall is not enough for the
  same reason.
- Write-data buffer port bound. The data path owns the buffer's read port
  whenever P4 holds a write, also in a stall cycle, and the fill engine gets
  it otherwise. A read made in a stall cycle is not used, because P5 is empty
  in the next cycle. A fill engine read that has waited 16 cycles makes the
  ingress request a one-cycle stall, in which P4 is held and the fill engine
  is served. Without these bounds a stream of write hits would keep fills
  with write targets out for good. Neither port choice reads ``pipe_stall``,
  so the stall does not run on through the grant into the fill engine and
  the AXI master's RREADY.
- Commit drain. A commit stops issue until P1 to P3 are empty, then copies
  shadow into active configuration in one cycle, for at most 4 bubbles.
- Occupancy forwarding. The quota flags that P2 uses already include the
  change the P3 operation commits in the same cycle, so two back-to-back
  misses in different sets cannot both take the last line above a minimum. The
  partition controller registers the quota compares of every partition for
  each step the next update can make (-2 to +1 lines), and sends them from
  registers. The victim selector decodes from the P3 update the step of the
  requester and of each way's owner, and selects their compares. The path from
  the P3 decision therefore ends at the victim selector's P2 register and does
  not run through the partition controller. The dueling selectors are not
  forwarded. A P2 policy choice sees them as they were before the P3 operation
  of the same cycle, which can only matter with more than one request in
  flight, where the specification does not fix the victim. This keeps the P3
  miss decision off the path into the P2 rank keys.

Ordering and retry
------------------

The request table holds every accepted request until its P3 outcome. Entries
for one line leave in acceptance order, because an entry becomes ready only
when no older entry for its line is left in the table. A write is not ready
until its write-data flit is in the buffer, because there is no stall at P5
for missing data. Across lines the arbiter takes the oldest ready entry. The
ready vector comes from same-line and same-set matrices built at acceptance,
so the pick stage needs no address compare.

A new entry is never ready in the cycle after its acceptance. Its same-line
row is written in that cycle from the store's registered line matches, so an
entry accepted in cycle t can be picked from cycle t+2. The row leaves out
every entry that completed in cycle t or t+1, so no dependency outlives its
older entry, and an entry that takes a freed slot in t+1 is younger and is
never counted.

The table is two modules. ``sfl_req_store`` keeps the 32 requests, compares
each stored line address with a new request's at acceptance, registers the
matches and reads the granted request at P0. ``sfl_req_table`` keeps each entry's state and set, the
order matrices, the ready vector and the starvation holds, takes the store's
line matches and contains the pick (``sfl_req_pick``).

A retried entry keeps its age and sleeps until its wait event. The events are:

- a given MSHR freed (a pulse)
- a given tracker entry freed by its B response (a pulse)
- a hit-response slot freed (a pulse)
- any MSHR free (a level)
- any write-back entry and tracker entry free (a level)

The any-free events are levels, so a sleeper also wakes when a starvation hold
is released. The outcome is registered at the request table and applied in the
cycle after P3, so a retried entry that is ready at once is picked two cycles
after its P3. The wait is judged over the P3 cycle and the cycle after, and an
event in either counts, so an entry never sleeps through it. A sleeping entry
still blocks younger entries for its line.

The hit-response slot's freed pulse is registered in the stash and response
unit, so it comes the cycle after a queue pop. The P3 release settles late in
its cycle, so the unit registers it before it frees the slot, and its pulse
comes two cycles after P3. A slot popped in an entry's P3 cycle, or released
in that cycle or the one before, therefore comes after P3 and wakes the
entry. A slot popped the cycle before, or released two cycles before,
shows in the slot count at P3, and its pulse comes in the P3 cycle, which
counts.

Pulses can come before P3 sees them. An MSHR's freed pulse comes the cycle
after the data array accepts its fill line, while the entry is still in the
writing state, and the entry is idle the cycle after. A tracker entry's freed
pulse comes the cycle after its B response, when the entry is already free and
a lookup misses it. The tag pipeline watches the freed pulses of the MSHR and
tracker entry it matched at P1 until the operation reaches P3. If the entry
was freed in that time, the retry carries no wait and the entry is ready at
once. This covers an MSHR that was freed and reallocated to another line, and
a stale tracker match from P1, which P3 does not recheck. In the same way, an
operation that found no hit-response slot at P0 retries ready at once if a
slot is free at P3.

Retry causes:

- no hit-response slot was free at P0
- the line is in the write tracker, a write that has no B yet
- the line's MSHR fails the P3 join check (see MSHRs and fills)
- a miss finds no free MSHR
- a dirty victim or a write-through finds no free write-back entry and
  tracker entry
- a maintenance operation meets a way reserved by an MSHR, or a dirty line
  finds no write-back entry

Starvation rule. There is one hold per class, one for MSHRs and one for
write-back entries together with tracker entries. The request table marks an
entry of a class when the entry retries for lack of an entry of that class,
and keeps the mark until the entry commits. Each hold names the oldest marked
entry of its class. While a hold is set, every operation other than the held
entry sees one entry fewer of that class. Without the hold, younger misses
that issue ahead of the oldest can take every freed entry indefinitely.

The holds are kept in ``sfl_req_table`` and reach the tag pipeline from a
register (``ingress_pipe_starve``). For them the table keeps its live entries
in 32 slots in acceptance order, oldest first. A new entry takes the first
free slot, and when an entry leaves, every slot above it moves down one. The
marks are kept in the slots, and each hold names the entry of the first
marked slot of its class, found from the slots as the outcome register
updates them. With each hold the table registers an ahead mask with one bit
per entry, set for every live entry older than the holder, or for every live
entry when no entry of the class is marked. A new entry is the youngest and
carries no mark, so the holders and ahead masks are found from the slots as
they stand before the acceptance, and the new entry's own bit is set beside
them when its class has no holder.

Because the table marks an entry from its outcome register, the hold names a
newly marked entry only two cycles after its P3. The tag pipeline covers the
cycle between with a register of its own (``starve_retry_q``). It keeps for
one cycle a retry of a mesh request for lack of a class (wait kind any
MSHR, or any write-back and tracker entry) and the entry that retried. In
the next cycle the commit checks that entry's bit in the ahead mask of its
class. When the bit is set, the entry is older than the holder or the class
has no holder, and every operation in P3 sees one entry fewer of that class.
Unlike the hold, this excepts no operation, because the retried entry cannot
be back in P3 that soon. From the cycle after, the hold names the entry.

A hold passes to the next oldest marked entry in the cycle after the holder's
outcome is applied, also when that entry sleeps. The hold does not wait for
the new holder to be picked, because a younger request accepted after an
entry frees can reach P3 before a sleeper that wakes on the same event. In
the cycle after the holder's own P3 the hold still names it, so every other
operation sees one entry fewer in that cycle as well. An entry is then kept
back one cycle longer than needed, and no request younger than the next
holder can take it.

Marks are not limited to the oldest entry in the table, because the oldest
entry often waits for something else (a read behind a write-through's
tracker entry, for example), and the oldest write-through or miss behind it
must still get the next entry of its class.

Writes and write-throughs are completed at P3. A write that joins an MSHR
leaves its data in the write-data buffer, and the same P3 sets the dirty bit
in the reserved way, so every tag write stays in P3 and the fill engine writes
only the data array. A write miss installs its tag dirty. A write-through's
order is fixed at P3, because later requests for the line match its tracker
entry and retry until its B response.

MSHRs, write-back entries and tracker entries are allocated lowest free index
first.

The ordering and retry rules are model-checked in Murphi (Protocol model).
That model has no stall beyond the set interlock.

Ingress
-------

The ingress is built from six parts, and ``sfl_ingress`` contains only their
instances and the wires between them, so each part can be laid out on its own
(Physical design, Units over 40,000 cells).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Contents
   * - ``sfl_ingress_mesh``
     - request acceptance, the pending-write queue, flit pairing, request and
       write-data credits, mesh error events
   * - ``sfl_req_table``
     - entry state and set, the order matrices, retry waits, the ready vector,
       the oldest-ready pick with the age order of the entries
       (``sfl_req_pick``), the pick register, the age slots and the
       starvation holds
   * - ``sfl_req_store``
     - the stored requests, their registered line compare at acceptance, its
       copy of the grant and the P0 read of the granted request
   * - ``sfl_ingress_issue``
     - the grant register that drives P0
   * - ``sfl_maint_lock``
     - maintenance operations from pick to P3, the presented operation's set
       compares, the share of the slot between maintenance and requests
   * - ``sfl_wdb``
     - the write-data buffer, its allocation and its read port

The issue decision (stage I) takes one cycle and has two halves: the table
picks a request, and the lock decides whether the maintenance operation takes
the slot. Each half is made inside one part from registers of the other, so
no path of that cycle leaves a part and comes back into it. Every signal that
crosses between parts in that cycle starts from a register of the part it
leaves or ends in a register of the part it enters, and the late inputs of
the unit (``pipe_stall``, ``pipe_ingress_hold`` and the presented maintenance
operation) stay inside the parts that use them:

- The table picks the oldest ready entry (``sfl_req_pick``) and loads its own
  pick register from that pick, with the stall and the hold applied, all
  within the part. The ready vector is a register. The previous cycle's pick,
  the entries of that pick's set and the lock's block are masked out behind
  it. The lock's block is a register of its own, loaded together with the
  operations in flight.
- The lock sends the table two more signals from its registers: whether a
  held operation wins over a ready request, and that operation's set match
  against the table's entries. The table compares the match with its pick
  register and picks nothing when the operation wins. The win needs no
  ``maint_ingress_op_valid``, because the engine keeps an operation unchanged
  until it is taken, so a held operation is known to be valid.
- The lock decides whether maintenance takes the slot, so the operation's
  set compare and ``ingress_maint_op_taken`` stay in one part. It reads the
  table's ready vector before the block, applies its own block, and reads
  the table's pick register. It never sees the table's pick of the same
  cycle.
- The table sends the one-hot pick before the stall and the hold. The issue
  slot only loads it into the grant register, and the store loads it into
  its own one-hot copy of the grant. Each applies the stall and the hold
  itself. The store reads the granted request at P0 from that copy, and the
  read only passes through the issue slot's wires to ``ingress_pipe_op_p0``.

A pick therefore reaches the table's entry state and the lock one cycle late.
The table reads each entry's in-flight bit together with its pick register,
both for the ready vector and for the in-flight vector it sends the lock, so
that vector holds every pick up to the previous cycle. The lock registers the
presented operation's match against the table's sets. In the next cycle the
operation is held back if the table's pick register names a matching entry,
and an operation goes in its first cycle only when the pick register is
empty. A request picked in cycle t thus keeps an operation of its set out
from cycle t+1 on, and an entry of the set of an operation granted in cycle t
is not ready in cycle t+1. The tag pipeline sees one operation per cycle and
the grant at P0 in the cycle after the pick.

Acceptance is not split this way. The table's and the write-data buffer's
free space pass through the mesh side's acceptance and pairing back into the
table, the store and the buffer in the same cycle. The acceptance stops at
their registers, though. The store's line compare ends in a register of the
store, and the table forms its ready vector from the entry state and order
matrices as they stand before the acceptance, which is exact because the new
entry is not ready in the next cycle and its column of each matrix is
still clear.

Inside the table the acceptance drives only short logic into the registers
that the new entry needs at once: its entry state and set, its row and column
of the same-set matrix, its age slot, its bit of each ahead mask and the fresh
register. The order matrices are enabled on free space rather than on the
acceptance, because without an acceptance they load their own value, and each
age slot has an enable of its own. The pick's age order takes the new entry
from the fresh register one cycle after its acceptance, which is still a cycle
before the entry can be ready.

MSHRs and fills
---------------

A miss picks its victim in P2 and P3 and writes the new tag into the victim way
in P3, with the line state of the new line. The MSHR records line, set and
way, and the way counts as reserved. From then on every lookup of the line
matches the MSHR, which wins over the tag hit, so the early tag is never
taken as data. The victim selector skips reserved ways, maintenance and scrub
wait on them, and a way being disabled is walked past its reserved fills only
after they land.

MSHR states:

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - idle
     - no line
   * - pending
     - fetch queued for AR or issued, takes new targets until it is closed
   * - draining
     - claimed by the fill engine, targets being walked
   * - writing
     - merged line on its way into the data array, until the cycle of the
       freed pulse

Every allocation queues its AR request in allocation order. Each MSHR keeps up
to 8 targets in arrival order in the target RAM, the first being the request
that missed. Target writes are registered one cycle after P3.

Join check. P3 joins a request to an MSHR only if, in P3, the entry is still
pending, still holds the same line (it may have been freed and reallocated
since P1), is not closed, has a free target place, and is not a bypass fetch
when the request writes. Otherwise the request retries and waits for that
MSHR to be freed. An entry is closed from the cycle after its R beat is
written into the R FIFO of the AXI master, which reports the push with its
MSHR index (``axi_mshr_accept_valid``, ``axi_mshr_accept_tag``). The flag is
cleared when the entry is next allocated.

The MSHR file makes the check while the request is in P2 and registers the
result, and ``mshr_pipe_join_ok_p3`` is that flop. Only a push can change the
answer between the two cycles. The P3 command of the P2 cycle never names the
same line, because the set interlock keeps one set out of P2 and P3 at once,
and the pipe makes no command while it stalls. A claim, a walk or a release
of the entry needs a push in an earlier cycle. A push in the P2 cycle, or in
any cycle that P3 holds its operation, clears the registered result. The MSHR
checker compares the registered result with the whole check made in P3 in
every cycle.

The R FIFO has no bypass, so a beat is at its head no earlier than the cycle
after its push. Joins therefore stop at least one cycle before the MSHR
table claims the entry and registers its target count, and neither the AXI
master's head nor a compare against it lies on the path into the tag
pipeline. The bound checkers of the AXI master and the MSHR file assert this
order.

The fill engine has six stages.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - F0
     - R beat at the head of the R FIFO. The MSHR table claims the entry in
       the first cycle its beat is at the head and registers the fields the
       walk needs (target and read counts, bypass, set and way). The entry was
       closed at least a cycle earlier, so these are final. The beat is popped
       once F1 is free, and the target RAM reads the entry's first target in
       the same cycle.
   * - F1
     - target walk, one target per cycle. The walk takes the registered
       fields from the table in its first cycle. Its first target issues once
       the fill-response queue has a place for every read target. Each issue
       loads the RAM output into F2 and reads the next target.
   * - F2
     - target from the register at the RAM output, write-data buffer read for
       a write target
   * - F3
     - merge of a write target's bytes, or a read response with the line as
       merged so far. A write target frees its write-data buffer entry.
   * - F4
     - after the last target, the line goes to the data array fill port with
       fresh ECC. A bypass fetch skips the write.
   * - F5
     - freed pulse, the entry becomes idle in the next cycle

Only after the data array accepts the line is the MSHR freed, so its CAM
covers the line until the data is in place. Because the engine reserves
fill-response places before the first target issues, it never competes with
P6 for the hit-response queue. A fill with one target walks in one cycle, and
the engine sustains a fill per cycle.

The places are taken in F1 rather than before the pop, because the read count
reaches the engine from the table's register a cycle after the head. The rule
keeps what taking them before the pop gave:

- The fill-response queue is never over-committed. Every read of a fill has
  its place before the fill's first target issues, and responses are pushed
  only from F3.
- No deadlock forms. A walk in F1 waits only for the fill-response queue,
  which the response unit drains to the mesh without waiting on the R FIFO
  or on any fill.
- The R channel is held no longer. A beat that waits for places now waits in
  F1 rather than at the head of the R FIFO, so its FIFO entry is free earlier.

The fill engine proof covers the first two (credits conserved, and the head
beat popped within 16 cycles in which every output is taken). R beats wait in a 4-entry FIFO in the AXI master
while the engine stalls, and RREADY falls when it is full. The FIFO keeps the
MSHR index of each beat in a copy of its own with the same pushes and pops.
The head's index then leaves a small multiplexer rather than the one that
selects the 512-bit line, because it runs on into the claim, the table's head
register and the first target read of F0.

A read miss with no eligible way, or one the predictor bypasses, gets a bypass
MSHR. It fetches and answers its read targets without installing the line.
Reads may join it and writes retry until it is freed.

Full-line writes and stashes that miss and allocate need no fetch. They
install the tag in P3 and write their data in P7.

The MSHR file is split into four modules so that each can be laid out as a
part, and ``sfl_mshr`` contains only their instances and the wires between
them:

- ``sfl_mshr_table`` holds the entries, the CAMs and the join check. It also
  gives the target place of the P3 command, which is the entry's target count,
  or zero for an allocation. It claims the head R beat's entry and registers
  that entry's walk fields, so the fill engine receives one entry rather than
  all 64.
- ``sfl_mshr_targets`` holds the target RAM, its registered write and the F2
  register at its read output. The macro's clock-to-output therefore ends
  inside the part, and the walk reads each target a cycle before it issues
  to keep the F2 timing. The write-data buffer read leaves for ingress from a
  flop of this part, which loads the fill engine's next room bit with the write
  flag of the target that F2 will hold, and takes its index from the F2
  register. The engine keeps its own room flop, set from the next state of F2
  to F4, for its grant logic. The MSHR checker asserts in every cycle that the
  room flop equals the room taken from the present F2 to F4 state and that the
  read equals the room with the F2 target's write flag, and the fill engine
  proof shows the same.
- ``sfl_mshr_read_queue`` holds the AR request queue.
- ``sfl_fill_engine`` holds F0 to F5.

Write-backs and the write tracker
---------------------------------

A dirty victim is evicted only when its write-back entry and a tracker entry
are reserved in the same P3. That closes the deadlock in which fills wait for
write-back space held by lines that wait for fills. The victim is read in P4
and corrected in P5. The data array's read part registers it at the end of P5
and sends it from that register as ``data_wbb_data_p6``, and the write-back
buffer writes it into the entry's RAM word in P6 straight from its input. The
data RAM macros lie at the die edges, too far from the port for a P5 input,
and the path from the data macros through the decoder ends inside the read
part. The entry joins the send
queue in the same cycle as the RAM write, so a W beat never reads the RAM
ahead of its data, and the write request is valid at the earliest three
cycles after P5. Entries are sent in the order their data arrived, and an
entry is freed when its W beat is accepted. The tracker entry holds the line
address until B, so write-back entries are not held for the memory round
trip. A write-through takes the same pair of entries and carries the write's
byte enables as its strobe.

Requests for a line in the tracker retry until its B. This also keeps two
writes of one line off AXI together. While maintenance has work, 8 tracker
entries and 4 write-back entries are kept for it.

The P3 decision takes a write-back entry and a tracker entry only while both
free counts exceed a floor. The floor is 0, or 1 while the class is held for
another entry (see Ordering and retry), and a mesh request adds the
maintenance keep while maintenance has work. The write-back buffer registers
one flag per floor beside its counts:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Flag
     - Set while both counts exceed
   * - ``any``
     - 0
   * - ``reserve``
     - 1
   * - ``keep``
     - 4 write-back and 8 tracker entries
   * - ``keep_reserve``
     - 5 write-back and 9 tracker entries

The flags are computed from the next counts, which include the reservation
and the releases of the same cycle. Both candidates are built ahead of the
reservation strobe, which selects last. P3 then selects a flag by its floor
and compares no count, which keeps the count compares off the path from the
buffer to the partition update. The any-free wake-up level is the ``any``
flag.

The AXI master hands each read and each write a free ID from its own pool and
keeps the MSHR or tracker index and the line address in an ID table. Each
channel's pool, its in-flight lookup and its ID table form one
``sfl_axi_id_table``. An ID returns to its pool only at the R or B handshake,
so every return is matched by ID alone. A beat whose ID is not in flight is
dropped and recorded.

The master is split into a read side and a write side, and
``sfl_axi_master`` itself contains only their two instances, so each side can
be laid out as a part. ``sfl_axi_reader`` (``u_reader``) holds the read ID
table (``u_read_ids``), the AR register, the R stage, the R beat FIFO with the
R index queue beside it, and the read error event. ``sfl_axi_writer``
(``u_writer``) holds the write ID table (``u_write_ids``), the write slot that
drives AW and W, the B stage, and the write error event. No signal passes
between the two sides. Each keeps its own ready-enable flop, and RREADY and
BREADY both come up one cycle after reset ends. AW and W of one write-back are
driven from the same held request, and its ID is kept until both handshakes
are done.

Replacement
-----------

Every line keeps both SRRIP and learned state, so switching policy is
immediate. The victim selector works in two halves across P2 and P3.

The learned policy takes its mechanism from Mockingjay as described in "Cache
Replacement Policies for Modern Multicore Systems: From LRU to Mockingjay",
section VI-D: hit and miss signatures, sampled sets with coarse timestamps,
temporal-difference training, a signed estimated time remaining that keeps
counting below zero, and bypass of a line predicted worse than every resident.
SRRIP follows section IV-C of the same survey, and the per-partition set
dueling follows the thread-aware dueling of section IV-B. Partitioning decides
whose line may go and the policy decides which, the layering of section
III-B.

- Classes. Invalid eligible ways first, lowest way. Then preferred lines,
  those outside their owner's current mask or owned by a partition over its
  maximum. Then the rest. Ranking applies within a class.
- Ranking. P2 builds a pairwise rank matrix over the 16 ways and folds the
  classes into it, which gives one order over all 16 ways: class, then rank,
  then the lower way, with ineligible ways last. P2 then picks the eligible
  way that comes ahead of every other, a 16-input AND per way, and registers
  the one-hot pick, the found, valid-victim and bypass flags and the SRRIP
  aging of every way, so the tag pipeline's commit starts from a flop. The
  pick is still on the one-cycle path from the P3 decision back into P2's
  quota flags, but in P2 it overlaps the class and order logic.
- SRRIP ranks by largest RRPV and inserts at 2. A hit sets 0. When SRRIP picks
  a valid victim, the other valid lines age by three minus the victim's RRPV
  in the same write.
- Learned ranks by largest absolute ETR, negative before positive on a tie,
  then lowest way. ETR is the predicted distance shifted right by 3 and
  clamped at +7 on a fill (miss entry) and on a hit (hit entry). Every eighth
  access to a set decrements every valid ETR in it, saturating at -8.
- Bypass takes a read miss whose miss entry is 96 or more, unless an eligible
  way is invalid or an eligible line is overdue at -8, so a set of overdue
  lines still refills. P2 turns the entry into a value of 8 or 0 and
  compares it against the absolute ETR of every eligible line.
- A signature whose samples mix short and long reuse trains to somewhere in
  between. Below 96 its lines are installed at their predicted ETR and age
  out like any other line, because a bypass would also keep out the lines
  that do come back.

The predictor is indexed by partition group, the hit bit and 8 bits folded
from the signature with the prefetch flag. A row holds the hit and miss entry
of one signature, so the lookup starts in P1 before the hit is known. Lookups
and training both need a read every cycle, so the table is held twice and
both copies are written together. One copy serves lookups and one serves
training reads. Training runs in three stages (T0 read, T1 step, T2 write),
and T1 forwards the two updates written after its read was issued. Every
entry has its own check bits, and an error in either copy sets the
slice-wide SRRIP force.

During the reset sweep, and for the group being flushed, lookups return the
reset value, and so does an entry with an uncorrectable error. The sweep
writes one row per cycle, and a training write in T2 takes the write port
first. Training is not accepted while a sweep runs. A training update is
dropped if a flush of its group ran between its read and its write.

The sampler holds 64 sets picked by the rotation key, each with an 8-bit
timestamp and 32 entries, one RAM row per set. An access from P3 is
registered at the sampler's input, because it leaves the tag pipeline late in
the cycle. Accesses to sampled sets then wait in a 4-entry queue and go
through three stages (S0 read, S1 evaluate, S2 oldest entry and update).
Entries carry distinct times, because one entry is written per access, so at
most one expires per access. An access makes at most
two training updates. An expiring entry frees a place, so no oldest entry is
replaced in that access. The pair waits in a 4-entry queue in front of the
training port, and when the queue is full the newest pair is dropped. With one
request in flight no update is ever dropped. Rotation clears every entry in
one cycle, because a row not written since the last rotation reads as empty
and is written whole on its first update.

The row RAM has no check bits, so an upset can give two valid entries one time
or one partial tag. S1 therefore takes the lowest expiring and the lowest
matching entry (``x & -x`` on each vector), and each training update carries
the index and age of one entry. The other expiring entry stays and ages past
127, and an upset time can give a match of age 0 or an age above 127, which
trains with the age mod 128. None of this reaches a response or a register.

Dueling selectors are per partition, with 32 leader sets of each policy per
partition chosen by the function in Sweetfern-LLC slice interface,
Policy of a request. A primary miss of any partition counts toward every
partition the set leads for. P2 evaluates the leader function for all 16
partitions and P3 carries the two 16-bit vectors to the partition
controller. Counting only the partition's own misses lets a streaming
partition pick SRRIP, because its own misses are the same under both
policies, while its inserts push out the working sets of the others. The
selectors stand still while ``STATUS.SRRIP_FORCE`` is set or a policy is
forced.

Partitions
----------

The partition controller holds the occupancy, miss and dueling counters and
reads the masks and quotas from the active configuration. Occupancy changes
only in P3, where one operation moves at most one line from the victim's owner
to the new owner, or removes one. The P2 eligibility logic takes the quota
flags with that change forwarded, selecting the registered compare of each
partition by the step the update gives it. The update's partitions are formed
ahead of the resource checks, so a receiver reads each partition only with its
valid bit. The valid bits do not wait for the rest of the decision. A miss is
the install condition gated by the MSHR and write-back checks alone, the
increment is a miss with an allocating victim, and the decrement is that
increment with a counted victim or an invalidating maintenance operation.
Every term except the victim's way is gathered into one enable per case (an
install, a miss without an install and a maintenance drop), so the way reaches
the valid bits through its counted and dirty selects and one or two gates.

Eligibility follows the interface rules exactly. The two that need care are
that minimum-quota protection holds only inside the owner's current mask, and
that a partition at its maximum may replace only its own lines. Without the
first a shrunken mask could never be reclaimed, and without the second a
partition at its maximum grows past it through invalid ways.

Maintenance
-----------

The engine presents one operation at a time to the issue slot and keeps the
operations in flight in an 8-entry queue, whose head is answered at P3.
Retried operations wait for their event, and one with no event the engine can
see goes again after a fixed delay. Walk and scrub operations alternate when
both wait. Cache commands run one at a time and a second one is refused,
which rules out an enable in the middle of the same way's disable. Predictor
flush and sampler rotation run beside them with their own busy bit.

- Walks step through sets in the inner loop, so consecutive operations never
  meet in one set. Set and way or address commands issue one operation. Each
  operation is a normal P3 decision, so it retries on a reserved way like a
  request.
- The retry bit of the P3 outcome arrives late in the cycle, so a retried
  operation spends one cycle in a capture register with its wait event before
  it joins the waiting retries. A B response in that cycle readies it as it is
  stored. The held counts drop on every outcome and take the operation back
  from the capture register, so neither the counts nor the walk's end wait on
  the retry bit. A retried operation goes again one cycle later than it would
  with the bit used at once, and the walk ends in the same cycle.
- The grant from ingress (``ingress_maint_op_taken``) settles late in its
  cycle, behind the pipeline stall. The engine registers it and acts on it
  one cycle later. The presented operation sits in a two-entry skid. In the
  cycle after a grant the head still holds the granted operation, which
  enters the in-flight queue then, and the entry behind it is presented
  instead. The slot can still take a maintenance operation in every cycle,
  as the sweep after reset does, and a taken operation is never presented
  again.
- The entry behind the head is filled while the head waits. A retry that
  becomes ready in that time goes after the operation already there.
- A clean's end waits for every tracker entry live at the end of its walk,
  traffic's included, to get its B.
- ``MAINT_STATUS.WB_ERROR`` is set when any tracker entry is freed by an error
  response while a clean (including a way disable) runs, and cleared when a
  cache command is accepted.
- Way disable marks the way as being disabled at the command write, so P2
  stops choosing it. The walk writes back and invalidates the way set by set,
  revisits sets whose way was reserved, and sets the disabled bit after the
  last B of its own write-backs. From then on the way is masked out of tag
  checks, hits and victims.
- The predictor flush rewrites the 256 rows (512 entries) of one group
  through both copies, one row per cycle.
- The scrubber issues one operation per interval. It checks the whole tag set
  and the data line of its current way only, stepping through sets first, and
  skips invalid, reserved and disabled ways. An interval that ends while the
  previous scrub still waits is merged into it.
- After reset the sweep writes one set per cycle, every tag and
  replacement-state word, while the predictor and sampler run their own
  sweeps beside it. Only when all three are done does ingress return its
  credits.

Errors and poison
-----------------

Tag errors are found in P1 on every lookup of an enabled way and acted on in
P3. Corrected words are used and rewritten with the P3 write. An
uncorrectable word makes the way invalid for hit and victim search. Only the
lowest uncorrectable way of an operation is rewritten invalid, and if its raw
valid bit was set the counter named by its raw partition field is
decremented, saturating at zero. Other uncorrectable ways count as invalid and
are handled by later accesses. P2 picks the way to repair and the fields of the
record, so P3 only gates them. A miss may still take one of them as its victim
first, and the install then decrements the counter named by that way's raw
fields. P2 marks these ways with the valid lines (``way_counted``), so P3 takes
the decrement through the same one-hot victim select as for a valid line.

An operation reports one tag error event. An uncorrectable way takes
precedence, and otherwise the event carries the number
of corrected ways, capped at 8.

Data errors are found in P5. Single-bit errors are corrected. A double-bit
error poisons the granule, and the granule is rewritten with a poison
encoding so that it stays poisoned. A corrected or poisoned line is written
back in place only when P4 read it and it stays, that is for a scrub or a read
hit. A write hit writes the corrected line with its merge, and a line read for
a write-back is not rewritten. One data error event is made per line, an
uncorrectable granule taking precedence, with the granule mask as detail.
Poison travels as one bit per granule on the write-data buffer, the response
queues, the write-back entries, WUSER and RUSER.

On an AXI read error the fill engine answers read targets with error status,
starts the merge from a line with every granule poisoned and merges the write
targets into it, so a granule a write covers in full is clean. With no write
target the line is installed poisoned and clean. AXI write errors free their
tracker entry and are recorded.

Error events come from eight sources. When several recorded errors come in one
cycle, the record takes the one from the lowest source and sets its overflow
flag. Correctable counts of one cycle add.

The error record registers all eight events before it decodes them, because
several sources drive theirs late in the cycle (the tag pipeline's comes from
the P3 decision). ``ERR_STATUS``, the record, the counters and ``slice_irq``
therefore change two cycles after a source drives its event. A register write
that clears one of them takes effect before the registered events of its cycle
are applied, so no event is lost to a clear.

RAMs
----

Every array sits behind ``sfl_ram_1p`` or ``sfl_ram_1r1w``. The simulation
models start from random contents, so nothing depends on power-up values. With
``SFL_ASAP7_MACROS`` defined, as in the synthesis flow, a wrapper whose array
holds more than 4,096 bits is tiled onto ASAP7 macros. ``sfl_ram_1p`` uses
columns of ``fakeram7_256x256`` (single port, no write mask), and a remainder
of at most 64 bits goes on one ``fakeram_256x64`` rather than another wide
column. The 576-bit data word therefore fills two wide tiles and one narrow
tile with no unused bit. ``sfl_ram_1r1w`` uses ``fakeregfile_128x64`` (one
read, one write, with a write mask). Smaller arrays and every FIFO stay as
flops.

.. list-table::
   :header-rows: 1
   :widths: 22 26 16 18 18

   * - Array
     - Rows x bits
     - Wrapper
     - Tiles at S = 11
     - Tiles at S = 8
   * - tag
     - 2^S x 16 ways of a tag word (tag, valid, dirty, partition, prefetched,
       reused) and 7 check bits, written per way. 736 bits at S = 11, 784 at
       S = 8.
     - 1R1W
     - 192 regfile
     - 26 regfile
   * - replacement state
     - 2^S x 99, 16 ETR and RRPV fields and a 3-bit access count
     - 1R1W
     - 32 regfile
     - 4 regfile
   * - data
     - 16 way banks of 2^S x 576, eight granules with 8 check bits each
     - 1P
     - 256 wide and 128 narrow fakeram (16 and 8 per bank)
     - 32 wide and 16 narrow fakeram (2 and 1 per bank)
   * - predictor
     - two copies of 1,024 x 24, a hit and a miss entry of 7 bits and 5 check
       bits
     - 1R1W
     - 16 regfile
     - 16 regfile
   * - sampler
     - 64 x 1,032, a timestamp and 32 entries of 32 bits
     - 1R1W
     - 17 regfile
     - 17 regfile
   * - write-data buffer
     - 32 x 584, line, byte enables and poison
     - 1R1W
     - 10 regfile
     - 10 regfile
   * - write-back buffer
     - 32 x 584, line, strobe and poison
     - 1R1W
     - 10 regfile
     - 10 regfile
   * - hit-response queue
     - 16 x 534, line, poison and response header
     - 1R1W
     - 9 regfile
     - 9 regfile
   * - fill-response queue
     - 8 x 534
     - 1R1W
     - 9 regfile
     - 9 regfile
   * - MSHR targets
     - 512 x 18, 8 places per MSHR of ID, write flag and buffer index
     - 1R1W
     - 4 regfile
     - 4 regfile
   * - AXI read and write ID tables
     - 64 x 48 each
     - 1R1W
     - flops
     - flops

The 16 way banks are laid out in four groups of four ways
(``sfl_data_way_group``, the instance array ``g_group``). Each way bank is one
``sfl_data_way`` in its group, the instance array ``g_way``, so way ``w`` is
``g_group[w / 4].g_way[w % 4]``. A way contains its sub-bank RAMs with their
address and write-data selects and the P5 sub-bank read select. A group
selects one of its four words in P5, and the read part selects one of the four
group words. ``sfl_data_array`` holds only instances and the wires between
them, so every part of it can be laid out on its own:

- ``sfl_data_access`` holds the P4 register, the set and way of the P7 write,
  the bank conflict check with the held write and its word, the fill port with
  its encoder, the stall request and the bank-select decode for every way and
  sub-bank. It sends the P4 read (valid, set and way) to the groups.
- ``sfl_data_way_group`` holds four ways, its own P5 selects and the select
  among its four words.
- ``sfl_data_read`` holds the P5 register, the group select, the decoder, the
  byte merge, the error output, the P6 hit-response and write-back registers
  and the P6 registers of the line to write.
- ``sfl_data_write`` encodes the P6 line into the P7 word, which goes to the
  ways and to the held-write register.

We group the ways because a boundary that carried all 16 words of 576 bits to
the read part gave that part more pins than its die edge holds. With the first
level of the read select inside the groups, the read part takes four words.

The P5 selects are decoded to one-hot in P4 and registered in the part that
uses them. Each group loads its own way and sub-bank selects and a P5 valid bit
from the P4 read, with the enable of the read part's P5 stage, as the
write-back buffer loads its own P1 lookup. The read part registers the group
select beside its P5 stage. The way and group selects have one copy per 72-bit
slice of the word and the sub-bank select one copy per way, and a keep
attribute on each register block stops synthesis from merging the copies, so
no select bit fans out across a whole multiplexer. The data array checker
compares every group's copies with the read part's P5 stage in every cycle.

A P5 read therefore starts at macro outputs and flops of its group and crosses
one part boundary, as one word per group. The P7 write is registered twice
from P6, its set and way in the access part and its word in the write part,
so the bank compares and the fill port's ready start at flops of the access
part. The stall request is one flop, loaded with the next held write or
starvation stall. Towards the ways, the bank selects are decoded in the cycle
from the stall, the P7 and held writes and the fill port, and the fill address
and word come from the fill port's inputs. Every other signal between the
parts leaves a register.

The read part registers the hit response and the write-back data at the end of
P5, and the data array sends them from those registers as ``data_rsp_push_p6``
and ``data_wbb_data_p6``. The path from the macros through both read selects
and the decoder therefore ends inside the read part. Each register follows the
P6 line registers: its valid is reset and loads while its output is valid in P5
or P6, and its data loads only with a valid output. The write-back buffer
keeps no input register of its own and writes its RAM in P6 from this one. The
response unit keeps its own input register ahead of the queue RAM write, so a
hit response reaches the mesh port one cycle later than a P5 push did. The
hit-response slot is held from P0 to the pop either way, so the extra stage
cannot overfill the queue.

At S = 11 the data macros take 804,895 um2 by their LEF outlines (33.25 by
84.0 um for the wide tile, 16.72 by 42.0 um for the narrow one), worked out
by hand from the LEF sizes rather than measured. Three wide tiles per row,
which leave a quarter of the bits unused, would take 1,072,512 um2 by the
same sum. ``make synth`` reports the macro areas of the Liberty files
(Physical design, Full-size synthesis).

The queues held in flops are the R FIFO (4 x 521, with its MSHR index in a
copy of its own, 4 x 6), the AR request queue
(64 x 48), the pending write queue that pairs write-data flits with requests
(32 x 60), the write-back send queue (32 x 11), the maintenance in-flight queue
(8 x 63 at S = 11) and the sampler access and training queues (4 x 34 at
S = 11 and 4 x 38).
