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
   * - ``top/term_skip``
     - The dense job passes both checks: 258 brick reads with ``term_skip`` against 260
       without, in 6,007 record cycles against 6,225. The opaque job reads 192 bricks both
       ways, so its check that ``term_skip`` reads fewer bricks fails. Its cycle check
       passes, with 5,001 record cycles against 5,075. All figures are from
       ``make test FILTER=top/term_skip/1`` on the design as it stands, and every image is
       bit-exact with the model.
       A probe of the fetch's questions showed that no brick of the opaque job could be
       skipped at any point of its walk. A brick column needs about nine neighbouring rays
       opaque in every one of eight or nine beams. In every answer the fetch got for the
       first strip, beams 0 to 2 and 18 to 21 and rays 0 to 4 had no opaque ray, beam 8
       had at most five and beam 12 at most nine scattered ones, and every block's beams
       include one of these. In the second strip, rays 1, 4, 11 and 14 of its 15 were
       never opaque. None of the 124 judgements of the job found a column opaque, although
       96 of them came before their block's bricks were sent. The noise phantom at this
       view and threshold leaves the fetch nothing to skip, whatever the timing of the
       walk. In copies of the test with the opaque job's threshold lowered from 3,000 to
       1,500 and to 600, the job read 180 and 178 bricks against 192, in 4,759 and 4,643
       record cycles against 5,054 and 5,137, and every check passed (seed 1). The test
       keeps 3,000 and fails, because a change of its job that makes it pass is not a fix
       of the design.
       A probe of the dense job's answers showed its rays turning opaque only in the last
       of the five brick layers of each strip, with the rays at the volume's edges never
       opaque, while the walk runs at least a layer ahead of the compositor, because the
       slice buffer needs the next layer's bricks before it issues the last planes of a
       layer.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Target
     - Figure
     - State
   * - Throughput, 85% of 8 samples per cycle
     - 89.75%
     - Met. Measured by ``make test`` (``top/throughput``): 6,291,456 samples of three
       128-cubed 12-bit jobs at oblique views, one with a narrow last strip, in
       876,277 cycles against the 40-cycle, full-ready memory. The run leaves
       ``SCRUB_IVAL`` at its reset value of 1,024, so it also gives the figure with
       scrubbing at the reset interval (DR-17).
   * - Lanes never starved in steady state (W = 32, NPIPE = 8)
     - 0.18% starved
     - Not met. The issue-stage monitor of ``top/throughput`` counts 1,562 of
       about 857,000 steady-state cycles without a group to issue: 1,070 waiting for a plane
       descriptor and 492 for staged voxels at strip starts. Most of these come from nearly empty layers of the edge
       strips, whose window just touches the volume, so every brick row is sent while
       almost no plane has groups.
   * - Throughput with ``skip_en`` and ``term_skip`` (no target)
     - 100.40%
     - Measured by ``make test`` (``top/throughput_skip``). A small job first loads the LUT
       set of the jobs, so that neither pass pays for its load. The test then renders the
       three jobs of ``top/throughput`` on a sphere bitmap with skipping on, and the same
       jobs with it off, in one run: 6,291,456 sample positions in 783,334 cycles with
       31,508 brick reads, against 869,629 cycles (90.43%) and 121,184 brick reads without
       skipping (seed 1, CI run of the design as it stands). The test fails if
       skipping on takes more cycles. Every job is bit-exact
       with the model. The sphere's bitmap is not dilated, so the images of the two passes
       differ.
   * - Supervolume two x tiles wide (no target)
     - 0.339 cycles per sample
     - Measured by ``make perf`` (``top/super_wide``): a 600x24x20 12-bit sphere at an
       oblique view in the default build, two x tiles at MAX_DIM 512, renders its
       288,000 samples in 97,686 cycles against the 40-cycle memory (36.85% of 8 samples
       per cycle), bit-exact. The volume is thin, so strip starts and ends, aprons and the
       partial loads of the second tile weigh heavily. The run takes about 7 minutes and
       is not part of CI.
   * - Recovery, 1,500 cycles
     - 21 to 99 cycles
     - Met. Measured by ``make test``: ``top/errors`` (59 cycles with a job waiting and 63
       with none, on seeds 1 and 2), ``top/last_beat_error`` (25 cycles), ``top/last_beat_ecc``
       (21 cycles for an uncorrectable word on a job's last voxel beat during the next
       descriptor read), ``top/abort_warp`` (98 cycles with a job waiting and 99 with
       none, for an abort while the previous job warps) and ``top/super_abort`` (60 to 90
       cycles for an error or ``CTRL.abort`` during a supervolume's clear or a partial
       load). The next job is bit-exact in each.
   * - ECC, identical image after every single-bit flip, double-bit flips flagged
     - 581 of 581 arrays
     - Met. ``top/ecc`` reads and corrects a flip in every macro and flop array behind
       the RAM wrappers, and every job keeps its image, CRC and status. Every job's
       ``corrected`` count equals the corrected reads counted at the RAM wrappers, plus
       exactly one event for each bitmap line flip. ``top/ecc_double`` flags a double-bit flip in every
       array kind with the specified status, count, log entry and interrupts under both
       abort policies. It passes.
   * - Accuracy against the float renderer
     - 12 of 12 cases
     - Met. Measured by ``make test`` (``top/accuracy``) on the design's base planes:
       sphere 30x27x22 u12, ramp 26x21x18 u16 and noise 20x18x15 u8, each at SS 1 and 4
       with both GM tables. Ramp and noise reach 100% within 4 LSB with at most
       2.94 LSB. The sphere reaches at least 99.875% within 4 LSB with at most 12.27 LSB
       with either table, and the flat-lit sphere at SS 1 reaches 100% with at most
       2.87 LSB. With 16-bit samples in the gradients the flat-lit sphere had reached
       199 LSB at SS 1 and 77 LSB at SS 4, because next to its flat core the gradient
       rounded to zero and was lit from face 4 (+Z) where the float gradient pointed
       along -Z.
   * - 256-cubed 12-bit frame rate (38 frames per second implied)
     - 43.5 frames per second
     - Met. Measured by ``make perf`` (``top/frame_256``): one oblique 256-cubed 12-bit
       job against the 40-cycle memory writes its 375x419 base plane in 2,207,277 cycles
       (95.01% of 8 samples per cycle, issue stage starved 0.12%), which is 43.5 frames
       per second at 96 MHz. With its warp, the job's record follows after 2,443,123
       cycles (39.3 frames per second). The run takes about 13 minutes and is not part
       of CI.
   * - Render never waits on the previous job's warp
     - 0 cycles
     - Met. Measured by ``make test`` (``top/render_warp``): over five back-to-back
       128-cubed jobs with 256x256 images, the render stage waits 0 of its 1,452,330
       busy cycles on a warp, while the warp stage is busy for 424,330. The warp takes
       1.080 cycles per output pixel for a 256x256 image of a 128-cubed job's 188x209
       base plane (``unit/warp``, case "warp rate 256x256").
   * - Coverage, 90% of lines and branches, and the test plan's cover points
     - 96.4% of lines, 92.7% of branches; cover points checked by ``make test``
     - Lines and branches met, measured by ``make coverage`` over the runs of
       ``dv/coverage_tests.txt`` (five unit tests and eight top-level tests) in the CI
       run of the design as it stands. These runs hit 87 of the 177 cover points, and
       ``make test`` hit all 177 in the same run.
       The ECC, fatal time-out, error, reject, option, supervolume and abort points need
       tests whose Verilator runs would take the step far past its share of CI
       (``top/errors`` reached the 1,200 s limit), so ``make coverage`` reports the
       points and ``make test`` fails on a point that no test of the whole list hits,
       from the hits that every top-level run prints. The listed runs cost 1,005 CPU
       seconds, 674 of them for the builds. ``doc/test_plan.rst`` gives the figures per
       unit.
   * - Formal proofs
     - 24 of 24 tasks pass
     - Met. In the CI run of the design as it stands, ``make formal`` decided and passed
       every task in 919 s (1,016 CPU seconds) on 8 cores with other targets beside it,
       the fetch's cover task longest. ``make formal`` proves the FIFO, the arbiter and
       the shared manager unbounded by property-directed reachability. The record queue
       and the reorder buffer at reduced size are proved unbounded by k-induction at
       depth 6, and the voxel fetch's abort drain bounds (bitmap lookup, reorder buffers
       and the fetch with its opacity query) by k-induction at depth 4 to 12, with stray
       beats and bursts of any length from the memory. The reorder buffer at its built
       size is bounded to depth 10. The whole-fetch tasks cut the nine decoded bitmap
       bits, their corrected and uncorrectable flags, their syndromes, the occupancy bit
       and the walk hold's yield to free values. Every proved property except the
       harnesses' link assertions also runs in the simulator through the binds of
       ``dv/tb/bind/`` (see Weaknesses). The run is part of the test command.
   * - CI run within half an hour on 8 cores, 100 minutes on 2
     - 24.1 minutes on 8 cores, 108.4 minutes on 2
     - Met on 8 cores, missed on 2. ``.ci/run`` on a clean clone of the design as it
       stands, with an empty HOME and no other load on this 8-core machine, passed in
       1,447 s. ``make test`` took 1,443 s and 8,675 CPU seconds over its 227 tests
       (longest ``top/poison_sweep/3``), ``make coverage`` 1,005 CPU seconds,
       ``make mutants`` 456 s and 687 CPU seconds, and ``make formal`` 919 s and 1,016 CPU
       seconds. The same run pinned to two cores (``taskset -c 0,1``) passed in 6,501 s,
       8.4 minutes over the 100 minutes that a 2-core CI machine allows and inside its
       hard limit of 120. There ``make test`` took 5,655 s and 9,242 CPU seconds,
       ``make formal`` 1,071 s and ``make mutants`` 790 s, and the coverage runs ended
       about 14 minutes after the tests. The simulator takes about 1.7 cores for one test
       even when it is given one thread: ``top/image/1`` took 23.5 s on one core and
       13.8 s with 25.6 CPU seconds on two, so two tests side by side on two cores cost
       about 15% more CPU time than on one core each. Per-test CPU times of this machine
       are also about 19% above those recorded in the previous run of the suite, for
       benches that did not change as well, while two copies of ``top/throughput/1``
       and ``unit/slicebuf/3``, one on the first design of this change and one on the
       last, took the same CPU time side by side. No attempt to shorten the 2-core run
       has been made.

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
     - ``make synth SYNTH_FILTER='^(vfetch) '`` on the design as it stands gives
       ``mvr_vfetch`` 0.52 ns of setup slack by the layout estimate (235,780 cells,
       31,193 flops), on the path from the bitmap lookup's ``pop_seq_q`` into its
       ``line_held_q``, and -2.43 ns in the timing report, inside a response timer's idle
       count. That margin is thin. The next paths by the estimate lie within 0.1 ns of the
       worst, and changes to the response timers alone moved the opacity query port's path
       (``retire_q`` to ``opq_query_v_o``) between 0.41 and 0.58 ns. ``make synth SYNTH_FILTER='^(interp|classify|illum_p4|slicebuf|gradient|composite|composite_p4|composite_small|vfetch|frontend) '``
       on the design as it stands gives ``mvr_slicebuf`` 0.61 ns (512,802 cells, 101,135
       flops), ``mvr_gradient`` 0.88 ns, ``mvr_composite`` 0.61 ns, ``composite_p4``
       0.57 ns, ``composite_small`` 1.21 ns, ``mvr_frontend`` 0.63 ns, ``mvr_interp``
       0.67 ns, ``mvr_classify`` 0.58 ns and ``illum_p4`` 0.62 ns by the estimate. In their last runs the
       other units meet 96 MHz with at least 0.5 ns (least ``mvr_ras``, 0.53 ns). ``mvr_illum`` at the default configuration and ``mvr_warp``, whose error
       events are now registered, were not synthesized again. The flag port's
       turns and the early strip stop's subvolume bounds were synthesized only in
       ``composite_p4`` (see below). ``mvr_ras`` registers its events at its inputs and
       meets the clock by 0.51 ns (0.46 ns before), and its timing report shows -1.39 ns
       from the delayed stage clear into the saturating counts (-0.54 ns before, from
       ``load_evt_i`` to the error log), both from a ``make synth`` run of that unit alone.
       With the log head and the fatal interrupt also registered, the same run
       (``make synth SYNTH_FILTER='^ras '``) gives 7,417 cells and 1,852 registers, 0.53 ns
       by the estimate and -1.32 ns in the timing report on the same path.
       Of the units of the layout tables, ``frontend``, ``interp``, ``classify`` and
       ``illum_p4`` were synthesized again on the design as it stands, and the RTL of the
       others has not changed since their last runs. Synthesis aims at 0.95 of
       the period to keep that margin, and each multiplier's operand registers are kept
       apart, which adds up to 9% of area in ``mvr_interp``. The timing report, which
       does not model the estimate's wires, still shows negative slack in several units,
       among them ``mvr_slicebuf`` (-2.90 ns), ``mvr_gradient`` (-2.94) and
       ``mvr_composite`` (-2.61) in the run above, so routing may not keep the
       estimate's margin. ``make synth`` leaves the whole design out of its table, so it
       runs the same whether or not ``make synth-top`` has used the folder, and it names
       every unit with negative slack in the timing report. With Q16.8 fine samples
       ``make synth`` gives the
       figures below, against the same run on the design with 16-bit samples. The lerp
       multipliers take the weight as one 12-bit digit, which halves their partial
       products, but the sign and size of each difference cost more than that saves.
       The timing report of ``mvr_interp`` now shows -1.90 ns (-0.83 before), from a
       lerp result through the next stage's sign choice into its multiplier operand,
       and that of ``mvr_gradient`` -3.81 ns (-3.24 before) at the macro pins. The
       gradient unit registers its copy of the job configuration and rounds the shear
       terms in a cycle of their own, which kept its estimate above the margin.

       ==================  =======================  =================  ================
       Unit                Area (µm²)               Registers          Estimate slack
       ==================  =======================  =================  ================
       ``mvr_interp``      1,804,640 (1,728,651)    16,350 (18,025)    0.56 (1.28) ns
       ``mvr_gr_lane``     503,794 (473,949)        5,899 (6,268)      0.65 (0.67) ns
       ``mvr_gradient``    7,641,851 (6,110,906)    87,434 (75,883)    0.54 (0.58) ns
       ==================  =======================  =================  ================

       The ``mvr_gradient`` area leaves out its macros.
   * - Full design
     - ``make synth-top`` synthesizes ``mvr_top`` at the default configuration with the
       multiplier, the SECDED coders and the lane modules kept apart, because a flat run
       ran out of memory. It misses 96 MHz at the slow corner by 0.45 ns by the layout
       estimate and by 4.79 ns in the timing report, with 2,430,028 cells, 428,144 flops,
       40.0 mm² of logic and 581 macros of 69.1 mm². The estimate's worst path runs from
       voxel port 0's read response to the bitmap lookup's error index
       (``mvr_vf_bmp``), and the report's from the RAS's delayed stage clear to its
       saturating warp-stage count. The fixes below were timed in one whole-design run,
       with no time left for a second, so the miss is listed here with its best figure.
       The run took 38 minutes of wall time on the shared
       machine at a load average near 60. The bitmap lookup now registers the line
       number of an erroring response before its sum with the map base, and
       ``make synth-top`` has not been run since.

       Before this round the run missed by 5.43 ns by the estimate and 11.30 ns in the
       report, and synthesis had stopped working to the clock, so most report paths were
       built for area. The estimate's worst paths were the ECC counts into
       ``ELOG_LOST``, the gradient stores' addresses into the RAM wrappers' write bypass,
       voxel port 0's read response to the bitmap lookup's error index and the shared
       port's read response to the warp's read-back address. The fixes of this round are
       the RAS's input register and event pipeline (counts read three cycles after each
       stage exit), a register stage for the gradient stores' addresses, write data and
       enables, a register for the plane FIFO's head ahead of the issue stage, the warp
       read-back's next addresses kept ready, the record queue's cycle counter in two
       halves, the partial-load burst address stepped by page, and a per-ID beat address
       register in the reorder buffers. With them the clock is in reach again.

       Worst slack of each unit in the timing report of the last run, in ns:

       ==================  ========  ===============================================
       Unit                Slack     Worst path
       ==================  ========  ===============================================
       ``u_ras``           -4.79     Stage clear into the saturating stage count
       ``u_traverse``      -4.23     View setup, absolute values of the cross terms
       ``u_slicebuf``      -3.99     Issue stage row and column bounds
       ``u_warp``          -3.98     Resampling walk's row address from the job
       ``u_gradient``      -3.97     Sample store addresses (``locate``)
       ``u_frontend``      -3.96     Delayed stage exit into the record fields
       ``u_axi_shared``    -3.67     Record write address from ``REC_BASE``
       ``u_composite``     -3.61     Partial loader's line address
       ``u_vfetch``        -3.40     Bitmap lookup's read address
       ``u_interp``        -3.29     Lerp sign choice into the multiplier operand
       ``u_bp_limit``      -3.09     Base-plane limit divider step
       ``u_regs``          -2.72     APB write into ``ELOG_LOST``
       ``u_classify``      -1.72     Cut-plane multiplier tree
       ``u_bp_index``      -1.54     Shared port response into the index table
       ``u_illum``         -0.52     Light colour product
       ``mvr_top``         -0.46     APB read data, port to port
       ==================  ========  ===============================================

       The report's paths are mostly adders that synthesis built as ripple chains, because
       it works to the layout estimate and spends any slack there on area. The same design
       with the synthesis aim at 0.8 of the period (``SYNTH_AIM=0.8 make synth-top``,
       not the default) misses by 0.22 ns by the estimate, on the APB write into
       ``ELOG_LOST``, and by 3.11 ns in the report, again on the RAS counts, with
       2,457,206 cells and 40.3 mm² of logic. The estimate
       meets the clock on all of them but the first path above. The fetch's address step
       (``mvr_vf_addr``) showed -7.64 ns before this round, from the row step through the
       neighbour offset and the bitmap bit's sum into the brick position. The block walk
       that has since replaced that step still showed -2.25 ns on its 30-bit sum of the
       bitmap bit. The walk now adds the volume base and the first brick's slot as a block
       enters its queue, and it steps the voxel address and the bitmap bit in two halves,
       with the carry out of the lower half held in a register and added in the next
       cycle. No sum of the step is then wider than 17 bits. In
       ``make synth SYNTH_FILTER='^vfetch '`` the walk's worst report path has 0.73 ns of
       slack after the change, from the request register through the bitmap lookup's
       ready, and the fetch has 240,582 cells against 240,933 before. The walk's
       multipliers, which did not change, show -0.08 ns in their partial products in the
       same run (0.28 ns before). The bitmap lookup's error index was not changed. A fix
       for it registers the response's ID and line number before the sum with
       ``map_base``. Units were not synthesized one by one after these changes except
       ``ras``, ``warp`` and ``vfetch``.
   * - Slice buffer staging
     - The issue stage reads each group's cells from staged copies of the block's brick
       columns, each five slices of five 65-bit rows, in two halves. The architecture's
       staging holds 2 x 11 bricks of 64 voxels, and the copies hold 2 x 11 columns of
       100 voxels with their poison bits, in RAM wrappers each with its own SECDED coder,
       three registers of read data and a write bypass. Until this change every slot had
       a bank per slice, so each group read and decoded all 55 banks, although a group's
       lanes and footprints span at most 13 columns (four slots at the default
       configuration). The banks now hold every fourth slot, 20 banks in all, and a group
       reads each bank once, from the slot of lane 0's footprint on. The banks are read a
       cycle after the issue stage decides, from its slot registers, and the select stage
       takes the lanes' voxels straight from the banks' read data, so the bundle leaves in
       the same cycle as before. A copy of the ``unit/slicebuf`` testbench that writes
       every issue bundle was run on seed 1 with the design before and after. All 72,138
       bundles of the three configurations leave in the same cycles with the same voxels
       and flags, except the poisoned flag of the right guard lane in 146 of them. That
       flag is not defined for guard lanes, and there the lane's footprint reaches a slot
       past the block's last brick, which the old design read from an earlier block's
       stale copy and the new one leaves clear. ``unit/slicebuf`` (seeds 1 to 6),
       ``top/smoke``, ``top/common``, ``top/ecc``, ``top/ecc_double``,
       ``top/stage_exits``, ``top/lost_events`` and ``top/super_oblique`` pass, and
       ``top/throughput`` takes 876,270 cycles, as the design before the change does.
       ``make synth SYNTH_FILTER='^slicebuf '`` gave the figures below for
       ``mvr_slicebuf`` (logic area, without the 20 dual-port 1024x32 macros of the slice
       buffer, 5.28 mm² before and after).

       ==================  ===============  ===============
       Figure              Before           After
       ==================  ===============  ===============
       Cells               802,926          509,991
       Registers           151,654          100,656
       Logic area          13.63 mm²        8.76 mm²
       Estimate slack      0.81 ns          0.56 ns
       Report slack        -2.59 ns         -2.42 ns
       ==================  ===============  ===============

       With group dropping split out of the issue stage and the walk hold's yield added,
       the slice buffer has 511,589 cells and misses the margin with 0.13 ns (see Units).

       By submodule, each synthesized on its own with a unit list outside the
       repository, the staging banks fell from 610,610 cells (55 of 11,102) to 368,315
       (15 of 19,909 and 5 of 13,936) and 11.05 to 6.62 mm², and the select stage from
       122,801 cells (1.48 mm²) to 46,968 (0.58 mm²). The fill (62,594 cells, 1.06 mm²
       of logic), issue stage (18,587) and plane stage (10,066) did not change. The
       estimate's worst path is still in the issue stage, and the staging banks' worst
       path in the timing report improved from -0.64 to -0.13 ns, inside the wrapper's
       decoder. Two costs remain. The 15 banks of three slots have four words per half,
       so 10,050 flops are never written. A depth of six would save them, but would add a
       read past the end of the flop array to the warnings of ``make elab``. The
       wrappers' write bypass (670 flops in each bank, 13,400 in all) is built although
       the staging never reads the half it writes, which an assertion checks.
   * - Gradient sample stores
     - 1.44 Mbit in dual-port macros at the default configuration, about 2.4 times the
       architecture's plane and beam buffers. A word holds eight inner lanes of four flags
       and a 24-bit fine sample, and two edge lanes of an exists flag and a fine sample
       (274 bits, 284 with SECDED). ``make synth`` of ``mvr_gradient`` maps the 16 block
       banks (64 words) to nine 64x32 macros each and the 8 layer banks (528 words) to
       nine 1024x32 macros each, 216 macros of 26.6 mm² (30.9 mm² with halos). The words
       used to hold a 27-bit tag for a simulation check and every flag of the edge lanes
       (307 bits, 317 with SECDED), which took ten macros per bank, 240 macros of
       29.6 mm² (34.4 mm² with halos). With 16-bit samples they took 192 macros of
       23.6 mm² (27.5 mm² with halos). The whole-design figures above predate these
       changes.
   * - Warp tile cache and LUT DMA buffer
     - The tile cache holds two tiles in 16 single-port 256x48 macros (1.13 mm² of
       macros, against 0.57 mm² for one tile), so that fills overlap resampling. The LUT
       DMA's 32-beat buffer takes five 64x32 dual-port macros, half of whose words are
       unused.
   * - Layout
     - ``make pnr`` lays out every unit of ``PNR_UNITS`` with every net routed, no DRC
       violation and no negative slack at either corner, each on its first attempt and
       at the default configuration, but ``illum`` at ``CFG_P4_W16`` (``syn/README.rst``
       gives the figures). The units below have not been laid out, or missed, so the
       layout requirement is unmet for them. Those not started were left because the time
       set for the layout work ran out on a shared
       machine with three cores, so no attempt has failed. Each of these units is
       past 40,000 cells, so it may be laid out at a reduced configuration or by its
       parts. The cell counts are from ``make synth``, and that of ``top`` from
       ``make synth-top``.

       ==================  ==================  ================================
       Unit                Cells (synthesis)   State
       ==================  ==================  ================================
       ``vfetch``          248,863             attempt 1 stopped after the
                                               floorplan, no figure
       ``illum``           192,540             met at ``CFG_P4_W16``
       ``composite``       393,717             -0.344 ns at ``CFG_P4_W16``,
                                               attempt 1
       ``gradient``        418,397             not started
       ``slicebuf``        509,991             not started
       ``top``             2,280,386           not started
       ==================  ==================  ================================

       The fetch's first attempt at the default configuration was stopped 17 minutes in,
       after the floorplan, when the time set for the layout work ran out, so no attempt
       at it has given a routed figure. Then its synthesis needed the memory limit raised
       for the 9,280-bit wait queue, and the unit missed the clock by 0.10 ns by the
       layout estimate, from the address stage's request register through the bitmap
       lookup's tag compares and victim choice into the line read register. Summing each
       neighbour's line address beside the tag compares, so that no adder follows the
       choice, made the estimate worse (-0.58 ns) and was not kept. The lookup now
       registers the nine line numbers ahead of the tag compares, and the unit meets the
       clock by 0.66 ns by the estimate (see Units), but it has not been laid out since.
       A reduced configuration leaves the lookup as it is, because its 32 lines and
       32-brick queue do not depend on ``cfg_t``.

       ``illum`` and ``composite`` were taken up later at ``CFG_P4_W16`` (``illum_p4`` and
       ``composite_p4`` in ``syn/units.txt``), because the default configuration did not
       fit the two hours and two cores set for them. ``illum_p4`` (100,113 cells after
       synthesis) meets every layout requirement, and its routed netlist was proved equal
       to the RTL. Its hold slack at the fast corner is 0.111 ns.
       The first attempt at ``composite_p4`` (247,549 cells and 83 macros after
       synthesis, 338,621 cells after routing) routed every net with no DRC violation but
       missed setup at the slow corner by 0.344 ns (``clk_i``). Its other figures are
       0.124 ns of hold slack at the slow corner, 2.635 ns of setup and 0.074 ns of hold
       slack at the fast corner. It took 113 minutes on one core at a load average of 20
       to 36, of which the global placement took 31 and the clock tree with its repair 37.
       No second attempt was made and the failing paths were not examined, because the
       time had run out. ``make equiv EQUIV_UNITS=composite_p4`` gave no answer for the
       synthesized netlist against the RTL within its 900 s budget on one thread, which
       counts as a failed check, and the routed proof was not reached. The unit's worst
       paths by synthesis alone, before and after the base-plane writer's row sums were
       moved a cycle later, are given in ``syn/README.rst``. No layout was run after that
       change.


       The hold repair does not keep its full 0.2 ns margin everywhere. Twenty-one of the
       26 laid-out units end with 0.081 to 0.198 ns of hold slack at one corner or both,
       least ``classify`` (0.081 ns at the fast corner), then ``frontend`` (0.141 ns at
       the slow corner), ``illum_p4`` (0.153 ns at the fast corner), ``classify`` at the
       slow corner (0.170 ns), ``warp`` (0.172 ns at the fast corner), ``interp``
       (0.174 ns at the fast corner), ``ram_dp_1024x32`` and ``gradient_lane``
       (0.182 ns).
   * - Abort proof of the bitmap lookup
     - At the built size of 32 lines and 32 waiting bricks the ``bmp`` task of
       ``formal/vfetch_abort`` passed its base case, but its induction was still undecided
       after 600 s and again after more than 15 minutes. The task now proves the lookup
       at 4 lines and a 4-entry wait queue (k-induction at depth 4, about 30 s), so the
       abort drain of the built size rests on that smaller proof and on the simulation
       binds. The ``fetch`` task proves the whole fetch with the built lookup.

