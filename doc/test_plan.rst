Test plan
=========

We verify the slice at two levels. Every unit has a self-checking Verilator
testbench in ``dv/unit`` with its bound checker on and a model written from
the specification. The whole slice runs in a C++ harness in ``dv/top``, where
four requesters, a stash agent, an AXI4 memory with random latency and
backpressure, and an APB driver surround it. Every response and every AXI
write there is checked against the reference model's shadow memory. Both
levels are built with coverage in ``make test``, and ``make coverage`` checks
the targets below on the data of those runs.

A test is named here by its place: ``unit/<folder>/<test>`` for a unit test
(with the directed phase in parentheses where there is one) and
``top/<case>`` for a top-level case.

Targets
-------

- 90% of the line points and 90% of the branch points of the RTL under
  ``rtl/``, summed over the slice. Bound checkers (``rtl/chk``) and all
  testbench code are outside the denominator. Nothing else is left out
  unless ``dv/coverage/exclusions.txt`` names it with a reason.
- Every cover point listed under Cover points is hit at least once.
- A target that is missed is recorded in the known-issues list as
  ``coverage/lines`` or ``coverage/cover_points``. The targets are not
  changed to fit a result.

What Verilator 5.052 counts with ``--coverage-line``:

- line points: each straight run of statements in an ``always``,
  ``initial`` or ``final`` block or a function, and each ``case`` item
  including ``default``. A continuous assignment has no line point.
- branch points: both arms of every ``if``, the implicit empty ``else``
  included, and both arms of every ``?:``

A point is covered when any instance, parameter set or run reached it once.
Verilator 5.052 does not count points inside a function that is called from
combinational logic (a ``case`` item evaluated every cycle reads 0), so an
uncovered point inside such a function is checked by hand against the tests
before it is taken as a gap.
Toggle and expression coverage are not part of the targets and are not
built, because they multiply the run time on the 512-bit data paths.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Feature
     - Tests
   * - reads, full-line writes, partial writes, stashes
     - ``top/reads``, ``top/writes``, ``top/partial_writes``,
       ``top/stashes``, ``unit/data_array/tb_sfl_data_array``
   * - same-line order from acceptance to commit
     - ``top/same_line_stream``, ``top/pick_table_full_sets``,
       ``unit/ingress/tb_sfl_ingress``
   * - secondary misses, target lists, fills
     - ``top/secondary_misses``, ``top/boundary_mshr_target_lists``,
       ``top/pick_fill_credit_edge``, ``top/pick_fill_write_hit_stream``,
       ``unit/mshr/tb_sfl_mshr``
   * - dirty victims, write-back buffer and tracker
     - ``top/dirty_victims``, ``top/perf_stream_dirty``,
       ``top/boundary_wb_thresholds``, ``unit/wbb/tb_sfl_wbb``
   * - write-through and bypass
     - ``top/write_through``, ``top/bypass``, ``top/rr_max_quota``
   * - backpressure on every channel, response credits
     - ``top/backpressure``, ``unit/stash_rsp/tb_sfl_stash_rsp``,
       ``unit/axi_master/tb_sfl_axi_master``
   * - AXI read and write errors, stray beats
     - ``top/axi_errors``, ``top/err_axi_targets_under_load``,
       ``top/err_fetch_error_meets_maint``, ``top/rr_stray_beat``,
       ``unit/axi_master/tb_sfl_axi_master``,
       ``unit/axi_master/tb_sfl_axi_master_id3``
   * - reset in mid-traffic, access in the first cycle after reset, flits
       driven while the logic is in reset
     - ``top/rr_reset_mid_traffic``, ``top/reset_alone``,
       ``top/reset_first_cycle``, ``top/reset_flits_in_reset``
   * - reset while each maintenance command runs
     - ``top/reset_mid_maint``
   * - registers, reset values, PSLVERR, commit handshake
     - ``top/apb_reset_values``, ``top/apb_sweep_under_traffic``,
       ``top/apb_mixed_fields_under_traffic``, ``unit/regs/tb_sfl_regs``,
       ``unit/regs/tb_sfl_regs_ce_clear``
   * - configuration commit under traffic, commit bubbles
     - ``top/commit_under_traffic``, ``top/exact_reconfig``,
       ``top/perf_commit_bubbles``
   * - replacement exactness with one request in flight
     - ``top/exact_srrip``, ``top/exact_learned``, ``top/exact_dueling``,
       ``top/exact_reconfig``
   * - eligibility, classes, rankings, bypass decision
     - ``unit/victim_sel/tb_sfl_victim_sel``
   * - occupancy, miss counters, dueling selectors, forwarding
     - ``unit/partition_ctrl/tb_sfl_partition_ctrl``,
       ``unit/partition_ctrl/tb_sfl_quota_pipe``,
       ``top/duel_sel_saturation``, ``top/quota_reserved_victim_rules``,
       ``top/quota_max_back_to_back``, ``top/quota_min_owner_change``,
       ``top/quota_tag_ue_same_cycle``, ``top/quota_tag_ue_own_miss``,
       ``top/quota_duel_back_to_back``
   * - predictor lookup, training, flush, ECC
     - ``unit/predictor/tb_sfl_predictor``, ``top/predictor_entry_saturation``
   * - sampler expiry, match, replacement, rotation, row upsets
     - ``unit/predictor/tb_sfl_sampler``
   * - maintenance commands, refusal, clean completion, way disable,
       scrubber
     - ``top/maint_clean_inval``, ``top/perf_way_disable``,
       ``top/way_disable_victim_rules``, ``top/dr11_scrub_after_reset``,
       ``top/wb_error_at_done``, ``top/inval_meets_read``,
       ``unit/maint/tb_sfl_maint``,
       ``unit/maint/tb_sfl_maint_full``, and
       ``unit/tag_pipe/tb_sfl_tag_pipe_wb_scarce``, which leaves one
       write-back entry so that maintenance retries for want of one
   * - tag and data ECC, poison
     - ``unit/tag_pipe/tb_sfl_tag_pipe``,
       ``unit/data_array/tb_sfl_data_array``, ``top/axi_errors``,
       ``top/err_write_over_ecc``, ``top/err_tag_error_during_fetch``, and
       the cases under ECC and poison below
   * - mesh protocol errors
     - ``top/mesh_protocol_errors``, ``top/err_mesh_credit_orphan``,
       ``top/reset_first_cycle``, ``unit/ingress/tb_sfl_ingress``
   * - error records and interrupt
     - ``unit/regs/tb_sfl_regs``, ``top/err_axi_targets_under_load``,
       ``top/err_mesh_credit_orphan``, and the soak
   * - shared blocks (FIFO, arbiter, age matrix, RAM wrappers, SECDED)
     - ``unit/fifo/tb_sfl_fifo``, ``unit/arb/tb_sfl_rr_arb``,
       ``unit/age_matrix/tb_sfl_age_matrix``, ``unit/ram/tb_sfl_ram``,
       ``unit/ram/tb_sfl_ram_macro``, ``unit/secded/tb_sfl_secded``
   * - every feature at once under mixed traffic, a mid-traffic reset and
       injected ECC errors, with the invariants below
     - ``top/soak_1`` to ``top/soak_6``, with ``top/soak_wb_error_window``
       and ``top/soak_replaced_way`` for the rare branches of its checks
   * - throughput, latency and bandwidth targets
     - ``top/perf_hit_throughput``, ``top/perf_read_hit_latency``,
       ``top/perf_stream_miss``, ``top/perf_stream_dirty``,
       ``top/perf_way_disable``

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Case
     - Tests
     - Cover points
   * - a mask commit while a miss holds a victim in a way the commit removes
     - ``top/commit_removes_reserved_way``, also reached by
       ``top/commit_under_traffic``
     - ``cov_commit_removes_reserved_way``
   * - a write hitting a line in the cycle its way is walked for disable
     - ``top/way_disable_write_race``, ``top/perf_way_disable``
     - ``cov_write_hit_on_walked_way``, ``cov_write_hit_on_disabling_way``
   * - ETR saturation at -8 with ties, and the sign tie
     - ``unit/victim_sel/tb_sfl_victim_sel`` (directed "etr -8 tie",
       "etr sign tie", "all at -8"), ``top/exact_etr_negative_ties``
     - ``cov_victim_etr_neg8_tie``, ``cov_victim_etr_sign_tie``,
       ``cov_pipe_etr_decay_floor``
   * - a predictor flush during a sampler training update
     - ``unit/predictor/tb_sfl_predictor`` (``case_flush``),
       ``top/dr10_flush_during_training``
     - ``cov_pred_flush_during_train``, ``cov_pred_train_dropped``
   * - an uncorrectable tag error during victim search
     - ``unit/tag_pipe/tb_sfl_tag_pipe`` (random tag errors),
       ``top/ecc_victim_ue_srrip``, ``top/ecc_victim_ue_learned``,
       ``top/err_tag_ue_masked_victim`` (a higher damaged way taken while a
       lower one outside the mask is handled). The soak cases also inject tag
       UEs under traffic.
     - ``cov_tag_ue_victim_search``, ``cov_pipe_tag_ue_dec2``
   * - a read reaching P3 in the cycle its fetch's R beat is accepted on AXI,
       one cycle before or one after, with the R FIFO empty or with beats
       waiting ahead of it
     - ``top/timing_join_read``
     - ``cov_mshr_join_closed_by_push``, ``cov_pipe_mshr_join``
   * - the same for a partial write
     - ``top/timing_join_partial``
     - ``cov_mshr_join_closed_by_push``, ``cov_pipe_mshr_join``
   * - a clean by set and way of a dirty line and an invalidate by address
       granted the issue slot next to data-array stalls
     - ``top/timing_maint_single_ops``
     - ``cov_ingress_maint_grant_stall``,
       ``cov_ingress_maint_grant_after_stall``, ``cov_data_stall_req``
   * - a whole-slice clean and a way flush-and-disable walking under
       data-array stalls
     - ``top/timing_maint_walks``
     - ``cov_ingress_maint_grant_stall``,
       ``cov_ingress_maint_grant_after_stall``, ``cov_data_stall_req``
   * - a request to a dirty victim sent 1 to 5 cycles after the miss that
       evicts it, with the victim's B response across the request's P1 to
       P3, and the freed tracker entry taken at once by another victim
     - ``top/lookup_victim_b_window``, and ``top/lookup_victim_stalls``
       beside data-array stalls and withheld response credits
     - none of its own
   * - stashes, writes and reads in flight across a commit that changes the
       stash partition, the override and the way masks
     - ``top/lookup_stash_commit``
     - none of its own
   * - runs of hits to one line while the hit-response and fill-response
       queues fill and drain
     - ``top/lookup_rsp_queue_hits``
     - none of its own
   * - misses in consecutive cycles at the exact edge of a minimum or maximum
       quota, with an uncorrectable tag decrement in the same commit as an
       increment, and leader misses moving a selector across 512
     - ``top/quota_max_back_to_back``, ``top/quota_min_owner_change``,
       ``top/quota_tag_ue_same_cycle``, ``top/quota_tag_ue_own_miss``,
       ``top/quota_duel_back_to_back``
     - none of its own
   * - the one MSHR or tracker entry freed at every cycle from 24 before to
       24 after the acceptance of the oldest request waiting for one
     - ``top/starve_mshr_offsets``, ``top/starve_tracker_offsets``
     - none of its own
   * - the same, with an older request that an ordering rule keeps from the
       class until younger ones already wait, freed around its release
     - ``top/starve_older_mshr_line``, ``top/starve_older_mshr_wdata``,
       ``top/starve_older_tracker_line``, ``top/starve_older_tracker_wdata``
     - none of its own
   * - ten waiters of one class freed one entry at a time, each entry freed
       0 to 11 cycles after the previous waiter's AXI request, beside
       acceptances in most cycles
     - ``top/retime_chain_mshr``, ``top/retime_chain_tracker``
     - none of its own
   * - way masks changed every 40 to 160 cycles while misses need dirty
       victims, with quotas at their edges and a way flush-and-disable
     - ``top/retime_commit_victims``
     - ``cov_commit_removes_reserved_way``, ``cov_part_max_by_forward``,
       ``cov_part_min_by_forward``
   * - write hits, held writes, fills and reads of their own lines in one way
       bank at full rate
     - ``top/retime_bank_same_way``
     - ``cov_data_stall_req``, ``cov_ingress_fill_port_stall``

Re-timed chains
~~~~~~~~~~~~~~~

The cases in ``dv/top/sfl_top_timing_cases.cpp`` exercise the two chains
that were registered for timing: the P3 join check against the AXI R
handshake, and the maintenance grant next to a data-array stall.

The join cases hold the R beat of a read miss in memory and place a second
request for the line so that it reaches P3 at a chosen offset from the beat's
R handshake (``axi_rvalid`` and ``axi_rready``). Both cycles are taken at the
ports, and P3 is taken as the acceptance cycle plus 5, the shortest path the
pipeline allows (request table and ready vector written at acceptance, then
pick and P0 to P3). We sweep offsets -6 to +6 three times with the R FIFO
empty. Then every response credit is spent, so that the fill-response queue
fills and two beats wait in the R FIFO ahead of the line's beat, and six
offsets from -20 to +40 are run that way.

- A joined read is answered one cycle after the first read, and a joined
  partial write completes before the fill. A retried request is answered
  several cycles after the fill lands.
- A fetch stops taking targets two cycles after the R handshake, so a
  request at offset +2 or later must retry. One at offset -2 or earlier must
  join, because P3 may come up to three cycles later than the shortest path.
  Joins and retries must split at one offset.
- Responses are compared with the reference model and the data checker, the
  line's tag and data are read back through the backdoor against the model,
  and each line must be read from AXI exactly once.

The maintenance cases run traffic at full rate over 64 lines in way 0, three
requests in four being partial write hits, so the pipeline stalls in about 7%
of the cycles. ``top/timing_maint_single_ops`` writes a clean by set and way
of a dirty way-0 line and an invalidate by address of another at 48
successive offsets. The clean must write the line back exactly once with the
model's data and must not report done while the harness holds its B. The
invalidate must write nothing and drop the line. ``top/timing_maint_walks``
adds 640 dirty lines in way 0 and runs two ``CLEAN_ALL`` commands and a
``WAY_DISABLE`` of way 0 at 50% load, each with one B held. Every dirty line
outside the traffic must be written back exactly once with its latest data,
and a traffic line at most once. The disable must end within 10,000 cycles
with ``WAY_STATUS`` reading the way disabled. ``MAINT_STATUS`` must read
``CACHE_DONE`` alone after every command, and both cases end with the
whole-slice clean, the memory comparison and the occupancy check.

Results at seed 1 on the 2,048-set build, each case run from the harness
binary built by ``make -f dv/top/top.mk`` with coverage.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Case
     - Result
     - Notes
   * - ``top/timing_join_read``
     - pass
     - Reads at offsets -20 to +1 joined and reads at +2 to +40 retried, the
       backlogged ones included. ``cov_mshr_join_closed_by_push`` hit 3
       times. On RTL without the registered join the case fails, because
       backlogged reads at +4 to +40 join.
   * - ``top/timing_join_partial``
     - pass
     - the same split for partial writes, and the same failure on RTL
       without the registered join
   * - ``top/timing_maint_single_ops``
     - pass
     - 96 commands beside 9,738 requests, 1,195 stall cycles,
       ``cov_ingress_maint_grant_stall`` hit 12 times and
       ``cov_ingress_maint_grant_after_stall`` 20 times
   * - ``top/timing_maint_walks``
     - pass
     - each ``CLEAN_ALL`` done about 65,600 cycles after its command, the
       disable in 4,499 cycles, 210 stall cycles, the two grant cover points
       hit 11 and 141 times

P1 lookups of the write tracker and the stash override
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases in ``dv/top/sfl_top_lookup_cases.cpp`` aim at the windows in which
the write tracker's P1 lookup, the stash override in P1 and the writes into
the response queues can go wrong.

The two victim cases give partition 1 way 0 alone, with SRRIP forced and
bypass off, so that a miss of that partition always evicts the line in way 0
and the victim is known before the miss is sent.

- ``top/lookup_victim_b_window`` runs 50 rounds. Each writes a line A into
  way 0, evicts it with a full-line write or stash of another line, and
  sends a read, full-line write, partial write or stash of A 1 to 5 cycles
  after the miss. The memory latency of the round is 0 to 9 cycles, which
  puts the B response of A's write-back 6 to 18 cycles after the request to
  A is accepted, across its first P1 to P3 and its retries. A second set
  does the same with lines C and D, with D sent so that its P3 comes 0 to 5
  cycles after A's B, when A's tracker entry, the only one live, is again
  the lowest free entry. A request to C follows D.
- ``top/lookup_victim_stalls`` runs 60 such rounds beside partial write hits
  to 48 lines in way 0 at 60% load, whose P7 writes meet later P4 reads and
  stall the pipeline. Every response credit is withheld for the first 10 to
  50 cycles of a round and half of them after that, so the round's requests
  also retry for want of a hit-response slot.

Each round is compared with the reference model after its fills have
landed: the four responses, the AXI reads and writes of the four lines, and
their tags, dirty bits, partitions and data through the backdoor. Requests
to different lines of one set may commit in either order, for example when
the older one retries for want of a hit-response slot. A round that does not
match the model in acceptance order is therefore compared with either pair
swapped, and fails if no order matches. At least half of the rounds must
commit in acceptance order, and a read of A must be answered after A's B.
A missed tracker match would also show as an AR or AW of a line while
another AXI transaction of it is outstanding, which the harness fails.

``top/lookup_stash_commit`` uses three configurations that differ in
``STASH_PARTITION``, ``STASH_OVERRIDE`` and the way masks of partitions 3, 5
and 7. They are chosen so that in an empty set each mix of a partition from
one configuration and masks from another puts the line in a different way or
partition. Each of 30 rounds sends 24 requests, each to an empty set
(stashes of mesh partition 7, full-line writes of partition 3 and reads of
partition 5), and writes ``COMMIT`` 0 to 14 cycles into the stream. Every
line must be in the way and partition that the model gives under the
configuration before the commit or the one after it, with the model's dirty
bit and data. A request accepted after ``COMMIT_PENDING`` reads 0 must be
placed by the one after.

``top/lookup_rsp_queue_hits`` sends runs of four requests to one of 12
resident lines (read, partial write, read, stash) at full rate, beside read
misses of lines never used again at a rate of 0.15. Response credits are
withheld for 20 to 150 cycles and then granted for 10 to 60 cycles in every
cycle, in half of them or in a tenth, so the hit-response and fill-response
queues fill and drain, and an entry is often popped in the cycle after its
push. The data checker compares every read with the writes accepted before
it. The case fails unless the withheld credits held back the request
channel.

All four cases end with the whole-slice clean, the memory comparison and the
occupancy check.

