Replacement quality
===================

The slice replaces lines by SRRIP or by the learned policy, which ranks ways by
an estimated time to reuse taken from the predictor, and set dueling picks one
of the two per partition. We count the misses the RTL takes under each forced
policy and under dueling on the team's adversarial traces, and compare them
with LRU, SRRIP and Belady's MIN, which may leave the incoming line out
(bypass), computed by the reference model on the same traces.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Trace
     - Target
   * - cyclic working set of 1.25 times the capacity
     - the learned policy closes at least half of the gap between LRU and MIN
       misses
   * - stream over a resident working set
     - the learned policy takes at most 2% more misses than SRRIP

Both targets apply to the 2,048-set slice. The other families (stream,
alternating phases, aliased signatures, imbalanced partitions and the
partition mix) have no target of their own. Their figures are reported to show
where the learned policy and dueling stand.

Method
------

The measurement is the make fragment ``dv/quality/quality.mk``, which the root
Makefile includes.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

   * - Target
     - Sets
     - Use
   * - ``make quality``
     - 256
     - CI. The harness is built with ``SFL_SET_BITS`` = 8 and the output goes
       to ``build/quality``.
   * - ``make quality-full``
     - 2,048
     - Outside CI. The full slice with traces eight times longer, output in
       ``build/quality_full``. Run it in the background.

The harness in ``dv/quality`` is a Verilator testbench of ``sfl_slice`` built
on the top-level harness classes, so the mesh station, the AXI memory, the APB
master and the data checker are the ones the top-level tests use. Every family
runs as its own process, ``JOBS`` at a time, and the table is written to
``table.txt`` in the output folder.

- The traces are those of the model's own quality table (``make -C dv/model
  quality``), with its fixed seeds and its lengths counted in capacities, so
  they scale with the slice. Nothing is shortened.
- The partition mix runs two partitions at once. Partition 0 loops over 0.625
  times the capacity on half the accesses. Partition 1 runs the aliased family
  on the other half, a loop over a quarter of the capacity and a stream whose
  signatures fold onto the loop's predictor entries. The partitions sit in
  different predictor groups.
- Every record is a read with the record's line address, signature and
  partition. Records are issued in trace order as fast as request credits
  allow, so up to 32 are in flight.
- Memory answers every AR after exactly 120 cycles with no backpressure.
- Each family is run three times from reset, with ``POLICY.POLICY_MODE`` at 2
  (learned), 1 (SRRIP) and 0 (dueling), written with a commit.
  ``BYPASS_ENABLE`` stays at its reset value of 1, as does every other
  register, so each run starts with a cold cache, a freshly initialized
  predictor and every selector at 512.
- RTL misses are the rise of ``MISS_COUNT`` summed over all partitions. The
  harness also counts AR handshakes and fails the run when the two differ,
  because every primary miss of a read makes exactly one AXI read.
- Each trace is counted twice. The ``all`` window is the whole trace, warm-up
  included. The ``half2`` window is the second half. The harness drains the
  slice after the first half and reads the counters, so the window is exact.
  The model counts the same windows.
- Every read response is compared with memory by the data checker, and a run
  also fails on an RTL assertion, a missing response, a credit error, or
  ``STATUS.SRRIP_FORCE`` found set at the end.
- Every miss count of a window, RTL or model, must lie between the window's
  compulsory misses (lines first read in the window) and its reads, and MIN
  must not exceed LRU or SRRIP. A count outside these bounds fails the family
  with no figure, because it comes from a broken run or reference.

The expected values are those of the model. The gap uses the LRU and MIN
counts of the policy simulators. The stream-over-resident target compares the
RTL learned count with the SRRIP count of the policy simulator, and with the
RTL's own SRRIP run as well, so an RTL SRRIP that takes extra misses cannot
ease the target. Both comparisons must stay within 2%.

A target is printed as ``PASS`` or ``MISS`` for each window, with its figure.
The make target fails when a family fails its checks, misses a target, or
exits with any code but that of a pass or a miss, and when its list of
families differs from the harness's own (``sfl_quality --list``). Dueling has
no target, and its column is reported against the better of the two forced
RTL runs of the same window.

Results at 256 sets
-------------------