Weaknesses
----------

* The gate-level test (``make gate-test``) runs one test, ``top/smoke`` on seed 1, on
  the netlist of one reduced configuration (NPIPE 4, strip width 16, MAX_DIM 32), which
  is not a configuration of the specification. ``top/modes`` has also passed on it once
  (``GATE_TEST=modes``), and no other test has been run on a netlist. The netlist of the default configuration
  has not been simulated, and no run uses the cells' delays, so hold times, glitches and
  the reset's recovery are not checked in simulation. The check of known outputs covers
  the control outputs alone. Addresses and data are checked only through the reference
  model's comparison of the job's memory traffic, image, CRC and record. Tests with a
  plain volume above 32 voxels along an axis can't run at this configuration, because
  the check stage rejects such a job. ``top/errors_reset`` is one of them: on the RTL
  with ``make gate-rtl GATE_TEST=errors_reset`` both jobs were rejected and the test
  waited for voxel reads until its cycle watchdog, so a reset in traffic has not been
  run on the netlist.
* Synthesis refuses a memory built from flops above 4,096 bits. The bitmap lookup's wait
  queue keeps 127 bits of each of its 32 bricks (4,064 bits) and is below that limit, but
  its line buffer of 32 SECDED words of 137 bits (4,384 bits) is above it, because each
  brick reads nine of its words a cycle and no RAM wrapper gives that. ``make synth``
  raises the limit to 4,384 bits for the fetch, and ``make synth-top`` and
  ``make gate-test`` keep 16,384 bits for the whole design and the gate-level netlist
  (see ``tools/``). Neither of the two whole-design runs has been made since the queue
  shrank, so no array of the whole design has been shown to need more than 4,384 bits.
