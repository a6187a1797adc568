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
       no effect on the bricks fetched. Termination itself (no sample taken past the
       threshold) is built, and the images are bit-exact with ``term_skip`` on and off
       (``top/term_skip``).

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``top/accuracy`` seed 1
     - On the design's base planes, which are bit-exact with the model, the sphere with a
       GM table that lights flat regions at full strength reaches 199 LSB at SS 1 and
       77 LSB at SS 4, against 16 LSB. Next to the sphere's flat core the fixed-point
       gradient rounds to exactly zero and is lit from face 4 (+Z), while the float
       gradient there is small and can point along -Z (face 5, unlit). With a GM table
       whose diffuse and specular factors rise from zero with the gradient magnitude,
       every phantom meets the limits.
   * - ``top/ecc`` seed 1
     - A single-bit flip is read and corrected in 589 of the 590 macros and flop arrays
       behind the RAM wrappers, and every job keeps its image, CRC and status, with
       counts, log entries and interrupts as specified. The remaining one, the
       compositor's opacity sequence RAM, is never read, because the voxel fetch does not
       query the opaque flags.
   * - ``top/skip_ecc`` seed 1
     - No flip can be read in the compositor's opacity sequence RAM, because nothing reads
       it while the voxel fetch does not query the opaque flags.
   * - ``top/term_skip`` seed 1
     - The dense job at sy = -0.61 (DR-10) and the opaque job followed by a sparse one
       over the same rows (R2-2) are bit-exact with ``term_skip`` on and off, but the test
       also requires fewer brick reads with ``term_skip``, and the counts are equal (260
       and 192) because opacity-driven skipping is not built.
   * - ``top/frame_256`` seed 1 (``make perf``)
     - The simulator ran out of memory between cycles 100,000 and 200,000 of the
       256-cubed frame (about 2.4 million cycles expected), 27 minutes into the run. The
       testbench memory holds the 32 MB volume one byte per entry. The run is in
       ``dv/tests/manifest_long.txt`` and outside CI.
   * - ``top/render_warp`` seed 1 (``make perf``)
     - Five back-to-back 128-cubed jobs with 256x256 images did not finish within
       7,000 s of wall time on a loaded machine, so there is no figure for render cycles
       spent waiting on the warp. The run is in ``dv/tests/manifest_long.txt`` and
       outside CI.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Target
     - Figure
     - State
   * - Throughput, 85% of 8 samples per cycle
     - 89.25%
     - Met. Measured by ``make test`` (``top/throughput``): 6,291,456 samples of three
       128-cubed 12-bit jobs at oblique views, one with a narrow last strip, in
       881,139 cycles against the 40-cycle, full-ready memory. The run leaves
       ``SCRUB_IVAL`` at its reset value of 1,024, so it also gives the figure with
       scrubbing at the reset interval (DR-17).
   * - Lanes never starved in steady state (W = 32, NPIPE = 8)
     - 0.18% starved
     - Not met. The issue-stage monitor of ``top/throughput`` counts 1,551 of
       856,723 steady-state cycles without a group to issue: 1,053 waiting for a plane
       descriptor and 498 for staged voxels at strip starts. Most of these come from nearly empty layers of the edge
       strips, whose window just touches the volume, so every brick row is sent while
       almost no plane has groups.
   * - Throughput with ``skip_en`` and ``term_skip`` (no target)
     - 27.61%
     - Measured by ``make test`` (``top/throughput_skip``) on the same workload with a
       sphere bitmap: 6,291,456 sample positions in 2,847,892 cycles. All jobs are
       bit-exact. The issue stage waits for staged voxels in 69.7% of steady-state cycles.
       The fetch reads the bitmap bits of the eight
       neighbouring brick rows and layers of every block and the fill takes one entry per
       brick and cycle.
   * - Recovery, 1,500 cycles
     - 22 to 90 cycles
     - Met. Measured by ``make test``: ``top/errors`` (59 cycles with a job waiting, 62 to
       63 with none), ``top/last_beat_error`` (25 cycles), ``top/last_beat_ecc``
       (22 cycles for an uncorrectable word on a job's last voxel beat during the next
       descriptor read) and ``top/abort_warp`` (87 cycles with a job waiting and 90 with
       none, for an abort while the previous job warps). The next job is bit-exact in
       each.
   * - ECC, identical image after every single-bit flip, double-bit flips flagged
     - 589 of 590 arrays
     - ``top/ecc`` (see above). Every job's ``corrected`` count equals the corrected reads
       counted at the RAM wrappers. ``top/ecc_double`` flags a double-bit flip in every
       array kind with the specified status, count, log entry and interrupts under both
       abort policies. It passes.
   * - Accuracy against the float renderer
     - 10 of 12 cases
     - Measured by ``make test`` (``top/accuracy``) on the design's base planes: sphere
       30x27x22 u12, ramp 26x21x18 u16 and noise 20x18x15 u8, each at SS 1 and 4 with
       both GM tables. Ramp and noise reach 100% within 4 LSB with at most 2.94 LSB. The
       modulated sphere reaches at least 99.875% with at most 12.27 LSB. The flat-lit
       sphere misses (see above).
   * - 256-cubed 12-bit frame rate (38 frames per second implied)
     - Not measured
     - ``top/frame_256`` runs out of simulator memory (see above).
   * - Render never waits on the previous job's warp
     - Not measured
     - ``top/render_warp`` did not finish (see above). The warp itself takes 1.080 cycles
       per output pixel for a 256x256 image of a 128-cubed job's 188x209 base plane
       against the 40-cycle memory (``make test``, ``unit/warp``, case "warp rate
       256x256"), down from 1.776 before tile fills overlapped resampling.
   * - Coverage, 90% of lines and branches
     - Not met cleanly
     - ``make coverage`` scores every RTL file from the unit tests and seven top-level
       tests under Verilator, whose line coverage also records each if and case branch.
       Its last run, before the changes listed in the README's results, reached 99.0% of
       lines and 97.4% of branches over 67 passing runs, but it failed: the gradient unit
       test aborted under Verilator on a ``wait`` inside ``fork``/``join_any``, and the
       slice-buffer unit test was stopped after 13.5 minutes on its first seed. It has
       not been rerun on the current design. The run takes about 30 minutes and is not
       part of CI.
   * - Formal proofs
     - 23 of 24 tasks pass
     - ``make formal`` on the current design proves the FIFO, the arbiter, the record queue
       and the shared manager unbounded, and the reorder buffer at its built size to depth
       10, with bursts that end early or late and beats of IDs not in flight. The voxel
       fetch's abort drain is proven unbounded by k-induction: done within 65 cycles for
       a memory that returns each burst within 12 cycles and within 177 for one that takes
       168, with the bitmap lookup's share proven for any order of first and last marks.
       The abort proofs assume whole bursts on IDs in flight. The reorder buffer's
       unbounded proof at reduced size (abc pdr) was stopped undecided at the runner's
       30-minute limit on the current design, on a loaded machine, so it counts as not
       passed. It passed on the reorder buffer's own changes before they were merged
       with the three-cycle RAM read latency. The run is not part
       of CI.

Synthesis and area
------------------

Figures from ``make synth`` and ``make synth-top`` at the slow corner, 96 MHz. The pass
criterion is the synthesis tool's layout estimate. The requirement asks every unit to meet
the clock with at least 0.5 ns of setup slack left for routing.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Issue
   * - RAM wrappers
     - The wrappers register the macro read data before the SECDED decode, so the read
       latency is three cycles and macros are chosen by area alone. At the default
       configuration the arrays take 519 macros of 72.5 mm² with halos (930 macros and
       89.5 mm² before), the colour LUTs 13.3 mm² (23.3 mm² before). The read registers
       add 16,224 flops.
   * - Units
     - By the layout estimate of ``make synth`` every unit meets 96 MHz except
       ``mvr_composite``, which misses by 2.48 ns on the drain's signature and row address
       registers in ``mvr_co_drain``, a path that the RAM wrapper's decode used to hide.
       Most units meet by less than the 0.5 ns that the requirement leaves for routing
       (``mvr_slicebuf`` 0.005 ns, ``mvr_classify`` 0.007, ``mvr_ras`` 0.009,
       ``mvr_illum`` 0.02, ``mvr_gradient`` 0.03, ``mvr_interp`` 0.04, ``mvr_vfetch``
       0.06, ``mvr_frontend`` and ``mvr_axi_shared`` 0.08), and the timing report shows
       negative slack in eleven units, worst ``mvr_slicebuf`` (-4.02 ns), ``mvr_gradient``
       (-3.95 ns) and ``mvr_composite`` (-3.18 ns). The requirement is not met.
   * - Full design
     - ``make synth-top`` synthesizes ``mvr_top`` at the default configuration with the
       multiplier, the SECDED coders and the lane modules kept apart, because a flat run
       ran out of memory (first attempt). The second attempt gave 2,187,890 cells, 400,392
       flops, 36.5 mm² of logic and 531 macros of 62.6 mm². The layout estimate misses the
       clock by 3.22 ns (the traversal sequencer's plane offset from ``w_hi_q``), so the
       clock is out of reach and the other figures are not final. The timing report's
       worst paths (-8.49 ns) run from the slice buffer's plane FIFO to the issue stage's
       footprint bounds, through the warp's walk, the check stage's range ends and the
       traversal sequencer, and from the RAM wrappers' ECC events through the RAS sums
       into the front end's record counts. None of them has been fixed yet.
   * - Gradient sample stores
     - 1.19 Mbit in dual-port macros at the default configuration, about twice the
       architecture's plane and beam buffers.
   * - Warp tile cache and LUT DMA buffer
     - The tile cache holds two tiles in 16 single-port 256x48 macros (1.13 mm² of
       macros, against 0.57 mm² for one tile), so that fills overlap resampling. The LUT
       DMA's 32-beat buffer takes five 64x32 dual-port macros, half of whose words are
       unused.
   * - Layout
     - No unit has been placed and routed beyond the register block, the traversal
       sequencer and two RAM wrappers.

Weaknesses
----------

* When several error events arrive in one cycle, only the first is logged. The others are
  counted in the record and in ``ELOG_LOST``, but their arrays and indices are not kept.
* Error counts pass through logic with no register from a merged event output through the
  RAS sums into the front end's record adders. The RAS alone meets the layout estimate by
  0.009 ns, but across the units these paths miss by up to 7.36 ns in the timing report
  of ``make synth-top``.
* The record's ``corrected`` and ``uncorrected`` are specified as saturating, but the front
  end adds the stage counts in 32 bits, so they wrap after 2^32 events.
* A strip-watchdog expiry that falls in the cycle the next strip starts is dropped, while
  the RAS unit test's model expects it. The unit test's seeds do not reach this case.
* Record flag bit 1 follows the uncorrected counts of the render and warp stages, less
  voxel beats with an ID not in flight, rather than poisoned data that was used. An error
  response to a tile read, CRC read-back, image write or base-plane write sets it, as does
  an error on a brick that no taken sample reads. A LUT load sets it when an erroring beat
  held entries, whether or not a sample used them.
* A sample is marked poisoned only from footprint bricks that have arrived when it issues.
  A poisoned brick in the brick row or layer after the sample's cell, or in the previous
  layer outside that layer's window, does not mark it. The per-sample flag does not reach
  the record, so images, status and counts are unchanged. The slice-buffer and gradient
  unit tests report the lanes affected.
* With ``skip_en`` an erroring bitmap beat is counted once per read, and the bitmap bits
  of neighbouring brick rows and layers are read again for each block.
* A voxel read beat carrying the ID of an address that is presented but not yet accepted
  is taken as that burst's first beat. The reorder buffer proof assumes no such beat, and
  the abort proofs assume whole bursts.
* The bitmap lookup does not check the length of its one-beat line reads. A line read
  without RLAST stays pending until the response timeout, and extra beats overwrite the
  line.
* Records of ``ST_REJ_FIT`` and ``ST_REJ_RANGE`` rejections that follow the view setup
  carry ``bp_width`` and ``bp_height`` 0, where the interface specification gives the
  base-plane size.
* The warp is limited by its tile fills. Each tile reads its whole clipped box, and
  neighbouring boxes overlap, so a 256x256 image of a 128-cubed base plane at an oblique
  view reads about 1.07 beats per pixel. In pixel mode every pixel has its own fill, and
  fills do not overlap each other. The fill (6 bursts) and the CRC read-back (4) can
  together take all 8 shared-port slots while a warp runs.
* Trigger-only slots of the gradient scheme add about 2% to 3% of issue cycles at
  128-cubed.
* After an uncorrectable gradient-store word, a sample at the volume edge can be marked
  poisoned although the neighbour taken from that word lies outside the volume.
* The fetch-once check of the testbench cannot always tell jobs apart when consecutive
  jobs share one volume, as in the throughput runs, so it is weaker there. The float skip
  check of ``top/skip_footprint`` leaves out rays within a rounding error of a voxel edge
  (544 of 1,152 pixels of its MIP job).
* The ``ELOG_LOST`` clear collision is checked for consistency at the top level, not for
  the exact cycle of the clear, and an ECC event timed exactly to a stage exit is tested
  in the RAS unit test only.
* Mutant M34 (the record queue's ``w_sent_q`` reset to 1) survives its unit test, because
  the register is cleared before every use. It counts as equivalent through a SymbiYosys
  miter of the product and the mutated copy (``dv/mutants/equiv/``), not through eqy or
  mcy, which the requirement names. The miter starts both copies from the same contents
  of the registers that reset leaves alone.
* The front end counts stray voxel beats of the render stage in a register, while the RAS
  count it is compared with already includes the events of the current cycle. A stray
  beat in the very cycle the job leaves the render stage therefore sets record flag bit 1.
  No test reaches this case.
