Design review
=============

The design was reviewed by working concrete cases through it. Each fault
is listed below with its failing case, its severity, the fix in the design and
the test or run that covers it. The second table holds the cases from a
further review of the reset, quota, maintenance and fill rules.

Top-level cases run in ``make test`` (``top/<case>``), unit tests in
``dv/unit/<unit>``, the Murphi models in ``make model``, replacement quality
in ``make quality`` and timing in ``make synth``. A covering entry names only
tests that exist and pass.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 30 12 28 24

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A partial write matches MSHR m at P1. In the same cycle m's fill
       finishes and a miss to another line reallocates m. At P3 the write sees
       a pending MSHR, joins it and writes its bytes into the wrong line.
     - data corruption
     - P3 joins only if the entry is still pending and still holds the same
       line address
     - ``top/dr1_mshr_realloc``, the MSHR unit test (recheck in the cycle a
       fill completes), both Murphi models with the fix removed
   * - DR-2
     - A write joins MSHR m in the cycle the fill engine reads m's target
       count. The engine walks one target fewer and frees m, so the write is
       lost or never answered.
     - lost write or hang
     - an MSHR is closed to joins from the cycle after its R beat is pushed
       into the R FIFO, a cycle before the fill engine can claim it
     - ``top/dr2_join_vs_claim``, the MSHR unit test (joins swept around the
       push), both Murphi models with the fix removed
   * - DR-3
     - Every read holds a response slot from issue, and a miss keeps it for the
       whole round trip. With 16 slots only 16 misses are outstanding, about
       8 bytes per cycle at a 120-cycle round trip.
     - miss bandwidth
     - P3 releases the slot unless the request hit. The fill engine takes
       slots in its own fill-response queue before the first target of a fill
       issues (Microarchitecture, MSHRs and fills).
     - ``top/perf_stream_miss`` (30.3 bytes per cycle)
   * - DR-4
     - A read hit in P5 and a single-target fill write the response buffer in
       the same cycle, and one response is lost.
     - lost or wrong response
     - separate hit-response and fill-response queues that meet at the port.
       The fill engine yields the write-data buffer read port to the pipeline.
     - ``top/dr4_hit_fill_mix`` and the response unit test
   * - DR-5
     - A reuse distance of 127 shifted right by 3 gives 15, which the 4-bit
       signed ETR reads as -1, so a dead line looks like near reuse.
     - replacement quality
     - the stored ETR is clamped at +7. The bypass value is 8 from a
       predicted distance of 96 up and 0 below, which suits the
       aliased-signature traces.
     - the sampler test ``dv/unit/predictor/tb_sfl_sampler`` at distances 56, 64,
       72 and 127, the model self-test, and ``make quality``
   * - DR-6
     - A partial write joins a fetch as first target and is completed. The
       fetch returns SLVERR. The write gets a second completion, and its fully
       written granules are poisoned.
     - duplicate response, lost data
     - error status goes to read targets only. Granules fully written by a
       merged write are not poisoned.
     - ``top/axi_errors`` and the MSHR unit test (error fills with mixed
       targets)
   * - DR-7
     - Partition q is one line above its minimum. The operation in P3 evicts
       a q line while the next one, in another set, reads the old count in P2
       and evicts a second q line.
     - quota broken, ineligible victim
     - P2 sees the occupancy counters with the P3 change forwarded
     - ``top/dr7_quota_boundary`` and the unit test
       ``dv/unit/partition_ctrl/tb_sfl_quota_pipe``
   * - DR-8
     - An enable of way w arrives while w is being flushed. A write miss fills
       w behind the walk, and the final step disables w with a dirty line in
       it.
     - dirty line lost
     - one cache command at a time, and a command written while one runs is
       refused
     - the maintenance unit test, which writes commands while one runs and
       checks the refusal, and ``top/way_enable_mid_flush``, which writes an
       enable of the same way early, halfway and late in its flush under
       traffic.
   * - DR-9
     - Two stuck bits in one tag word make every access to the set see an
       uncorrectable error and decrement the same occupancy counter. Disabling
       the way does not stop it.
     - counter underflow, interrupt storm
     - disabled ways are left out of tag checks, hit and victim search. The
       decrement needs the raw valid bit and saturates at zero.
     - ``top/dr9_stuck_tag_then_disable`` and the tag pipeline unit test
       (double-bit tag errors with disabled ways)
   * - DR-10
     - A training update reads an entry before a predictor flush of its group
       and writes it after, leaving a stale value in a flushed group.
     - stale predictor state
     - a training update is dropped if the flush of its group ran at any time
       between its read and its write
     - ``top/dr10_flush_during_training`` and the predictor unit test
   * - DR-11
     - The scrubber checks invalid lines after reset, whose data is random,
       and logs false errors.
     - false error records
     - the scrubber skips invalid, reserved and disabled ways
     - ``top/dr11_scrub_after_reset``
   * - DR-12
     - Write-back entries are held until the B response. By estimate,
       dirty-victim streams run near 16 bytes per cycle, and flush-and-disable
       misses its budget above about a 34% traffic miss rate.
     - miss bandwidth, flush time
     - write-back entries hold data until the W handshake, and a 64-entry
       write tracker holds address and ID until B. Maintenance keeps 8
       tracker and 4 write-back entries while it has work.
     - ``top/perf_stream_dirty`` (30.8 bytes per cycle) and
       ``top/perf_way_disable`` (4,400 cycles)
   * - DR-13
     - The issue stage does a same-set compare, an oldest-ready pick over 32
       entries and a set mux ahead of the RAM address, and P5 does decode,
       correction, merge and re-encode. Neither fits 1,876 ps.
     - timing
     - a pick stage fed by a same-set matrix built at acceptance, and
       re-encode in P6 with the array write in P7
     - ``top/perf_read_hit_latency`` (12 cycles) and ``make synth`` (Physical
       design, Full-size synthesis)
   * - DR-14
     - A sampler entry replaced as oldest trains nothing, and with a stream
       taking half the accesses its entries never reach age 127. The
       stream's signature never learns that it has no reuse.
     - replacement quality
     - an entry replaced as oldest trains its index with 127
     - the sampler test (streams that never match train 127) and
       ``make quality`` on the stream over a resident set

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 16 30 12 24 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Clean ends before traffic write-backs land
     - Line X is dirty when a clean starts. Traffic evicts X just before the
       walk reaches it, so the walk finds nothing to do and the clean reports
       done while X's write-back still waits for its B. Software reads memory
       and sees old data.
     - stale memory after a completed clean
     - when the walk ends the engine snapshots every live write tracker
       entry, traffic's included, and reports done after each has its B
     - ``top/rr_clean_vs_evict`` and the maintenance unit test
   * - Oldest miss starved of resources
     - The oldest request retries for lack of an MSHR. Every MSHR that frees
       is taken by a younger miss that issues first, so the oldest request
       never completes.
     - hang
     - the next entry of that class that frees (MSHR, write-back entry or
       tracker entry) is reserved for the oldest retrying request, and
       younger ones see one entry fewer until it commits
     - ``top/rr_oldest_starvation``, the tag pipeline unit test and the
       pipeline Murphi model with the rule removed
   * - Minimum quota outside the owner's mask
     - A commit removes way 3 from partition q's mask while q sits at its
       minimum. Its lines in way 3 stay protected for good, so the partition
       given way 3 can never allocate there.
     - reconfiguration never takes effect
     - minimum-quota protection applies only to lines inside their owner's
       current mask
     - ``top/rr_min_quota_mask`` and the victim selector unit test
   * - Requester over its maximum quota
     - A partition at its maximum still takes invalid ways and other
       partitions' lines in its mask, so its occupancy grows past the maximum.
     - quota broken
     - at or above its maximum a partition may replace only its own lines. With
       none, a read is bypassed and a write or stash is written through.
     - ``top/rr_max_quota``, ``top/rr_max_quota_own_lines`` and the victim
       selector unit test
   * - Fill engine starved of the write-data port
     - The fill engine waits for a cycle the pipeline leaves free on the
       write-data buffer read port. Under back-to-back write hits no such cycle
       comes, fills with write targets never land and the MSHRs run out.
     - hang
     - after waiting 16 cycles the fill engine stalls the pipeline for one
       cycle and takes the port
     - ``top/rr_fill_port_starvation`` and the ingress unit test
   * - Stale AXI responses after a mid-traffic reset
     - The slice is reset with reads outstanding while the interconnect keeps
       their R beats. After reset the slice reuses the same IDs and takes a
       stale beat as the data of a new fetch.
     - data corruption
     - the reset of the slice also resets its mesh and AXI interface ports,
       and every outstanding transaction is discarded by both sides. The AXI
       master drops and records any R or B beat whose ID is not in flight.
     - ``top/rr_reset_mid_traffic``, ``top/rr_reset_stale_beats``,
       ``top/rr_stray_beat`` and the AXI master unit test
   * - Uncorrectable victim above the lowest uncorrectable way
     - A partition's way mask leaves out the lowest uncorrectable tag way of
       a set and takes a higher one. The miss rewrites the lowest way invalid
       and installs over the higher one, whose raw owner is never
       decremented, so its occupancy stays one high for good.
     - quota decisions on a wrong count
     - the install decrements the partition in the victim's raw partition
       field when its raw valid bit is set, unless the victim is the lowest
       uncorrectable way, which the repair already counts
     - ``top/err_tag_ue_masked_victim``, ``top/tag_ue_masked_victim`` and the
       tag pipeline unit test (two uncorrectable ways in one set)
   * - P1 lookups and response queue writes across unit boundaries
     - The write tracker CAM and the stash override run combinationally from
       the tag pipeline's P1 register through their own unit and back. Laid
       out alone at 256 sets, the write-back buffer misses WC setup by 10.9 ps
       on the tracker lookup and the response unit by 66.8 ps on the override
       and by 39.7 ps setup and 85.1 ps BC hold on the queue macros' write
       data from P5.
     - timing
     - both units load their own copy of the P1 request from P0 with the
       pipeline's enable and still answer in P1. The response queues
       register a push at their input, write their RAM in P6 and serve a pop in
       the write cycle from a bypass register.
     - the write-back buffer, response unit and tag pipeline unit tests
       (lookups through stalls, pops in the cycle after the push), the slice
       checker on the copies in every top-level case,
       ``top/perf_read_hit_latency`` (12 cycles) and ``make pnr-budgets``

Occupancy after a two-bit tag error
-----------------------------------

No better rule than the decrement by raw fields exists within the
specification. A double-bit error is detected but not located, so
the raw valid bit and partition field are the only record of the owner, and
either can be one of the flipped bits. The specification fixes the rule
(decrement the raw partition when the raw valid bit is set, saturating at zero)
and flags the record with ``OCC_SUSPECT``. ``OCCUPANCY`` is read-only, so
software cannot repair a wrong count, and only a reset clears it.

A better result would need something the specification does not have: a
separate check on the valid bit and owner field, which changes the tag word,
or a command that recounts the lines of every partition. The victim case above
follows the same rule and has the same weakness. Its decrement is not recorded
on its own, and only ``MULTIPLE`` in the record of the lowest way shows that
another way of the set had an error.
