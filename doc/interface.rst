Mildura-VR interface specification
==================================

Mildura-VR renders volumes by object-order ray casting in shear-warp order, the
algorithm of *The VolumePro Real-Time Ray-Casting System* (sections 2 to 4). You
place render descriptors in a ring in memory and ring a doorbell register. For each
descriptor the engine checks the job, loads its lookup tables if needed, streams the
bricked volume through NPIPE lanes into a base-plane image, warps the base plane into
an RGBA8 image, computes a CRC-32 of the base plane and writes a 32-byte completion
record. Every job ends in exactly one record, and records are written in ring order.

What you can see at the ports and registers of ``mvr_top`` is specified here, fully
enough to write the reference model and the top-level tests without the RTL. The rules
are exact, and wherever two requests can meet on one address or resource the outcome is
given, or the order is stated to be free.

Job flow
--------

A job passes through four stages, and each stage holds one job at a time:

1. Check. The descriptor is read, its fields are checked, the view setup runs, and the
   base plane, image and address ranges are checked against their buffers and the
   permitted window. A job that fails is rejected here, before any other fetch.
2. Load. The job's LUT set is selected, and loaded by DMA into the inactive bank when no
   valid copy is held.
3. Render. The volume is traversed, fetched, interpolated, shaded and composited, and the
   base plane is written. The stage ends when every base-plane write has its response.
4. Warp. The base plane is resampled into the image, and read back in raster order for
   the frame CRC and the integrity check.

The warp of job n therefore runs while job n+1 renders and job n+2 loads. A separate
record queue holds one entry for each job fetched and not yet recorded, and writes the
records strictly in job order. A rejected job leaves its stage at once, an aborted job
once its outstanding reads have returned, and either then waits only in the record queue.

Configuration
-------------

``mvr_top`` takes one parameter of type ``mvr_pkg::cfg_t``. Only the configurations
below are supported, and the BUILD registers report the one that was built.

===============  =======  =======  ========  ========  ==========================
Name             NPIPE    Strip W  MAX_DIM   Default   Use
===============  =======  =======  ========  ========  ==========================
``CFG_DEFAULT``  8        32       512       yes       Product configuration
``CFG_P4_W16``   4        16       512                 Test configuration
``CFG_P8_W64``   8        64       512                 Test configuration
``CFG_P16_W64``  16       64       512                 Test configuration
``CFG_SMALL``    8        32       32                  Supervolume tiling tests
===============  =======  =======  ========  ========  ==========================

All configurations have 16 outstanding bursts per voxel port, a 32-entry reorder
buffer per voxel port, a record queue of 4 entries and up to 8 outstanding bursts on the
shared port. The base plane, the image, the CRC and the record of a job do not depend on
the configuration, so one reference model serves all of them. Only timing, the order of
memory traffic, the cycle count and the ECC event counts differ.

Ports
-----

=================  =========  ===============  ==================================================
Port               Direction  Type             Description
=================  =========  ===============  ==================================================
``clk_i``          input      ``logic``        Clock, 96 MHz target
``rst_ni``         input      ``logic``        Asynchronous reset, active low, released
                                               synchronously
``apb_req_i``      input      ``apb_req_t``    APB4 subordinate request (12-bit address, 32-bit
                                               data)
``apb_rsp_o``      output     ``apb_rsp_t``    APB4 subordinate response
``vox0_req_o``     output     ``axi_req_t``    Voxel read manager, port 0
``vox0_rsp_i``     input      ``axi_rsp_t``    Voxel read manager, port 0
``vox1_req_o``     output     ``axi_req_t``    Voxel read manager, port 1
``vox1_rsp_i``     input      ``axi_rsp_t``    Voxel read manager, port 1
``shr_req_o``      output     ``axi_req_t``    Shared manager (descriptors, LUTs, base plane,
                                               warp, CRC, records)
``shr_rsp_i``      input      ``axi_rsp_t``    Shared manager
``irq_o``          output     ``logic``        Level interrupt, active high
=================  =========  ===============  ==================================================

The bus types are type parameters (``apb_req_t``, ``apb_rsp_t``, ``axi_req_t``,
``axi_rsp_t``) with the defaults in ``mvr_pkg``. The AXI ports are AXI4 with 40-bit
addresses, 128-bit data and 4-bit IDs. There is one clock and one reset, and the APB
port runs on them too.

While ``rst_ni`` is low:

* ``pready`` is 0, so no APB transfer completes, and ``prdata`` and ``pslverr`` are 0.
* The managers drive ``ar_valid``, ``aw_valid`` and ``w_valid`` to 0 and ``r_ready``
  and ``b_ready`` to 0.
* ``irq_o`` is 0.

APB transfers
~~~~~~~~~~~~~

Out of reset the register block inserts no wait states: ``pready`` is 1 in each access
phase. A write takes effect in the cycle after its access phase, and a read returns the
value the register held during the access phase. ``pprot`` is ignored.

A transfer answers ``pslverr`` = 1, changes nothing and reads 0 in these cases:

* the address is not in the register map, or ``paddr[1:0]`` is not 0,
* a write has ``pstrb`` other than ``4'b1111``,
* a write goes to a read-only register,
* a write goes to a locked register (see `Register access rules`_), writes
  ``RING_SIZE`` with 0 or ``RING_HEAD`` with a value not below ``RING_SIZE``, or writes
  ``RING_SIZE`` or ``RING_HEAD`` with any of bits 31:16 set.

A read of the write-only ``ELOG_POP`` returns 0 without an error.

AXI transfers
~~~~~~~~~~~~~

Bursts use ``size`` = 4 (16 bytes), ``burst`` = INCR, ``cache`` = ``4'b0011`` and
``prot`` = ``3'b000``, starts 16-byte aligned and stays within one 4 KiB page. Write
strobes are all ones, except on image writes, where bytes outside the image row are not
strobed. Write data follows the order of the write addresses, and the engine may present
write data before its address.

The voxel ports only read (``aw_valid`` = ``w_valid`` = 0, ``b_ready`` = 1). Each voxel
port keeps up to 16 bursts outstanding, each with its own ID (0 to 15), so the memory may
return them in any order. The shared port uses one ID per client:

==  ===========================  ===================
ID  Client                       Direction
==  ===========================  ===================
0   Descriptor fetch             read, 16 beats
1   LUT DMA                      read
2   Base-plane writes            write
3   Partial-result reads         read (supervolumes)
4   Warp tile fills              read
5   CRC read-back                read
6   Image writes                 write
7   Completion records           write, 2 beats
==  ===========================  ===================

Up to 8 bursts are outstanding on the shared port. The engine accepts read data of
different IDs interleaved on all ports. It may hold ``r_ready`` low, and it holds
``b_ready`` high whenever it is out of reset. Response timing, ready timing and
interleaving do not change a job's image, CRC or record, except for the cycle count.

Registers
---------

All registers are 32 bits wide at the byte offsets below. Bits not listed read 0 and
ignore writes. Access types are RO (read only), RW (read and write), W1C (write 1 to
clear), WC (read only, cleared by a write of any value) and WO (write only, reads 0).
The reset values of ``BUILD`` and ``BUILD_DIM`` follow the configuration, and the values
shown are those of ``CFG_DEFAULT``.

======  ================  ===================  =====  ======  ============  ===========================================
Offset  Register          Field                Bits   Access  Reset         Meaning
======  ================  ===================  =====  ======  ============  ===========================================
0x000   ``ID``            ``id``               31:0   RO      0x4D565201    Block identifier
0x004   ``BUILD``         ``npipe``            7:0    RO      8             Lanes
\                         ``strip_w``          15:8   RO      32            Strip width W in rays
\                         ``rec_depth``        23:16  RO      4             Record queue entries
\                         ``vox_outstanding``  31:24  RO      16            Outstanding bursts per voxel port
0x008   ``BUILD_DIM``     ``max_dim``          15:0   RO      512           Largest dimension of a plain volume
\                         ``version``          31:16  RO      0x0100        Interface version 1.0
0x010   ``CTRL``          ``enable``           0      RW      0             Fetch descriptors while 1
\                         ``abort``            1      WO      0             Writing 1 aborts the job in the render
                                                                            stage
0x014   ``STATUS``        ``idle``             0      RO      1             No job in any stage, record queue empty,
                                                                            no AXI burst outstanding
\                         ``check_busy``       1      RO      0             Check stage holds a job
\                         ``load_busy``        2      RO      0             Load stage holds a job
\                         ``render_busy``      3      RO      0             Render stage holds a job
\                         ``warp_busy``        4      RO      0             Warp stage holds a job
\                         ``fatal``            5      RO      0             ``FATAL`` is not 0
\                         ``recq_count``       11:8   RO      0             Jobs fetched and not yet recorded
0x020   ``RING_BASE_LO``  ``base``             31:8   RW      0             Descriptor ring address bits 31:8
0x024   ``RING_BASE_HI``  ``base``             7:0    RW      0             Descriptor ring address bits 39:32
0x028   ``RING_SIZE``     ``size``             15:0   RW      1             Ring slots, 1 to 65,535
0x02C   ``RING_HEAD``     ``head``             15:0   RW      0             One past the last valid descriptor
                                                                            (doorbell)
0x030   ``RING_TAIL``     ``tail``             15:0   RO      0             Slot of the next record to be written
0x034   ``REC_BASE_LO``   ``base``             31:5   RW      0             Record ring address bits 31:5
0x038   ``REC_BASE_HI``   ``base``             7:0    RW      0             Record ring address bits 39:32
0x040   ``WIN_BASE_LO``   ``base``             31:4   RW      0             Permitted window start, bits 31:4
0x044   ``WIN_BASE_HI``   ``base``             7:0    RW      0             Permitted window start, bits 39:32
0x048   ``WIN_LIMIT_LO``  ``limit``            31:4   RW      0             Permitted window end (exclusive),
                                                                            bits 31:4
0x04C   ``WIN_LIMIT_HI``  ``limit``            7:0    RW      0             Permitted window end, bits 39:32
0x050   ``ABORT_POLICY``  ``abort_ecc``        0      RW      0             Abort a job on an uncorrectable ECC error
\                         ``abort_axi``        1      RW      0             Abort a job on an AXI error response
0x054   ``WDOG_LIMIT``    ``limit``            31:0   RW      0x01000000    Watchdog limit in cycles, 0 disables
0x058   ``RSP_TIMEOUT``   ``limit``            31:0   RW      0x00100000    Response timeout in cycles, 0 disables
0x05C   ``SCRUB_IVAL``    ``interval``         15:0   RW      0x0400        Issue cycles between scrub bubbles,
                                                                            0 disables
0x060   ``IRQ_STATUS``    ``status``           8:0    W1C     0             Interrupt status, see `Interrupts`_
0x064   ``IRQ_ENABLE``    ``enable``           8:0    RW      0             Interrupt enable per status bit
0x068   ``FATAL``         ``source``           3:0    RO      0             First fatal source, sticky until reset
0x06C   ``JOBS_DONE``     ``count``            31:0   RO      0             Records written, wraps at 2\ :sup:`32`
0x070   ``ELOG_COUNT``    ``count``            4:0    RO      0             Error log entries, 0 to 16
0x074   ``ELOG_INFO``     ``job_id``           15:0   RO      0             Job of the oldest entry
\                         ``array``            19:16  RO      0             Source array (``array_id_e``)
\                         ``kind``             21:20  RO      0             1 corrected, 2 uncorrected, 3 AXI error
0x078   ``ELOG_INDEX``    ``index``            31:0   RO      0             RAM word index, or beat address bits
                                                                            35:4 for an AXI error
0x07C   ``ELOG_POP``      (any)                31:0   WO      n/a           Any write removes the oldest entry
0x080   ``ELOG_LOST``     ``count``            31:0   WC      0             Events not logged, saturating
0x084   ``STOP_COUNT``    ``count``            31:0   RO      0             Strips stopped early, wraps at
                                                                            2\ :sup:`32`, see `Early strip stop`_
======  ================  ===================  =====  ======  ============  ===========================================

Register access rules
~~~~~~~~~~~~~~~~~~~~~

The ring and window registers (``RING_BASE_LO``, ``RING_BASE_HI``, ``RING_SIZE``,
``REC_BASE_LO``, ``REC_BASE_HI`` and the four ``WIN_`` registers) are locked while
``CTRL.enable`` is 1 or ``STATUS.idle`` is 0. A write to a locked register is ignored and
answers ``pslverr``. To move the rings or the window, clear ``enable``, wait until
``idle`` reads 1, and write them.

A write to ``RING_SIZE`` also sets ``RING_HEAD``, ``RING_TAIL`` and the internal fetch
index to 0. With the reset value of 1 the ring holds no descriptor, so you must write
``RING_SIZE`` before the first job.

``RING_HEAD`` can be written at any time, with ``enable`` at 0 or 1. Clearing ``enable``
stops the engine from fetching further descriptors. Jobs already fetched run to their
records.

``ABORT_POLICY``, ``WDOG_LIMIT``, ``RSP_TIMEOUT``, ``SCRUB_IVAL`` and ``IRQ_ENABLE`` can be
written at any time and take effect from the next cycle. The policy is applied with the
value it has in the cycle an error is detected, and the timers compare their counts with
the current limits.

Writing 1 to ``CTRL.abort`` aborts the job that holds the render stage in the cycle the
write takes effect, as described under `Aborts`_. Writing 0 has no effect. With no job in the render stage the write has no effect. Jobs
in the check, load and warp stages are not affected. A soft abort does not change
``enable``.

Descriptor and record rings
---------------------------

The descriptor ring has ``RING_SIZE`` slots of 256 bytes at ``RING_BASE``, so slot *i*
starts at ``RING_BASE + 256 * i``. The record ring has the same number of 32-byte slots
at ``REC_BASE``, and the record of the job in descriptor slot *i* is written to
``REC_BASE + 32 * i``. Indices run modulo ``RING_SIZE``.

Three indices describe the ring:

* ``RING_HEAD`` (written by you) is one past the last valid descriptor.
* ``RING_TAIL`` (written by the engine) is the slot of the next record to be written.
* The fetch index F, internal, is the next slot the engine will read. It lies between
  tail and head, so slots tail to F-1 are in flight and slots F to head-1 are waiting.

