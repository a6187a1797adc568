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
   * - Footprint rule for skipping and poisoning
     - A sample is marked skipped or poisoned from the 2x2x2 cells of the sample and of
       the six neighbours its gradient uses, not from the full 4x4x4 footprint that the
       specification gives. Near the edge or corner of an empty or poisoned brick a
       sample can be taken where the specification skips or poisons it. No top-level
       test renders with ``skip_en`` yet.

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
     - Single-bit flips are read in 939 of the 988 macros and flop arrays behind the RAM
       wrapper, and every job keeps its image, CRC and status, with counts, log entries
       and interrupts as specified. The other 49 are never read by the test's jobs:
       words 256 to 703 of the slice buffer (40 macros), the staging flops of issue slot
       10 (5), and the compositor's opacity sequence RAM (4), which nothing reads while
       the voxel fetch does not query the opaque flags.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Target
     - Figure
     - State
   * - Throughput, 85% of 8 samples per cycle
     - 89.31%
     - Met. Measured by ``make test`` (``top/throughput``): 6,291,456 samples of three
       128-cubed 12-bit jobs at oblique views, one with a narrow last strip, in 880,540
       cycles against the 40-cycle, full-ready memory.
   * - Lanes never starved in steady state (W = 32, NPIPE = 8)
     - 0.17% starved
     - Not met. The issue-stage monitor of ``top/throughput`` counts 1,444 of 856,616
       steady-state cycles without a group to issue: 945 waiting for a plane descriptor
       and 499 for staged voxels at strip starts. The first come mostly from nearly empty
       layers of the edge strips, whose window just touches the volume, so every brick row
       is sent while almost no plane has groups. The plane generator, the plane stage and
       the fill each spend about eight cycles on such a block, which the issue stage
       retires in one or two.
   * - Recovery, 1,500 cycles
     - 25 to 63 cycles
     - Met. Measured by ``top/errors`` (59 cycles with a job waiting, 62 to 63 with none)
       and ``top/last_beat_error`` (25 cycles for an error on a job's last voxel beat
       during the next descriptor read). The next job is bit-exact in both.
   * - ECC, identical image after every single-bit flip, double-bit flips flagged
     - 939 of 988 arrays
     - ``top/ecc`` (see above). ``top/ecc_double`` flags a double-bit flip in every array
       kind with the specified status, count, log entry and interrupts under both abort
       policies, and passes.
   * - Accuracy against the float renderer
     - 10 of 12 cases
     - Measured by ``make test`` (``top/accuracy``) on the design's base planes: sphere
       30x27x22 u12, ramp 26x21x18 u16 and noise 20x18x15 u8, each at SS 1 and 4 with
       both GM tables. Ramp and noise reach 100% within 4 LSB with at most 2.94 LSB. The
       modulated sphere reaches at least 99.875% with at most 12.27 LSB. The flat-lit
       sphere misses (see above).
   * - Coverage, 90% of lines and branches
     - Not met cleanly
     - ``make coverage`` scores every RTL file from the unit tests and seven top-level
       tests under Verilator, whose line coverage also records each if and case branch.
       Its last run reached 99.0% of lines and 97.4% of branches over 67 passing runs, but
       it failed: the gradient unit test aborted under Verilator on a ``wait`` inside
       ``fork``/``join_any`` (changed since, not rerun), and the slice-buffer unit test
       was stopped after 13.5 minutes on its first seed, so ``mvr_slicebuf.sv`` was scored
       from the top-level runs only. Three ``else`` branches of ``mvr_sb_select.sv`` were
       not taken. The run takes about 30 minutes and is not part of CI.
   * - Formal proofs
     - Pass, one bounded
     - ``make formal`` proves the FIFO, the arbiter, the record queue, the shared manager
       and the reorder buffer unbounded. The reorder buffer is proven at 4 entries, with a
       bounded check to depth 10 at the built size. It also proves that an abort at the
       voxel fetch is reported done within 65 cycles for a memory that returns each burst
       within 12 cycles, and within 177 cycles for one that takes 168. The bitmap lookup's
       share of that bound is proven unbounded too, for bricks that arrive in whole
       blocks as the address generator sends them. The run takes about 6 minutes and
       is not part of CI.

Synthesis and area
------------------

Figures from ``make synth`` at the slow corner, 96 MHz, by the synthesis tool's layout
estimate:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Unit
     - Issue
   * - ``mvr_illum``
     - Misses the clock by 0.54 ns. Every failing endpoint is in the RAM wrapper: the
       SECDED decode behind each 512-word reflectance macro (6.45 ns to read data) ends at
       the wrapper's poison, error and data registers. The lighting datapath meets with
       0.83 ns to spare. Two attempts were made (1.69 ns missed before them).
   * - ``mvr_slicebuf``
     - Misses the clock by 0.19 ns, from a slice-buffer macro's read data through the
       SECDED decode to the wrapper's poison register (see the read budget below). Its
       previous run met by 0.001 ns on the same kind of path.
   * - ``mvr_classify``, ``mvr_composite``
     - Meet the clock by 0.24 ns and 0.03 ns, on the RAM wrapper's read and decode path.
   * - RAM wrapper read budget
     - The wrapper picks its macros against a read path of 10.4 ns (macro access plus
       estimated decode). After clock uncertainty (0.30 ns) and flop setup about 9.9 ns is
       left, so some 512-word mappings are accepted that then miss, as in ``mvr_illum`` and
       ``mvr_slicebuf``. A run of ``make synth`` with a 9.9 ns budget gave
       ``mvr_slicebuf`` +0.04 ns and ``mvr_illum`` -0.14 ns, but ``mvr_classify`` grew
       from 20.7 mm² to 27.9 mm² at +0.16 ns, because the decode estimate is pessimistic
       for its 48-bit colour-LUT words, so the budget was left at 10.4 ns. Closing
       ``mvr_illum`` needs a calibrated decode estimate or a registered macro output,
       which costs a read cycle.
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
* When several error events arrive in one cycle, only the first is logged. All are
  counted.
* The warp fills a tile and then resamples it without overlap, and a job whose image
  overlaps its own base plane is not rejected.
* Trigger-only slots of the gradient scheme add about 2% to 3% of issue cycles at
  128-cubed.
* Units that merge several RAMs into one event output count one corrected read per cycle,
  so ``corrected`` can be lower than the number of corrected reads (``top/ecc`` job 0101
  counts 10,140 against 22,595 corrected reads at the wrappers).
* After an uncorrectable gradient-store word, a sample at the volume edge can be marked
  poisoned although the neighbour taken from that word lies outside the volume.
* The bitmap lookup of the voxel fetch relies on bricks arriving in whole blocks, each
  block starting on a brick marked first, as the address generator sends them. A brick
  not marked first after a finished block would let a new line read overwrite a line slot
  whose read is still pending. The formal proof assumes this input rule, and a
  simulation assertion in the lookup checks it, but the hardware does not guard
  against it.
