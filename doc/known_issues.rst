Known issues
============

This list holds every feature not yet built, every test that fails on the design as it
stands, every target not yet met or not yet measured, and every weakness found by a test,
a synthesis run or reading. Each line gives the reason. Failing tests named here are also
listed in ``dv/known_failures.txt``, so they run and report but do not fail
``make test``.

Features not built
------------------

Every feature of the interface specification is built.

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
   * - ``top/throughput_skip``
     - Skipping on still takes more cycles than skipping off on the same three
       128-cubed jobs: 1,277,156 cycles (61.58% of 8 samples per cycle) with
       ``skip_en`` and ``term_skip``, against 875,192 (89.86%) without. With skipping
       on, the fetch looks up nine bitmap rows per block and reads a bitmap line
       whenever the next row lies in another line, with only four line reads in flight
       on voxel port 0, and the share of each cause has not been measured.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Target
     - Figure
     - State
   * - Throughput, 85% of 8 samples per cycle
     - 89.19%
     - Met. Measured by ``make test`` (``top/throughput``): 6,291,456 samples of three
       128-cubed 12-bit jobs at oblique views, one with a narrow last strip, in
       881,788 cycles against the 40-cycle, full-ready memory. The run leaves
       ``SCRUB_IVAL`` at its reset value of 1,024, so it also gives the figure with
       scrubbing at the reset interval (DR-17).
   * - Lanes never starved in steady state (W = 32, NPIPE = 8)
     - 0.18% starved
     - Not met. The issue-stage monitor of ``top/throughput`` counts 1,554 of
       about 857,000 steady-state cycles without a group to issue: 1,053 waiting for a plane
       descriptor and 498 for staged voxels at strip starts. Most of these come from nearly empty layers of the edge
       strips, whose window just touches the volume, so every brick row is sent while
       almost no plane has groups.
   * - Throughput with ``skip_en`` and ``term_skip`` (no target)
     - 61.58%
     - Measured by ``make test`` (``top/throughput_skip``), which renders the three jobs
       of ``top/throughput`` on a sphere bitmap with skipping on and then the same jobs
       with it off in one run: 6,291,456 sample positions in 1,277,156 cycles with 30,836
       brick reads, against 875,192 cycles (89.86%) and 121,184 brick reads without
       skipping. Every job is bit-exact with the model. The sphere's bitmap is not
       dilated, so the images of the two passes differ. The test fails because skipping
       on is slower (see Failing tests). Before the bitmap runs and the opacity query's
       lead were built the same jobs took 2,826,555 cycles (27.82%).
   * - Recovery, 1,500 cycles
     - 22 to 90 cycles
     - Met. Measured by ``make test``: ``top/errors`` (59 cycles with a job waiting, 62 to
       63 with none), ``top/last_beat_error`` (25 cycles), ``top/last_beat_ecc``
       (22 cycles for an uncorrectable word on a job's last voxel beat during the next
       descriptor read), ``top/abort_warp`` (87 cycles with a job waiting and 90 with
       none, for an abort while the previous job warps) and ``top/super_abort`` (69 to 75
       cycles for an error or ``CTRL.abort`` during a supervolume's clear or a partial
       load). The next job is bit-exact in each.
   * - ECC, identical image after every single-bit flip, double-bit flips flagged
     - 591 of 591 arrays
     - Met. ``top/ecc`` reads and corrects a flip in every macro and flop array behind
       the RAM wrappers, and every job keeps its image, CRC and status. Every job's ``corrected`` count equals the corrected reads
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
     - 43.4 frames per second
     - Met. Measured by ``make perf`` (``top/frame_256``): one oblique 256-cubed 12-bit
       job against the 40-cycle memory writes its 375x419 base plane in 2,211,871 cycles
       (94.81% of 8 samples per cycle, issue stage starved 0.12%), which is 43.4 frames
       per second at 96 MHz. With its warp, the job's record follows after 2,447,717
       cycles (39.2 frames per second). The run takes about 13 minutes and is not part
       of CI.
   * - Render never waits on the previous job's warp
     - 0 cycles
     - Met. Measured by ``make test`` (``top/render_warp``): over five back-to-back
       128-cubed jobs with 256x256 images, the render stage waits 0 of its 1,466,351
       busy cycles on a warp, while the warp stage is busy for 433,483. The warp takes
       1.080 cycles per output pixel for a 256x256 image of a 128-cubed job's 188x209
       base plane (``unit/warp``, case "warp rate 256x256").
   * - Coverage, 90% of lines and branches, and the test plan's cover points
     - Not measured in full
     - ``make coverage`` scores every RTL file under Verilator from the unit tests and 21
       top-level tests (20 in the default build and ``super_abort`` in the CFG_SMALL
       build), and counts the 174 cover points of ``dv/tb/mvr_cover_points.sv``. It fails
       below 90% of lines or branches, on a failed or timed-out build or run, and on a
       cover point that no run hits. Under coverage only, the slice-buffer unit test runs
       two seeds of its first 16 jobs. No full run has finished on the current design.
       On a heavily loaded machine the whole-design build took about 55 minutes, and
       13 top-level runs passed. Over the files the top level compiles, those reached
       96.8% of lines and 93.4% of branches, with ``mvr_ras`` (83.5% and 66.7%) and
       ``mvr_fe_lutdma`` (81.5% of branches) the lowest, and 81 of the cover points of an
       earlier version of the bind file. The unit tests were not run under Verilator in
       that attempt. In the logs of one ``make test`` run the top-level tests hit 170 of
       the 174 points (see Weaknesses). Under Verilator ``top/skip_ecc`` records no corrected read, so
       it is left out of the set, and the cause is not known. The gradient unit test's
       Verilator build did not finish compiling within 50 minutes. The run is not part
       of CI.
   * - Formal proofs
     - 24 of 24 tasks pass
     - ``make formal`` (10 minutes with three jobs on a loaded machine) proves the FIFO,
       the arbiter and the shared manager unbounded by property-directed reachability.
       The record queue and the reorder buffer at reduced size are proved unbounded by
       k-induction at depth 6, and the voxel fetch's abort drain bounds (bitmap lookup,
       reorder buffers and the fetch with its opacity query) by k-induction at depth 4
       to 12, with stray beats and bursts of any length from the memory. The reorder
       buffer at its built size is bounded to depth 10. On the current design the six
       tasks of ``formal/vfetch_abort`` were run again and pass, with the fetch harness
       holding invariants for the opacity query's held blocks and the answers still due
       after an abort. The other tasks read no file changed since their last run. Many of the
       proved properties need the harnesses' scoreboards and memory models and are not
       assertions that the simulator runs (see Weaknesses). The run is part of the test
       command.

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
     - By the layout estimate of ``make synth`` every unit meets 96 MHz with at least
       0.5 ns of setup slack (least ``mvr_composite`` 0.52 ns, ``mvr_ras`` and
       ``mvr_gradient`` 0.53, ``mvr_illum`` 0.54, ``mvr_classify`` 0.55). The units that
       changed since the last full run (``mvr_composite``, ``mvr_ras``,
       ``mvr_traverse``, ``mvr_frontend``, ``mvr_slicebuf`` and ``mvr_vfetch``) were
       synthesized again on the merged design, the others not. Synthesis aims at 0.95 of
       the period to keep that margin, and each multiplier's operand registers are kept
       apart, which adds up to 9% of area in ``mvr_interp``. The timing report, which
       does not model the estimate's wires, still shows negative slack in twelve units,
       worst ``mvr_gradient`` (-3.24 ns at macro pins), ``mvr_composite`` (-3.01) and
       ``mvr_slicebuf`` (-2.50), so routing may not keep the estimate's margin. ``make synth`` exits with an error
       when ``make synth-top`` has run in the same build folder, because it then also
       lists the whole design, which misses.
   * - Full design
     - ``make synth-top`` synthesizes ``mvr_top`` at the default configuration with the
       multiplier, the SECDED coders and the lane modules kept apart, because a flat run
       ran out of memory (first attempt). On the merged design, before the six-line
       row-count fix in ``mvr_top``, it gives 2,280,386 cells,
       419,576 flops, 38.1 mm² of logic and 533 macros of 63.2 mm². After the second
       round of path fixes (traversal sequencer, check stage, compositor drain and bank
       requests, multiplier operands) the layout estimate misses the clock by 1.83 ns
       (-3.22 ns before), on the path from a voxel port's read response to the reorder
       buffer's error index, and the timing report by 5.47 ns (-8.49 ns before). The
       report's worst paths are the gradient unit's layer-store bypass, the warp walk, the
       record queue's cycle counter, the slice buffer's plane FIFO to the issue stage's
       column bounds, the partial-load burst address, the fetch's address step, the view
       setup, and the ECC counts from the RAM wrappers through the RAS into the log and
       ``ELOG_LOST``. This is the second attempt, so the miss is listed here with its
       best figure.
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
  RAS sums into the error log and ``ELOG_LOST``. The RAS alone meets the layout estimate
  by 0.51 ns, but across the units these paths miss by up to 4.14 ns in the timing report
  of ``make synth-top``.
