Protocol model
==============

The ordering and retry rules of the slice are model-checked in Murphi with
rumur. We keep two models in ``dv/murphi``. Both are built at the smallest
size at which requests still collide.

* ``msg.m`` is a message model. Every mesh flit, table update, AXI beat and
  fill step is one atomic step, in any order. The P1 lookup and the P3 commit
  are separate steps, so any number of steps can fall between them. A message
  that its receiver does not expect (a second response to one transaction, an
  R beat for an MSHR that is not pending, a B for a tracker entry that is not
  waiting, write data with no write waiting for it) is an error. A retried
  entry here simply waits until its resource state allows it to issue, so
  this model checks what is decided and the cycle model checks when.
* ``pipe.m`` is a cycle model. One rule is one clock. It contains pick, P0, P1,
  P2 and P3, the outcome register between P3 and the request table, the
  request table with its set interlock, the MSHR address and set CAMs and the
  tracker CAM read at P1, the P3 recheck, the fill engine with its
  claim and walk registers, the write tracker and write-back buffer, the
  reservation rule for dirty victims, the retry wake-up and the starvation
  rule. It has no stall or bypass beyond the set interlock.

The models share one abstraction of data. A line holds one small value. Every
write stores the value after the latest one accepted for its line, so a lost
or stale write always shows. A separate poison value stands for a line filled
after an AXI read error. A ghost array ``latest`` holds the value of the last
write in commit order for each line, and expected read data is taken from it
when the read commits.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - item
     - ``msg.m``
     - ``pipe.m``
   * - sets, ways per set
     - 2, 1
     - 2, 1
   * - lines
     - 3 (two in set 0, one in set 1)
     - 3 (two in set 0, one in set 1, which is only read)
   * - request table entries
     - 2
     - 2
   * - mesh transaction IDs
     - 2
     - not modelled
   * - MSHRs, targets per MSHR
     - 2, 2
     - 2, 2
   * - write-back entries, tracker entries
     - 1, 2
     - 1, 2
   * - data values (plus poison)
     - 2
     - 2
   * - AXI responses
     - R OKAY or SLVERR in any order, B in any order
     - R OKAY in any order, B in any order
   * - environment events
     - any interleaving
     - at most one per cycle (request, R beat pushed into the R FIFO, W
       accept or B)

Two ways with two lines in one set never evict, so we use one way per set and
a third line. Set 0 then evicts, reserves its only way and falls back to bypass
reads and write-throughs, and set 1 gives an operation of another set for the
cross-set races of DR-1 (Design review, First review).

Properties
----------

Ownership

* At most one MSHR holds a line, and at most one tracker entry.
* No line has an AXI read and an AXI write in flight together.
* A reserved way holds its MSHR line, is never hit and is never chosen as
  victim. The victim check uses the true reservation state at P3, while the
  selector uses the set CAM read at P1.
* ``pipe.m`` only: no two operations of one set are between pick and the
  outcome register, and the tags an operation saw at P1 are unchanged at P3.

Data

* Every read returns the value of the last write committed before it, or an
  error status after an AXI read error.
* For a line with no MSHR the latest value is in exactly one place: the
  resident way (and memory too if the way is clean), a write-back entry on its
  way to memory, or memory. A dirty line is therefore written back exactly once
  or is still resident.
* The fill engine answers every target before it frees the MSHR.

Order

* No request commits while an older request for the same line is still in the
  table.

Progress

* ``msg.m``: rumur liveness, from every reachable state a state with no
  transaction in flight is reachable, and a state with no enabled step is an
  error.
* ``pipe.m``: rumur liveness over its state space does not finish within the
  time limit, so three invariants stand in for it. No entry waits for a
  resource it could use (no lost wake-up). When the table is not empty,
  something is in the pipe, an entry is ready, or an MSHR or tracker entry is
  busy and will free once AXI answers (no deadlock). The oldest entry retries
  at most six times before it commits (no starvation).

Decisions
---------

The interface specification leaves the following open. The models use these
choices, and the RTL must follow them.

* The request table applies a P3 outcome one cycle later, from a register.
  The entry stays in flight and keeps its set in the interlock until then. The
  ready vector is registered from the table as it stands after that cycle, so
  a retry that is ready at once, and the next request for the same line or
  set, is picked two cycles after the older P3.
* A retried entry sleeps only if its event came neither in its P3 cycle nor
  in the cycle after. The P3 cycle is judged by the resource state at its
  end. If the MSHR matched at P1 is free by then, or holds another line, the
  entry is ready at once and does not wait for the new owner. A stale tracker
  match from P1 is not rechecked at P3, and it gives a retry that is ready at
  once when the B response has already come.