Results at seed 1 on the 2,048-set build, each case run from the harness
binary built by ``make -f dv/top/top.mk`` (without coverage).

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Case
     - Result
     - Notes
   * - ``top/lookup_victim_b_window``
     - pass
     - all 50 rounds in acceptance order, A's B 6 to 18 cycles after the
       request to A, D's earliest P3 0 to 5 cycles after it. 44,836 cycles.
   * - ``top/lookup_victim_stalls``
     - pass
     - 45 rounds in acceptance order and 15 with a pair swapped, 6,421
       traffic requests, no request credit in 6,082 cycles. 57,221 cycles.
   * - ``top/lookup_stash_commit``
     - pass
     - 720 requests placed, 218 of them accepted after ``COMMIT_PENDING``
       read 0. Stashes took the configuration before the commit 134 times
       and the one after 226 times. 40,637 cycles.
   * - ``top/lookup_rsp_queue_hits``
     - pass
     - 2,180 hits in runs and 318 misses over 127 credit spells, at most 60
       requests waiting, no request credit in 15,696 cycles. 51,778 cycles.

The four cases also pass with Verilator start-up seeds 2 and 3. We have not
run them with coverage, so the cover points they reach are not counted here.

Back-to-back quota edges
~~~~~~~~~~~~~~~~~~~~~~~~

The cases in ``dv/top/sfl_top_quota_edge_cases.cpp`` send misses of one or
two partitions in consecutive cycles, each to a different set, with the
partition at the exact edge of a quota. The count that the first miss
commits in P3 decides whether the next one may take a line, so a quota check
that misses the change of the cycle before gives a wrong victim and a wrong
count.

Every burst is compared with the reference model once the slice is quiet,
a few hundred cycles apart. We check every response, the AXI reads and
writes, the tag, owner, dirty bit and data of every way of the burst's sets
through the backdoor, and ``OCCUPANCY``, ``MISS_COUNT`` and ``DUEL_SEL`` of
all 16 partitions. The model takes the burst in commit order. This is the
acceptance order unless the first tag write of each set, read through the
backdoor every cycle, shows another one. Requests must be accepted in
consecutive cycles, and none of the sets is sampled, so the predictor keeps
its reset value. Each case ends with the whole-slice clean, the memory
comparison and the occupancy check.

- ``top/quota_max_back_to_back`` holds ways 0 to 3 of 12 sets for partition
  2 and the rest for partition 0, whose mask is then cut to ways 0 to 3.
  Four more sets hold only lines of partition 3. Each of 36 rounds sets
  ``QUOTA.MAX`` of partition 2 to its occupancy plus 1 (plus 0 or 2 in one
  round in six) and sends 2 to 4 misses of partition 2 with random opcodes.
  In two rounds of three a miss of partition 0 is placed among them, which
  takes a line of partition 2 so that the next miss may grow again.
- ``top/quota_min_owner_change`` fills 24 sets with lines of partition 1 and
  sets its ``QUOTA.MIN`` to its occupancy less 1 or to its occupancy, in
  turn. The first request of a burst moves the owner's count, either a miss
  of partition 3 taking one of its lines or its own miss into an empty way
  of another set. Misses of partitions 2 and 3 follow in the next cycles
  into the sets holding most of its lines, and may take one only while the
  owner is above its minimum. 40 rounds.
- ``top/quota_tag_ue_same_cycle`` fills 24 sets with lines of partition 5
  and holds it at its maximum. Each round plants an uncorrectable error that
  keeps the valid bit and owner in one of its lines. The first request of the
  burst, a miss of partition 6 (which takes the damaged way, so one commit
  lowers partition 5 and raises partition 6) or a hit, handles it. Three
  misses of partition 5 follow into 16 sets of partition 7, and exactly one
  of them may grow it back to its maximum. 24 rounds.
- ``top/quota_tag_ue_own_miss`` does the same with a miss of partition 5
  itself as the first request, for 12 rounds.
- ``top/quota_duel_back_to_back`` runs set dueling with bypass off. A burst
  alternates a miss of a partition 0 to 3 in a leader set of partition 4,
  chosen to move its selector across 512, with a miss of partition 4 in a
  follower set whose learned and SRRIP victims differ. The selectors, miss
  counts and occupancy must match exactly. The selectors are not forwarded
  to the policy choice of the next cycle (Microarchitecture, Stalls and
  bypasses), and the specification fixes no victim with more than one
  request in flight, so a follower may take the victim of either policy and
  the case counts which. 30 rounds.

Results at seed 1 on the 2,048-set build, each case run from the harness
binary built by ``make -f dv/top/top.mk`` (without coverage).

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Case
     - Result
     - Notes
   * - ``top/quota_max_back_to_back``
     - pass
     - 68 bursts, 389 requests, 3 sent to memory at the maximum, all in
       acceptance order. Partition 2 grew again after losing a line in the
       same burst in 12 rounds. 49,088 cycles.
   * - ``top/quota_min_owner_change``
     - pass
     - 60 bursts, 548 requests, 46 misses written through or bypassed
       because the owner was at its minimum, and in 20 rounds the line the
       owner gained was taken back in the next cycles. 49,327 cycles.
   * - ``top/quota_tag_ue_same_cycle``
     - pass
     - 24 rounds, 736 requests, 25 misses of partition 5 sent to memory at
       its maximum. 46,285 cycles.
   * - ``top/quota_tag_ue_own_miss``
     - pass
     - 12 rounds, 688 requests, 16 misses of partition 5 sent to memory.
       42,549 cycles.
   * - ``top/quota_duel_back_to_back``
     - pass
     - 62 bursts, 75 follower misses. All 75 took the victim of the selector
       as it was before the leader miss of the cycle before. 45,108 cycles.

A build of the case file in which the model took each burst in reverse
order, standing in for a quota check that misses the change of the cycle
before, failed the first three cases on the same RTL. That build is not
committed. ``top/quota_tag_ue_own_miss`` checks that the count of a
request's own damaged way moves only after its victim search, because the
interface specification (Eligibility) takes the occupancy after every earlier
commit. The reference model applies that count after the search. We have not
run these cases with coverage.

Unit and part boundaries
~~~~~~~~~~~~~~~~~~~~~~~~

The cases in ``dv/top/sfl_top_boundary_cases.cpp`` aim at the boundaries
that are moved or registered for layout in the MSHR file, the ingress, the
data array and the tag pipeline with the write-back buffer. None of these
changes should be visible at the slice ports, so each case drives the slice
at the edge of a limit and checks the outcome there. Every response is
compared with the reference model taken in acceptance order, which is exact
here because the lines of different requests never compete for a way, and
the data checker and the final whole-slice clean, memory comparison and
occupancy check run as in every case.

- ``top/boundary_mshr_target_lists`` runs 40 rounds of 3 to 10 misses, each
  to an empty set and with its R beat held in memory. Every line but the
  last gets eight requests, the most a fetch takes (Parameters), behind a
  read or partial-write miss, mixing reads, partial writes, full-line writes
  and stashes, and then one or two more that must retry. A joined write
  keeps its flit in the write-data buffer until the fill, so a round sends
  at most 28 writes against the 32 write-data credits. In every third round
  the write-data flits are delayed. While the beats are held, every joined
  write must complete and nothing else may be answered. The beats are then
  released together, so the memory returns them in random order in
  consecutive cycles, and in every other round the response credits are
  withheld for 30 to 90 cycles so that fill responses back up into the R
  channel. The last line has two targets, and six more requests are sent to
  it in the cycles around its own beat, so they join or retry. Each line
  must be read once, with its tag, dirty bit and data as the model gives.
- ``top/boundary_maint_interleave`` keeps a request ready in every cycle
  with hits at full rate over 320 lines, so the issue slot passes between
  traffic and the maintenance engine. The targets of the commands are 192
  lines in the traffic's sets and in sets of their own. Traffic never
  writes them, so the model gives their write-backs and state exactly, and
  a tenth of the traffic reads the 64 targets that are only cleaned. The
  case writes 72 commands by address and by set and way (clean, invalidate
  and both), on targets made dirty again before every third one, with the
  B of a cleaned line held for 30 cycles after its W. Then a ``CLEAN_ALL``,
  a ``WAY_DISABLE`` and ``WAY_ENABLE`` of way 12 and a ``CLEAN_INVAL_ALL``
  run with every target dirty. Each command must end with ``CACHE_DONE``
  alone and not while the held B is in memory, must write back exactly the
  targets the model gives with the model's data, and must leave every
  target as the model holds it. A traffic line is written back at most once
  by the ``CLEAN_ALL``, and ``WAY_STATUS`` follows the disable and enable.
- ``top/boundary_data_walk`` fills every way of 32 neighbouring sets with a
  dirty line and sends three streams of hits at full rate. The first reads
  every way of each set in turn, every set of each way and then along
  diagonals, so that set and way both change every cycle (1,536 reads). The
  second writes a granule, a byte or random bytes of every line and reads
  the line in the next cycle, with a stash or partial write and another read
  after a third of them (1,537 requests). The third is 4,000 mixed hits, a
  quarter of them to the line of the request before. Every response must
  match the model, no AXI transfer may occur during the streams, and every
  line must hold the model's data afterwards.
- ``top/boundary_wb_thresholds`` checks the free-entry rule of a miss with a
  dirty victim. While maintenance has work, 8 tracker entries and 4
  write-back entries are kept for it (Microarchitecture, Write-backs and the
  write tracker). The interface specification gives no number for this, so
  the case takes the microarchitecture's. A mesh miss with a dirty victim
  must therefore proceed with one entry more than the kept number free and
  wait with exactly the kept number free, and with no maintenance it must
  proceed with one entry free and wait with none. Partition 1 may allocate
  into way 0 alone, so its full-line write into a set holding its dirty line
  evicts that line, and partition 2 has a maximum of 0, so each of its
  writes is a write-through that takes both entries. Write-throughs hold
  tracker entries with their B held in memory, or write-back entries with
  the W channel stopped. The maintenance is a ``WAY_DISABLE`` walk of way
  15, empty or, in a third kind of trial, with four dirty lines whose
  write-backs the walk has sent with their B held while it still has sets
  to visit. A miss that may proceed must complete within 64 cycles. One
  that must wait may not complete within 400 cycles, and must then complete
  once a single entry is freed (one B released or one W beat taken) while
  the walk still runs. The ten trials run twice, and every write-through
  and victim write-back is compared with the model, with ``OCCUPANCY``,
  ``MISS_COUNT`` and ``DUEL_SEL`` at the end.

A build of the case file with the targets per fetch set to 7 and the kept
entries set to 7 and 5 failed the first and the last case on the same RTL,
so those checks can fail. That build is not committed. The walk's own
write-back entries are not counted, because with W stopped its AWs do not
show at the ports.

Results at seed 1 on the 2,048-set build, each case run from the harness
binary built by ``make -f dv/top/top.mk`` (without coverage).

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Case
     - Result
     - Notes
   * - ``top/boundary_mshr_target_lists``
     - pass
     - 40 rounds, 2,407 requests, 259 fetches. The held R beats took up to
       71 cycles to drain, and the requests around a fill were accepted
       from 52 cycles before its R handshake to 5 after. 44,455 cycles.
   * - ``top/boundary_maint_interleave``
     - pass
     - 72 commands beside 80,425 traffic requests. ``CLEAN_ALL`` done
       65,678 cycles after its command, ``WAY_DISABLE`` 4,113 and
       ``CLEAN_INVAL_ALL`` 65,733. 184,543 cycles.
   * - ``top/boundary_data_walk``
     - pass
     - 1,536 walk reads accepted in 1,722 cycles, 1,537 requests of the
       second stream in 1,537 cycles and 4,000 mixed hits in 4,064.
       43,138 cycles.
   * - ``top/boundary_wb_thresholds``
     - pass
     - every trial on its side of the threshold in both passes. A waiting
       miss completed 11 or 12 cycles after one entry was freed, and the
       walk sent its four write-backs 21 cycles after the command.
       68,314 cycles.

The four cases also pass with Verilator start-up seeds 2 and 3. We have not
run them with coverage, so the cover points they reach are not counted here.

Issue pick and fill merges
~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases in ``dv/top/sfl_top_pick_fill_cases.cpp`` aim at the write-data
buffer read of a fill that merges joined writes, in the MSHR file, and at the
oldest-ready pick of the request table with the set interlock, retry wake-ups
and the maintenance share of the slot, in the ingress. Every response is
compared with the reference model taken in acceptance order. This is exact
because no set ever fills, so no line is evicted, and misses of one set change
only the way their lines land in. Cached lines are therefore looked up by line
rather than by way. The data checker and the final whole-slice clean, memory
comparison and occupancy check run as in every case, and a case that makes no
check fails.

- ``top/pick_fill_credit_edge`` holds the R beats of 5 to 10 fetches per
  round, gives each fetch 8 targets that are mostly partial writes, so that
  the joined writes take exactly the 32 write-data credits or run past them,
  and releases the beats together, in every other round after the response
  credits are spent.
- ``top/pick_fill_write_hit_stream`` runs write hits at full rate beside
  fetches of new lines with up to 8 targets each, returned out of order, with
  phases of withheld response credits and delayed write-data flits.
- ``top/pick_table_full_sets`` keeps the request table full with runs of
  requests on lines of four sets, and writes clean and invalidate commands by
  address of other lines in those sets.
- ``top/pick_retry_oldest_mshr`` fills the table with misses that find every
  MSHR busy, and releases one to four held beats at a time.
- ``top/pick_retry_oldest_tracker`` fills the table with write-throughs that
  find every tracker entry busy, and releases one to four held Bs at a time.

The credit-edge rounds require every joined write among the first 32 writes
to complete while the beats are held, and no read or retried request to be
answered then. The table case requires every request to be answered within
2,000 cycles of acceptance, which the harness watchdog also enforces, and
every command to end with ``CACHE_DONE`` alone within 2,000 cycles and with
the model's write-back. The interface specification (Data and ordering) gives
a freed fetch slot or tracker entry to the oldest request waiting for one.
It orders only the oldest, so the two retry cases require it to be among the
takers of the entries freed by each release, and count the takers younger
than the oldest as many. Their age bound in the harness is 8,000 cycles.

A case also fails if its stimulus missed its aim. The two fill cases must run
out of write-data credits, and they and the MSHR case must see ``RREADY`` low
with a beat shown and R beats out of AR order. The table case must hold 31 or
32 requests in three quarters of its traffic cycles, and the retry cases must
leave the mesh without a request credit in nine tenths of theirs.

Builds of the case file with a latency bound of 100 cycles, with 33 writes
taken as credited, and with the model taking one partial write in fifty after
the next request of its line each failed the cases they aim at, so those
checks can fail. These builds are not committed.

Results at seed 1 on the 2,048-set build, each case run from the harness
binary built by ``make -f dv/top/top.mk`` (without coverage).

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Case
     - Result
     - Notes
   * - ``top/pick_fill_credit_edge``
     - pass
     - 40 rounds, 3,587 requests and 18,085 checks. The held writes found no
       write-data credit in 3,514 cycles, ``RREADY`` fell in all 20
       backpressure rounds (1,958 cycles), and 189 R beats overtook an older
       AR. 47,852 cycles.
   * - ``top/pick_fill_write_hit_stream``
     - pass
     - 22,848 requests, 1,348 fetches and 82,610 checks. No write-data
       credit was left in 20,265 of the 40,309 stream cycles, ``RREADY``
       fell in 115, and 739 R beats overtook an older AR. 75,612 cycles.
   * - ``top/pick_table_full_sets``
     - pass
     - 25,485 requests and 90,351 checks. The table held at least 31
       requests in 38,529 of 40,000 cycles, the longest wait was 289
       cycles, and 63 commands ended at most 360 cycles after their write.
       75,463 cycles.
   * - ``top/pick_retry_oldest_mshr``
     - pass
     - 762 MSHRs freed in 240 releases, and the oldest waiting miss got one
       of them in every release judged. 6 went to a miss younger than the
       oldest as many waiting. 1,084 requests and 21,924 checks, 574 R beats
       overtook an older AR. 56,563 cycles.
   * - ``top/pick_retry_oldest_tracker``
     - pass
     - 601 tracker entries freed in 240 releases, and the oldest waiting
       write-through got one of them in every release judged. 2 went to a
       write-through younger than the oldest as many waiting. 919 requests,
       222 of them reads behind a write-through, and 8,369 checks. 46,000
       cycles.

The five cases give the same results with Verilator start-up seeds 2 and 3.
We have not run them with coverage.

Freed entries against the waiters' acceptance
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases in ``dv/top/sfl_top_starve_cases.cpp`` move the cycle in which one
MSHR or one write tracker entry frees across the acceptance of the requests
waiting for it. The interface specification (Data and ordering) gives the
freed entry to the oldest of them, whatever the cycle.

Each point starts from a reset, with ``POLICY_MODE`` 1 and every other
register at its reset value. Sixty-four holders, each in a set of its own,
take every entry of the class, and memory keeps all their R beats or B
responses. The oldest waiter A is accepted in cycle T and eight younger ones,
B1 to B8, in T+1 to T+8, each in another new set. Memory then lets exactly
one holder's beat or response through, with its handshake in cycle T+d. A
cycle here is the harness cycle in which the mesh flit is driven or the AXI
handshake is taken, so both lie on the same clock edge. Each case runs every
d from -24 to +24.

- ``top/starve_mshr_offsets`` uses read misses, so the class is the MSHRs.
- ``top/starve_tracker_offsets`` gives partition 5 a way mask of 0, so its
  full-line writes are written through and each holds a tracker entry until
  its B.

At every point the next AR, or the next AW in the tracker case, must be A's.
The point also checks that its scenario took place. The 64 holders must be
the only requests of the class on AXI and all still held, A and the Bs must
be accepted in their planned cycles, the one handshake must come in cycle
T+d, and the next request of the class must follow it within 2,000 cycles
with no second one in the next 200. A point that misses any of these fails.
Every beat and response is then released, and every response, AXI write and
cached line is compared with the reference model taken in acceptance order.
The cases read the set count from ``PARAMS``, so they also run on a 256-set
build (``TOP_DEFINES=+define+SFL_SET_BITS=8``).

Builds of the case file that freed the holder one cycle late, accepted the
waiters one cycle late or freed a second holder in the same cycle failed the
scenario checks at every point, so those checks can fail. These builds are
not committed.

Results at seed 1 on the 2,048-set build, each case run from the harness
binary built by ``make -f dv/top/top.mk`` (without coverage).

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Case
     - Result
     - Notes
   * - ``top/starve_mshr_offsets``
     - pass
     - the next AR was A's at all 49 points, at most 31 cycles after the
       freeing R handshake. 139,556 checks, 162,318 cycles.
   * - ``top/starve_tracker_offsets``
     - pass
     - the next AW was A's at all 49 points, at most 34 cycles after the
       freeing B handshake. 132,353 checks, 161,994 cycles.

Both cases also pass with Verilator start-up seeds 2 and 3, and on the
256-set build, where they take 83,302 and 82,978 cycles.

