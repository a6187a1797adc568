Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it,
working concrete cases through it step by step (DR-1 to DR-18). A second review of the
plan added six cases (R2-1 to R2-6). A third review, of a change to the bitmap reads and
the opacity query, added nine cases (R3-1 to R3-9) against a draft that read every bitmap
bit once per strip. That reading was not built, so several of its fixes remove the draft's
text. A fourth review added eighteen cases (R4-1 to R4-18) against the specification
drafts of two changes. The first keeps bitmap lines in a 32-line buffer,
looks up a brick's nine footprint bits with the brick, and asks the opacity questions
without waiting for the slice buffer (R4-1 to R4-10). The second counts rays that get no
further sample as finished in the early strip stop, also in partial strips, and
specifies group dropping without building it (R4-11 to R4-18). A fifth review added
nine cases (R5-1 to R5-9) against the drafts of three changes made side by side: the
fetch's repeated opacity rounds with a hold of the walk, the early strip stop judged
against the subvolume's own bounds, and group dropping as built. Their tests were run on
each change alone and then on the three joined, in the CI run of the merged design. Of
them only ``top/drop_rows`` was seen to fail on the design before the changes, and it
failed on the joined design too. It passes since the walk's hold was given its yield. Every finding below is a
case that failed on the plan or draft as it stood. A sixth review (R6-1 to R6-7) worked cases
through two changes from the specification alone: the bitmap line buffer writing a
corrected word back into its line, and the walk's hold of jobs with ``term_skip``
yielding while the issue stage leaves out groups, or measuring its lead in groups still
to issue. Its rows that name no fault are cases that need a test of their own, and its
tests were run on the design before either change. On the design with both changes,
``top/ecc`` and the six tests of the review pass in the CI run. A seventh review (R7-1
to R7-4) worked cases through the plan that marks a taken sample poisoned from the bricks
of the next brick row and the next layer, which its own staging lacks, from the
specification and the architecture alone. Its fixes are in the design, and the unit benches
caught R7-1 on copies of the design without its fix. An eighth review (R8-1 to R8-8)
worked cases through the plan that carries every block report on a slot of its own
release cycle and keeps the compositor's need map in SECDED words, and through the
specification's rules for the stage watchdogs and the descriptor read, from the
requirements, the specification and the plan alone. Every other fix is in the architecture and
in the interface specification, except in rows marked open, which give the reason. A
test or run that covers a finding must fail on the unfixed design. For the R4 rows the
tests are those the designers named. The review read them and ran some of them on the
designers' branches, but ran none of them on the unfixed design.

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
   * - R4-1
     - At a strip or job change the draft both emptied the line buffer and kept every line that a waiting brick of the old strip still needed. A first brick of the next job, whose bitmap lies elsewhere, could then hit a line with the same line number read for the previous job.
     - Serious
     - At the first brick of a new strip every tag is forgotten, so later lookups hit only lines read for that strip, and lines still needed by older waiting bricks keep their data until those bricks leave. The first block after an abort also counts as a new strip.
     - ``unit/vfetch``: every job runs back to back with its own bitmap and strip sequence numbers, and each brick's nine bits are checked against its own job's bitmap. No job pair that shares line numbers under a slow memory was built.
   * - R4-2
     - Replacement passed over lines that waiting bricks still needed, which depends on when line data returns, so the line reads and the ``uncorrected`` count of an erroring line changed with memory timing, against the rule that response timing changes only the cycle count.
     - Serious
     - A missing line replaces the line allocated longest ago, passing over only the lines of the brick being looked up, and the lookup waits while that line is needed or pending. Every lookup that hits an erroring line takes the error.
     - ``unit/vfetch`` seeds 1, 7 and 42: a 96x64x32 job along X under the random memory and under a fixed 40-cycle memory gives 56 line reads and 36 bitmap error events both ways. Passed in the review's run.
   * - R4-3
     - The table of lines kept from block to block held for major axis Z only. Along Y with BX = 128 a block needs up to 33 lines, along X up to 33 with 44 live across two blocks, so with 32 lines replaced in allocation order every lookup misses.
     - Serious
     - The table gives, per major axis and for W = 32 and 64, when lines are kept from block to block and when each line is read once per strip, and states that along X or Y with BX >= 128 every lookup misses. The buffer was not enlarged.
     - Open. No throughput figure with skipping was measured for views along X or Y at BX >= 128. The specification states the misses, and the known issues list the re-reads.
   * - R4-4
     - The 32 lines of 128 bits, their tags and the 32-brick wait queue are flops without SECDED, against the requirement of SECDED on every on-chip memory, and the nine-line lookup in one cycle has not been synthesized.
     - Serious
     - Open. The buffer stays in flops. The specification says so, and the known issues list the flops without SECDED and the missing synthesis, though not as a deviation from the requirement.
     - None.
   * - R4-5
     - Neighbour rows and layers outside the volume were no longer excluded, so a bit index for a row -1 named a bit of another row and one for layer -1 lay before the bitmap base, outside the checked region.
     - Minor
     - A neighbour outside the volume is not looked up and counts as occupied, so no line outside the bitmap region is read. The RTL already masked them.
     - Open. No check of port 0 single-beat reads against the bitmap region was added.
   * - R4-6
     - The draft did not say that a lookup waits when no line can be replaced, how many line reads may be outstanding, or how a line read's ID is kept from the one the reorder buffer takes next, and the proved drain bounds assumed four line reads and four held blocks.
     - Minor
     - Up to 16 line reads are outstanding on IDs that the reorder buffer neither holds nor takes next, and the lookup waits for the line to replace. An abort drops the waiting bricks and forgets every line once its reads have drained.
     - ``formal/vfetch_abort``: the harnesses were adapted to 32 lines and eight held blocks with the old bounds. Whether the proofs close is reported on the fetch branch and was not checked by the review.
   * - R4-7
     - Asking up to eight blocks ahead makes the opacity decisions older, and a lead of two or three blocks already left the opaque job of ``top/term_skip`` reading as many bricks as without ``term_skip``, so no test might show a brick skipped for opacity. The draft also did not say whether a brick skipped for opacity is looked up, or what happens to waiting bricks at a stop.
     - Minor
     - The walk never waits for answers. Each brick is decided as it is sent to the reorder buffers, and one sent before its block's answers are all in is not skipped for opacity. A brick skipped for opacity is looked up all the same. After a stop, reads already issued arrive and bricks still waiting in the lookup are delivered as skipped, with their line reads completed.
     - ``unit/vfetch``: every opacity job must skip at least one brick for opacity, and a dense job must be no slower with ``term_skip``. The designer's run of ``top/term_stop`` read 257 and 274 bricks with ``term_skip`` against 480 without. The brick counts of ``top/term_skip`` were not seen by the review.
   * - R4-8
     - A walked block stays held until its answers have been taken, so in thin strips with two or three bricks and up to 13 beams per block all eight places fill with walked blocks still asking, and the query delays the walk after all.
     - Minor
     - A block's place is freed once its last brick has been sent to the reorder buffers, each brick is decided as it is sent, and a block is asked about only while at most one older block still sends bricks. No further question is asked about a block whose bricks have all been sent, and its place is freed once the answers already asked have been taken.
     - ``unit/vfetch`` seeds 1, 7 and 42 pass on the designer's run. No thin-strip job, such as the 8x1x64 case, was timed with ``term_skip`` on and off.
   * - R4-9
     - The revised table's bounds along Y are averages. At 128-cubed with W = 64 every column of a block straddles a line boundary in half the layers, so a block needs 38 lines and every lookup misses there, against the stated BX <= 42. At W = 32 the same happens for BX = 63 and 64 (33 lines).
     - Minor
     - The table gives BX <= 62 at W = 32, and states that at W = 64 the lines can exceed 32 at any BX where a column's three layers straddle a line, as in whole layers of power-of-two volumes.
     - Open. No job at 128-cubed along Y with W = 64 reports its line reads.
   * - R4-10
     - Both drafts rewrite the early-stop paragraph. The fetch draft adds the reads issued before a stop and the waiting bricks and keeps the sentence that partial strips do not stop, which the stop draft removes.
     - Minor
     - Open until the merge. Both designers agree that the stop section must carry the fetch draft's sentences and drop the old one on partial strips.
     - None, a wording fix at the merge.
   * - R4-11
     - Group dropping was not specified, so a dropped group next to an issued one in u, v and m could not be worked.
     - Minor
     - A group is left out only when every centre it carries, and every centre reading one of its samples, cannot change its ray. As built, that is when all its rays are opaque on its own beam and the two beside it in the issue stage's copy of the flags. No group is left out in MIP and MinIP or in a subvolume strip.
     - ``top/drop_rows`` (fewer cycles, same CRC, no stop), ``top/drop_edges`` (opaque and open rays side by side in u, v and m, bit-exact) and ``top/drop_modes`` (MIP, MinIP and SS 4). ``top/drop_rows`` failed on the design before group dropping was built.
   * - R4-12
     - A bubble can split the groups of a row and plane into two passes. The first write judged every ray of the row on the next plane, so it could settle rays whose sample on this plane was still to come, and the stop was safe only by the pipeline's latency.
     - Minor
     - Only the rays of the groups that the pass carries are judged on the next plane. The row's other rays are judged on the pass's own plane and never by the last-plane rule.
     - ``unit/composite`` seeds 1 to 3: random group ranges per pass, beams without samples left out, and every group sent after a reported stop must leave its rays unchanged in the model. Passed in the review's run.
   * - R4-13
     - Settled marks kept per ring row could be set late by the one-row-a-cycle sweep for a row that had drained and been taken by a later strip, or be left by an aborted job, and so stop a strip with rays still to sample.
     - Serious
     - Marks are kept by row within the strip being counted, cleared at the next strip's first write and on an abort, and a strip whose count is unfinished by then does not stop.
     - ``unit/composite``: back-to-back jobs over the same ring rows with aborts and resets between them, checked against the model after every reported stop. The two-job top-level test suggested was not written.
   * - R4-14
     - The plane floor m - 6 * SS is safe only if no later group comes back more than 5 * SS planes, which was stated but not checked. The current traversal gives 5, 10 and 20 planes per block at SS 1, 2 and 4.
     - Minor
     - An assertion in the compositor checks every row write against the strip's highest floor so far, in every simulation.
     - ``top/super_45_ss4`` and ``top/super_rand``: tiled strips at SS 4 and at random SS with the assertion on. ``top/super_rand`` seed 1 passed in the review's run.
   * - R4-15
     - The draft said that a stop changes nothing in the record but its cycle count, but a stop removes reads and with them their errors and ECC events.
     - Minor
     - The specification states that counts, flag bit 1 and status can differ from the job without ``term_skip``, as with opacity skipping.
     - None, a wording fix.
   * - R4-16
     - A subvolume strip of a z tile other than the back one never meets the last-plane rule, and a ray leaving its x or y tile is not finished, so such strips stop only when all their rows turn opaque.
     - Minor
     - Rules 3 to 5, the floor's settling and the strip-wide test now use the bounds of the strip's own subvolume, which the strip descriptor carries, with exact rounding at inner tile edges. Rays on a subvolume's leading side are still finished only by opacity (R5-2). A stopped strip still loads and stores all its rows.
     - ``top/super_stop``: tiled dense jobs at two views with ``term_skip`` against the same jobs without it, bit-exact. It requires a stop in each view, and it failed on view 0 until the subvolume bounds were built. On the merged design view 0 stopped 2 strips in 42,644 cycles against 42,670 without ``term_skip``, and view 1 stopped 1 strip in 45,891 cycles against 46,219 (``make test``, seed 1, record cycle counts).
   * - R4-17
     - The draft did not say whether an aborted strip counts in ``STOP_COUNT``, and a test requiring a nonzero count can fail by timing alone.
     - Minor
     - An aborted strip is not counted, the register is cleared only by reset, and a test may require a nonzero count only where strips stop well before their last layer.
     - ``unit/regs`` (the register is mapped and read-only), seed 1 passed in the review's run, and ``top/super_stop`` (see R4-16).
   * - R4-18
     - The group dropping rule lets a finished ray's centres read neighbours that were never computed, but those reads go to SECDED stores. After reset, or with old contents, such a word can report an ECC event that is counted, sets ``ST_ERROR`` or aborts the job with ``abort_ecc``.
     - Serious
     - No computed centre reads the word of a group left out. As built, once a group of a strip has been left out, an issued group whose centre rays are all opaque in the copy carries no centre and reads no neighbour word, because every centre that reads a word left out lies on such rays.
     - ``top/drop_edges``, which writes one flipped bit into every gradient-store word after reset so that a read of a word the job never wrote raises an ECC event, and requires zero ECC counts. The bound check of ``dv/tb/bind/mvr_sb_issue_check.sv`` fails any run in which a computed centre reads a word left out. The unfixed rule was not run.
   * - R5-1
     - The stop draft said that the flags answering the questions hold rule 1 alone, while opacity skipping sets a flag also for a ray at u >= BW and the group dropping draft builds its copy from rule 1 and u >= BW. With rule 1 alone a group or brick that holds a ray past BW is never left out.
     - Minor
     - The flags hold rules 1 and 2, and rules 3 to 5 of the early strip stop never change them.
     - ``top/drop_rows``: the last strip of a 72-ray base plane holds rays past BW, with the same CRC both ways. ``unit/composite`` checks the flag answers against its model.
   * - R5-2
     - With the stop judged against the subvolume's trailing bounds, rays on the leading side that are never owned (u < u_lo in the first strip of an inner x tile with sx >= 0) are never finished unless opaque, so their rows never settle and that strip never stops.
     - Minor
     - Open. A leading-edge rule needs Fx at the subvolume's last owned plane per strip. The known issues list it as a weakness.
     - ``top/super_stop`` and ``top/drop_super`` (tiled jobs with ``term_skip``, bit-exact). No test requires a stop in such a strip.
   * - R5-3
     - The stop draft said that a finished ray's later samples belong to a subvolume that loads its partial accumulators, without saying what happens when that subvolume strip is not live.
     - Minor
     - The specification states that a strip that is not live takes no sample and stores nothing, so the stored partials stay as the finishing strip wrote them.
     - None, a wording fix.
   * - R5-4
     - The fetch and the issue stage took answers from one in-order port by counting four cycles, but the compositor's answer latency was not a rule. A delayed answer, or the answers still due at an abort, could be taken by the wrong asker, and an answer of the fetch ORed into the issue stage's copy marks rays opaque that are not.
     - Serious
     - Each question carries its asker and the strip sequence number it is about, the answer returns the asker, and each asker takes only its own answers, also those still due after an abort.
     - ``top/drop_abort`` (``CTRL.abort`` at three points of a job that leaves out groups, then the same job bit-exact), ``top/drop_rows``, ``top/drop_edges``. Passed on the group dropping branch before the two askers were joined, not yet run on the joined design.
   * - R5-5
     - The issue stage's question did not name a strip. After an early stop of strip S, an answer about a mostly opaque beam of S could be ORed into the emptied copy of strip S + 1, and groups of S + 1 left out before their rays took a sample.
     - Serious
     - Every question names the strip sequence number of the strip being issued, and the compositor answers only for the strip whose samples enter it.
     - ``top/drop_rows`` and ``top/drop_abort`` (three strips per job back to back, bit-exact both ways).
   * - R5-6
     - The group dropping draft named beams v - 1, v and v + 1 while the issue stage walks cell rows and carries the previous plane's centres one beam back, which the shear can move by one more row. If beam v is a cell row, the carried centres can lie on base-plane row v - 2, which the rule does not check.
     - Minor
     - A beam is the base-plane row of its rays on every plane, so the carried centres lie on row v - 1 (or v + 1 when the walk runs toward lower rows), which the rule checks.
     - ``top/drop_edges``: a stepped opaque block at views with sy of 0.386 and -0.506, bit-exact with and without ``term_skip``. Passed on the group dropping branch.
   * - R5-7
     - The issue stage could ask only in cycles the fetch left free, and the fetch's repeated rounds ask every beam of a block back to back, so the issue stage got about 5 of 45 cycles. Its copy falls behind, and its wait for a beam's flags after a group was left out had no bound.
     - Minor
     - A question of the fetch waits for the port's ready. When both units ask about beams that the issue stage is missing, the port takes them in turn, so the issue stage's question is taken within two cycles. The issue stage's refresh of beams it already holds is taken only in cycles the fetch leaves free.
     - ``top/drop_rows`` (the job with ``term_skip`` must save at least a quarter of the share of samples that opacity leaves out, 15.8% against 14.5% required on the group dropping branch). Not yet run on the joined design.
   * - R5-8
     - A group that both the group rule and the early strip stop would drop is credited to whichever reaches it first, so whether ``STOP_COUNT`` counts a fully opaque strip depends on timing and on the groups of its first and last beams, which the group rule never leaves out.
     - Minor
     - Once the stop reaches the issue stage it takes every remaining group of the strip, also those the group rule would leave out, and the strip counts when the stop finds a plane with groups not yet walked. Before that, groups are left out by the group rule alone and are not counted.
     - ``top/strip_stop`` (requires a count above 0), ``top/drop_rows`` (requires an unchanged count where no strip can stop).
   * - R5-9
     - The walk's hold compares the fetch's count of blocks with the last block the slice buffer took, counted from reset or the end of an abort, but the draft did not say that the slice buffer takes blocks without bricks, when both counts restart after an abort, or the count's width. Counts one block apart make the hold either never act or act on the block the slice buffer needs next, which then waits until the order queue drains below one window.
     - Minor
     - The traversal gives every block to both units, also blocks without bricks, flush blocks and blocks of strips that are not live. Both counts are 8 bits wide, compared modulo 256 as a signed difference, and restart at 0 in every cycle of the fetch's abort, before the next job gives a block to either unit.
     - ``top/drop_abort`` and ``top/skip_abort`` (aborts of jobs with ``term_skip``, each followed by a job to its end). ``top/drop_abort`` passed on the opacity rounds branch, with every next job bit-exact and reading as many bricks as the first.
   * - R6-1
     - A flipped bitmap word is read by a brick in cycle t and by the next brick in cycle t + 1, the usual case within a brick row. If the write-back is taken from the registered read result, the word is written at the edge after t + 1, so the second brick reads the flipped word again and counts a second event. In the same way a brick whose nine bits fall twice or more on the word reports each of them. The rule of one event per flip is then broken, though the image is not.
     - Minor
     - The specification states that the first reading brick counts one event for all its reads of the word, and that a brick reading the line later, also in the next cycle, reads the corrected word and counts nothing. The design must write the word back at the read's edge or treat the next cycle's read as corrected.
     - ``top/bmp_once``: one flip in a line that the next brick reads in the next cycle, the job's record must count exactly 1 corrected event and log one ``ARR_BITMAP`` entry. ``top/ecc`` requires one event per bitmap flip. Both fail on the design before the write-back (``top/bmp_once`` seed 1: 535 events, 165 later bricks read the line, 1 of them in the next cycle. ``top/ecc`` seed 1: 1,926 events for 6 flips).
   * - R6-2
     - A write-back that waits for a free write of the line array meets a fill. If it is applied after a fill of the same line, the line then holds the older line's corrected data under the new tag, and bricks are skipped or read against another line's bits with no error counted. If a fill of another line drops it, the flip stays and counts again. A fill of the same line can come no earlier than two edges after the read, because the line is needed until the brick leaves and its read is issued one cycle later.
     - Serious
     - The specification states that a write-back never overwrites a fill that arrives with or after the read, and that a line filled again or replaced before the word is read counts nothing.
     - ``top/bmp_evict``: four flips early in a job of seven strips, whose flipped slots are filled again with other lines in later strips. Every flip must count exactly one event with the image bit-exact. It fails on the design before the write-back because each later read counts (seed 1: 445 events for 4 flips, with 3 flipped slots filled again). No test makes a fill arrive within a few cycles of a write-back, because that takes a job whose lines do not fit in the buffer, with more than 4,096 bricks.
   * - R6-3
     - A write-back on any ECC event would write the decoder's output for an uncorrectable word with fresh check bits. The next brick would then read wrong bits as clean data, so a brick could be skipped that holds visible voxels, with no count and no poisoning.
     - Serious
     - The specification states that an uncorrectable word is not written back and that every read of it counts until the line is filled again.
     - ``top/bmp_double``: a double-bit flip in a line read by later bricks, and the job's uncorrectable events must equal every read of the word until the next fill. It passes on the design before the write-back (seed 1: 535 reads by 166 bricks, 535 events). ``top/ecc_double`` checks that the bitmap's double-bit flip is flagged.
   * - R6-4
     - ``CTRL.abort`` a few cycles after a corrected bitmap read. A design that counts the event only with the write-back, or keeps the flipped word past the abort, gives the aborted job no event or the next job one.
     - Minor
     - None needed. The specification keeps the event in the aborted job's record, and an abort forgets every line, so a write-back dropped by the abort reaches no later lookup. A reset leaves no line valid.
     - ``top/bmp_abort``: the aborted job's record must count exactly 1 corrected event and the same job run next must count none and be bit-exact. It fails on the design before the write-back (22 events for the aborted job), and the next job passes.
   * - R6-5
     - A hold that yields while the issue stage leaves out groups stops acting for the rest of a strip once its opaque rows start to drop groups, which in the opaque phantoms is from the first layers on. The walk then runs up to the depth of the order queue (64 bricks) ahead, as with no hold at all, and its opacity decisions are that much older. The run without the hold listed in the known issues read 391 bricks in ``top/strip_stop`` against 323 with it, and 31,999 against 30,840 in ``top/throughput_skip``.
     - Minor
     - Open. Measuring the lead in groups still to issue keeps the hold acting in such strips. It must keep the rule that the block the slice buffer fills and the next two are never held, and that the hold ends when the order queue falls below one window.
     - ``top/drop_rows`` (record cycles) together with the brick reads that ``top/strip_stop`` and ``top/throughput_skip`` print, on the changed design.
   * - R6-6
     - A job whose groups are nearly all left out, with strips that stop, down to its last block. With the lead counted in groups, such blocks have none left to issue, so the hold never acts, and the walk must still end every strip and the job with no block held.
     - Minor
     - None needed. The hold ends when the slice buffer takes a block or the order queue falls below one window, so it cannot outlast a stop, the last block of a strip or the end of the job.
     - ``top/drop_all``: dense noise at threshold 1500 with ``term_skip`` against the same job without it, bit-exact, with at least one strip stopped and fewer record cycles. It passes on the design before the change.
   * - R6-7
     - ``CTRL.abort`` while the walk is held in a job that leaves out groups and stops strips. A count of groups still to issue that is not restarted with the block counts would carry a lead into the next job.
     - Minor
     - None needed. A stale lead can only hold bricks while one window waits in the order queue, which is empty after the abort, and ends when the slice buffer takes a block. The count must still restart with the block counts in every cycle of the fetch's abort.
     - ``top/drop_all_abort``: ``CTRL.abort`` early and late in that job, each followed by the same job, bit-exact. ``top/drop_abort``. It passes on the design before the change.
   * - R7-1
     - The poisoned bricks of a block ride the block's last slot, but that slot can fail to reach the compositor: the gradient unit drops a slot whose centre is absent or not owned (``term_skip`` with opaque rays, a tile's apron layer), and a block can issue no slot at all (a one-row brick row under reverse shear). A taken sample whose footprint meets that block's poisoned brick then leaves flag bit 1 clear.
     - Serious
     - A block released in a cycle without a slot sends its report on a report slot of its own in that cycle, also after its strip has stopped, and a dropped group that carries a report leaves the gradient unit as a report slot in its own cycle. No report waits.
     - ``unit/slicebuf`` checks that every report with a poisoned brick arrives in slot order, also from strips that stop early, and ``unit/gradient`` that runs of dropped groups leave each report on a report slot. Both fail on the design with the bounded holds that the report slots replaced. ``top/poison_sweep``.
   * - R7-2
     - Job A ends with a poisoned brick among the compositor's last two stored block reports. Job B, with no error, has centres that need a brick of the same index before its first report arrives, and is flagged.
     - Minor
     - The compositor clears its stored reports and its map at every strip end, job end and abort.
     - ``unit/composite``: a strip end and a layer takeover leave no stale hit. It was not run on a copy that keeps the stored reports.
   * - R7-3
     - An uncorrectable ECC read of staged voxels, of the lag slice or of the reorder buffers. The specification poisons the brick, but the block reports carry only bricks poisoned by error responses.
     - Minor
     - Open. The marks follow the word that was read, as before, and the known issues list the gap. The reference model does not follow poisoned words of on-chip RAMs.
     - None.
   * - R7-4
     - The compositor's map of needed next-layer bricks is 4,160 bits at the default configuration, past the 4,096 bits above which arrays go to SECDED macros, and it is set in up to two rows a cycle and cleared at every strip end.
     - Minor
     - Each row of each plane is one SECDED word, corrected, counted and logged like the other on-chip RAMs (see R8-3 to R8-5).
     - ``unit/composite`` and ``top/needmap_ecc`` flip map words.
   * - R8-1
     - A need of a slot and the report of the next slot (or of the same slot) name the same map row. With the need's read, merge and write spread over cycles, the report reads the word before the need's write lands, and two needs of consecutive slots in one row overwrite each other's columns, so flag bit 1 stays clear.
     - Serious
     - The need's read, merge, SECDED encode and write finish in the cycle of the need, so the next cycle reads the new word. A report is also compared with the need of its own slot and with the last two reports.
     - ``unit/composite`` (needs and reports on consecutive slots and on one slot), ``top/flag_poison_stop``. Not run on a copy with a delayed write.
   * - R8-2
     - Once stopped strips report every released block, a report of layer 3 finds the map plane of layer 1 (same parity) and meets a need of layer 1, which sets the flag where no taken footprint reaches layer 3.
     - Serious
     - Each plane keeps the layer it holds, and a report is checked only against a plane whose layer equals its own. A report of another layer reads no word.
     - ``unit/composite`` (a layer takeover leaves no stale hit). No top-level test poisons a brick two layers ahead of the taken samples.
   * - R8-3
     - After reset, or a few cycles after a strip end, a need reads a map word that was never written, which counts an ECC event in a clean job.
     - Minor
     - The map words are reset and cleared to the zero codeword in one cycle at a strip end, job end, abort and layer takeover.
     - Every top-level test runs from reset with the map's events counted, and ``top/ecc`` requires each count to be exact.
   * - R8-4
     - A map word read in one cycle by a need (two rows) and a report. The counts, the logged index and the effect of an uncorrectable read were not given, and a word used as all ones would set the flag with no need.
     - Minor
     - A word is read only when its data is used, and a word that one slot's need and report both read counts once. Every word read is written back corrected, so a flip counts one event. The lowest index of a cycle is logged as ``ARR_ACCUM`` at 1,024 + 256 * (bz mod 2) + row. An uncorrectable word is used as 0 and sets flag bit 1. The specification states all of this.
     - ``unit/composite`` (single and double flips in every bank, read by needs and by reports), ``top/needmap_ecc``, ``top/needmap_ecc_p8_w64``.
   * - R8-5
     - The SECDED map of two planes in one array is 4,940 bits or more at strip width 32 and 7,020 at width 64, past the 4,096 bits that synthesis takes as flops, and exact column counts would need a modulo on a signal.
     - Minor
     - Each plane keeps its even and odd rows in separate banks of 65 words, 1,430 bits at strip widths 16 and 32 and 2,535 bits at width 64, with power-of-two columns.
     - ``make synth`` of ``composite``, ``composite_p4`` and ``composite_small`` refuses no memory. An initial assertion of the map checks each bank's size against the limit.
   * - R8-6
     - The plan named no test of reports in stopped strips, of more than four reports at once, or of reports on dropped slots, scrub bubbles and end tokens.
     - Minor
     - Tests added.
     - ``top/flag_poison_stop`` (seed 1 the stopped strip, seeds 2 and 3 60 such jobs, 12 with a poisoned brick in every brick row and 12 with rows left out), which failed on the design before the change (flags 0x00 for 0x02 in seed 1, 34 and 31 of 84 jobs in seeds 2 and 3). ``unit/slicebuf`` and ``unit/gradient``.
   * - R8-7
     - In the issue's watchdog case a loaded job waits about 40,000 cycles for the render stage, past a stage limit of 31,408. A load watchdog that counted the wait would expire once the check watchdog is mended.
     - Minor
     - None needed. The load stage's bit leaves out a loaded job that waits for the render stage. The check stage's bit now leaves out a checked job that waits for the load stage, and the drain and strip watchdogs leave out a finished render that waits for the warp stage.
     - ``top/wdog_wait`` (seed 1 the issue's case, seed 2 jobs waiting in the load stage and behind a long warp), which failed on the design before the change with ``FATAL`` 4 and ``ST_WATCHDOG``.
   * - R8-8
     - A descriptor read whose start waits on a busy signal that includes the ring's own request for a record queue entry waits on itself.
     - Minor
     - The read starts when the check stage's own state is idle, in the cycle the previous job leaves it, and the fetched descriptor is taken in the cycle it arrives.
     - ``top/desc_order``, which failed on the design before the change (D read 3,740 cycles before A can have left the render stage), and ``unit/frontend``.
