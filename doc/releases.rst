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

Work after release 1.0
----------------------

The code after release 1.0 adds ring contexts and ROLLBACK for speculative
decoding, context commands as descriptors in submission rings, registered
readies in the write engine and the fill and spill addresses of the
dispatch summed in two halves. ``make pnr`` passes whole on its RTL, and
the whole design meets 333 MHz in ``make gates`` with 141.0 ps to spare. It
is not a release, because ``.ci/run`` took 66.6 minutes on two cores
against an aim of 60, after the two attempts that a missed target is given. The README gives its figures and the known issues list what
remains.