The 256-set figures below were measured by ``make quality`` in CI on the
present RTL. The 2,048-set figures were measured on an
RTL and harness that differ from the present ones in the APB reset rule, the
R FIFO's MSHR index queue, the commit drain's flop enable, the registered
join and maintenance-grant chains, the stall taken off the write-data buffer
grant and the fill port, and the harness's reset stimulus, none of which
touches replacement. ``make quality-full`` has not been run on the present
RTL.

Misses per window from ``make quality``. LRU, SRRIP and MIN come
from the plain policy simulators of the model, and the model learned and
dueling figures from the slice model with one request at a time. Gap closed is
(LRU - RTL learned) / (LRU - MIN), and the last column is RTL dueling against
the better of RTL learned and RTL SRRIP.

.. csv-table::
   :header-rows: 1
   :widths: 18 7 9 9 9 9 9 9 9 9 9 9 9

   Trace, Window, Reads, RTL learned, RTL SRRIP, RTL dueling, Model LRU, Model SRRIP, Model MIN, Model learned, Model dueling, Gap closed, Dueling vs better
   stream, all, "16,384", "16,384", "16,384", "16,384", "16,384", "16,384", "16,384", "16,384", "16,384", no gap, +0.00%
   stream, half2, "8,192", "8,192", "8,192", "8,192", "8,192", "8,192", "8,192", "8,192", "8,192", no gap, +0.00%
   cyclic, all, "81,920", "23,232", "81,920", "30,868", "81,920", "81,920", "20,480", "23,236", "30,865", 95.5%, +32.87%
   cyclic, half2, "40,960", "9,600", "40,960", "13,274", "40,960", "40,960", "8,192", "9,608", "13,255", 95.7%, +38.27%
   alternating, all, "65,536", "42,756", "45,056", "47,603", "45,056", "45,056", "35,840", "42,764", "47,578", 25.0%, +11.34%
   alternating, half2, "32,768", "16,736", "22,528", "24,271", "22,528", "22,528", "16,384", "16,736", "24,228", 94.3%, +45.02%
   aliased, all, "81,920", "50,995", "43,362", "46,246", "49,900", "43,362", "43,322", "51,135", "46,342", -16.6%, +6.65%
   aliased, half2, "40,960", "22,225", "20,614", "21,062", "24,419", "20,614", "20,614", "22,365", "21,102", 57.7%, +2.17%
   imbalanced, all, "81,920", "66,725", "81,920", "65,908", "81,920", "81,920", "60,183", "66,744", "65,874", 69.9%, -1.22%
   imbalanced, half2, "40,960", "31,737", "40,960", "30,899", "40,960", "40,960", "28,592", "31,761", "30,871", 74.6%, -2.64%
   stream over resident, all, "81,920", "43,133", "43,653", "43,247", "46,548", "43,653", "42,949", "43,196", "43,296", 94.9%, +0.26%
   stream over resident, half2, "40,960", "20,339", "20,339", "20,339", "21,051", "20,339", "20,339", "20,339", "20,351", 100.0%, +0.00%
   partition mix, all, "81,920", "30,418", "62,700", "31,826", "67,600", "62,744", "24,096", "30,100", "32,241", 85.5%, +4.63%
   partition mix, half2, "40,960", "11,076", "30,700", "11,533", "32,884", "30,700", "10,338", "10,995", "11,756", 96.7%, +4.13%

The verdicts at both sizes are these.

.. list-table::
   :header-rows: 1
   :widths: 40 12 24 24

   * - Target
     - Window
     - 256 sets, RTL (``make quality``)
     - 2,048 sets, RTL (``make quality-full``)
   * - cyclic, gap closed at least 50%
     - all
     - PASS, 95.5%
     - PASS, 95.6%
   * - cyclic, gap closed at least 50%
     - half2
     - PASS, 95.7%
     - PASS, 95.9%
   * - stream over resident, at most +2% against SRRIP
     - all
     - PASS, -1.20%
     - PASS, +0.00%
   * - stream over resident, at most +2% against SRRIP
     - half2
     - PASS, +0.00%
     - PASS, +0.00%

Every run passed the data checker with no harness or assertion failure.