The ring is empty when head equals tail and full when head + 1 equals tail modulo
``RING_SIZE``, so it holds at most ``RING_SIZE`` - 1 descriptors. To submit a job, write
the descriptor into slot head, make sure the write has reached memory, and write head + 1
(modulo ``RING_SIZE``) to ``RING_HEAD``. You may advance head by several slots in one
write.

The engine reads slot F, as one 16-beat burst with ID 0, when all of these hold:
``enable`` is 1, F differs from head, the check stage is free, the record queue has a
free entry, and ``FATAL`` is 0. It reads each slot once per pass and does not read a slot
at or beyond head. The new value of ``RING_HEAD`` is seen from the cycle after its write.

Slots tail to head-1 belong to the engine. You must not rewrite such a slot before its
record has been written, that is before ``RING_TAIL`` has moved past it. You must also
not move head backwards past F. The engine does not detect either case. It would read
the stale or new contents in an order that is not defined, and with head behind F it
would fetch on round the ring until it reaches head.

The engine writes each record as one 2-beat burst with ID 7. When the record's write
response arrives, ``RING_TAIL`` advances by one, and a cycle later ``JOBS_DONE``
increments and the job's interrupt status bits are set. An error response on a record write
is logged and raises ``IRQ_AXI_ERROR``, and the tail still advances, because the record
cannot be repeated. A record slot is rewritten only when its descriptor slot is used
again, so you must read each record before you reuse its descriptor slot.

The descriptor ring and the record ring must not overlap each other or any buffer that a
job names. The check stage rejects a job whose image or base plane overlaps either ring
(see `Checks`_), but it does not check the rings against each other, against the
buffers that are only read, or against the permitted window.

Descriptor
----------

A descriptor is 256 bytes, 64 little-endian 32-bit words. Words and bits not listed are
reserved. Bits 31:30 of word 0 and bits 31:24 of word 1 must be 0, or the job is
rejected. Other reserved bits and words are ignored. Addresses are 40 bits, with bits
31:0 in the low word and bits 39:32 in bits 7:0 of the high word, and bits 31:8 of the
high word must be 0.

=====  =================  ======  ===============================================================
Word   Field              Bits    Meaning
=====  =================  ======  ===============================================================
0      ``job_id``         15:0    Copied into the record
\      ``format``         17:16   Voxel format: 0 u8, 1 u12, 2 u16
\      ``mode``           19:18   0 composite, 1 MIP, 2 MinIP
\      ``ss_log2``        21:20   Samples per slice SS = 1, 2 or 4 for 0, 1, 2
\      ``reload``         22      Load the LUT set even when a valid copy is held
\      ``skip_en``        23      Skip bricks that the occupancy bitmap marks empty
\      ``term_skip``      24      Skip blocks whose rays are all opaque
\      ``crop``           26:25   0 off, 1 keep inside the slab, 2 keep outside the slab
\      ``cut``            28:27   0 off, 1 keep between the planes, 2 keep outside them
\      ``supervolume``    29      Tile the volume into subvolumes
1      ``lut_set``        7:0     LUT set ID (the tag of a loaded set)
\      ``threshold``      19:8    Opacity threshold, compared with A[15:4]
\      ``gm_shift``       23:20   Gradient magnitude shift for the GM LUT index
2      ``nx``             11:0    Dimension along object x
\      ``ny``             27:16   Dimension along object y
3      ``nz``             11:0    Dimension along object z
4      ``win_lo``         15:0    Window offset, unsigned
\      ``win_scale``      31:16   Window scale, unsigned
5      ``win_shift``      4:0     Window shift
6-7    volume base        40 b    128-byte aligned (u12, u16) or 64-byte aligned (u8)
8-9    bitmap base        40 b    Occupancy bitmap, 16-byte aligned
10-11  LUT image base     40 b    LUT image, 16-byte aligned
12-13  base-plane base    40 b    16-byte aligned
14     base-plane pitch   31:0    Bytes from one base-plane row to the next, a multiple of 16
15     base-plane size    31:0    Bytes available at the base-plane address
16-17  image base         40 b    RGBA8 image, 16-byte aligned
18     ``width``          15:0    Image width in pixels
\      ``height``         31:16   Image height in pixels
19     image pitch        31:0    Bytes from one image row to the next, a multiple of 16
20-31  M[r][c]            31:0    View matrix, word 20 + 4r + c, signed Q15.16
                                  (row r: 0 image x, 1 image y, 2 depth, column c: 0 object x, 1 object y,
                                  2 object z, 3 translation)
32     ``ke``             11:0    Emissive coefficient, unsigned 12-bit
\      ``kd``             27:16   Diffuse coefficient, unsigned 12-bit
33     ``ks``             11:0    Specular coefficient, unsigned 12-bit
34     specular colour    23:0    R 7:0, G 15:8, B 23:16
36     crop x             31:0    lo 15:0, hi 31:16, signed Q12.4, along object x
37     crop y             31:0    Same along object y
38     crop z             31:0    Same along object z
40     ``a``              15:0    Cut plane normal along object x, signed Q1.14
\      ``b``              31:16   Cut plane normal along object y, signed Q1.14
41     ``c``              15:0    Cut plane normal along object z, signed Q1.14
42     ``d_near``         31:0    Near cut distance, signed Q14.18
43     ``d_far``          31:0    Far cut distance, signed Q14.18
=====  =================  ======  ===============================================================

The descriptor is read once, before the job starts, and the engine works from its own
copy. Changing the slot afterwards has no effect on the job.

Checks
~~~~~~

The check stage tests the descriptor in the order below and rejects the job with the
first failing status. A rejected job issues no request other than its descriptor read and
its record. It does not change the LUT sets.

=====  ======================  ==============================================================
Order  Status                  Rejected when
=====  ======================  ==============================================================
1      ``ST_REJ_DESC_ERR``     Any beat of the descriptor read returned SLVERR or DECERR
2      ``ST_REJ_RESERVED``     Word 0 bits 31:30 or word 1 bits 31:24 are not 0
3      ``ST_REJ_FORMAT``       ``format``, ``mode``, ``crop`` or ``cut`` is 3
4      ``ST_REJ_SS``           ``ss_log2`` is 3
5      ``ST_REJ_DIMS``         ``nx``, ``ny`` or ``nz`` is 0 or above MAX_DIM, or above
                               2,048 with ``supervolume``
6      ``ST_REJ_ALIGN``        The volume, LUT image, base-plane or image address, either
                               pitch, or with ``skip_en`` the bitmap address, is not aligned
                               as listed
7      ``ST_REJ_RANGE``        The high word of the volume, bitmap (also without
                               ``skip_en``), LUT image, base-plane or image address has a bit
                               of 31:8 set, or the volume, bitmap, LUT image or base-plane
                               buffer lies partly or wholly outside the window
8      ``ST_REJ_VIEW``         An entry of the 3x3 part of M has bits 31:23 not all equal
                               (magnitude 128 or more), the view direction is zero, or the
                               inverse warp does not fit its format (see `View setup`_)
9      ``ST_REJ_FIT``          The base-plane pitch is below 16 * ceil(BW / 2), or pitch * BH
                               exceeds the base-plane size, or a supervolume job overflows
                               the accumulator ring in short tiles (see `Short tiles`_)
10     ``ST_REJ_DIMS``         The image width or height is 0
11     ``ST_REJ_FIT``          4 * width exceeds the image pitch
12     ``ST_REJ_RANGE``        The image lies partly or wholly outside the window
13     ``ST_REJ_OVERLAP``      The image or the base-plane buffer overlaps another region of
                               the job or one of the rings (see below)
=====  ======================  ==============================================================

A region [a, a + n) lies inside the window when a >= ``WIN_BASE`` and a + n <=
``WIN_LIMIT``, computed without wrap. The window resets to empty, so all jobs are
rejected with ``ST_REJ_RANGE`` until you program it. The regions are:

=================  ===================  ======================================================
Region             Start                Bytes
=================  ===================  ======================================================
Volume             volume base          BXP * BY * BZ * brick bytes (see `Volume bricks`_)
Bitmap             bitmap base          16 * ceil(BX * BY * BZ / 128), only with ``skip_en``
LUT image          LUT image base       41,984, always
Base plane         base-plane base      base-plane buffer size (word 15)
Image              image base           image pitch * height
Descriptor ring    ``RING_BASE``        256 * ``RING_SIZE``
Record ring        ``REC_BASE``         32 * ``RING_SIZE``
=================  ===================  ======================================================

The two rings take part only in the overlap check. Two regions [a, a + n) and [b, b + m)
overlap when a < b + m and b < a + n, so regions that touch do not overlap. The job is
rejected with ``ST_REJ_OVERLAP`` when the image overlaps the base plane, or when the image
or the base plane overlaps the volume, the bitmap (only with ``skip_en``), the LUT image,
the descriptor ring or the record ring. Overlaps among the volume, the bitmap, the LUT
image and the rings are not checked.

Completion record
-----------------

A record is 32 bytes, eight little-endian words, in the layout of ``mvr_pkg::record_t``.

====  ================  =====  ===================================================================
Word  Field             Bits   Meaning
====  ================  =====  ===================================================================
0     ``job_id``        15:0   From descriptor word 0, or 0 when the first descriptor beat failed
\     ``status``        23:16  Status code
\     ``flags``         31:24  Bit 0: the job loaded its LUT set (0 for a job aborted during
                               its load). Bit 1: a taken sample or a used LUT or accumulator
                               word was poisoned.
1     ``corrected``     31:0   Corrected ECC reads of the job, saturating
2     ``uncorrected``   31:0   Uncorrectable ECC reads and AXI error responses of the job,
                               saturating
3     ``crc``           31:0   Frame CRC-32 of the base plane, 0 when rejected or aborted
4, 5  ``cycles``        63:0   Cycle count, low word first
6     ``bp_width``      15:0   Base-plane width BW
\     ``bp_height``     31:16  Base-plane height BH
7     reserved          31:0   0
====  ================  =====  ===================================================================

The cycle count is the number of cycles from the handshake of the descriptor read
address to the first cycle in which the record's write address is valid. A rejected job
has ``crc`` and ``flags`` at 0, and its ``corrected`` and ``uncorrected`` counts hold only
the record queue's own ECC reads of its entry. Its
``bp_width`` and ``bp_height`` give the base-plane size of the view setup when the job is
rejected with ``ST_REJ_FIT`` or ``ST_REJ_RANGE`` by check 9, 11 or 12, which follow the
view setup. They are 0 for the other rejections, ``ST_REJ_RANGE`` of check 7 included.
An aborted job has ``bp_width`` and ``bp_height`` at 0.

=========  ====================  ==================================================================
Code       Status                Meaning
=========  ====================  ==================================================================
0x00       ``ST_OK``             Rendered and warped, no uncorrectable error, signature matched
0x01       ``ST_ERROR``          Completed, but an uncorrectable ECC error or an AXI error
                                 response occurred in the job
0x02       ``ST_ABORTED``        Aborted by the policy or by ``CTRL.abort``
0x03       ``ST_WATCHDOG``       Aborted because a strip exceeded ``WDOG_LIMIT``
0x04       ``ST_INTEGRITY``      Completed, but the base plane read back does not match the
                                 write signature
0x10-0x19  ``ST_REJ_*``          Rejected by the check stage (see `Checks`_)
=========  ====================  ==================================================================

When several apply to a job that was not rejected, the status is the first of
``ST_WATCHDOG``, ``ST_ABORTED``, ``ST_ERROR``, ``ST_INTEGRITY`` and ``ST_OK`` that holds.

Memory layouts
--------------

All multi-byte values in memory are little-endian.

Volume bricks
~~~~~~~~~~~~~

The volume is stored as bricks of 4x4x4 voxels in object axes. The brick grid is
BX = ceil(NX / 4), BY = ceil(NY / 4) and BZ = ceil(NZ / 4), and each brick row is padded to
BXP = 8 * ceil(BX / 8) slots. A brick is 64 bytes for u8 volumes and 128 bytes for u12
and u16 volumes. Object voxel (X, Y, Z) lies in brick (bx, by, bz) = (X >> 2, Y >> 2,
Z >> 2) at voxel (i, j, k) = (X & 3, Y & 3, Z & 3). Neighbouring bricks along any axis
fall in different slots modulo 8, which the memory maps to different banks, as in *The
VolumePro Real-Time Ray-Casting System* (section 5).

::

    slot          = (bx & ~7) | ((bx + by + bz) & 7)
    brick address = volume_base + ((bz * BY + by) * BXP + slot) * brick_bytes
    voxel offset  = (i + 4 * j + 16 * k) * voxel_bytes      (1 for u8, 2 otherwise)
    voxel port    = slot & 1

Each brick is read as one burst (4 beats for u8, 8 beats otherwise) on the voxel port
given by its slot. A u12 voxel is the low 12 bits of its 16-bit container, and the upper
4 bits are ignored. Voxels of a partial brick beyond the volume edge and unused slots of
a padded row are not used, so their contents do not matter.

Occupancy bitmap
~~~~~~~~~~~~~~~~

The bitmap holds one bit per brick in unskewed order, bit b = bx + BX * (by + BY * bz) at
bit (b & 7) of byte (b >> 3). A bit of 1 marks a brick that holds visible voxels. You
build the bitmap, and you should dilate it by one brick so that no visible sample is
skipped. The engine reads it through voxel port 0, in whole 16-byte beats, and only when
``skip_en`` is 1.

LUT image
~~~~~~~~~

The LUT image is 41,984 bytes at the LUT image base and holds the three tables of one
set. Bits of an entry not listed are ignored.

=============  ======  =======  =====  ==============================================
Table          Offset  Entries  Bytes  Entry fields
=============  ======  =======  =====  ==============================================
Colour         0       4,096    8      R 7:0, G 15:8, B 23:16, alpha 35:24
GM             32,768  256      8      Gd 11:0, Gs 23:12, Ga 35:24
Reflectance    34,816  1,734    4      Id 11:0, Is 27:16
=============  ======  =======  =====  ==============================================

Reflectance entry E[f][i][j] of face f (0 to 5) and grid point (i, j) (0 to 16 each) is
entry f * 289 + i * 17 + j. The reflectance table is followed by 232 bytes of padding,
which the DMA reads and ignores.

Base plane
~~~~~~~~~~

