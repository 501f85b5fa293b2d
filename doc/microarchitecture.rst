Microarchitecture
=================

The slice is built around one tag pipeline with a single issue slot per cycle.
Every operation that reads or changes tag state goes through that slot, and
every such change happens in one stage, P3. Data always moves as whole 64-byte
lines, one line per cycle on each data path. Sizes are parameters, so the
256-set place-and-route build is the same RTL with ``SFL_SET_BITS`` set to 8.
Port behaviour is specified in doc: Sweetfern-LLC slice interface. These notes
describe how the slice gets there.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - Unit
     - Module
     - Job
   * - Ingress arbiter
     - ``sfl_ingress``
     - request and write-data credits, the 32-entry request table, the
       write-data buffer, same-line order, retry wake-up, the pick stage
   * - Tag pipeline
     - ``sfl_tag_pipe``
     - tag and replacement-state RAMs, tag SECDED, hit and resource decisions,
       the set interlock
   * - Data array
     - ``sfl_data_array``
     - 16 way banks, SECDED per granule, partial-write merge, poison
   * - MSHR file
     - ``sfl_mshr``
     - 64 fetches with up to 8 targets each, the fill engine
   * - Write-back buffer
     - ``sfl_wbb``
     - 32 write-back entries holding data until the W handshake, and the
       64-entry write tracker holding address and ID until B
   * - AXI4 master
     - ``sfl_axi_master``
     - read and write ID pools, AR, AW and W issue, R and B matching, stray
       beat filter
   * - Victim selector
     - ``sfl_victim_sel``
     - eligibility classes, SRRIP and learned ranking, bypass decision
   * - Predictor
     - ``sfl_predictor``
     - two copies of the reuse-distance table, lookup and training ports,
       flush
   * - Sampler
     - ``sfl_sampler``
     - 64 sampled sets of 32 entries, expiry, match and replacement, training
       requests
   * - Partition controller
     - ``sfl_partition_ctrl``
     - active masks and quotas, occupancy and miss counters, dueling
       selectors
   * - Maintenance engine
     - ``sfl_maint``
     - initialization sweep, clean and invalidate walks, way disable and
       enable, predictor flush, sampler rotation, scrubber
   * - Stash and response unit
     - ``sfl_stash_rsp``
     - stash partition override, hit-response and fill-response queues,
       response credits
   * - Registers
     - ``sfl_regs``
     - APB4 slave, shadow and active configuration, commit, status
   * - Error records
     - ``sfl_err_rec``
     - error status, first-error record, correctable counters, interrupt

Shared pieces have their own files: the package of line-state and operation
structs, the SECDED encoder and decoder, FIFOs, arbiters, the RAM wrappers
``sfl_ram_1p`` and ``sfl_ram_1r1w``, and the reset synchronizer.

Pipeline
--------

Operations that take the issue slot are mesh requests from the request table,
maintenance and walk operations, scrub operations and initialization writes.
Fills never take it.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - I
     - the arbiter picks one operation from a registered ready vector and
       registers the grant
   * - P0
     - reads the picked request table entry, reserves a hit-response slot if
       the operation may answer from a hit, drives the tag and
       replacement-state read addresses
   * - P1
     - 16 tag words come out, syndromes and raw tag compare, MSHR line and set
       CAMs, write tracker CAM, stash override, predictor row read by group
       and folded signature
   * - P2
     - hit way with its ECC result, predictor row out, policy for this set and
       partition, eligibility mask from the forwarded occupancy, first half of
       the ranking
   * - P3
     - victim and bypass final, MSHR, write-back and tracker check and
       reservation, tag and replacement-state writes, counters, outcome back to
       ingress, write completion, hit-response slot released unless the
       operation hit
   * - P4
     - data array read of the hit line, the dirty victim or the line to clean
   * - P5
     - SECDED decode and correction, byte merge of write data, read data into
       the hit-response queue, victim data into its write-back entry
   * - P6
     - SECDED encode of the line to be written
   * - P7
     - data array write for merged writes, full-line write misses and scrub
       corrections

P3 is the single point of decision. An operation either commits everything it
changes there or retries with nothing changed, and later stages only move
data. Configuration is read only in P1 to P3, so an operation sees one
configuration epoch.

We measured no numbers yet. The plan puts an idle read hit at about 11 cycles
from acceptance to the first data beat, against a limit of 14.

Stalls and bypasses
-------------------

The pipeline has exactly these, and the Murphi pipeline model has the same
set.

- Set interlock. Two operations to one set are never between I and P3 at
  once. There is no tag or replacement-state forwarding, and none is needed:
  the younger operation reads tags after the older one wrote them, and reaches
  P4 after the older one's P7 write.
- Bank conflict. A P4 read and an older P7 write to the same way bank in one
  cycle hold P4 and everything behind it for one cycle.
- Fill port bound. Fills write a bank and read the write-data buffer only in
  cycles the pipeline leaves free. A fill that has waited 16 cycles for either
  stalls the pipeline for one cycle and takes it. Without the bound, a stream
  of write hits would keep fills with write targets out for good.