The RTL SRRIP count equals the model SRRIP count in every family but the
partition mix, where it is 44 misses (0.07%) lower. The RTL learned count is
within 1.1% of the model learned count in every family, and the RTL dueling
count within 1.9%. The model is exact only for requests that are each alone in
the slice. With 32 reads in flight a way reserved by a fetch is not eligible,
a predictor lookup can see a training update later than the model does, and
the sampler may drop updates under load. These effects move the counts a
little in either direction and change no verdict.

Results at 2,048 sets
---------------------

``make quality-full`` runs the same families on the 2,048-set RTL with traces
eight times longer. The families were run one at a time through the rule that
``make quality-full`` uses for each family's log
(``build/quality_full/<family>.log`` in ``dv/quality/quality.mk``, with 11
set-index bits and the three-hour time-out), up to three at once, and the
table and verdicts were put together from the logs in the same way as the
target. The harness's family list matched the make fragment's. A run of the
whole target on the same RTL passed and gave the same table, miss for miss.
The columns are those of the 256-set table.

.. csv-table::
   :header-rows: 1
   :widths: 18 7 9 9 9 9 9 9 9 9 9 9 9

   Trace, Window, Reads, RTL learned, RTL SRRIP, RTL dueling, Model LRU, Model SRRIP, Model MIN, Model learned, Model dueling, Gap closed, Dueling vs better
   stream, all, "131,072", "131,072", "131,072", "131,072", "131,072", "131,072", "131,072", "131,072", "131,072", no gap, +0.00%
   stream, half2, "65,536", "65,536", "65,536", "65,536", "65,536", "65,536", "65,536", "65,536", "65,536", no gap, +0.00%
   cyclic, all, "655,360", "185,600", "655,360", "202,053", "655,360", "655,360", "163,840", "185,624", "202,049", 95.6%, +8.86%
   cyclic, half2, "327,680", "76,288", "327,680", "83,047", "327,680", "327,680", "65,536", "76,336", "83,064", 95.9%, +8.86%
   alternating, all, "524,288", "341,626", "360,448", "385,768", "360,448", "360,448", "286,720", "341,640", "385,768", 25.5%, +12.92%
   alternating, half2, "262,144", "134,048", "180,224", "205,106", "180,224", "180,224", "131,072", "134,048", "205,106", 93.9%, +53.01%
   aliased, all, "655,360", "389,134", "350,465", "353,999", "369,658", "350,480", "344,997", "388,646", "354,031", -79.0%, +1.01%
   aliased, half2, "327,680", "171,923", "164,059", "164,278", "177,239", "164,059", "164,059", "171,625", "164,298", 40.3%, +0.13%
   imbalanced, all, "655,360", "560,840", "655,360", "508,474", "655,360", "655,360", "482,173", "560,856", "508,474", 54.6%, -9.34%
   imbalanced, half2, "327,680", "268,936", "327,680", "232,046", "327,680", "327,680", "229,896", "268,950", "232,046", 60.1%, -13.72%
   stream over resident, all, "655,360", "343,829", "343,829", "343,829", "353,235", "343,829", "343,829", "343,829", "343,829", 100.0%, +0.00%
   stream over resident, half2, "327,680", "163,682", "163,682", "163,682", "173,088", "163,682", "163,682", "163,682", "163,682", 100.0%, +0.00%
   partition mix, all, "655,360", "250,792", "501,237", "261,015", "517,120", "501,336", "192,505", "250,470", "260,984", 82.0%, +4.08%
   partition mix, half2, "327,680", "89,145", "245,519", "82,765", "256,129", "245,519", "82,116", "88,871", "82,755", 96.0%, -7.16%

Both targets hold in the RTL at full size. The learned policy closes 95.6%
(all) and 95.9% (half2) of the gap on the cyclic family, and takes exactly as
many misses as SRRIP on the stream over a resident set in both windows, against
the model's SRRIP and the RTL's own. Every family exited with the code of a
pass, and every run passed the data checker with no harness or assertion
failure.

The RTL SRRIP count equals the model SRRIP count in every window but the whole
trace of two families, aliased (15 misses lower) and the partition mix (99
lower). The RTL learned count is within 0.31% of the model learned count in
every window, and the RTL dueling count within 0.02%.