Base-plane pixel (u, v), for 0 <= u < BW and 0 <= v < BH, is 8 bytes at
``bp_base + v * pitch + 8 * u``: R in bits 15:0, G in 31:16, B in 47:32 and A in 63:48,
each unsigned 12.4 with 1.0 = 0xFFF0. Each row is written in ceil(BW / 2) full 16-byte
beats. When BW is odd, the 8 bytes after the last pixel of each row are written as 0.
Bytes beyond 16 * ceil(BW / 2) in a row are not written.

In a plain job every base-plane beat is written exactly once. In a supervolume job every
beat is first cleared to 0, and then written once more for each time it is read as a
partial result.

Image
~~~~~

Image pixel (i, j), for 0 <= i < width and 0 <= j < height, is 4 bytes at
``image_base + j * image_pitch + 4 * i``, with R in byte 0, G in byte 1, B in byte 2 and
A in byte 3. Each pixel of the image is written once by a job that completes its warp.
Bytes beyond 4 * width in a row are not written.

Rendering rules
---------------

The rules below define the base plane bit for bit. The reference model implements them
as written, and the accuracy limits of `Performance and accuracy`_ compare them with a
floating-point renderer of the same algorithm.

Notation
~~~~~~~~

All values are integers, and a Q-format value is written as its raw integer (a Q.28
value v stands for v / 2\ :sup:`28`). Arithmetic is exact, with no overflow, unless a
rule rounds. ``a >> n`` is floor(a / 2\ :sup:`n`), so it is an arithmetic shift for
negative a. ``trunc(a / b)`` rounds toward zero and ``floor(a / b)`` toward minus
infinity. ``clamp(a, lo, hi)`` limits a to [lo, hi].

Object axes are X, Y and Z, with dimensions NX, NY and NZ from the descriptor. The view
setup maps them to the permuted axes x, y and z, with dimensions Nx, Ny and Nz. The slice
axis is z, y runs along the beams within a slice, and x runs across the strips.

View setup
~~~~~~~~~~

Let M[r][c] be the matrix entries (Q15.16), and let r0, r1 and r2 be the 3x3 parts of the
rows (image x, image y and depth). The view direction d is their cross product, formed
exactly in Q30.32 and turned toward increasing depth::

    dX = M[0][1] * M[1][2] - M[0][2] * M[1][1]
    dY = M[0][2] * M[1][0] - M[0][0] * M[1][2]
    dZ = M[0][0] * M[1][1] - M[0][1] * M[1][0]
    if dX * M[2][0] + dY * M[2][1] + dZ * M[2][2] < 0:  d = -d
    if d == 0:  reject with ST_REJ_VIEW

The major axis k is Z when \|dZ\| >= \|dX\| and \|dZ\| >= \|dY\|, else Y when
\|dY\| >= \|dX\|, else X. It becomes the slice axis, and the axes are permuted cyclically:

====  ====  ====  ====
k     x     y     z
====  ====  ====  ====
Z     X     Y     Z
X     Y     Z     X
Y     Z     X     Y
====  ====  ====  ====

The dimensions and the components of d (dx, dy, dz) are permuted the same way. Slices
are walked front to back::

    dir_neg  = (dz < 0)
    sgn      = dir_neg ? -1 : +1
    z_front  = dir_neg ? Nz - 1 : 0
    sx       = trunc(dx * 2^24 / |dz|)                  Q1.24, |sx| <= 2^24
    sy       = trunc(dy * 2^24 / |dz|)
    SS       = 1 << ss_log2
    P        = SS * Nz                                  planes m = 0 .. P-1
    W(m)     = (2m + 1 - SS) * 2^27 / SS                step from the front, Q.28
    Ax(m)    = sx * 8 * (2m + 1 - SS) / SS              shear offset, Q.28
    Ay(m)    = sy * 8 * (2m + 1 - SS) / SS
    X0       = -2^27 - max(Ax(0), Ax(P-1))              base-plane origin, Q.28
    Y0       = -2^27 - max(Ay(0), Ay(P-1))
    BW       = Nx + ceil(|Ax(P-1) - Ax(0)| / 2^28)      base-plane size
    BH       = Ny + ceil(|Ay(P-1) - Ay(0)| / 2^28)
    Fx(m)    = X0 + Ax(m)
    Fy(m)    = Y0 + Ay(m)

The divisions in W, Ax and Ay are exact. Successive planes differ by Ax(m+1) - Ax(m) =
16 * sx / SS, so an accumulator started at Ax(0) gives the same values. Dividing by
\|dz\| and walking in the sgn direction keeps the shear correct when the slices run
against the object axis.

The image position of base-plane pixel (u, v) is::

    (Xi, Yi) = A * (u + X0, v + Y0) + mz * z_front + t

with A the 2x2 matrix of rows 0 and 1 and the columns of the object axes that became x
and y, mz the column of the object axis that became z (rows 0 and 1), and t the
translation (rows 0 and 1). The warp uses the inverse of this map in fixed point, with
A00 .. A11, mz and t as raw Q.16 integers and X0, Y0 as raw Q.28::

    det   = A00 * A11 - A01 * A10                       Q.32, equal to +-dz, never 0
    I00   = trunc( A11 * 2^32 / det)                    Q15.16
    I01   = trunc(-A01 * 2^32 / det)
    I10   = trunc(-A10 * 2^32 / det)
    I11   = trunc( A00 * 2^32 / det)
    c0    = A00 * X0 + A01 * Y0 + (mz0 * z_front + t0) * 2^28         Q.44
    c1    = A10 * X0 + A11 * Y0 + (mz1 * z_front + t1) * 2^28
    Tx    = trunc(-(A11 * c0 - A01 * c1) / (2^12 * det))               Q31.16
    Ty    = trunc(-(A00 * c1 - A10 * c0) / (2^12 * det))

The job is rejected with ``ST_REJ_VIEW`` when any of I00 .. I11 has a magnitude of
2\ :sup:`31` or more, or Tx or Ty one of 2\ :sup:`47` or more.

Samples
~~~~~~~

A ray starts at each base-plane pixel (u, v), and it meets plane m at::

    x = u * 2^28 + Fx(m)          Q.28
    y = v * 2^28 + Fy(m)
    w = W(m)

The sample exists when -2\ :sup:`27` <= x < Nx * 2\ :sup:`28` - 2\ :sup:`27` and the
same holds for y with Ny. All planes lie within the volume along w. Each plane therefore
holds exactly Nx * Ny samples, and a job holds SS * NX * NY * NZ. The sample's position
in the permuted axes is (x, y, z_front * 2\ :sup:`28` + sgn * w), and its object position
(pX, pY, pZ) in Q.28 follows by undoing the permutation.

Voxels are normalised to 16 bits: a u8 voxel is shifted left by 8, a u12 voxel (the low
12 bits of its container) is shifted left by 4, and a u16 voxel is used as it is. A voxel
of a poisoned brick reads as 0.

Trilinear interpolation
~~~~~~~~~~~~~~~~~~~~~~~

Interpolation keeps 8 fraction bits. The fine sample Sf (unsigned Q16.8, 24 bits) feeds
the gradients, and the sample S, its top 16 bits, feeds classification::

    ix = x >> 28      fx = (x >> 16) & 0xFFF
    iy = y >> 28      fy = (y >> 16) & 0xFFF
    iw = w >> 28      fw = (w >> 16) & 0xFFF
    V(a, b, c) = normalised voxel at permuted (ix + a, iy + b, z_front + sgn * (iw + c)),
                 each object coordinate clamped to [0, N - 1] of its axis
    first(p, q, f) = (p << 8) + (((q - p) * f + 8) >> 4)
    lerp(p, q, f)  = p + (((q - p) * f + 2048) >> 12)
    c00 = first(V(0,0,0), V(1,0,0), fx)    c10 = first(V(0,1,0), V(1,1,0), fx)
    c01 = first(V(0,0,1), V(1,0,1), fx)    c11 = first(V(0,1,1), V(1,1,1), fx)
    c0  = lerp(c00, c10, fy)               c1  = lerp(c01, c11, fy)
    Sf  = lerp(c0, c1, fw)                 Q16.8, 0 .. 2^24 - 256
    S   = Sf >> 8                          16 bits

The voxels in ``first`` are 16-bit integers, and c00 .. c11, c0, c1 and Sf are Q16.8
values in 24 bits. Every intermediate value lies between the two values it interpolates,
so none leaves that range. Note that S is truncated, not rounded.

Gradients
~~~~~~~~~

Gradients are central differences of fine samples, and each component is twice the
derivative in units of 1/256 of a sample step (Q.8). Let Sf(u, v, m) be the fine sample
of ray (u, v) on plane m. A neighbour that does not exist, including plane -1 and
plane P, is replaced by the centre's Sf(u, v, m). Neighbours are used whatever their
crop, cut, skip or threshold state::

    gx = Sf(u+1, v, m) - Sf(u-1, v, m)                     25 bits signed
    gy = Sf(u, v+1, m) - Sf(u, v-1, m)
    gw = (Sf(u, v, m+1) - Sf(u, v, m-1)) * SS              27 bits signed
    gz = gw - ((sx * gx + 2^23) >> 24) - ((sy * gy + 2^23) >> 24)
    if dir_neg:  gz = -gz                                  28 bits signed

Planes lie 1/SS of a step apart, so the factor SS gives gw the scale of gx and gy.
Undoing the permutation gives (gX, gY, gZ) in object axes, each of magnitude below
3 * 2\ :sup:`25`. The magnitude is taken from the components rounded to whole sample
steps::

    hK       = (|gK| + 128) >> 8          for K in X, Y, Z, 19 bits unsigned
    mag      = floor(sqrt(hX^2 + hY^2 + hZ^2))
    gm_index = min(255, mag >> gm_shift)

The cube-map index of `Reflectance`_ takes the Q.8 components (gX, gY, gZ) themselves,
so the face and the quotients follow a gradient of less than one sample step. A gradient
is zero only when all three Q.8 components are 0.

Reflectance
~~~~~~~~~~~

The reflectance LUT is a cube map with 17x17 grid points per face, read with bilinear
weights. The face axis K is Z when \|gZ\| >= \|gX\| and \|gZ\| >= \|gY\|, else Y when
\|gY\| >= \|gX\|, else X. With K numbered 0 (X), 1 (Y) and 2 (Z), the face is
f = 2K + (g_K < 0 ? 1 : 0). The minor pair (a, b) is (gY, gZ) for K = X, (gZ, gX) for
K = Y and (gX, gY) for K = Z::

    qa  = floor((a + |g_K|) * 512 / |g_K|)             0 .. 1024, Q4.6
    qb  = floor((b + |g_K|) * 512 / |g_K|)
    if gX = gY = gZ = 0:  f = 4, qa = qb = 512
    ia  = min(qa >> 6, 15)      fa = qa - 64 * ia      (0 .. 64)
    ib  = min(qb >> 6, 15)      fb = qb - 64 * ib
    Eij = E[f][ia + i][ib + j]  for i, j in {0, 1}
    Id  = (((E00.Id * (64 - fa) + E10.Id * fa) * (64 - fb)
          + (E01.Id * (64 - fa) + E11.Id * fa) * fb) + 2048) >> 12
    Is  = the same with the Is fields

Classification and lighting
~~~~~~~~~~~~~~~~~~~~~~~~~~~

::

    index  = clamp(((S - win_lo) * win_scale) >> win_shift, 0, 4095)
    R8, G8, B8, alpha = ColourLUT[index]
    Gd, Gs, Ga        = GMLUT[gm_index]
    c12    = (c8 << 4) | (c8 >> 4)              for R, G, B and the specular colour
    a      = (alpha * Ga + 2048) >> 12
    dg     = (Id * Gd + 2048) >> 12
    f      = ke + ((kd * dg + 2048) >> 12)
    sg     = (Is * Gs + 2048) >> 12
    sp     = (ks * sg + 2048) >> 12
    lit_c  = min(4095, ((f * c12 + 2048) >> 12) + ((sp * spec12 + 2048) >> 12))
                                                per channel R, G, B

Crop slab and cut plane
~~~~~~~~~~~~~~~~~~~~~~~

Both act on the sample's object position (pX, pY, pZ) in Q.28. The sample lies inside
the crop slab when lo_K * 2\ :sup:`24` <= pK <= hi_K * 2\ :sup:`24` for all three axes K.
``CROP_INSIDE`` removes samples outside the slab, and ``CROP_OUTSIDE`` removes samples
inside it. For the cut plane::

    qK = pK >> 24                               per object axis, Q.4
    D  = a * qX + b * qY + c * qZ               Q.18, exact

``CUT_BETWEEN`` removes samples unless d_near <= D <= d_far, and ``CUT_OUTSIDE`` removes
samples for which d_near <= D <= d_far. A removed sample is not taken, in every mode.

Empty-brick skipping and poisoning
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The footprint of a sample is the 4x4x4 voxels V(a, b, c) for a, b and c in -1 .. 2,
after clamping. It contains all voxels that the sample and its gradient read. With
``skip_en``, a sample is not taken when any footprint voxel lies in a brick whose bitmap
bit is 0. Such bricks are not fetched.

A brick is poisoned when its burst returned SLVERR or DECERR on any beat, or when an
uncorrectable ECC error hit its voxels on chip. A sample whose footprint meets a poisoned
brick is still taken (when the other rules allow) with the poisoned voxels read as 0, and
it is marked poisoned. A poisoned sample sets record flag bit 1.

A sample is taken when it exists, is not skipped, is not removed by crop or cut, and, in
composite mode, its ray has A[15:4] < ``threshold``.

The footprint of a sample can reach one brick row or layer past the block that issues
it, so with ``skip_en`` a block's footprint occupancy covers the block's bricks and the
bricks in the same x window of the eight neighbouring brick rows and layers that lie in
the volume. This includes the apron rows and layers of a subvolume strip, which lie
outside its tile but inside the volume. Only the block's own bricks are fetched.

The fetch walks only the block's own bricks, one a cycle with or without ``skip_en``. It
looks up each brick's bit together with the bits of the eight bricks in the same column
of the neighbouring brick rows and layers, and the nine bits reach the slice buffer with
the brick, so a neighbour costs no cycle of its own. A neighbour outside the volume is
not looked up and counts as occupied, so no line outside the bitmap region is read. A
brick that is later skipped for opacity is looked up all the same.