- Commit drain. A commit stops issue until P1 to P3 are empty, then swaps
  shadow into active configuration in one cycle, for at most 4 bubbles.
- Occupancy forwarding. The quota checks in P2 add the change the P3 operation
  commits in the same cycle, so two back-to-back misses in different sets
  cannot both take the last line above a minimum.

Ordering and retry
------------------

The request table holds every accepted request until its P3 outcome. Entries
for one line leave in acceptance order, because an entry becomes ready only
when no older entry for its line is left in the table. A write also waits for
its write-data flit. Across lines the arbiter takes the oldest ready entry.
The ready vector comes from a same-set matrix built at acceptance, so the pick
stage needs no set compare.

A retried entry keeps its age and sleeps until a named event: a given MSHR
freed, a given tracker entry freed by its B, any MSHR free, any write-back or
tracker entry free, or a hit-response slot. The wait is registered against the
resource state in the same cycle the decision is made, so an event that fires
between P1 and P3 still wakes the entry. A sleeping entry still blocks younger
entries for its line.

Retry causes:

- the line's MSHR no longer takes targets, its target list is full, or it is
  a bypass and the request writes
- the line is in the write tracker, a write that has no B yet
- a miss finds no free MSHR
- a dirty victim or a write-through finds no free write-back or tracker entry
- a maintenance operation meets a way reserved by an MSHR

Starvation rule. When the oldest entry of the table retries for lack of an
MSHR, a write-back entry or a tracker entry, the next entry of that class that
frees is held for it. Younger operations see one entry fewer of that class
until the oldest entry commits. Without the hold, younger misses that issue
ahead of it can take every freed entry indefinitely.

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
   * - free
     - no line
   * - pending
     - fetch issued or waiting for AR, takes new targets
   * - draining
     - claimed by the fill engine, targets being walked
   * - writing
     - merged line on its way into the data array

Claim rule. The fill engine moves an MSHR from pending to draining one cycle
before it reads the target count, and P3 treats an MSHR claimed in that cycle
as closed. P3 joins a request to an MSHR only if, in P3, the entry is still
pending, still holds the same line (it may have been freed and reallocated
since P1), is not being claimed and has a free target place. Otherwise the
request retries.

Each MSHR keeps up to 8 targets in arrival order, the first being the request
that missed. Writes are completed when they join. On the R beat the engine
walks the targets. A read gets the line as merged so far, and a write merges
its bytes from the write-data buffer. Before it pops the R FIFO the engine
takes a slot in the fill-response queue for each read target, so it never
competes with P5 for the hit-response queue. The line then goes to the data
array with fresh ECC, and only after that write is the MSHR freed, so its CAM
covers the line until the data is in place. A fill with one read target takes
one cycle, so the engine sustains a fill per cycle. R beats wait in a small
FIFO while the engine stalls, and RREADY falls when it is full.

A read miss with no eligible way, or one the predictor bypasses, gets a bypass
MSHR. It fetches and answers its read targets without installing the line.
Reads may join it and writes retry until it is freed.

Full-line writes and stashes that miss and allocate need no fetch. They
install the tag in P3 and write their data in P7.

Write-backs and the write tracker
---------------------------------

A dirty victim is evicted only when its write-back entry and a tracker entry
are reserved in the same P3. That closes the deadlock in which fills wait for
write-back space held by lines that wait for fills. The victim is read in P4,
corrected in P5 and placed in the entry. The entry is freed when the W beat is
accepted. The tracker entry holds the line address and AXI ID until B, so
write-back entries are not held for the memory round trip. A write-through
takes the same pair of entries and carries the write's byte enables as its
strobe.

Requests for a line in the tracker retry until its B. This also keeps two
writes of one line off AXI together. While maintenance has work, 8 tracker
entries and 4 write-back entries are kept for it.

The AXI master hands each read and each write a free ID from its own pool. An
ID returns to its pool only at the R or B handshake, so every return is
matched by ID alone. A beat whose ID is not in flight is dropped and
recorded.

Replacement
-----------

Every line keeps both SRRIP and learned state, so switching policy is
immediate. The victim selector works in two halves across P2 and P3.

- Classes. Invalid eligible ways first, lowest way. Then preferred lines,
  those outside their owner's current mask or owned by a partition over its
  maximum. Then the rest. Ranking applies within a class.
- SRRIP ranks by largest RRPV and inserts at 2. A hit sets 0. When SRRIP picks
  a valid victim, the other valid lines age by three minus the victim's RRPV
  in the same write.
- Learned ranks by largest absolute ETR, negative before positive on a tie,
  then lowest way. ETR is the predicted distance shifted right by 3 and
  clamped at +7 on a fill (miss entry) and on a hit (hit entry). Every eighth
  access to a set decrements every valid ETR in it, saturating at -8.
- Bypass compares the read miss's predicted value, shifted and clamped at 8,
  against the absolute ETR of every eligible line, and never fires while an
  eligible way is invalid. A set of lines overdue at -8 therefore refills.

