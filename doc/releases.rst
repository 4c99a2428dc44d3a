Releases
========

A release is named here and in the status section of the README. The
repository carries no version tags, so a release is identified by the
commit that changed this list.

Release 1.0
-----------

Released on 2026-12-21. It holds every feature of the first release:
descriptor fetch from four submission rings with weighted round-robin,
completion rings with coalesced interrupts, the 16-by-16 FP32 array with its
wavefront, heads of dimension 64 and 128, the four feature maps and the
three gating modes, the normalizer and BF16 output, eight double-banked
profile slots with hitless commit, the context cache with the A/B commit and
the context commands RESET, DELETE, SUSPEND, RESUME, MIGRATE and INVALIDATE,
per-job error codes and the response watchdog.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Measured
     - Make target
   * - Prefill array busy, d = 128 (target at least 85%)
     - 98.14%
     - ``make targets``
   * - Decode R channel busy (target at least 80%)
     - 99.84%
     - ``make targets``
   * - Throughput loss under commits and migrations (target at most 1%)
     - 0.11%
     - ``make targets``
   * - Commit retirement after the drain (target 32 cycles)
     - at most 22 cycles
     - ``make targets``
   * - Outputs within 1 BF16 ulp over 2,048 tokens (target 99.9%)
     - 99.995% to 100%
     - ``make test``
   * - Line and branch coverage of every simulation test
     - 98.5% and 98.0%
     - ``make coverage``
   * - Worst slack of mel_top at 333 MHz, slow corner
     - +61.2 ps
     - ``make gates``
   * - Layout of every unit of ``PNR_UNITS``
     - all pass
     - ``make pnr``
   * - ``.ci/run`` on two cores
     - 39.6 minutes
     - ``.ci/run``

Release 1.1
-----------

Released on 2026-12-23. It adds ring contexts of 3 to 10 areas with
snapshot spills and ROLLBACK of 1 to 8 positions for speculative decoding,
MIGRATE of a ring with its run, context commands as descriptors in
submission rings, registered readies in the write engine and the fill and
spill addresses of the dispatch summed in two halves. The figures of release
1.0 that this list does not repeat were measured again on its RTL and hold
(see the README).

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Measured
     - Make target
   * - Verify W channel busy on rings of 10 (target at least 80%)
     - 98.47%
     - ``make targets``
   * - ROLLBACK record after the command becomes runnable (target 64 +
       2 x 128 cycles plus one table-write round trip)
     - at most 197 cycles beyond the round trip
     - ``make targets``
   * - Prefill array busy on rings of 10 (no target)
     - 85.47%
     - ``make targets``
   * - Line and branch coverage of every simulation test (262 tests)
     - 98.7% and 98.1%, 12 of 12 cover points
     - ``make coverage``
   * - Worst slack of mel_top at 333 MHz, slow corner
     - +141.0 ps
     - ``make gates``
   * - Layout of every unit of ``PNR_UNITS``
     - all pass
     - ``make pnr``
   * - ``.ci/run`` on two cores (aim 60 minutes)
     - 34.2 minutes
     - ``.ci/run``

The two-core figure comes from a clean clone of commit 962aab3, held to two
cores of a machine whose other six cores ran other work. That commit has
the CI structure of the release, in which the tests of a bench without C
sources run as one batch, the C model is built once a run and the lanes
take their steps from one queue. The commits after it add target runs, the
all-context check of the rollback target and documents. Before that
structure the same code took 66.6 minutes on two cores, above the aim of
60 minutes.

Work after release 1.1
----------------------

The code after release 1.1 adds FP8 E4M3 activations with per-row scales:
the profile bits FP8_IN and FP8_OUT, jobs of two ring slots whose extension
slot carries the scale bases and the E4M3 strides, exact widening and an
FP32 row-scale multiply of q, k and v ahead of the feature map, and E4M3
outputs with a power-of-two row scale, subnormals in either rounding mode
and scale words written with byte strobes. BF16 jobs run as in release 1.1.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Figure
     - Measured
     - Make target
   * - Prefill array busy, FP8_IN and FP8_OUT, d = 128 (target at least
       85%)
     - 98.33%
     - ``make targets``
   * - Decode R channel busy, FP8_IN and FP8_OUT (target at least 80%)
     - 99.84%
     - ``make targets``
   * - Prefill array busy, FP8_IN and FP8_OUT, d = 64 (no target)
     - 97.05%
     - ``make targets``
   * - Outputs within 1 ulp of a float64 recurrence on the dequantized
       inputs over 2,048 tokens, E4M3 configurations (target 99.9%)
     - 100.000%
     - ``make targets``
   * - BF16 prefill array busy and decode R channel busy, measured again
     - 98.13% and 99.86%
     - ``make targets``
   * - Line and branch coverage of the unit tests
     - 98.6% and 96.9%, 20 of 20 cover points
     - ``make coverage-ci``
   * - Worst slack of mel_top at 333 MHz, slow corner
     - +85.7 ps
     - ``make gates``
   * - Layout of every unit of ``PNR_UNITS``, with the unit reset timed
     - all pass
     - ``make pnr``
   * - ``.ci/run`` on two cores (aim 60 minutes)
     - 47.0 minutes
     - ``.ci/run``

It is not yet a release, because the scheduler proof no longer takes
descriptors with EXT (see the known issues).