The bitmap is read in whole 16-byte lines into a line buffer of 32 lines, each tagged by
its line number. A lookup whose lines are all in the buffer takes one cycle. For each
line that is missing, the brick waits one cycle while the read is issued, and then waits
in a queue of up to 32 bricks for the data, so later bricks can look up and issue their
own reads meanwhile. A line read takes any port 0 ID that the reorder buffer neither
holds nor takes next, so up to 16 line reads can be outstanding.

A missing line replaces the line allocated longest ago, passing over the lines of the
brick being looked up. When that line is still needed by a waiting brick or its read is
outstanding, the lookup waits until it is free rather than choose another. The lines in
the buffer, and with them the line reads and their error counts, therefore depend only
on the order of the lookups and not on response timing. When the first brick of a new
strip (a new strip sequence number) arrives, every tag is forgotten, so that later
lookups hit only lines read for the new strip. The data of lines still needed by
waiting bricks of the older strip is kept for them until they leave. An abort drops the
waiting bricks and forgets every line once its reads have drained.

A line is read once per strip as long as it stays in the buffer between its uses. The
walk visits the brick rows of a layer in turn, and each block needs its columns in the
three rows and three layers around it. A block's window holds up to (W + 14) / 4 columns
(11 at W = 32, 19 at W = 64):

==========  ==================================  ==================================
Major axis  Lines kept from block to block      Each line read once per strip
            while                               while
==========  ==================================  ==================================
Z           Always (at most 18 lines)           Three layers fit in 32 lines
                                                (BX * BY <= 1,280)
X           Four rows of the window fit         The window's lines of every row of
            (BX <= 64 at W = 32, BX <= 32 at    the strip fit, which holds only
            W = 64)                             for very small volumes
Y           The window's lines fit (BX <= 62    As from block to block
            at W = 32). At W = 64 the lines
            can exceed 32 at any BX where a
            column's three layers straddle a
            line, as in whole layers of
            power-of-two volumes
==========  ==================================  ==================================

Where the lines do not fit, a line is read again for each block or layer that needs it,
and with major axis X or Y and BX >= 128 every lookup misses. An erroring bitmap beat is
counted and logged once for each read of its line, and every lookup that hits that line
takes the error. A bitmap error on a neighbouring row's line makes its bricks count as
occupied for the footprint, as it does for the bricks that are fetched.

Each line of the buffer is one SECDED word of 137 bits (128 data bits and 9 check
bits), written when its beat arrives. A brick reads the words of its lines in the cycle
it is first offered at the lookup's output, and it keeps what it read until it is taken,
so a bit that flips while it waits is seen by the next brick that reads the line. Each of
the nine bits it needs is one read of the word that holds it, so one brick can read a
word several times. A corrected read uses the corrected bit. An
uncorrectable read is taken as a bitmap error on that bit: a brick whose own bit is read
uncorrectably is fetched as if its bit were 1 and poisoned, and a neighbour read
uncorrectably counts as occupied. The reads are counted and logged as ``ARR_BITMAP`` with
the buffer line (0 to 31) as the index. When several of a brick's reads report in one
cycle, the lowest of the nine bits in ``neighbours_t`` is logged. The events
belong to the job in the render stage, which is the job of the brick that reads. The
tags and the wait queue are flops without SECDED, as are the other small buffers of the
fetch.

The lines are not scrubbed, but a corrected read writes the corrected word back into its
line, so a single-bit error in a line counts exactly one corrected event:

* The event is counted in the record of the job of the first brick that reads the word
  after the error, and logged once with that job and the line.
* When several of that brick's nine reads fall on the word, they count as this one event.
* A brick that reads the line later, also in the very next cycle, reads the corrected
  word and counts nothing.
* A line that is filled again, or replaced by another line, before the word is read
  counts nothing, because the fill writes the whole word.
* A write-back never overwrites a fill that arrives with or after the read, so a line
  always holds the data of its latest fill.
* An uncorrectable word is not written back. It stays in the line, and every read of it
  counts as above until the line is filled again.
* An abort after the read does not take back the event, which stays counted in the
  aborted job's record. An abort forgets every line and a reset leaves none valid, so a
  write-back dropped by either reaches no later lookup, and the next job counts no event
  from the word.

A sample's footprint can meet a brick of the next layer before that brick's block is
read, so the compositor keeps a need map of the next-layer bricks that the footprints of
taken samples meet, and checks the poisoned bricks of each block against it. The map is
cleared at every strip end, job end and abort. It has two planes, one for each parity of
the layer index bz, and a plane holds one layer at a time: samples or a block report of
another layer of the same parity clear the plane first. A plane holds one SECDED word
for each brick row r = by - by0 + 1, where by0 is the first brick row of the subvolume
(0 in a plain job), so rows 0 and MAX_DIM / 4 + 1 are the apron rows. A word has one data
bit for each brick column bx modulo 16 (modulo 32 at W = 64), with 6 check bits (7 at
W = 64). Each plane keeps its even and odd rows in separate banks of MAX_DIM / 8 + 1
words. At MAX_DIM 512 a bank holds 1,430 bits at W = 16 and 32 and 2,535 bits at
W = 64, and the map holds 5,720 and 10,140 bits.

The taken samples of a group read and write the words of the one or two brick rows that
their footprints meet in the next layer, and a block report reads the word of its brick
row as it was before the samples of the same slot wrote it. A word of a plane that is
cleared in the same cycle is not read. The reads are counted and logged as ``ARR_ACCUM``
(see `Error log`_) for the job in the render stage, and a word that the samples and the
report of one slot both read counts once:

* A corrected read uses the corrected word, and the word is written back corrected,
  with the samples' bits when samples read it. A single-bit error therefore counts
  exactly one corrected event, at the first read after it, and none when the word is
  cleared before it is read.
* An uncorrectable read is used as 0 and written back the same way, so it also counts
  once. It sets record flag bit 1 of the job, because the needs that the word held are
  lost, and it changes nothing else: the base plane and the CRC are those of the job
  without the error.

Compositing
~~~~~~~~~~~

Each ray keeps R, G, B and A accumulators of 16 bits in unsigned 12.4 (1.0 = 0xFFF0),
starting at 0 and updated with its taken samples in plane order m = 0 to P-1.

Composite mode::

    if A[15:4] >= threshold:  the sample is not taken
    t   = 0xFFF0 - A
    wa  = (t * a + 2048) >> 12
    C   = C + ((wa * lit_c + 2048) >> 12)       for C in R, G, B
    A   = A + wa

MIP mode keeps the largest index, with V = R >> 4. For each taken sample, when A = 0
(no sample yet) or index > V, it sets R = G = B = index << 4 and A = 0xFFF0. MinIP is
the same with index < V. The strict comparison keeps the front-most sample on a tie.

The pixel stored for ray (u, v) is the final (R, G, B, A). A ray that took no sample
stores zero. Alpha does not decrease along a ray and stays at or below 0xFFF0.

Opacity skipping
~~~~~~~~~~~~~~~~

With ``term_skip``, the engine skips a block of voxels when every ray that any sample
reading those voxels feeds has reached the threshold. This does not change the base plane
or the CRC. It can only remove voxel reads, so an error on a brick that is no longer
read does not occur. The opaque flags behind it carry a strip sequence number that
continues across jobs and subvolumes, and they are cleared when their accumulator row
drains or the job aborts, so a flag does not outlive its strip.

Opacity skipping acts only in composite mode. The compositor keeps, for each accumulator
row, one flag for each ray of the strip. A ray's flag is set when it has A[15:4] >=
``threshold`` or lies at u >= BW. The flags of a row are stored with the strip sequence
number in the opacity sequence RAM, which is counted and logged as ``ARR_ACCUM`` and is
read only for a row that has been written in its current strip.

The fetch decides for each brick of a block. Let m_a = pm_first - SS and m_b = pm_last +
SS be the block's planes widened by one step on each side, because a sample's footprint
reaches one step past its interpolation cell. A brick at brick row by and brick column bx
can feed the beams and rays::

    v = 4 * by - 2 - max(floor(Fy(m_a)), floor(Fy(m_b)))  ..  4 * by + 4 - min(floor(Fy(m_a)), floor(Fy(m_b)))
    u = 4 * bx - 2 - max(floor(Fx(m_a)), floor(Fx(m_b)))  ..  4 * bx + 4 - min(floor(Fx(m_a)), floor(Fx(m_b)))

with v limited to the strip's rows and u to the strip's rays. The brick is not read when
both ranges are non-empty and every ray of the u range is opaque in every beam of the v
range. It is delivered as a skipped brick, with its voxels at 0, so it cannot poison a
sample.

The fetch asks the compositor for one beam per cycle, each question naming the strip
sequence number of its block. The compositor answers in order, and only for the strip
whose samples are entering it. A question about any other strip answers that no ray is
opaque. A question is taken only when the query port's ready is asserted, and the fetch
keeps it, unchanged, until it is taken. Only an abort withdraws a question. The port
gives the fetch its own answers alone, in the order of its questions, whatever their
latency. The fetch holds up to eight blocks from the traversal until their last brick has
been sent to the reorder buffers, and it takes one block a cycle. It first asks about a
block once its plane offsets are known and fewer than two older blocks still have bricks
to send, and it judges all brick columns of a block in the cycle after its last answer.
Asking, answering and judging overlap for the blocks held, and none of them waits for the
slice buffer. The brick walk takes the oldest block whenever it is free, and each brick
is decided when it is sent to the reorder buffers. A block whose first answers are not
all in by then skips no brick for opacity. No first question is asked about a block whose
bricks have all been sent, and its place is freed once the answers already asked have
been taken.

The fetch asks again about the oldest block that still has bricks to send whenever no
first question is due and no answer is outstanding, provided that block has been judged.
Such a round asks every beam of the block in turn, and no first question is asked until
its last answer is in. In the next cycle the block's columns are judged on the round's
answers, and every column found opaque is added to those found before. The next round
then starts at once for the oldest block still sending. A block whose bricks wait at the
walk is therefore decided on answers at most one round old, that is, its number of beams
plus the answer latency in cycles, and the cycles its questions wait for the port. A
block keeps its place until a round that asks about it has been judged.

In a composite job with ``term_skip`` the walk also holds a brick that is to be read
while both of these hold:

* its block's number exceeds the count of blocks that the slice buffer has taken by two
  or more, and
* at least (W + 14) / 4 bricks (one block's window) wait in the fetch's order queue for
  the slice buffer.

The fetch numbers the blocks it gives to the walk from 0, so the block that the slice
buffer fills, the next block and the one after it are never held. A brick that is
skipped is never held either. The number and the count are 8 bits wide, and their
difference is taken modulo 256 and read as a signed number. The traversal gives every
block to both units, also a block without bricks, a flush block and a block of a strip
that is not live, so the two advance alike. Both restart at 0 in every cycle of the
fetch's abort. The traversal gives no block to either unit until the next job starts,
which is after every unit has finished its abort.

The slice buffer takes a block only once one of its two block stages is free, so without
the hold the walk would run up to the depth of the order queue (2 * ``rob_depth``
bricks) ahead of the issue stage, and its decisions would be that much older. The hold
never waits for the compositor. It ends when the slice buffer takes a block or the order
queue falls below one window, so the slice buffer always has the bricks of its next
block in the fetch.

Because a ray's flag is never cleared within its strip, an answer given early can only
call fewer rays opaque than a later one, and adding the columns of a later round to those
of an earlier one is safe. A block of a strip that the compositor has not reached yet is
not skipped until a round asked after the compositor reached it. The decision for a brick
is as old as the last round judged before it was sent, which costs skipped bricks but
never changes the image. The compositor answers every question in order, also across an
abort. An abort drops the blocks held and the round in progress, and the fetch takes and
ignores the answers still due before it asks about the next block.

Early strip stop
~~~~~~~~~~~~~~~~

With ``term_skip`` in composite mode, a strip stops early once every ray of it is
finished, that is, once no ray of the strip can take a further sample. The fetch then
issues no further brick read of the strip, and the issue stage issues none of its
remaining groups but still sends the strip's end token, and the job's end token after
the last strip. The next strip then starts. Bricks whose reads were issued before the
stop still arrive, and bricks still waiting in the bitmap lookup are delivered as
skipped, with their line reads completed. A stop does not change the base plane or the CRC.
Like opacity skipping it removes reads, so an error or an ECC event on data that is no
longer read does not occur, and the record's counts, flag bit 1 and status can differ
from those of the same job without ``term_skip``.

The compositor judges the rays of a row each time it writes the row's accumulators after
a pass of plane m. A pass is a run of groups of one row on one plane, and a bubble can
split the groups of a row and plane into two passes. Rays are judged against the
trailing bounds of the strip's subvolume, which the strip descriptor carries (see
`Subvolume strips`_). A plain job's subvolume is the whole volume, with origin 0 and size
(Nx, Ny, Nz). Let the subvolume hold the cells ox to ex - 1 along x, oy to ey - 1 along
y, and the steps oz to ez - 1 along z. For a Q.28 value p, let rnd(p) = (p + 2\ :sup:`27`)
>> 28 and flr(p) = p >> 28. The trailing edge and its rounding depend on the direction
of the shear:

=========  ===========  ====================================================
Shear      Edge         Rounding
=========  ===========  ====================================================
sx >= 0    Ex = ex      qx(p) = rnd(p) when ex = Nx, otherwise flr(p)
sx < 0     Ex = ox      qx(p) = rnd(p) when ox = 0, otherwise flr(p)
sy >= 0    Ey = ey      qy(p) = rnd(p) when ey = Ny, otherwise flr(p)
sy < 0     Ey = oy      qy(p) = rnd(p) when oy = 0, otherwise flr(p)
=========  ===========  ====================================================

The subvolume's last owned plane is m_hi = min(SS * ez + SS / 2, P) - 1, which is P - 1
in a plain job. With Fx and Fy taken by the formulas of `View setup`_ for any integer
plane, including planes outside 0 to P-1::

    xr = qx(Fx(m + 1))          yr = qy(Fy(m + 1))
    xh = qx(Fx(m))              yh = qy(Fy(m))
    xf = qx(Fx(m - 6 * SS))     yf = qy(Fy(m - 6 * SS))

A ray (u, v) of the written row whose group the pass carries is finished when any of
these holds:

1. A[15:4] >= ``threshold`` after the write,
2. u >= BW,
3. m >= m_hi,
4. sx >= 0 and u + xr >= Ex, or sx < 0 and u + xr < Ex,
5. sy >= 0 and v + yr >= Ey, or sy < 0 and v + yr < Ey.