The predictor is indexed by partition group, the hit bit and 8 bits folded
from the signature with the prefetch flag. A row holds the hit and miss entry
of one signature, so the lookup starts in P1 before the hit is known. Lookups
and training both need a read every cycle, so the table is held twice and
both copies are written together. One copy serves lookups and one serves
training reads. Every entry has its own check bits, and an error in either
copy sets the slice-wide SRRIP force.

The sampler holds 64 sets picked by the rotation key, each with an 8-bit
timestamp and 32 entries. Entries carry distinct times, because one entry is
written per access, so at most one expires per access. Training goes through
a small queue in front of the training port and is a temporal-difference
step of the difference shifted right by 4, at least 1. Updates are dropped
when the queue is full, and a training update is dropped if a flush of its
group ran between its read and its write.

Dueling selectors are per partition, with 32 leader sets of each policy per
partition chosen by a fixed function of the set index and the partition.

Partitions
----------

The partition controller holds the active masks and quotas and the occupancy,
miss and dueling counters. Occupancy changes only in P3, where one operation
moves at most one line from the victim's owner to the new owner, or removes
one. The P2 eligibility logic takes the counters with that change forwarded.

Eligibility follows the interface rules exactly. The two that need care are
that minimum-quota protection holds only inside the owner's current mask, and
that a partition at its maximum may replace only its own lines. Without the
first a shrunken mask could never be reclaimed, and without the second a
partition at its maximum grows past it through invalid ways.

Maintenance
-----------

The engine issues operations through the slot and gets at least every other
slot while it has work. Cache commands run one at a time and a second one is
refused, which rules out an enable in the middle of the same way's disable.
Predictor flush and sampler rotation run beside them with their own busy bit.

- Walks step through sets, and for set and way or address commands through
  one operation. Each operation is a normal P3 decision, so it retries on a
  reserved way like a request.
- A clean's end waits for every tracker entry live at the end of its walk,
  traffic's included, to get its B.
- Way disable marks the way as being disabled at the command write, so P2
  stops choosing it. The walk writes back and invalidates the way set by set,
  revisits sets whose way was reserved, and sets the disabled bit after the
  last B of its own write-backs. From then on the way is masked out of tag
  checks, hits and victims.
- The predictor flush rewrites the 512 entries of one group through both
  copies and raises a flag that drops training updates in flight for that
  group.
- The scrubber issues one operation per interval. It checks all tag words of a
  set and one data line, stepping through sets first, and skips invalid,
  reserved and disabled ways.
- After reset the sweep writes every tag and replacement-state word and every
  predictor entry, and only then does ingress return its credits.

Errors and poison
-----------------

Tag errors are found in P1 and P2 on every lookup of an enabled way.
Corrected words are used and rewritten with the P3 write. An uncorrectable
word makes the way invalid for hit and victim search and is rewritten invalid,
and if its raw valid bit was set the counter named by its raw partition field
is decremented, saturating at zero.

Data errors are found in P5. Single-bit errors are corrected and the line is
rewritten through P6 and P7. A double-bit error poisons the granule, and the
granule is rewritten with a poison encoding so that it stays poisoned. Poison
travels as one bit per granule on the write-data buffer, the response queues,
the write-back entries, WUSER and RUSER.

On an AXI read error the fill engine answers read targets with error status,
starts the merge from a line with every granule poisoned and merges the write
targets into it, so a granule a write covers in full is clean. AXI write
errors free their tracker entry and are recorded.

RAMs
----

Every array sits behind ``sfl_ram_1p`` or ``sfl_ram_1r1w``. The simulation
models start from random contents, so nothing depends on power-up values. For
synthesis the wrappers map arrays larger than 4,096 bits onto the ASAP7
macros: ``fakeram7_*`` (single port, no write mask) and ``fakeregfile_*``
(one read, one write, with a write mask). Smaller arrays stay as flops.

.. list-table::
   :header-rows: 1
   :widths: 30 44 26

   * - Array
     - Organization at 2,048 sets
     - Wrapper and macro
   * - tag
     - 2,048 rows of 16 ways, each tag, valid, dirty, partition, prefetched,
       reused and 7 check bits, written per way
     - 1R1W with mask, ``fakeregfile_*``
   * - replacement state
     - 2,048 rows of 16 ETR and RRPV fields and a 3-bit access count
     - 1R1W, ``fakeregfile_*``
   * - data
     - 16 way banks of 2,048 lines of 576 bits
     - single port, ``fakeram7_*``
   * - predictor
     - two copies of 1,024 rows, each a hit and a miss entry of 7 bits and
       5 check bits
     - 1R1W each, ``fakeregfile_*``
   * - sampler
     - 64 sets of 32 entries and a timestamp
     - 1R1W, ``fakeregfile_*``
   * - write-data buffer, write-back buffer
     - 32 lines each with byte enables or poison
     - 1R1W, ``fakeregfile_*``
   * - hit-response and fill-response queues
     - 16 and 8 lines with poison
     - 1R1W, ``fakeregfile_*``