* ``top/drop_abort`` places its three aborts at a share of the job's record cycles after
  its first voxel read. Nothing at the ports shows whether groups were being left out or
  flag questions were waiting at that cycle, so the test covers an abort during group
  dropping only as far as the job's opaque rows make it likely.
* ``top/drop_super`` checks tiled jobs with ``term_skip`` bit for bit, but group dropping
  as built leaves out no group of a subvolume strip, so the test checks the early strip
  stop and opacity skipping at the seams and not group dropping.
* Verilator 5.052 stopped with an internal fault two seconds into the coverage build
  of ``unit/composite`` in two ``.ci/run`` runs, but not when the same command was run
  alone. With its internal checks shown, it reported a broken link at the testbench's
  hierarchical reference to the enum item ``LdRow`` of ``mvr_co_load``, and only with
  ``--assert``, ``--coverage-line`` and ``--coverage-user`` together. The testbench now
  compares the loader's state with a constant of its own, and the build no longer breaks
  where it broke before. Other hierarchical references of the unit testbenches were not
  checked for the same fault.
* Most of the CPU time of a top-level test goes into the design itself, not the
  testbench. ``top/crop_all`` with the reference model alone (``+loopback``, no job
  reaches the design) took 7.9 CPU seconds, about the cost of a test that stops at once,
  against 58 to 85 for the full test. Dropping every assertion of the design and the
  binds cut the full test from 65 to 43 CPU seconds on an idle machine, and the binds
  alone cost about 7% (see below), so the assertion blocks of the RTL take about a
  quarter of the run. The simulator gives no profile by module.