Older waiters released late
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sweep above has the oldest waiter queue first. Four more cases in the
same file cover the other order, in which younger requests wait for an
entry and an older request needs one of the same class only later, because
an ordering rule of the interface held it back until then. The older
request keeps its age, so from its release on it must get the next entry
that frees.

Each point again starts from a reset, and 64 holders take every entry of
the class. The older request O is accepted in cycle T and B1 to B8 in T+1 to
T+8, each in a set of its own, and every B needs an entry at once. O is
released in cycle R = T+40, and exactly one holder frees in cycle R+d, for
every d from -24 to +24.

.. list-table::
   :header-rows: 1
   :widths: 26 14 36 24

   * - Case
     - Class
     - O, and what holds it back until R
     - The Bs
   * - ``top/starve_older_mshr_line``
     - MSHRs
     - a read miss of a line whose write-through (partition 5, way mask 0)
       is on AXI with its B held. The read waits for the B. R is the B
       handshake.
     - read misses
   * - ``top/starve_older_mshr_wdata``
     - MSHRs
     - a partial write miss whose write-data flit the mesh holds back. The
       slice holds a write until its flit arrives. R is the flit.
     - read misses
   * - ``top/starve_older_tracker_line``
     - tracker entries
     - a write-through of partition 5 to a line whose bypass read has its R
       beat held. A write waits until a bypass read of its line has
       returned. R is the R handshake.
     - write-throughs of partition 5
   * - ``top/starve_older_tracker_wdata``
     - tracker entries
     - a write-through of partition 5 whose flit the mesh holds back
     - read misses into sets filled with dirty lines, so that each must
       write back its victim. They need no flit, so O's held flit does
       not stop them.

The ports do not show when a request retries, so we anchor the sweep at O's
release, which the ports do show. That the Bs wait first follows from the
rules: each B is accepted with every entry held and none freed before R+d,
and O cannot use an entry before R. The judgement at each point is:

- From O's release on, the next AR or AW of the class must be O's. The
  interface does not say whether a bypass read has returned with its R beat
  or with its response, so in ``top/starve_older_tracker_line`` O counts as
  released only from the cycle of the read's response.
- Before the release B1 is the oldest request that can use the entry, so the
  entry may go to B1. It may also be kept for O, since O keeps its age, but
  O's AR or AW must then still follow its release.
- No other B may go first at any point.

A point also checks that its scenario took place, as in the sweep above. The
holders and, where there is one, the transaction ahead of O must be on AXI
and held before T, O and the Bs must be accepted in their planned cycles,
O's release must come in cycle R and not before (the B or R handshake of its
line, or the one write-data flit after T), the one holder must free in cycle
R+d, and the next request of the class must follow it within 2,000 cycles
with no second one in the next 200. In ``top/starve_older_tracker_wdata`` no
B may send its AR before the freeing handshake, because a B that fetched
ahead of its write-back would not be waiting. Responses, AXI reads and
writes and cached lines are compared with the model after every point.

Builds of the case file that released O one cycle early, or did not hold
O's flit back, failed the scenario checks at every point, so those checks
can fail. These builds are not committed.

Results at seed 1 on the 2,048-set build, each case run from the harness
binary built by ``make -f dv/top/top.mk`` (without coverage).

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Case
     - Result
     - Notes
   * - ``top/starve_older_mshr_line``
     - pass
     - O's AR was first from d = -6 on, at most 21 cycles after the freeing
       R handshake, and B1's at d = -24 to -7. 139,832 checks, 166,726
       cycles.
   * - ``top/starve_older_mshr_wdata``
     - pass
     - O's AR was first from d = -8 on, at most 21 cycles after the freeing
       handshake, and B1's at d = -24 to -9. 139,589 checks, 163,048
       cycles.
   * - ``top/starve_older_tracker_line``
     - pass
     - O's AW was first from d = +5 on, at most 18 cycles after the freeing
       B handshake, and B1's at d = -24 to +4. The bypass read's response
       came 9 cycles after its beat, so B1 was allowed at d = 0 to +4.
       132,765 checks, 166,089 cycles.
   * - ``top/starve_older_tracker_wdata``
     - pass
     - O's AW was first from d = -2 on, at most 18 cycles after the freeing
       handshake, and B1's at d = -24 to -3. 346,118 checks, 438,529
       cycles.

At the points just before O's release where O went first, the slice kept
the freed entry for O for up to 8 cycles while B1 could have used it. The
interface allows that, because O is older. The four cases give the same
split with Verilator start-up seeds 2 and 3, and on the 256-set build, where
they take 87,710, 84,032, 87,073 and 359,513 cycles.

Acceptance, P3 commit and bank selects
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases in ``dv/top/sfl_top_retime_cases.cpp`` drive the three boundaries
that are being registered for layout: the request table's acceptance from
the mesh side, the victim result with the P3 commit, and the data array's
bank selects. None of them may change what the ports show, so each case
keeps the slice busy at the boundary and judges a rule that a result one
cycle early or late would break. Every read is checked by the data checker,
and every case ends with the whole-slice clean, the memory comparison and
the occupancy check, with the bound checkers on.

- ``top/retime_chain_mshr`` and ``top/retime_chain_tracker`` hold all 64
  MSHRs with read misses, or all 64 tracker entries with write-throughs of
  partition 5 (way mask 0), with their R beats or B responses kept in memory.
  Ten waiters W1 to W10 of the class are accepted in consecutive cycles and
  retry. Hits to 48 resident lines are then offered in 95% of the cycles,
  and 12 younger requests of the class arrive at a rate of 0.04. Memory
  keeps the waiters' and the younger requests' beats or responses too, so
  the only entries that free are the holders we release. The first holder
  is released at once and each next one d cycles after the AR or AW of the
  waiter before, for d = 0 to 11. Once W1 to Wi-1 have their AXI requests,
  Wi is the oldest request waiting for the class, so the one freed entry
  must be its (Data and ordering). The next AXI request of the class must
  therefore be Wi's, within 2,000 cycles, and no other may come before the
  next release. The case also fails unless all 120 releases were judged and
  a request was accepted in at least a quarter of the cycles after each AXI
  request of a waiter and before the next release.
- ``top/retime_accept_churn`` sends requests to 4 cached lines and to 8
  lines used by partition 5 alone, whose reads bypass and whose writes go
  through, so each such request waits for the bypass read or tracker entry
  of the one before. Misses to 2,140 background lines, 640 of them crowded
  into 16 sets, run with up to 96 outstanding, so fetches and dirty victims
  run short of MSHRs and entries. Memory answers in 200 to 400 cycles, with
  AWREADY at 0.5 and WREADY at 0.4. In alternate spells a response credit is
  withheld with a probability of 0.9, and in one spell in three a write-data
  flit is delayed with a probability of 0.6, so hit-response slots run out,
  the table fills and drains, and writes pair in their acceptance cycle or
  later. The
  case fails unless the mesh found no request credit in a tenth of the
  cycles and at least 2,000 reads were checked.
- ``top/retime_commit_victims`` fills 192 sets with dirty lines of
  partition 0 and sends misses of partition 1 into them, each to a line
  never used before, so every line of partition 1 in the cache was placed
  by one known request. A commit 40 to 160 cycles apart gives partition 1 a
  new mask of 3 to 8 ways, a new policy mode and bypass enable, sets
  ``QUOTA.MAX`` of partition 2 to its occupancy less 2 to plus 3 and
  ``QUOTA.MIN`` of partition 3 to its occupancy less 1 to plus 2 (the
  maximum is 0xFFFF in one commit in eight). Misses of partition 2 into 96
  sets holding 6 of its lines each, and of partition 4 into 48 sets full of
  partition 3, run beside them. Memory answers in 100 to 300 cycles
  with WREADY at 0.3, and a ``WAY_DISABLE`` of a random way runs after the
  20th commit and a ``WAY_ENABLE`` 6,000 cycles after it is done.
- ``top/retime_bank_same_way`` places 96 lines in way 3 and 32 in way 4 of
  the same sets through the masks of partitions 1 and 2, with SRRIP forced,
  and sends 24,000 hits to them at full rate, so the P7 writes meet the P4
  reads of later hits in their bank and are held. A third of the writes is
  followed at once by a read of its own line, and in one spell in four every
  hit is a partial write. Misses of partition 1 into other sets, three
  requests to each line (a read or partial write, then two partial writes),
  fill way 3 beside them, so the fill port and the write-data buffer port
  wait. In spells a response credit is withheld with a probability of 0.6
  and a flit delayed with a probability of 0.5.

In ``top/retime_commit_victims`` a line placed by partition 1 is found
through the backdoor when its response arrives, and is judged as follows.

- Its way must lie in the union of the masks from the configuration in force
  at acceptance to the last one committed before the response. A request
  accepted while ``COMMIT_PENDING`` may still read 1 counts from the
  configuration before (Configuration and commit). The owner must be
  partition 1.
- A request accepted after the ``WAY_DISABLE`` write and answered before
  the ``WAY_ENABLE`` write must not use the way. Once the disable is done,
  no set may hold a valid line in the way, which is scanned after every
  commit until the enable.
- Within one configuration, ``OCCUPANCY`` of partition 2 may not rise above
  its maximum or above the previous reading, whichever is higher, and that
  of partition 3 may not fall below its minimum or the previous reading,
  whichever is lower, while no walk runs (Eligibility).

In ``top/retime_bank_same_way`` the reference model then takes the hits in
acceptance order, which is exact because every request to the resident
lines hits and a hit sets the SRRIP age to 0 in any order. Every resident
line's tag, dirty bit, owner and stored data must match the model through
the backdoor, and 48 single misses into the resident sets follow, each
against the model's response, AXI read and write-back.

Builds of the case file that freed two holders at each release, judged each
placement by the mask at acceptance alone, or left every 50th write out of
the model failed the chain, commit and bank cases, so those checks can fail.
These builds are not committed.

Results at seed 1 on the 2,048-set build, each case run by ``make test
UNITS=none TOP_TESTS=1`` with ``TOP_RESULTS`` naming its result, so with
coverage. The cover points are counts from the same runs.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Case
     - Result
     - Notes
   * - ``top/retime_chain_mshr``
     - pass
     - all 120 releases gave the entry to the oldest waiter, its AR at most
       21 cycles after the R handshake. 376 acceptances in the 660 cycles
       after a waiter's AR, 67 younger misses. ``cov_pipe_starve_retry_mshr``
       hit 12 times. 41,428 cycles.
   * - ``top/retime_chain_tracker``
     - pass
     - the same for write-throughs, the AW at most 16 cycles after the B
       handshake, 214 acceptances in 660 cycles, 60 younger write-throughs,
       ``cov_pipe_starve_retry_wb`` hit 12 times. 40,936 cycles.
   * - ``top/retime_accept_churn``
     - pass
     - 11,500 requests in 39,281 cycles, no request credit in 28,980 of
       them, 5,867 reads and 5,633 completions checked. Retries for a
       hit-response slot 560 times and for a tracker entry 220 times, every
       MSHR busy in 34 cycles. 76,516 cycles.
   * - ``top/retime_commit_victims``
     - pass
     - 238 commits, 6,377 placements judged (2,117 outside the mask in force
       at acceptance), 621 lines not found, 1,526 placements judged against
       the disabled way and 38 scans of it, 13,345 AXI writes checked.
       ``cov_commit_removes_reserved_way`` hit 225 times,
       ``cov_part_max_by_forward`` 41 and ``cov_part_min_by_forward`` 49.
       79,115 cycles.
   * - ``top/retime_bank_same_way``
     - pass
     - 24,000 hits in 53,351 cycles, 1,532 fetches, 10,356 reads checked,
       all 128 resident lines and 48 single misses as the model gives.
       ``cov_data_stall_req`` hit 832 times and
       ``cov_ingress_fill_port_stall`` 69. 94,642 cycles.

The five cases give the same results with Verilator start-up seed 2, and
pass with ``--traffic-seed`` 1, 2 and 3. For ``top/retime_commit_victims``
the seeds 2 and 3 ran before the status checks after ``WAY_ENABLE`` were
added. Each case takes 10 to 30 seconds with coverage.

The ports do not show when a hold passes or a write is held, so the chain
cases anchor each release at the previous waiter's AXI request, and the bank
case relies on the cover points above for its stalls.

ECC and poison
--------------

The ECC cases run at the top level with errors planted through the test
backdoor (``dv/top/sfl_backdoor.h``), which flips bits in the RAM models
between clock steps and reads tag and data words without changing them. Every
case but ``top/ecc_scrub`` sends its requests one at a time, so the reference
model predicts each response, AXI read and write-back exactly, and the
counters are compared after every step. The model is told about an
uncorrectable tag word with the raw valid bit and partition field that the
backdoor reads, because the specification decrements the counter those raw
fields name. Poison planted in a line is added to the model's copy of the
line, or, under traffic, handed to the data checker for dirty lines only,
since a clean line can be dropped and fetched again without its poison.

A two-bit tag error can flip the valid bit or the partition field, and the
specification then moves the wrong counter. The cases that compare occupancy
with the tagged lines pick their injection seeds on spare invalid words first
and keep only seeds that leave valid, dirty and partition as they were, and
they check the fields again after each injection.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - What is checked
   * - ``top/ecc_tag_ce``
     - corrected ways on a hit, on a miss (invalid ways included) and on a
       dirty victim behave as if no error happened. Each corrected word is
       rewritten, ``CE_TAG_COUNT`` counts every corrected way of the
       operation, ``TAG_CE`` is not recorded, the interrupt follows
       ``IRQ_ENABLE``, and the counter clears on a write of any lane.
   * - ``top/ecc_tag_ue``
     - a dirty or clean line behind an uncorrectable word misses and is
       fetched again, with no write-back. The record holds set, way,
       ``DIRTY_LOSS`` and ``OCC_SUSPECT`` and reads 0 in the address fields.
       An invalid way records neither flag and moves no counter. With two
       damaged ways each operation handles the lowest, the record sets
       ``MULTIPLE``, and the second error sets ``OVERFLOW``. Writes and
       stashes to a lost dirty line complete.
   * - ``top/ecc_data_ce``
     - corrected data on a read hit, a partial write hit, a clean and a dirty
       victim. The line is rewritten after a read or write hit and left as it
       was after a clean, and ``CE_DATA_COUNT`` counts each granule.
   * - ``top/ecc_data_ue``
     - the granule is poisoned in the response and in the write-back
       (``WUSER``), recorded with line, set, way and granules (``MULTIPLE``
       for two), and stays poisoned until a write covers it whole.
   * - ``top/ecc_data_ue_traffic``
     - four requesters over six crowded sets. Dirty lines are poisoned at
       three idle points, and the data checker then expects exactly those
       granules poisoned in every read and write-back, up to a final
       ``CLEAN_ALL`` and a memory check. A line is left alone when a granule
       picked for it is already in error or poisoned, because two more
       flips there can read back as correctable.
   * - ``top/ecc_predictor``
     - a correctable and an uncorrectable error in each predictor copy sets
       ``STATUS.SRRIP_FORCE`` and records ``PRED_ECC`` with the entry index.
       From then on the whole slice runs SRRIP exactly as the model does,
       with the dueling selectors still, until the group is flushed and the
       force cleared by writing 1. An uncorrectable lookup uses
       ``PRED_RESET_VALUE``, which the case sets away from every entry.
   * - ``top/ecc_sampler``
     - the sampler has no check bits. Flipped entries are neither reported nor
       counted, and under SRRIP the slice stays exact against the model. The
       write counts of the sampler rows and of the predictor's training copy
       show that every access reached the sampler and made at most two
       training updates, with ``SAMPLER_DROPS`` still 0. After an invalidate
       of everything, a rotation and a flush of every group the learned
       policy is exact again. Last, newly damaged rows train the learned
       policy under eight requests at a time, with the same bounds, and the
       data checker and a final clean find every byte as written.
   * - ``top/ecc_scrub``
     - with ``SCRUB_INTERVAL`` at 2, a correctable tag word and a correctable
       data granule of idle resident lines are repaired within the bound
       below. A planted uncorrectable granule and tag word are recorded. An
       invalidated way, a disabled way and a way reserved by a held fetch are
       skipped for a whole pass, so none of the errors planted in them is
       recorded, and the held fetch does not stop the scrubber.
   * - ``top/ecc_victim_ue_srrip``, ``top/ecc_victim_ue_learned``
     - the requirements' corner case. A full set of dirty lines gets an
       uncorrectable word in the way that ranking would choose. The miss takes
       that way as the lowest invalid one with no write-back. In learned mode
       the same read would have been bypassed without the error. Then four
       requesters send traffic to the set with two damaged ways, after which
       no damaged word remains, the data checker agrees with memory after a
       clean, and every ``OCCUPANCY`` equals the valid tagged lines counted
       through the backdoor.
   * - ``top/dr9_stuck_tag_then_disable``
     - two stuck bits in one tag way. Each access to the set meets the error
       again and the counters follow the model. After ``WAY_DISABLE`` the set
       is accessed 40 times with no further error, no interrupt and occupancy
       equal to the model and to the tagged lines. After the stuck bits are
       cleared ``WAY_ENABLE`` gives a clean way back.
   * - ``top/ecc_multi_error``
     - a tag UE beside twelve correctable ways, and a data UE beside two
       correctable granules. Every correctable word or granule is counted,
       the record sets ``MULTIPLE``, and both ``ERR_STATUS`` bits are set. A
       tag CE elsewhere in the set does not set ``MULTIPLE`` on a data
       record. A tag UE and a data UE in one read hit record the tag error
       and set ``OVERFLOW``.
   * - ``top/ras_multiple_errors``
     - correctable errors counted beside an uncorrectable one in the same
       read. A tag UE between two correctable ways of a set with four lines
       adds 2 to ``CE_TAG_COUNT``, sets ``TAG_CE`` and ``TAG_UE`` and records
       the damaged way with ``MULTIPLE``, after which all three words read
       clean and the damaged way invalid. A data UE beside two correctable
       granules of the hit line returns memory's bytes with granule 1
       poisoned, adds 2 to ``CE_DATA_COUNT`` and records line, way and
       granule with ``MULTIPLE``. A lone UE of either kind records no
       ``MULTIPLE`` and counts nothing, and sixteen correctable ways of a
       full set add 16 to ``CE_TAG_COUNT`` and leave no record.
   * - ``top/tag_ue_masked_victim``
     - a miss of partition 1, whose mask holds only ways 8 to 15, in a full
       set with uncorrectable words in ways 2 and 10. The lowest damaged way
       is repaired to invalid, the miss installs in way 10, and the raw
       owners of both ways (partitions 0 and 2) lose one line each. In a
       second set the higher damaged way is invalid by its raw valid bit and
       moves no counter. Tag words through the backdoor, ``OCCUPANCY`` after
       every step, the record with ``MULTIPLE``, ``DIRTY_LOSS`` and
       ``OCC_SUSPECT``, and ``ERR_SET``.
   * - ``top/backdoor_self_check``
     - the backdoor itself. Its set count matches ``PARAMS``, and it refuses
       a row or way that does not exist. After 160 requests compared exactly
       over 20 lines in each of three sets, the tag and data words of those
       sets and of three sets picked at random read as the model holds them.
       An injected correctable tag and data error reads back correctable with
       the line unchanged, and the read hit that follows counts one of each
       and sets ``TAG_CE`` and ``DATA_CE``. A stuck tag bit reads
       correctable again after the repair and is counted on each of two
       reads, an injected UE reads uncorrectable, and the predictor and
       sampler injections are accepted.

