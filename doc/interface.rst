Sweetfern-LLC slice interface
=============================

``sfl_slice`` is one slice of the memory-side system cache. It holds 2 MiB in
2,048 sets of 16 ways with 64-byte lines, serves a credit-based mesh port with
request, write-data and response channels, fetches and writes back lines
through a 512-bit AXI4 master, and is configured over APB4. It runs on one
clock and one reset. This document gives everything that can be seen at those
ports and registers. A reference model and the top-level tests are written
from it, without the RTL.

We write LA for a line address (physical address bits 47 to 6) and S for the
number of set-index bits.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Notes
   * - ``SFL_SET_BITS`` (S)
     - 11
     - 2,048 sets. The place-and-route build defines it as 8 (256 sets).
   * - Ways
     - 16
     -
   * - Line size
     - 64 bytes
     - eight 64-bit granules, granule g holds bytes 8g to 8g+7
   * - ``AxiIdBits``
     - 6
     - AXI ID width for reads and writes
   * - Request credits
     - 32
     -
   * - Write-data credits
     - 32
     -
   * - MSHRs
     - 64
     - outstanding line fetches
   * - Targets per MSHR
     - 8
     - requests merged into one fetch
   * - Write tracker entries
     - 64
     - outstanding AXI writes

The set index is ``LA[S-1:0] XOR LA[2S-1:S]`` and the tag is ``LA[41:S]``
(31 bits at S = 11). The line address is rebuilt from tag and set, so every
line has exactly one set.

Ports
-----

All ports are synchronous to ``clk``. The top level is flat.