A ray of the row whose group the pass does not carry can still get a sample of plane m
from another pass. It is finished by rule 1 or 2, or by rules 4 and 5 with xh and yh in
place of xr and yr, and never by rule 3.

Rules 3 to 5 find rays that have left the subvolume's owned region, and their rounding
is exact. A sample is owned and exists only when its x lies in [x_lo, x_hi) and its y in
[y_lo, y_hi), with the bounds of `Walk order`_, and its plane lies in the z tile's owned
planes (see `Tiles`_). For an integer u, u + flr(p) >= E holds exactly when
u * 2\ :sup:`28` + p >= E * 2\ :sup:`28`, and u + rnd(p) >= E exactly when
u * 2\ :sup:`28` + p >= E * 2\ :sup:`28` - 2\ :sup:`27`. With sx >= 0, rule 4 therefore
holds exactly when x >= x_hi on plane m + 1 (x_hi is ex * 2\ :sup:`28` for an inner tile
and Nx * 2\ :sup:`28` - 2\ :sup:`27` for the last one). Fx(m) does not decrease as m
grows, so x stays at or above x_hi on every later plane. The same holds mirrored for
sx < 0 with x_lo (-2\ :sup:`27` for the first tile) and along y. Rule 3 follows from the
owned planes of a z tile, which end at SS * ez + SS / 2 - 1, and at P - 1 in the back
tile. Because every ray meets its samples in plane order, a ray that passes a rule at
one write gets no further owned sample in its strip. Its later samples, if any, belong
to another subvolume, whose strip loads the ray's partial accumulators, so finishing the
ray here changes no result. A subvolume strip that is not live takes no sample and
stores nothing, so the stored partial accumulators of such a ray stay as the finishing
strip wrote them. Ownership follows the sample's position alone. The voxels of
its interpolation footprint and its gradient neighbours, which the apron supplies, do not
widen the bounds. A row is settled at the write when all of its W rays are finished.

Rows that no later group writes are settled by the trailing edge of a plane floor. The
planes of one block span at most 5 * SS + 1 planes (the last layer's block also carries
plane P for gradient triggers), and no later block of the strip starts at a lower plane,
so every group of the strip that is issued after a group of plane m has a plane of
m - 5 * SS or more. The floor m - 6 * SS lies below that bound, and an assertion in the
compositor checks it in every test. After each write of the strip on plane m, every
row v of the strip with sy >= 0 and v + yf >= Ey, or with sy < 0 and v + yf < Ey, is
settled. The compositor settles these rows one per cycle from the strip's trailing row
(``v_last`` for sy >= 0, ``v_first`` otherwise), and a row settled twice counts once.
The settled marks belong to the strip being counted, by its row within the strip, not
by ring row. They are cleared when the first row of the next strip is written and when
the job aborts, and a strip whose count is left unfinished by then does not stop.

The strip stops when every row from ``v_first`` to ``v_last`` of its strip descriptor is
settled (BH rows in a plain job), or when a write on plane m finds that no ray of the
strip gets a further sample: sx >= 0 and u_first + xf >= Ex, or sx < 0 and
u_first + W - 1 + xf < Ex, with u_first the strip's first ray.

A stop drops only groups. A subvolume strip's rows from ``v_first`` to ``v_last`` are
still loaded and stored as usual, so its partial results equal those of the untiled
volume. The rules finish no ray on the leading side of the subvolume. A ray of the strip
that reaches the owned region only after m_hi, or never, is finished only by rules 1
and 2, so a strip that holds such rays stops only by settling its rows at the floor or
by the strip-wide test. Crop, cut, ``skip_en`` and poisoning are not taken into account,
because they can only remove samples. The flags that answer the fetch's questions hold
rules 1 and 2 (see `Opacity skipping`_), and rules 3 to 5 never change them. A strip
that is not live writes no row, so it neither starts a count of settled rows nor stops.

The stop reaches the issue stage some cycles after the write that completes it, and the
fetch holds blocks ahead of the slice buffer, so a strip can stop after its last group
was issued or with some of its later bricks already read. ``STOP_COUNT`` counts, from
reset, each strip for which the issue stage dropped at least one group because of the
stop. It increments once per such strip, two cycles after the issue stage sends the
strip's end token and so before the job's record is written. A strip that is aborted
before its end token is not counted, and the register is cleared only by reset. Because
the count depends on timing, the reference model does not predict it. A test can
require a count above 0 only for jobs whose strips stop well before their last layer,
and it can measure the cycles saved from the record's cycle count of the same job
without ``term_skip``.

Group dropping
~~~~~~~~~~~~~~

With ``term_skip`` in composite mode, the issue stage leaves out a group whose samples
cannot change the image. A group that is left out takes no issue cycle of its own, reads
no staged voxel and writes no gradient store, so the job takes fewer cycles. The base
plane and the CRC do not change. As with opacity skipping, the record's cycle count and
its ECC counts can differ from those of the same job without ``term_skip``.

A beam v is base-plane row v, the accumulator row of its rays, on every plane. A group
on plane m and beam v covers the rays u0 to u0 + NPIPE - 1. It interpolates the samples
of these rays and of the two rays beside them, and it carries the centres of its rays on
beam v - 1 (v + 1 when the walk runs toward lower beams) of plane m - 1. Its
stored word is read only by the centres of the same rays on beams v - 1 to v + 1, because
a neighbouring group interpolates the two outer samples again for its own centres. A
sample Sf(u, v, m) is therefore read only by centres on the rays u0 to u0 + NPIPE - 1 of
beams v - 1 to v + 1, on planes m - 1 to m + 1.

The group is left out when, in the issue stage's copy of the compositor's opaque flags
(those of `Opacity skipping`_, set by A[15:4] >= ``threshold`` or u >= BW), every one of
its NPIPE rays is opaque on each of the beams v - 1, v and v + 1. Every centre that the
group carries, and every centre that reads one of its samples, then belongs to a ray that
takes no further sample. A beam outside ``v_first`` to ``v_last`` of the strip never
counts as opaque.

Once a group of a strip has been left out, an issued group whose carried centres all lie
on opaque rays of the copy carries no centre. The gradient unit reads none of its
neighbour words and sends nothing to the compositor, as for the apron of a subvolume
strip, but it still stores the group's own samples. The issue stage waits for the copy of
that beam before it issues such a group. A flag is never cleared within its strip and the
copy only gains flags, so every centre that would read the word of a group left out is
found opaque and is not computed. No read of a word that was never written takes place,
and no ECC event can arise from one.

The copy holds the flags of up to 16 beams of the strip being issued, by beam. The issue
stage asks the compositor about one beam a cycle on the port that answers the fetch's
questions of `Opacity skipping`_. Each question names the beam and the sequence number
of the strip being issued, and the compositor answers only for the strip whose samples
are entering it, so the copy of a strip that it has not reached yet holds no opaque ray.
Every answer returns to its asker with the asker's mark, and each asker takes its own
answers in order, whatever their latency (four cycles as built). The issue stage ORs
each answer into the copy. It asks first for the beams v - 1, v, v + 1 and the next beam
of the walk that are missing from the copy. When the fetch and the issue stage ask about
such beams in the same cycle, the port takes them in turn, so the issue stage's question
is taken within two cycles. Otherwise the issue stage asks about these four beams again
in turn, so that their flags stay recent, and such a refresh is taken only in a cycle in
which the fetch does not ask. Up to 8 questions of the issue stage can wait for their
answers.

A group whose three beams are not all in the copy is issued. The copy is emptied when
the first plane of a new strip reaches the issue stage and on an abort, and the answers
still due then are ignored.

Within a beam, the groups left out are passed over in the cycle that issues the next
group, so they cost no cycle. A beam whose remaining groups are all left out takes one
cycle without a slot. A plane whose beams are all left out still ends its block and sends
the strip's and the job's end tokens as usual. Slots of the appended plane P are left
out by the same rule, and their own words are never read.

Once the early strip stop reaches the issue stage, it takes every remaining group of
the strip, including groups that this rule would leave out. Before that, groups are left
out only by this rule, and ``STOP_COUNT`` does not count them. A strip counts in
``STOP_COUNT`` when the stop finds a plane with groups not yet walked, whether or not
this rule would have left them out.

In MIP and MinIP mode no ray is finished by its value, because a later sample can still
exceed (MIP) or undercut (MinIP) the stored index. Only a ray without a further sample is
finished, and the walk already leaves out the beams and groups without a sample on their
plane or the plane before. No group is left out in these modes.

No group of a subvolume strip is left out, so every group that the rules of
`Subvolume strips`_ call for is issued there, apron groups included.

Supervolumes
~~~~~~~~~~~~

With ``supervolume`` set, NX, NY and NZ may each be up to 2,048. The volume and its
bitmap are stored exactly as a plain volume of that size, and the base plane, the CRC
and the record must equal, bit for bit, those of the same volume rendered whole by the
rules above. The view setup, BW, BH and the plane constants are those of the whole
volume. The engine cuts the volume into subvolumes of at most MAX_DIM voxels per axis
and renders them one at a time.

The job first writes 0 to every base-plane beat, and all these writes have their
responses before the first partial-result read. Each subvolume strip then reads its
rays' partial accumulators back from the base plane (ID 3), renders, and writes them
back. A partial-result read is issued only after every earlier base-plane write of the
job has its response. A subvolume strip whose blocks are all skipped neither reads nor
writes the base plane.

Tiles
^^^^^

Tiles are cut at multiples of MAX_DIM along each object axis and described in the
permuted axes. Along x and y, tile t holds the cells t * MAX_DIM to
min((t + 1) * MAX_DIM, N) - 1 of that axis. Along z, tiles are counted in steps from
the front slice (step iw is object slice z_front + sgn * iw):

=========  ==============================================  ============================
``dz``     Steps of z tile t                               Walked first
=========  ==============================================  ============================
dz > 0     t * MAX_DIM to min((t + 1) * MAX_DIM, Nz) - 1    t = 0
dz < 0     Nz - min((t + 1) * MAX_DIM, Nz) to               t = ceil(Nz / MAX_DIM) - 1
           Nz - 1 - t * MAX_DIM
=========  ==============================================  ============================

These are the full tiles. A job whose full tiles would overflow the accumulator ring
gets short tiles instead (see `Short tiles`_). When Ny exceeds MAX_DIM, its y tiles are
then cut 4 cells earlier: the first holds cells 0 to MAX_DIM - 5, and tile t >= 1 holds
the cells t * MAX_DIM - 4 to min((t + 1) * MAX_DIM - 4, Ny) - 1. Its z cuts also move 4
steps toward the front slice when the front z tile above would hold MAX_DIM steps and is
not the only z tile, so that tile then holds steps 0 to MAX_DIM - 5 and each later tile
MAX_DIM steps. The x tiles are never cut short.

Every tile boundary is therefore a brick boundary, and every layer and brick row lies in
one tile. A subvolume is one x tile, one y tile and one z tile. Its extent in the block
commands (``subvol``) is the tile's first cell and cell count per axis, with z in steps.

Sample (u, v, m) belongs to the subvolume whose tiles hold its cell ix = x >> 28,
iy = y >> 28 and iw = W(m) >> 28. A cell index of -1 (x or y below 0, or a plane in
front of the front slice at SS 2 or 4) belongs to the tile that holds cell 0 of its axis.
Every existing sample therefore belongs to exactly one subvolume, which alone composites
it. The planes owned by a z tile with steps tw0 to tw1 - 1 are m = SS * tw0 + SS / 2 to
SS * tw1 + SS / 2 - 1 (SS / 2 is 0 at SS 1), starting at m = 0 in the front tile and
ending at m = P - 1 in the back tile.

Walk order
^^^^^^^^^^

The z tiles are walked front to back. Within a z tile the y tiles are walked in the
direction of increasing y when sy >= 0 and of decreasing y otherwise, and within a y
tile the x tiles follow the sign of sx the same way. Rays drift with the walk, so every
ray still meets its samples in plane order m = 0 to P - 1.

Within a subvolume, the strips are the whole job's strips (strip s holds rays s * W to
min(s * W + W, BW) - 1). A subvolume visits, left to right, the strips that can hold its
samples, and every strip walks its layers front to back and its brick rows in the drift
direction, as a plain job does. Let m_lo and m_hi be the subvolume's first and last
owned plane, fx_min and fx_max the smaller and larger of Fx(m_lo) and Fx(m_hi), and
fy_min and fy_max the same for Fy. The x tile spans [x_lo, x_hi), where x_lo is the
tile's first cell, or -2\ :sup:`27` (-0.5 in Q.28) for the first tile, and x_hi is the
next tile's first cell, or Nx * 2\ :sup:`28` - 2\ :sup:`27` for the last tile. The y
tile spans [y_lo, y_hi) in the same way. All values are Q.28::

    u_lo    = ceil((x_lo - fx_max) / 2^28)
    u_hi    = ceil((x_hi - fx_min) / 2^28) - 1
    v_first = ceil((y_lo - fy_max) / 2^28)
    v_last  = ceil((y_hi - fy_min) / 2^28) - 1

The subvolume visits strips floor(u_lo / W) to floor(u_hi / W), and each of its strips
carries the base-plane rows v_first to v_last. These ranges hold every ray and row with
a sample of the subvolume, and they always lie inside the base plane.

Apron
^^^^^

A subvolume also computes, without compositing them, the samples that are gradient
neighbours of its own samples (rays u +- 1, rows v +- 1, planes m +- 1). Their voxels
are read from the neighbouring tiles' bricks, so a seam never sees a clamp. For this
each subvolume strip walks:

* the layers of its z tile and the one layer on each side of it that lies in the volume,
* the brick rows of its y tile and the one brick row on each side that lies in the volume,
* in each layer, the plain job's voxel column window limited to the columns of its x tile
  and one column on each side, widened to whole bricks.

A layer whose limited window is empty sends only its first brick row, as an empty layer
of a plain job does.

The plane constants of each layer are those of a plain job, except that the strip's
first layer starts at its own first plane and its last layer ends at its own last plane,
because the slices beyond them are not loaded. Rows v_first - 1 and v_last + 1 are apron
rows. They are computed, but they use no accumulator row and are never read from or
written to the base plane.

Block commands
^^^^^^^^^^^^^^

The traversal sends the fields below with every block. Brick indices (``bz``, ``brow``,
``bx_first``, ``bx_last``) and ``layer`` are absolute in the whole volume.