* The voxel fetch unit test's cycle watchdog was raised from 400,000 to 800,000 cycles
  when seed 1 passed the old limit after the bitmap lookup changed. Why that seed now
  runs longer has not been examined.
* ``make elab`` gives no warning of a read past the end of an array. The flop array of
  ``mvr_ram_flops`` returns row 0 for a read address past its last row, the RAS picks
  each source's stage sums and job by comparing the source's stage with each of the
  three, and the fill writes ``near_q`` by a compare with each slot, so the check finds
  every index in range. Assertions check the flop array's read address, that every event
  of the RAS reaches exactly one stage's sums, and the fill's brick index. ``make elab``
  prints only the last three lines of each build's log, so a fourth warning of a build
  is seen only in ``build/elab_<top>.log``.
* When several error events arrive in one cycle, only the first is logged. The others are
  counted in the record and in ``ELOG_LOST``, but their arrays and indices are not kept.
* The RAS registers every event at its inputs, and every unit that sums the flags of
  several RAM wrappers registers the sum at its border: the slice buffer (its staging sum
  of up to 40 wrappers among them), the gradient stores, the classification and
  reflectance LUTs, the accumulators and the warp tile cache. This adds a cycle before
  the RAS. Their reads end several pipeline stages before the render or warp stage can
  exit, so the counts read three cycles after an exit still hold them (``top/ecc``,
  ``top/ecc_double``, ``top/stage_exits`` and ``top/lost_events`` pass).