* Record flag bit 1 follows the uncorrected counts of the render and warp stages, less
  stray voxel beats, rather than poisoned data that was used. An error response to a tile
  read, CRC read-back, image write or base-plane write sets it, as does an error on a
  brick that no taken sample reads. A LUT load sets it when an erroring beat held entries,
  whether or not a sample used them.
* A sample is marked poisoned only from footprint bricks that have arrived when it issues.
  A poisoned brick in the brick row or layer after the sample's cell, or in the previous
  layer outside that layer's window, does not mark it. The per-sample flag does not reach
  the record, so images, status and counts are unchanged. The slice-buffer and gradient
  unit tests report the lanes affected.
* With ``skip_en`` an erroring bitmap beat is counted once per read, and the bitmap bits
  of neighbouring brick rows and layers are read again for each block. Keeping bitmap
  lines in a buffer so that each bit is read once per strip is not built. A run of bits
  is looked up in one cycle only along object x, so views with major axis X or Y still
  take ten cycles per brick column of a block (eight neighbouring rows, the own row and
  the own brick), one more than before the own row was looked up first. A bitmap line is
  kept from one row of a block to the next only while the rows fall in it, and with
  major axis Y every brick of a row lies in a line of its own. In ``unit/vfetch`` such
  jobs read about one bitmap line per lookup, with four line reads in flight.