=====================  ============================  ======================================
Field                  Plain job                     Supervolume job
=====================  ============================  ======================================
``subvol``             Origin 0, size (Nx, Ny, Nz)   The subvolume's tiles
``v_first``            0                             As above
``v_last``             BH - 1                        As above
``partial``            0                             1
``first_of_subvol``    First block of the job        First block of the subvolume
``last_of_subvol``     Last block of the job         Last block of the subvolume
``first_layer``        First layer of the strip      First layer of the subvolume strip
``last_layer``         Last layer of the strip       Last layer of the subvolume strip
=====================  ============================  ======================================

The strip sequence number counts subvolume strips, so it steps once per strip of every
subvolume.

Clear and partial results
^^^^^^^^^^^^^^^^^^^^^^^^^

The clear is written strip by strip in the beats and bursts that a plain job uses for
its base plane: for each strip, rows 0 to BH-1, with ceil(c / 2) beats per row, where c
is the number of the strip's columns that lie inside the base plane. It starts when the
job enters the render stage.

A subvolume strip reads only the rows that its subvolume can reach (v_first to v_last
above) and, in each of them, only the beats that hold its columns, in one burst per row
or two where the row crosses a 4 KiB page. It writes the same beats back after its last
sample. Before reading, a strip also waits until every earlier live strip of the job with
the same strip index has been written back and answered, because the two strips share
those beats. A strip whose blocks are all skipped is not live (see `Subvolume strips`_).
It reads and writes nothing and adds nothing to the write signature, and its ring rows are
given back without a drain.

A partial-result beat that returns SLVERR or DECERR is counted and logged as a read error
with the first address of its burst. Its two rays resume from 0 and are poisoned, and the
beat enters the write signature as zero data.

Short tiles
^^^^^^^^^^^

A subvolume strip keeps its rows v_first to v_last in the accumulator ring, which has
2 * MAX_DIM rows. A y tile that spans Ly voxels (y_hi - y_lo above) and a z tile whose
owned planes span Lz = (m_hi - m_lo) / SS voxels give at most ceil(Ly + \|sy\| * Lz)
rows. The first y tile spans MAX_DIM + 1/2, because it also owns cell -1, and a front z
tile of MAX_DIM steps spans MAX_DIM + 1/2 - 1/SS, because it also owns the planes in
front of the front slice. At SS 2 or 4 and \|sy\| within about 1/MAX_DIM of 1 (45
degrees in y), a strip of full tiles can therefore need 2 * MAX_DIM + 1 rows.

The check stage computes v_last - v_first + 1 of the full tiles for every pair of a y
tile and a z tile, with v_first and v_last as defined above (whether or not the
subvolume holds samples). When any pair exceeds 2 * MAX_DIM, it computes the same for
every pair of the short tiles (see `Tiles`_), with their own cuts, owned planes and
spans. The job is rendered in short tiles when no pair of them exceeds 2 * MAX_DIM.
Otherwise it is rejected with ``ST_REJ_FIT`` by check 9, and its record gives BW and BH.

A short first y tile spans at most MAX_DIM - 7/2, every other y tile at most MAX_DIM,
and a front z tile that is not the only one at most MAX_DIM - 1/2 - 1/SS, so a strip of
short tiles needs at most 2 * MAX_DIM rows at any view. No job is therefore rejected for
its tiling, but the check is still made, so that a strip can never overwrite live rows
of the ring. At SS 1 full tiles always fit, and plain jobs are never tiled.

Short tiles do not change the result, which is bit-exact with the untiled volume, but
they can add one y tile and one z tile, with their apron reads.

Warp
~~~~

Image pixel (i, j) sits at image position (i, j), just as base-plane pixel (u, v) is the
ray at (u, v). The warp writes each image pixel from the base plane by bilinear
filtering, with 8-bit weights and zero outside the base plane::

    U  = I00 * i + I01 * j + Tx                 Q.16
    V  = I10 * i + I11 * j + Ty
    iu = U >> 16      fu = (U >> 8) & 0xFF
    iv = V >> 16      fv = (V >> 8) & 0xFF
    P(u, v) = base-plane channel value, 0 when u or v lies outside the base plane
    top    = P(iu, iv) * (256 - fu) + P(iu + 1, iv) * fu
    bottom = P(iu, iv + 1) * (256 - fu) + P(iu + 1, iv + 1) * fu
    val    = (top * (256 - fv) + bottom * fv + 2^15) >> 16         12.4
    c8     = min(255, (val + 128) >> 8)                             per channel R, G, B, A

The warp reads the job's base plane through its tile cache (ID 4) and writes the
image with ID 6. The cache holds two tiles, and the fill of the next tile runs while the
current one is resampled, so tile reads and image writes of neighbouring tiles interleave.
Aborted and rejected jobs are not warped.

Job stages
----------

Stage order and the record queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A job takes a record queue entry when the engine starts its descriptor read, which can be
some cycles before the read address is valid on the shared port, and holds it until its
record has been written. Each stage passes its job to the next when the next stage is
free, so the jobs in the four stages are always in ring order. A rejected job leaves the
check stage at once, an aborted job leaves its stage once its drain is complete, and both
wait in the record queue. The queue writes a record only when all earlier jobs have their
records, so records appear in ring order whatever the order in which jobs finish.
``STATUS.recq_count`` shows the number of entries in use, at most 4.

A job's render stage starts only when the previous job's render stage is free. It ends
when every base-plane write has its response. The job leaves the render stage in the
third cycle after its last base-plane write response, or later while the previous job
still warps, and a ``CTRL.abort`` that takes effect in that cycle or earlier aborts it.
The warp of job n starts after that. Its image writes and its CRC read-back may run in
either order, and its record is written after both.

Base plane and warp overlap
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The output ranges of a job are its base-plane region and its image region, as listed
under `Checks`_. When job n+1's base-plane region overlaps job n's base-plane or image
region and job n is in the warp stage, job n+1 waits in the load stage until job n's
warp, including its CRC read-back, is finished. Without an overlap job n+1 renders while
job n warps. The engine does not order a job's inputs (volume, bitmap, LUT image) against
the outputs of an earlier job in flight. If you let them overlap, the order of those reads
and writes is free and the result is not defined.

LUT sets
~~~~~~~~

The engine holds two physical LUT banks. Each bank has a tag (a LUT set ID) and a valid
bit, and both banks are invalid after reset. The active bank is the bank of the job that
most recently entered the render stage (bank 0 after reset). The load stage applies these
rules, in order, when a job with set ID L enters it:

1. If ``reload`` is 1, the valid bit of every bank tagged L is cleared at once, before
   any load starts. This holds even when the load that follows fails, and it bars the
   older copy from every later job. A job still rendering from the active bank finishes
   with it.
2. If the active bank is valid and tagged L, the job uses it without a load.
3. Otherwise, if the inactive bank is valid and tagged L, the job uses it without a load.
4. Otherwise the job loads its set into the inactive bank. The bank is tagged L with its
   valid bit cleared when the load starts, and the valid bit is set when all 2,624 beats
   have returned OKAY. The job uses this bank, and its record has flag bit 0 set unless
   the job is aborted during the load.

The active bank is not written, so a load cannot disturb the job that is rendering.
The choice is made when the job enters the load stage, and the job keeps its bank even
if that bank is invalidated later. A bank's valid bit is cleared by:

* a reload request naming its tag (rule 1),
* an uncorrectable ECC error in any lane copy of any of its tables, found by a read or by
  the scrubber,
* an error response or an uncorrectable error in the DMA's beat buffer during its load,
* an abort of the job that is loading it.

The DMA reads the 41,984-byte image with ID 1, in bursts of up to 16 beats within 4 KiB
pages, and writes all lane copies of the bank at once, one entry per cycle. Because the
lanes take entries more slowly than the port delivers beats, each beat is placed in a
32-beat buffer in the cycle it arrives. A burst is issued only when the buffer has room
for all of its beats, so ``r_ready`` is 1 for ID 1 and the read data of other IDs never
waits behind a LUT beat. Entries that lie in a beat that returned SLVERR or DECERR are
stored as poisoned and read as 0, and so are the entries of a beat that is uncorrectable
in the buffer (array ``ARR_LUT_DMA``). A rejected job does not change the banks.

Scrubbing
~~~~~~~~~

While a job renders and ``SCRUB_IVAL`` is not 0, the issue stage inserts one bubble after
every ``SCRUB_IVAL`` issue cycles. In each bubble one entry of each lane copy of each
table of the active bank is read and checked, and within 4,096 bubbles all words of the
active bank have been read. Scrub events belong to the job in the render stage and count,
log and raise interrupts like any other ECC event. Scrubbing does not change the image.

Bubbles are at least four cycles apart, so a ``SCRUB_IVAL`` of 1 or 2 acts as 3. This
spacing lets every scrub read return before the next bubble reaches the same table.

A corrected word is written back in a second bubble. The table holds the corrected word
and, in the same cycle, asks the issue stage for an extra bubble. The request is
registered once more on its way back, and the issue stage inserts the extra bubble within
four cycles of receiving it, ahead of any group. The write-back takes the first bubble
that reaches the table after the corrected word is held. This is usually the extra
bubble, but it can be a bubble already on its way, in which case the extra bubble reads
the next entry. A bubble that writes back does not read, so the scrub address does not
advance in it. A corrected word that is still held when the active bank changes is
dropped without a write-back.

Subvolume strips
~~~~~~~~~~~~~~~~

A strip of a tiled job renders the samples that its subvolume owns (see
`Supervolumes`_), and only these are composited. The issue stage marks each lane's
sample as owned from the ``subvol`` field of the block command. The strip also computes
the apron samples from the neighbouring tiles' voxels, so the gradient of an owned
sample at a seam uses the same neighbours as in the untiled volume. On every plane it
walks the cell rows from two rows before the subvolume to two rows after it, because a
slot carries the gradient of the previous plane one beam back and the shear can move
that beam by one more row. It walks every plane that the block commands carry, except a
plane whose cell needs a slice before the strip's first layer or after its last layer.
Lanes outside the staged brick window sample a clamped column. They are never owned and
never feed an owned gradient. The slice buffer numbers a tiled strip's brick rows from
the apron row before its tile and holds MAX_DIM / 4 + 2 brick rows, so the tile and both
apron rows fit.

A slot whose gradient centre has no owned cell is dropped after its samples are stored,
so it never reaches the compositor. Apron rows therefore never read or write the
accumulators.

Before the first group or end token of each strip, the issue stage sends the compositor
a strip descriptor:

=================  =====================================================================
Field              Meaning
=================  =====================================================================
``strip_seq``      Strip sequence number, as in the block commands
``strip``          Strip index within the job
``u_first``        First and last ray of the strip
``u_last``
``v_first``        First and last base-plane row of the strip in this subvolume
``v_last``
``acc_row_first``  Accumulator ring row of ``v_first``
``partial``        The strip loads its partial results first and stores them after
``live``           The strip has a block with a fetched brick (always 1 in a plain job)
``subvol``         The strip's subvolume, as in the block commands (the whole volume in a
                   plain job)
=================  =====================================================================

A block is live when the fetch reads at least one of its bricks. A brick skipped as empty
by the bitmap (``skip_en``) or for opacity (``term_skip``) is not read, and empty and flush
blocks have no bricks. A plain strip's descriptor is sent as soon as the strip's first
plane reaches the issue stage. A partial strip's descriptor waits until a fetched brick of
a live block has reached the slice buffer. The groups of the strip's blocks before that
block are issued once their voxels are staged, so the gradient unit stores their samples,
but they carry no owned centre and never reach the compositor or wait for free rows.
Every voxel they read is skipped, so every centre they carry is skipped too. When the
strip ends without a live block, its descriptor is sent with ``live`` = 0 just before its
end token, and no group of the strip reaches the compositor.

Rows ``v_first`` to ``v_last`` take consecutive ring rows from ``acc_row_first``,
wrapping at 2 * MAX_DIM, and the next strip starts v_last - v_first + 1 rows further on,
whether or not the strip is live. The issue stage keeps the strip's first ring row as a
running count of rows modulo 2\ :sup:`11`, and ``acc_row_first`` is that count modulo
2 * MAX_DIM. The compositor returns a running count, in the same modulus, of the ring rows
that are ready: in a plain job the rows drained plus 2 * MAX_DIM, and in a supervolume job
the rows loaded. A strip that is not live counts as loaded and drained once the loader
and the drain have passed it. The free-row count is the ready count less the strip's
running count, taken as 0 when it exceeds 2 * MAX_DIM (the strip starts ahead of the
loader). A slot waits for the free-row count only when its gradient centre lies in
``v_first`` to ``v_last``, and it needs more free rows than its centre's offset from
``v_first``. Every row with an owned sample must lie in that range. A plain job sends
``v_first`` = 0, ``v_last`` = BH - 1 and ``partial`` = 0, so its ring use does not change.

Frame CRC and integrity check
-----------------------------