* Wake-up events are: a given MSHR freed, a given tracker entry freed by its B
  response, any MSHR freed, any write-back entry or tracker entry freed, and
  the release of a starvation reservation. The last one is needed. A younger
  entry waiting for an MSHR while the only free one is kept for the oldest
  entry would otherwise sleep forever if the oldest entry then commits without
  an MSHR.
* The starvation reservation is a flag per class (MSHR, and write-back entry
  with tracker entry as one class). It is set when request table entry 0
  retries for that class and cleared when entry 0 commits. While it is set,
  younger operations see one entry fewer of the class. The RTL holds each
  class for the oldest entry that has retried for lack of it (Microarchitecture,
  Ordering and retry), so it also holds a class for a younger entry while the
  oldest entry waits for something else. The model does not cover that case.
* A write that joins an MSHR leaves its data in the write-data buffer and is
  acknowledged at P3. The same P3 sets the dirty bit in the reserved way, so
  every tag write stays in P3 and the fill engine writes only the data array.
  A write miss installs its tag dirty.
* An MSHR takes no join from the cycle after its R beat is pushed into the R
  FIFO of the AXI master. The beat reaches the head a cycle after the push at
  the earliest, and the fill engine claims the MSHR there. The engine reads the
  target count when its walk starts and answers the targets in arrival order,
  one per cycle. A read target gets the memory line merged with every earlier write
  target. The line is written to the data array in the cycle of the last
  target, and the MSHR is free from the next cycle.
* A write-through is acknowledged at P3. Order is fixed from then on, because
  later requests for the line match its tracker entry and retry until the B
  response.
* A write is not ready to issue until its write-data flit is in the buffer,
  because the pipeline has no stall at P5 for missing data.
* MSHRs and tracker entries are allocated lowest index first.
* After an AXI read error with no write target, the line is installed poisoned
  and clean. The model treats the memory line as bad from then on.

Left out
--------

* Full-line writes, stashes, unknown opcodes, byte masks and poison per
  granule. A line is one value.
* Maintenance, the scrubber, way disable, the commit drain, the tracker and
  write-back entries kept for maintenance, bank-conflict stalls, the
  write-data buffer read port, the hit-response slot retry and mesh credits
  beyond the table size.
* P4 to P7. Hit data is read and written at P3 in the model. The set interlock
  keeps a younger operation of the same set from reading data before the older
  one's P7 write, so this moves no data past an ordering point.
* The AR and AW channels. AR is sent when the MSHR is allocated, W is accepted
  at any later time and R and B come back at any later time.
* AXI write errors. The slice handles a B with SLVERR like one with OKAY,
  apart from the error record.
* Victim ranking. Any eligible way can be chosen, invalid ways first.
* The depth of the R FIFO and the fill engine's wait for fill-response places.
  ``pipe.m`` claims an MSHR in the cycle after its push. With two MSHRs and no
  fill-response stall the claim register is always free by then, and the model
  asserts this.
* In ``pipe.m``, AXI read errors (``msg.m`` has them) and writes to the line
  in set 1. With a request table of two and one environment event per cycle,
  these cuts keep the model inside the five-minute limit. A table of three
  does not finish in five minutes (more than 25 million states).

Runs
----

``make -C dv/murphi`` generates, compiles and runs both models with every fix
in, and fails if either reports an error or runs past five minutes.
``make -C dv/murphi bugs`` runs the variants with one fix removed and passes
only if each reports its counterexample. Output goes to ``build/murphi``, or
to ``murphi`` in the build folder under ``make model``. The figures below are
from one ``make model`` run, which passed in 13 minutes 36 seconds. Times are
wall-clock and vary with the load of the host. ``pipe.m`` used 259 s of its
300 s, so on a busier host it can reach the time-out, which fails the run.

.. list-table::
   :header-rows: 1

   * - run
     - result
     - states
     - rules fired
     - time
   * - ``pipe.m``, all fixes
     - no error
     - 17,384,477
     - 43,628,507
     - 259 s
   * - ``msg.m``, all fixes, with liveness
     - no error
     - 6,477,968
     - 23,647,865
     - 145 s
   * - ``pipe.m``, ``FIX_DR1`` false
     - data invariant fails after 15 cycles
     - 41,630
     - 65,347
     - 2 s
   * - ``pipe.m``, ``FIX_DR2`` false
     - target not answered after 15 cycles
     - 41,866
     - 65,634
     - 2 s
   * - ``pipe.m``, ``FIX_STARVE`` false
     - oldest entry starves after 87 cycles
     - 13,001,962
     - 31,658,938
     - 212 s
   * - ``msg.m``, ``FIX_DR1`` false
     - data invariant fails after 13 steps
     - 10,826
     - 23,486
     - under 1 s
   * - ``msg.m``, ``FIX_DR2`` false
     - target not answered after 8 steps
     - 695
     - 1,171
     - under 1 s