* The bitmap lookup keeps its four 128-bit lines in plain flops without SECDED.
* The changed fetch units (``mvr_vf_addr``, ``mvr_vf_bmp``, ``mvr_vf_opq`` and
  ``mvr_vfetch``) have not been synthesized since the bitmap runs and the opacity query's
  four blocks were added. The run length adds a compare after the bitmap bit's sum in the
  address walk.
* Dropping groups whose samples cannot change the result is not built.
* The early strip stop does not count rays that get no further sample as finished.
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
  in the RAS unit test only. ``top/stray_exit`` times a stray voxel beat to the render
  stage's exit only for a job that leaves into an idle warp stage. Its probe predicts the
  exit one cycle ahead, and the test fails when no exit carries the beat. An aborted job's
  exit and an exit after waiting for the warp stage are not tested at the top level.
* The RAS's saturating stage counts and the front end's saturating stray-beat count have
  not been synthesized. They add a compare and a multiplexer to the count paths that
  already miss the clock in the timing report of ``make synth-top``.
* The reset audit of the control, fetch, warp, classify and illumination units and the
  common blocks is by reading. No test starts them from random register values.
* The abort proof of the whole voxel fetch does not tie the bitmap lookup's busy IDs to its
  pending line reads. It rests on the lookup's own proof, whose memory returns beats only
  on line reads in flight, because the fetch sends every other port 0 beat to the reorder
  buffer.
* With ``term_skip`` the fetch asks about a block three blocks ahead of the slice buffer,
  and only one block ahead (two with ``skip_en``) once an answer of the strip has named an
  opaque ray, so small volumes skip few bricks. In ``top/term_skip`` the dense job reads
  251 bricks with ``term_skip`` against 260 without, in 6,629 against 6,722 cycles (record
  cycle counts, each job alone after the LUT set was loaded), and the opaque job reads
  191 against 192. With a lead of two or three blocks throughout, the opaque job read
  as many bricks as without ``term_skip``. The compositor answers only for the strip whose
  samples are entering it, and rays that never get a sample (corners of a sheared base
  plane) never turn opaque, so strips at oblique views rarely stop early. A supervolume
  strip that holds only part of the rows never stops early.
* A tiled job is much slower than the same volume untiled: the 48-cubed job of
  ``top/super_cycles`` takes 88,276 cycles in 2x2x2 tiles at MAX_DIM 32, against
  35,802 untiled and 45,195 as one tile with its clear and partial loads
  (``top/super_cycles_plain``). Each subvolume strip reads and computes one layer and
  one brick row past its tile on each side, walks cell rows up to two rows past its
  subvolume on every plane, and loads its rows while the base-plane writer is held, at
  one loaded beat every two cycles. The share of each has not been measured.
* A partial-result beat with an error response enters the write signature as zero data,
  so such a job's signature never matches. It ends in ``ST_ERROR``, which takes
  precedence over ``ST_INTEGRITY``.
