Known issues
============

This list holds every feature not yet built, every test that fails on the design as it
stands, every target not yet met or not yet measured, and every weakness found by a test,
a synthesis run or reading. Each line gives the reason. Failing tests named here are also
listed in ``dv/known_failures.txt``, so they run and report but do not fail
``make test``.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and state
   * - Supervolumes
     - Tiling and partial-result reads are not built. A descriptor with ``supervolume``
       set is rejected with ``ST_REJ_FORMAT``.
   * - Opacity-driven block skipping and early strip stop
     - The compositor keeps the opaque flags, tagged with the strip sequence number, and
       answers queries, but the voxel fetch does not query them yet, so ``term_skip`` has
       no effect. Termination itself (no sample taken past the threshold) is built.
   * - Scrub write-back bubble
     - Classification and lighting scrub on the issue stage's bubbles, but their request
       for the second bubble after a corrected word is not wired to the issue stage.
   * - Footprint rule for skipping and poisoning
     - A sample is marked skipped or poisoned from the 2x2x2 cells of the sample and of
       the six neighbours its gradient uses, not from the full 4x4x4 footprint that the
       specification gives. Near the edge or corner of an empty or poisoned brick a
       sample can be taken where the specification skips or poisons it. No top-level
       test renders with ``skip_en`` yet.
   * - Per-beat error indices of the voxel ports, image writes and base-plane writes
     - The error log holds the beat address for descriptor, LUT, tile and CRC reads. The
       voxel fetch logs its reorder-buffer tag, the image writer a constant, and an error
       response to a base-plane write is not counted or logged at all.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``unit/composite`` seeds 1, 2 and 3
     - The test's last job breaks the issue stage's pass-parity rule on purpose. The
       compositor's assertion flags it, and on seeds 1 and 2 its write buffer overflows.
   * - ``top/throughput`` seed 1
     - The render is bit-exact and reaches 86.76% (above the target), but the
       compositor's pass-parity assertion fires: the issue stage spaces row passes by
       parity only as it sees them, and a slot that emits no gradient can make two passes
       adjacent at the compositor. The write buffer did not overflow.
   * - ``top/errors`` seeds 1 and 2
     - The job after an aborted job is not bit-exact (first wrong pixel (16,14) on seed
       1). The voxel ports' error-log index is the reorder-buffer tag. A LUT read error
       gives a different image from the model, and the test's memory returns an error on
       every beat of a burst, where the expected log index and job ID assume one beat.
   * - ``top/lut_reload`` seed 1
     - A reload whose LUT read fails gives a different image from the model, and a job
       aborted during its load reports no uncorrected error.
   * - Model accuracy on the sphere phantom with flat-region lighting
     - ``dv/model/mvr_accuracy.py`` on the reference model's base planes: with a GM table
       that lights flat regions at full strength, the sphere at SS 1 reaches 199 LSB and
       at SS 4 77 LSB, against the limit of 16 LSB everywhere. Where the fixed-point
       gradient is exactly zero, the float gradient has a random direction. With a GM
       table whose diffuse and specular factors rise from zero with the gradient
       magnitude, every phantom meets the limits.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Target
     - Figure
     - State
   * - Throughput, 85% of 8 samples per cycle
     - 86.76%
     - Measured by ``make test`` (``top/throughput``): 6,291,456 samples of three
       128-cubed 12-bit jobs at oblique views, one with a narrow last strip, in 906,477
       cycles against the 40-cycle, full-ready memory. The test is listed as failing
       above for the compositor's assertion, not for the figure.
   * - Recovery, 1,500 cycles
     - 66 to 70 cycles
     - Measured by ``top/errors`` from the erroring response to the render stage taking
       the next job. The next job is not yet bit-exact, so the target is not met.
   * - ECC, identical image after a single-bit flip
     - Colour LUT only
     - ``top/ecc`` flips bits in two colour-LUT copies. Every other array is covered by
       its unit test and the RAM wrapper's test, not at the top level.
   * - Accuracy against the float renderer
     - Not measured
     - Measured on the reference model only (see above), not on the hardware's base plane.
   * - Coverage, 90% of lines and branches
     - Not met
     - At its last run ``make coverage`` reached 98.8% of lines and 97.5% of branches over
       the units it scores, but failed: the compositor's files are scored from failing runs only, and
       the top level is not scored. It is not part of CI.
   * - Formal proofs
     - Pass
     - ``make formal`` proves the FIFO, the arbiter, the record queue and the shared
       manager unbounded, and the reorder buffer to depth 16 only. No proof that an
       abort drains within its bound. It is not part of CI.

Synthesis and area
------------------

Figures from ``make synth`` at the slow corner, 96 MHz, by the synthesis tool's layout
estimate:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Issue
   * - ``mvr_slicebuf``
     - Misses the clock by 2.96 ns (slice-buffer macro address with a fan-out of 56) and
       takes 18 mm², mostly staging flops and their read multiplexers.
   * - ``mvr_illum``
     - Misses the clock by 1.69 ns: shared operand registers drive several multipliers.
   * - ``mvr_classify``, ``mvr_composite``
     - Meet the clock by 0.08 ns and 0.09 ns, on the RAM wrapper's read and decode path.
   * - RAM wrapper macro choice
     - With a read latency of two cycles, macros deeper than 512 words read too slowly for
       the SECDED decode in the same cycle, so large arrays are tiled from 256- and
       512-deep macros. The colour LUTs alone take about 19 mm².
   * - Gradient sample stores
     - 1.19 Mbit in 320 dual-port macros at the default configuration, about twice the
       architecture's plane and beam buffers.
   * - Full design
     - Not synthesized yet as a whole, and no unit has been placed and routed beyond the
       register block, the traversal sequencer and two RAM wrappers.

Weaknesses
----------

* The LUT DMA holds ``r_ready`` low while the lanes take its writes, which stalls the
  shared port's read data for other clients during a load.
* An error event in the cycle a job leaves a stage can be counted for the neighbouring
  job, because the record takes the per-stage counts as the job leaves.
* An abort of a job in the check stage waits for the setup engine to finish.
* When several error events arrive in one cycle, only the first is logged. All are
  counted.
* The warp fills a tile and then resamples it without overlap, and a job whose image
  overlaps its own base plane is not rejected.
* Trigger-only slots of the gradient scheme add about 2% to 3% of issue cycles at
  128-cubed.