The frame CRC is the standard CRC-32 (IEEE 802.3 polynomial, reflected, initial value
and final XOR 0xFFFFFFFF, the value zlib's ``crc32()`` returns) of the base-plane bytes
in raster order: rows v = 0 to BH-1, each the BW * 8 bytes of pixels u = 0 to BW-1. The
padding after an odd row and the pitch gap are not part of it. The warp stage computes it
from the base plane read back from memory, in ceil(BW / 2) beats per row with ID 5.

Because the CRC comes from memory, the engine also keeps a write signature of what it
wrote. For a 16-byte beat at address ``addr`` with data bytes b0 .. b15 (b0 at the lowest
address), let::

    h(addr, data) = CRC-32 of the 21 bytes  n0 n1 n2 n3 n4 b0 b1 .. b15
                    where n = addr >> 4 and nk = (n >> 8k) & 0xFF

    signature = ( sum of h over all base-plane write beats of the job
                - sum of h over all partial-result read beats of the job ) mod 2^32
    readback  = ( sum of h over all CRC read-back beats of the job ) mod 2^32

When ``signature`` differs from ``readback``, the job's status is ``ST_INTEGRITY``
(unless a higher status applies). The record's ``crc`` field holds the CRC of the data
read back in either case. A base plane changed in memory between its write and its read
back is therefore not certified as clean. The padding half-beat after an odd row is
written as zero and enters ``h`` as it is read back, so a change there gives
``ST_INTEGRITY`` while the CRC is unchanged.

Errors
------

Error sources
~~~~~~~~~~~~~

All on-chip RAMs carry SECDED. A single-bit error is corrected on read, and the data
used is the corrected data, so the image is not changed. A double-bit error is flagged as
uncorrectable. The events are:

==========================  ==========================  ==================================================
Event                       Counted in the record as    Effect on data
==========================  ==========================  ==================================================
Corrected ECC read          ``corrected``               None
Uncorrectable ECC read      ``uncorrected``             The word is used as 0 and poisons what it feeds
SLVERR or DECERR on a read  ``uncorrected``, per beat   The beat's data is poisoned and used as 0
SLVERR or DECERR on a       ``uncorrected``             The data in memory is not defined
write response
Voxel burst of the wrong    ``uncorrected``, per burst  The whole brick is poisoned and read as 0
length
Voxel read beat with an ID  ``uncorrected``, per beat   The beat is dropped
not in flight
==========================  ==========================  ==================================================

Counts are exact. Each corrected or uncorrectable read of a RAM word counts once in the
record of the job owning the data, also when several RAMs report in the same cycle. Each
error response counts once per read beat or write response. A word that is read several
times counts at each read, so the counts depend on the configuration and on the traffic,
but they equal the totals that a testbench can gather at the RAMs and the ports for the
job.

An event is counted for the job that owns the data also in the cycle that job leaves its
stage, and it is never counted for the job before or after it in that stage. After an
uncorrectable error in an on-chip RAM other than the compositor's need map the base plane
is not defined by this specification, but the status, the counts, the log and all later
jobs are. Error responses to a descriptor read or a record write are
logged and raise ``IRQ_AXI_ERROR``, but are counted in no record. The record queue's own
ECC reads of a job's entry are counted in that job's record. When such a read is
uncorrectable, the record's status follows the order given under `Completion record`_
and its other fields are not defined. A read error on a beat that
an abort drops is counted and logged for the aborted job.

The effect of an error response depends on what was read:

===================  ===========================================================================
Read                 Effect
===================  ===========================================================================
Descriptor           The job is rejected with ``ST_REJ_DESC_ERR``
LUT image            The entries of the beat are poisoned, and the bank stays invalid
Bitmap               The bricks of the beat are fetched as if their bits were 1, and poisoned
Voxel brick          The whole brick is poisoned
Partial result       The rays of the beat resume from 0 and are poisoned
Warp tile            Each tap in the beat reads 0 or its stored value, because the fill of a
                     neighbouring tile can read the beat again
CRC read-back        The beat enters the CRC and the read-back sum as zero data
===================  ===========================================================================

A voxel burst has the wrong length when RLAST comes on a beat before the last one
requested, or is missing on the last requested beat. The brick is then poisoned and
delivered with all its voxels at 0, including those of the beats that did arrive. Beats
after the last requested one are accepted and dropped up to and including the beat with
RLAST, and their response codes are ignored. An error response on a beat up to the last
requested one is counted as usual, and one burst can therefore count twice. When one
beat carries both events, the port holds ``r_ready`` low in the next cycle and reports the
wrong length in that cycle, a cycle after the error response, so each is logged as an
event of its own.

A bitmap read is a burst of one beat on voxel port 0, and it has the wrong length when
that beat lacks RLAST. Its bricks are then fetched as if their bits were 1 and poisoned,
as after an error response, and the burst counts one AXI error. The later beats up to and
including the beat with RLAST are accepted and dropped as for a brick. An error response
on the first beat counts as well, in the same cycle, and ``r_ready`` stays high.

An ID is in flight on a voxel port from the cycle after its read address is accepted
(``ar_valid`` and ``ar_ready`` both high) until the beat with RLAST. A read beat with an
ID not in flight is a stray beat. AXI forbids a read beat before its address is accepted,
so a beat on the ID of an address that is presented but not yet accepted, or accepted in
that same cycle, is a stray beat too, and the burst still expects its own first beat. A
stray beat is accepted and dropped, whatever its response code and RLAST, and each one
counts as one AXI error of the job in the render stage. With no job in the render stage
it is logged and raises ``IRQ_AXI_ERROR``, but is counted in no record. A stray beat
poisons nothing, so it does not set record flag bit 1, also when it arrives in the cycle
the job leaves the render stage.

Both are treated as AXI error responses by the abort policy, the interrupts and the
error log. A job with any uncorrectable ECC event or AXI error response ends with
``ST_ERROR`` unless it is aborted. Record flag bit 1 is set when a taken sample, a LUT entry or a
partial result that was used was poisoned, and when a need map word was read uncorrectably
(see `Empty-brick skipping and poisoning`_).

Abort policy
~~~~~~~~~~~~

``ABORT_POLICY.abort_ecc`` aborts the job on an uncorrectable ECC event, and
``ABORT_POLICY.abort_axi`` aborts it on an AXI error response. The policy applies to
errors of the job in the load and render stages. Errors in the check stage reject the job,
and errors in the warp stage or on a record write do not abort, because that work is
already bounded. With the policy bit at 0 the job continues and ends with ``ST_ERROR``.

Aborts
~~~~~~

A job is aborted by the policy, by ``CTRL.abort`` (render stage only) or by the strip
watchdog. An abort by the policy takes effect at most three cycles after the handshake of
the beat or write response that carries the error. From the cycle of the abort:

* the job issues no new AXI request other than its record,
* its outstanding reads are accepted and their data dropped, and its issued writes
  complete with all their data beats,
* its opaque flags are cleared, and a LUT load it was running leaves the bank invalid,
* its stage returns to idle without a reset once the drain is complete, and the job skips
  the remaining stages,
* its record has status ``ST_ABORTED`` (``ST_WATCHDOG`` for the watchdog), ``crc`` 0 and
  the counts gathered up to the end of the drain, including error responses on the reads
  it drops.

An abort is per job. The previous job's warp, the next job's descriptor fetch and check,
and its LUT load continue, and the next job renders as it would have without the
abort. The base plane of the aborted job is left partly written.

Recovery time
~~~~~~~~~~~~~

From the error that causes an abort to the cycle in which the render stage can accept the
next job, at most 1,500 cycles pass, against a memory that answers each request after
40 cycles with full ready. The count starts at the handshake of the erroring response
beat, or in the cycle the RAM flags the uncorrectable read, and the next job's LUT
load is not included. A test measures it as the distance to the cycle in which
``STATUS.render_busy`` reads 0 when no further job waits, or to the next job's first
voxel-port request when one does, less that job's start latency measured in a run
without the error.

Timeouts, watchdogs and fatal errors
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each AXI manager has a response timeout. Its counter runs while the manager has a burst
outstanding or a valid waiting for its ready, and restarts at every handshake on any of
its channels. When the counter reaches ``RSP_TIMEOUT`` the manager has timed out.

The strip watchdog counts the cycles of the current strip of the render stage, from its
first block to the end of its last sample. The cycle in which the strip's first block
reaches the voxel fetch is its first cycle. When a strip takes more than ``WDOG_LIMIT``
cycles, the job is aborted with ``ST_WATCHDOG`` in the strip's cycle ``WDOG_LIMIT`` + 1,
which is a normal abort. A strip of exactly ``WDOG_LIMIT`` + 1 cycles is therefore aborted
in its last cycle, before the next strip starts.

The stage watchdogs count the cycles in which the check, load or warp stage, or the render
stage's final drain (after its last strip, or after an abort), has work in progress.
Cycles spent waiting for the next stage or for an overlapping warp are not counted. A
stage watchdog expires at 16 * ``WDOG_LIMIT`` cycles, so that a short strip limit does
not trip the longer stages.

A response timeout or a stage watchdog is fatal, because a burst that never completes
cannot be drained. The engine then:

* records the source in ``FATAL`` (the first one, or the lowest code when several expire
  in one cycle) and sets ``STATUS.fatal`` and ``IRQ_FATAL`` at once,
* issues no further AXI request on any port, writes no more records and fetches no more
  descriptors,
* keeps accepting and dropping any responses that still arrive,
* keeps answering APB transfers.

Only a reset leaves the fatal state, and the recovery bound does not apply to it.
``WDOG_LIMIT`` = 0 disables all watchdogs, and ``RSP_TIMEOUT`` = 0 disables the
timeouts.

=====  ======================  ===============================
Code   Source                  Expired
=====  ======================  ===============================
1      ``FATAL_TMO_VOX0``      Response timeout, voxel port 0
2      ``FATAL_TMO_VOX1``      Response timeout, voxel port 1
3      ``FATAL_TMO_SHARED``    Response timeout, shared port
4      ``FATAL_WDOG_CHECK``    Check stage watchdog
5      ``FATAL_WDOG_LOAD``     Load stage watchdog
6      ``FATAL_WDOG_WARP``     Warp stage watchdog
7      ``FATAL_WDOG_DRAIN``    Render drain watchdog
=====  ======================  ===============================

Error log
~~~~~~~~~

Each ECC event and AXI error response is also written to a 16-entry log. An entry holds
the job ID, the array (``array_id_e``, with ``ARR_AXI_VOX0``, ``ARR_AXI_VOX1`` and
``ARR_AXI_SHARED`` for error responses), the kind (1 corrected, 2 uncorrected, 3 AXI
error) and an index. The index is the RAM word index for an ECC event, and bits 35:4 of
the beat address for an AXI error. A write response and a voxel burst of the wrong length
log the first address of the burst, and a voxel read beat with an ID not in flight logs
index 0.
Arrays held in several copies or banks number their words across them: the accumulator
ring logs its ring row (2 * word + bank), the slice buffer copy * 1024 + word, the
gradient beam buffer copy * 64 + word, and the warp tile cache bank * 512 + half * 256 +
word, where the two halves of a bank hold alternate tiles. The compositor's need map,
which also logs as ``ARR_ACCUM``, logs 1,024 + 256 * (bz mod 2) + r for the word of brick
row r in the plane of layer bz, past every ring row and opacity sequence RAM word, and the
lowest such index when several of its words report in one cycle. Every other array logs
the word index within the copy that reported, and the lane or copy is not identified.
The RAS registers every event as it arrives, takes it into the counts and the log two
cycles after the cycle in which a RAM or port reports it, and sets the event's interrupt
bits in that cycle. An event that is not logged reaches ``ELOG_LOST`` one cycle later
still. A pop or a full log acts on the events taken in its cycle, and "one cycle" below
means that cycle. The counts of a stage are read into the record three cycles after the
job leaves the stage, so they hold exactly that job's events, and the record is posted a
cycle later.

When several events are detected in one cycle, only the first of them (lowest array,
then lowest lane) is logged. Every event is still counted in the record, and every event
that is not logged is counted in ``ELOG_LOST``. The job ID is that of the job owning the
data. For a scrub event or a voxel read beat with an ID not in flight while no job
renders, it is the last job that rendered (0 after reset). For a descriptor read error it
is the job ID that the record gets, which is 0 when the first beat failed.

``ELOG_INFO`` and ``ELOG_INDEX`` show the oldest entry, and read 0 when the log is empty.
A write to ``ELOG_POP`` removes the oldest entry. It has no effect when the log is empty
in its access phase, also when an entry arrives in the cycle after. An event that finds
the log full is dropped and sets ``IRQ_ELOG_OVF``. A pop of a full log and an event in
the same cycle both take effect, so that event is not dropped.

``ELOG_LOST`` counts the events that were not logged, either because another event was
logged in the same cycle or because the log was full. An event here is one corrected or
uncorrectable read of a RAM word, or one error response, so several reads that one RAM
group reports in a cycle count as several events. The count saturates at
2\ :sup:`32` - 1 and is cleared by a write of any value to ``ELOG_LOST``. Events whose
count reaches ``ELOG_LOST`` in the cycle of the clearing write are counted after the clear,
so one such event leaves ``ELOG_LOST`` at 1.

Interrupts
----------

``IRQ_STATUS`` bits are set by the events below and stay set until you write 1 to them.
When an event and a clearing write meet in one cycle, the bit stays set. ``irq_o`` is
high one cycle after any bit of ``IRQ_STATUS & IRQ_ENABLE`` is 1, and low one cycle after
none is.

===  ====================  ===========================================================
Bit  Name                  Set when
===  ====================  ===========================================================
0    ``IRQ_JOB_DONE``      Any record has been written (its write response arrived)
1    ``IRQ_JOB_ERROR``     A record with ``ST_ERROR`` or ``ST_INTEGRITY`` was written
2    ``IRQ_JOB_ABORT``     A record with ``ST_ABORTED`` or ``ST_WATCHDOG`` was written
3    ``IRQ_JOB_REJECT``    A record with a rejection status was written
4    ``IRQ_ECC_CORR``      A corrected ECC event
5    ``IRQ_ECC_UNCORR``    An uncorrectable ECC event
6    ``IRQ_AXI_ERROR``     An AXI error response on any port
7    ``IRQ_FATAL``         ``FATAL`` became non-zero
8    ``IRQ_ELOG_OVF``      An event was dropped because the error log was full
===  ====================  ===========================================================

Reset
-----

The block has a single reset, and ``rst_ni`` resets all of it at once. While ``rst_ni``
is low the ports behave as listed under `Ports`_. When it rises:

* all registers have their reset values, ``FATAL`` is 0 and the error log is empty,
* both LUT banks are invalid, the record queue is empty and all stages are idle,
* the strip sequence number restarts at 0 and no opaque flag is set,
* the first APB transfer is answered normally, even in the first cycle after reset,
* no AXI request is issued until ``enable`` is 1 and ``RING_HEAD`` differs from the
  fetch index.

RAM contents are not cleared by a reset, and the engine does not read a RAM word that it
has not written since the reset, so a job after reset is bit-exact whatever the RAMs
held. A reset in the middle of traffic abandons all outstanding bursts. The memory
system must be reset with the engine, because a response to a burst from before the reset
must not arrive after it.

Registers without reset
~~~~~~~~~~~~~~~~~~~~~~~

The units below reset every register that steers control (states, valid bits, mode and
tile flags, counters and pointers). The registers listed have no reset, because each is
written before it is read and is read only while a reset valid bit, count or state says
that it holds a value. Registers of one class are named by their role.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Unit
     - Registers
     - Qualified or written before use by
   * - Common blocks
     - FIFO entries, skid buffer data, operand and partial-product registers of the
       multipliers, the dividers' and square root's stage data, the CRC unit's input
       and data term registers, and the RAM wrappers' read address, read data, bypass
       flag and codeword, and ECC index registers
     - The blocks' valid bits, counts and read pipelines
   * - ``mvr_ras``
     - Error log entries
     - The log count
   * - ``mvr_axi_shared``
     - Read and write address payloads
     - Their valid bits
   * - ``mvr_frontend``
     - The job payload of each stage (descriptor, indices, counts, flags and posted
       record data)
     - The stage's valid bit and post strobe
   * - ``mvr_fe_check``, ``mvr_fe_ring``, ``mvr_fe_recq``, ``mvr_fe_lutdma``
     - Decoded descriptor, matrix, products, range ends, overlap results and rejection
       record, descriptor words, the record being written with its slot, and the held
       LUT beat
     - The check and record-queue states, the ring buffer's full bit and the hold
       valid bit
   * - ``mvr_vfetch``, ``mvr_vf_*``
     - Output brick, object coordinates, line and step addresses, request payload,
       command copy, plane-edge products, waiting address with its ID, length and burst
       index, read side-band pipeline, line data and numbers, the bitmap lookup's wait
       queue and the opacity query's multiplier terms, and voxel assembly
     - The address walk's state, the request, brick and address valid bits, the ID busy
       bits, line pending bits, the wait queue's sequence counts, the query's valid bits
       and read pipeline valid bits
   * - ``mvr_warp``, ``mvr_wp_*``
     - Job copy, burst and row addresses, signature pipeline, fixed-point positions,
       spans and steps, clipped box of the walk, tap metadata, filter pipeline, pixel
       assembly and write address payload
     - The warp, walk, fill and write states and the pipeline valid bits
   * - ``mvr_classify``, ``mvr_cl_region``, ``mvr_illum``, ``mvr_il_light``
     - Sample pipeline stages, scrub read address pipelines and fix data, the LUT DMA
       pipeline and the classifier's copy of the job settings
     - The stage valid bits and scrub read bits, and the copy is written every cycle
   * - ``mvr_top``
     - Row limit of the view setup, base-plane error index and render signature
     - The limit ready bit, the write response and the render stage's completion
   * - Traversal sequencer
     - View setup: the captured matrix, translation, dimensions and base-plane limits,
       the cross product and its magnitudes, the permuted direction, matrix and
       dimensions, the shears, plane offsets, base-plane origin and extents, the sums of
       the setup terms and the inverse warp
     - The setup step that computes each of them, which the job's steps run in a fixed
       order after ``setup_valid_i``. The check stage reads the results only with
       ``setup_done_o``.
   * -
     - Setup multiply-accumulate and divisions: term magnitudes, product sign, sum,
       dividend and its sign, quotients
     - The load step of every term and division. The sum is cleared at the first term of
       each sum.
   * -
     - Tile fit check: tile edges, Fy at the owned planes, row counts of the y tiles
     - The steps of the z tile walk, which start from ``start_i``
   * -
     - Block sequencer and subvolume search: job geometry, candidate bounds, plane
       products and positions, ray and row ranges, the found and current subvolume,
       the strip's last ray, the layer's planes, positions and window
     - The capture at ``start_i`` and the state before each read
   * -
     - Plane generator: the plane-0 constants and steps, the current block, and the
       positions of the current plane, its checkpoint and its mark
     - ``render_start_i``, and the load of each block from the queue before its seek
   * - ``mvr_interp``
     - Start values, difference signs, side data and results of each lerp stage
       (``a_delay``, ``negative_delay``, ``side_delay``, ``side_q``, ``result_q`` of
       ``mvr_ip_lerp``)
     - The multipliers' valid chain and ``valid_q`` are set
   * - ``mvr_slicebuf``
     - Neighbour bits taken with the staging reads (``near_read_q``)
     - The select stage's ``wait_valid_q`` is set
   * -
     - Write pipeline of the fill (``slot_q``, ``addr_q``, ``slice_read_q``,
       ``beam_read_q``, ``last_q``, ``lines_q`` of ``mvr_sb_fill``)
     - ``pipe_valid_q`` is set at that stage
   * -
     - Slot outputs of the issue stage (``slot_meta_o`` .. ``slot_col_hi_o`` of
       ``mvr_sb_issue``)
     - ``slot_valid_o`` is set
   * -
     - Plane register and its rounded offsets (``in_q``, ``in_x_round_q`` ..
       ``in_y_back_q`` of ``mvr_sb_plane``)
     - ``in_valid_q`` is set
   * -
     - Waiting plane (``pending_q``)
     - ``pending_valid_q`` is set
   * -
     - Last taken plane and the next plane's offsets (``last_m_q``, ``last_x_round_q``,
       ``last_y_round_q``, ``last_x_floor_q``, ``last_y_floor_q``, ``extra_fx_q`` ..
       ``extra_y_round_q``)
     - ``extra_q`` marks the trigger-only plane
   * -
     - Staging read half and column count (``read_half_q``, ``read_count_q``)
     - ``read_q`` is set
   * -
     - Slot, line and issue registers of the select stage (``slot_q``, ``lines_*_q``,
       ``slot_skipped_q``, ``issue_meta_o``, ``issue_weights_o``, ``issue_lane_o`` of
       ``mvr_sb_select``)
     - ``wait_valid_q``, ``lines_valid_q`` or ``issue_valid_o`` is set at that stage
   * - ``mvr_gradient``
     - Slot, plane and read registers (``meta1_q``, ``lanes1_q``, ``fx1_q``, ``fy1_q``,
       ``meta2_q``, ``lanes2_q``, ``plane2_q``, ``tail2_q``, ``meta_read_q``, ``read_q``,
       ``meta5_q``, ``stencil5_q``)
     - ``valid1_q``, ``valid2_q``, ``valid_read_q``, ``emit_read_q`` or ``valid5_q`` is
       set at that stage. The store write enables include ``valid2_q``
   * -
     - Stage registers of each lane (``diff1_q``, ``round_q``, ``shear_x_round_q``,
       ``shear_y_round_q``, ``centre3_q``, ``gx3_q`` .. ``gz3_q``,
       ``object4_q``, ``step4_q``, ``major4_q``, ``numerator_a4_q``, ``numerator_b4_q``,
       ``sum6_q``, ``grad8_q`` of ``mvr_gr_lane``)
     - The lane's valid of that stage is set
   * -
     - Delay lines of metadata, quotients and lane data (``stage_q`` of ``mvr_gr_delay``)
     - ``valid_line_q`` or the lane's valid chain is set at the line's end
   * - Compositor
     - Pass words, captured writes, shaded samples, write-buffer words and the row being
       assembled (``mvr_co_lane``: ``word_q``, ``cap_q``, ``shade_q``, ``buf_data_q``,
       ``asm_q``)
     - Read only under the reset group, capture, buffer and assembly valid bits
   * -
     - Bank request address and write data (``mvr_co_lane``: ``addr_q``, ``wdata_q``)
     - Used only while the reset request bit ``req_q`` is set
   * -
     - Blend stages, early alpha and red, and the result (``mvr_co_blend``)
     - Follow the reset valid pipeline ``valid_q``
   * -
     - Opaque query rows, sequence numbers and forwarded entries (``mvr_co_opaque``:
       ``row_q``, ``want_q``, ``forward_entry_q``)
     - Follow the reset query valid bits
   * -
     - Strip descriptor queue of the early strip stop (``mvr_co_opaque``: ``queue_q``)
     - Entries read only below the reset count ``queue_count_q``
   * -
     - Shear terms, row and first ray of the early strip stop and their delay line
       (``mvr_co_bounds``: ``fx_here_q``, ``fy_here_q``, ``fx_next_q``, ``fy_next_q``,
       ``fx_floor_q``, ``fy_floor_q``, ``v_in_q``, ``u_first_in_q``, ``last_plane_in_q``,
       ``judge_q``)
     - Taken from the entering sample every cycle and read only at a row write, which the
       reset valid pipeline marks
   * -
     - Writer base (``mvr_co_strips``: ``writer_base_q``)
     - Written at every job start, before the job's first row reaches the writer
   * -
     - Base-plane geometry copies (``mvr_co_load``: ``base_q``, ``pitch_q``, ``width_q``,
       ``height_q``; ``mvr_co_drain``: ``base_q``, ``pitch_q``, ``width_q``,
       ``line_next_q``)
     - Copied from the job every cycle, and a job's first row or clear step comes many
       cycles after its start
   * -
     - Open strip descriptors, rows in flight and burst addresses (``mvr_co_load``:
       ``open_q``, ``info_q``, ``burst_q``)
     - Queue entries, read only below the reset valid bits and counts
   * -
     - Partial-result beat with its address and index, the row being loaded and the beat
       waiting for its hash (``mvr_co_load``: ``beat_data_q``, ``beat_burst_q``,
       ``beat_index_q``, ``row_q``, ``sign_data_q``)
     - Read only under the reset ``beat_valid_q``, ``row_full_q`` and ``sign_valid_q``
   * -
     - Row pixels, first ray, row address and the write channel payload
       (``mvr_co_drain``: ``pixels_q``, ``row_u0_q``, ``row_addr_q``, ``aw_addr_q``,
       ``aw_len_q``, ``w_data_q``)
     - Loaded when a row is taken or a cycle later, and sent only under the reset
       ``aw_valid_q`` and ``w_valid_q``
   * -
     - Hash term (``mvr_co_bhash``: ``sum_term_q``)
     - Added only under the reset ``sum_ready_q``

