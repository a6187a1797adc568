Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it,
working concrete cases through it step by step (DR-1 to DR-18). A second review of the
plan added six cases (R2-1 to R2-6). A third review, of a change to the bitmap reads and
the opacity query, added nine cases (R3-1 to R3-9) against a draft that read every bitmap
bit once per strip. That reading was not built, so several of its fixes remove the draft's
text. Every finding below is a case that failed on the plan
as it stood, and every fix is in the architecture and in the interface specification. A
test or run that covers a finding must fail on the unfixed design.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 26 26

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - DR-1
     - A job that aborts (or is rejected) while the previous job is still warping held the render stage until that warp wrote its record, tens of thousands of cycles past the recovery bound.
     - Serious
     - Records are written by an in-order record queue separate from the stages. Rejected jobs leave their stage at once, aborted jobs once their outstanding reads have returned, and both then wait only in the queue.
     - ``unit/frontend``: a rejected job between two good jobs, checking record order and that no LUT read issues for it, aborts of a LUT load by the policy, and a host abort of the rendering job while the previous job warps and later jobs wait in the load and check stages. ``top/abort_warp``: a host abort of the rendering job while the previous job warps, recovery 87 cycles with a job waiting and 90 with none, next job bit-exact.
   * - DR-2
     - The second of two jobs naming the same LUT set after reset swapped blindly to a bank that was never written, and a set with a double-bit error, a failed DMA or an in-place edit stayed marked as loaded.
     - Serious
     - Each bank has a tag and a valid bit, with fixed use, swap and load rules, a reload flag, and invalidation on uncorrectable errors, DMA errors and aborts during a load.
     - ``unit/frontend``: set sequences A, A, B, A, B with and without reload, and an uncorrectable error dropping a set, with the lanes' LUT contents checked at each render start. ``top/lut_double``: a double-bit flip in one LUT copy invalidates the set, and the next job naming it loads it again.
   * - DR-3
     - A 256-cubed job whose base plane outgrows its buffer at a sheared view was found only after its LUT DMA had begun, and parallel first matrix rows gave a shear of 0/0.
     - Serious
     - The view setup runs in the check stage. A zero view direction, a base plane or image that does not fit, and a range outside the window are rejected before any fetch other than the descriptor.
     - ``unit/frontend``: 26 reject cases in precedence order with no LUT read for a rejected job. ``unit/traverse``: zero view direction, entries out of range, a base plane one pixel too wide and one that just fits.
   * - DR-4
     - A voxel port that stops answering with 16 bursts outstanding left the watchdog abort waiting forever for its drain, and a hung CRC or descriptor read had no watchdog at all.
     - Serious
     - Every manager has a response timeout and every stage a watchdog. Expiry sets a sticky fatal status and raises the interrupt, and only a reset clears it. The recovery bound excludes this case.
     - ``unit/axi_shared`` and ``unit/vfetch``: a memory that stops answering raises the timeout. ``unit/ras``: timeouts and stage watchdogs give the sticky fatal source. Top level, fatal status and a clean job after reset on each manager: planned.
   * - DR-5
     - In a 32x32x96 supervolume at MAX_DIM = 32 with an empty middle tile, partial-result reads overtook pending base-plane writes and the initial clear, so the image depended on memory timing.
     - Serious
     - Partial reads wait until every earlier base-plane write of the job has its response, the clear completes before any read, and an all-skipped subvolume strip neither reads nor writes.
     - ``unit/composite``: write responses delayed up to 80 cycles with written data visible only at its response; a copy that ignores the ordering rule fails with wrong pixels. ``top/super_bdelay`` seed 2: tiled jobs under random write-response delays of up to 200 cycles, bit-exact against the untiled model, with no partial-result read accepted while a base-plane write awaits its response. ``top/super_empty``: an entirely empty subvolume at a seam with skipping on is bit-exact, and no ray of the empty tile is loaded. ``unit/composite``: strips announced without a fetched brick, some and all of a job's, add no partial read beat and no base-plane write beat beyond the clear. ``unit/slicebuf``: a partial strip whose first layer is skipped sends its descriptor with its first fetched brick and carries no owned centre before it, and one with every brick skipped is announced with ``live`` clear. ``unit/gradient``: the gradients after such a skipped first layer are exact. ``top/super_empty_strict`` and ``top/super_rand`` seeds 1 to 6: strips whose tile and apron bricks are all empty read and write nothing, and every strip that owns a sample in an occupied brick reads exactly its rows and beats.
   * - DR-6
     - A crop slab that excludes everything still gave the full MIP image, because crop and cut only cleared alpha.
     - Serious
     - A sample removed by crop or cut is not taken, in every mode.
     - ``top/crop_all``: crop excluding everything in composite, MIP and MinIP, six jobs, bit-exact against the reference model. ``unit/classify``: samples on the crop and cut boundaries.
   * - DR-7
     - At 128-cubed with sx = 0.05 and sy = 0.58 the last strip has one group per beam, so a ray returns after 4 cycles against a compositor latency of 9 or more and throughput misses the target.
     - Serious
     - The compositor forwards its accumulators, so a ray may return after 4 cycles without a stall.
     - ``unit/composite``: a ray returning after exactly four cycles is forwarded. ``top/throughput``: three 128-cubed jobs, one with a single group per beam in its last strip, bit-exact at 89.25%.
   * - DR-8
     - Single-port accumulator arrays had to take a read and a write per sample plus the drain and partial loads, and the reorder and slice buffers also read and write every cycle.
     - Serious
     - Accumulators are banked by row parity with one word per row and lane, an odd read-to-write latency and a write buffer. The reorder buffers and the slice buffer use dual-port macros or two banks.
     - RAM wrapper assertions of one access per port and cycle, on in every test. The compositor asserts one access per bank and cycle, opposite row parity for pass starts in adjacent cycles, and at most three buffered row writes. ``unit/composite``: one-group passes, and two-group passes that lose their first group, bit-exact. ``unit/slicebuf``: the parity rule on the slots that reach the compositor at NPIPE 4, 8 and 16. Throughput run at NPIPE 4 and 16: planned.
   * - DR-9
     - With one fresh flag per accumulator row, a group first touched ten planes after its neighbour (sx = 0.6) read a stale or unwritten word, and untouched groups drained old data.
     - Serious
     - Each row has a fresh bit per group, and a fresh group reads and drains as zero.
     - ``unit/composite``: a reset in the middle of a job, so later jobs start on stale accumulator contents, bit-exact. ``top/reset_random``: the first job after reset, with every RAM word written with random data through the backdoor, bit-exact.
   * - DR-10
     - At 512-cubed with sy = -0.3 the fetch, running ahead into the next strip, read opaque flags still set by the current strip and skipped blocks whose rays were not opaque.
     - Serious
     - Opaque flags carry the strip number, and a flag of another strip reads as not opaque.
     - ``top/term_skip``: term_skip on against term_skip off with a dense phantom at sy = -0.61, bit-exact, with 190 brick reads against 192 for the opaque job. ``top/term_stop``: jobs along an axis whose strips stop early, 125 brick reads against 480, bit-exact. ``unit/vfetch``: an opacity job against an independent model of the rule.
   * - DR-11
     - For a 40x24x17 volume at sx = 0.6 (X0 = -10.25) the warp translation left out the base-plane origin and the front-slice term, shifting the image by about 10 pixels in both models alike.
     - Serious
     - The image position of a base-plane pixel is specified with both terms, and the setup engine computes them.
     - ``unit/traverse``: the 40x24x17 case (X0 = -10.25 at SS 2) at front and back views, and base-plane corners mapped forward by the matrix and back by the inverse warp within 0.05 pixel. ``top/bright_voxel``: a bright single voxel lands within 0.1 pixel of its position by the matrix, at front and back views.
   * - DR-12
     - Rows drained as the last layer passed them, before the end-of-strip flush had finished their last one or two planes.
     - Minor
     - Rows drain after the flush, and the flush is budgeted per SS.
     - ``top/strip_ends``: bit-exact renders at SS 1, 2 and 4 with strips ending inside the volume.
   * - DR-13
     - The lit colour can exceed 1.0 when ke + kd + ks is above 1 and would wrap in 12.4.
     - Minor
     - Each lit channel saturates at 4095 in both models.
     - ``unit/illum``: lighting against the model, with saturation of every channel.
   * - DR-14
     - MAX_DIM + 4 rows exceed a 512-deep macro, and 64-bit words with SECDED need two 64-bit macros.
     - Minor
     - The RAM wrapper's mapping is sized for these arrays, and the extra macros are counted in the synthesis report.
     - ``make synth-top``: the full design's macro count in its summary (see the known issues).
   * - DR-15
     - Adjacent strips share 2 or 3 bricks per row at brick granularity, not the 3 voxel columns the plan stated.
     - Minor
     - The specification gives the rule per plane (3 columns) and per brick (a brick reaching both windows).
     - ``unit/traverse``: brick fetches counted per strip, no brick twice in a strip, and a refetched brick meets both strips' windows. ``unit/vfetch``: fetch counts per strip. Every top-level test: the testbench counts brick reads per strip at the memory and fails on a brick read twice within a strip or by a strip whose window does not reach it.
   * - DR-16
     - The throughput conditions as first written narrowed the target.
     - Minor
     - The figure counts every sample position of three back-to-back jobs from the first descriptor read.
     - ``top/throughput``, as the interface specification defines the run: 89.25%.
   * - DR-17
     - A corrected LUT word needs a second bubble for its write-back.
     - Minor
     - Counted in the throughput budget.
     - ``top/throughput`` runs with ``SCRUB_IVAL`` at its reset value, so its figure (89.25%, with 830 scrub bubbles) includes the scrubbing.
   * - DR-18
     - Beams walked against the drift inside a block shorten a ray's return gap below four cycles.
     - Minor
     - Beams inside a block follow the drift direction too.
     - ``unit/slicebuf`` and ``unit/gradient``: every ray's passes in plane order and at least four slots apart, at NPIPE/W 8/32, 4/16 and 16/64, both drift directions.
   * - R2-1
     - When the slices run against the object axis, the shear and the along-ray gradient came out with the wrong sign.
     - Serious
     - The shear divides by the magnitude of the view direction's slice component, and the along-ray gradient is negated for a negative direction.
     - ``unit/traverse``: every major axis in both directions against the setup model. ``dv/model/mvr_shear_check.py``: the reference renderer's samples match a plain object-space ray caster for views against the object axis. ``unit/gradient``: gradients with ``dir_neg`` against the rule model.
   * - R2-2
     - Opaque flags left by one job made the next job skip visible blocks where its strips reused the same accumulator rows.
     - Serious
     - Flags carry a 16-bit strip sequence number that continues across jobs and subvolumes, and each flag is cleared when its row drains or the job aborts.
     - ``top/term_skip``: two back-to-back term_skip jobs, the first opaque and the second sparse over the same rows, bit-exact against term_skip off. It passes.
   * - R2-3
     - A failed LUT reload left the old table valid under the same ID, and a successful one left two copies with the same tag.
     - Serious
     - A reload request invalidates every bank with that tag for later jobs before the load starts, whatever the load's outcome. A job already rendering from the old copy finishes with it.
     - ``unit/frontend``: a failed reload with the abort policy off and on, then a job naming the set loads the new table.
   * - R2-4
     - A thin volume (8x1x64 along z) returned a ray to the compositor sooner than four cycles after its previous sample.
     - Serious
     - The issue stage spaces consecutive plane passes of a ray at least four cycles apart, inserting bubbles when a block's plane pass is shorter.
     - ``unit/slicebuf`` and ``unit/gradient``: the 8x1x64 case along z with the four-slot spacing checked at the issue stage and at the gradient output. ``unit/slicebuf`` also checks the parity spacing of passes as they reach the compositor, where a group behind one that carries no sample starts a pass.
   * - R2-5
     - The frame CRC, computed from the base plane read back, certified a base plane that had been corrupted in DRAM after it was written.
     - Serious
     - The compositor keeps a write signature over every base-plane write beat less every partial read beat, the CRC stage sums the same over its read-back, and a mismatch gives ST_INTEGRITY.
     - ``unit/warp``: a write signature that does not match the read-back gives ST_INTEGRITY. ``top/integrity`` seeds 1 and 2: a byte flipped in a pixel, in an odd row's padding and in the pitch gap after the last base-plane write response and before the CRC read-back. ``top/super_integrity``: a bit flipped in a stored partial result after its write response and before its reload gives ST_INTEGRITY, and the next job is bit-exact. ``unit/composite``: a stored byte changed before its reload makes the signature differ from the read-back.
   * - R2-6
     - Reading the nearest reflectance entry could not meet the 16-LSB accuracy limit, because a sign change of a small gradient component jumps across a bin boundary.
     - Serious
     - The reflectance table holds 17x17 grid points per face and is read with bilinear weights.
     - ``unit/illum``: bilinear reflectance against the model. ``dv/model/mvr_accuracy.py`` on the reference model: every phantom meets the limits with either GM table, the sphere with flat-region lighting since the gradients take Q16.8 fine samples. ``top/accuracy`` on the design's base planes gives the same figures.
   * - R3-1
     - A draft rule read every bitmap bit once per strip yet let a line be read again for other bits, so bits came back twice, and keeping it for views along object x or y needed up to 1,280 held lines.
     - Serious
     - The rule was dropped. The fetch reads, for every block, one beat for each run of bricks of a row that falls in the beat, and a beat can be read again for later blocks.
     - ``unit/vfetch``: the bitmap reads of every skip job go to port 0 as one-beat bursts and the brick stream matches the bitmap. Reading each bit once per strip is listed in the known issues as not built.
   * - R3-2
     - A line read that errs after an earlier good read of the same line poisoned bricks that earlier blocks had already skipped or fetched clean, at a point of the walk the draft left free, so the base plane was not defined.
     - Serious
     - No bit is kept past the block that read it, the erroring beat counts as occupied and poisoned for that block only, and a test relies only on ``uncorrected`` being nonzero after a bitmap error.
     - ``top/skip_errors`` and the bitmap error job of ``unit/vfetch``: erroring beats make their bricks occupied and poisoned with the image bit-exact.
   * - R3-3
     - Bits held across strips kept a line that erred in one strip as occupied but no longer poisoned in the next.
     - Serious
     - Nothing is held past a block, so every strip reads its own beats.
     - ``unit/vfetch``: skip and bitmap error jobs over several strips.
   * - R3-4
     - The draft counted an erroring line once per read, against the error rules, which count an error response and a missing RLAST of the same beat separately.
     - Serious
     - The sentence was removed, and the error rules count every read.
     - ``unit/vfetch``: the bitmap length job counts both events of a beat that has both.
   * - R3-5
     - The draft dropped a line read whose address was presented but not yet accepted, which lowers ARVALID without a handshake.
     - Serious
     - The sentence was removed. The fetch keeps a presented address valid until it is accepted and drops only a line read that waits behind the brick reads' grant and was never presented.
     - ``formal/vfetch_abort`` (fetch and bmp): port 0's address stays stable until accepted and no new address is presented during an abort. ``unit/vfetch``: the abort jobs count the addresses dropped before they were presented.
   * - R3-6
     - Line reads only one row and layer ahead of the bricks made every fetched block wait a line round trip.
     - Minor
     - Line reads are not run ahead. The fetch looks up a run of bits per cycle and sends the slice buffer only the empty neighbouring bricks of used columns.
     - ``top/throughput_skip``: the three 128-cubed jobs with skipping on and off in one run.
   * - R3-7
     - The draft's held bits formed an on-chip array of up to several thousand bits with no SECDED, log array or error effect stated.
     - Minor
     - No bit array is held. A block's footprint bits are reset flops cleared at the block's last brick. The bitmap lookup's four 128-bit lines are plain flops, which is listed in the known issues.
     - None. The weakness is listed in the known issues.
   * - R3-8
     - The draft did not say that the compositor answers every question across an abort, so the next job's first answers could be taken as stale ones and paired with the wrong beams.
     - Minor
     - The specification states that every question is answered in order across an abort and that the fetch asks nothing until every due answer has been taken.
     - ``formal/vfetch_abort`` (fetch): the answers due are counted across the abort and the fetch is idle within the bound. ``top/skip_abort``: aborts of jobs with ``term_skip`` with the next jobs bit-exact.
   * - R3-9
     - The draft said that bricks of the next strip are read in full until the compositor reaches that strip, which is wrong with ``skip_en``.
     - Minor
     - The sentence was removed.
     - None, a wording fix.