.. list-table::
   :header-rows: 1
   :widths: 22 6 8 64

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - the only clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous active-low reset, deassertion synchronized inside
   * - ``mesh_req_valid``
     - in
     - 1
     - request flit valid, spends one request credit
   * - ``mesh_req_opcode``
     - in
     - 3
     - 0 read, 1 full-line write, 2 partial write, 3 stash, 4 to 7 unknown
   * - ``mesh_req_addr``
     - in
     - 42
     - line address LA
   * - ``mesh_req_txn_id``
     - in
     - 12
     - transaction ID, echoed in the response
   * - ``mesh_req_partition``
     - in
     - 4
     - partition of the requester
   * - ``mesh_req_prefetch``
     - in
     - 1
     - L2 prefetch flag, used by reads only
   * - ``mesh_req_signature``
     - in
     - 12
     - reuse signature hashed by the core from the PC of its L2 miss
   * - ``slice_req_credit``
     - out
     - 1
     - one pulse returns one request credit
   * - ``mesh_wdata_valid``
     - in
     - 1
     - write-data flit valid, spends one write-data credit
   * - ``mesh_wdata_txn_id``
     - in
     - 12
     - must equal the ID of the write request it belongs to
   * - ``mesh_wdata_data``
     - in
     - 512
     - line data, byte b in bits 8b+7 to 8b
   * - ``mesh_wdata_byte_en``
     - in
     - 64
     - byte enables of a partial write, ignored otherwise
   * - ``mesh_wdata_poison``
     - in
     - 8
     - poison, one bit per granule
   * - ``slice_wdata_credit``
     - out
     - 1
     - one pulse returns one write-data credit
   * - ``slice_rsp_valid``
     - out
     - 1
     - response flit valid, spends one response credit
   * - ``slice_rsp_opcode``
     - out
     - 1
     - 0 read data, 1 completion
   * - ``slice_rsp_txn_id``
     - out
     - 12
     - ID of the request answered
   * - ``slice_rsp_data``
     - out
     - 512
     - read data, zero in a completion
   * - ``slice_rsp_poison``
     - out
     - 8
     - poison per granule, zero in a completion
   * - ``slice_rsp_status``
     - out
     - 1
     - 0 OK, 1 error
   * - ``mesh_rsp_credit``
     - in
     - 1
     - one pulse grants one response credit
   * - ``axi_arvalid``, ``axi_arready``
     - out, in
     - 1, 1
     - read address handshake
   * - ``axi_arid``
     - out
     - ``AxiIdBits``
     -
   * - ``axi_araddr``
     - out
     - 48
     - ``{LA, 6'b0}``
   * - ``axi_arlen``, ``axi_arsize``, ``axi_arburst``, ``axi_arcache``, ``axi_arprot``
     - out
     - 8, 3, 2, 4, 3
     - constants, see AXI4 master
   * - ``axi_rvalid``, ``axi_rready``
     - in, out
     - 1, 1
     - read data handshake
   * - ``axi_rid``
     - in
     - ``AxiIdBits``
     -
   * - ``axi_rdata``
     - in
     - 512
     -
   * - ``axi_rresp``
     - in
     - 2
     -
   * - ``axi_rlast``
     - in
     - 1
     -
   * - ``axi_ruser``
     - in
     - 8
     - poison per granule
   * - ``axi_awvalid``, ``axi_awready``
     - out, in
     - 1, 1
     - write address handshake
   * - ``axi_awid``
     - out
     - ``AxiIdBits``
     -
   * - ``axi_awaddr``
     - out
     - 48
     - ``{LA, 6'b0}``
   * - ``axi_awlen``, ``axi_awsize``, ``axi_awburst``, ``axi_awcache``, ``axi_awprot``
     - out
     - 8, 3, 2, 4, 3
     - constants
   * - ``axi_wvalid``, ``axi_wready``
     - out, in
     - 1, 1
     - write data handshake
   * - ``axi_wdata``
     - out
     - 512
     -
   * - ``axi_wstrb``
     - out
     - 64
     -
   * - ``axi_wlast``
     - out
     - 1
     - always 1
   * - ``axi_wuser``
     - out
     - 8
     - poison per granule
   * - ``axi_bvalid``, ``axi_bready``
     - in, out
     - 1, 1
     - write response handshake
   * - ``axi_bid``
     - in
     - ``AxiIdBits``
     -
   * - ``axi_bresp``
     - in
     - 2
     -
   * - ``apb_psel``, ``apb_penable``, ``apb_pwrite``
     - in
     - 1, 1, 1
     - APB4 control, PCLK is ``clk`` and PRESETn is ``rst_n``
   * - ``apb_paddr``
     - in
     - 12
     - byte address
   * - ``apb_pwdata``
     - in
     - 32
     -
   * - ``apb_pstrb``
     - in
     - 4
     - byte lanes of a write
   * - ``apb_pprot``
     - in
     - 3
     - ignored
   * - ``apb_prdata``
     - out
     - 32
     -
   * - ``apb_pready``
     - out
     - 1
     -
   * - ``apb_pslverr``
     - out
     - 1
     -
   * - ``slice_irq``
     - out
     - 1
     - level interrupt, OR over ``ERR_STATUS AND IRQ_ENABLE``

Clock and reset
---------------

The slice has one clock domain, so a reset of the domain is a reset of the
whole slice. ``rst_n`` is asserted asynchronously and released through a
two-stage synchronizer. The logic leaves reset at the second rising edge of
``clk`` at which ``rst_n`` is sampled high. We call the cycle that starts at
that edge the first cycle after reset.

A reset does the following.

- Every line is dropped, dirty lines included. Nothing is written back.
- Every request, write-data flit and response held in the slice is dropped.
  Requests accepted before the reset get no response.
- Every AXI transaction outstanding at reset is forgotten by the slice.
- Every register returns to its reset value, error records and counters
  included.

While the logic is in reset no port accepts a transfer. ``slice_req_credit``,
``slice_wdata_credit``, ``slice_rsp_valid``, ``axi_arvalid``, ``axi_awvalid``,
``axi_wvalid``, ``axi_rready``, ``axi_bready``, ``apb_pready``, ``apb_pslverr``
and ``slice_irq`` are low, and pulses on ``mesh_rsp_credit`` are ignored.

The reset of the slice is also the reset of both interfaces that reach it. The
integrator resets the mesh station's port toward this slice (its credit counts
and the flits it holds for the slice) and the AXI interconnect port toward this
slice together with the slice, in the way ARESETn resets an AXI4 interface.
Both sides discard every transaction outstanding at reset. As a defence, the
AXI master drops any R or B beat whose ID is not in flight and records it
(error type ``AXI_STRAY``), so a stale response after a mid-traffic reset can
never be taken for a new one.

From the first cycle after reset:

- APB is served. ``apb_pready`` is high in every access phase, so every APB
  transfer takes two cycles with no wait state. The one exception is a
  transfer whose setup phase falls while the logic is still in reset (the APB
  master shares ``rst_n`` and can leave its own reset two cycles earlier). The
  slice takes the first access-phase cycle after reset as that transfer's
  setup phase, so the transfer ends in the second cycle after reset instead of
  waiting for ``apb_pready`` forever.
- ``mesh_rsp_credit`` pulses are counted. The slice holds no response credit
  until the mesh grants some.
- ``axi_rready`` and ``axi_bready`` are still low. They may be high from the
  second cycle after reset. Any beat taken before the slice has issued a
  transaction is a stray beat.
- The initialization sweep starts. It writes every tag and replacement-state
  word to invalid with good ECC and every set's access count to 0, one set per
  cycle, while every predictor entry is written to ``PRED_RESET_VALUE``
  (1,024 rows, one per cycle) and the sampler is cleared beside it. It takes
  at most max(2^S, 1,024) + 256 cycles. At its end ``STATUS.INIT_DONE`` is
  set, and from the next cycle, the first in which ``STATUS`` reads it as 1,
  the slice returns 32 request credits and 32 write-data credits as pulses, at
  most one per cycle on each output.

A maintenance command written before ``INIT_DONE`` is refused, as a command
written while another runs is refused. A commit written during the sweep is
carried out normally.

Mesh port
---------

Credits
~~~~~~~

The three channels have no ready signal. The sender keeps a credit count per
channel and may send a flit only while it holds a credit. A pulse on a credit
output in cycle t adds one credit that may be spent from cycle t+1. At most one
flit per channel is sent per cycle.

.. list-table::
   :header-rows: 1

   * - Channel
     - Sender
     - Credits
     - Returned
   * - request
     - mesh
     - 32, returned by the slice after the sweep
     - when the request leaves the request table (it has committed)
   * - write data
     - mesh
     - 32, returned by the slice after the sweep
     - when the flit's data has been merged or copied out
   * - response
     - slice
     - none after reset, granted by the mesh with ``mesh_rsp_credit``
     - by the mesh, when it has room

Response credits never depend on request credits. The mesh must sink
responses whatever the slice does with requests. The slice counts at most 255
unspent response credits. A grant beyond that is ignored and recorded as
``MESH_RSP_CREDIT``.

A request flit sent without a credit is dropped, gets no response and is
recorded as ``MESH_REQ_CREDIT``. A write request dropped this way sends a
write-data flit that then has no request to belong to.

Request channel
~~~~~~~~~~~~~~~

A request is accepted in the cycle ``mesh_req_valid`` is high. Acceptance
fixes its order against every other request to the same line. The opcode
selects the operation.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Write data
     - Response
   * - 0
     - read
     - none
     - one read-data flit (opcode 0) with the line
   * - 1
     - full-line write
     - one flit, all 64 bytes written
     - one completion (opcode 1)
   * - 2
     - partial write
     - one flit, bytes with ``byte_en`` set written
     - one completion
   * - 3
     - stash
     - one flit, all 64 bytes written
     - one completion
   * - 4 to 7
     - unknown
     - none
     - one completion with status 1, error type ``MESH_OPCODE`` recorded

The partition of a request is ``mesh_req_partition``, except for a stash while
``POLICY.STASH_OVERRIDE`` is set, which uses ``POLICY.STASH_PARTITION``. We
call the result the request's partition. It is used for eligibility,
ownership, counters, dueling and the predictor group. The prefetch flag counts
only for reads and is taken as 0 for every other opcode.

Write-data channel
~~~~~~~~~~~~~~~~~~

Every write request (opcodes 1, 2 and 3) sends exactly one write-data flit.
Flits come in the order of their requests, never before their request, and may
come in the same cycle as it. The k-th write-data flit after reset belongs to
the k-th accepted write request. The slice holds a write, and every later
request to the same line, until its flit has arrived.

- A flit whose ``mesh_wdata_txn_id`` differs from its request's ID is recorded
  as ``MESH_WDATA_ID``. Its data is used as if the ID matched.
- A flit with no write request waiting for it, or sent without a write-data
  credit, is dropped and recorded as ``MESH_WDATA_ORPHAN``. If it spent a
  credit, that credit is returned at once.

A write whose flit never arrives is never completed. That is a protocol
violation of the mesh, and the slice does not detect it.

Response channel
~~~~~~~~~~~~~~~~

The slice sends a response flit only while it holds a response credit. Read
data carries the whole line and its poison mask. A completion carries zero data
and zero poison. Responses may come in any order across requests, and each
carries its request's ID. The slice never checks transaction IDs for
uniqueness, so a requester that reuses an ID before its response must tell the
responses apart on its own.

Status 1 is returned for an unknown opcode and for a read served by a fetch
that got an AXI read error. Every other response has status 0, including read
data with poisoned granules.

Outcomes of a request
~~~~~~~~~~~~~~~~~~~~~

Each request looks up its set and then takes exactly one of the outcomes
below. A request to a line that is being fetched (it matches an MSHR) never
reads the tag, even though the new tag is already written. Its lookup still
checks every tag word of the set, as every lookup does.

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Case
     - Outcome
     - Response
   * - read hit
     - line returned, replacement state updated
     - read data
   * - write or stash hit
     - bytes merged, line dirty
     - completion
   * - any request matching a fetch in progress
     - joins the fetch as a target (secondary miss)
     - read data after the fetch, completion at the join
   * - read miss, a way eligible
     - victim chosen, new tag installed, line fetched
     - read data after the fetch
   * - partial write miss, a way eligible
     - victim chosen, tag installed, line fetched, bytes merged on arrival
     - completion at allocation
   * - full-line write or stash miss, a way eligible
     - victim chosen, line written without a fetch, line dirty
     - completion
   * - read miss, no way eligible or predicted bypass
     - line fetched and returned without allocation (bypass)
     - read data after the fetch
   * - write or stash miss, no way eligible
     - write-through to memory, nothing allocated
     - completion at once
   * - unknown opcode
     - nothing changes
     - completion with status 1

A victim that is valid and dirty is written back. A write joining a fetch is
completed when it joins, because its place in the line's order is fixed from
then on. A write does not join a bypass fetch. It waits until the bypass read
has returned, and then takes its own outcome.

A fetch stops taking new targets two cycles after the R handshake of its line
(``axi_rvalid`` and ``axi_rready`` high), which is the cycle after the beat is
written into the AXI master's R FIFO. A request for the line that commits in
that cycle or later retries. It waits until the fill has freed the MSHR and is then served
as a hit, or after a bypass fetch takes its own outcome. A fetch also stops
taking targets when it holds 8, counting the request that started it.

Data and ordering
-----------------

A read returns, for every byte, the
value of the latest write to that line accepted before the read, or the
memory contents if there was none. Order is set at acceptance, and the slice
keeps it for same-line requests up to their commit. Bytes of granules returned
poisoned are unspecified and are not compared. Three events break the chain on
purpose. An invalidate command discards dirty data, an AXI write error loses
the written line, and a reset drops every line. After them the line holds
memory's contents, or is unknown after a write error.

Where two operations meet on one address or resource, the outcome is:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Operations that meet
     - Outcome
   * - read then write, same line
     - the read does not see the write
   * - write then read, same line
     - the read sees the write, even if the write's completion has not been
       sent
   * - two writes, same line
     - bytes are merged in acceptance order, the later write wins per byte
   * - stash and read, same line
     - as a write and a read, in acceptance order
   * - requests to different lines
     - order is free, including lines in one set
   * - responses
     - order is free, also for requests to one line. A read's data still
       follows the data rule.
   * - write, then read, while the write is a write-through or a write-back is
       in flight
     - the read waits for the B response and fetches the line with the write
       in it
   * - two AXI writes of one line
     - never outstanding together. The second AW is issued after the first B,
       so memory sees them in order.
   * - AXI read and AXI write of one line
     - never outstanding together
   * - clean command and a write to a line in scope
     - a write completed before the command was written is in memory when the
       command reports done. For a write completed later the order is free,
       and the line may be dirty again after the clean.
   * - invalidate command and a write to a line in scope
     - a write completed before the command is discarded with the line if it
       was still dirty in the cache. For a write completed later the order is
       free.
   * - invalidate command and a read of a line in scope
     - a read accepted before the command is done returns either the line as
       the cache held it or memory's contents, each whole and never a mix of
       the two. A read accepted after ``CACHE_DONE`` is set returns memory's
       contents.
   * - maintenance operation and a line being fetched
     - the operation waits until the fetch has filled the line, then applies
   * - configuration commit and requests in flight
     - each request sees exactly one configuration. Requests accepted after
       ``STATUS.COMMIT_PENDING`` reads 0 see the new one. Requests accepted
       earlier may see either.
   * - commit removes the way a fetch has reserved
     - the fetch keeps its way and fills it
   * - commit removes ways holding lines
     - the lines stay and can hit. They become preferred victims.
   * - way flush-and-disable and a write hit on that way
     - no write is lost. A write before the walk of its set hits and is
       written back by the walk. A write after it misses in that way and takes
       another outcome.
   * - way being disabled and a miss
     - the way is never chosen from the command write on
   * - predictor flush and a training update of that group
     - the update is dropped if the flush ran at any time between its read and
       its write. An update still waiting when the flush starts is applied
       after it, so an access accepted before the command may train the group
       after ``PRED_DONE``. Apart from such updates the group holds the reset
       value after the flush.
   * - sampler rotation and a sampler update
     - order is free. An update of a set no longer sampled is dropped.
   * - AXI read error and writes merged into that fetch
     - writes keep their completion, reads get status 1, the line is installed
       with the writes merged (see Poison and ECC)
   * - AXI write error
     - the written data is lost to memory, see Errors. A model marks the line
       unknown.
   * - uncorrectable tag error in a set
     - the way counts as invalid for this and later lookups. A request to the
       line it held misses and fetches the line from memory.
   * - two maintenance commands
     - the second is refused while the first runs
   * - predictor flush or sampler rotation while a cache command runs
     - both run. Each class takes one command at a time.

Progress is guaranteed. If the mesh keeps granting response credits and the
AXI slave answers every transaction, every accepted request gets its response
and every maintenance command completes. A request that must retry for lack of
a fetch slot, a write-back slot or a write tracker entry keeps its age, and the
oldest one gets the next entry of that class that frees.

AXI4 master
-----------

Every transaction moves one line.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``ARLEN``, ``AWLEN``
     - 0 (one beat)
   * - ``ARSIZE``, ``AWSIZE``
     - 6 (64 bytes)
   * - ``ARBURST``, ``AWBURST``
     - 1 (INCR)
   * - ``ARCACHE``, ``AWCACHE``
     - ``4'b0011``
   * - ``ARPROT``, ``AWPROT``
     - 0
   * - ``ARADDR``, ``AWADDR``
     - ``{LA, 6'b0}``
   * - ``WLAST``
     - 1
   * - ``WSTRB``
     - all ones for a write-back and a full-line write-through, the write's
       byte enables for a partial write-through
   * - ``WUSER``
     - poison of the line, one bit per granule
   * - ``RUSER``
     - poison of the returned line, one bit per granule

Reads and writes have their own ID spaces of 2^``AxiIdBits`` values (64 each by
default). The slice never issues an ID on a channel while an earlier
transaction with that ID is outstanding there. Which free ID it picks is not
specified. Returns may come in any order. W beats are sent in AW order, and a
W beat may come before, with or after its AW.

At most one AXI transaction per line is outstanding at a time, read or write.
``RLAST`` is expected high and is not checked. ``axi_rready`` and
``axi_bready`` may be held low for any time while the slice is busy.

.. list-table::
   :header-rows: 1

   * - Event
     - Effect
   * - ``RRESP`` nonzero, ``EXOKAY`` included
     - read error, see Poison and ECC, recorded as ``AXI_RD_ERR``
   * - ``BRESP`` nonzero, ``EXOKAY`` included
     - write error, recorded as ``AXI_WR_ERR``. The tracker entry is freed and
       the data is not retried.
   * - R or B beat whose ID is not outstanding
     - dropped, recorded as ``AXI_STRAY``

Poison and ECC
--------------

Poison travels with data, one bit per granule, on every channel. The cache
keeps a poison bit per granule of every line.

- A read returns the line's poison. Memory poison arrives in ``RUSER`` and is
  stored with the line. It is not recorded as an error.
- A write that enables all 8 bytes of a granule sets the granule's poison to
  the flit's poison bit. A full-line write or stash does this for every granule.
- A write that enables some but not all bytes of a granule leaves it poisoned
  if it was, and poisons it if the flit's poison bit is set.
- A granule with no byte enabled keeps its poison.
- A write-back sends the line's poison in ``WUSER``. A partial write-through
  sends the flit's poison bit for every granule with an enabled byte and 0
  elsewhere.

Tags are protected by SECDED per tag word, data by SECDED per granule and the
predictor by SECDED per entry. Errors are injected in tests through the RAM
models. The visible effects are:

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Error
     - Effect
   * - correctable tag
     - corrected word used and rewritten, ``CE_TAG_COUNT`` incremented by the
       number of corrected ways of the operation, ``ERR_STATUS.TAG_CE`` set
   * - uncorrectable tag
     - the way counts as invalid. The lowest such way of the operation is
       rewritten invalid and recorded as ``TAG_UE``, and if its raw valid bit
       was set, the occupancy of the partition in its raw partition field is
       decremented, saturating at zero. Other uncorrectable ways of the set
       are handled by later accesses in the same way. A miss that takes one
       of them as its victim before then decrements the partition in its raw
       partition field if its raw valid bit was set, because its line is gone.
   * - correctable data
     - corrected data used, ``CE_DATA_COUNT`` incremented by one per corrected
       granule, ``ERR_STATUS.DATA_CE`` set. The line is rewritten corrected
       when it stays in place after a read hit or a scrub, and a write hit
       writes it corrected with its bytes. A line read for a write-back (a
       dirty victim or a clean) is not rewritten.
   * - uncorrectable data
     - the granule is returned poisoned and recorded as ``DATA_UE``. It is
       rewritten poisoned under the same rule, so it stays poisoned.
   * - AXI read error
     - every read target of the fetch gets status 1. Write targets were
       completed when they joined and get nothing more. If the fetch allocates,
       the line is installed with every granule poisoned, and the write targets
       are merged into it in order by the rules above, so a granule fully
       written by a merged write is clean. A read target gets the line as
       merged up to its place in the target list, with status 1. A bypass read
       gets every granule poisoned.
   * - predictor error, correctable or not
     - sets the sticky ``STATUS.SRRIP_FORCE``, recorded as ``PRED_ECC``. A
       lookup that meets an uncorrectable entry uses ``PRED_RESET_VALUE``.

An operation sees the errors of the data it reads. A read hit, a partial
write hit, a scrub and the write-back of a dirty line (a dirty victim or a
clean) read the whole line, so every granule in error is counted or recorded,
also a granule that a partial write then writes whole. A full-line write or
stash hit, a miss that replaces a clean victim and an invalidate do not read
the data. The errors of the old line are then neither counted nor recorded,
and a full-line write or stash leaves every granule with good check bits and
the poison of its flit.

The tag word of a line is written when its fetch allocates, and the fill
writes only the data. A tag word that takes an error while its fetch is
outstanding is therefore found by the first lookup of the set that reads it,
before or after the fill, like the word of any other way. A correctable word
is corrected and counted by that lookup. An uncorrectable word loses the line
with every write merged into the fetch, and its ``TAG_UE`` record has
``DIRTY_LOSS`` and ``OCC_SUSPECT`` set, because the raw valid bit was set at
allocation. The fetch still answers its targets, and the next request for the
line misses and fetches memory's contents.

An operation records at most one tag error and one data error. An
uncorrectable tag word takes precedence over correctable ones in the same
operation, and an uncorrectable granule over correctable ones in the same
line. The correctable words or granules beside it are still corrected and
counted, and set ``ERR_STATUS.TAG_CE`` or ``DATA_CE``. The record of the
uncorrectable error has ``ERR_INFO.MULTIPLE`` set when its operation saw more
than one error in the set (tag) or line (data), whether the others were
correctable or not.

The sampler rows and the replacement-state RAM carry no check bits. An upset
there is neither corrected nor reported. It can change training and victim
choice, and never a response, a write-back or the error registers.

Disabled ways are left out of every tag check, hit search and victim search.
Clearing ``SRRIP_FORCE`` does not repair the predictor. Software is expected to
flush the affected groups first.

Replacement
-----------

Replacement is exact and deterministic. With one request in flight (defined
under Model exactness) a model that follows this section picks the same hit,
miss, victim and bypass as the slice.

Line state
~~~~~~~~~~

Every way holds: tag, valid, dirty, owner partition, prefetched, reused, a
4-bit signed ETR (-8 to +7) and a 2-bit RRPV. Every set holds a 3-bit access
count. The prefetched bit (set on a fill by a prefetch read) and the reused bit
(set by any hit) change no outcome. A hit never changes the owner of a line.

An access is a mesh request that commits in the set, whatever its opcode and
outcome (hit, miss, join, bypass or write-through). Retries, unknown opcodes,
maintenance, scrub and fills are not accesses.

Policy of a request
~~~~~~~~~~~~~~~~~~~

Each access uses the policy of its set and partition p.

- While ``STATUS.SRRIP_FORCE`` is set, SRRIP.
- Else if ``POLICY.POLICY_MODE`` is 1, SRRIP. If it is 2, learned.
- Else (mode 0, and mode 3 acts as 0) set dueling decides. A learned leader of
  p uses learned, an SRRIP leader of p uses SRRIP, and any other set uses
  learned while ``DUEL_SEL[p]`` is below 512 and SRRIP otherwise.

Leader sets are a fixed function of set index s and partition p. Let
W = S - 5, region r = ``s[S-1:W]`` (5 bits), offset o = ``s[W-1:0]`` and
x = ``(r XOR {p, 1'b0})[W-2:0]``. The set is a learned leader of p when
o = ``{1'b0, x}`` and an SRRIP leader of p when o = ``{1'b1, x}``. Each of the 32
regions holds one leader of each kind, so every partition has 32 learned and 32
SRRIP leaders, and no set leads both ways for one partition.

``DUEL_SEL[p]`` is a 10-bit counter, reset to 512, saturating at 0 and 1023. A
primary miss of any partition in a learned leader of p increments it, and one
in an SRRIP leader of p decrements it, so one miss moves the selector of every
partition its set leads for. It changes only in modes 0 and 3 while
``SRRIP_FORCE`` is clear. A primary miss is a miss that does not join a fetch
(allocation, bypass or write-through).

Eligibility
~~~~~~~~~~~

For a miss of partition p, way w holding a line of owner o, with occ and the
quota fields taken as active at the request's commit:

- A disabled way, the way being disabled and a way reserved by a fetch are
  never eligible.
- If occ(p) >= max(p), the way is eligible only when its line is valid and
  o = p.
- Otherwise it is eligible when w is in mask(p), or the line is valid and
  occ(o) > max(o). A protected line (valid, o differs from p,
  occ(o) <= min(o) and w in mask(o)) is not eligible.
- A way with an uncorrectable tag error counts as invalid.

Here mask, min and max are ``WAY_MASK``, ``QUOTA.MIN`` and ``QUOTA.MAX`` and
occ is the occupancy after every earlier commit. A victim of its own partition
leaves occ(p) unchanged. A miss that replaces another owner's line moves one
line from o to p.

Victim choice
~~~~~~~~~~~~~

Eligible ways fall into three classes, taken in order.

#. Invalid ways. The lowest such way is the victim.
#. Preferred lines, valid with w outside mask(o) or occ(o) > max(o).
#. The remaining eligible lines.

Within classes 2 and 3 the policy ranks. SRRIP takes the largest RRPV and then
the lowest way. Learned takes the largest absolute ETR (-8 counts as 8), then a
negative ETR before a positive one, then the lowest way.

A read miss under the learned policy, with ``POLICY.BYPASS_ENABLE`` set, is
bypassed when no eligible way is invalid, P_miss is 96 or more, and no
eligible line has ETR -8. A read miss with no eligible way is always
bypassed, and a write or stash miss with none is written through. Writes and
stashes are never bypassed by prediction.

Classes, ranks and the bypass rule use the line state before the access's own
updates, so the aging of step 1 below comes after the choice.

State updates of an access
~~~~~~~~~~~~~~~~~~~~~~~~~~

The steps below happen in this order at the request's commit. P_hit and P_miss
are the predictor entries of the request's signature with the hit bit 1 and 0.

#. Access count. The set's count is incremented modulo 8. When it wraps to 0,
   every valid line of the set has its ETR decremented, saturating at -8.
#. Hit. The hit way gets ETR = min(P_hit >> 3, 7) and RRPV = 0, and dirty is
   set for a write or stash.
#. Allocation. If SRRIP chose a valid victim from class 2 or 3, every other
   valid line of the set has RRPV increased by 3 minus the victim's RRPV,
   saturating at 3. The victim way then gets the new line with owner p,
   ETR = min(P_miss >> 3, 7), RRPV = 2, dirty clear for a read and set for a
   write or stash. Occupancy of the old owner (if valid) falls by one and that
   of p rises by one. An uncorrectable victim way counts by its raw valid bit
   and partition field here (see Poison and ECC).
#. Join, bypass and write-through change no line.
#. Sampler and miss counters, as below.

Predictor
~~~~~~~~~

The predictor holds 2,048 entries of a 7-bit reuse distance, counted in
accesses to a set, where 127 means no reuse. The index of a request is

- fold = ``sig[7:0] XOR {4'b0, sig[11:8]} XOR {pf, 7'b0}``, with pf the
  prefetch flag of a read and 0 otherwise
- index = ``{group, h, fold}``, 11 bits, with group = ``PART_GROUP[p]`` and h
  the hit bit

After reset and after a flush of its group every entry holds
``PRED_RESET_VALUE`` (default 96). A training step with sample d moves entry
P toward d. With e = d - P, P becomes P + max(1, e >> 4) when e > 0 and
P - max(1, (-e) >> 4) when e < 0, and stays when e = 0. Every training update
of a request is applied before the lookup of a request accepted one quiet
period later (see Model exactness).

Sampler
~~~~~~~

The sampler watches 64 sets. With K = S - 6 key bits, set s is sampled when
``s[S-1:6]`` equals ``s[K-1:0] XOR SAMPLER_KEY``. For every value of
``s[5:0]`` exactly one set matches, so 64 sets are sampled. ``SAMPLER_KEY`` is
K bits wide (5 at S = 11, 2 at S = 8), 0 after reset, and a rotation adds 1
modulo 2^K.

Each sampled set has an 8-bit timestamp and 32 entries of valid, partial tag,
predictor index and time. The partial tag is ``tag[11:0] XOR tag[23:12]``.
An access to a sampled set with index i (its predictor index with h the
access's hit bit, 0 for a miss or join) and timestamp T does the following,
where the age of an entry is ``(T - time) mod 256``.

#. Expiry. A valid entry of age 127 trains its index with 127 and is cleared.
   At most one entry can reach that age per access.
#. Match. If a valid entry has the access's partial tag, it trains its index
   with its age, then takes index i and time T.
#. Otherwise a new entry is written with the partial tag, i and T. It goes to
   the lowest invalid entry, or else replaces the oldest entry, which first
   trains its index with 127. The oldest entry has not matched since it was
   last written, so a stream teaches its signature that it has no reuse.
#. The timestamp becomes T + 1 modulo 256.

Training updates of one access are applied in the order above. An access
makes at most two, because an entry that expires leaves a place free and no
oldest entry is then replaced. Under load the slice may drop accesses to
sampled sets and training updates, and counts both in ``SAMPLER_DROPS``. With
one request in flight it drops none.

A rotation, by command or every ``SAMPLER_INTERVAL`` cycles when that is
nonzero, increments the key, clears every entry and zeroes every timestamp.
Whether a rotation by command restarts the interval is not specified, and a
rotation by command that meets one by the interval may count as one rotation
or two.

Partitions and quotas
---------------------

Sixteen partitions share the slice. Each has a way mask, a minimum and a
maximum quota in lines, and a predictor group. The partition controller keeps
per partition:

- occupancy, the number of valid lines it owns, counting a line from the
  moment its tag is installed (before the fetch returns)
- a 32-bit wrapping count of primary misses
- the dueling selector

Partitioning decides whose line may go and the policy decides which. A line
outside its owner's current mask is never stranded. It still hits and is
preferred for eviction. Minimum-quota protection applies only to lines inside
their owner's current mask. A partition at or above its maximum replaces only
its own lines, so its occupancy can never grow past the maximum by allocation.

Configuration and commit
------------------------

Way masks, quotas, partition groups, the stash partition, stash override,
policy mode and bypass enable are written into shadow registers. A read returns
the shadow value. Writing 1 to ``COMMIT.GO`` sets ``STATUS.COMMIT_PENDING``,
stops issue until the pipeline stages that read configuration are empty, and
copies every shadow register into the active configuration in one cycle. The
pending bit clears in that cycle, at most 8 cycles after the write. The commit
costs at most 4 cycles of issue. Shadow writes made while a commit is pending
may or may not be included in it, and a second commit write while one is
pending is merged into it.

``PRED_RESET_VALUE``, ``SAMPLER_INTERVAL``, ``SCRUB_INTERVAL``, ``IRQ_ENABLE``
and the maintenance registers take effect at once.

A commit strands no line and moves no line. A fetch keeps the victim it has
reserved, even in a way the new mask removes.

Maintenance
-----------

Maintenance is started by writing ``MAINT_CMD`` after the arguments. Commands
fall into two classes. Cache commands (clean, invalidate, way disable and
enable) run one at a time. Predictor commands (predictor flush and sampler
rotation) run one at a time beside them. A command written while another of
its class runs, written before ``INIT_DONE``, or with a reserved opcode is
refused. It has no effect and sets ``MAINT_STATUS.REFUSED``. Accepting a
command sets the busy bit of its class and clears the done bit of its class
in the access phase of the write. The done bit is set when the command
completes, and the busy bit clears in that cycle, so every read of
``MAINT_STATUS`` after the write shows exactly one of the two. A command whose
access phase falls in that cycle or later is accepted.

.. list-table::
   :header-rows: 1
   :widths: 8 28 64

   * - Code
     - Command
     - Effect and completion
   * - 0x1
     - ``CLEAN_ADDR``
     - the line at ``MAINT_ADDR`` is written back if dirty and stays valid and
       clean
   * - 0x2
     - ``INVAL_ADDR``
     - the line is invalidated, dirty data discarded
   * - 0x3
     - ``CLEAN_INVAL_ADDR``
     - written back if dirty, then invalidated
   * - 0x4
     - ``CLEAN_SETWAY``
     - as 0x1 for the line in ``MAINT_ARG.SET`` and ``MAINT_ARG.WAY``
   * - 0x5
     - ``INVAL_SETWAY``
     - as 0x2 for set and way
   * - 0x6
     - ``CLEAN_INVAL_SETWAY``
     - as 0x3 for set and way
   * - 0x7
     - ``CLEAN_ALL``
     - as 0x1 for every valid line in every enabled way
   * - 0x8
     - ``INVAL_ALL``
     - as 0x2 for every line in every enabled way
   * - 0x9
     - ``CLEAN_INVAL_ALL``
     - as 0x3 for every line in every enabled way
   * - 0xA
     - ``WAY_DISABLE``
     - flush-and-disable of ``MAINT_ARG.WAY``, see below
   * - 0xB
     - ``WAY_ENABLE``
     - ``MAINT_ARG.WAY`` is searched and eligible again, holding only invalid
       lines
   * - 0xC
     - ``PRED_FLUSH``
     - the 512 entries of group ``MAINT_ARG.GROUP`` are set to
       ``PRED_RESET_VALUE`` (predictor class). While the flush runs, lookups
       in that group return ``PRED_RESET_VALUE``. If ``PRED_RESET_VALUE`` is
       written while the flush runs, each entry and lookup of the group may
       take the old or the new value.
   * - 0xD
     - ``SAMPLER_ROTATE``
     - rotation as in Sampler (predictor class)

Codes 0x0, 0xE and 0xF are reserved. Set and way commands on a disabled way,
a disable of a disabled way and an enable of an enabled way complete with no
effect.

A ``WAY_ENABLE`` written while a ``WAY_DISABLE`` runs is refused like any other
cache command, also when it names the way being disabled. The flush goes on
unchanged. ``MAINT_CMD`` still reads 0xA, the way ends disabled, and every dirty
line it held is written back before ``CACHE_DONE``. Software that wants the way
back writes ``WAY_ENABLE`` again after ``CACHE_DONE``.

Completion rules:

- Any clean (codes 0x1, 0x3, 0x4, 0x6, 0x7, 0x9). When the walk ends, the
  engine takes a snapshot of every live write tracker entry, traffic's
  write-backs and write-throughs included, and reports done only after each of
  them has its B response. A completed clean therefore means every line in its
  scope that was dirty when the command was written, or was written by a
  request completed before then, has reached memory.
- An invalidate (0x2, 0x5, 0x8) completes when its walk ends.
- ``WAY_DISABLE`` excludes the way from allocation at once
  (``WAY_STATUS.DISABLING``). It then walks every set. The walk writes back a
  dirty line of the way and invalidates it. A set whose way is reserved by a
  fetch is revisited after the fill. Until its set is walked the way still
  serves hits. After the last write-back of the walk has its B response the way
  is marked disabled and the command completes. A disabled way is left out of
  hit search, victim search and tag checks.
- ``WAY_ENABLE``, ``PRED_FLUSH`` and ``SAMPLER_ROTATE`` complete when their
  update is done.

``MAINT_STATUS.WB_ERROR`` is set when any write to memory, traffic's
included, gets an error B response while a clean (any clean code or
``WAY_DISABLE``) runs. The command still completes. The bit is cleared when a
cache command is accepted and by writing 1. A B response reaches the bit two
cycles after its handshake, so an error B taken in the cycle before the
access phase of the ``MAINT_CMD`` write, or in that cycle, also sets it. An
error B on a write that the command waits for reaches the bit no later than
``CACHE_DONE``, so a read that shows ``CACHE_DONE`` also shows ``WB_ERROR``
for it. For an error B on any other write taken in the last two cycles before
``CACHE_DONE`` is set, the bit may or may not be set.

The engine gets at least every other issue slot while it has work, so traffic
cannot starve it.

The scrubber runs when ``SCRUB_INTERVAL`` is nonzero and issues one scrub
operation per interval. An operation checks all tag words of one set and the
data line of its current way only, corrects single-bit errors in place and records what it
finds. It moves through the sets first and then through the ways. It skips
invalid, reserved and disabled ways, so a scrub pass right after reset records
nothing.

Errors and interrupt
--------------------

Every error sets its bit in ``ERR_STATUS``, which stays set until written with
1. ``slice_irq`` is high while any bit of ``ERR_STATUS AND IRQ_ENABLE`` is set.
Errors other than ``TAG_CE`` and ``DATA_CE`` also go to the error record. The
record captures the first such error while ``ERR_INFO.VALID`` is clear. A
later error sets ``ERR_INFO.OVERFLOW`` and changes nothing else. When several
recorded errors come in one cycle, one of them is recorded and ``OVERFLOW`` is
set. Which one is recorded is not specified. Writing 1 to ``ERR_INFO.VALID``
clears the record and the overflow flag.

The record fields are ``ERR_INFO``, ``ERR_ADDR_LO`` and ``ERR_ADDR_HI`` (line
address), ``ERR_SET`` and ``ERR_ID``. The table names the fields each type
fills.

.. list-table::
   :header-rows: 1
   :widths: 6 22 72

   * - Type
     - Name
     - Record contents
   * - 1
     - ``TAG_CE``
     - counted only
   * - 2
     - ``TAG_UE``
     - ``ERR_SET``, ``WAY``, ``DIRTY_LOSS`` when the raw valid or dirty bit
       was set, ``OCC_SUSPECT`` when the raw valid bit was set, ``MULTIPLE``
       when another way of the set had an error
   * - 3
     - ``DATA_CE``
     - counted only
   * - 4
     - ``DATA_UE``
     - line address, ``ERR_SET``, ``WAY``, ``GRANULES`` with bit g set for
       each uncorrectable granule g, ``MULTIPLE`` when the line had more than
       one granule in error
   * - 5
     - ``AXI_RD_ERR``
     - line address, AXI ID in ``ERR_ID``, ``RRESP`` in ``RESP``
   * - 6
     - ``AXI_WR_ERR``
     - line address, AXI ID in ``ERR_ID``, ``BRESP`` in ``RESP``
   * - 7
     - ``AXI_STRAY``
     - AXI ID in ``ERR_ID``, ``CHANNEL`` (0 R, 1 B), the beat's response in
       ``RESP``
   * - 8
     - ``PRED_ECC``
     - predictor index in ``ERR_SET``
   * - 9
     - ``MESH_OPCODE``
     - line address, transaction ID in ``ERR_ID``, opcode in ``OPCODE``
   * - 10
     - ``MESH_REQ_CREDIT``
     - line address, transaction ID in ``ERR_ID``, opcode in ``OPCODE``
   * - 11
     - ``MESH_WDATA_ORPHAN``
     - flit's transaction ID in ``ERR_ID``
   * - 12
     - ``MESH_WDATA_ID``
     - flit's transaction ID in ``ERR_ID``
   * - 13
     - ``MESH_RSP_CREDIT``
     - no further fields

Fields a type does not use read 0.

Register map
------------

The APB4 slave decodes a 12-bit byte address and 32-bit registers at word
offsets. Writes honour ``PSTRB`` per byte lane. Reads ignore it. ``PPROT`` is
ignored. ``PSLVERR`` is raised, and the access has no effect, for an address
that is not mapped or not word-aligned and for a write to a register whose
fields are all read-only. Reserved bits read 0 and ignore writes.

Access codes: RO read-only, RW read-write, W1C write 1 to clear, WO write-only
(reads 0), WC write of any value clears. Shadow marks a committed field.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 14 50

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x5F1C0100
     - [31:16] BLOCK 0x5F1C, [15:8] MAJOR 1, [7:0] MINOR 0
   * - 0x004
     - ``PARAMS``
     - RO
     - 0x0640100B
     - [7:0] SET_BITS (S), [15:8] WAYS 16, [23:16] MSHRS 64, [27:24] AXI_ID_W 6
   * - 0x008
     - ``STATUS``
     - RO, W1C
     - 0
     - [0] INIT_DONE RO, [1] COMMIT_PENDING RO, [2] SRRIP_FORCE W1C
   * - 0x00C
     - ``COMMIT``
     - WO
     - 0
     - [0] GO, write 1 to commit
   * - 0x010
     - ``POLICY``
     - RW shadow
     - 0x000000F4
     - [1:0] POLICY_MODE 0, [2] BYPASS_ENABLE 1, [7:4] STASH_PARTITION 15,
       [8] STASH_OVERRIDE 0
   * - 0x014
     - ``PART_GROUP``
     - RW shadow
     - 0xE4E4E4E4
     - [2p+1:2p] group of partition p, reset p mod 4
   * - 0x018
     - ``PRED_RESET_VALUE``
     - RW
     - 0x00000060
     - [6:0] VALUE
   * - 0x01C
     - ``SAMPLER_INTERVAL``
     - RW
     - 0
     - [31:0] cycles between rotations, 0 off
   * - 0x020
     - ``SCRUB_INTERVAL``
     - RW
     - 0
     - [31:0] cycles between scrub operations, 0 off
   * - 0x024
     - ``SAMPLER_KEY``
     - RO
     - 0
     - [K-1:0] KEY, K = S - 6
   * - 0x028
     - ``WAY_STATUS``
     - RO
     - 0
     - [15:0] DISABLED mask, [19:16] DISABLING_WAY (0 while ``DISABLING``
       is clear), [20] DISABLING
   * - 0x030
     - ``MAINT_CMD``
     - RW
     - 0
     - [3:0] OPCODE. A write with lane 0 enabled starts a command. Reads return
       the last accepted opcode.
   * - 0x034
     - ``MAINT_ADDR_LO``
     - RW
     - 0
     - [31:0] LA[31:0]
   * - 0x038
     - ``MAINT_ADDR_HI``
     - RW
     - 0
     - [9:0] LA[41:32]
   * - 0x03C
     - ``MAINT_ARG``
     - RW
     - 0
     - [10:0] SET, [19:16] WAY, [25:24] GROUP
   * - 0x040
     - ``MAINT_STATUS``
     - RO, W1C
     - 0
     - [0] CACHE_BUSY RO, [1] CACHE_DONE W1C, [2] PRED_BUSY RO,
       [3] PRED_DONE W1C, [4] REFUSED W1C, [5] WB_ERROR W1C
   * - 0x050
     - ``ERR_STATUS``
     - W1C
     - 0
     - [n] error type n seen, n = 1 to 13
   * - 0x054
     - ``IRQ_ENABLE``
     - RW
     - 0x00003FF4
     - [n] interrupt enable of type n. Every type but ``TAG_CE`` and
       ``DATA_CE`` is enabled at reset.
   * - 0x058
     - ``ERR_INFO``
     - RO, W1C
     - 0
     - [0] VALID W1C, [1] OVERFLOW, [2] MULTIPLE, [7:4] TYPE, [11:8] WAY,
       [19:12] GRANULES, [21:20] RESP, [22] CHANNEL, [23] DIRTY_LOSS,
       [24] OCC_SUSPECT, [27:25] OPCODE
   * - 0x05C
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - [31:0] LA[31:0]
   * - 0x060
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - [9:0] LA[41:32]
   * - 0x064
     - ``ERR_SET``
     - RO
     - 0
     - [10:0] set index, or predictor index for ``PRED_ECC``
   * - 0x068
     - ``ERR_ID``
     - RO
     - 0
     - [11:0] transaction ID or AXI ID
   * - 0x070
     - ``CE_TAG_COUNT``
     - RO, WC
     - 0
     - [15:0] corrected tag words, saturating
   * - 0x074
     - ``CE_DATA_COUNT``
     - RO, WC
     - 0
     - [15:0] corrected data granules, saturating
   * - 0x078
     - ``SAMPLER_DROPS``
     - RO
     - 0
     - [15:0] ACCESS, accesses to sampled sets lost to a full input queue,
       [31:16] TRAIN, training update pairs lost to a full training queue.
       Both saturate and are cleared only by reset.
   * - 0x100 + 4p
     - ``WAY_MASK[p]``
     - RW shadow
     - 0x0000FFFF
     - [15:0] ways partition p may allocate into
   * - 0x140 + 4p
     - ``QUOTA[p]``
     - RW shadow
     - 0xFFFF0000
     - [15:0] MIN, [31:16] MAX, in lines
   * - 0x200 + 4p
     - ``OCCUPANCY[p]``
     - RO
     - 0
     - [15:0] valid lines owned by p
   * - 0x240 + 4p
     - ``MISS_COUNT[p]``
     - RO
     - 0
     - [31:0] primary misses of p, wrapping
   * - 0x280 + 4p
     - ``DUEL_SEL[p]``
     - RO
     - 0x00000200
     - [9:0] dueling selector of p

In the 256-set build ``PARAMS`` reads 0x06401008 and ``MAINT_ARG.SET`` uses
bits [7:0]. ``ERR_SET`` keeps all 11 bits in both builds, so a predictor index
is never cut. The index p runs from 0 to 15. Every other address
is unmapped.

``ERR_INFO`` counts as writable because of its W1C bit, so a write to it
raises no ``PSLVERR``. The same holds for ``STATUS``, ``MAINT_STATUS`` and the
two correctable-error counters. The counters clear on a write with any byte
lane enabled.

A write never hides an event of its own cycle. A W1C bit that the slice sets
in the cycle of a write that clears it stays set. An error that comes in the
cycle a write of 1 to ``ERR_INFO.VALID`` clears the record starts a new record
with ``OVERFLOW`` clear, unless several come together. A counter cleared in the
cycle of an increment reads that increment afterwards.

Performance
-----------

The slice must meet these targets in the top-level testbench at the full size
(S = 11). Acceptance of a request is the cycle ``mesh_req_valid`` is high. In
every case the mesh grants 32 response credits after reset and returns each
spent one in the cycle after the response, and returns request credits at once.

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - Target
     - Requirement
     - Conditions
   * - hit throughput
     - at least 0.95 accepted requests per cycle
     - four requesters, random addresses over lines resident before the
       window, two reads per write with writes split evenly between full-line
       and partial, every request a hit. Measured twice, with 4,096 resident
       lines and with every way of every set resident. Both figures are
       reported.
   * - idle read-hit latency
     - at most 14 cycles
     - from acceptance to the cycle ``slice_rsp_valid`` is high with the data,
       no other request in the slice
   * - streaming miss bandwidth
     - at least 30 bytes of read data per cycle
     - reads of successive new lines, clean victims, memory returns every R
       beat 120 cycles after its AR handshake with no backpressure
   * - commit cost
     - at most 4 issue bubbles per commit
     - saturating hit traffic. Measured at the ports against the same run
       without the commit, both as accepted requests lost and as responses
       lost per commit.
   * - way flush-and-disable
     - at most 10,000 cycles
     - from the ``MAINT_CMD`` write to ``CACHE_DONE``, full cache with a third
       of the lines dirty, 50% offered load of random reads and writes, memory
       latency 80 to 400 cycles

Model exactness
---------------

A request is alone in the slice when it is accepted at least 16 cycles after
the response of the previous request and after every AXI transaction the
previous request caused has completed, with no maintenance command running,
``SCRUB_INTERVAL`` and ``SAMPLER_INTERVAL`` zero and no error injected. For a
stream of requests that are each alone, the model computes from this document
every hit, miss, join, victim way, bypass, write-through, write-back address
and byte, response and counter exactly. With more requests in flight the model
checks the data rule, the ordering table, one response per request and the
invariants, but not the victim choice.
