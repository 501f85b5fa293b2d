Replacement quality
===================

The slice replaces lines by SRRIP or by the learned policy, which ranks ways by
an estimated time to reuse taken from the predictor. We measure how many misses
the RTL takes under each forced policy on the team's adversarial traces, and
compare them with LRU, SRRIP and Belady's MIN computed by the reference model on
the same traces.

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

The other families (stream, alternating phases, aliased signatures and
imbalanced mixes) have no target of their own. Their figures are reported to
show where the learned policy stands.

Method
------

The measurement is the ``quality`` target of the make fragment
``dv/quality/quality.mk``, which the root Makefile includes. It can also be run
on its own::

   make -f dv/quality/quality.mk quality

The harness in ``dv/quality`` is a Verilator testbench of ``sfl_slice`` built
on the top-level harness classes, so the mesh station, the AXI memory, the APB
master and the data checker are the ones the top-level tests use. Every family
runs as its own process, two at a time, and the table is written to
``build/quality/table.txt``.

- The RTL is built with ``SFL_SET_BITS`` = 8 (256 sets, 16 ways, 4,096 lines)
  by default. ``QUALITY_SET_BITS=11`` builds the full 2,048-set slice, and the
  traces scale with the capacity.
- The traces are those of the model's own quality table, with its fixed seeds
  and its lengths counted in capacities. Nothing is shortened.
- Every record is a read with the record's line address, signature and
  partition. Records are issued in trace order as fast as request credits
  allow, so up to 32 are in flight.
- Memory answers every AR after exactly 120 cycles with no backpressure.
- The policy is forced through ``POLICY.POLICY_MODE`` (2 learned, 1 SRRIP) and a
  commit, with ``BYPASS_ENABLE`` at its reset value of 1 and every other
  register at reset. Each policy run starts from reset with a cold cache and a
  freshly initialized predictor.
- RTL misses are the rise of ``MISS_COUNT`` summed over all partitions. The
  harness also counts AR handshakes and fails the run when the two differ,
  because every primary miss of a read makes exactly one AXI read.
- Each trace is counted twice. The ``all`` window is the whole trace, warm-up
  included. The ``half2`` window is the second half, which leaves the first half
  out as warm-up. The harness drains the slice after the first half and reads
  the counters, so the window is exact. The model counts the same windows.
- Every read response is compared with memory by the data checker, and a run
  also fails on an RTL assertion, a missing response, a credit error, or
  ``STATUS.SRRIP_FORCE`` found set at the end.

A target is printed as ``PASS`` or ``MISS`` for each window, with its figure.
The make target fails when a family fails its checks or misses a target.

Results
-------

Misses per window at 256 sets. LRU, SRRIP and MIN come from the plain policy
simulators of the model, and the model learned figure from the slice model in
forced learned mode with one request at a time. The gap column is
(LRU - RTL learned) / (LRU - MIN), and the last column is RTL learned against
RTL SRRIP.