* The outputs below of the control, traversal, front-end, warp and shading units do not
  leave a register. The list comes from Yosys netlists of each unit alone at its default
  parameters. ``mvr_interp``, ``mvr_classify`` and ``mvr_illum`` have none. The register
  file's log pop, the RAS's log head and its fatal interrupt event are registered. A pop
  therefore reaches the log two cycles after its access phase, which no APB read can
  see, and is dropped when the log is empty at the write. The fatal interrupt is set a
  cycle after the fatal status.

  ==================  ==============================  ==========================================
  Unit                Outputs                         Reason
  ==================  ==============================  ==========================================
  ``mvr_regs``        ``apb_rsp_o``                   APB response in the access phase, without
                                                      wait states
  ``mvr_regs``        ``ring_reset_o``                Clears the front end's ring pointers at
                                                      the edge that clears ``RING_HEAD``
  ``mvr_ras``         ``render_abort_o``,             Abort in the cycle of the event, so that
                      ``render_wdog_o``               an error in a job's last render cycle
                                                      still aborts it
  ``mvr_ras``         ``irq_set_o`` (overflow bit)    Set in the cycle the log drops an entry,
                                                      together with the ECC interrupt events
  ``mvr_axi_shared``  ``client_rsp_o``                Grants in the cycle of the request, the
                      (``ar_ready``, ``aw_ready``,    port's write ready passed to the client
                      ``w_ready``, ``r_valid``,       at the head of the write queue, and each
                      ``r``, ``b_valid``, ``b``)      response passed to its client in the
                                                      cycle the port takes it while nothing is
                                                      held. The port's ``r_ready`` and
                                                      ``b_ready`` leave the holds' registers.
  ``mvr_axi_shared``  ``mgr_req_o`` (write data)      Passed from the client at the head of the
                                                      write queue, whose data and valid leave
                                                      its own registers
  ``mvr_axi_shared``  ``ar_accepted_o``               Read address handshake at the port, in
                                                      its cycle, which starts the record's
                                                      cycle count
  ``mvr_axi_shared``  ``timeout_o``                   Raised in the cycle the idle count
                                                      reaches ``RSP_TIMEOUT``, the same cycle
                                                      as the voxel ports' timeouts. Mutant M01
                                                      is drawn on this line, so it was kept.
  ``mvr_traverse``    ``vf_blk_valid_o``,             Block goes to the fetch only while the
                      ``vf_blk_o``                    slice queue has room, and a register
                                                      would need a skid buffer
  ``mvr_traverse``    ``setup_ready_o``,              Handshakes decoded from the state
                      ``setup_done_o``,               registers. ``abort_done_o`` also drops in
                      ``sb_blk_valid_o``,             the cycle of a new abort.
                      ``pc_valid_o``,
                      ``abort_done_o``
  ``mvr_traverse``    ``setup_o`` (base-plane         Job and plane constants, held while their
                      size), ``pc_o`` (``ix0``)       valid is asserted
  ``mvr_traverse``    ``busy_o``                      Feeds only the drain watchdog. A register
                                                      is possible but was not added.
  ``mvr_frontend``    ``idle_o``,                     Read in ``STATUS`` beside the registered
                      ``stage_occupied_o`` (bit 0)    load, render and warp bits
  ``mvr_frontend``    ``stage_busy_o`` (bits 1:0),    Stage work in progress, which the RAS
                      ``render_held_o``               needs in the same cycle
  ``mvr_frontend``    ``setup_valid_o``,              Handshakes decoded from the state
                      ``abort_req_o``,                registers. ``warp_valid_o`` also holds
                      ``warp_valid_o``                back a job aborted in the same cycle.
  ``mvr_frontend``    ``desc_req_o``, ``lut_req_o``,  AXI channels, with addresses summed from
                      ``rec_req_o``                   ``RING_BASE`` and ``REC_BASE``
  ``mvr_warp``        ``job_ready_o``,                Handshake with the front end, decoded
                      ``crc_valid_o``, ``crc_o``      from the state register. ``crc_o`` is 0
                                                      for an aborted job.
  ``mvr_warp``        ``busy_o``                      Not used in ``mvr_top``
  ``mvr_warp``        ``crc_req_o``, ``tile_req_o``,  AXI channels
                      ``img_req_o``
  ==================  ==============================  ==========================================

* The fetch's ``fatal_o`` leaves its two response timers through logic, as the shared
  port's ``timeout_o`` does, so both expire in the cycle their count reaches
  ``RSP_TIMEOUT``. This was read from the RTL, not from a netlist. A register there would
  need the limit's next value from the register block, because a write of
  ``RSP_TIMEOUT`` takes effect in the next cycle.
* Not every output of the slice buffer leaves a register. The block, plane and brick
  readies follow ``abort_i`` in the same cycle, and the strip descriptor and the flag
  question (``strip_valid_o``, ``strip_o``, ``drop_query_*``) leave the issue stage
  through logic behind its registers. Each is part of a handshake, so a register there
  would need a skid buffer and a cycle more of latency. The issue bundle, the strip stop
  and the three error events are driven from registers.
* The front end reads each stage's counts three cycles after the job leaves the stage and
  writes the record's counts, poisoned flag and final status then. An assertion checks
  that the same kind of exit does not come again within those cycles, which the stage
  handshakes rule out, but this is checked in simulation only.
* A footprint brick that the sample's strip does not fetch, which is a brick of the next
  or previous layer outside that layer's window, cannot mark the sample. When another
  strip reads that brick with an error response, flag bit 1 can stay clear. The reference
  model counts a brick as poisoned whenever the memory answers its address with an error,
  fetched or not, except in a job with ``term_skip``, where only the bricks that the job
  read count. ``unit/gradient`` prints the number of such centre lanes of each run (0
  to 62 per bench configuration in seeds 1 to 4). The jobs of ``top/poison_sweep`` have
  one strip, and each poisons a brick that the job reads, so they do not meet this.
* An abort can leave strips of the aborted job in the compositor's strip queue, and the
  next job then drains them. During an abort the queue gives up one strip per cycle, but
  the compositor ends its abort as soon as the row writer, the partial-result loader and
  the bank reads are idle, without waiting for the queue to empty (the abort-done
  condition in ``rtl/mvr_co_strips.sv``). An abort that finds the writer holding a row
  with no write outstanding and no bank read in flight therefore ends two cycles later,
  and a third waiting strip stays queued. The writer takes no row until the next job
  starts. It then writes the strip's rows into the next job's base plane at the old
  strip's columns, past the plane's width when these lie beyond it. The drained rows also
  count as ready rows, whose count restarts at 0 after the abort, so rows of the next
  job's first strip are drained and given back before that strip has finished.
  The compositor bench of the report-slot change (``dv/unit/composite/tb_composite.sv``
  before its need-map checks were added) meets this with seed 1 on the design as it
  stands (``make test FILTER='unit/composite/1'``). Job 15 (74 x 25) is aborted with its
  three strips queued and a row of the first in the writer, its abort ends two cycles
  later with the third strip (ring rows 51 to 11) still queued, and job 16 (35 x 44)
  drains that strip first. The compositor's assertion that a drained row is the oldest
  allocated row fails, 800 bytes are written outside job 16's base plane, and a sample
  of job 16 arrives for a row that waits to drain. In a copy of that bench in which job
  16 is not aborted, 323 of its 1,540 pixels are wrong and job 17 never ends.
  Holding the abort until the queue is empty (``!strip_valid`` added to that condition,
  at most eight cycles more) makes seed 1 of that bench pass, and seeds 1 to 3 of the
  bench as it stands give the same results with and without it. Of seeds 1 to 80 of the
  bench as it stands, 12 and 50 meet the case and its own seeds (1 to 3) do not. In seed
  12 jobs 15 and 16 are aborted that way and job 17 fails the same assertion from ring
  row 40 on, and in seed 50 job 16 fails it from ring row 28 on.
  At the top level it needs an abort, by the policy or by ``CTRL.abort``, while at least
  three strips wait to drain and no base-plane write is outstanding. Strip end tokens do
  not wait for ring rows, so nothing in the slice buffer or the front end rules this out
  for strips that end faster than their rows drain, such as strips stopped for opacity.
  None of the top-level tests probed meets it. A probe of the compositor's strip queue in
  a copy of the testbench found at most two strips waiting in ``top/drop_all``,
  ``top/drop_rows`` and ``top/term_stop``, and at most one in ``top/random`` (seeds 1 to
  3), ``top/skip_sparse``, ``top/smoke`` and ``top/strip_stop``. The 31 aborts of
  ``top/errors`` (seeds 1 and 2), ``abort_warp``, ``bmp_abort``, ``bp_write_errors``,
  ``drop_abort``, ``drop_all_abort``, ``skip_abort``, ``skip_errors``, ``super_abort``,
  ``super_errors``, ``records_abort_last`` and ``image_write_errors`` each found at most
  one (``make test``, seed 1 unless given).
* The compositor's need map keeps two layers by the parity of their brick index, so a
  block report of a layer that arrives after a need of the layer two further on would
  find its plane taken over. The order of the lanes makes this unlikely, and no test has
  shown it. The map's two layer tags and its last two block reports are flops without
  SECDED, so a flipped bit there can set or miss flag bit 1.
* An uncorrectable ECC read of staged voxels marks only the samples that read the word,
  not every sample whose footprint meets its brick, and the block reports carry only
  bricks poisoned by error responses, wrong-length bursts and bitmap errors.
* With ``skip_en`` a bitmap line is read once per strip only while it stays in the
  32-line buffer between its uses. A layer pass whose lines do not fit reads a line again
  for each layer that needs it. With major axis X each line holds one brick row of a few
  columns, so a line is read about once per layer of the strip. In the lookup rate jobs
  of ``unit/vfetch`` (96x64x32, empty bitmap, 40-cycle memory, seed 1) the lookup took
  1.04, 1.07 and 1.55 cycles per brick for major axes X, Y and Z, and 0.98, 0.98 and 0.96
  cycles per brick without the cycles spent waiting for line reads
  (``make test FILTER=unit/vfetch``). With major axis Z
  each strip there reads the whole bitmap once (24 lines), and the wait queue of 32
  bricks is too short to hide a 40-cycle read at each new row line. An erroring bitmap
  beat is counted once per read of its line.