The DR-1 and DR-2 variants run on one thread, so their traces repeat. The
starvation variant runs on eight threads, and its trace and state count vary
from run to run.

Counterexamples
---------------

DR-1, ``pipe.m`` (15 cycles). A read of X misses and takes MSHR 0. A read of Z
(set 1) and a partial write of X are accepted, and Z is picked one cycle ahead
of the write. X's R beat is claimed while Z is at P1 and the write at P0. The
single-target fill walks in the next cycle and frees MSHR 0 at its end, while
the write is at P1 and records a match on MSHR 0. Z misses at P3 in the next
cycle and takes MSHR 0. One cycle later the write reaches P3, finds MSHR 0
pending with a free target place and joins it. The write is acknowledged, Z's
way is marked dirty, and X keeps its old value while its latest write is in
Z's target list. With the fix the write sees that MSHR 0 holds Z, retries
ready at once, and hits X on its second pass.

DR-1, ``msg.m``. The same sequence at message level, with the lookup of the
write, the fill, the response of the first read and the whole miss of Z all
between the write's lookup and its commit.

DR-2, ``pipe.m`` (15 cycles). A miss to a line takes MSHR 0. A second read
of the line reaches P3 in the cycle after the line's R beat is pushed into the
R FIFO, which is the cycle the beat claims MSHR 0. Without the fix the engine
takes a target count of one at the claim, the request joins as target 1, and
the engine answers target 0 and frees MSHR 0. A read joined this way never
gets a response, and a partial write is acknowledged and its bytes are lost.
With the fix MSHR 0 is closed from the cycle after the push, and the request
retries until MSHR 0 is freed and then hits.

The model makes the join check in P3 in one step. The RTL checks the entry in
P2 and registers the result, which a push in the P2 cycle, or while P3 holds,
clears (Microarchitecture, MSHRs and fills). That the two agree rests on the
MSHR checker's assertion that the registered result equals the whole check
made in P3, which runs in simulation and in the
``mshr_table`` proofs. ``pipe.m`` keeps the one-step check and does not model
the split.

DR-2, ``msg.m``. The engine takes the R beat and reads the count, the second
read commits as a join, and the engine frees the MSHR after one target.

Starvation, ``pipe.m`` (87 cycles in the run above). A miss of X holds MSHR
0, whose R beat never comes. A read of Z (set 1) becomes the oldest entry and retries
for lack of an MSHR. Reads of Y (set 0, whose only way is reserved) arrive
behind it, reach P3 first each time MSHR 1 is freed, and take it as bypass
reads. Z retries a seventh time and the bound fails. With the rule, MSHR 1
freed after Z's retry is kept for Z, and the read of Y behind it retries.

Directed tests
--------------

Each counterexample becomes a directed test of the slice. The expected values
come from the reference model. Cycle offsets are given relative to the RTL
pipeline and should be swept by plus and minus three cycles, because the RTL
fill latency can differ from the model.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - expected
   * - DR-1 reallocated MSHR
     - Read X misses. Then a read of Z (other set, miss) and a partial write of
       X back to back, Z first. X's R beat is timed so that X's MSHR is freed
       while the write is at P1, with that MSHR the only free one. Then read X
       and read Z.
     - The write does not join Z's MSHR. It retries, commits as a hit on X and
       gets one completion. The read of X returns the written bytes and the
       read of Z returns memory data. Z's line is written back clean or not at
       all.
   * - DR-2 join against the claim
     - Read Z misses. A second request for Z (a read, then in another run a
       partial write) is issued so that its P3 falls near Z's R beat, swept
       over the R beat cycle.
     - Whenever the second request's P3 is two or more cycles after Z's R
       handshake, it retries and is served after the fill as a hit. Before
       that, it joins and is answered by the fill. Either way every request gets exactly one
       response, a written byte is never lost, and the MSHR is freed only after
       its last target.
   * - Starvation of the oldest miss
     - Write X misses and its R beat is held back. Read Y (same set, way
       reserved) takes the other MSHR as a bypass. Read Z (other set) misses
       and retries for an MSHR. Reads of Y follow back to back. Then Y's R beat
       is released.
     - The MSHR freed after Z's retry goes to Z. The read of Y behind Z
       retries and is served later. Z is answered before X's R beat is
       released.