Dueling beats both forced policies on the imbalanced family (-9.34% all,
-13.72% half2) and on the second half of the partition mix (-7.16%). It trails
the better forced policy on the alternating family by 12.92% (all) and 53.01%
(half2), on cyclic by 8.86%, on the whole partition mix by 4.08% and on aliased
by 1.01%. On the aliased family the forced learned policy takes 11.03% more
misses than the model's SRRIP over the whole trace and 4.79% more in the
second half, and 5.3% more than LRU over the whole trace.

The same targets in the reference model alone (``make -C dv/model quality``,
2,048 sets by default), which runs one request at a time, for comparison.
That target was not run again on the RTL of the tables above, but every rate
below equals the matching model count of the table above divided by the
reads.

.. csv-table::
   :header-rows: 1
   :widths: 22 8 10 10 10 10 10 10

   Trace, Window, Accesses, LRU, SRRIP, MIN, Learned, Dueling
   cyclic, all, "655,360", 100.00%, 100.00%, 25.00%, 28.32%, 30.83%
   cyclic, half2, "327,680", 100.00%, 100.00%, 20.00%, 23.30%, 25.35%
   stream over resident, all, "655,360", 53.90%, 52.46%, 52.46%, 52.46%, 52.46%
   stream over resident, half2, "327,680", 52.82%, 49.95%, 49.95%, 49.95%, 49.95%
   stream, all, "131,072", 100.00%, 100.00%, 100.00%, 100.00%, 100.00%
   alternating, all, "524,288", 68.75%, 68.75%, 54.69%, 65.16%, 73.58%
   alternating, half2, "262,144", 68.75%, 68.75%, 50.00%, 51.14%, 78.24%
   aliased, all, "655,360", 56.41%, 53.48%, 52.64%, 59.30%, 54.02%
   aliased, half2, "327,680", 54.09%, 50.07%, 50.07%, 52.38%, 50.14%
   imbalanced, all, "655,360", 100.00%, 100.00%, 73.57%, 85.58%, 77.59%
   imbalanced, half2, "327,680", 100.00%, 100.00%, 70.16%, 82.08%, 70.81%
   partition mix, all, "655,360", 78.91%, 76.50%, 29.37%, 38.22%, 39.82%
   partition mix, half2, "327,680", 78.16%, 74.93%, 25.06%, 27.12%, 25.25%

The model closes 95.6% (all) and 95.9% (half2) of the LRU-to-MIN gap on the
cyclic family, and the learned policy takes exactly as many misses as SRRIP
(+0.00%) on the stream over a resident set in both windows, as the RTL does.

Set dueling
-----------

Dueling is meant to keep every partition near the better of the two policies.
A primary miss of any partition counts toward every selector whose leader set
it falls in. A selector that counts only its own partition's misses falls well
behind the better forced policy on two families in the model (``make -C
dv/model quality``, with ``SET_BITS=8`` for 256 sets):

.. csv-table::
   :header-rows: 1
   :widths: 28 12 15 15 15 15

   "Family, window", Sets, Learned, SRRIP, "Dueling, own misses", "Dueling, all misses"
   "imbalanced, all", 256, 80.77%, 100.00%, 97.08%, 80.27%
   "imbalanced, all", "2,048", 85.53%, 100.00%, 98.03%, 77.60%
   "imbalanced, half2", "2,048", 81.93%, 100.00%, 97.22%, 70.82%
   "partition mix, all", 256, 36.83%, 76.59%, 45.08%, 39.73%
   "partition mix, all", "2,048", 38.03%, 76.50%, 45.24%, 39.99%
   "partition mix, half2", "2,048", 27.41%, 74.93%, 38.52%, 25.26%

The figures are miss rates of the reference model with the bypass from a
predicted distance of 64 and a reset value of 64 (see the next section). In
the imbalanced family partition 0 streams. Its own misses are the same under
both policies, so its selector drifts around 512 and half the time its
followers insert the stream with SRRIP, which pushes out the loops of
partitions 1 to 3. The cost of a partition's policy shows in the misses of the
others, which is why every partition's misses count. P2 evaluates the leader
function for all 16 partitions (32 compares of the set index against
constants) and P3 carries the two 16-bit vectors to the partition controller.
The learned flags are taken from the registered selectors without the P3 miss
of the same cycle (Microarchitecture, Stalls and bypasses).