* The bitmap lookup keeps its 32 lines in flops, each as one SECDED word of 137 bits, and
  decodes nine of them a cycle, one for each bit a leaving brick needs. The nine syndrome
  trees sit on the path from the wait queue's head to the fetch's dispatch, which meets
  the clock in the unit's synthesis (see Units). The tags and the wait queue of 32 bricks
  are plain flops without SECDED, and the lookup still makes nine compares of every tag a
  cycle. The queue keeps the neighbours' bit offsets within a line and the brick
  address's low six bits once, from the latest brick, because they are the same for
  every brick of a job. Only an assertion checks this, in simulation.
* Only the lookup's own proof (``bmp``, at 4 lines) holds the SECDED decoders of the
  bitmap lines. The whole-fetch proofs cut the decoded bits and their uncorrectable flags
  to free values, so they cover any bitmap data and any uncorrectable word, but not the
  decoders themselves. The decoders are checked by ``unit/vfetch`` and ``top/ecc``.
* A corrected bitmap line is counted once, at the first read of a leaving brick, and its
  word is written back a few cycles later by turning the bit that the syndrome names, one
  line a cycle. A second bit that flips in the same word before the write-back lands makes
  the word uncorrectable, so the bricks that read it are poisoned until the line is read
  from memory again. A flipped line that no brick reads is neither counted nor written
  back. In ``top/ecc`` (seed 1) six flips of one job gave six corrected events, against
  1,926 before the write-back, and ``unit/vfetch`` expects one corrected event for each
  flip (``make test FILTER='^(top/ecc|unit/vfetch)/'``).
* The fetch units were synthesized again with the line buffer, the pipelined block setup
  and the eight blocks and repeated rounds of the opacity query (see Units). The fetch
  meets the clock by the layout estimate, but its timing report still misses by 1.52 ns,
  and it has not been laid out.
* The slice buffer still takes a neighbour's bitmap bit as an entry of its own, which its
  unit test drives, but the fetch no longer sends such entries. It sends a brick's empty
  neighbours with the brick.
