Test plan
=========

Mildura-VR is checked against the interface specification (``doc/interface.rst``) at two
levels. Each unit has a self-checking testbench under ``dv/unit/`` with a model of its own
rules, and the whole engine runs under ``dv/tests/tb_top.sv`` against a transaction-level
reference model. This plan maps every rule of the specification to the tests that check
it and to the cover points that show the tests reached it. A rule that no test checks is
stated as such in its table.

Strategy
--------

Reference model
~~~~~~~~~~~~~~~

The reference model (``dv/tb/mvr_ref_*.sv``) implements the rendering rules, the checks,
the LUT set rules, the frame CRC and the record as the specification writes them, with
no knowledge of the pipeline. For every descriptor it predicts the record, the base plane
and the image, and the testbench compares them bit for bit after the record is written.
Where an error makes the base plane undefined, only the status, counts, flags and log are
compared, and flag bit 1 is left out after an uncorrectable error in an on-chip RAM,
because the model does not know which samples read the word. In a job with
``term_skip`` a brick counts as poisoned for flag bit 1 only when the job read it,
because opacity skipping and the early strip stop can leave out the read of a brick
that a taken footprint meets. The scoreboard takes the job's brick reads from the
voxel ports. The timing rule of the
descriptor fetch is kept apart in ``dv/tb/mvr_ref_fetch_order.sv``, which gives the
earliest cycle of each descriptor read from the port events of a run. The model also runs alone (``top/model_only``) and against three independent
checks: ``dv/model/mvr_shear_check.py`` (a plain object-space ray caster for views against
the object axis), ``dv/model/mvr_tile_check.py`` (tiling against the untiled rules,
``top/super_tiling``) and ``dv/model/mvr_accuracy.py`` (a float64 renderer,
``top/model_accuracy`` on the model's own base planes and ``top/accuracy`` on the
design's).

Unit and top-level tests
~~~~~~~~~~~~~~~~~~~~~~~~

Unit tests drive each unit with random and directed stimulus against their own models, and
reach cases that are hard to time from the ports, such as an event in the exact cycle a
job leaves a stage. The top-level tests in ``dv/tests/manifest.txt`` run on fixed seeds
in ``CFG_DEFAULT`` and in the other supported configurations. ``top/common`` runs one job
list in all four plain configurations, so that their digests can be compared. The long
measurements in ``dv/tests/manifest_long.txt`` run with ``make perf``.

Memory model and backpressure
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The testbench memory (``dv/tb/mvr_tb_axi.sv``) answers every burst after 2 to 60
cycles, drops each ready signal with a probability of 30%, and returns bursts of
different IDs out of order. By default each burst is returned whole and write data is
taken only behind its address. ``+bresp_delay=N`` holds each write response back by up to
N more cycles. ``+axi_interleave=P`` interleaves the read data of up to four bursts of
different IDs, setting the current burst aside before each beat with a chance of P
percent, and ``+axi_early_w=N`` takes up to N write beats on the shared port before
their address. Any test can be run with them, and ``top/regress`` draws them per batch.
The throughput runs (``+throughput``) switch to a fixed 40-cycle latency with full ready,
as the performance targets define. Every top-level run
checks the handshake rules of the ports with concurrent assertions in ``tb_top``, and
counts brick reads per strip at the memory to check the fetch-once rule. In a tiled job
each subvolume strip counts as a strip of its own, limited to its tile and apron bricks.

Errors, resets and random start state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The memory answers SLVERR or DECERR on chosen address ranges, returns voxel bursts of the
wrong length and beats of unknown IDs, and can stop answering altogether. A burst of the
wrong length can be held back until another burst is due, which the memory then presents
in the very next cycle. The RAM backdoor
(``dv/tb/mvr_tb_backdoor.sv`` and ``dv/tb/mvr_tb_flip.sv``) flips one or two bits in any
array behind the RAM wrappers and counts the corrected and uncorrectable reads at the
wrappers, so that the record counts can be checked exactly. Resets are applied during
traffic, and ``top/reset_random`` starts from RAMs filled with random words.

Random regression
~~~~~~~~~~~~~~~~~

``top/regress`` draws its stimulus with ``randomize()`` from plain classes. A job
(``mvr_tb_job_item`` in ``dv/tb/mvr_tb_job_item.sv``) has a voxel format, a mode, SS 1, 2
or 4, an axis-aligned, 45-degree or oblique view that turns away from the previous job's
view in three draws of four, dimensions from one voxel upwards and off the brick grid,
a crop slab (one in four leaves no sample), cut planes, a LUT set of four with reloads,
``skip_en`` and ``term_skip``, and in ``CFG_SMALL`` supervolumes whose long axis crosses
one or two tile seams. One job in three is broken for one of the thirteen reject checks
of the specification, and once the model rejects it, it gets a LUT set that no other job
loads. Every other job that renders is drawn with an inline constraint that aims it at a
cross bin not yet hit (axis-aligned views give the major axis and direction of a bin
directly), and each broken job aims at a rejection status that no record has shown yet. The bus policies of
``dv/tb/mvr_tb_policy.sv`` draw each port's latency, ready and valid chances, read
reordering and interleaving, early write beats, write-response delay and bank conflicts,
and the APB host's idle cycles between transfers.

The test runs in batches of two to five jobs. Each batch may plant an SLVERR or DECERR on
one beat or every beat of a brick read, with or without the AXI abort policy, or on one
beat of a LUT image. It may edit a LUT image in place, flip single bits in random RAM
words through the backdoor, write ``CTRL.abort`` or reset the engine while the jobs run.
Every record is checked against the model as in the other top-level tests, with these
allowances: once a bit has been flipped any job may count corrected reads, any job of a
batch with an abort may end in ``ST_ABORTED``, the jobs of a batch cut by a reset are not
checked, and flag bit 1 of an ``ST_ERROR`` record is not compared (see
``doc/known_issues.rst``).

``top/regress`` runs on seeds 1 and 2 in ``CFG_DEFAULT`` and ``top/regress_small`` on
seed 3 in ``CFG_SMALL``, eight batches each. ``make regress SEEDS=N`` runs both on N
further seeds. At the end each run prints the hit count of every bin of its covergroups,
counted by the testbench, as ``bin <name> hit|missed <count>``. The crosses are mode by
format by SS, major axis by direction by SS, and mode by major axis by direction, over
the jobs that render, and the status of every record is a coverpoint of its own.

Formal proofs and mutants
~~~~~~~~~~~~~~~~~~~~~~~~~

``make formal`` runs the proofs under ``formal/`` at small sizes. Every task must pass,
and a failed, undecided or broken task fails the run.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Task
     - Property
     - Method and depth
   * - ``fifo`` (depth 1, 3 and 4)
     - Order, count and room
     - Unbounded (pdr)
   * - ``rr_arb`` (2, 3, 5 and 8 requesters)
     - Every request served within N grants, one-hot grant
     - Unbounded (pdr)
   * - ``axi_shared`` (3 and 8 clients)
     - Routing, every transfer exactly once, order per client
     - Unbounded (pdr)
   * - ``recq`` (3 and 4 entries)
     - Every record written once, in job order
     - Unbounded (k-induction, k = 6)
   * - ``rob`` prove (4 entries, 1-bit IDs, 2 bursts)
     - Brick order, data, poison, abort drain and error events
     - Unbounded (k-induction, k = 6)
   * - ``rob`` full (built size)
     - The same
     - Bounded, depth 10
   * - ``vfetch_abort`` rob and rob_slow
     - Reorder buffer idle within 20 and 176 cycles of an abort
     - Unbounded (k-induction, k = 12)
   * - ``vfetch_abort`` bmp (32 lines, 32 waiting bricks)
     - Bitmap lookup idle within 20 cycles of an abort
     - Unbounded (k-induction, k = 4)
   * - ``vfetch_abort`` fetch and fetch_slow
     - Fetch with its opacity query idle within 65 and 177 cycles of an abort
     - Unbounded (k-induction, k = 4)
   * - Cover tasks
     - Every cover reached
     - Depth 16 to 40

Invariants that need only design state are also assertions in the RTL, so the simulator
runs them. Every property of the table also runs in the simulator as a concurrent
assertion in a bind module under ``dv/tb/bind/``, which holds the tracking the property
needs next to it:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Bind
     - Tracking and checks
   * - ``mvr_fifo_check``
     - A shadow copy of the entries. Order, count, valid and room.
   * - ``mvr_rr_arb_check``
     - Grants that pass over each waiting requester. Service within N grants, one-hot
       grant to a requester, grant index.
   * - ``mvr_axi_shared_check``
     - Addresses taken from each client and the grant order of write bursts. Each address
       issued once with its client's ID and payload, write data in grant order, responses
       held in port order and routed by ID, and each taken at exactly one client.
   * - ``mvr_fe_recq_check``
     - Slots, posted job IDs and allocation order of the entries. Record address and job
       ID, posting before the write, one address and two beats per record, count and room,
       and each record's cycle count against its descriptor read and record address events.
   * - ``mvr_vf_rob_check``
     - A scoreboard of every brick's address, length, beats, error and length fault.
       Address order, head reads, error flags, and every beat sent with its own tag, last
       flag, poison and data. Event count, distinct IDs, nothing sent or taken during an
       abort, and the drain bounds.
   * - ``mvr_vf_bmp_check``, ``mvr_vfetch_check``
     - Line reads and bursts in flight with their issue cycle. The drain bounds of the
       bitmap lookup and the whole fetch, and each unit's address wait during an abort.

The unit tests of ``fifo``, ``rr_arb``, ``axi_shared``, ``frontend``, ``rob``,
``vfetch`` and ``gradient`` load the binds of the blocks they hold, and ``dv/tb/tb.f``
loads all of them, so every top-level test runs them. A drain bound holds in the proofs for a memory that
takes an address within a few cycles (6 for a unit, 3 for the fetch) and ends every
burst within 12 cycles of its address, or within 168 for the longer bounds. The binds
check a bound only in an abort where the testbench memory kept that pace, and each run
reports how many aborts were checked. The harnesses' link assertions, which tie the
harness's own trackers to design registers only to close the induction, have no
simulator twin.

``make mutants`` applies the one-line faults of ``dv/mutants/table.rst`` to copies of
the RTL and requires each to fail its unit test.

Coverage
~~~~~~~~

Three kinds of coverage are collected:

* Line and branch coverage of the RTL under Verilator (``make coverage``), scored against
  90% of lines and branches with the exclusions of ``dv/coverage_waivers.txt``. The runs
  are listed in ``dv/coverage_tests.txt``, one a line as ``unit/<folder>/<seed>`` or
  ``top/<name>/<seed>`` with any plusargs of that run. Each unit testbench and each set of
  top-level defines is built once, and its runs pick the test and seed by plusargs. To
  add a run, you add its line.
* The job covergroup of the testbench (``job_cg`` in ``dv/tb/mvr_tb_env.sv``): format,
  mode, SS, major axis, direction, shear signs, base-plane flips, dimension classes and
  outcome of every checked job. Each run prints it on its ``coverage:`` line.
* The cover points of this plan, in ``dv/tb/mvr_cover_points.sv``.
* The regression covergroups (``dv/tb/mvr_tb_regress_cov.sv``), whose bins
  ``top/regress`` counts and prints itself.

``make coverage`` is one of the targets of ``make ci``, where it has a share of about
2,000 CPU seconds, so its list holds only some of the tests. A top-level test is listed
when it hits cover points that no cheaper listed run hits, and a unit test when it adds
branches that the top-level runs leave. Every top-level run is built with the whole
design, so ten top-level runs alone reached 92.4% of lines and 86.4% of branches. The step fails
below 90% of lines or branches over all RTL files, on
a waiver that matches no line, on a database line it cannot read, and on a build or run
that fails or times out, even one that ``dv/known_failures.txt`` names. It writes the
figures of each file with the lines and branches not reached to
``build/coverage/report.txt`` and the CPU seconds of each build and run to
``build/coverage/costs.txt``.

The figures below come from the listed runs of ``make coverage``. These runs were made
in parts (``dv/coverage.py --reuse`` and ``--rescore``) on a machine with a load average
of 40 to 65, so the wall time of one whole run at ``JOBS=3`` has not been measured.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Unit (files)
     - Lines
     - Branches
     - Below 90%
   * - ``classify``
     - 223 of 240
     - 31 of 32
     - ``mvr_cl_region``
   * - ``composite``
     - 824 of 824
     - 289 of 290
     -
   * - ``frontend``
     - 619 of 668
     - 188 of 216
     - ``mvr_fe_check``, ``mvr_fe_lutdma``, ``mvr_fe_ring`` (branches)
   * - ``gradient``
     - 355 of 364
     - 104 of 112
     -
   * - ``illum``
     - 175 of 185
     - 31 of 38
     - ``mvr_illum`` (branches)
   * - ``interp``
     - 60 of 60
     - 8 of 8
     -
   * - ``slicebuf``
     - 767 of 772
     - 331 of 340
     -
   * - ``traverse``
     - 812 of 945
     - 263 of 350
     - ``mvr_tr_fit``, ``mvr_tr_search``, ``mvr_tr_setup``
   * - ``vfetch``
     - 672 of 675
     - 280 of 290
     -
   * - ``warp``
     - 637 of 642
     - 256 of 256
     -
   * - RAM wrappers and SECDED
     - 78 of 78
     - 44 of 44
     -
   * - ``mul``, ``div``, ``div_pipe``, ``sqrt``
     - 91 of 93
     - 27 of 28
     -
   * - ``regs``
     - 137 of 137
     - 17 of 18
     -
   * - ``axi_shared``
     - 81 of 83
     - 26 of 28
     -
   * - ``ras``
     - 127 of 139
     - 41 of 50
     - ``mvr_ras`` (branches)
   * - ``crc32``
     - 36 of 36
     - 14 of 14
     -
   * - ``fifo``, ``skid``, ``rr_arb``
     - 57 of 57
     - 36 of 36
     -
   * - ``top``
     - 112 of 112
     - 32 of 32
     -
   * - All RTL
     - 6,311 of 6,561 (96.2%)
     - 2,120 of 2,292 (92.5%)
     - 11 files

The unit rows above are from the run before the skipping changes (opacity rounds, group
dropping, subvolume stop bounds, SECDED on the bitmap lines). The row for all RTL is
from the CI run of the merged design, in which the listed runs hit 86 of the 177 cover
points. The others need the ECC, error, reject,
mode, crop, supervolume and abort tests, whose runs would take the step well past its
share. ``make coverage`` therefore only reports the points, and ``make test`` checks
them: a run of the whole test list sums the hits that every top-level test prints and
fails on a point that no test hits. The listed runs
cost 3,343 CPU seconds: 659 for the five unit builds, 62 for their runs, 1,587 for the
build of the whole design and 1,036 for its eight runs. The whole design's build was
measured with one C++ file a group. It now joins them into 16 groups, which has not been
measured.

Four tests do not run under Verilator and are not listed: ``unit/frontend``,
``unit/gradient`` seed 1, ``unit/composite`` seed 2 and ``top/regress``. The gradient and
traverse unit builds are not listed either, because they take 643 and 541 CPU seconds.

Cover points
------------

The cover points are named SVA ``cover property`` statements in a module bound to
``mvr_top``. Most of them look only at the ports: APB transfers, AXI handshakes on each
channel, the shared-port clients by ID, the first beat of each descriptor read and of each
record write. The bind decodes records and descriptors from those beats, so that a point
can ask for a record of a given status, or for an ``ST_OK`` record of a job with a given
option. Error-log and interrupt points are hit when a test reads ``ELOG_INFO`` or
``IRQ_STATUS`` and sees the entry or bit, so ECC events per array kind are visible at the
APB port.

Every ``tb_top`` run prints one line for each point it hit when it ends::

    COVER <name> <hits>

``make coverage`` takes the list of points from the labels in the bind file, reads their
hits from the Verilator coverage database of its runs, and reports each point as hit or
missed. A point that none of its runs hits fails the target, and so does a
``cover property`` without a label.

The points marked fragile read state inside the front end (its stage valid bits, its
render and load states, and the overlap wait) through a second bind into
``mvr_frontend``. A renaming of those registers breaks the build of the bind file, not
the design. They are:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Point
     - Internal state used
   * - ``abort_load``
     - Load stage valid and in its drain state
   * - ``abort_render_host``, ``abort_render_axi``, ``abort_render_ecc``,
       ``abort_render_watchdog``
     - Render stage entering its abort state, and the abort status it keeps
   * - ``abort_clear``, ``abort_partial_load``, ``abort_during_warp``,
       ``abort_next_waiting``
     - Render stage abort state with the load and warp stage valid bits
   * - ``super_clear``, ``super_clear_late_response``, ``super_clear_write_error``,
       ``abort_clear``
     - Supervolume bit of the rendering job's configuration
   * - ``abort_idle_write``, ``abort_repeat_write``
     - Render stage valid and abort state at a ``CTRL.abort`` write
   * - ``render_during_warp``, ``render_blocked_overlap``
     - Render, load and warp stage valid bits and the overlap wait
   * - ``reset_during_job``
     - Render stage valid when reset is asserted

In a supervolume job, the clear lasts from the job's entry into the render stage to its
first partial-result read (ID 3), and a partial load is any cycle with such a read
outstanding. A base-plane write response counts as late when it arrives 120 or more
cycles after its address handshake, which only ``+bresp_delay`` produces.

Running the plan
----------------

==========================  ===============================================================
Command                     What it runs
==========================  ===============================================================
``make ci``                 ``lint``, ``test``, ``elab``, ``mutants``, ``formal`` and
                            ``coverage`` side by side within ``JOBS`` cores, as CI runs
                            them
``make test``               Every unit test and every top-level test of the manifest, with
                            assertions on
``make test FILTER=RE``     The tests whose names match the regular expression
``make coverage``           Line, branch and cover-point coverage under Verilator
``make formal``             The proofs under ``formal/``
``make mutants``            The mutant table against the unit tests
``make perf``               The long measurements (``top/frame_256``, ``top/super_wide``)
``make regress SEEDS=N``    The random regression on N more seeds
==========================  ===============================================================

Features, tests and cover points
--------------------------------

Tests are named as ``make test`` prints them: ``top/<name>`` for a manifest entry and
``unit/<folder>`` for a unit test. A seed is given only where one seed alone reaches the
case.

Ports and APB transfers
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - Ports quiet while ``rst_ni`` is low (valid and ready outputs 0, APB response 0,
       ``irq_o`` 0)
     - Assertions of ``tb_top`` in every run, ``top/errors`` (reset in traffic),
       ``top/reset_start``
     - ``reset_in_traffic``, ``reset_during_job``
   * - First APB transfer answered in the first cycle after reset
     - Every ``tb_top`` run (ID read at the first edge), ``unit/regs``
     - ``apb_access_after_reset``
   * - No wait states, write effective the next cycle, read of the access-phase value
     - ``unit/regs``
     - ``apb_write_ok``, ``apb_read_ok``
   * - ``pslverr`` for unmapped and misaligned addresses, partial strobes, read-only and
       locked registers, ``RING_SIZE`` 0 and ``RING_HEAD`` at or beyond the size, with
       nothing changed
     - ``unit/regs``, ``top/register_rules``, ``top/registers`` (unmapped read)
     - ``apb_unmapped``, ``apb_unaligned``, ``apb_partial_strobe``,
       ``apb_read_only_write``, ``apb_locked_write``, ``apb_ring_size_zero``,
       ``apb_ring_head_range``
   * - ``pslverr`` for ``RING_SIZE`` and ``RING_HEAD`` writes with any of bits 31:16 set,
       with the ring registers unchanged and no descriptor read
     - ``top/ring_refusals`` (enabled and idle, beside ``RING_SIZE`` 0, ``RING_HEAD`` at
       and beyond the size and a partial strobe, then a job in the next slot)
     - ``apb_locked_write``, ``apb_ring_size_zero``, ``apb_ring_head_range``,
       ``apb_partial_strobe``
   * - ``ELOG_POP`` reads 0 without an error
     - ``unit/regs``, ``top/register_rules``
     - ``apb_elog_pop_read``
   * - AXI burst attributes (size, INCR, cache, prot, 16-byte aligned, within 4 KiB)
     - The memory model of every top-level run (size, burst type, alignment, 4 KiB),
       ``unit/axi_shared`` and ``unit/warp`` (all attributes)
     -
   * - Voxel ports read only, up to 16 bursts each with its own ID
     - Assertions of ``tb_top``, ``unit/vfetch``, ``unit/rob``, the proof in ``formal/rob/``
     - ``vox0_outstanding_full``, ``vox1_outstanding_full``
   * - Shared port: one ID per client, up to 8 bursts
     - ``unit/axi_shared``, the proof in ``formal/axi_shared/``, every top-level run
     - ``shr_descriptor_read``, ``shr_lut_read``, ``shr_partial_read``, ``shr_tile_read``,
       ``shr_crc_read``, ``shr_bp_write``, ``shr_image_write``, ``shr_record_write``,
       ``shr_outstanding_full``
   * - Read data interleaved across IDs
     - ``unit/axi_shared``, ``unit/rob``. The testbench memory of the top level returns
       each burst whole, in any order of IDs.
     -
   * - ``r_ready`` held low by the engine, ``b_ready`` high out of reset, responses in any
       order
     - Every top-level run, ``top/ready_stall`` (``r_ready`` low in the cycle after a voxel
       beat with both an error response and the wrong RLAST, on each port),
       ``unit/axi_shared``, ``unit/warp`` (backpressure on every channel)
     - ``vox0_r_stall``, ``vox1_r_stall``, ``shr_r_stall``
   * - Backpressure on the address and write channels
     - Every top-level run but the throughput runs
     - ``vox0_ar_stall``, ``vox1_ar_stall``, ``shr_ar_stall``, ``shr_aw_stall``,
       ``shr_w_stall``
   * - Write data may lead its address, image writes strobe only the row's bytes
     - ``unit/axi_shared``, ``unit/warp``, ``top/regress``, ``top/regress_small``
     - ``shr_w_partial_strobe``
   * - Read data of different IDs interleaved on every port
     - ``unit/axi_shared``, ``unit/rob``, ``top/regress``, ``top/regress_small``
     -
   * - No manager output depends on an input of the same cycle
     - Check of ``tb_top`` in every run (every request field changes only at a rising
       edge once reset is released), ``top/shared_read_ids`` (read data of four IDs
       interleaved under random valid and ready)
     -
   * - Response timing does not change the image, CRC or record
     - ``top/common`` (four configurations), ``top/super_bdelay`` (seed 2), every random
       run against the model
     - ``shr_b_late``

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - Reset values, ``ID``, ``BUILD`` and ``BUILD_DIM`` per configuration
     - ``unit/regs``, ``top/registers`` (default build only)
     - ``apb_read_ok``
   * - ``CTRL.enable`` starts and stops descriptor fetch, jobs fetched run to their records
     - Every top-level run, ``unit/frontend``
     - ``ctrl_enable_set``, ``ctrl_enable_clear``
   * - ``CTRL.abort`` aborts only the rendering job, no effect with none or during a
       drain
     - ``top/abort_warp``, ``top/skip_abort``, ``top/super_abort``,
       ``top/register_rules`` (no job), ``unit/regs``, ``unit/frontend``
     - ``ctrl_abort_write``, ``abort_render_host``, ``abort_idle_write``,
       ``abort_repeat_write``
   * - ``STATUS`` bits and ``recq_count``
     - ``top/abort_warp``, ``top/errors``, ``top/last_beat_error``,
       ``top/register_rules`` (six jobs in one doorbell), ``unit/frontend``
     - ``status_busy_read``, ``status_recq_full``, ``status_fatal_read``,
       ``record_queue_full``
   * - ``STATUS`` shows a job in a stage from its descriptor read to its record, with
       ``load_busy`` while a loaded job waits for the render stage, whether or not it
       loads its LUT set
     - ``top/status_load_busy``, ``unit/frontend``
     - ``status_busy_read``
   * - ``check_busy`` reads 1 while a checked job waits for the load stage
     - ``unit/frontend`` (a long render with three jobs behind it, with and without a
       rejected job among them)
     -
   * - Ring and window registers locked while enabled or not idle
     - ``unit/regs``, ``top/register_rules`` (enabled)
     - ``apb_locked_write``
   * - ``RING_SIZE`` write clears head, tail and the fetch index
     - ``unit/regs``, ``unit/frontend``
     -
   * - ``ABORT_POLICY``, ``WDOG_LIMIT``, ``RSP_TIMEOUT``, ``SCRUB_IVAL``, ``IRQ_ENABLE``
       take effect the next cycle
     - ``unit/regs``, ``unit/ras``, ``top/errors``, ``top/ecc``, ``top/register_rules``
     - ``policy_abort_ecc``, ``policy_abort_axi``, ``wdog_limit_write``,
       ``rsp_timeout_write``, ``scrub_off``, ``irq_enable_write``
   * - ``JOBS_DONE`` counts records, ``RING_TAIL`` follows the record responses
     - ``top/last_beat_error``, ``top/register_rules``, every top-level run (tail polled)
     - ``jobs_done_read``, ``ring_tail_read``

Descriptor ring and record ring
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - One 16-beat read per slot, only below head, only with a free check stage and
       record entry
     - Every top-level run (one read per slot, below head), ``top/desc_order``,
       ``unit/frontend`` (every read starts while the check stage holds no job, and in the
       cycle after a checked job or a rejected one leaves it)
     - ``shr_descriptor_read``
   * - No descriptor read while the check stage holds a job, including a checked job that
       waits for the load stage
     - ``top/desc_order``. Seed 1 submits A (30 x 28 x 24 u12 voxels, rotated by 0.3, 0.4
       and 0.2 rad) and three 5 x 4 x 3 jobs of the loaded set in a ring of 8 with one
       doorbell. Seed 2 runs six rounds of random ring sizes, job sizes and sets, with
       rejected descriptors and a host abort. From the port events of each round, every
       descriptor read address must come after the previous descriptor's last beat and
       the record response of the job four slots back. Behind a job that was not
       rejected, it must also wait until the second job ahead that was not rejected can
       have left the render stage: three cycles after its last base-plane write response,
       or after its last voxel beat and base-plane response when it was aborted. STATUS is
       read throughout, and ``recq_count`` may exceed the busy stage bits only by the jobs
       that can be waiting for their records, except in runs shorter than 64 cycles.
     - ``shr_descriptor_read``
   * - Doorbell while enabled and while a descriptor read is in flight
     - ``top/register_rules``, ``top/random``, ``unit/frontend``
     - ``doorbell_enabled``, ``doorbell_during_descriptor``
   * - Descriptor read once, later edits of the slot have no effect
     - Not checked. No test edits a slot after its read.
     -
   * - Records in ring order, one 2-beat burst with ID 7, with one tail step, one
       ``JOBS_DONE`` count and the interrupt bits set for each record
     - Every top-level run, ``unit/frontend``, the proof in ``formal/recq/``
     - ``shr_record_write``, ``record_queue_full``
   * - ``RING_TAIL`` steps in the cycle of the record's write response, ``JOBS_DONE`` and
       the interrupt bits in the cycle after it
     - ``top/record_timing`` (each register read back to back across its step, with the
       response held back and released in either phase of the reads)
     - ``shr_record_write``, ``ring_tail_read``, ``jobs_done_read``, ``irq_status_clear``
   * - An error response on a record write is logged, raises ``IRQ_AXI_ERROR`` and the
       tail still advances
     - ``top/record_errors`` (under both abort policies, with the next job rendering),
       ``unit/frontend``
     - ``error_record``
   * - Slot reuse, head moved backwards, overlapping rings
     - None. The specification leaves these undefined and the engine does not detect them.
     -

Descriptor fields and checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - Formats u8, u12 and u16, with the u12 upper bits ignored
     - ``top/random``, ``top/dims``, ``top/common``, ``unit/vfetch``
     - ``ok_u8``, ``ok_u12``, ``ok_u16``
   * - Window, classification and lighting fields (``threshold``, ``gm_shift``,
       ``win_*``, ``ke``, ``kd``, ``ks``, specular colour)
     - ``top/random``, ``unit/classify``, ``unit/illum``
     -
   * - Reject order 1 to 13, the first failing status reported, no request but the
       descriptor read and the record, LUT sets unchanged
     - ``unit/frontend`` (26 cases in order), ``unit/traverse`` and ``unit/traverse_ring``
       (the inverse warp of check 8 against the fit and tiling of check 9),
       ``top/reject``, ``top/overlap``, ``top/errors`` (descriptor errors)
     - ``reject_desc_err``, ``reject_desc_err_first_beat``, ``reject_reserved``,
       ``reject_format``, ``reject_ss``, ``reject_dims``, ``reject_align``,
       ``reject_range``, ``reject_view``, ``reject_fit``, ``reject_overlap``
   * - Window check without wrap, window empty after reset
     - ``unit/frontend``, ``top/reject``
     - ``reject_range``
   * - Overlap of image and base plane with every region and both rings, touching regions
       allowed
     - ``top/overlap``, ``unit/frontend``
     - ``reject_overlap``
   * - Base-plane size of ``ST_REJ_FIT`` and ``ST_REJ_RANGE`` records after the view
       setup
     - ``unit/frontend``, ``top/reject`` (the testbench compares the record's base-plane
       size with the model's for checks 9, 11 and 12, and 0 for earlier checks)
     - ``reject_fit``, ``reject_range``
   * - Check 9 for supervolumes: a job whose short tiles overflow the accumulator ring
       is rejected with ``ST_REJ_FIT`` and its base-plane size
     - ``unit/traverse_ring`` and ``top/super_fit_ring`` (the traversal's ring one row
       short of 2 * MAX_DIM, the job between two that render), ``top/super_tiling``
       (the decision at both ring sizes)
     - ``reject_fit``
   * - The inverse-warp part of check 8 ahead of checks 9 to 13, and checks 3, 6 and 7
       ahead of it, with I00 just out of range (diagonal 2) and just inside (diagonal 3)
     - ``top/records_check_order``
     - ``reject_view``, ``reject_fit``

Traversal, view setup and sampling
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - Major axis, permutation, direction, shear, base-plane origin and size, inverse warp
       and its range checks
     - ``unit/traverse``, ``top/views``, ``top/random``, ``top/bright_voxel``,
       ``dv/model/mvr_shear_check.py``, ``top/warp_limits`` (I00 of either sign and Tx
       just below and at their limits)
     - ``reject_view``, job covergroup (major, direction, shear signs)
   * - Samples per plane, sample positions at SS 1, 2 and 4
     - ``top/supersample``, ``top/strip_ends``, ``top/random``, ``unit/slicebuf``
     - ``ok_ss1``, ``ok_ss2``, ``ok_ss4``
   * - Odd and thin dimensions, one voxel per axis, sizes off the brick and strip grid
     - ``top/dims``, ``top/dims_p8_w64``, ``top/random``
     - Job covergroup (dimension classes)
   * - Trilinear interpolation with clamping, to the Q16.8 fine sample and its truncated
       16-bit sample
     - ``unit/interp``, every top-level job against the model
     -
   * - Gradients of fine samples, magnitude of the rounded components and GM index,
       cube-map index of the Q.8 components
     - ``unit/gradient`` (neighbours a few fraction steps apart in the lane check), every top-level job, ``top/accuracy`` and ``top/model_accuracy``
       (the sphere's flat core lit by its small gradient). In every run that holds the
       unit, ``dv/tb/bind/mvr_gr_store_check.sv`` keeps the plane and beam of each
       gradient-store word as the stores are written and fails the run when a read that
       is not poisoned finds a word of another sample.
     -
   * - Bilinear reflectance from the cube map, lighting with saturation
     - ``unit/illum``, ``unit/classify``
     -
   * - Crop slab and cut plane in every mode, removed samples not taken
     - ``top/crop_all``, ``top/random``, ``top/super_crop_cut``, ``unit/classify``
     - ``ok_crop_inside``, ``ok_crop_outside``, ``ok_cut_between``, ``ok_cut_outside``
   * - Brick layout, skewed slots, port by slot, no brick twice in a strip
     - ``unit/vfetch``, ``unit/traverse``, every top-level run (fetch counts per strip, and
       per subvolume strip in every ``top/super_*`` run), ``top/model_only`` (the
       scoreboard refuses a brick read twice in a strip and in a subvolume strip)
     - ``vox0_ar_stall``, ``vox1_ar_stall``
   * - Beams follow the drift, a ray returns no sooner than four cycles
     - ``unit/slicebuf``, ``unit/gradient``, ``unit/composite``, ``top/throughput``
     -

Compositing modes
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - Composite with the opacity threshold, MIP and MinIP with the front-most sample on a
       tie, empty rays store zero
     - ``top/modes``, ``top/random``, ``top/crop_all``, ``unit/composite``
     - ``ok_composite``, ``ok_mip``, ``ok_minip``
   * - Base-plane rows in whole beats, zero half beat after an odd row, nothing beyond
     - ``unit/composite``, ``top/integrity`` (odd-row padding), every job's base plane
       against the model
     - ``shr_bp_write``

Empty-brick and opacity skipping
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - Bitmap layout, 4x4x4 footprint, empty bricks not fetched
     - ``top/skip_footprint`` (with ``dv/model/mvr_skip_check.py``), ``unit/vfetch``
     - ``ok_skip_en``
   * - Bitmap read errors make the bricks count as occupied and poisoned, and the line
       reads and their error counts do not change with response timing
     - ``top/skip_errors``, ``unit/vfetch`` (a bitmap error job with major axis X, whose
       lines are replaced, under the random and the fixed 40-cycle memory)
     - ``vox0_r_error``
   * - Opacity skipping leaves the base plane and CRC unchanged, flags carry the strip
       sequence number and are cleared on drain and abort
     - ``top/term_skip``, ``top/skip_abort``, ``unit/vfetch``, ``unit/composite``
     - ``ok_term_skip``
   * - Early strip stop once every ray is finished (opaque, behind the trailing bound of
       its subvolume on the next plane, past the subvolume's last owned plane, or in a row
       behind the plane floor's edge), also in subvolume strips with part of the rows
     - ``unit/composite`` (sheared volumes at random shear, beams without a sample left
       out, every group after a reported stop must leave its rays unchanged in the model.
       Most partial passes own only a random box of cells and planes, which the strip
       descriptor carries, and at least one such strip must stop.), ``top/term_stop``,
       ``top/super_stop`` (a stop in each of two oblique views of a tiled job),
       ``top/super_rand``, ``unit/vfetch`` (the opacity jobs' stopped strip), and in every
       test the compositor's checks that each taken sample lies inside its strip's
       bounds, that no ray, row or strip found finished by them takes a later sample, and
       that a partial strip's descriptor names a subvolume inside the volume
       (``unit/slicebuf`` compares the subvolume of every strip descriptor with that of
       its blocks)
     - ``ok_term_skip``
   * - ``STOP_COUNT`` counts strips that lost groups to the stop, read only, reset to 0
     - ``top/super_stop``, ``unit/regs`` (random count pulses against the register model)
     - none
   * - Footprint occupancy of each brick and its eight neighbours sent with the brick,
       empty neighbours only for bricks not skipped
     - ``unit/vfetch`` (the expected brick stream of every skip job)
     - ``ok_skip_en``
   * - Bitmap lookup of one brick a cycle whenever its lines are in the line buffer, each
       line read once per strip while it stays in the buffer
     - ``unit/vfetch`` (the lookup rate jobs of every major axis with an empty bitmap
       and a 40-cycle memory, which count the cycles spent waiting for line reads and
       report the line reads of each job)
     - ``ok_skip_en``
   * - Opacity questions of several blocks in flight, overlapping the brick walk, and a
       dense job no slower with ``term_skip``
     - ``unit/vfetch`` (the opacity jobs count the questions asked during the walk of
       an earlier block and require four blocks held at once. A dense job is walked
       with and without ``term_skip`` against the 40-cycle memory.)
     - ``ok_term_skip``
   * - Repeated rounds of questions about the oldest block still sending, whose opaque
       columns are added to the block's skips
     - ``unit/vfetch`` (a job whose flags answer only the questions of repeated rounds
       must skip at least one brick for opacity)
     - ``ok_term_skip``
   * - A question waits unchanged until the query port's ready takes it, and only the
       questions taken are answered
     - ``unit/vfetch`` (ready drawn at random in every job but the rate jobs, with the
       RTL's check that a waiting question stays unchanged), ``formal/vfetch_abort``
       (ready and the slice buffer's block takes free)
     - none
   * - The walk's hold two blocks after the slice buffer's last block costs no cycles
       and reads fewer bricks of a dense phantom, and it yields for the rest of a strip
       in which the issue stage has waited 64 cycles for bricks after leaving groups out
     - ``top/term_skip`` (the dense job's brick reads and record cycles, both ways),
       ``top/throughput_skip``, ``top/super_stop`` (cycles printed, not checked),
       ``top/strip_stop`` (brick reads printed), ``top/drop_rows`` (the saving, which
       fell short before the yield), ``unit/vfetch`` (the yield drawn at random)
     - ``ok_term_skip``
   * - Skipping on takes no more cycles than skipping off on the same jobs
     - ``top/throughput_skip`` (three 128-cubed jobs, both ways in one run after a small job has loaded their LUT set),
       ``top/term_skip`` (the dense and the opaque job's record cycles, both ways, each
       pair with images of its base plane's size, because a record's cycles include the
       warp)
     - ``ok_term_skip``
   * - Skipping a sparse phantom takes fewer cycles and fewer brick reads than not
       skipping, with the same image
     - ``top/skip_sparse`` (a ball in 37% of the bricks at an oblique view, with
       ``skip_en``, with ``skip_en`` and ``term_skip``, and with neither, each job alone
       on its own copy of the volume after its LUT set is loaded)
     - ``ok_skip_en``, ``ok_term_skip``
   * - Strips stop early at an oblique view, counted in ``STOP_COUNT``, and the job is no
       slower than without ``term_skip``
     - ``top/strip_stop`` (an opaque phantom, both ways, record cycles of each job alone.
       The traffic is also searched for a strip that leaves out a brick that only a stop
       can leave out, because a ray it feeds never turns opaque.), ``top/strip_stop_super``
       (the same on a supervolume in ``CFG_SMALL``, whose subvolume strips hold part of
       the rows)
     - ``ok_term_skip``
   * - Group dropping leaves out the groups whose rays are opaque on their three beams,
       with the same image, no computed centre reading a word left out, and fewer cycles
     - ``top/strip_stop`` (record cycles with and without ``term_skip``), ``top/term_skip``,
       ``top/skip_sparse``, ``top/throughput_skip``, and every top-level test through
       ``dv/tb/bind/mvr_sb_issue_check.sv``, which keeps the words left out in each strip
       and fails the run when a computed centre reads one. The issue stage asserts that
       each flag answer arrives when its question is due and that no group is left out in
       MIP, MinIP or a subvolume strip. ``top/drop_rows``, ``top/drop_edges``,
       ``top/drop_modes`` (MIP and MinIP with ``term_skip``), ``top/drop_super`` and
       ``top/drop_abort`` check the rule at the top level (see below). No unit test
       exercises it.
     - ``ok_term_skip``
   * - Opacity sequence RAM counted and logged as ``ARR_ACCUM``
     - ``top/skip_ecc``
     - ``ecc_corr_accum``
   * - Bitmap lines corrected with the bricks unchanged, counted and logged as
       ``ARR_BITMAP``, and written back, so that a single-bit error counts exactly one
       corrected event in the job of the first brick that reads it
     - ``unit/vfetch`` (one bit flipped in a line that a leaving brick reads, at most one
       bit a line until its write-back or next fill lands, and exactly one corrected
       event expected for each flip), ``top/ecc`` (the sphere jobs skip empty bricks, so
       the line buffer is armed like every RAM, and each bitmap flip must count one
       event), ``top/bmp_once`` (one flip in a line that the next brick reads in the next
       cycle, exactly one event and one log entry), ``top/bmp_evict`` (four flips early in
       a job of seven strips, whose flipped slots are filled again with other lines in
       later strips, one event per flip), ``top/bmp_abort`` (``CTRL.abort`` right after
       the corrected read, exactly one event in the aborted job and none in the same job
       run next). The four top-level checks and the unit check fail on the design before
       the write-back.
     - ``ecc_corr_bitmap``
   * - An uncorrectable bitmap word acts as an erroring line: its bricks are fetched and
       poisoned, its neighbours count as occupied, every read counts once, and the word is
       not written back
     - ``unit/vfetch`` (two bits flipped in a third of the lines right after each fill,
       against the bricks expected behind erroring lines), ``top/ecc_double``,
       ``top/bmp_double`` (the job's uncorrectable events equal every read of the word
       until its line is filled again)
     - ``ecc_uncorr_bitmap``

Group dropping
~~~~~~~~~~~~~~

Each test runs its jobs alone on their own copies of the volume after a small job has
loaded the LUT set, with and without ``term_skip``, and both jobs are checked bit for
bit against the model. The phantoms hold dense noise that turns a ray opaque within a few
samples next to clear or faint voxels whose rays never do at the job's threshold.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - Groups whose rays and neighbour beams are opaque are left out in composite mode,
       which saves cycles without changing the image or stopping a strip
     - ``top/drop_rows`` (a 72x40x36 job seen along z whose low 24 rows are opaque and
       whose high rows are clear, so every strip keeps rays to the end. The job with
       ``term_skip`` must give the same CRC, leave ``STOP_COUNT`` unchanged and save at
       least a quarter of the share of samples that the model leaves out for opacity in
       record cycles. The MIP and MinIP pairs of ``top/drop_modes``, which leave out no
       group, differ by up to 1.5% in record cycles under ``make test``.)
     - ``ok_term_skip``
   * - No group is left out in MIP and MinIP, and a composite job at SS 4 gives one image
       with and without ``term_skip``
     - ``top/drop_modes`` (the same phantom in MIP and MinIP at threshold 1500, with
       ``term_skip`` at least 98% of the cycles without, and a composite job at SS 4 on
       a stepped block at an oblique view)
     - ``ok_mip``, ``ok_minip``, ``ok_term_skip``
   * - A group left out next to an issued one in u, v and m, and the gradients of rays that
       are not opaque beside it, with no read of a gradient store word that was never
       written
     - ``top/drop_edges`` (a block whose front face steps in depth off the brick and group
       grid, in faint noise, at two oblique views with both signs of sy. Every word of the
       gradient stores is scribbled with a single-bit error after a reset, so that a read
       of an unwritten word is counted, and both records must count no ECC event.)
     - ``ok_term_skip``
   * - Subvolume strips with ``term_skip`` equal the untiled job
     - ``top/drop_super`` (a 48x44x44 job at MAX_DIM 32 whose opaque slabs cross the x, y
       and z seams, at two oblique views, with the partial-result traffic checked)
     - ``ok_super``, ``ok_term_skip``
   * - An abort of a job that leaves out groups, and the same job next, bit-exact
     - ``top/drop_abort`` (``CTRL.abort`` at 15%, 35% and 60% of the job's record cycles
       after its first voxel read, each followed by the same job to its end)
     - ``ctrl_abort_write``, ``record_aborted``
   * - A job whose groups are nearly all left out and whose strips stop, down to its
       last block, with the same image and fewer cycles
     - ``top/drop_all`` (dense noise in a 56x28x28 job at threshold 1500 and an oblique
       view, both ways, with at least one strip stopped)
     - ``ok_term_skip``
   * - An abort while the walk may be held in such a job, and the same job next,
       bit-exact
     - ``top/drop_all_abort`` (``CTRL.abort`` once the job has read 10% and 30% of the
       bricks it reads without opacity skipping, each followed by the same job to its end)
     - ``ctrl_abort_write``, ``record_aborted``

Supervolumes
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - Base plane, CRC and record equal to the untiled job
     - ``top/super_axes``, ``top/super_axes_back``, ``top/super_diagonal``,
       ``top/super_oblique``, ``top/super_modes``, ``top/super_ss4``,
       ``top/super_crop_cut``, ``top/super_long``, ``top/super_tiling``,
       ``top/super_rand`` (seeds 1 to 6: random views, modes, crops, cuts, empty tiles
       and write-response delays)
     - ``ok_super``, ``ok_super_ss2``, ``ok_super_ss4``, ``ok_super_mip``,
       ``ok_super_minip``, ``ok_super_large``
   * - Dimensions up to 2,048 with ``supervolume``
     - ``top/super_long`` (default build), ``unit/traverse_small``
     - ``ok_super_large``
   * - Clear of every beat before the first partial read, one more write per read
     - Every ``top/super_*`` run (beat counts after the job), ``unit/composite``
     - ``super_clear``, ``shr_partial_read``
   * - A partial read waits for every earlier base-plane write response
     - ``top/super_bdelay`` seed 2 (memory refuses an early read), ``top/super_rand``,
       ``unit/composite``
     - ``super_clear_late_response``, ``super_partial_after_late_response``
   * - Partial reads go out in windows, and writes overlap their data
     - Every ``top/super_*`` run (the memory refuses a read while a base-plane write is
       unanswered), ``unit/composite`` (cycles a window held the writer)
     - ``shr_partial_read``
   * - Tiles, walk order, apron, strips of a subvolume, ring rows
     - ``unit/traverse_small``, ``top/super_*``, ``top/super_tiling``
     -
   * - A job whose full tiles would overflow the accumulator ring is rendered in short
       tiles, and no supervolume job is rejected for its tiling
     - ``top/super_45_ss2``, ``top/super_45_ss4``, ``top/super_45_near``,
       ``top/super_fit_edge`` (jobs that need exactly 2 * MAX_DIM - 1 and 2 * MAX_DIM
       rows), ``top/super_modes``, ``top/super_rand``, ``top/super_tiling``
     - ``ok_super_ss2``, ``ok_super_ss4``
   * - A subvolume strip whose blocks are all skipped neither reads nor writes
     - ``top/super_empty`` and ``top/super_empty_strict`` (partial-result reads checked
       per subvolume strip), ``top/super_rand``. A test that fails on this rule is listed
       in ``dv/known_failures.txt`` while the design does not meet it.
     - ``ok_super_skip_en``
   * - Partial-result read errors resume the rays from 0, poisoned, logged at the burst
       address
     - ``top/super_abort``, ``top/super_errors``, ``unit/composite``
     - ``error_partial``
   * - Write signature less the partial reads
     - ``top/super_integrity``, ``unit/composite``
     - ``record_integrity``

Warp, CRC and integrity
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - Bilinear warp with 8-bit weights, zero outside the base plane, each pixel written
       once, bytes beyond the row untouched
     - ``unit/warp``, ``top/bright_voxel``
     - ``shr_tile_read``, ``shr_image_write``, ``shr_w_partial_strobe``
   * - Image of every ``ST_OK`` job equal to the model's warp of its base plane, with the
       inverse warp (I00 .. I11, Tx, Ty) from the view setup, and the bytes beyond
       4 * width in each row unchanged. Jobs that end in ``ST_ERROR`` or
       ``ST_INTEGRITY``, and images that a later job writes over, are skipped with the
       reason in the log.
     - Every top-level run, ``top/image`` (whole base planes inside their images, zoomed,
       mirrored and from the back)
     - ``shr_image_write``
   * - Frame CRC-32 from the read-back in raster order
     - ``unit/crc32``, ``unit/warp``, every top-level job
     - ``shr_crc_read``
   * - Write signature against the read-back, ``ST_INTEGRITY`` with the CRC of what was
       read
     - ``top/integrity``, ``top/super_integrity``, ``unit/warp``
     - ``record_integrity``
   * - Tile beats that fail at every read and read-back errors read as zero, image write
       errors give ``ST_ERROR`` under either abort policy
     - ``unit/warp``, ``top/stage_exits`` (read-back), ``top/bp_write_errors`` (the
       erroring beat is also read back), ``top/image_write_errors``
     - ``error_tile``, ``error_crc``, ``error_image``
   * - Aborted and rejected jobs are not warped
     - ``top/abort_warp``, ``top/reject``, ``unit/frontend``
     -

Records and job stages
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - Record fields, status precedence, reserved word 0, rejected jobs with zero counts
       and CRC
     - Every top-level run, ``unit/frontend``
     - ``record_ok``, ``record_error``, ``record_aborted``, ``record_watchdog``,
       ``record_integrity``, ``record_lut_loaded``, ``record_poisoned``,
       ``record_corrected``, ``record_uncorrected``
   * - Status precedence when the strip watchdog and an abort take effect in one cycle, and
       when a job's own record queue entry reads back uncorrectable
     - ``top/status_queue_entry`` (a host abort, a strip watchdog and a completed job, each
       with its entry made uncorrectable), ``unit/frontend``
     -
   * - Cycle count from the descriptor address handshake to the record address
     - The scoreboard of every top-level run, on every job (rejected and aborted jobs
       included), against both events as the shared port sees them,
       ``top/record_cycles_wait`` (descriptor address held 6 cycles),
       ``top/record_cycles_busy`` (heavy shared traffic, slow write addresses, a rejected job),
       ``unit/frontend`` against the unit's own ports, and every run of the record queue's
       bound check against the shared manager's port events
     -
   * - Four stages in ring order, render of job n+1 during the warp of job n
     - ``top/render_warp``, ``top/abort_warp``, ``unit/frontend``
     - ``render_during_warp``
   * - Job n+1 waits in the load stage when its base plane overlaps job n's outputs
       during that warp
     - ``top/overlap_wait``, ``unit/frontend``
     - ``render_blocked_overlap``
   * - Same record from every configuration
     - ``top/common``, ``top/common_p4_w16``, ``top/common_p8_w64``,
       ``top/common_p16_w64``, ``top/smoke_p4_w16``, ``top/random_p16_w64``
     -

LUT sets and scrubbing
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - Tag and valid bit per bank, use, swap and load rules, ``reload``
     - ``top/lut_sets``, ``top/lut_reload``, ``unit/frontend``
     - ``record_lut_loaded``, ``ok_reload``
   * - Failed reload bars the old copy, an uncorrectable LUT word drops the set
     - ``top/lut_reload``, ``top/lut_double``, ``top/errors``, ``unit/frontend``
     - ``error_lut``, ``ecc_uncorr_gm_lut``
   * - DMA reads all 2,624 beats with the padding, beat buffer of 32 beats
     - ``top/errors`` (read list), ``unit/frontend``
     - ``shr_lut_read``, ``ecc_corr_lut_dma``
   * - Scrubbing of the active bank, bubbles at least four cycles apart, corrected words
       written back
     - ``top/ecc``, ``top/throughput`` (reset interval), ``unit/slicebuf``,
       ``unit/classify``
     - ``scrub_off``

Errors, ECC and the error log
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - Single-bit flips corrected in every array with the image unchanged, exact counts
     - ``top/ecc``, ``top/lost_events``, ``top/skip_ecc``, ``unit/ram``, ``unit/secded``
     - ``ecc_corr_<array>`` for each of the 13 array kinds, ``irq_ecc_corr``
   * - Double-bit flips flagged in every array kind under both policies
     - ``top/ecc_double``, ``top/lut_double``, ``top/last_beat_ecc``
     - ``ecc_uncorr_<array>`` for each of the 13 array kinds, ``irq_ecc_uncorr``
   * - Error responses on every read and write client, counted per beat or response
     - ``top/errors``, ``top/bp_write_errors``, ``top/image_write_errors``,
       ``top/stage_exits``, ``top/last_beat_error``, ``top/skip_errors``,
       ``top/super_errors``, ``top/record_errors``
     - ``vox0_r_error``, ``vox1_r_error``, ``vox_r_decerr``, ``error_descriptor``,
       ``error_lut``, ``error_partial``, ``error_tile``, ``error_crc``,
       ``error_bp_write``, ``error_image``, ``error_record``
   * - Voxel bursts of the wrong length and stray beats (IDs not in flight, the ID of an
       address not yet accepted among them)
     - ``top/broken_bursts``, ``top/ready_stall`` (wrong length and SLVERR on one beat,
       counted twice), ``unit/rob``, ``unit/vfetch``, the proofs in
       ``formal/rob/`` and ``formal/vfetch_abort/``
     - ``vox_rlast_early``, ``vox_rlast_late``, ``vox_stray_beat``
   * - An event counts for the job owning the data, also in the cycle it leaves its
       stage
     - ``top/stage_exits``, ``top/stray_exit``, ``top/last_beat_error``,
       ``top/last_beat_ecc``, ``unit/ras``
     -
   * - The slice buffer's error events leave registers, one cycle after the flags of its
       RAM wrappers
     - ``unit/slicebuf``
     -
   * - Per-stage error counts saturate, as the record's counts do
     - ``unit/ras`` (a copy with 8-bit counts, driven past its limit)
     -
   * - Log of 16 entries, first of several in a cycle, ``ELOG_LOST`` and its clear,
       overflow
     - ``top/lost_events``, ``unit/ras``
     - ``elog_full_read``, ``elog_lost_read``, ``elog_lost_clear``, ``elog_pop_write``,
       ``irq_elog_ovf``, ``elog_axi_vox0``, ``elog_axi_vox1``, ``elog_axi_shared``
   * - Record flag bit 1 from poisoned samples, LUT entries and partial results, not from
       stray beats
     - ``top/errors``, ``top/skip_errors``, ``top/super_errors``, ``top/stray_exit``,
       ``unit/frontend``, ``unit/classify``, ``unit/illum``
     - ``record_poisoned``
   * - Record flag bit 1 set by a LUT beat of entries that samples read and by a voxel
       beat of a brick they read, and not set by a LUT beat of entries no sample reads
       (colour entries 4000 and 4001 with a window that keeps every index below 256), a
       tile read, a CRC read-back, an image write or a base-plane write, each with its
       status and exact counts
     - ``top/records_flag_poison``
     - ``error_lut``, ``error_tile``, ``error_crc``, ``error_image``, ``error_bp_write``
   * - Record flag bit 1 set by a taken MIP or MinIP sample that leaves its ray unchanged,
       and by taken samples whose footprint reaches a poisoned brick only through a
       gradient neighbour in the next brick row or layer, in both walk directions, at
       SS 1, 2 and 4, with shear, and with the brick's data 400 cycles late. Not set when
       the brick lies one voxel outside every taken footprint
     - ``top/flag_poison_mip``, ``top/flag_poison_gradient``, ``unit/composite``,
       ``unit/gradient``, ``unit/slicebuf``
     - ``record_poisoned``
   * - Every block report with a poisoned brick reaches the compositor in slot order, on
       its block's last slot or on a report slot of its release cycle, also from a strip
       that stops early (two strips at SS 2, every brick from the second layer on
       poisoned, in three configurations). A dropped group that carries a report leaves
       the gradient unit as a report slot at the unit's fixed latency, also in runs of at
       least four such groups. Report slots set flag bit 1 only for a needed brick, also
       eight in a row, and leave the image unchanged between groups
     - ``unit/slicebuf``, ``unit/gradient``, ``unit/composite``
     -
   * - Record flag bit 1 of random small jobs, each with one poisoned brick, over every
       view class, SS, mode, crop, cut and skipping, against the reference model
     - ``top/poison_sweep``
     - ``record_poisoned``
   * - Record flag bit 1 set in a strip that stops early with ``term_skip`` after its
       taken samples met a poisoned brick of the next layer, whose read was issued before
       the stop, and not set otherwise. Seed 1 runs a u16 job of 8x8x12 voxels along +Z
       at SS 2 whose rays end in cell 2, with SLVERR on the first beat of brick (0, 0, 1)
       and its data 400 cycles late, and requires ``STOP_COUNT`` to grow and flags 0x02.
       Its controls poison brick (0, 0, 2) of the same job, and brick (0, 0, 1) behind a
       front one slice nearer, and require flag bit 1 clear. Seeds 2 and 3 run 60 such
       jobs at SS 1, 2 and 4 with 2 to 6 brick rows, one poisoned brick of layer 1 and
       its data in time or late, 12 jobs with a poisoned brick of layer 1 in every brick
       row, and 12 jobs whose front rows turn opaque early so that their groups are left
       out around the poisoned blocks, each against the reference model
     - ``top/flag_poison_stop``
     - ``record_poisoned``
   * - Need map words corrected and written back, so that a flipped word counts one
       event at its first read and none when a strip end or a layer takeover clears it
       first, a word that one slot's need and report both read counted once, the lowest
       word of a cycle logged as ``ARR_ACCUM`` at 1,024 + 256 * (bz mod 2) + r, and an
       uncorrectable word used and written back as 0 with flag bit 1 set and the base
       plane unchanged
     - ``unit/composite`` (directed flips of one and two bits in every bank, check bits
       among them, read by needs, by reports on groups and on a scrub token, in both apron
       rows, each checked for its counts, logged index and flag, and the image checked
       after them), ``top/needmap_ecc`` (a flip ahead of one map read in jobs whose samples
       reach a poisoned next-layer brick through their gradient neighbours: one bit of the
       word of that brick's row, one bit of any word, and two bits of any word with and
       without the brick poisoned, each with its record counts, flags, log entries, base
       plane and CRC, also at ``CFG_P8_W64`` in ``top/needmap_ecc_p8_w64``), ``top/ecc``
       (the map's four banks are armed with the other ``ARR_ACCUM`` arrays, and each must
       have a flip that was read). ``top/ecc_double`` arms them too, but its one flip of
       the kind can land in another array, as it did on seed 1
     -
   * - A failed base-plane write whose data is not stored ends ``ST_ERROR`` with the CRC
       of the data read back, or ``ST_ABORTED`` with ``abort_axi``, on the second burst
       and on the last
     - ``top/records_bp_write``
     - ``error_bp_write``, ``record_error``

Aborts, watchdogs and recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - Policy abort on an AXI error in the load and render stages
     - ``top/errors``, ``top/broken_bursts``, ``top/skip_abort``, ``top/bp_write_errors``,
       ``unit/frontend``
     - ``abort_load``, ``abort_render_axi``
   * - Policy abort on an uncorrectable ECC event
     - ``top/ecc_double``, ``top/last_beat_ecc``
     - ``abort_render_ecc``
   * - Host abort of the rendering job, previous warp and next jobs unaffected
     - ``top/abort_warp``, ``top/skip_abort``, ``top/super_abort``
     - ``abort_render_host``, ``abort_during_warp``, ``abort_next_waiting``
   * - ``CTRL.abort`` with its access phase from 3 cycles before to 4 cycles after the
       cycle of the job's last base-plane write response, with the next job fetched and
       without one. An abort that takes effect by that cycle gives ``ST_ABORTED``, a later
       one either ``ST_ABORTED`` or ``ST_OK`` with its CRC, with the matching interrupts,
       one record per job and the next job bit-exact
     - ``top/records_abort_last``
     - ``abort_render_host``, ``abort_next_waiting``
   * - Abort in the supervolume clear and in a partial load
     - ``top/super_abort``
     - ``abort_clear``, ``abort_partial_load``, ``super_clear_write_error``
   * - Strip watchdog gives ``ST_WATCHDOG``, a normal abort
     - ``top/strip_watchdog``, ``unit/ras``
     - ``abort_render_watchdog``, ``record_watchdog``
   * - Recovery within 1,500 cycles
     - ``top/errors``, ``top/last_beat_error``, ``top/last_beat_ecc``,
       ``top/abort_warp``, ``top/super_abort``
     -
   * - Response timeouts are fatal, nothing issued after, APB still answered, reset
       clears
     - ``top/errors`` (each manager), ``top/broken_bursts``, ``unit/axi_shared``,
       ``unit/vfetch``, ``unit/ras``
     - ``fatal_tmo_vox0``, ``fatal_tmo_vox1``, ``fatal_tmo_shared``,
       ``status_fatal_read``, ``irq_fatal``
   * - Response timeout restarts at every handshake, equal stalls expire in the same cycle
     - ``top/timeout_slow`` (one voxel beat every 60 cycles under a limit of 150),
       ``top/timeout_stall`` (read data held on voxel port 0 and on the shared port, the
       interrupt at least 121 cycles after the last handshake under a limit of 120 and
       equally late on both)
     - ``fatal_tmo_vox0``, ``fatal_tmo_shared``
   * - Stage watchdogs (check, load, warp, render drain) are fatal, lowest code first
     - ``top/stage_watchdogs`` (check, load and warp), ``top/drain_watchdog`` (render drain
       after an abort, with no record written and late read data dropped), ``unit/ras``
       (all four, and two in one cycle)
     - ``fatal_wdog_check``, ``fatal_wdog_load``, ``fatal_wdog_warp``,
       ``fatal_wdog_drain``
   * - Watchdogs count no cycle in which a job waits for the next stage or for the
       previous job's warp
     - ``top/wdog_wait``. Each seed first renders a supervolume of 2,048 x 1 x 64 u8 voxels
       along +Z alone with the watchdogs off and sets ``WDOG_LIMIT`` so that the stage
       limit is three quarters of that render, raised where the longest strip needs a
       margin of an eighth. Seed 1 then queues two 5 x 4 x 3 jobs behind the long job in
       one doorbell, which wait in the load and check stages. Seed 2 queues one job that
       waits in the load stage, once with a held set and once after loading its own, and
       then lets a 5 x 4 x 3 job finish its render while the previous job warps a
       160 x 160 image. ``FATAL`` must stay 0 and every job must end as the model
       predicts, and each waiting job must spend longer than the stage limit in the stage
       it waits in. The warp of the drain case counts as work and is never shorter than
       the wait behind it, so there the limit is set an eighth above the warp instead, and
       the wait stays under it. ``unit/frontend`` checks the check and load stages' work
       bits while their jobs wait, and the held render output that the drain and strip
       watchdogs leave out.
     -

Interrupts and resets
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Rule
     - Tests
     - Cover points
   * - Each ``IRQ_STATUS`` bit, W1C with an event winning, ``irq_o`` one cycle after
     - ``unit/regs``, ``top/errors``, ``top/ecc``, ``top/abort_warp``,
       ``top/register_rules``
     - ``irq_job_done``, ``irq_job_error``, ``irq_job_abort``, ``irq_job_reject``,
       ``irq_ecc_corr``, ``irq_ecc_uncorr``, ``irq_axi_error``, ``irq_fatal``,
       ``irq_elog_ovf``, ``irq_status_clear``, ``irq_line_high``
   * - Reset during traffic, first job after reset exact whatever the RAMs held
     - ``top/errors``, ``top/reset_start``, ``top/reset_random``, ``unit/composite``
     - ``reset_in_traffic``, ``reset_during_job``

Performance and accuracy
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Target
     - Tests
     - Cover points
   * - Throughput of 85% of 8 samples per cycle, with scrubbing at its reset interval
     - ``top/throughput``
     -
   * - Render never waits on the warp
     - ``top/render_warp``
     - ``render_during_warp``
   * - Accuracy within 4 LSB on 99% and 16 LSB on every pixel
     - ``top/accuracy``, ``top/model_accuracy``
     -
   * - 256-cubed frame rate
     - ``top/frame_256`` (``make perf``)
     -
   * - Cycles per sample of a supervolume two x tiles wide at an oblique view (no target)
     - ``top/super_wide`` (``make perf``, default build)
     -
   * - Throughput at NPIPE 4 and 16
     - Not measured. ``top/random_p4_w16`` and ``top/random_p16_w64`` check only the
       images.
     -

Regression bins the CI seeds miss
---------------------------------

Over ``top/regress`` seeds 1 and 2 and ``top/regress_small`` seed 3, 72 of the 78 bins
are hit. The bins below are missed.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Bin
     - Reason
   * - ``mode_format_ss.composite.u8.ss2``, ``mode_format_ss.composite.u8.ss4``,
       ``mode_format_ss.mip.u8.ss4``, ``major_direction_ss.z.reversed.ss4``
     - Not drawn in the 70 jobs of the three seeds. Runs of ``make regress`` on seeds 101
       to 103 and 201 to 203 of both tests, made before the last change to the draw
       (which moved every seed's stream), hit every cross bin.
   * - ``status.watchdog``
     - The regression leaves ``WDOG_LIMIT`` at its reset value, which no job reaches.
       ``top/strip_watchdog`` produces the status.
   * - ``status.integrity``
     - The regression never changes a base plane between its write and its read-back.
       ``top/integrity`` produces the status.

Rules that no test checks
-------------------------

* The cases that the specification leaves undefined: a slot rewritten while the engine
  owns it, head moved behind the fetch index, overlapping rings, and inputs of a job that
  overlap the outputs of an earlier job in flight.
* A descriptor slot edited after its read.
* ``BUILD`` and ``BUILD_DIM`` in the configurations other than ``CFG_DEFAULT``.
* The throughput target at NPIPE 4 and 16.

Cover points the top-level tests miss
-------------------------------------

The points below were not hit in the runs behind this plan, which took these top-level
tests in ``CFG_DEFAULT`` or ``CFG_SMALL`` on their first seed (``super_bdelay`` on seed 2):
``smoke``, ``registers``, ``register_rules``, ``modes``, ``supersample``, ``crop_all``,
``reject``, ``random``, ``errors``, ``bp_write_errors``, ``image_write_errors``,
``ecc``, ``ecc_double``, ``lost_events``, ``broken_bursts``, ``lut_reload``,
``integrity``, ``overlap``, ``overlap_wait``, ``strip_watchdog``, ``stage_watchdogs``,
``reset_start``, ``super_abort``, ``super_bdelay``, ``super_crop_cut``, ``super_modes``
and ``super_ss4``.
Every other point was hit by at least one of them. The points that only a slow test hits
are ``ecc_corr_*`` (``top/ecc``), ``ecc_uncorr_*``, ``policy_abort_ecc`` and
``abort_render_ecc`` (``top/ecc_double``), and the fatal timeouts (``top/errors``).

Over every top-level test of one ``make test`` run, only ``fatal_wdog_drain``,
``error_record``, ``vox0_r_stall`` and ``vox1_r_stall`` stayed unhit. The tests added
since hit them: ``top/drain_watchdog`` hits ``fatal_wdog_drain``, ``top/record_errors``
hits ``error_record``, and ``top/ready_stall`` hits ``vox0_r_stall`` and ``vox1_r_stall``.
``top/skip_errors`` hits ``elog_axi_vox1``, and ``top/super_empty``,
``top/super_empty_strict``, ``top/super_rand`` and ``top/super_short_strict`` hit
``ok_super_skip_en``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Point
     - Reason
   * - ``ok_super_skip_en``
     - Only ``top/super_empty``, ``top/super_empty_strict`` and ``top/super_rand`` run
       supervolume jobs with ``skip_en``.
   * - ``elog_axi_vox1``
     - The voxel errors that the tests read back from the log fall on bricks of port 0.