Counting every partition's misses, dueling beats both forced policies in the
model on the imbalanced family at 2,048 sets and on the second half of the
partition mix, and moves no other family by more than 0.2 points.

In the RTL at 256 sets (``make quality``) dueling beats both forced policies
on the imbalanced family (-1.22% all, -2.64% half2 against the better one). It
trails the better forced policy on cyclic (+32.87%), alternating (+11.34%),
aliased (+6.65%) and the partition mix (+4.63%), all over the whole trace.
In the RTL at 2,048 sets (``make quality-full``) dueling beats both forced
policies on the imbalanced family (-9.34% all, -13.72% half2) and
on the second half of the partition mix (-7.16%). It trails the better forced
policy on alternating (+12.92%), cyclic (+8.86%), the partition mix (+4.08%)
and aliased (+1.01%), all over the whole trace. The causes are these:

- Leader overhead at 256 sets. There are 32 leader sets of each policy per
  partition at every size, so at 256 sets one set in eight is a fixed SRRIP
  leader for partition 0. On the cyclic family those sets miss every access.
  The overhead falls to one set in 64 at 2,048 sets, where the product runs.
  With two partitions the leaders of each are distinct, so in the partition
  mix a quarter of the 256 sets run SRRIP for one of them.
- Phase lag on the alternating family. Each stream phase is followed by a loop
  phase in which the leaders of the two policies differ only during the
  loop's first pass. The selector needs more leader misses than that pass
  gives to cross 512, so it follows the previous phase and dueling takes more
  misses than either forced policy. A selector limited to plus or minus 128
  around 512 brings the alternating family from 72.40% to 68.88% (model, 256
  sets, all window) and changes no other family by more than 0.5 points. It
  is not used, because it changes ``DUEL_SEL`` as software sees it and still
  leaves dueling behind the learned policy (65.25%).
- Leader placement against the sampled sets has no effect on training,
  because the sampler records every access to a sampled set whatever policy
  the set runs. Only the hit bit of the recorded index depends on the policy.

The learned policy on aliased signatures
----------------------------------------

The aliased family interleaves a loop over half the capacity with a stream.
Both use two signatures, and the stream's fold onto the same miss entries of
the predictor as the loop's. The bypass threshold and the predictor's reset
value are set by this family. With the bypass from a predicted distance of
64 and a reset value of 64, ``make quality`` gave 54,993 misses for the
forced learned policy at 256 sets, against 43,362 for SRRIP and 49,900 for
LRU, and the model took 54,845.

The cause is the bypass. The shared miss entry is trained with 127 by every
stream line and with about 16 by a loop line that missed and came back, and
with steps of a sixteenth it settles near 127. With a threshold of 64 the
predicted value is 8, which beats every ETR but an overdue -8, so a loop line
that has missed once is bypassed on every later pass. Its hit entry is never
used again, and the loop's misses only move the miss entry a few steps down
before the stream pushes it back. The ETR assignment alone does no such harm.
A line installed at ETR 7 with an aliased signature is the first victim, but
it gets the hit entry's ETR at its first hit.

These variants were compared on a copy of the reference model, one at a time,
against the model's quality table at 256 sets (learned miss rate, all window,
and half2 in parentheses):

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Variant
     - Aliased
     - Stream over resident
     - Cyclic
     - Imbalanced
   * - bypass from a value above every ETR, reset 64
     - 66.95 (60.22)
     - 52.75 (49.66)
     - 28.20 (23.75)
     - 80.77 (77.29)
   * - bypass only from a distance of 96, reset 64
     - 62.93 (55.38)
     - 54.79 (49.66)
     - 27.92 (23.57)
     - 80.17 (76.25)
   * - training step of a no-reuse sample a thirty-second
     - 63.85 (56.52)
     - 52.75 (49.66)
     - 28.20 (23.75)
     - 79.69 (75.64)
   * - oldest sampler entry trains with its age, not 127
     - 59.98 (50.63)
     - 52.81 (49.66)
     - 28.20 (23.75)
     - 86.49 (84.58)
   * - one read miss in eight never bypassed
     - 65.74 (59.11)
     - 54.00 (49.66)
     - 28.10 (23.73)
     - 83.66 (80.92)
   * - bypass only at 127, reset 127
     - 62.29 (53.74)
     - 52.71 (49.66)
     - 28.26 (23.03)
     - 81.03 (76.18)
   * - bypass only from 96, reset 96 (adopted)
     - 62.42 (54.60)
     - 52.73 (49.66)
     - 28.36 (23.46)
     - 81.47 (77.54)