.. list-table::
   :header-rows: 1
   :widths: 20 8 9 9 9 9 9 9 9 9 10

   * - Trace
     - Window
     - Reads
     - RTL learned
     - RTL SRRIP
     - Model LRU
     - Model SRRIP
     - Model MIN
     - Model learned
     - Gap closed
     - Learned vs SRRIP
   * - stream
     - all
     - 16,384
     - 16,384
     - 16,384
     - 16,384
     - 16,384
     - 16,384
     - 16,384
     - no gap
     - +0.00%
   * - stream
     - half2
     - 8,192
     - 8,192
     - 8,192
     - 8,192
     - 8,192
     - 8,192
     - 8,192
     - no gap
     - +0.00%
   * - cyclic
     - all
     - 81,920
     - 22,784
     - 81,920
     - 81,920
     - 81,920
     - 20,480
     - 22,784
     - 96.2%
     - -72.19%
   * - cyclic
     - half2
     - 40,960
     - 9,692
     - 40,960
     - 40,960
     - 40,960
     - 8,192
     - 9,724
     - 95.4%
     - -76.34%
   * - alternating
     - all
     - 65,536
     - 42,812
     - 45,056
     - 45,056
     - 45,056
     - 35,840
     - 42,816
     - 24.3%
     - -4.98%
   * - alternating
     - half2
     - 32,768
     - 16,544
     - 22,528
     - 22,528
     - 22,528
     - 16,384
     - 16,544
     - 97.4%
     - -26.56%
   * - aliased
     - all
     - 81,920
     - 55,892
     - 43,362
     - 49,900
     - 43,362
     - 43,322
     - 55,831
     - -91.1%
     - +28.90%
   * - aliased
     - half2
     - 40,960
     - 22,752
     - 20,614
     - 24,419
     - 20,614
     - 20,614
     - 22,724
     - 43.8%
     - +10.37%
   * - imbalanced
     - all
     - 81,920
     - 66,549
     - 81,920
     - 81,920
     - 81,920
     - 60,183
     - 66,585
     - 70.7%
     - -18.76%
   * - imbalanced
     - half2
     - 40,960
     - 31,662
     - 40,960
     - 40,960
     - 40,960
     - 28,592
     - 31,710
     - 75.2%
     - -22.70%
   * - stream over resident
     - all
     - 81,920
     - 44,741
     - 43,653
     - 46,548
     - 43,653
     - 42,949
     - 44,741
     - 50.2%
     - +2.49%
   * - stream over resident
     - half2
     - 40,960
     - 20,339
     - 20,339
     - 21,051
     - 20,339
     - 20,339
     - 20,339
     - 100.0%
     - +0.00%

.. list-table::
   :header-rows: 1
   :widths: 40 12 24 24

   * - Target
     - Window
     - 256 sets
     - 2,048 sets
   * - cyclic, gap closed at least 50%
     - all
     - PASS, 96.2%
     - PASS, 96.2%
   * - cyclic, gap closed at least 50%
     - half2
     - PASS, 95.4%
     - PASS, 95.5%
   * - stream over resident, at most +2% against SRRIP
     - all
     - MISS, +2.49%
     - MISS, +2.38%
   * - stream over resident, at most +2% against SRRIP
     - half2
     - PASS, +0.00%
     - PASS, +0.00%

At 2,048 sets the traces are eight times longer (655,360 reads for cyclic,
aliased, imbalanced and stream over resident). The other figures of that run
are close to the 256-set ones: the learned policy closes 25.4% (all) and 97.7%
(half2) of the gap on alternating, 64.9% and 72.4% on imbalanced, and on
aliased it takes 13.62% and 6.25% more misses than SRRIP. Every run of both
sizes passed the data checker with no harness or assertion failure.

What the figures mean
---------------------

The RTL SRRIP count equals the model SRRIP count in every family and window.
The RTL learned count is within 0.4% of the model learned count, and on the
stream over a resident set it is equal. The model is exact only for requests
that are each alone in the slice. With 32 reads in flight a predictor lookup
can see a training update later than the model does, and the sampler may drop
updates under load. These effects move the count a little in either direction
and change no verdict, so the replacement figures of the RTL are those of the
specified policy.

Both targets hold in steady state. The whole-trace miss on the stream over a
resident set is in the first half only (the second halves are equal, and equal
to MIN). The model takes exactly the same number of misses, so the excess
belongs to the policy as specified and not to the RTL. We take it to be the
learning period, in which stream lines still carry the predictor's reset value
and compete with resident lines until the sampler has trained their signatures.

The learned policy does worst on aliased signatures. There the stream's
signatures fold to the predictor entries of the loop, and over the whole trace
the policy takes more misses than LRU. This family has no target, but it is
the one where the learned policy loses to SRRIP by a wide margin.

Run time
--------

On two cores the 256-set build took about 3.6 minutes and the six families
about 1.3 minutes. The 2,048-set run is not part of the
default target, because it takes about eight times as long to simulate.