* The opacity query first asks about a block once fewer than two older blocks still have
  bricks to send, and a brick whose block has no judgement yet is not skipped for
  opacity. Repeated rounds refresh only the oldest block still sending, so a block
  whose bricks are sent quickly (skipped by the bitmap, or few bricks) is decided on its
  first answers or on none. In the three opacity jobs of ``unit/vfetch`` (seed 1, with
  the query port's ready drawn at random) 0 of 45, 0 of 336 and 33 of 99 bricks that the
  flags call opaque were fetched for this reason. In its job whose flags answer only the
  questions of repeated rounds, 24 of 244 such bricks were skipped in 55 rounds (seed 1),
  28 of 252 (seed 7) and 22 of 318 (seed 42).
* The query port's ready is low only in a cycle in which the issue stage takes its turn at
  the compositor's flag port. Which top-level tests make the fetch wait this way has not
  been counted. ``unit/vfetch`` and the fetch's abort proof draw the ready at random.
* The walk's hold in jobs with ``term_skip`` is measured not to cost cycles in the tests
  listed in ``doc/test_plan.rst``, but no proof bounds its cost. It keeps one block's
  window of bricks in the order queue, which covers the 40-cycle memory of the tests
  only while the slice buffer takes bricks more slowly than one a cycle. The block
  counts behind it restart at an abort of the fetch and assume that the slice buffer
  takes no block while the fetch aborts. A wrong count can only hold bricks longer, and
  never for good, because the hold ends once the order queue falls below one window.
* The hold yields for the rest of a strip once the issue stage, after leaving a group of
  the strip out, has waited 64 cycles for staged bricks. Until then a strip that passes
  over many groups still starves behind the hold, and after it a strip that turns opaque
  later loses the hold's savings for its remaining bricks. The yield ends only when the
  issue stage reaches the next strip, so the fetch walks the first blocks of that strip
  without the hold. The count of 64 was chosen from scratch builds (seed 1) in which the
  yield came one cycle earlier. After 8 waiting cycles ``top/strip_stop`` read 355 bricks,
  after 32 it read 310, and after 64 it read 307 as without the yield, while
  ``top/drop_rows`` saved 14.8%, 15.2% and 15.8%. A yield from the first group left out
  read 380 bricks, and one only in the cycles the issue stage waits saved 5.9%. The hold
  also yields in ``top/throughput_skip``, whose skipping pass read 668 more bricks (31,508
  against 30,840) in 204 fewer cycles in the CI run. A probe of the final design (seed 1) counted the
  cycles the issue stage waited for bricks after a group was left out, the waits after the
  yield included. The three strips of ``top/drop_rows`` waited 224, 337 and 79 cycles, and
  the strips of the skipping pass of ``top/throughput_skip`` with a group left out waited
  0 to 276 cycles, 101 or more in five of them, so no count separates the two tests. A
  scratch copy that counted only the cycles in which the fetch held a brick back was not
  kept. With a count of 64 the skipping pass of ``top/throughput_skip`` read 31,144
  bricks in 783,519 cycles and ``top/drop_rows`` saved 15.4%, and with a count of 128 it
  read 30,840 bricks in 783,554 cycles while ``top/drop_rows`` saved 13.6% and failed
  (seed 1, ``make test``). After these two attempts the extra reads are listed here, with
  31,508 as built and 31,144 as the best seen. ``top/throughput_skip`` checks the cycles
  of its skipping pass, not its brick reads, so it passes. ``top/strip_stop`` reads
  307 bricks in 6,154 cycles with ``term_skip`` and 420 in 7,246 without. Which other tests make the
  hold yield has not been counted. The unit test of the slice buffer
  leaves out no group, so the yield's count runs only in the top-level tests, and
  ``unit/vfetch`` drives the fetch's input at random.
* The job of ``top/drop_rows`` without ``term_skip``, on which neither group dropping nor
  the hold acts, took 21,450 to 21,610 record cycles in runs of designs that differed only
  in the hold, so the saving the test measures moves by about 0.6 percentage points with
  the state that the job before it leaves.
* Group dropping is not built for subvolume strips, so a tiled job issues every group,
  apron groups included, and saves cycles only by the early strip stop. The copy of the
  flags would have to follow rays whose accumulators come from other tiles.
* Group dropping leaves out a group only when all NPIPE of its rays are opaque on all
  three of its beams in the issue stage's copy. A group with one ray still open is
  issued, and the copy is only as recent as its last answer, which trails the
  compositor's writes by the depth of the lanes.
* Once a group of a strip has been left out, every later group of the strip waits for
  the copy of its centre beam. The compositor's flag port takes the issue stage's and the
  fetch's questions in turn when both ask, so a wait lasts at most every other cycle
  of the fetch's questions. No test counts these waits.
* The rule that a centre reading a word left out finds its rays opaque rests on the
  flag RAM's answers never losing a flag within a strip. An uncorrectable error in the
  opacity sequence RAM answers no ray opaque, so a beam read again into the copy after
  such an error can let a computed centre read a word that was left out, with its stale
  contents and any ECC event they raise. The job then already reports the uncorrected
  error. No test injects this case.
* A group issued after a drop whose centre rays are all opaque is sent without its
  centre, so its neighbour words are not read at all, instead of being read with the
  dropped neighbours replaced by the centre's own sample. The compositor then gets no
  write of that row for the pass, and the early strip stop settles such a row only at
  another write or by the sweep.
* The unit test of the slice buffer never grants the issue stage's flag questions, so it
  does not exercise group dropping. Group dropping is checked by the top-level tests
  with ``term_skip``, against the model and through the bound check of
  ``dv/tb/bind/mvr_sb_issue_check.sv``, which fails a run when a computed centre reads
  the word of a group left out. Only ``CFG_DEFAULT`` runs have left out groups so far.
  ``top/random_p4_w16``, ``top/random_p16_w64`` and ``top/dims_p8_w64`` pass but leave
  out none, so NPIPE 4 and 16 and the 8 groups per strip of ``CFG_P8_W64`` are not
  exercised.
* The early strip stop finishes rays only behind the trailing bounds of their subvolume,
  never on its leading side. A ray that meets the owned region late is not finished
  until its own samples make it opaque. A ray of a subvolume strip that never meets the
  owned region (left of ``u_lo`` of its subvolume when sx >= 0, right of ``u_hi`` when
  sx < 0, see the specification's walk order) is finished only by opacity loaded from
  the partial results. A strip that holds such rays can therefore stop only once the
  floor's edge has settled its rows or none of its rays is left inside its x bound, so
  it can stop late or not at all. A ray whose x leaves before its y enters is finished
  only once its x has left, because the rule tests x and y separately.
* The compositor settles the rows behind the plane floor's edge one per cycle, and the
  floor lies 6 * SS planes behind the plane written, so a strip can stop up to a layer and
  some rows later than the rule at its exact plane would allow.
* ``STOP_COUNT`` depends on timing and is not predicted by the reference model, so the
  tests compare it only with 0.
* In ``top/super_stop`` (40x38x36 noise phantom in 2x2x2 tiles at MAX_DIM 32, two
  oblique views, each job after its twin without ``term_skip``, all with the LUT set
  loaded) the first view stops 2 of its 12 subvolume strips and the second 1 of 14, and
  the jobs take 42,731 and 46,582 cycles with ``term_skip`` against 42,898 and 46,114
  without, all bit-exact (``make test``, seed 1, CI run of the design as it stands). The
  first view's job with ``term_skip`` is 167 cycles faster, below 1%, and the second
  view's is 468 cycles slower (about 1%), although one of its strips stops. The test
  does not compare the cycles, so it passes. How many of the other strips are held back by rays on the leading side of their
  subvolume, and how many stop only after their last group was issued, has not been
  measured. The count depends on timing, so a change to the fetch or the issue stage
  can move it.
* The warp is limited by its tile fills. Each tile reads its whole clipped box, and
  neighbouring boxes overlap, so a 256x256 image of a 128-cubed base plane at an oblique
  view reads about 1.07 beats per pixel. In pixel mode every pixel has its own fill, and
  fills do not overlap each other. The fill (6 bursts) and the CRC read-back (4) can
  together take all 8 shared-port slots while a warp runs.
* Trigger-only slots of the gradient scheme add about 2% to 3% of issue cycles at
  128-cubed.
* After an uncorrectable gradient-store word, a sample at the volume edge can be marked
  poisoned although the neighbour taken from that word lies outside the volume. Such a
  sample sets record flag bit 1 when it is taken.
* The gradient follows the float gradient's direction down to 1/256 of a sample step. A
  smaller float gradient, as next to a flat region where a voxel one step lower enters a
  sample with a small weight, still gives a zero gradient that is lit from face 4 (+Z).
  With a GM table that lights flat regions at full strength, another phantom can
  therefore miss the accuracy limits. The rendering rules have no rule for near-zero
  gradients.
* The gradient magnitude is taken from components rounded to whole sample steps, so it
  can differ from the float magnitude by about one step. This moves the GM index only
  when ``gm_shift`` is small.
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
* The RAS's saturating stage counts are the worst path of the timing report of
  ``make synth-top`` (-4.79 ns, and -1.39 ns in the unit run), though the layout estimate
  meets them.
* The reset audit of the control, fetch, warp, classify and illumination units and the
  common blocks is by reading. No test starts them from random register values.
* The abort proof of the whole voxel fetch does not tie the bitmap lookup's busy IDs to its
  pending line reads. It rests on the lookup's own proof, whose memory returns beats only
  on line reads in flight, because the fetch sends every other port 0 beat to the reorder
  buffer.
* The compositor answers only for the strip whose samples are entering it, and rays that
  never get a sample (corners of a sheared base plane) never turn opaque. The early strip
  stop counts such rays as finished, but the flags that answer the fetch's questions
  still hold opacity alone.
* A tiled job is much slower than the same volume untiled: the 48-cubed job of
  ``top/super_cycles`` takes 70,556 cycles in 2x2x2 tiles at MAX_DIM 32, against
  34,448 untiled and 33,388 as one tile with its clear and partial loads, all measured
  by ``make test`` (``top/super_cycles``, ``top/super_cycles_plain``). Each subvolume
  strip reads and computes one layer and one brick row past its tile on each side, and
  walks cell rows up to two rows past its subvolume on every plane. The share of each
  has not been measured.
* Partial results load at one beat a cycle, but each read window holds the base-plane
  writer until every read in it has returned its first beat, because the compositor
  cannot see when memory accepts a read that the shared manager has queued. Against the
  40-cycle memory a window therefore costs the writer its last write responses and one
  read latency, about 80 cycles.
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
  stop in the issue stage, with its count of stopped strips, is covered only by the
  top-level tests ``top/term_stop`` and ``top/super_stop``.
* In a tiled job the fetch-once check counts each subvolume strip as a strip of its own.
  Its windows span every plane of the job and the whole tile and apron, so they are wider
  than the bricks a subvolume strip walks. A read is placed in the earliest subvolume strip
  that can hold it, so a brick read twice in one subvolume strip passes when a later one
  (the next strip of the subvolume, or a neighbouring subvolume's apron) also reaches it,
  and it is caught only when a later read of that port then fits no subvolume strip.
* The record's cycle count ends when the record is written, so it contains the job's
  warp and, for a job queued behind another, the wait for that job's warp. Cycle counts of
  two jobs compare only when their images are the same size. In ``top/term_skip`` the
  opaque and sparse jobs with ``term_skip`` used to keep the 144 by 144 image that the
  test's job builder gives, while their copies without it had images of their base
  plane's size (47 by 22). The opaque job's warp then took 23,926 cycles against 1,723,
  which made 27,283 record cycles against 5,188, and the sparse job waited for that warp
  (50,401 against 7,671, seed 1). Swapping the pairs gave 26,858 against 5,602, and
  loading LUT set 0x72 first gave 26,878 against 4,987, so neither the order nor the LUT
  load caused the gap. The render itself took 2,605 cycles with ``term_skip`` and 2,711
  without. These figures come from copies of the test with the pairs swapped or the LUT
  set loaded first and with probes in the top level, which are not kept. The test now
  sizes every image of the pairs to its base plane, loads set 0x72 before the pairs and
  checks the opaque job's cycles (see the failing tests above). The sparse job's cycles
  are printed (7,467 with ``term_skip`` against 7,615) but not checked, because they
  contain the wait for the opaque job's warp. The pause of about 6,000 cycles that an
  earlier probe of the brick walk found lies between the opaque job's last brick and the
  sparse job's first, while set 0x72 loads (5,146 cycles from the opaque job's last
  base-plane write to the sparse job's render). The opaque job's two strips end 610
  cycles apart at the issue stage. The warm-up job now takes the LUT load.
* The issue stage's refresh questions wait for a cycle in which the fetch asks nothing,
  and the fetch's rounds leave few such cycles while a job with ``term_skip`` walks. A
  probe of ``top/term_skip`` (seed 1, before its images were resized) counted, over its
  three jobs with ``term_skip``, 6,196 cycles in which the issue stage had a question
  out, and in 3,341 of them a refresh waited for the fetch. Whether this
  costs the issue stage left-out groups has not been measured.
* ``top/strip_stop`` counts stopped strips from ``STOP_COUNT`` alone. The search of its
  traffic for a brick that only a stop can leave out is printed and not checked, because
  a strip can stop after its last group was issued or with its later bricks already read.
* The compositor's unit test reads internal signal names of the accumulator banks in
  ``mvr_co_lane``, of the strip queue in ``mvr_co_strips`` and of the loader, so a
  restructuring of these can break it without a change in behaviour.
* Some of the compositor's outputs are driven by logic behind registers, not by a
  register. The readies (``strip_desc_ready_o``, ``opq_query_ready_o``,
  ``drop_query_ready_o`` and the R channel's ready in ``part_req_o``) are formed in the
  cycle of their handshake. The flag port's two follow the askers' valids, and the
  others follow the abort input and the loader's state. The flag answer's rays (``opq_rsp_rays_o``) pass the
  forwarding select behind the flag RAM's output register, and a register there would
  add a cycle to every answer. ``rows_ready_o`` picks the loaded or the drained row
  count by the job's supervolume bit. Every other output, the summed accumulator error
  events among them, leaves a register.
* An abort ends only once no accumulator bank read is recent enough to have an error
  event on its way out, which can add up to two cycles to the abort. No test reads a
  word with a flipped bit in the cycles just before an abort, so that wait is not
  exercised.
* The double-bit flips of ``top/ecc_double`` find a read to act on only with a random
  wait of each RAM. With waits of up to 400 reads, the merged design left the slice
  buffer's case with ``abort_ecc`` on without a flip. The waits are now at most 24 reads,
  which leaves the cases less sensitive to the random stream, but no case is sure of a
  read.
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
* The strict traffic check of ``top/super_rand`` and ``top/super_empty_strict`` accepts
  all or none of a strip's loads where the tile and apron hold occupied bricks but no
  owned sample lies in one, and for every strip of a job with ``term_skip``, because
  the specification fixes neither the plain job's voxel column window nor the liveness
  of a strip under opacity skipping. Only ``top/super_short_strict`` checks short tiles
  exactly.
* The link assertions of the proof harnesses, which tie a harness's own trackers (its
  watched tag, memory model and entry numbers) to design registers only to close the
  induction, have no simulator twin.
* The reorder-buffer bind does not check the data of a beat that the RAM wrapper poisoned
  with an uncorrectable word, and the record-queue bind does not check the slot and job ID
  of a record whose queue entry was read as uncorrectable, because the flip tests corrupt
  those words on purpose. Their poison and status are checked by the top-level ECC tests.
* The simulator checks a drain bound only in an abort where the testbench memory kept the
  proofs' pace (every address taken within 6 cycles, 3 at the fetch, and every burst ended
  within 12 or 168 cycles of its address). The memory of the top-level tests drops its
  ready signals at random and answers after up to 60 cycles, so the short bounds are
  rarely checked there. ``top/errors`` (seed 1) checked all three reorder-buffer drains and
  fetch aborts against the 168-cycle bounds, ``top/skip_abort`` both of its aborts, and
  ``top/broken_bursts`` only one of three reorder-buffer drains and none of its fetch
  aborts. In ``unit/vfetch`` (seed 1) no bitmap drain was checked, because its only proved
  bound assumes a 12-cycle memory. The binds report these counts at the end of each run.
* The bind checks slow the top-level tests. Run together on the same loaded machine,
  ``top/smoke`` took 65.3 s of CPU time with the binds against 61.3 s without (about
  7%). ``top/throughput`` of ``make test`` gives the same figures with the binds
  (876,277 cycles, 89.75%) in about 635 s of CPU time against 591 s without (about 7%),
  in partly overlapping runs at a load average near 80. Its wall time was 1,585 s with
  the binds and 447.7 s before, at a lighter load.
* Twenty test-plan cover points read front-end registers through a bind and are listed
  as fragile in ``doc/test_plan.rst``.
* Interleaved read data and write data ahead of its address reach the top level only in
  ``top/regress``, ``top/regress_small`` and ``make regress``, and in any test run with
  ``+axi_interleave`` or ``+axi_early_w``. The other tests keep the memory's default of
  whole bursts and write data behind its address.
* ``top/regress`` does not compare flag bit 1 once it has flipped a RAM bit, because the
  reference model does not follow poisoned words of on-chip RAMs. It then also allows
  corrected reads in every later job, so it does not check that a job
  without a flip counts none. A host abort may end any job of its batch, and
  the jobs of a batch cut by a reset are not checked.
* ``top/regress`` never produces ``ST_WATCHDOG`` or ``ST_INTEGRITY``, and its error
  responses fall only on voxel and LUT reads.
* Four tests do not run under Verilator and are left out of ``make coverage``. The
  frontend unit testbench stops Verilator 5.052 with an internal error on the struct
  typedef inside its count-saturation task. ``unit/gradient`` seed 1 fails under
  Verilator ("job 7 ended before its abort") and ``unit/composite`` seed 2 fails with "the
  poisoned word was never read", while seeds 2 to 4 and seed 1 of those testbenches pass
  there. ``top/regress`` stops at once because Verilator's constraint solver cannot
  satisfy the memory policy's ``dist`` constraints ("AXI policy draw failed"). All four
  pass in the simulator, and the causes under Verilator have not been examined.
* Under Verilator, ``unit/vfetch`` runs its jobs of single-bit bitmap flips without the
  flips. Its runs there counted no corrected event for a backdoor flip of a line that a
  leaving or waiting brick reads (seeds 1, 2, 3, 4, 5 and 7), where the simulator counts
  one for each flip. The cause inside Verilator has not been examined, so the coverage
  run of this test does not reach the lookup's write-back. ``top/ecc`` and the
  ``top/bmp_*`` tests check it in the simulator.
* Two testbench lines were changed so that the whole testbench builds under Verilator:
  the regression test calls ``mvr_tb_env::is_rejection`` by its class, and the log-entry
  check of ``top/ready_stall`` compares the index with ``==`` instead of ``inside``. The
  cover point ``shr_aw_stall`` had lost its label, so no tool could report it, and it was
  labelled again.
* ``make coverage`` gives each run 1,200 s of wall time. On a machine with a load average
  near 50, ``top/errors`` reached that limit and failed. The limit is ``--timeout`` of
  ``dv/coverage.py``.
* ``mvr_skid`` is instantiated by no other RTL file, so only its own unit test covers it,
  and ``unit/skid`` is listed in ``make coverage`` for that reason.
* The coverage runs leave out most unit tests and every supervolume test, so
  ``mvr_tr_fit``, ``mvr_tr_search``, ``mvr_tr_setup``, ``mvr_ras``, ``mvr_illum``,
  ``mvr_cl_region`` and three front-end files are below 90% of lines or branches each
  (``build/coverage/report.txt``), although the totals meet the target.
* The same-cycle check of ``tb_top`` ignores changes in the time step of the reset
  release. The testbench releases ``rst_ni`` between edges, and every manager's
  ``b_ready`` rises in that time step, so it follows ``rst_ni`` without a register. The
  specification asks only that ``b_ready`` be high out of reset.
* ``top/timeout_stall`` requires the interrupt RSP_TIMEOUT + 1 or more cycles after the
  port's last handshake and equally late on both ports, but no fixed cycle. With a limit
  of 120 the shared port raises ``irq_o`` 124 cycles after its last handshake, and on
  voxel port 0 ``FATAL`` reads nonzero two cycles before ``irq_o`` rises. Read as
  written, the specification gives 121 or 122 cycles (``IRQ_FATAL`` set with ``FATAL``,
  ``irq_o`` one cycle after the status bit), so the timeout and the interrupt path may
  each take a cycle more than specified.
* A double-bit flip in a job's record queue entry is counted, and the record keeps the
  status that the rules give, from a copy of each entry's status in flops. The other
  fields come from the entry as it was read, which the specification allows, but a flip
  in the slot bits of the acceptance word can send the record to another slot, so the
  job's own slot keeps its old record. ``top/ecc_double`` leaves the cycle count of such a
  record unchecked and checks its other fields, and no test flips the slot bits.
* The scoreboard requires zero counts in the record of every rejected job. The
  specification counts the record queue's own ECC reads of the entry there, so a test
  that flips a rejected job's entry would fail that check. No top-level test does;
  ``unit/frontend`` checks the case.
* The front end keeps its ``render_stray_i`` input, which its logic no longer reads,
  because the testbench's stage monitor (``dv/tb/mvr_tb_stages.sv``) is bound to the front
  end and reads the stray beats there.
* At the top level, the rule that each image pixel is written once is checked only by
  ``unit/warp``. The scoreboard compares every image of an ``ST_OK`` job with the model,
  but most jobs of the older tests warp to images with few non-zero pixels, so
  ``top/image`` carries the image check's real content.
* A strip watchdog and an abort in the same cycle give ``ST_WATCHDOG`` in
  ``unit/frontend`` only. The strip's first cycle is not visible at the ports, so no
  top-level test places an abort in that cycle.
* The render drain watchdog leaves out a finished render's wait for the previous job's
  warp. That wait cannot pass 16 * ``WDOG_LIMIT`` unless the warp's own count passes it
  first, because the warp started no later than the wait, so no port-level test can show
  whether the drain watchdog counts it. ``unit/frontend`` checks the held render output
  that the drain watchdog leaves out, and ``top/wdog_wait`` (seed 2) runs the case with
  the stage limit an eighth above the warp and requires only that no watchdog expires and
  every job ends as the model predicts.
* The strip watchdog times a job's last strip up to the render stage's done, that is
  through the drain after the strip's last sample, while the specification ends the
  count at the last sample. A last strip can therefore be aborted earlier than the rule
  allows, by up to the length of that drain. This was found by reading the code, and no
  test examines it.
* The reference model treats a base-plane buffer outside the window, and a LUT image
  outside it for a job that does not load its set, as a possible ``ST_REJ_RANGE`` rather
  than a certain one, and it allows ``ST_REJ_FORMAT`` beside ``ST_REJ_RESERVED`` for a
  mode, crop or cut of 3. A design that skipped one of these checks would still pass.
* The reference model does not follow poisoned partial results or words of on-chip RAMs
  that took a double-bit flip, so the scoreboard leaves record flag bit 1 unchecked in
  the jobs of ``top/lut_double``, ``top/last_beat_ecc`` and ``top/ecc_double`` that meet
  such words, and in the partial-load and partial-store error cases of
  ``top/super_errors``. That test requires bit 1 where a partial-result read fails. In
  its case where a partial-result write fails (policy off), the record also has bit 1
  set, although no data was read with an error response. Whether the compositor marks
  the rays of a failed store as poisoned on purpose has not been examined.