SRRIP is 52.93 (50.33) on aliased and 53.29 (49.66) on the stream over a
resident set. Training the oldest entry with its age helps aliased most, but
it makes the stream phases of the alternating family look like reuse (65.33%
to 73.84%) and costs the imbalanced family six points. A bypass threshold
alone delays the bypass of a new stream until its entry has climbed from the
reset value, and that warm-up breaks the stream-over-resident target (54.79%
against 53.29% for SRRIP, +2.8%). Raising the reset value to the same
threshold removes that cost, because a signature with no history is bypassed
from the start as before. The adopted variant keeps both targets, and its
other costs are small. Imbalanced rises by 0.7 points, and the partition mix
goes from 36.83% to 36.74% (all) and from 26.06% to 26.84% (half2). A bypass
only at 127 helps aliased a little more but takes the partition mix to 37.77%
and 28.43%.

The adopted rule is in the specification (Sweetfern-LLC slice interface,
Victim choice and Predictor, and ``PRED_RESET_VALUE`` resets to 0x60), and
the model and the RTL follow it.

In the RTL (``make quality``, 256 sets) the learned policy takes 50,995 misses
over the whole trace and 22,225 in the second half. LRU takes 49,900 and
24,419, and SRRIP 43,362 and 20,614. The learned policy still loses to SRRIP
(+17.6% and +7.8%), and over the whole trace to LRU by 2.2%. A single shared
entry cannot tell the two signatures apart, and a loop line that misses is
installed at ETR 7 and is often the next victim before its reuse. We see no
fix of this within the present predictor entry, which holds one distance per
signature and no confidence.

Known issues
------------

- Dueling trails the better forced policy on the alternating family at both
  sizes, because the selector follows the previous phase. Over the whole trace
  it takes 11.34% more misses at 256 sets (``make quality``) and 12.92% more at
  2,048 sets (``make quality-full``).
- Dueling also trails on cyclic, aliased and the partition mix, mostly through
  the fixed leader sets, whose share is eight times larger at 256 sets than at
  2,048. Over the whole trace it takes 32.87%, 6.65% and
  4.63% more misses than the better forced policy at 256 sets
  (``make quality``), and 8.86%, 1.01% and 4.08% more at 2,048 sets
  (``make quality-full``).
- The learned policy takes 17.6% more misses than SRRIP on aliased signatures
  at 256 sets (``make quality``) and 11.0% more at 2,048 sets
  (``make quality-full``). It is also 2.2% and
  5.3% above LRU there. No target covers that family.

Run time
--------

``make quality`` took 23 minutes of wall time and 7.1 minutes of CPU, build
included, with ``JOBS=2`` on three shared cores. A CI run on 8 cores took
under 5 minutes of wall time.

The whole of ``make quality-full`` took 28 minutes of wall time and 43 minutes
of CPU, build included, with ``JOBS=2`` on five cores. Timed on its own, the
2,048-set harness build took 5.3 minutes of CPU and peaked at 1.5 GB in one
compiler process, so it needs that much free memory. In the runs of one
family at a time the seven families took 34.6 minutes of CPU together. No
simulation used more than 180 MB. The wall times below are those of the runs
of one family at a time on a shared host, and vary with its load.

.. csv-table::
   :header-rows: 1
   :widths: 40 20 20

   Family (``make quality-full``), "CPU, minutes", "Wall time, minutes"
   stream, 1.4, 3.4
   cyclic, 5.2, 8.8
   alternating, 5.4, 24.5
   aliased, 5.4, 24.8
   imbalanced, 6.3, 19.4
   stream over resident, 5.5, 5.5
   partition mix, 5.3, 17.1