Concurrent requests
-------------------

The table gives the outcome wherever two requests can meet on one address or resource.
"Not defined" marks a use that you must avoid, and which the engine does not detect.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Job n+1's base plane overlaps job n's base plane or image while job n warps
     - Job n+1 waits in the load stage until job n's warp and CRC read-back are finished
   * - Job n+1's volume, bitmap or LUT image overlaps an earlier job's outputs
     - Order free, result not defined
   * - A job's image overlaps its own base plane
     - Order free, result not defined (usually ``ST_INTEGRITY``)
   * - LUT load while another job renders
     - The load writes only the inactive bank, so the rendering job is not affected
   * - Reload of the set the rendering job uses
     - The rendering job finishes with its bank. Later jobs do not use that copy, even when the new load fails
   * - Consecutive jobs naming the same valid set
     - They share the bank with no load
   * - Bank invalidated after a job chose it
     - The job keeps the bank, and later jobs reload
   * - ``RING_HEAD`` written while a descriptor read is in flight
     - The read in flight is not affected. The new head is seen from the next cycle
   * - Slot in tail .. head-1 rewritten by the host
     - Not defined
   * - Head moved behind the fetch index
     - Not defined (the engine fetches on round the ring)
   * - Record slot reused
     - The record is overwritten when its descriptor slot is used again, so read it first
   * - Ring or window register written while ``enable`` is 1 or ``idle`` is 0
     - Write ignored, ``pslverr`` = 1
   * - Doorbell during an abort
     - Accepted. Descriptors are fetched and checked as usual
   * - ``CTRL.abort`` with no job in the render stage
     - No effect
   * - ``CTRL.abort`` during an abort's drain
     - No effect, the job is already aborting
   * - Second error in an aborting job
     - Counted and logged, no further action
   * - Error and ``ABORT_POLICY`` write in one cycle
     - The policy value before the write applies
   * - Two errors in one job with the policy off
     - Both are counted, and the status is ``ST_ERROR``
   * - Fatal error while a job aborts or waits for its record
     - Fatal wins, and no further record is written
   * - Two fatal sources in one cycle
     - The lower code is recorded
   * - ``enable`` cleared with a descriptor read outstanding
     - The job is checked and completes normally
   * - Several check failures in one descriptor
     - The first status in the check order is reported
   * - Partial-result read of an address with a pending base-plane write
     - The read issues only after every earlier base-plane write of the job has its response
   * - Partial-result reads and base-plane writes of one job
     - The reads go out in windows. A window opens when at most two rows are being loaded
       or when no loaded row waits to be written. From the window's first cycle the
       base-plane writer starts no new row, the window's first read waits for every write
       response, and the writer resumes once every read of the window has returned its
       first beat. Read data and writes then overlap
   * - Partial-result row and accumulator read or write on one bank in one cycle
     - The pass read, the row write, the buffered write and the drain read go first, and the
       loaded row is written in a later cycle
   * - CRC read-back and the same job's base-plane writes
     - The read-back starts after the render stage ends, so after every write response
   * - Event and W1C write to the same ``IRQ_STATUS`` bit in one cycle
     - The bit stays set
   * - Error log pop and new event in one cycle
     - Both take effect, unless the log was empty in the pop's access phase, when only the
       event does
   * - New event with the error log full
     - Dropped, counted in ``ELOG_LOST``, and ``IRQ_ELOG_OVF`` is set
   * - Unlogged event and ``ELOG_LOST`` write in one cycle
     - The count is cleared and then counts the event
   * - Descriptor and record rings overlapping each other or a job's buffers
     - Not defined

Performance and accuracy
------------------------

These are the figures that verification measures.

==============================  ================================================================================
Item                            Requirement
==============================  ================================================================================
Throughput                      At least 85% of 8 samples per cycle (``CFG_DEFAULT``) for three back-to-back jobs
                                of a 128x128x128 u12 phantom at three oblique views, with skipping and
                                ``term_skip`` off, against a memory with 40-cycle latency and full ready. Samples
                                are SS * NX * NY * NZ per job, and cycles run from the first descriptor read to
                                the last job's final base-plane write response.
Accuracy                        Within 4 LSB of the 12-bit channel (bits 15:4) of a float64 renderer of the same
                                algorithm on 99% of base-plane pixels, and within 16 LSB on every pixel, for
                                sphere, ramp and noise phantoms at SS = 1 and SS = 4
Voxel fetch                     No brick is read twice within one strip. A brick is read again by the next strip
                                only when both strips' footprints reach it, counting the footprints of all rays
                                on all planes of each strip, clamped to the volume, also where no sample exists
Recovery                        At most 1,500 cycles, as defined under `Recovery time`_
Single-bit RAM errors           All corrected,      with an identical base plane, CRC and image
Double-bit RAM errors           All flagged as uncorrectable
Configuration independence      Identical base plane, image, CRC and record fields other than ``cycles``,
                                ``corrected`` and ``uncorrected`` for all supported configurations
==============================  ================================================================================