* The subvolume search and the short tiles grew the traversal unit from 518,000 to
  743,000 µm². With the fit check of short tiles it takes 740,000 µm² and meets the
  layout estimate with 0.82 ns to spare (``make synth``). Plain jobs now start about
  15 cycles later. The
  slice buffer holds MAX_DIM / 4 + 2 brick rows in every build, two more than a plain
  job needs.
* The slice buffer's column clamp for tiled strips and its first-layer lag-slice skip are
  exercised only by the top-level supervolume tests, not by a unit test. The early strip
  stop in the issue stage is covered only by ``top/term_stop``.
* The testbench's fetch-once check per strip is not applied to supervolume jobs, because
  a strip is walked once per subvolume.
* The compositor's unit test reads internal signal names of the accumulator banks, so a
  restructuring of the RAM requests can break it without a change in behaviour.
* The double-bit flip of ``top/ecc_double`` in the slice buffer with ``abort_ecc`` off
  finds a read to act on only with the present random stream. A testbench change that
  shifts the stream can leave that case without a read.
* The top-level check that a rejected job reads no LUT wrongly reports a LUT read when the
  rejected job names a set that another job loads. The supervolume tests give rejected
  jobs their own set.
* A partial strip can end before its last rows are loaded, when no sample reaches them,
  and the next strip then starts ahead of the loader. The issue stage takes no rows as
  free until the loader catches up. Only the default-build job of
  ``top/super_long`` reaches this case. The CFG_SMALL tiling tests never do.
* A subvolume strip with no fetched brick still walks its groups through the issue stage
  and the gradient unit without an owned centre, so it saves its partial-result reads
  and writes but few cycles. A live partial strip starts its loads only once its first
  fetched brick reaches the slice buffer, which costs ``top/super_cycles`` about
  70 cycles.
* Short supervolume tiles are chosen only when full tiles would overflow the accumulator
  ring. A job in short tiles can have one more y tile and one more z tile, and its render
  time against full tiles has not been measured.
* Short tiles always fit the ring of 2 * MAX_DIM rows, so the view setup's rejection of a
  job whose short tiles overflow it is reached only in test builds whose traversal checks
  against a ring one row smaller (``unit/traverse_ring``, ``top/super_fit_ring``). In
  ``top/super_fit_ring`` the compositor keeps its ring of 2 * MAX_DIM rows.
* The fit check of short tiles walks every z tile a second time, at four cycles a tile,
  so a job cut short takes up to about 260 more cycles of view setup at MAX_DIM 32 and
  2,048 slices (``unit/traverse_small``). The setup runs while the previous job renders.
* The view setup decides check 9 (the base-plane fit and the tiling) before the inverse
  warp part of check 8, so a job that fails both is rejected with ``ST_REJ_FIT`` rather
  than ``ST_REJ_VIEW``. No test has such a job.
* The strict traffic check of ``top/super_rand`` and ``top/super_empty_strict`` accepts
  all or none of a strip's loads where the tile and apron hold occupied bricks but no
  owned sample lies in one, and for every strip of a job with ``term_skip``, because
  the specification fixes neither the plain job's voxel column window nor the liveness
  of a strip under opacity skipping. Only ``top/super_short_strict`` checks short tiles
  exactly.
* Many properties that ``make formal`` proves are not simulator assertions, because they
  need a harness's scoreboard, memory model or time-bound assumptions: the FIFO's data
  order, the arbiter's starvation bound, every routing, data, exactly-once and order
  check of the shared manager, the record queue's payload and write checks, the
  reorder buffer's tracked brick and beat checks, and every drain bound. The simulator
  does check the FIFO's count and handshakes, the arbiter's one-hot grant, the reorder
  buffer's brick order, count, ID reuse and queue room, the record queue's ring order
  and overflow, and the invariants that the proofs added to the RTL.
* Four test-plan cover points are hit by no top-level test of ``make test``:
  ``fatal_wdog_drain`` (only ``unit/ras`` expires the render drain watchdog),
  ``error_record`` (only ``unit/frontend`` answers a record write with an error), and
  ``vox0_r_stall`` and ``vox1_r_stall`` (no run sees the engine hold a voxel port's read
  ready low). Twenty points read front-end registers through a bind and are listed as
  fragile in ``doc/test_plan.rst``.
* The top-level testbench memory returns each read burst whole and takes write data only
  behind its address, so interleaved read data and early write data are checked only by
  ``unit/axi_shared`` and ``unit/rob``.