The sampler checker holds its row rules on a shadow of the rows the sampler
wrote, not on the RAM read. Written entries are aged 1 to 127 when read, and
their times and partial tags are distinct. A row that reads back different
from its shadow is marked as upset until the next rotation, and only the rules
that hold on any row are kept for it. Each training update then still takes
the lowest expiring or matching entry alone, with that entry's index and age,
and only a pair from a marked row may train with distance 0. The upsets that
``top/ecc_sampler`` and the sampler unit test plant raise no assertion, while
a fault in the sampler's own row writes still does (M32 in Mutation testing).

Before each upset the sampler unit test compares the RAM row with the model
row, bit for bit, and then makes the same change to both. A wrong entry that
the sampler wrote into that row earlier therefore fails the test and never
becomes the model's expectation. The model clears an entry when it expires and
every entry at a rotation, as the sampler's row writes do, so the two rows
agree on the empty entries too.

The scrubber bound follows from the description of the scrub operation. An
operation checks every tag word of one set and the data line of one way, it
steps through the sets first, and one operation is issued per interval on an
idle slice. A tag word is therefore checked within 2^S intervals and a data
line within 16 x 2^S intervals. The case allows 64 cycles more for the
pipeline, which gives 4,160 cycles for a tag word and 65,600 cycles for a data
line at S = 11 with an interval of 2.

Results of ``make test`` at seed 1 on the 2,048-set build are below, and the
last ``.ci/run`` passed every one of these cases with no known issue listed.
On a 256-set build (``TOP_DEFINES=+define+SFL_SET_BITS=8``) the cases were
run only on earlier RTL, whose sampler could take more than one entry per
update. There ``top/ecc_sampler`` failed and the others passed, so
``top/ecc_sampler`` is not verified at 256 sets.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Case
     - Result
     - Notes
   * - ``top/ecc_tag_ce``, ``top/ecc_tag_ue``, ``top/ecc_data_ce``,
       ``top/ecc_data_ue``, ``top/ecc_multi_error``
     - pass
     - about 4,300 to 5,000 cycles each
   * - ``top/ecc_data_ue_traffic``
     - pass
     - 87 dirty lines poisoned, 3,000 requests, 722 memory writes checked
   * - ``top/ecc_predictor``
     - pass
     - 1,456 requests compared exactly
   * - ``top/ecc_sampler``
     - pass
     - 1,180 requests. Under SRRIP 300 requests over damaged rows gave 300
       sampler accesses and 256 training updates, and under the learned
       policy 480 requests gave 480 accesses and 441 updates, none dropped
   * - ``top/ecc_scrub``
     - pass
     - tag CE repaired after 2,176 cycles (bound 4,160), data CE after 11,344
       cycles (bound 65,600), data UE recorded after 11,000 cycles and tag UE
       after 2,090 cycles
   * - ``top/ecc_victim_ue_srrip``, ``top/ecc_victim_ue_learned``
     - pass
     - six directed rounds each, then 480 requests into the set
   * - ``top/dr9_stuck_tag_then_disable``
     - pass
     - 40 accesses to the set after the disable, no error and no interrupt

Errors at the top level
-----------------------

Every error rule of the interface specification (AXI4 master, Poison and ECC,
Mesh port, Maintenance, Errors and interrupt, Register map) has a top-level
case. The rules below are checked by the ``err_`` cases in
``dv/top/sfl_top_err_cases.cpp``, which compute their expected values from
the specification and the reference model. The two traffic cases run four
requesters on lines of their own beside the directed requests, with no other
error source, so every recorded error is one the case planted.

.. list-table::
   :header-rows: 1
   :widths: 40 24 36

   * - Rule
     - Case
     - What is checked
   * - An uncorrectable way taken as a victim before an operation handles
       it (the requester's mask leaves out the lowest damaged way) loses its
       line, so the owner its raw fields name loses one line of occupancy
     - ``top/err_tag_ue_masked_victim``
     - four rounds of one request alone, read, full-line write, stash and
       partial write. Response, AXI traffic and every counter against the
       model, ``OCCUPANCY`` against the tagged lines, and the record of the
       lowest way with ``MULTIPLE``, no second record afterwards
   * - Reads joined to a failed fetch get status 1 and the line as merged up
       to their place. Joined writes and stashes keep their completion. The
       installed line is poisoned wherever no write covered a granule whole
     - ``top/err_axi_targets_under_load``
     - six failed fetches with seven targets each, the primary a partial
       write or a read, every response compared exactly, then the line read
       back with status 0
   * - A failed bypass fetch poisons every granule of each read joined to
       it. A write behind it does not join and takes its own outcome
     - ``top/err_axi_targets_under_load``
     - three rounds in a partition with a maximum of 0
   * - ``EXOKAY`` on R or B is an error like ``SLVERR`` and ``DECERR``, and
       the record holds the response
     - ``top/err_axi_targets_under_load``, the soak (a fifth of its AXI
       errors)
     - the record's line, ID and ``RESP``. ``WB_ERROR`` after a clean whose
       write-back got ``EXOKAY``
   * - A request sent with no credit left is dropped and recorded with line,
       ID and opcode. The write-data flit of such a write belongs to no
       request, and so does a flit sent with no write waiting. Both are
       dropped, recorded with the flit's ID, and the credit comes back
     - ``top/err_mesh_credit_orphan``
     - six rounds under traffic, each dropped request sent when the traffic
       has used every request credit. The record and its overflow, the interrupt, no response to the dropped
       request, the credit count at the end, and memory's value of each
       line read back
   * - A write-data flit with the wrong ID is recorded with the ID it
       carried, and its data is used
     - ``top/err_mesh_credit_orphan``
     - the record's ``ERR_ID`` under traffic, the data through the data
       checker
   * - A response credit granted while 255 are unspent is recorded as
       ``MESH_RSP_CREDIT``
     - ``top/err_mesh_credit_orphan``
     - the record under light traffic, with ``OVERFLOW`` allowed since every
       further grant is an error too. This step comes last, because the
       harness counts more credits than the slice holds from then on.
   * - ``PSLVERR`` for unaligned, unmapped and read-only addresses, with no
       effect, and none for a W1C register
     - ``top/err_mesh_credit_orphan``
     - the same rules as ``top/apb_reset_values``, under traffic
   * - A stray beat records its channel and its response
     - ``top/err_axi_targets_under_load``
     - an R beat with ``SLVERR`` and a B beat with ``EXOKAY``, after the
       traffic

Results of ``make test`` at seed 1 on the 2,048-set build are below. On a
256-set build (``TOP_DEFINES=+define+SFL_SET_BITS=8``) the three cases were
run only on RTL without the decrement of a damaged victim's raw owner, where
they gave the same results as the 2,048-set build on that RTL.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Case
     - Result
     - Notes
   * - ``top/err_tag_ue_masked_victim``
     - pass
     - ``OCCUPANCY[3]`` falls to 14, 13, 12 and 11 over the four rounds.
       Without the decrement of a damaged victim's raw owner it stays at 15
       and the case fails.
   * - ``top/err_axi_targets_under_load``
     - pass
     - 61 directed responses compared exactly beside about 6,300 requests
       of traffic, then the stray beats
   * - ``top/err_mesh_credit_orphan``
     - pass
     - four dropped requests, four orphan flits, a flit with a wrong ID, the
       APB errors and a response credit past the limit, each with its
       record, beside about 5,300 requests

The cases in ``dv/top/sfl_top_closure_cases.cpp`` add errors that coincide,
register accesses under traffic and resets during maintenance. Their expected
values come from the specification, with the data checker and the harness's
AXI memory behind every response and write-back.

.. list-table::
   :header-rows: 1
   :widths: 40 24 36

   * - Rule
     - Case
     - What is checked
   * - A fetch that gets an AXI read error installs its line poisoned where no
       merged write covered a granule whole. Memory poison is not an error, so
       a data error planted in that line afterwards is recorded alone
     - ``top/err_fill_error_then_ecc``
     - three rounds, one per error response. A correctable granule and an
       uncorrectable one in the written granules, then a read hit: the
       poison of the response, ``CE_DATA_COUNT`` of 1, the ``DATA_UE`` record
       with line, set, way, ``GRANULES`` of the planted granule only and
       ``MULTIPLE``, and the corrected granule rewritten. A second read hit
       records nothing.
   * - An uncorrectable granule under a stash. The stash writes every granule
       whole without reading the old line, so nothing is recorded and the
       line carries the stash's poison only
     - ``top/err_fill_error_then_ecc``
     - the read after the stash, the stored granules, the write-back of a
       ``CLEAN_ADDR`` (data, poison and strobe), and ``ERR_STATUS`` and the
       record empty
   * - A tag error in the way of a fetch that gets an AXI read error, planted
       while its R beat is held. The fill writes only the data
     - ``top/err_fill_error_then_ecc``
     - two rounds each of a correctable and an uncorrectable word. A
       correctable word changes no outcome and is counted exactly once, by
       the read after the fill. An uncorrectable word loses the line with its
       merged writes: the read fetches memory's value, and ``TAG_UE`` comes
       behind the fetch's record with ``OVERFLOW``. No damaged word is left,
       and ``OCCUPANCY`` equals the tagged lines.
   * - Several recorded errors at once keep one of them with ``OVERFLOW``.
       Writing 1 to ``ERR_INFO.VALID`` clears record and overflow, and the
       next error is recorded afresh
     - ``top/err_record_overflow_traffic``
     - a stray R beat, a stray B beat and an unknown opcode driven in one
       cycle on an idle slice, three rounds, the unknown opcode left out of
       the second. Then eight rounds beside four requesters: two unknown
       opcodes, the record and its overflow, a write of 0 to ``VALID`` that
       changes nothing, the clear (address, set and ID read 0 too), ``ERR_STATUS``
       cleared bit by bit and by byte lane, the interrupt against
       ``IRQ_ENABLE``, and a third error recorded without ``OVERFLOW``
   * - ``PSLVERR`` for every unmapped and unaligned address and every
       register whose fields are all read-only, none for a writable one,
       byte lanes, reserved bits, and refusal of a command while its class
       runs
     - ``top/apb_sweep_under_traffic``
     - beside four requesters: every word address read, every unmapped one
       and three unaligned offsets of every mapped one written, then every
       read-write register unchanged. Every read-write register written four
       times with random data under random lanes and read back, each value
       expected from a shadow kept from the reset value, and every one read
       again after each pass. Two commit
       writes back to back leave ``COMMIT_PENDING`` clear 8 cycles after the
       second. A ``MAINT_CMD`` write without lane 0 starts nothing. During a
       ``CLEAN_ALL`` every other cache code and every reserved code is
       refused with ``MAINT_CMD`` kept, a ``PRED_FLUSH`` runs beside it, and a
       ``SAMPLER_ROTATE`` during the flush is refused.
   * - ``MAINT_STATUS.WB_ERROR`` is set by an error B on any write to memory,
       traffic's included, while a clean or a way flush-and-disable runs, and
       the command still completes. The bit clears when a cache command is
       accepted and by writing 1
     - ``top/err_wb_error_during_walks``
     - beside four requesters: a ``WAY_DISABLE`` whose dirty line gets an
       error B (record, ``WAY_STATUS``), the bit kept through a write of
       ``CACHE_DONE`` alone and cleared when a ``CLEAN_ALL`` is accepted, then
       that ``CLEAN_ALL`` with the way disabled and a write-through (a
       partition with a maximum of 0) that gets an error B while it walks.
       Last, an error B with no clean running leaves the bit clear, and
       ``WAY_ENABLE`` gives the way back
   * - A reset drops every command, and the maintenance registers, way state
       and sampler key return to their reset values
     - ``top/reset_mid_maint``
     - every code from 0x1 to 0xD written under traffic, then a reset: a
       clean of one line aimed at a dirty line whose B is held, a walk 20
       cycles to a quarter of the set count in cycles in, a predictor flush 10 to 110 cycles in, and any other
       command one to three cycles after its write. In the first cycle after reset
       the maintenance registers, ``WAY_STATUS``, ``SAMPLER_KEY``, the error
       registers and an occupancy read their reset values. A command during
       the sweep is refused. After the sweep the same command is accepted
       and completes, a disable and enable leave every way enabled, and a
       rotation moves the key to 1. Then, with traffic stopped and the
       scrubber and rotation on, four second resets during the sweep or while
       its credits are being returned: the intervals read 0, the sweep meets
       its bound, and exactly 32 credits of each kind come back. A commit
       written during the sweep clears ``COMMIT_PENDING`` within 8 cycles and
       takes effect (a partition given a maximum of 0 writes through).
   * - ``CE_TAG_COUNT`` counts every corrected way of an operation and
       saturates. The counters clear on a write with any byte lane enabled
     - ``top/err_ce_count_saturation``
     - a stuck bit in every tag word of eight full sets and 6,000 hits on
       them: the count reads 0xFFFF, ``TAG_CE`` is set and not recorded, the
       interrupt rises only once ``TAG_CE`` is enabled, a write with no byte
       lane leaves the count, a write of lane 3 clears it, and one read of a
       set counts 16

Results at seed 1 on the 2,048-set build, each case run from the harness
binary built by ``make -f dv/top/top.mk`` (without coverage).

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Case
     - Result
     - Notes
   * - ``top/err_fill_error_then_ecc``
     - pass
     - The stash over a fresh uncorrectable granule recorded nothing in all
       three rounds. Both correctable tag words were corrected and counted
       once by the read after the fill. Both uncorrectable words were found
       by that read, so the line was lost with its merged write and fetched
       again. 39,812 cycles with the final clean.
   * - ``top/err_record_overflow_traffic``
     - pass
     - an ``AXI_STRAY`` record with ``OVERFLOW`` in each of the three
       rounds, then eight rounds beside about 7,700 requests
   * - ``top/apb_sweep_under_traffic``
     - pass
     - 918 unmapped word addresses, 57 read-only registers, 164 lane writes
       (138 of them keeping a lane) and 164 reads after the passes, and 14
       refused codes beside about 40,000 requests
   * - ``top/err_wb_error_during_walks``
     - pass
     - the disable's error B came 108 cycles after the command write, the
       write-through's 3,249 cycles into a ``CLEAN_ALL`` of 62,290 cycles,
       beside about 37,000 requests
   * - ``top/reset_mid_maint``
     - pass
     - the reset met codes 0x1, 0x3, 0x4, 0x6 to 0xA and 0xC running. Codes
       0x2, 0x5, 0xB and 0xD were reset one to three cycles after their
       write, since they can end within a few cycles and the harness cannot
       see them busy without a read. About 100,000 requests over 286,000
       cycles.
   * - ``top/err_ce_count_saturation``
     - pass
     - 6,000 hits over 128 lines, no fetch

The six cases and ``top/ecc_predictor`` also pass on a 256-set build
(``TOP_DEFINES=+define+SFL_SET_BITS=8``, seed 1), where ``MAINT_ARG.SET`` is
8 bits wide and ``PARAMS`` reads 0x06401008. In ``top/reset_mid_maint`` the
reset point of a walk scales with the set count, so a way disable is still
running when the reset comes at 256 sets.

The harness drives the three errors of ``top/err_record_overflow_traffic`` in
one cycle at its ports, but cannot see whether they reach the error record in
one cycle, so the case checks the rule that holds either way.
``unit/regs/tb_sfl_regs`` still drives two sources into one cycle at the
record itself. The harness cannot use up the write-data credits under
traffic on purpose, so a write-data flit sent with no write-data credit is
driven only during the initialization sweep, before any credit is returned
(``top/reset_first_cycle`` below).

The cases in ``dv/top/sfl_top_reset_err_cases.cpp`` add the reset rules at the
first cycle after reset, a failed fetch meeting each kind of cache command,
and writes to the read-only fields of registers that also hold a writable
field. Traffic there carries no error of any kind, so every recorded error is
one the case caused.

.. list-table::
   :header-rows: 1
   :widths: 40 24 36

   * - Rule
     - Case
     - What is checked
   * - From the first cycle after reset APB is served with ``PREADY`` high in
       every access phase, and a transfer set up in the last cycle of reset
       ends after one wait state, ``mesh_rsp_credit`` pulses are counted and none
       from before or during the reset, and ``axi_rready`` and
       ``axi_bready`` are low. A request flit sent without a credit is
       dropped and recorded with line, ID and opcode. A write-data flit sent
       without a write-data credit is dropped, recorded as
       ``MESH_WDATA_ORPHAN`` with its ID, and no credit comes back for it. A
       command written before ``INIT_DONE`` is refused.
     - ``top/reset_first_cycle``, ``top/reset_first_cycle_setup_after``
     - four resets beside four requesters, with rst_n low for 3 cycles, for a
       pulse between two clock edges, for 1 cycle and for 17 cycles. In the
       first cycle after each: an APB access (a read of ``STATUS``, a write of
       ``IRQ_ENABLE``, a write of ``ID`` with ``PSLVERR``, a ``MAINT_CMD``
       write) and, in the first three, a read request without a credit, a
       write-data flit without a credit, or a full-line write and its flit
       together without credits. The record (either one with ``OVERFLOW``
       for the pair), ``ERR_STATUS``, the interrupt and the effect of the
       APB access after the sweep. With 120 unspent response credits held
       before the first reset and none granted after it, no response for
       600 cycles, then exactly one response on one credit. In the second
       round the one credit is granted in the first cycle after reset.
       After each round, exactly 32 credits of each kind with the slice
       idle. ``top/reset_first_cycle`` sets up each APB access in the last
       cycle of reset, so that its access phase starts in the first cycle
       after reset, and allows that access one wait state and no more.
       ``top/reset_first_cycle_setup_after`` sets it up in the first cycle,
       with no wait state. The harness checks ``axi_rready`` and
       ``axi_bready`` in the first cycle after every reset of every case.
   * - A maintenance operation on a line being fetched waits until the fill,
       then applies. A fetch that gets an AXI read error installs the line
       poisoned wherever no merged write covered a granule whole, and a
       clean writes that line back with its poison
     - ``top/err_fetch_error_meets_maint``
     - eight rounds, each in a full set of mostly dirty lines under forced
       SRRIP: a partial write or a read misses, its R beat is held with
       ``SLVERR``, ``DECERR`` or ``EXOKAY``, and ``CLEAN_ADDR``,
       ``CLEAN_INVAL_ADDR``, ``INVAL_ADDR``, ``CLEAN_SETWAY``,
       ``CLEAN_INVAL_SETWAY``, ``INVAL_SETWAY`` (on the way the fetch holds)
       or ``WAY_DISABLE`` (of that way) is written. ``MAINT_STATUS`` reads
       busy alone for 40 polls while the R beat is held, and no write of the
       line goes out. After the fill: the response of the miss, every AXI
       write (the victim's and the command's) with data, poison and strobe
       against the reference model, which takes the fill before the
       command, the ``AXI_RD_ERR`` record alone, a read of the line and
       every partition counter against the model, and ``WAY_STATUS`` after
       the disable and the enable that follows it.
   * - A register with a writable field takes every write without
       ``PSLVERR``, and the write changes none of its read-only fields.
       Reserved bits ignore writes
     - ``top/apb_mixed_fields_under_traffic``
     - beside four requesters: ``STATUS`` written with ones and zeros reads
       ``INIT_DONE`` alone, ``COMMIT`` written without ``GO`` reads 0 and
       commits nothing, ``MAINT_STATUS`` busy bits written while a way
       disable and a predictor flush run (and a third command is refused)
       stay set, ``MAINT_CMD`` written with reserved bits reads the opcode
       alone, ``ERR_INFO`` written with every bit but ``VALID`` and with
       ``OVERFLOW`` alone keeps the record of two unknown opcodes and its
       overflow, and ``ERR_STATUS`` keeps its bit through a write of its
       reserved bits and a write without the lane of its bit. The case
       fails unless all 20 register checks ran.

Results at seed 1 on the 2,048-set build, each case run from the harness
binary built by ``make -f dv/top/top.mk`` (without coverage). CPU time is the
user time of the run.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Case
     - Result
     - Notes
   * - ``top/reset_first_cycle``
     - pass
     - four first-cycle accesses completed after one wait state each,
       58,101 cycles. If the register block does not take such an access
       phase as the setup phase (Sweetfern-LLC slice interface, Clock and
       reset), the case fails on all four accesses, with ``PREADY`` low for
       over 3,000 cycles and the APB bus hung.
   * - ``top/reset_first_cycle_setup_after``
     - pass
     - four first-cycle accesses completed, the three protocol errors
       recorded, no response on no credit and exactly one on one credit,
       32 credits of each kind after each round. 58,520 cycles, 6.6 s.
   * - ``top/err_fetch_error_meets_maint``
     - pass
     - all eight commands busy for the 40 polls while their fill was held.
       53,465 cycles with the final clean, 3.7 s.
   * - ``top/apb_mixed_fields_under_traffic``
     - pass
     - 20 register checks beside about 4,500 requests. 42,906 cycles, 3.6 s.

The four cases gave the same results with Verilator start-up seeds 2 to 4
(``--seed``, which leaves their traffic as it is).

Against a register block without the setup-phase rule, the top-level suite
of that time (``make -f dv/top/top.mk JOBS=2`` at seed 1 without coverage,
81 cases) failed ``top/reset_first_cycle`` alone. The four cases were not run
with coverage, so whether they reach the
cover points they aim at is not measured:
``cov_ingress_req_credit``, ``cov_ingress_wdata_orphan`` and
``cov_maint_refused_before_init`` for the reset cases,
``cov_mshr_read_error_with_write``, ``cov_axi_read_error`` and
``cov_maint_walk_retry`` for the failed fetch, and
``cov_maint_both_classes_busy`` and ``cov_maint_refused_busy`` for the
read-only fields.

Meetings on one line or register
--------------------------------

The cases in ``dv/top/sfl_top_meeting_cases.cpp`` check the outcomes the
interface specification gives where an error, a maintenance command or a
register read meets a request or another event on one line or bit. The data
error cases take their expected counters and records from the reference
model, which tracks the planted errors of every way and which operations
read them.

.. list-table::
   :header-rows: 1
   :widths: 40 24 36

   * - Rule
     - Case
     - What is checked
   * - A read hit, a partial write hit and the write-back of a dirty victim
       count and record every granule in error, also one the partial write
       writes whole. A full-line write or stash hit, a clean victim and an
       invalidate count and record nothing, and a full-line write leaves
       every granule with good check bits
     - ``top/err_write_over_ecc``
     - two sets of 16 lines, each step one request or command alone with
       correctable and uncorrectable granules planted first: responses, AXI
       traffic, ``ERR_STATUS``, ``CE_DATA_COUNT`` and the record against
       the model, the stored granules after each full-line write, and every
       partition counter at the end. The case fails unless all 16 steps ran
   * - A tag word damaged while its fetch is outstanding is found by the
       first lookup of the set that reads it, before or after the fill. A
       correctable word is counted once. An uncorrectable one loses the line
       with its merged writes and records ``TAG_UE`` with ``DIRTY_LOSS`` and
       ``OCC_SUSPECT``
     - ``top/err_tag_error_during_fetch``
     - eight rounds, a read or partial write miss with a partial write
       joined and the R beat held, the word damaged in the held way, and in
       five rounds a read before the fill, of another line of the set or of
       the line itself (which joins the fetch). Every response, the record
       and counters at each lookup, the read of the line afterwards (a hit,
       or a fetch of memory's value), ``OCCUPANCY`` against the tagged lines
       and the model's counters
   * - An error B on the last write a clean waits for is in ``WB_ERROR``
       when ``CACHE_DONE`` is set. Every read of ``MAINT_STATUS`` after a
       command write shows exactly one of busy and done, and a command
       written just after the done is seen is accepted
     - ``top/wb_error_at_done``
     - 15 rounds of ``CLEAN_ADDR``, ``CLEAN_SETWAY``, ``CLEAN_INVAL_ADDR``,
       ``CLEAN_INVAL_SETWAY`` and ``WAY_DISABLE`` on one dirty line whose B
       is held and answered with an error at a different offset from the
       back-to-back status reads in each round. For the disable the B is
       held until after its walk, so that it is the last event
   * - A read that meets an invalidate of its line returns the cached line
       or memory's contents, each whole, and a read after ``CACHE_DONE``
       returns memory's contents
     - ``top/inval_meets_read``
     - 24 rounds of ``INVAL_ADDR`` and ``INVAL_SETWAY`` on a dirty line,
       with the read sent from 4 cycles before to 7 cycles after the command
       write
   * - A W1C bit that the slice sets in the cycle of a write that clears it
       stays set
     - ``top/wb_error_clear_meets_set``
     - 18 rounds under a ``CLEAN_ALL``, each a write-through whose error B
       is released a few cycles around a write of 1 to ``WB_ERROR``. The bit
       must read set when the write's access phase came no later than two
       cycles after the B, and clear otherwise. The case fails unless the
       write met the cycle the bit is set and the cycle after it

``WB_ERROR`` is the one bit whose arrival the specification times from a
port, so only it is checked at the top level. For ``ERR_STATUS``, the record
and the correctable-error counters, the same rule is part of the model in
``unit/regs/tb_sfl_regs`` and ``unit/regs/tb_sfl_regs_ce_clear``. That model
applies the clear of each cycle before the events that reach the registers
in that cycle, and every read and the interrupt are compared with it, but
how often the random run puts a clear and an event in one cycle is not
counted. The outcomes the specification
leaves free (a change of ``PRED_RESET_VALUE`` during a flush, a rotation by
command meeting one by the interval) have no case of their own.

Results at seed 1 on the 2,048-set build, each case run from the harness
binary built by ``make -f dv/top/top.mk`` (without coverage), as that
makefile runs it.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Case
     - Result
     - Notes
   * - ``top/err_write_over_ecc``
     - pass
     - 16 steps, 66 requests, 2 dirty victims written back. 7,913 cycles.
   * - ``top/err_tag_error_during_fetch``
     - pass
     - all eight rounds, the damaged word in way 1 each time. 8,149 cycles.
   * - ``top/wb_error_at_done``
     - pass
     - 19,855 status reads. The first read with ``CACHE_DONE`` came 5 or 6
       cycles after the error B, in both parities against the reads, and
       showed ``WB_ERROR`` every time. 141,127 cycles.
   * - ``top/inval_meets_read``
     - pass
     - 12 reads got the cached line and 12 memory's contents. 6,301 cycles.
   * - ``top/wb_error_clear_meets_set``
     - pass
     - the write's access phase came from 1 cycle before to 4 cycles after
       the error B. 35,027 cycles.

The five cases and ``top/err_fill_error_then_ecc`` give the same results
with Verilator start-up seeds 2 and 3 (``--seed``, which leaves their
requests as they are). ``unit/regs/tb_sfl_regs`` and
``unit/regs/tb_sfl_regs_ce_clear`` pass with
``make test UNITS=regs TOP_TESTS=0``.

Checklist rules
---------------

The cases in ``dv/top/sfl_top_checklist_cases.cpp`` check rules of the
requirements that no other top-level case asserted: the victim rules while a
way is being disabled, the saturation of the dueling selectors, flits driven
while the logic is in reset, the reserved-way and minimum-quota rules under
traffic, and the saturation of a predictor entry. The table also holds
``top/rr_max_quota_own_lines`` on the maximum quota. Their expected values
come from the interface specification and the reference model.

.. list-table::
   :header-rows: 1
   :widths: 32 24 44

   * - Rule
     - Case
     - What is checked
   * - A way being disabled is never chosen from the ``WAY_DISABLE`` write
       on and serves hits until its set is walked. Under traffic every
       victim of a partition with no quota limit lies in its ``WAY_MASK``
     - ``top/way_disable_victim_rules``
     - partitions 0 to 3 with masks 0x00FF, 0xFF00, 0x3C3C and 0xFFFF and
       forced SRRIP miss into 16 full sets of dirty lines, beside the
       default AXI memory. The tag words of those sets are read through the
       backdoor every other cycle, and every line installed must lie in its
       partition's mask. With the slice idle, way 5 is invalidated in eight
       of the sets, where invalid-first ranking would take it, and holds a
       dirty line in the other eight. After the ``WAY_DISABLE`` write a read
       of each of those eight lines is sent and the traffic starts again. No
       line may be installed in way 5 until ``WAY_ENABLE``, a probe read must
       not fetch its line before the walk has written it back, and every
       probe line must be written back before ``CACHE_DONE``. The case fails
       unless a probe read hit and at least 8 misses filled a set holding
       way 5 invalid during the walk. After the disable no set holds a valid
       line in way 5, and after ``WAY_ENABLE`` the way is filled again.
   * - ``DUEL_SEL[p]`` saturates at 1023 and 0. A primary miss in a learned
       leader of p increments it and one in an SRRIP leader of p decrements
       it
     - ``top/duel_sel_saturation``
     - partition 6 misses on new lines only, reads and full-line writes with
       up to 64 fetches in flight: 511 and then 64 more in its learned
       leaders, 1,023 and then 64 more in its SRRIP leaders, and 3 in its
       learned leaders. A set leads for one partition at most, so the counts
       do not depend on the order of commits. ``DUEL_SEL`` and
       ``MISS_COUNT`` of every partition are compared with the reference
       model after each batch.
   * - While the logic is in reset no port accepts a transfer
     - ``top/reset_flits_in_reset``
     - a request flit and a write-data flit with its ID are driven in every
       cycle the logic is in reset, for rst_n low 3 cycles, for a pulse
       between two clock edges, for 1 cycle and for 20 cycles, all but the
       third beside four requesters. The requests are a full-line write, a
       read, a partial write and opcode 5, each to a line the traffic uses
       and with an ID no requester uses. After the sweep ``ERR_STATUS`` and
       ``ERR_INFO`` read 0, a read of the line returns memory's value to the
       data checker, and no response comes for the flit. After the traffic
       the error registers still read 0 and exactly 32 credits of each kind
       are back.
   * - A way reserved by a fetch is never eligible. A line inside its
       owner's mask is not eligible for another partition while the owner
       holds ``QUOTA.MIN`` lines or fewer
     - ``top/quota_reserved_victim_rules``
     - partitions 0 to 3 with masks 0xFFFF, 0x00FF, 0xFF00 and 0x0FF0,
       minimum quotas 0, 40, 40 and 24, maximum quotas 0xFFFF, 80, 80 and 48,
       and forced SRRIP send reads, full-line writes and partial writes to
       16 sets only, with an AXI read latency of 300 to 900 cycles. The tag
       words of those sets are read through the backdoor every other cycle,
       and their valid lines are each partition's whole occupancy. A way may
       not take a new line while its old line had an AXI read outstanding at
       the scans before and after the change. A line inside its owner's mask
       may go to another partition only while the owner holds more than
       ``QUOTA.MIN`` lines, where the owner's installs seen up to 8 cycles
       later and its losses seen up to 8 cycles earlier count in its favour,
       because the order of installs close together is not known from the
       scans. At each quiet point ``OCCUPANCY`` must equal the count, stay
       within ``QUOTA.MAX``, and not fall below ``QUOTA.MIN`` once above it.
       Then a read of partition 4 in each of eight sets has its R beat held,
       and partition 4's mask is committed to 0, so that each held way is the
       only line outside its owner's mask and the preferred victim of every
       miss. Partition 0 misses 600 times into those sets beside the other
       traffic. After the release a read miss of partition 0 in each set must
       take the held way. The case fails unless at least 100 installs of the
       traffic met a reserved way in their mask, 32 met a held way, each of
       partitions 1 to 3 had a protected line met by 20 installs, and a loss
       took each of them down to exactly ``QUOTA.MIN``.
   * - A partition at or above ``QUOTA.MAX`` replaces only its own lines. A
       miss with none of them eligible is bypassed or written through
     - ``top/rr_max_quota_own_lines``
     - requests one at a time against the reference model, with forced
       SRRIP. Partition 3 holds four lines in a set whose other ways are
       invalid, a second set holds ten lines of partition 0, and a full third
       set holds three lines of partition 3 among thirteen of partition 0.
       ``QUOTA.MAX[3]`` is committed equal to the occupancy of 7, and
       partition 3 sends 36 reads, full-line writes and partial writes of new
       lines to the three sets in turn. Response, AXI reads and write-backs
       are compared after each, ``OCCUPANCY[3]`` must read 7 after each, and
       every counter is compared at the end. The case fails unless the model
       replaced an own line and bypassed or wrote through at least once.
   * - A predictor entry saturates at 127
     - ``top/predictor_entry_saturation``
     - requests one at a time against the reference model, with forced
       SRRIP. A stream of 240 new lines of one signature into a sampled set
       trains its miss entry with 127 from the 33rd access on, and 150 read
       hits of one line then train a hit entry with distance 1. After a
       predictor flush with ``PRED_RESET_VALUE`` 0 the same hits train that
       entry from 0 to 1. Both copies of the entry are read through the
       backdoor after every request and must equal the model with a clean
       check, and 64 random entries must read 96 after reset. The case fails
       unless the model's entry was trained at least 100 times at 127 and
       50 times at 1. The least distance the sampler can give is 1, so no
       training step starts below 1 and the floor at 0 is met only through a
       flush.

Results at seed 1 on the 2,048-set build, each case run from the harness
binary built by ``make -f dv/top/top.mk`` (without coverage). CPU time is the
user time of the run. The five cases of the case file also pass with
Verilator start-up seeds 2 and 3, which leave their requests as they are.
``top/rr_max_quota_own_lines`` was run at seed 1 only, from the same binary.

.. list-table::
   :header-rows: 1
   :widths: 34 12 54

   * - Case
     - Result
     - Notes
   * - ``top/way_disable_victim_rules``
     - pass
     - about 500 lines installed per partition up to the enable, 491 lines
       installed during the walk in sets holding way 5 invalid, all 8 probe
       reads hits, the disable done 4,473 cycles after its write, and way 5
       filled 30 times after the enable. 12,833 cycles, 3.7 s.
   * - ``top/duel_sel_saturation``
     - pass
     - ``DUEL_SEL[6]`` read 1023 after 511 misses and again after 64 more,
       0 after 1,023 and again after 64 more, and 3 at the end, with every
       other selector at 512. 5,901 cycles, 1.4 s.
   * - ``top/reset_flits_in_reset``
     - pass
     - flits driven in 5, 2, 3 and 22 cycles of reset, nothing recorded.
       17,563 cycles, 3.5 s.
   * - ``top/quota_reserved_victim_rules``
     - pass
     - 3,846 installs, of which 2,811 in the traffic met a reserved way in
       their mask and 533 met a held way. Protected lines of partitions 1, 2
       and 3 were met by 1,484, 814 and 920 installs, and 33, 21 and 30
       losses took those partitions down to ``QUOTA.MIN``. Occupancy read
       152, 40, 40 and 24 at every quiet point of the traffic, and all 8
       probes took the released way. 43,222 cycles, 16.3 s.
   * - ``top/predictor_entry_saturation``
     - pass
     - the miss entry reached 127 after 63 stream accesses and was trained
       177 times more there. The hit entry was trained 98 times at 1, and
       read 0 after the flush and 1 after the next hit. 50,560 cycles, 6.3 s.
   * - ``top/rr_max_quota_own_lines``
     - pass
     - 24 own lines replaced and 12 misses bypassed or written through.
       9,693 cycles, 1.8 s.

``SAMPLER_DROPS`` saturation has no top-level case and is checked in the unit
tests only. Each of its fields needs 65,535 losses to a full queue, so at
least 65,535 accesses to sampled sets even if every one were lost, while the
soak, the heaviest traffic of the harness, ends with the register at 0.

To show that the checks can fail, we planted faults on the observation side
in a throw-away copy of the case file and the harness, built and run as
above. Each failed with the check's own message, and the same copy with no
fault selected passes all three cases. The faults of
``top/quota_reserved_victim_rules`` and ``top/predictor_entry_saturation``
were selected at run time in one throw-away build, which passes both cases
with none selected.

.. list-table::
   :header-rows: 1
   :widths: 34 24 42

   * - Fault planted in the copy
     - Case
     - Failure seen
   * - the disabled-way check reads way 4 instead of way 5
     - ``top/way_disable_victim_rules``
     - ``line 0xfba67050ac of partition 2 installed in set 1702 way 4
       between cycles 5895 and 5898, the way disabled by the command written
       in cycle 5865``
   * - partition 0's mask taken as 0x00FE by the mask check
     - ``top/way_disable_victim_rules``
     - ``line 0x368f4051cec of partition 0 installed in set 1103 way 0
       between cycles 2499 and 2501, outside its WAY_MASK``
   * - the selector expected without saturation
     - ``top/duel_sel_saturation``
     - the first compare after the ceiling, ``64 misses past the ceiling:
       partition 6 DUEL_SEL 1023``
   * - the two flits driven once more in the first cycle after reset
     - ``top/reset_flits_in_reset``
     - ``round 0: ERR_STATUS after the sweep (0x50) reads 0xc00``, the
       ``MESH_REQ_CREDIT`` and ``MESH_WDATA_ORPHAN`` bits
   * - a way taken as reserved until its line is replaced, not until the
       line's R beat
     - ``top/quota_reserved_victim_rules``
     - ``line 0x72e622b9a5 of partition 1 installed in set 1522 way 1
       between cycles 2975 and 2977, a way reserved by the fetch of line
       0x13928919fc1``
   * - ``QUOTA.MIN`` of partition 1 taken as 41 by the loss check
     - ``top/quota_reserved_victim_rules``
     - ``partition 1 lost a line inside its mask by cycle 6435 with
       occupancy at most 41, QUOTA.MIN 41``
   * - the released way expected in the neighbouring way
     - ``top/quota_reserved_victim_rules``
     - ``miss of partition 0 in set 65 did not take way 14, whose line lies
       outside its owner's mask``
   * - the occupancy count taken one higher at quiet points
     - ``top/quota_reserved_victim_rules``
     - ``traffic round 0: OCCUPANCY[0] reads 152, 152 lines of the partition
       in the watched sets``
   * - a way counted as met when its read is no longer outstanding
     - ``top/quota_reserved_victim_rules``
     - ``only 29 installs in traffic met a reserved way in their mask`` and
       ``only 0 installs met a held way outside its owner's mask``
   * - the entry expected one past 127 instead of saturating
     - ``top/predictor_entry_saturation``
     - ``stream access 62: predictor entry 20 copy 0 reads 127``
   * - the model's ``PRED_RESET_VALUE`` left at 96 for the flush
     - ``top/predictor_entry_saturation``
     - ``after the flush: predictor entry 436 copy 0 reads 0 ecc 0, model
       96``

The cases add no cover point. In the coverage data of ``make test
TOP_TESTS=1 UNITS= JOBS=2``, ``top/duel_sel_saturation`` hits
``cov_part_selector_ceiling`` and ``cov_part_selector_floor``, which no other
top-level case reaches, and ``top/way_disable_victim_rules`` hits
``cov_maint_way_disabled``. That run passed its 88 top-level cases and the
model self-test.

Order and reset details
-----------------------

The cases in ``dv/top/sfl_top_spec_cases.cpp`` check at the ports, against
the reference model, the order of victim choice and aging, the state the
reset sweep leaves, the first credits after it and the dueling selectors in
mode 3.

- ``top/spec_victim_before_aging``: in ``POLICY_MODE`` 2 a full-line write
  miss that is the eighth access of a full set holding ETR -6 and +7 writes
  back the +7 line, because the victim is ranked before the access's own
  aging.
- ``top/spec_bypass_before_aging``: with ETR -7 in place of -6, a read miss
  with P_miss 127 as the eighth access is bypassed, with one AR, no
  write-back and nothing installed.
- ``top/spec_sweep_access_count``: after power-up and after a reset that left
  counts of 1 to 7, 16 full-line writes and a write miss into each of seven
  sets evict the 16th line, which only a count of 0 after the sweep gives.
- ``top/spec_init_done_credits``: in six sweeps, with ``STATUS`` read back to
  back, ``INIT_DONE`` reads 0 in every access phase before the first request
  and write-data credits, which come in one cycle, and 1 from that cycle on.
- ``top/spec_duel_sel_mode3``: leader misses move ``DUEL_SEL`` in modes 3 and
  0, leave it in modes 1 and 2 and in mode 3 while ``SRRIP_FORCE`` is set, and
  followers in mode 3 take the policy the selector gives.

The 8-target limit of a fetch, counting the request that started it, is
checked by ``top/boundary_mshr_target_lists``, and
``WAY_STATUS.DISABLING_WAY`` reading 0 while ``DISABLING`` is clear by
``top/apb_reset_values`` and ``top/way_disable_victim_rules``.

Review findings
---------------

The findings are those of the Design review. Every test named there
exists.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Finding
     - Tests
     - Cover points
   * - DR-1 join after reallocation
     - ``unit/mshr/tb_sfl_mshr`` (``directed_realloc``),
       ``top/dr1_mshr_realloc``
     - ``cov_pipe_mshr_join``
   * - DR-2 join against claim
     - ``top/dr2_join_vs_claim``, ``unit/mshr/tb_sfl_mshr``
       (``directed_claim_sweep``)
     - ``cov_pipe_mshr_join``, ``cov_mshr_targets_full``
   * - DR-3 response slots and miss bandwidth
     - ``top/perf_stream_miss``
     - ``cov_rsp_slots_exhausted``, ``cov_pipe_retry_hit_slot``
   * - DR-4 hit and fill responses in one cycle
     - ``unit/stash_rsp/tb_sfl_stash_rsp``, ``top/dr4_hit_fill_mix``
     - ``cov_rsp_hit_and_fill_push``
   * - DR-5 ETR and bypass clamps
     - ``unit/predictor/tb_sfl_predictor`` (``case_distances``)
     - ``cov_pred_train_at_max``
   * - DR-6 AXI read error with write targets
     - ``top/axi_errors``, ``unit/mshr/tb_sfl_mshr`` (``directed_error``)
     - ``cov_mshr_read_error_with_write``
   * - DR-7 quota boundary, forwarded occupancy
     - ``unit/partition_ctrl/tb_sfl_quota_pipe``, ``top/dr7_quota_boundary``
     - ``cov_part_min_by_forward``, ``cov_part_max_by_forward``
   * - DR-8 enable during disable
     - ``unit/maint/tb_sfl_maint`` (refusal), ``top/way_enable_mid_flush``
     - ``cov_maint_refused_busy``
   * - DR-9 stuck tag bits, then disable
     - ``unit/tag_pipe/tb_sfl_tag_pipe``,
       ``unit/partition_ctrl/tb_sfl_partition_ctrl``,
       ``top/dr9_stuck_tag_then_disable``
     - ``cov_pipe_tag_ue_dec2``, ``cov_part_dec_at_zero``
   * - DR-10 flush during training
     - ``unit/predictor/tb_sfl_predictor``, ``top/dr10_flush_during_training``
     - ``cov_pred_train_dropped``
   * - DR-11 scrub after reset
     - ``top/dr11_scrub_after_reset``
     - ``cov_maint_scrub_issued``
   * - DR-12 write-back bandwidth, disable time
     - ``top/perf_stream_dirty``, ``top/perf_way_disable``
     - ``cov_wbb_wb_full``, ``cov_wbb_tracker_full``
   * - DR-13 pick stage and P5 to P7 timing
     - ``top/perf_read_hit_latency`` (latency only, timing is a synthesis
       result)
     - none
   * - DR-14 oldest entry trains
     - ``unit/predictor/tb_sfl_sampler``
     - ``cov_sampler_replace_oldest``
   * - clean against traffic evictions
     - ``unit/maint/tb_sfl_maint`` (snapshot drain), ``top/maint_clean_inval``,
       ``top/rr_clean_vs_evict``
     - ``cov_maint_both_classes_busy``
   * - oldest miss starved
     - ``top/rr_oldest_starvation``, ``top/pick_retry_oldest_mshr``,
       ``top/pick_retry_oldest_tracker``, ``top/starve_mshr_offsets``,
       ``top/starve_tracker_offsets``, ``top/starve_older_mshr_line``,
       ``top/starve_older_mshr_wdata``, ``top/starve_older_tracker_line``,
       ``top/starve_older_tracker_wdata``, ``unit/tag_pipe/tb_sfl_tag_pipe``,
       ``unit/ingress/tb_sfl_ingress`` (the entry each hold names and its
       ahead mask)
     - ``cov_pipe_starve_mshr``, ``cov_pipe_starve_wb``,
       ``cov_pipe_starve_retry_mshr``, ``cov_pipe_starve_retry_wb``
   * - minimum quota outside the owner's mask
     - ``unit/victim_sel/tb_sfl_victim_sel`` (mask swap with minimum
       quotas), ``top/rr_min_quota_mask``
     - ``cov_victim_invalid_way``
   * - requester over its maximum
     - ``top/rr_max_quota``, ``unit/victim_sel/tb_sfl_victim_sel``
     - ``cov_victim_none_eligible``, ``cov_pipe_write_through``
   * - fill engine starved of the write-data port
     - ``top/rr_fill_port_starvation``
     - ``cov_ingress_fill_port_stall``, ``cov_mshr_wdb_port_waits``
   * - stale AXI responses after reset
     - ``top/rr_reset_mid_traffic``, ``top/rr_reset_stale_beats``,
       ``top/rr_stray_beat``, ``top/reset_alone``
     - ``cov_axi_stray_r``, ``cov_axi_stray_b``

Soak
----

The soak cases ``top/soak_1`` to ``top/soak_6`` run every feature at once on
six fixed seeds. Each runs six traffic phases of 30,000 cycles, each followed
by a quiet point, and one phase holds a slice reset. During a phase the
testbench drives:

- four requesters over partitions 0 to 15 and the stash agent, with reads,
  full and partial writes, stashes, prefetches, poisoned write data and
  unknown opcodes. The lines come from a hot pool (15% of requests), 48
  crowded sets (20%), 6,000 lines spread over every set (20%) and a stream
  of new lines (45%).
- the AXI memory at 80 to 400 cycles, or 20 to 120 in about half the
  phases, with backpressure on every channel
  (heavy in about a third of the phases), and an error on 0.4% of the R and
  B responses, 40% of them DECERR, 20% EXOKAY and the rest SLVERR
- response credits withheld and write data delayed at random
- commits of random way masks, quotas, groups, policy modes, bypass and stash
  settings, and random scrub and sampler intervals and ``PRED_RESET_VALUE``
- maintenance of every kind. Cleans, clean-invalidates and invalidates by
  address and by set and way, way disable and enable, predictor flush and
  sampler rotation run under traffic, with at most one whole-slice clean or
  clean-invalidate per phase. A second command of a busy class is written and
  is retried later if refused. Reserved codes must be refused.
- an invalidate under traffic may drop a write completed before it or keep a
  later one, so every written line in its scope is unknown to the data
  checker from the command write on. The next quiet point settles each such
  line with an ``INVAL_ADDR`` of its own, after which memory holds the line's
  value, and the checker compares it again from there. ``INVAL_ALL`` runs at
  a quiet point only, because under traffic it would leave every written line
  unknown until the next one.
- one ``rst_n`` pulse in the middle of one phase, with traffic in flight

At a quiet point the testbench stops traffic and waits for every command. It
then checks ``ERR_STATUS``, ``ERR_INFO`` and the interrupt against the AXI
errors, unknown opcodes and ECC errors it caused, and the occupancy of every
partition against the tag RAM, and settles the lines left unknown by
invalidates under traffic. It runs the invalidates that drop dirty data:
by address and by set and way at every quiet point, and the whole slice at the
third, after which no valid line may be left. In runs longer than six phases
the fourth quiet point ends with a whole-slice clean and the memory
comparison below. Last, errors are
planted through the backdoor for the next phase to find:

- three correctable tag words and three correctable data granules in valid
  lines
- two uncorrectable tag words in valid lines, with bits picked so that the
  raw valid and partition fields stay as they were. The lines are lost with
  their dirty data, and the checker takes them back to memory's value.
- two uncorrectable data granules. Those lines are no longer compared.
- four sampler entries, with one or two bits flipped in each
- one predictor entry in either copy. A quiet point that finds
  ``STATUS.SRRIP_FORCE`` set flushes every group and clears it.

During a phase the testbench also plants upsets while traffic runs, about
once every 48 of its steps: one to three sampler entries, and in a quarter of
those steps a predictor entry in either copy as well. The sampler rows carry
no check, so their upsets add no error type to those a quiet point allows,
and the quiet point's check of ``ERR_STATUS`` and ``ERR_INFO`` then finds any
sampler upset that reached the error registers. A response or write-back
changed by an upset fails the data checker. A predictor error under traffic
may set ``STATUS.SRRIP_FORCE`` at any time, and the next quiet point flushes
every group and clears it.

We check, beside the data checker and the port rules of every case:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - error records
     - every AXI error and unknown opcode since the previous quiet point has
       its ``ERR_STATUS`` bit, no bit is set for an error not caused, and
       the correctable counts are nonzero exactly when their bits are set.
       The scrubber runs on at a quiet point, so a count may lead its bit by
       the tag words or granules it corrected after the ``ERR_STATUS`` read
       or between the clears of the counts and of ``ERR_STATUS`` at the
       previous quiet point, as the backdoor sees them leave the RAMs. A
       valid ``ERR_INFO`` matches one of the events or injections (line, ID,
       response, opcode, set, way, granules, ``DIRTY_LOSS``,
       ``OCC_SUSPECT``). ``VALID`` and ``OVERFLOW`` follow the event count
       where no ECC error can be pending and the record was not cleared
       under traffic. The record is also sampled and cleared under traffic.
   * - refusal
     - a cache command written less than 1,000 cycles after a whole-slice
       walk or a way disable started is refused, and ``MAINT_CMD`` keeps the
       last accepted opcode
   * - way state
     - ``WAY_STATUS`` shows the way as disabling just after a
       ``WAY_DISABLE`` and as disabled or enabled after each command ends,
       also when the next command took its place before it was seen done
   * - ``WB_ERROR``
     - set after a clean only if an error B response was taken in the cycle
       before the access phase of the ``MAINT_CMD`` write or later, and set
       whenever one was taken from that cycle to two cycles before the latest
       poll that saw the command busy. A B reaches the bit two cycles after
       its handshake, and the access cycle comes from the testbench's APB
       driver. The ``MAINT_STATUS`` read just after an accepted command counts
       as a poll, so an error B in the cycle before the access or in it must
       set the bit whenever that read finds the command busy.
   * - reset
     - ``STATUS`` reads 0 in the first cycle after reset, and the first
       request goes out in the cycle after the first credit pulse

Every soak run prints how often the ``WB_ERROR`` and way state checks ran,
split by branch (the ``checks:`` line of its log), and fails if either check
never ran. Random traffic seldom reaches two branches. An error B in the
cycle before the access phase or in it falls in a two-cycle window, and a way
command is replaced unseen only when it ends between the poll of a
maintenance step and the next command write, a few cycles later. Seed 1 of
``top/soak_1`` checked ``WB_ERROR`` 36 times (10 with the bit required) and
the way state 21 times, and reached neither branch.

Two directed cases drive those branches through the soak's own checking
code, after 12,000 cycles of the soak's traffic with no maintenance. Each
fails if a branch it was written for did not run.

- ``top/soak_wb_error_window`` invalidates the slice and reads
  ``OCCUPANCY[9]`` as 0, so that partition 9 can be given no eligible way,
  and then writes two lines of partition 9. The invalidate is needed because
  a partition at or over its maximum may still replace its own lines, and a
  write meeting one would be allocated rather than written through. Both
  are written through, and their B responses are held. A ``CLEAN_ADDR`` is
  written with the first B, an error, let go 3 or 2 cycles before the access
  phase of the ``MAINT_CMD`` write, in the cycle before it, in it, or 1 or 2
  cycles after it. The second B, an OKAY, is let go 48 cycles after the
  access phase, and the clean waits for it, so the command is seen busy after
  the error. Each offset runs twice. The case fails unless each error B came
  in the cycle meant, the check took the branch meant for its offset (bit
  required clear before the window, and set at its edge and inside the
  command), and the check ran 12 times.
- ``top/soak_replaced_way`` writes a ``WAY_DISABLE`` or ``WAY_ENABLE`` and
  then writes the next command again and again with no poll between, until
  it is accepted in place of the way command. The pairs are disable then
  clean, enable then clean, disable then enable, disable then disable,
  enable then disable and enable then enable. The case fails unless the
  replaced-command check ran three times after a disable and three times
  after an enable. Traffic then runs again over the ways left as they are.

``top/apb_sweep_under_traffic`` likewise counts its byte-lane writes, the
writes whose strobe leaves a writable lane to the shadow, and its reads of
every read-write register after each pass, and fails if any count falls
short.

Results at seed 1 on the 2,048-set build, each case run from the harness
binary built by ``make -f dv/top/top.mk``:

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Case
     - Result
     - Checks run
   * - ``top/soak_wb_error_window``
     - pass
     - ``WB_ERROR`` 12 times: 4 with the error B 3 or 2 cycles before the
       access phase and the bit clear, 4 with it in the cycle before the
       access or in it and the bit set, and 4 more with it 1 or 2 cycles in,
       also set. 82,390 cycles with the final clean.
   * - ``top/soak_replaced_way``
     - pass
     - way state 3 times after a replaced disable and 3 times after a
       replaced enable, and 4 times when seen done. A disable was replaced
       at the 261st or 262nd attempt, 2,088 to 2,096 cycles after its write,
       and an enable at the first, 6 cycles after its write. 62,068 cycles.
   * - ``top/apb_sweep_under_traffic``
     - pass
     - 164 lane writes, 138 of them keeping a lane, and 164 reads after the
       passes
   * - ``top/soak_1``
     - pass
     - 36 ``WB_ERROR`` checks (10 required) and 21 way state checks, no
       edge and no replaced command, 348,193 cycles
   * - ``top/err_wb_error_during_walks``
     - pass
     - 113,617 cycles, with the busy read after ``CLEAN_ALL`` counted as a
       poll

Planted faults
~~~~~~~~~~~~~~

To show that the three checks can fail, we planted faults on the observation
side of each, in a throw-away copy of ``dv/top/sfl_top_soak.cpp`` and
``dv/top/sfl_top_closure_cases.cpp`` linked with the objects of the same
build. The faults were deliberate test faults, selected by an environment
variable in the copy only. The committed testbench has no such switch. Each
run is the case named at seed 1, and every one failed with the check's own
message. The same copy with no fault selected passes all three cases.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Fault planted in the copy
     - Case
     - Failure seen
   * - the record of the first error B within the window dropped from the
       list the ``WB_ERROR`` check reads
     - ``top/soak_wb_error_window``
     - ``MAINT_STATUS.WB_ERROR after command 0x1 written in cycle 47851 with
       no error B response from the cycle before``, at the first edge probe
   * - an error B in or just after the window recorded one cycle early (the
       one in the cycle before the access now two cycles before it)
     - ``top/soak_wb_error_window``
     - the same message, with the latest error in cycle 47849 for a command
       written in cycle 47851
   * - every error B recorded one cycle late (one taken two cycles before
       the access now in the cycle before it)
     - ``top/soak_wb_error_window``
     - ``MAINT_STATUS.WB_ERROR clear after command 0x1 written in cycle
       47683 although an error B response came by cycle 47729 of its latest
       busy poll``
   * - ``WB_ERROR`` reported clear to the check for the first command whose
       bit was required
     - ``top/soak_wb_error_window``
     - ``MAINT_STATUS.WB_ERROR clear after command 0x1 written in cycle 47851
       although an error B response came ...``
   * - ``WAY_STATUS`` with one way flipped as the replaced-command check
       reads it
     - ``top/soak_replaced_way``
     - ``WAY_STATUS disabled ways 0x8010 after command 0xa of way 15 ended
       unobserved, expected 0x8000``
   * - ``WAY_STATUS`` with the command's way flipped as the check of a
       command seen done reads it
     - ``top/soak_replaced_way``
     - ``WAY_STATUS 0x400 after command 0xb of way 10, expected 0x0``
   * - one bit of the ``PART_GROUP`` shadow flipped in a lane the next write
       leaves alone
     - ``top/apb_sweep_under_traffic``
     - ``PART_GROUP after a write of 0x29e11570 under lanes 0x7 (0x14) reads
       0xe4e11570, expected 0xe5e11570``, and the same at the read after the
       pass
   * - bit 31 of the ``MAINT_ADDR_LO`` shadow flipped after its write was
       checked
     - ``top/apb_sweep_under_traffic``
     - ``MAINT_ADDR_LO after byte-lane pass 2 (0x34) reads 0x6dc66ef6,
       expected 0xedc66ef6``, from the reads after each pass

The soak's random run uses the same checks. With the copy's ``WB_ERROR``
fault above, ``top/soak_1`` at seed 1 failed with ``MAINT_STATUS.WB_ERROR
clear after command 0xa written in cycle 2982 although an error B response
came by cycle 7202 of its latest busy poll``, and with the command's way
flipped in ``WAY_STATUS`` it failed with ``WAY_STATUS 0x0 after command 0xa of
way 2, expected 0x4``, each at the first command checked.

In the two ``apb_sweep_under_traffic`` runs a later step also failed
(``MAINT_STATUS after both commands``), because the case's wait for the two
commands returns at the first failure.

We also planted faults in the RTL, each in its own throw-away copy of the
tree, built with the flags of ``dv/top/top.mk`` (no coverage) and run at
seed 1 with the harness binary as that makefile runs it. The copies are of
RTL without the APB reset rule, the R FIFO's MSHR index queue and the commit
drain's flop enable, none of which touches the faulted logic. These are
deliberate test faults, and none is in the product.

.. list-table::
   :header-rows: 1
   :widths: 36 34 30

   * - Fault in the copy
     - Caught by
     - Missed by
   * - ``WB_ERROR`` also cleared when a predictor command is accepted
     - ``top/soak_1`` to ``top/soak_6``, each at its first required
       ``WB_ERROR`` check (``soak_1`` in cycle 7,444)
     - ``top/soak_wb_error_window``, which writes no predictor command
   * - the error B reaching ``WB_ERROR`` one cycle later than specified, so
       the window moves
     - ``top/soak_wb_error_window`` in cycle 47,766, at the probe two cycles
       before the access
     - ``top/soak_1`` to ``top/soak_6``, which have no error B at the window's
       edge
   * - a way disable replaced before it was seen done loses its update of
       the disabled-way mask
     - ``top/soak_replaced_way`` in cycle 16,419
     - ``top/soak_1`` to ``top/soak_6``, which replace no way command
   * - ``QUOTA`` writes with the strobe of lane 2 ignored (never written, or
       always written)
     - ``top/apb_sweep_under_traffic``, by its byte-lane check (cycles 9,021
       and 9,013)
     - none of the cases run

A variant that registers the ``WB_ERROR`` update a cycle late but still
samples the busy and clean state in the cycle of the B does not move the
window, and every case misses it. It differs from the specified timing only
for an error B in the last cycles of a command, where the bit can show after
``CACHE_DONE`` and the check does not require it, so we count it as missed
and close to equivalent.

Every catch came from a testbench check. No bound checker assertion fired,
because ``sfl_maint_chk`` has no property on ``WB_ERROR`` or on the
disabled-way mask. CI runs all the cases above, so it catches each of these
faults, but only through the directed case where the random seeds miss it.

A ``--seed`` other than 1 reseeds the traffic as well as the start-up state,
so more seeds run outside CI with
``make -f dv/top/top.mk soak SOAK_SEEDS="101 102 103"``. That target runs 24
phases per seed (``SOAK_PHASES``, passed to the case as
``SFL_SOAK_PHASES``), and ``SOAK_CASE`` picks the row, ``soak_1`` by
default.

The six CI seeds pass at seed 1 on the 2,048-set build, each run from the
harness binary of ``make -f dv/top/top.mk``. They run 302,893 to 348,193
cycles, check ``WB_ERROR`` 36 to 80 times (8 to 15 times with the bit
required) and the way state 16 to 36 times, and none reaches the edge of the
``WB_ERROR`` window or a replaced way command. Run from the harness binary
that ``make soak`` builds, they fetch 1.28 to 1.44 times the capacity of the
cache. The remaining figures come from two runs of the same seeds on an
earlier harness, which did not count the maintenance checks:

- with invalidates under traffic, 49 to 80 invalidates per seed ran under
  traffic and 315 to 449 lines were settled after them, and ``top/soak_1``
  took 51.2 s of CPU time
- with upsets under traffic, each seed planted 64 to 85 sampler upsets and 6
  to 11 predictor errors, no sampler upset reached ``ERR_STATUS`` or
  ``ERR_INFO``, and ``SAMPLER_DROPS`` read 0 at the end

Extra seeds run outside CI with 24 phases each. Seeds 101 to 106 ran with
``make soak JOBS=2 SOAK_SEEDS="101 102 103 104"`` and then
``SOAK_SEEDS="105 106"``, on an earlier harness with looser ``WB_ERROR``,
way state and byte-lane checks. Seeds 107 to 112 ran on the present
harness with the command the soak target runs (``SFL_SOAK_PHASES=24`` and
``--case soak_1 --seed <seed>`` on the harness binary), two at a time. All
twelve pass. Upsets planted under traffic are given for seeds 107 to 112
only. Turnover is the number of fetches over the capacity of the cache in
lines.

.. csv-table::
   :header-rows: 1
   :widths: 8 8 16 16 12 14 13 13

   Seed, Result, Cycles, Requests, Turnover, Invalidates under traffic, Sampler upsets, Predictor errors
   101, pass, "1,225,735", "385,647", 5.33, 257, "", ""
   102, pass, "1,307,311", "363,921", 5.19, 228, "", ""
   103, pass, "1,239,160", "386,450", 5.33, 232, "", ""
   104, pass, "1,175,012", "372,322", 5.19, 249, "", ""
   105, pass, "1,160,906", "388,777", 5.29, 216, "", ""
   106, pass, "1,170,610", "375,318", 5.31, 228, "", ""
   107, pass, "1,222,088", "380,743", 5.43, 221, 293, 24
   108, pass, "1,154,281", "377,702", 5.39, 204, 263, 26
   109, pass, "1,275,716", "383,804", 5.48, 215, 269, 23
   110, pass, "1,152,470", "369,465", 5.15, 190, 316, 19
   111, pass, "1,110,476", "399,493", 5.44, 200, 292, 28
   112, pass, "1,268,593", "380,779", 5.34, 242, 268, 27

Seeds 108 and 111 give the same cycles, requests, turnover and check counts
on a harness without the first-cycle checks.

How often the maintenance checks ran in seeds 107 to 112 (the ``checks:``
line of each log). No seed had an error B in the cycle before the access
phase or in it, so that branch is reached only by
``top/soak_wb_error_window``. Seeds 108 and 111 each checked the way state of
one way disable that another command replaced, and no seed did so for a way
enable.

.. csv-table::
   :header-rows: 1
   :widths: 12 18 18 18 16 18

   Seed, ``WB_ERROR`` checks, bit required, error B at the edge, way state when done, way command replaced
   107, 311, 38, 0, 147, 0
   108, 298, 34, 0, 125, 1
   109, 288, 34, 0, 127, 0
   110, 299, 44, 0, 147, 0
   111, 334, 36, 0, 158, 1
   112, 289, 34, 0, 134, 0

Seeds 301 to 324 ran on the present RTL with ``make soak JOBS=2
SOAK_SEEDS="301 302 ... 324"``, 24 phases each and two at a time, and all
pass. Seed 303 takes the allowance of the error-record check for a count that
leads its bit once. At one of its quiet points, with ``SCRUB_INTERVAL`` at 1,
the scrubber corrected a granule in the 12 cycles between the clear of the
counts and the clear of ``ERR_STATUS``. The other 23 seeds ran on the harness
without that allowance and were not run again with it. Their check never found
a count ahead of its bit, and the backdoor reads of the allowance take no
cycles (``top/soak_1`` at seed 1 gives the same log with and without it).

.. csv-table::
   :header-rows: 1
   :widths: 8 8 16 16 12 14 13 13

   Seed, Result, Cycles, Requests, Turnover, Invalidates under traffic, Sampler upsets, Predictor errors
   301, pass, "1,336,990", "379,939", 5.26, 229, 284, 30
   302, pass, "1,223,609", "369,965", 5.11, 222, 299, 22
   303, pass, "1,224,195", "381,796", 5.21, 247, 299, 28
   304, pass, "1,173,083", "378,177", 5.29, 212, 280, 22
   305, pass, "1,373,422", "377,071", 5.31, 210, 225, 18
   306, pass, "1,408,648", "385,688", 5.39, 169, 307, 26
   307, pass, "1,474,239", "391,257", 5.30, 248, 270, 19
   308, pass, "1,389,419", "363,935", 5.12, 231, 270, 21
   309, pass, "1,367,859", "405,631", 5.67, 234, 310, 26
   310, pass, "1,329,997", "371,875", 5.15, 197, 252, 23
   311, pass, "1,340,322", "371,465", 5.17, 224, 273, 24
   312, pass, "1,358,591", "378,667", 5.25, 192, 267, 22
   313, pass, "1,133,860", "369,667", 5.08, 245, 257, 29
   314, pass, "1,122,246", "412,544", 5.67, 187, 282, 33
   315, pass, "1,230,681", "364,565", 5.19, 237, 282, 22
   316, pass, "1,270,178", "384,706", 5.22, 198, 274, 24
   317, pass, "1,244,336", "362,583", 5.12, 219, 274, 16
   318, pass, "1,375,891", "404,071", 5.53, 206, 276, 23
   319, pass, "1,525,021", "358,102", 5.02, 233, 264, 14
   320, pass, "1,186,265", "364,519", 5.21, 196, 282, 22
   321, pass, "1,414,581", "388,240", 5.35, 230, 267, 16
   322, pass, "1,236,381", "372,684", 5.18, 244, 290, 22
   323, pass, "1,382,559", "377,808", 5.21, 212, 238, 26
   324, pass, "1,127,063", "352,623", 4.97, 257, 290, 22

In longer runs random traffic does reach the edge of the ``WB_ERROR`` window.
Seeds 304, 306, 308, 309, 316 and 324 took seven error B responses in the
cycle before the access phase or in it (two in seed 324), and seeds 312 and
317 one each just before it. Only seed 301 checked a replaced way disable, and
no seed a replaced way enable. ``SAMPLER_DROPS`` read ``0x10000`` (one lost
training pair) at the end of seeds 301, 305, 306, 309 and 321 and 0 in the
others.

.. csv-table::
   :header-rows: 1
   :widths: 10 14 14 14 14 16 18

   Seed, ``WB_ERROR`` checks, bit required, error B at the edge, error B just before it, way state when done, way command replaced
   301, 289, 41, 0, 0, 139, 1
   302, 297, 36, 0, 0, 151, 0
   303, 307, 31, 0, 0, 142, 0
   304, 293, 39, 1, 0, 168, 0
   305, 277, 39, 0, 0, 119, 0
   306, 329, 40, 1, 0, 135, 0
   307, 346, 52, 0, 0, 161, 0
   308, 254, 44, 1, 0, 112, 0
   309, 315, 34, 1, 0, 169, 0
   310, 238, 40, 0, 0, 131, 0
   311, 297, 40, 0, 0, 130, 0
   312, 311, 38, 0, 1, 146, 0
   313, 344, 48, 0, 0, 163, 0
   314, 349, 31, 0, 0, 157, 0
   315, 249, 34, 0, 0, 132, 0
   316, 339, 32, 1, 0, 130, 0
   317, 303, 32, 0, 1, 132, 0
   318, 325, 35, 0, 0, 147, 0
   319, 287, 36, 0, 0, 142, 0
   320, 327, 38, 0, 0, 147, 0
   321, 330, 38, 0, 0, 170, 0
   322, 276, 37, 0, 0, 142, 0
   323, 295, 35, 0, 0, 113, 0
   324, 273, 47, 2, 0, 120, 0

Seeds 401 to 416 ran on the present RTL and harness with ``make soak JOBS=2
SOAK_SEEDS="401 402 ... 416"``, 24 phases each and two at a time. All 16
passed. Requests checked are the reads and completions that the data checker
compared.

.. csv-table::
   :header-rows: 1
   :widths: 8 8 16 16 12 14 13 13

   Seed, Result, Cycles, Requests checked, Turnover, Invalidates under traffic, Sampler upsets, Predictor errors
   401, pass, "1,100,139", "417,139", 5.67, 220, 269, 16
   402, pass, "1,257,499", "361,738", 4.99, 178, 302, 24
   403, pass, "1,409,307", "362,850", 5.12, 228, 252, 26
   404, pass, "1,084,638", "398,605", 5.58, 211, 292, 26
   405, pass, "1,496,454", "354,283", 5.12, 218, 292, 22
   406, pass, "1,153,964", "376,672", 5.20, 217, 275, 20
   407, pass, "1,262,304", "377,609", 5.29, 224, 274, 32
   408, pass, "1,186,659", "373,701", 5.23, 244, 268, 25
   409, pass, "1,326,065", "399,341", 5.56, 244, 275, 29
   410, pass, "1,381,034", "372,093", 5.11, 201, 282, 22
   411, pass, "1,333,531", "384,858", 5.31, 237, 279, 24
   412, pass, "1,212,074", "368,983", 5.09, 232, 263, 14
   413, pass, "1,303,817", "392,316", 5.48, 226, 291, 24
   414, pass, "1,230,627", "362,397", 5.16, 244, 300, 18
   415, pass, "1,121,701", "398,465", 5.59, 237, 259, 17
   416, pass, "1,409,072", "373,280", 5.34, 212, 256, 25

Seeds 402, 403, 406 and 415 each took one error B response in the cycle
before the access phase or in it, and seeds 401, 403 (two), 405 and 412 one
just before it. Seeds 407, 409 and 413 each checked one replaced way disable
and seed 415 two, and no seed a replaced way enable. ``SAMPLER_DROPS`` read
``0x10000`` at the end of seeds 407, 414 and 415, ``0x50000`` at the end of
seed 416 and 0 in the others.

.. csv-table::
   :header-rows: 1
   :widths: 10 14 14 14 14 16 18

   Seed, ``WB_ERROR`` checks, bit required, error B at the edge, error B just before it, way state when done, way command replaced
   401, 298, 34, 0, 1, 131, 0
   402, 292, 31, 1, 0, 122, 0
   403, 317, 44, 1, 2, 130, 0
   404, 346, 37, 0, 0, 140, 0
   405, 245, 39, 0, 1, 121, 0
   406, 338, 35, 1, 0, 149, 0
   407, 259, 32, 0, 0, 92, 1
   408, 320, 44, 0, 0, 154, 0
   409, 257, 35, 0, 0, 103, 1
   410, 329, 38, 0, 0, 160, 0
   411, 293, 33, 0, 0, 138, 0
   412, 312, 37, 0, 1, 147, 0
   413, 309, 42, 0, 0, 148, 1
   414, 291, 50, 0, 0, 151, 0
   415, 343, 34, 1, 0, 160, 2
   416, 292, 41, 0, 0, 141, 0

Seeds 501 and 502 ran on the RTL before the MSHR file's registered target
read, with the command the soak target runs (``SFL_SOAK_PHASES=24`` and
``--case soak_1 --seed <seed>`` on the harness binary of ``make -f
dv/top/top.mk``), two at a time. Both pass. ``SAMPLER_DROPS`` read 0 at the
end of both. Seed 502 took one error B response just before the access phase,
and neither seed reached the edge of the ``WB_ERROR`` window or a replaced way
command. Both seeds also pass on the RTL with the registered part boundaries
of the MSHR file, ingress, data array and tag pipeline, in 1,522,560 and
1,377,335 cycles.

.. csv-table::
   :header-rows: 1
   :widths: 8 8 16 16 12 14 13 13

   Seed, Result, Cycles, Requests checked, Turnover, Invalidates under traffic, Sampler upsets, Predictor errors
   501, pass, "1,444,835", "391,045", 5.46, 250, 272, 18
   502, pass, "1,301,321", "380,627", 5.28, 257, 247, 18

.. csv-table::
   :header-rows: 1
   :widths: 10 14 14 14 14 16 18

   Seed, ``WB_ERROR`` checks, bit required, error B at the edge, error B just before it, way state when done, way command replaced
   501, 338, 33, 0, 0, 130, 0
   502, 334, 38, 0, 1, 148, 0

The other random cases take their traffic from the seed of their row, so
``--seed`` alone changes only their start-up state. ``--traffic-seed <n>`` on
the harness binary also moves the row seed, which the case prints in its first
line. The cases below ran from the harness binary with ``--case <case> --seed
<n> --traffic-seed <n>``, two at a time, on the present RTL.
``top/ecc_data_ue_traffic`` leaves alone a line whose picked granule is
already in error or poisoned, because two more flips there can read back as
correctable and lose its poison (SECDED detects two flipped bits in a clean
word, not two more in a word already in error). Seeds 302, 308, 314 and 316
each left one line alone, and at seed 1 the case poisons 87 lines and checks
722 memory writes.

.. csv-table::
   :header-rows: 1
   :widths: 40 14 16 30

   Case, Traffic seeds, Result, Cycles
   ``top/reads``, 301 to 316, 16 of 16 pass, "40,023 to 40,247"
   ``top/writes``, 301 to 316, 16 of 16 pass, "39,025 to 39,506"
   ``top/partial_writes``, 301 to 316, 16 of 16 pass, "40,878 to 41,960"
   ``top/backpressure``, 301 to 316, 16 of 16 pass, "41,677 to 42,384"
   ``top/same_line_stream``, 301 to 316, 16 of 16 pass, "39,571 to 40,187"
   ``top/stashes``, 301 to 316, 16 of 16 pass, "49,190 to 51,712"
   ``top/commit_under_traffic``, 301 to 316, 16 of 16 pass, "40,737 to 41,391"
   ``top/rr_reset_mid_traffic``, 301 to 316, 16 of 16 pass, "50,258 to 53,719"
   ``top/err_axi_targets_under_load``, 301 to 316, 16 of 16 pass, "41,692 to 43,145"
   ``top/ecc_data_ue_traffic``, 301 to 316, 16 of 16 pass, "41,819 to 42,678"
   ``top/axi_errors``, 301 to 316, 16 of 16 pass, "38,683 to 39,110"
   ``top/err_record_overflow_traffic``, 301 to 316, 16 of 16 pass, "43,566 to 45,406"
   ``top/apb_sweep_under_traffic``, 301 to 316, 16 of 16 pass, "108,872 to 109,007"
   ``top/secondary_misses``, 301 to 308, 8 of 8 pass, "21,934 to 22,221"
   ``top/write_through``, 301 to 308, 8 of 8 pass, "25,560 to 28,573"
   ``top/dirty_victims``, 301 to 308, 8 of 8 pass, "74,510 to 75,144"
   ``top/bypass``, 301 to 308, 8 of 8 pass, "26,137 to 28,871"
   ``top/apb_mixed_fields_under_traffic``, 301 to 308, 8 of 8 pass, "42,324 to 42,787"
   ``top/err_fill_error_then_ecc``, 301 to 308, 8 of 8 pass, "39,812"
   ``top/err_wb_error_during_walks``, 301 to 308, 8 of 8 pass, "112,832 to 113,572"
   ``top/exact_reconfig``, 301 to 308, 8 of 8 pass, "53,843 to 62,482"
   ``top/dr4_hit_fill_mix``, 301 to 308, 8 of 8 pass, "43,139 to 43,295"
   ``top/maint_clean_inval``, 301 to 308, 8 of 8 pass, "156,842 to 158,476"
   ``top/reset_mid_maint``, 301 to 308, 8 of 8 pass, "285,893 to 291,237"
   ``top/way_disable_write_race``, 301 to 308, 8 of 8 pass, "53,527 to 53,716"
   ``top/err_mesh_credit_orphan``, 301 to 308, 8 of 8 pass, "41,419 to 42,499"
   ``top/ras_multiple_errors``, 301 to 308, 8 of 8 pass, "2,724"
   ``top/err_fetch_error_meets_maint``, 301 to 308, 8 of 8 pass, "53,455 to 53,465"

Traffic seeds 401 to 413 ran on the present RTL and harness for each of the
28 cases above, with the same command, two at a time, from the binary that
``make soak`` built. All 364 runs pass. Seeds 414 to 416 were not run.
Requests checked are the reads and completions that the data checker
compared, and the cycles include the final clean.

.. csv-table::
   :header-rows: 1
   :widths: 34 12 14 20 20

   Case, Traffic seeds, Result, Cycles, Requests checked
   ``top/reads``, 401 to 413, 13 of 13 pass, "40,051 to 40,273", "3,200"
   ``top/writes``, 401 to 413, 13 of 13 pass, "39,091 to 39,531", "3,200"
   ``top/partial_writes``, 401 to 413, 13 of 13 pass, "40,611 to 41,493", "3,200"
   ``top/backpressure``, 401 to 413, 13 of 13 pass, "41,772 to 42,307", "2,000"
   ``top/same_line_stream``, 401 to 413, 13 of 13 pass, "40,304 to 41,117", "3,100"
   ``top/stashes``, 401 to 413, 13 of 13 pass, "49,815 to 52,177", "2,360"
   ``top/commit_under_traffic``, 401 to 413, 13 of 13 pass, "40,856 to 41,201", "4,000"
   ``top/rr_reset_mid_traffic``, 401 to 413, 13 of 13 pass, "50,316 to 53,414", "5,881 to 9,095"
   ``top/err_axi_targets_under_load``, 401 to 413, 13 of 13 pass, "42,253 to 43,076", "6,314 to 6,980"
   ``top/ecc_data_ue_traffic``, 401 to 413, 13 of 13 pass, "41,926 to 42,698", "3,000"
   ``top/axi_errors``, 401 to 413, 13 of 13 pass, "38,713 to 39,132", "1,581 to 1,594"
   ``top/err_record_overflow_traffic``, 401 to 413, 13 of 13 pass, "42,846 to 45,169", "7,072 to 9,383"
   ``top/secondary_misses``, 401 to 413, 13 of 13 pass, "21,959 to 22,391", "503 to 592"
   ``top/write_through``, 401 to 413, 13 of 13 pass, "25,703 to 29,096", "250"
   ``top/bypass``, 401 to 413, 13 of 13 pass, "26,508 to 29,922", "270"
   ``top/apb_mixed_fields_under_traffic``, 401 to 413, 13 of 13 pass, "42,423 to 43,117", "4,373 to 4,631"
   ``top/err_fill_error_then_ecc``, 401 to 413, 13 of 13 pass, "39,812", "26"
   ``top/dr4_hit_fill_mix``, 401 to 413, 13 of 13 pass, "43,104 to 43,353", "6,268"
   ``top/way_disable_write_race``, 401 to 413, 13 of 13 pass, "53,577 to 53,843", "9,936 to 10,095"
   ``top/err_mesh_credit_orphan``, 401 to 413, 13 of 13 pass, "41,199 to 42,343", "4,386 to 5,449"
   ``top/ras_multiple_errors``, 401 to 413, 13 of 13 pass, "2,742", "25"
   ``top/err_fetch_error_meets_maint``, 401 to 413, 13 of 13 pass, "53,455 to 53,575", "142"
   ``top/exact_reconfig``, 401 to 413, 13 of 13 pass, "54,642 to 62,529", "560"
   ``top/dirty_victims``, 401 to 413, 13 of 13 pass, "74,543 to 75,278", "2,800"
   ``top/apb_sweep_under_traffic``, 401 to 413, 13 of 13 pass, "108,935 to 109,070", "40,203 to 40,375"
   ``top/err_wb_error_during_walks``, 401 to 413, 13 of 13 pass, "112,887 to 113,743", "36,066 to 37,361"
   ``top/maint_clean_inval``, 401 to 413, 13 of 13 pass, "156,109 to 157,756", "259"
   ``top/reset_mid_maint``, 401 to 413, 13 of 13 pass, "286,207 to 289,106", "99,547 to 101,991"

Traffic seeds 501 and 502 ran on the RTL before the MSHR file's registered
target read for each of the 28 cases above, with the same command, two at a
time, from the binary of ``make -f dv/top/top.mk``. All 56 runs pass. Both
seeds also pass in all 28 cases on the RTL with the registered part boundaries
of the MSHR file, ingress, data array and tag pipeline.

.. csv-table::
   :header-rows: 1
   :widths: 34 12 14 20 20

   Case, Traffic seed, Result, Cycles, Requests checked
   ``top/reads``, 501, pass, "39,922", "3,200"
   ``top/reads``, 502, pass, "40,255", "3,200"
   ``top/writes``, 501, pass, "39,354", "3,200"
   ``top/writes``, 502, pass, "39,375", "3,200"
   ``top/partial_writes``, 501, pass, "41,000", "3,200"
   ``top/partial_writes``, 502, pass, "41,184", "3,200"
   ``top/backpressure``, 501, pass, "42,010", "2,000"
   ``top/backpressure``, 502, pass, "41,974", "2,000"
   ``top/same_line_stream``, 501, pass, "40,450", "3,100"
   ``top/same_line_stream``, 502, pass, "40,354", "3,100"
   ``top/stashes``, 501, pass, "50,538", "2,360"
   ``top/stashes``, 502, pass, "50,351", "2,360"
   ``top/commit_under_traffic``, 501, pass, "40,708", "4,000"
   ``top/commit_under_traffic``, 502, pass, "40,883", "4,000"
   ``top/rr_reset_mid_traffic``, 501, pass, "51,334", "6,791"
   ``top/rr_reset_mid_traffic``, 502, pass, "51,062", "6,575"
   ``top/err_axi_targets_under_load``, 501, pass, "42,457", "6,485"
   ``top/err_axi_targets_under_load``, 502, pass, "42,447", "6,362"
   ``top/ecc_data_ue_traffic``, 501, pass, "41,934", "3,000"
   ``top/ecc_data_ue_traffic``, 502, pass, "42,155", "3,000"
   ``top/axi_errors``, 501, pass, "38,963", "1,583"
   ``top/axi_errors``, 502, pass, "38,861", "1,584"
   ``top/err_record_overflow_traffic``, 501, pass, "44,856", "9,103"
   ``top/err_record_overflow_traffic``, 502, pass, "43,501", "7,689"
   ``top/secondary_misses``, 501, pass, "21,983", "521"
   ``top/secondary_misses``, 502, pass, "22,100", "530"
   ``top/write_through``, 501, pass, "27,362", "250"
   ``top/write_through``, 502, pass, "28,358", "250"
   ``top/bypass``, 501, pass, "26,301", "270"
   ``top/bypass``, 502, pass, "27,930", "270"
   ``top/apb_mixed_fields_under_traffic``, 501, pass, "42,507", "4,569"
   ``top/apb_mixed_fields_under_traffic``, 502, pass, "42,441", "4,472"
   ``top/err_fill_error_then_ecc``, 501, pass, "39,812", "26"
   ``top/err_fill_error_then_ecc``, 502, pass, "39,812", "26"
   ``top/dr4_hit_fill_mix``, 501, pass, "43,099", "6,268"
   ``top/dr4_hit_fill_mix``, 502, pass, "43,123", "6,268"
   ``top/way_disable_write_race``, 501, pass, "53,668", "10,022"
   ``top/way_disable_write_race``, 502, pass, "53,667", "9,987"
   ``top/err_mesh_credit_orphan``, 501, pass, "41,870", "4,961"
   ``top/err_mesh_credit_orphan``, 502, pass, "41,471", "4,645"
   ``top/ras_multiple_errors``, 501, pass, "2,742", "25"
   ``top/ras_multiple_errors``, 502, pass, "2,742", "25"
   ``top/err_fetch_error_meets_maint``, 501, pass, "53,455", "142"
   ``top/err_fetch_error_meets_maint``, 502, pass, "54,415", "142"
   ``top/exact_reconfig``, 501, pass, "58,407", "560"
   ``top/exact_reconfig``, 502, pass, "55,722", "560"
   ``top/dirty_victims``, 501, pass, "75,195", "2,800"
   ``top/dirty_victims``, 502, pass, "74,677", "2,800"
   ``top/apb_sweep_under_traffic``, 501, pass, "108,872", "40,267"
   ``top/apb_sweep_under_traffic``, 502, pass, "109,006", "40,388"
   ``top/err_wb_error_during_walks``, 501, pass, "113,050", "36,158"
   ``top/err_wb_error_during_walks``, 502, pass, "113,075", "36,403"
   ``top/maint_clean_inval``, 501, pass, "157,648", "259"
   ``top/maint_clean_inval``, 502, pass, "157,063", "259"
   ``top/reset_mid_maint``, 501, pass, "288,570", "100,932"
   ``top/reset_mid_maint``, 502, pass, "289,963", "102,534"

Invariants of the random cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness checks three invariants.

- A dirty line is written back at most once. Every AXI write of a line needs a
  mesh write to that line accepted after the previous AXI write of the line
  was issued, or still open when it was. Any other AXI write fails the case
  at once. This runs in every top-level case. An invalidate or a tag UE
  resets the rule for the lines it drops. The data checker closes the gap a
  write still open at the previous AXI write leaves: each AXI write must carry
  a version of the line later than the one memory already holds, so the same
  version written twice fails even when a write was open the first time.
  Only a write that leaves the line's bytes and poison as they were can hide
  a duplicate from this rule.
- A dirty line is written back at least once or is still resident. At the end
  of the soak and of every random case (those that call
  ``set_final_clean(true)``), ``TopTb::finish`` waits for any running cache
  command, issues ``CLEAN_ALL``, waits for it and for the AXI port to drain,
  and checks that memory holds the latest value of every line the case
  touched.
- After that clean, and at every quiet point of the soak, ``OCCUPANCY[p]``
  equals the valid lines of partition p counted through the backdoor. An
  uncorrectable tag word counts by its raw fields.

The final clean walks 32,768 ways and adds about that many cycles to each
case, which is why the directed cases leave it off.

Cover points
------------

The cover points are SVA ``cover property`` statements in modules under
``dv/coverage``, each bound to the unit it watches and reading only its ports
and stage registers. They are built with ``--coverage-user`` into every unit
test and top-level case that compiles their unit. The list the coverage run
checks is ``dv/coverage/cover_points.txt``.

Victim selector (``sfl_victim_sel_cov``):

- ``cov_victim_etr_neg8_tie``: learned victim at -8 with another candidate at -8
- ``cov_victim_etr_sign_tie``: learned victim at -k with a candidate at +k
- ``cov_victim_srrip_age3``: SRRIP victim at RRPV 0, the set ages by 3
- ``cov_victim_bypass``: a read miss bypassed by prediction
- ``cov_victim_none_eligible``: no way eligible
- ``cov_victim_invalid_way``: an invalid eligible way taken first

Tag pipeline (``sfl_tag_pipe_cov``):

- ``cov_tag_ue_victim_search``: an uncorrectable tag word in a set under victim search
- ``cov_tag_ce_on_hit``: a corrected tag word on a lookup without victim search
- ``cov_pipe_write_hit``, ``cov_pipe_mshr_join``, ``cov_pipe_bypass_alloc``,
  ``cov_pipe_write_through``, ``cov_pipe_dirty_victim``: the outcomes
- ``cov_pipe_tag_ue_dec2``: occupancy decrement for a dropped way
- ``cov_pipe_etr_decay_floor``: access count wraps in a set with a line at -8
- ``cov_pipe_retry_hit_slot``, ``cov_pipe_retry_tracker``: retry causes
- ``cov_pipe_starve_mshr``, ``cov_pipe_starve_wb``: the starvation reservation taken
- ``cov_pipe_starve_retry_mshr``, ``cov_pipe_starve_retry_wb``: an op commits while the entry
  that retried for lack of the class in the cycle before keeps it
- ``cov_pipe_maint_retry``: a maintenance operation retried
- ``cov_pipe_commit_ack``: a commit acknowledged

Slice (``sfl_slice_cov``):

- ``cov_commit_removes_reserved_way``: a commit removes a way an MSHR holds
- ``cov_write_hit_on_walked_way``: a write hit on a way being disabled while
  the walk of that set waits behind it
- ``cov_write_hit_on_disabling_way``: a write hit on a way being disabled

Predictor and sampler (``sfl_predictor_cov``, ``sfl_sampler_cov``):

- ``cov_pred_flush_during_train``, ``cov_pred_train_dropped``: flush against training
- ``cov_pred_train_at_max``, ``cov_pred_train_at_zero``: saturation
- ``cov_pred_srrip_force``, ``cov_pred_flush_done``: ECC force and flush end
- ``cov_sampler_expiry``, ``cov_sampler_match``, ``cov_sampler_replace_oldest``,
  ``cov_sampler_expiry_and_match``: sampler events
- ``cov_sampler_train_backpressure``, ``cov_sampler_train_lost``: training queue
- ``cov_sampler_rotate``: rotation

MSHR file (``sfl_mshr_cov``):

- ``cov_mshr_all_busy``: no MSHR free
- ``cov_mshr_targets_full``: an MSHR reaches 8 targets
- ``cov_mshr_read_error_with_write``: an AXI read error on a fetch with a write target
- ``cov_mshr_fill_waits_bank``, ``cov_mshr_wdb_port_waits``,
  ``cov_mshr_r_backpressure``: fill engine waits
- ``cov_mshr_join_closed_by_push``: a P3 join refused because the entry's R
  beat was pushed into the R FIFO in the cycle before

Data array (``sfl_data_array_cov``):

- ``cov_data_stall_req``, ``cov_data_fill_with_stall``: stalls
- ``cov_data_partial_merge``, ``cov_data_scrub``: commands
- ``cov_data_ce``, ``cov_data_ue``: data ECC results

Ingress (``sfl_ingress_cov``):

- ``cov_ingress_fill_port_stall``: the 16-cycle fill port bound fires
- ``cov_ingress_req_and_wdata``: request and write data in one cycle
- ``cov_ingress_maint_waits``: maintenance waits while a request issues
- ``cov_ingress_maint_grant_stall``, ``cov_ingress_maint_grant_after_stall``:
  a stall in the cycle after a maintenance grant, and a grant in the cycle
  after a stall
- ``cov_ingress_hold``: requests arrive during a commit hold
- ``cov_ingress_wdata_orphan``, ``cov_ingress_wdata_id``,
  ``cov_ingress_req_credit``: mesh protocol errors

Write-back buffer (``sfl_wbb_cov``):

- ``cov_wbb_wb_full``, ``cov_wbb_tracker_full``: no free entry
- ``cov_wbb_tracker_hit``: a lookup meets a live tracker entry
- ``cov_wbb_write_waits``, ``cov_wbb_write_error``: AXI write side

AXI master (``sfl_axi_master_cov``):

- ``cov_axi_read_error``, ``cov_axi_write_error``: error responses
- ``cov_axi_stray_r``, ``cov_axi_stray_b``: stray beats
- ``cov_axi_read_req_waits``, ``cov_axi_rready_low``: backpressure

Stash and response unit (``sfl_stash_rsp_cov``):

- ``cov_rsp_stash_override``: a stash under the partition override
- ``cov_rsp_slots_exhausted``, ``cov_rsp_reserve_and_release``: slot accounting
- ``cov_rsp_hit_and_fill_push``: both queues written in one cycle
- ``cov_rsp_send_and_credit``, ``cov_rsp_credit_overflow``: response credits

Maintenance engine (``sfl_maint_cov``):

- ``cov_maint_refused_busy``, ``cov_maint_refused_before_init``: refusals
- ``cov_maint_both_classes_busy``: cache and predictor commands together
- ``cov_maint_walk_retry``: a disable walk retried on a reserved way
- ``cov_maint_way_disabled``: a way reaches disabled
- ``cov_maint_scrub_issued``: a scrub operation issued
- ``cov_maint_wb_error``: a B error seen by a command

Partition controller (``sfl_partition_ctrl_cov``):

- ``cov_part_min_by_forward``, ``cov_part_max_by_forward``: a quota flag
  turns in the cycle of its update
- ``cov_part_dec_dec2_same``: both decrements name one partition
- ``cov_part_dec_at_zero``: a decrement at zero occupancy
- ``cov_part_selector_floor``, ``cov_part_selector_ceiling``: selector saturation

Error records (``sfl_err_rec_cov``):

- ``cov_err_same_cycle_sources``: two sources in one cycle
- ``cov_err_record_overflow``: the first-error record overflows
- ``cov_err_irq``: the interrupt rises

Coverage run
------------

``make test`` builds every unit test and the top-level harness with
``--coverage-line --coverage-user`` and the cover modules bound, besides the
assertions and bound checkers, and each run writes its data under
``build/cov/data``. The tests run once, with the suite seed, and there is no
separate coverage build. ``make coverage`` runs ``make test`` (once, when both
are named on one command line), merges the data with ``verilator_coverage``,
and prints per-unit line and branch figures and every cover point. The merged
data, an lcov file and the sources annotated by ``verilator_coverage``, which
marks every uncovered point, are left in ``build/cov``. A failing test is reported and its data is
not counted unless the known-issues list names it.

The coverage counters and cover modules add variables to the model, so the
random start-up values under ``--x-initial unique`` need not match those of a
build without coverage at the same seed. Mutants and ``make formal-sim`` are
built without coverage.
