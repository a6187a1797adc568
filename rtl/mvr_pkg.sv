// Mildura-VR shared definitions

package mvr_pkg;

  // ---------------------------------------------------------------------
  // Build configuration
  // ---------------------------------------------------------------------

  typedef struct packed {
    int unsigned npipe;
    int unsigned strip_w;
    int unsigned max_dim;
    int unsigned vox_outstanding;
    int unsigned rob_depth;
    int unsigned rec_depth;
    int unsigned shr_outstanding;
  } cfg_t;

  localparam cfg_t CFG_DEFAULT = '{
      npipe: 8,
      strip_w: 32,
      max_dim: 512,
      vox_outstanding: 16,
      rob_depth: 32,
      rec_depth: 4,
      shr_outstanding: 8
  };

  // Legal test configurations
  localparam cfg_t CFG_P4_W16 = '{
      npipe: 4,
      strip_w: 16,
      max_dim: 512,
      vox_outstanding: 16,
      rob_depth: 32,
      rec_depth: 4,
      shr_outstanding: 8
  };

  localparam cfg_t CFG_P16_W64 = '{
      npipe: 16,
      strip_w: 64,
      max_dim: 512,
      vox_outstanding: 16,
      rob_depth: 32,
      rec_depth: 4,
      shr_outstanding: 8
  };

  localparam cfg_t CFG_P8_W64 = '{
      npipe: 8,
      strip_w: 64,
      max_dim: 512,
      vox_outstanding: 16,
      rob_depth: 32,
      rec_depth: 4,
      shr_outstanding: 8
  };

  // Small MAX_DIM for supervolume tiling tests
  localparam cfg_t CFG_SMALL = '{
      npipe: 8,
      strip_w: 32,
      max_dim: 32,
      vox_outstanding: 16,
      rob_depth: 32,
      rec_depth: 4,
      shr_outstanding: 8
  };

  // Widest legal values, used to size shared types
  localparam int unsigned NPIPE_MAX = 16;
  localparam int unsigned STRIP_W_MAX = 64;
  localparam int unsigned MAX_DIM_MAX = 512;

  // ---------------------------------------------------------------------
  // Bus parameters
  // ---------------------------------------------------------------------

  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;

  typedef logic [AXI_ADDR_W-1:0] axi_addr_t;
  typedef logic [AXI_DATA_W-1:0] axi_data_t;
  typedef logic [AXI_STRB_W-1:0] axi_strb_t;
  typedef logic [AXI_ID_W-1:0] axi_id_t;

  typedef struct packed {
    axi_id_t              id;
    axi_addr_t            addr;
    logic [AXI_LEN_W-1:0] len;
    logic [2:0]           size;
    logic [1:0]           burst;
    logic [3:0]           cache;
    logic [2:0]           prot;
  } axi_ax_t;

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic      last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t    id;
    axi_data_t  data;
    logic [1:0] resp;
    logic       last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  typedef struct packed {
    logic [APB_ADDR_W-1:0] paddr;
    logic [2:0]            pprot;
    logic                  psel;
    logic                  penable;
    logic                  pwrite;
    logic [APB_DATA_W-1:0] pwdata;
    logic [3:0]            pstrb;
  } apb_req_t;

  typedef struct packed {
    logic                  pready;
    logic [APB_DATA_W-1:0] prdata;
    logic                  pslverr;
  } apb_rsp_t;

  // ---------------------------------------------------------------------
  // Register map (byte offsets on the APB port)
  // ---------------------------------------------------------------------

  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_BUILD_DIM = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_LO = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_RING_BASE_HI = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_RING_SIZE = 12'h028;
  localparam logic [APB_ADDR_W-1:0] REG_RING_HEAD = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] REG_RING_TAIL = 12'h030;
  localparam logic [APB_ADDR_W-1:0] REG_REC_BASE_LO = 12'h034;
  localparam logic [APB_ADDR_W-1:0] REG_REC_BASE_HI = 12'h038;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_BASE_LO = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_BASE_HI = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_LIMIT_LO = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_WIN_LIMIT_HI = 12'h04C;
  localparam logic [APB_ADDR_W-1:0] REG_ABORT_POLICY = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_WDOG_LIMIT = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_RSP_TIMEOUT = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_SCRUB_IVAL = 12'h05C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_FATAL = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_JOBS_DONE = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] REG_ELOG_COUNT = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_ELOG_INFO = 12'h074;
  localparam logic [APB_ADDR_W-1:0] REG_ELOG_INDEX = 12'h078;
  localparam logic [APB_ADDR_W-1:0] REG_ELOG_POP = 12'h07C;
  localparam logic [APB_ADDR_W-1:0] REG_ELOG_LOST = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_STOP_COUNT = 12'h084;

  localparam logic [31:0] MVR_ID_VALUE = 32'h4D56_5201;

  // Interrupt status bits
  typedef enum logic [3:0] {
    IRQ_JOB_DONE   = 4'd0,
    IRQ_JOB_ERROR  = 4'd1,
    IRQ_JOB_ABORT  = 4'd2,
    IRQ_JOB_REJECT = 4'd3,
    IRQ_ECC_CORR   = 4'd4,
    IRQ_ECC_UNCORR = 4'd5,
    IRQ_AXI_ERROR  = 4'd6,
    IRQ_FATAL      = 4'd7,
    IRQ_ELOG_OVF   = 4'd8
  } irq_bit_e;

  localparam int unsigned IRQ_W = 9;

  // Abort policy bits
  localparam int unsigned POLICY_ABORT_ECC = 0;
  localparam int unsigned POLICY_ABORT_AXI = 1;

  // Fatal sources
  typedef enum logic [3:0] {
    FATAL_NONE       = 4'd0,
    FATAL_TMO_VOX0   = 4'd1,
    FATAL_TMO_VOX1   = 4'd2,
    FATAL_TMO_SHARED = 4'd3,
    FATAL_WDOG_CHECK = 4'd4,
    FATAL_WDOG_LOAD  = 4'd5,
    FATAL_WDOG_WARP  = 4'd6,
    FATAL_WDOG_DRAIN = 4'd7
  } fatal_e;

  // ---------------------------------------------------------------------
  // Descriptor (256 bytes, 64 little-endian words)
  // ---------------------------------------------------------------------

  localparam int unsigned DESC_BYTES = 256;
  localparam int unsigned DESC_WORDS = DESC_BYTES / 4;
  localparam int unsigned DESC_BEATS = DESC_BYTES / (AXI_DATA_W / 8);

  typedef enum logic [1:0] {
    FMT_U8  = 2'd0,
    FMT_U12 = 2'd1,
    FMT_U16 = 2'd2
  } vox_fmt_e;

  typedef enum logic [1:0] {
    MODE_COMPOSITE = 2'd0,
    MODE_MIP       = 2'd1,
    MODE_MINIP     = 2'd2
  } render_mode_e;

  typedef enum logic [1:0] {
    CROP_OFF     = 2'd0,
    CROP_INSIDE  = 2'd1,
    CROP_OUTSIDE = 2'd2
  } crop_mode_e;

  typedef enum logic [1:0] {
    CUT_OFF     = 2'd0,
    CUT_BETWEEN = 2'd1,
    CUT_OUTSIDE = 2'd2
  } cut_mode_e;

  // Word 0 control field positions
  localparam int unsigned D0_JOB_ID_LSB = 0;
  localparam int unsigned D0_FORMAT_LSB = 16;
  localparam int unsigned D0_MODE_LSB = 18;
  localparam int unsigned D0_SS_LSB = 20;
  localparam int unsigned D0_RELOAD = 22;
  localparam int unsigned D0_SKIP_EN = 23;
  localparam int unsigned D0_TERM_SKIP = 24;
  localparam int unsigned D0_CROP_LSB = 25;
  localparam int unsigned D0_CUT_LSB = 27;
  localparam int unsigned D0_SUPER = 29;

  // Word indices
  localparam int unsigned DW_CTRL = 0;
  localparam int unsigned DW_LUT = 1;
  localparam int unsigned DW_DIM_XY = 2;
  localparam int unsigned DW_DIM_Z = 3;
  localparam int unsigned DW_WINDOW = 4;
  localparam int unsigned DW_WIN_SHIFT = 5;
  localparam int unsigned DW_VOL_LO = 6;
  localparam int unsigned DW_VOL_HI = 7;
  localparam int unsigned DW_MAP_LO = 8;
  localparam int unsigned DW_MAP_HI = 9;
  localparam int unsigned DW_LUTA_LO = 10;
  localparam int unsigned DW_LUTA_HI = 11;
  localparam int unsigned DW_BP_LO = 12;
  localparam int unsigned DW_BP_HI = 13;
  localparam int unsigned DW_BP_PITCH = 14;
  localparam int unsigned DW_BP_SIZE = 15;
  localparam int unsigned DW_IMG_LO = 16;
  localparam int unsigned DW_IMG_HI = 17;
  localparam int unsigned DW_IMG_DIM = 18;
  localparam int unsigned DW_IMG_PITCH = 19;
  localparam int unsigned DW_MATRIX = 20;
  localparam int unsigned DW_LIGHT_K = 32;
  localparam int unsigned DW_LIGHT_S = 33;
  localparam int unsigned DW_SPEC_RGB = 34;
  localparam int unsigned DW_CROP_X = 36;
  localparam int unsigned DW_CROP_Y = 37;
  localparam int unsigned DW_CROP_Z = 38;
  localparam int unsigned DW_CUT_AB = 40;
  localparam int unsigned DW_CUT_C = 41;
  localparam int unsigned DW_CUT_NEAR = 42;
  localparam int unsigned DW_CUT_FAR = 43;

  // ---------------------------------------------------------------------
  // Numeric formats
  // ---------------------------------------------------------------------

  localparam int unsigned DIM_W = 12;  // dimensions up to 2,048 per axis
  localparam int unsigned COORD_W = 13;  // signed voxel coordinates with clamp room
  localparam int unsigned BP_COORD_W = 13;  // base-plane u and v
  localparam int unsigned EDGE_W = 16;  // signed base-plane edges of the sheared volume
  localparam int unsigned MAT_FRAC = 16;  // matrix entries, signed Q15.16
  localparam int unsigned SHEAR_FRAC = 24;  // sx and sy, signed Q1.24
  localparam int unsigned SHEAR_W = 26;
  localparam int unsigned POS_FRAC = 28;  // plane offsets, signed Q14.28
  localparam int unsigned POS_W = 42;
  localparam int unsigned WEIGHT_W = 12;  // trilinear weights, 0 to 4095/4096
  localparam int unsigned VOXEL_W = 16;  // normalised voxel and sample
  localparam int unsigned SAMPLE_FRAC = 8;  // fraction bits of the fine sample
  localparam int unsigned FINE_W = VOXEL_W + SAMPLE_FRAC;  // fine sample, Q16.8
  localparam int unsigned GRAD_W = 28;  // signed gradient components, Q.8
  localparam int unsigned MAG_W = 20;
  localparam int unsigned INDEX_W = 12;  // windowed classification index
  localparam int unsigned CHAN_W = 12;  // colour, alpha and LUT factors
  localparam int unsigned ACC_W = 16;  // unsigned 12.4 accumulator channel
  localparam int unsigned CUBE_Q_W = 11;  // cube-map coordinate, 0 to 1024 in Q4.6

  localparam logic [ACC_W-1:0] ACC_ONE = 16'hFFF0;

  typedef logic [DIM_W-1:0] dim_t;
  typedef logic signed [COORD_W-1:0] coord_t;
  typedef logic [BP_COORD_W-1:0] bp_coord_t;
  typedef logic signed [SHEAR_W-1:0] shear_t;
  typedef logic signed [POS_W-1:0] pos_t;

  // Round a plane offset to the nearest whole voxel
  function automatic pos_t pos_round(pos_t value);
    return (value + (pos_t'(1) <<< (POS_FRAC - 1))) >>> POS_FRAC;
  endfunction
  typedef logic [WEIGHT_W-1:0] weight_t;
  typedef logic [VOXEL_W-1:0] voxel_t;
  typedef logic [VOXEL_W-1:0] sample_t;
  typedef logic [FINE_W-1:0] fine_t;
  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [CHAN_W-1:0] chan_t;
  typedef logic [ACC_W-1:0] acc_t;
  typedef logic [CUBE_Q_W-1:0] cube_q_t;

  typedef enum logic [1:0] {
    AXIS_X = 2'd0,
    AXIS_Y = 2'd1,
    AXIS_Z = 2'd2
  } axis_e;

  // ---------------------------------------------------------------------
  // LUT layout in memory
  // ---------------------------------------------------------------------

  localparam int unsigned COLOR_LUT_ENTRIES = 4096;
  localparam int unsigned GM_LUT_ENTRIES = 256;
  localparam int unsigned CUBE_FACE_N = 17;
  localparam int unsigned REFL_LUT_ENTRIES = 6 * CUBE_FACE_N * CUBE_FACE_N;

  localparam int unsigned LUT_COLOR_OFFSET = 0;
  localparam int unsigned LUT_GM_OFFSET = COLOR_LUT_ENTRIES * 8;
  localparam int unsigned LUT_REFL_OFFSET = LUT_GM_OFFSET + GM_LUT_ENTRIES * 8;
  localparam int unsigned LUT_IMAGE_BYTES = LUT_REFL_OFFSET + 7168;

  typedef struct packed {
    logic [CHAN_W-1:0] alpha;
    logic [7:0]        blue;
    logic [7:0]        green;
    logic [7:0]        red;
  } color_entry_t;

  typedef struct packed {
    chan_t ga;
    chan_t gs;
    chan_t gd;
  } gm_entry_t;

  typedef struct packed {
    chan_t is;
    chan_t id;
  } refl_entry_t;

  typedef enum logic [1:0] {
    LUT_COLOR = 2'd0,
    LUT_GM    = 2'd1,
    LUT_REFL  = 2'd2
  } lut_kind_e;

  // ---------------------------------------------------------------------
  // Completion record (32 bytes) and status codes
  // ---------------------------------------------------------------------

  localparam int unsigned REC_BYTES = 32;

  typedef enum logic [7:0] {
    ST_OK           = 8'h00,
    ST_ERROR        = 8'h01,
    ST_ABORTED      = 8'h02,
    ST_WATCHDOG     = 8'h03,
    ST_INTEGRITY    = 8'h04,
    ST_REJ_DIMS     = 8'h10,
    ST_REJ_FORMAT   = 8'h11,
    ST_REJ_SS       = 8'h12,
    ST_REJ_ALIGN    = 8'h13,
    ST_REJ_RANGE    = 8'h14,
    ST_REJ_VIEW     = 8'h15,
    ST_REJ_FIT      = 8'h16,
    ST_REJ_RESERVED = 8'h17,
    ST_REJ_DESC_ERR = 8'h18,
    ST_REJ_OVERLAP  = 8'h19
  } status_e;

  typedef struct packed {
    logic [31:0] reserved;
    logic [15:0] bp_height;
    logic [15:0] bp_width;
    logic [63:0] cycles;
    logic [31:0] crc;
    logic [31:0] uncorrected;
    logic [31:0] corrected;
    logic [7:0]  flags;
    status_e     status;
    logic [15:0] job_id;
  } record_t;

  // ---------------------------------------------------------------------
  // Job configuration, decoded and set up
  // ---------------------------------------------------------------------

  typedef logic [7:0] lut_set_t;
  typedef logic [15:0] job_id_t;

  typedef struct packed {
    logic signed [15:0] lo;
    logic signed [15:0] hi;
  } crop_range_t;

  typedef struct packed {
    // identity and options
    job_id_t            job_id;
    vox_fmt_e           format;
    render_mode_e       mode;
    logic [1:0]         ss_log2;
    logic               reload;
    logic               skip_en;
    logic               term_skip;
    crop_mode_e         crop_mode;
    cut_mode_e          cut_mode;
    logic               supervolume;
    lut_set_t           lut_set;
    chan_t              threshold;
    logic [3:0]         gm_shift;
    // volume in object axes
    dim_t               nx;
    dim_t               ny;
    dim_t               nz;
    voxel_t             win_lo;
    logic [15:0]        win_scale;
    logic [4:0]         win_shift;
    axi_addr_t          vol_base;
    axi_addr_t          map_base;
    axi_addr_t          lut_base;
    axi_addr_t          bp_base;
    logic [31:0]        bp_pitch;
    axi_addr_t          img_base;
    logic [15:0]        img_width;
    logic [15:0]        img_height;
    logic [31:0]        img_pitch;
    // lighting
    chan_t              ke;
    chan_t              kd;
    chan_t              ks;
    logic [23:0]        spec_rgb;
    // crop slab in object axes, and cut plane
    crop_range_t        crop_x;
    crop_range_t        crop_y;
    crop_range_t        crop_z;
    logic signed [15:0] cut_a;
    logic signed [15:0] cut_b;
    logic signed [15:0] cut_c;
    logic signed [31:0] cut_near;
    logic signed [31:0] cut_far;
  } job_desc_t;

  // Results of the view setup
  typedef struct packed {
    axis_e              major;      // object axis that becomes z
    logic               dir_neg;    // slices run against the object axis
    dim_t               px;         // permuted dimensions
    dim_t               py;
    dim_t               pz;
    shear_t             sx;
    shear_t             sy;
    pos_t               x0;         // base-plane origin
    pos_t               y0;
    pos_t               ax0;        // shear offset of plane 0
    pos_t               ay0;
    pos_t               dax;        // shear step per plane, sx/SS
    pos_t               day;
    bp_coord_t          bp_width;
    bp_coord_t          bp_height;
    // Supervolume tiles cut a brick early in y and z
    logic               tile_short;
    logic signed [31:0] warp_a00;   // inverse warp, Q15.16
    logic signed [31:0] warp_a01;
    logic signed [31:0] warp_a10;
    logic signed [31:0] warp_a11;
    logic signed [47:0] warp_tx;    // Q31.16
    logic signed [47:0] warp_ty;
  } job_setup_t;

  typedef struct packed {
    job_desc_t   desc;
    job_setup_t  setup;
    logic [15:0] ring_slot;
  } job_cfg_t;

  // ---------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------

  typedef enum logic [3:0] {
    ARR_COLOR_LUT  = 4'd0,
    ARR_GM_LUT     = 4'd1,
    ARR_REFL_LUT   = 4'd2,
    ARR_ACCUM      = 4'd3,
    ARR_SLICE      = 4'd4,
    ARR_PLANE      = 4'd5,
    ARR_BEAM       = 4'd6,
    ARR_STAGING    = 4'd7,
    ARR_ROB        = 4'd8,
    ARR_TILE       = 4'd9,
    ARR_RECQ       = 4'd10,
    ARR_LUT_DMA    = 4'd11,
    ARR_AXI_VOX0   = 4'd12,
    ARR_AXI_VOX1   = 4'd13,
    ARR_AXI_SHARED = 4'd14,
    ARR_BITMAP     = 4'd15
  } array_id_e;

  // Reads or beats of one event output in one cycle. The staging buffer of a 16-lane build
  // merges 40 wrappers.
  localparam int unsigned ECC_CNT_W = 7;

  typedef logic [ECC_CNT_W-1:0] ecc_count_t;

  typedef struct packed {
    ecc_count_t  corrected;
    ecc_count_t  uncorrected;
    array_id_e   array_id;
    logic [31:0] index;        // RAM word, or beat address bits 35:4 for an AXI error
  } ecc_event_t;

  // Cycles from an error event to the RAS stage counts that hold it
  localparam int unsigned RAS_COUNT_LAG = 3;

  // Add two record counts, holding at the largest value
  function automatic logic [31:0] add_saturating(input logic [31:0] a, input logic [31:0] b);
    logic [32:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[32] ? '1 : sum[31:0];
  endfunction

  // ---------------------------------------------------------------------
  // Traversal: block commands and plane constants
  // ---------------------------------------------------------------------

  localparam int unsigned BRICK_W = 4;
  localparam int unsigned BRICK_VOX = 64;
  localparam int unsigned LAYER_W = 4;
  localparam int unsigned PLANES_MAX = 4 * LAYER_W;  // planes per layer at SS = 4
  localparam int unsigned BRICK_IDX_W = 10;  // brick index per axis, supervolume range
  localparam int unsigned STRIP_IDX_W = 8;
  localparam int unsigned GROUP_IDX_W = 4;  // groups per strip up to W/NPIPE = 16
  localparam int unsigned STRIP_SEQ_W = 16;

  typedef logic [BRICK_IDX_W-1:0] brick_idx_t;

  typedef struct packed {
    logic [GROUP_IDX_W-1:0] first;
    logic [GROUP_IDX_W-1:0] last;
    logic                   any;
  } group_range_t;

  typedef logic [BRICK_IDX_W+3:0] plane_idx_t;  // plane m, up to SS * 2,048 planes

  // View matrix as the descriptor holds it: m[r][c], r = 0..2 (image x, image y, depth),
  // c = 0..3 (object x, y, z, translation), signed Q15.16.
  typedef logic [2:0][3:0][31:0] view_matrix_t;

  // Subvolume in permuted voxel coordinates. A job without tiling has origin 0 and the
  // permuted volume size.
  typedef struct packed {
    dim_t org_x;
    dim_t org_y;
    dim_t org_z;
    dim_t size_x;
    dim_t size_y;
    dim_t size_z;
  } subvol_t;

  // Block command. Axes are the permuted ones (x across strips, y along a beam's rows,
  // z along the steps), and brick indices are absolute in the volume's brick grid, so
  // the fetch maps them back to object axes through setup.major and needs no offsets.
  // Order: strips left to right, layers front to back, brick rows in the drift
  // direction, then one flush block per strip. A plane m lies in the layer when
  // m_first <= m <= m_last (SS planes per slice). The plane-constant stream that
  // follows the block on the slice side covers pm_first .. pm_last, the planes whose
  // interpolation cell meets a slice of the layer: floor(w_m) from the layer's first
  // step minus one to its last step, clipped to 0 .. SS*Nz-1. The brick window is the
  // union over those planes of columns floor(u_first + Fx(m)) - 1 .. floor(u_last +
  // Fx(m)) + 2, clamped to 0 .. Nx-1. When that union misses the volume the layer is
  // empty, and it sends only the block of its first brick row, which fetches nothing,
  // carries bx_first = bx_last = 0 and has no plane constants. The flush block repeats
  // the last block's fields with flush, empty and last_of_strip set, and it has no
  // plane constants either. The pm fields of both still name the layer's planes.
  typedef struct packed {
    logic [STRIP_IDX_W-1:0] strip;          // strip index within the job
    logic [STRIP_SEQ_W-1:0] strip_seq;      // continues across jobs, reset by rst_ni only
    bp_coord_t              u_first;        // first ray of the strip
    bp_coord_t              u_last;         // last ray of the strip, below BW
    brick_idx_t             layer;          // layer count from the front, step order
    brick_idx_t             bz;             // z brick of the layer
    brick_idx_t             brow;           // y brick row
    brick_idx_t             bx_first;       // x brick window, inclusive
    brick_idx_t             bx_last;
    logic                   empty;          // window misses the volume
    plane_idx_t             m_first;        // planes of the layer
    plane_idx_t             m_last;
    plane_idx_t             pm_first;       // plane-constant stream of the block
    plane_idx_t             pm_last;
    subvol_t                subvol;
    bp_coord_t              v_first;        // rows of the strip in this subvolume
    bp_coord_t              v_last;
    logic                   partial;        // load partial results first, store them after
    logic                   first_of_subvol;
    logic                   last_of_subvol;
    logic                   first_layer;    // layer 0 of the strip
    logic                   last_layer;
    logic                   first_brow;     // first row in drift order
    logic                   last_brow;
    logic                   flush;          // lag flush block after the last layer
    logic                   last_of_strip;  // set on the flush block only
    logic                   last_of_job;    // set on the last strip's flush block
  } block_cmd_t;

  // Plane constants, one per plane of the block's stream, in increasing m. Plane m
  // sits at step w_m = (2m + 1 - SS) / (2 SS). Ray u of the strip and beam v sample at
  // x = u + fx_exact, y = v + fy_exact (Q.28), so with k = u - u_first the cell is
  // ix = ix0 + k, iy = iy0 + v, iz = iz0, and the weights fx, fy, fz hold for every ray
  // of the plane. iz0 counts steps from the front slice (object z = z_front + iz0, or
  // z_front - iz0 when dir_neg). Weights are floor(frac * 4096). Existence tests use
  // fx_exact and fy_exact, since the weights are truncated.
  typedef struct packed {
    plane_idx_t                m;         // plane index within the job
    logic signed [COORD_W-1:0] ix0;       // floor(u_first + Fx(m))
    logic signed [COORD_W-1:0] iy0;       // floor(Fy(m))
    logic signed [COORD_W-1:0] iz0;       // floor(w_m)
    weight_t                   fx;
    weight_t                   fy;
    weight_t                   fz;
    pos_t                      fx_exact;  // Fx(m) = X0 + Ax(m)
    pos_t                      fy_exact;  // Fy(m) = Y0 + Ay(m)
  } plane_const_t;

  // ---------------------------------------------------------------------
  // Lane pipeline tokens
  // ---------------------------------------------------------------------

  localparam int unsigned ACC_ROW_W = 11;  // ring of 2*MAX_DIM rows, up to 1,024
  localparam int unsigned PLANE_W = BRICK_IDX_W + 4;

  // Find floor(w_m), the cell slice of plane m, at SS = 2 ** ss_log2
  function automatic logic signed [PLANE_W+2:0] plane_step(logic signed [PLANE_W+2:0] m,
                                                           logic [1:0] ss_log2);
    return ((m <<< 1) + 1 - (1 <<< ss_log2)) >>> (ss_log2 + 1);
  endfunction

  typedef enum logic [2:0] {
    TOK_GROUP     = 3'd0,  // one group of NPIPE rays on one plane
    TOK_SCRUB     = 3'd1,  // bubble for a LUT scrub read
    TOK_STRIP_END = 3'd2,  // every sample of the strip has passed
    TOK_JOB_END   = 3'd3,  // every sample of the job has passed
    TOK_REPORT    = 3'd4   // carries a block's poisoned bricks and nothing else
  } tok_kind_e;

  // Brick columns of a block's staged window, up to (W + 14) / 4 for W = 64
  localparam int unsigned WINDOW_BRICKS = 20;

  // Next brick layer that the gradient centre's footprint reaches. Inner lane l of the
  // centre has footprint columns ix + l .. ix + l + 3, clamped to the volume, and brick
  // rows by_lo .. by_hi. The layer's poison is known only once that layer is staged.
  typedef struct packed {
    logic       z_ahead;  // footprint meets brick layer bz, which the centre's block lacks
    brick_idx_t bz;       // object brick z of that layer
    brick_idx_t by_lo;
    brick_idx_t by_hi;
    coord_t     ix;
  } ahead_t;

  // Poisoned bricks of a block, carried by the slot that leaves the issue stage as the
  // block is released, which is the block's last slot or a TOK_REPORT slot. Bit j of mask is
  // brick (bx + j, by, bz), and only the block's own bricks are named.
  typedef struct packed {
    logic                     valid;
    brick_idx_t               bz;
    brick_idx_t               by;
    brick_idx_t               bx;
    logic [WINDOW_BRICKS-1:0] mask;
  } block_poison_t;

  typedef struct packed {
    tok_kind_e              kind;
    logic [PLANE_W-1:0]     m;            // plane index within the job
    bp_coord_t              v;            // base-plane row (beam)
    bp_coord_t              u0;           // base-plane column of lane 0
    logic [GROUP_IDX_W-1:0] group;        // group within the strip
    logic [ACC_ROW_W-1:0]   acc_row;      // accumulator ring row of beam v
    logic [STRIP_SEQ_W-1:0] strip_seq;
    logic [STRIP_IDX_W-1:0] strip;
    pos_t                   fx_exact;     // X0 + Ax(m)
    pos_t                   fy_exact;     // Y0 + Ay(m)
    logic                   first_plane;  // m == 0
    logic                   last_plane;   // m == SS*Nz - 1
    logic                   owns_centre; // a cell of the slot's gradient centre is owned
    dim_t                   org_y;        // subvolume origin, cell row
    dim_t                   org_z;        // subvolume origin, step
    ahead_t                 ahead;        // of the gradient centre
    block_poison_t          block_poison; // of the block released with the slot
  } lane_meta_t;

  // Strip descriptor from the issue stage to the compositor, sent before the strip's
  // first group. Rows v_first .. v_last use ring rows from acc_row_first on, in order.
  // A partial strip's descriptor waits for its first block with a fetched brick, or for
  // its end, when it goes out with live clear.
  typedef struct packed {
    logic [STRIP_SEQ_W-1:0] strip_seq;
    logic [STRIP_IDX_W-1:0] strip;
    bp_coord_t              u_first;
    bp_coord_t              u_last;
    bp_coord_t              v_first;
    bp_coord_t              v_last;
    logic [ACC_ROW_W-1:0]   acc_row_first;
    logic                   partial;        // supervolume strip: load, then store back
    logic                   live;           // a brick was fetched, always set when plain
    subvol_t                subvol;         // the strip's subvolume, for the early stop
  } strip_desc_t;

  // Per-lane sample state after interpolation
  typedef struct packed {
    logic    owned;     // sample belongs to the current subvolume, always 1 without tiling
    logic    exists;    // sample position inside the volume
    logic    skipped;   // footprint meets an empty brick (skip_en)
    logic                   poisoned;  // footprint meets a poisoned brick
    sample_t                value;     // top bits of the fine sample
    logic [SAMPLE_FRAC-1:0] frac;
  } lane_sample_t;

  // Per-lane output of the gradient unit
  typedef struct packed {
    lane_sample_t s;
    logic [7:0]   gm_index;
    logic [2:0]   face;
    cube_q_t      qa;
    cube_q_t      qb;
  } lane_grad_t;

  // Per-lane output of classification and lighting
  typedef struct packed {
    logic   take;      // exists, not skipped, not removed by crop or cut
    logic   poisoned;
    index_t index;     // windowed index, for MIP and MinIP
    chan_t  alpha;
    chan_t  red;
    chan_t  green;
    chan_t  blue;
  } lane_shade_t;

  // ---------------------------------------------------------------------
  // Common blocks
  // ---------------------------------------------------------------------

  localparam int unsigned MUL_DIGIT_W = 12;  // widest multiplier operand
  localparam int unsigned RAM_FLOP_BITS_MAX = 4096;  // larger arrays use SRAM macros
  localparam int unsigned RAM_READ_LATENCY = 3;
  localparam int unsigned CRC32_LATENCY = 3;  // cycles from a beat to crc_o that includes it

  localparam int unsigned SECDED_DATA_W_MAX = 1024;
  localparam int unsigned SECDED_CHECK_W_MAX = 12;

  typedef logic [SECDED_DATA_W_MAX-1:0][SECDED_CHECK_W_MAX-1:0] secded_matrix_t;

  // Operand digits of mvr_mul
  function automatic int unsigned mul_digits(int unsigned width, bit is_signed);
    int unsigned low_w;
    if (width <= MUL_DIGIT_W) return 1;
    low_w = is_signed ? MUL_DIGIT_W - 1 : MUL_DIGIT_W;
    return (width + low_w - 1) / low_w;
  endfunction

  // Cycles from valid_i to valid_o of mvr_mul
  function automatic int unsigned mul_latency(int unsigned a_w, int unsigned b_w, bit is_signed);
    int unsigned terms;
    int unsigned levels;
    terms  = mul_digits(a_w, is_signed) * mul_digits(b_w, is_signed);
    levels = 0;
    while ((1 << levels) < terms) levels++;
    return 2 + levels;
  endfunction

  // Cycles from valid_i to valid_o of mvr_div_pipe
  function automatic int unsigned div_pipe_latency(int unsigned q_w);
    return q_w + 1;
  endfunction

  // Cycles from valid_i to valid_o of mvr_sqrt
  function automatic int unsigned sqrt_latency(int unsigned in_w);
    return (in_w + 1) / 2 + 1;
  endfunction

  // Check bits of the Hsiao code for a data width
  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned check_w;
    check_w = 3;
    while ((1 << (check_w - 1)) - check_w < data_w) check_w++;
    return check_w;
  endfunction

  // Hsiao parity-check columns of the data bits: odd weight of at least three, lightest first
  function automatic secded_matrix_t secded_matrix(int unsigned data_w);
    secded_matrix_t matrix;
    int unsigned check_w;
    int unsigned count;
    for (int unsigned index = 0; index < SECDED_DATA_W_MAX; index++) matrix[index] = '0;
    check_w = secded_check_w(data_w);
    count   = 0;
    for (int unsigned weight = 3; weight <= check_w; weight += 2) begin
      for (int unsigned column = 0; column < (1 << check_w); column++) begin
        if (count < data_w && $countones(column) == weight) begin
          matrix[count] = SECDED_CHECK_W_MAX'(column);
          count++;
        end
      end
    end
    return matrix;
  endfunction

  // ---------------------------------------------------------------------
  // Front end types
  // ---------------------------------------------------------------------

  localparam int unsigned REC_IDX_W = 4;  // record queue index, depth up to 16
  localparam int unsigned DESC_USED_WORDS = 44;  // descriptor words 0..43 carry fields

  localparam int unsigned REC_FLAG_LUT_LOADED = 0;
  localparam int unsigned REC_FLAG_POISONED = 1;

  typedef logic [REC_IDX_W-1:0] rec_idx_t;
  typedef logic [DESC_USED_WORDS-1:0][31:0] desc_words_t;

  // Final values of one job, posted to the record queue
  typedef struct packed {
    rec_idx_t    index;
    job_id_t     job_id;
    status_e     status;
    logic [7:0]  flags;
    logic [31:0] corrected;
    logic [31:0] uncorrected;
    logic [31:0] crc;
    logic [15:0] bp_width;
    logic [15:0] bp_height;
  } fe_done_t;

  // ---------------------------------------------------------------------
  // Voxel fetch types
  // ---------------------------------------------------------------------

  localparam int unsigned BRICK_ROW_W = 3 * BRICK_IDX_W;  // linear brick index

  // Bricks around a block's brick, numbered 3 * (dz + 1) + (dy + 1) in permuted axes with
  // dz in object order
  localparam int unsigned NEIGHBOUR_N = 9;
  localparam int unsigned NEIGHBOUR_W = 4;
  localparam logic [NEIGHBOUR_W-1:0] NEIGHBOUR_SELF = 4'd4;

  typedef logic [NEIGHBOUR_N-1:0] neighbours_t;  // one bit per neighbour

  typedef struct packed {
    brick_idx_t px;  // permuted brick coordinates
    brick_idx_t py;
    brick_idx_t pz;
  } brick_pos_t;

  // One brick request from the address generator
  typedef struct packed {
    brick_pos_t             pos;
    axi_addr_t              addr;
    logic                   port;
    logic [BRICK_ROW_W-1:0] map_bit;    // occupancy bitmap bit index
    logic [BRICK_ROW_W-1:0] stride_y;   // bitmap bits between neighbouring rows
    logic [BRICK_ROW_W-1:0] stride_z;   // and layers
    neighbours_t            near_valid; // neighbours inside the volume
    logic                   fresh;      // first brick of a strip
    logic                   first;      // first and last brick of the block
    logic                   last;
  } vf_req_t;

  // Brick to the slice buffer, voxels normalised, in object order i + 4j + 16k
  typedef struct packed {
    brick_pos_t                        pos;
    logic                              peek;
    logic [NEIGHBOUR_W-1:0]            neighbour;
    neighbours_t                       near_empty;  // empty neighbours of a brick not skipped
    logic                              poisoned;
    logic                              skipped;
    logic [BRICK_VOX-1:0][VOXEL_W-1:0] voxels;
  } fetch_brick_t;

  // ---------------------------------------------------------------------
  // Shading types
  // ---------------------------------------------------------------------

  // Reflectance LUT split into four parity banks of 9 x 9 entries per face
  localparam int unsigned REFL_BANK_SIDE = (CUBE_FACE_N + 1) / 2;
  localparam int unsigned REFL_BANK_DEPTH = 6 * REFL_BANK_SIDE * REFL_BANK_SIDE;

  // Per-lane output of classification
  typedef struct packed {
    logic       take;
    logic       poisoned;
    index_t     index;
    chan_t      alpha;     // opacity after gradient-magnitude modulation
    chan_t      red;       // colour widened to 12 bits
    chan_t      green;
    chan_t      blue;
    chan_t      gd;
    chan_t      gs;
    logic [2:0] face;
    cube_q_t    qa;
    cube_q_t    qb;
  } lane_class_t;

  // ---------------------------------------------------------------------
  // Sample path types
  // ---------------------------------------------------------------------

  localparam int unsigned CELL_VOX = 8;  // 2x2x2 cell, voxel index x + 2y + 4z

  // Weights of one plane, shared by every lane of a group
  typedef struct packed {
    weight_t fz;
    weight_t fy;
    weight_t fx;
  } sample_weights_t;

  // One lane of the issue bundle. The bundle is lane_meta_t, sample_weights_t and
  // NPIPE + 2 of these: lane 0 is the ray u0-1, lanes 1..NPIPE the group's rays and
  // lane NPIPE+1 the ray u0+NPIPE.
  typedef struct packed {
    logic                             owned;     // the subvolume's own sample
    logic                             exists;
    logic                             skipped;   // a cell voxel lies in a skipped brick
    logic                             poisoned;  // a cell voxel lies in a poisoned brick
    logic [CELL_VOX-1:0][VOXEL_W-1:0] voxels;
  } sample_cell_t;

  // Slice buffer internals. A staged brick column holds five slices (the lag slice of
  // the previous layer, then the layer's four) of five rows (the lag row of the
  // previous brick row and the block's four), four voxels wide.
  localparam int unsigned SB_SPAN = 5;

  typedef struct packed {
    logic                            poisoned;
    logic [BRICK_W-1:0][VOXEL_W-1:0] voxels;
  } sb_line_t;

  typedef sb_line_t [SB_SPAN-1:0] sb_slice_t;  // one slice of a staged column, by row

  // One plane of a block, ready to walk beam by beam and group by group
  typedef struct packed {
    logic                      groups;        // walk beams and groups; else release only
    logic                      block_last;    // release the staging half afterwards
    logic                      half;
    logic                      strip_end;
    logic                      job_end;
    logic                      reverse;       // beams walk toward smaller v
    plane_idx_t                m;
    logic                      first_plane;
    logic                      last_plane;
    pos_t                      fx_exact;
    pos_t                      fy_exact;
    sample_weights_t           weights;
    logic signed [COORD_W-1:0] ix0;           // floor(u_first + Fx(m))
    logic signed [COORD_W-1:0] x_round;       // floor(Fx(m) + 0.5)
    logic signed [COORD_W-1:0] y_round;       // floor(Fy(m) + 0.5)
    logic                      trigger_only;  // plane SS*Nz: gradient triggers, no samples
    logic signed [COORD_W-1:0] iy0;           // floor(Fy(m))
    logic signed [COORD_W-1:0] v_first;       // in walking order
    logic signed [COORD_W-1:0] v_last;
    logic [GROUP_IDX_W-1:0]    g_first;
    logic [GROUP_IDX_W-1:0]    g_last;
    logic signed [COORD_W-1:0] y_base;        // y of staged row 0
    logic [2:0]                slice_a;       // staged slices of iz0 and iz0 + 1
    logic [2:0]                slice_b;
    logic [2:0]                slice_lo;      // staged slices of iz0 - 1 and iz0 + 2, saturated
    logic [2:0]                slice_hi;
    logic [1:0]                layer_near;    // footprint meets the layer before, after
    logic signed [COORD_W-1:0] col_base;      // x of staged column 0
    logic signed [COORD_W-1:0] col_last;      // last staged column, from col_base
    dim_t                      org_y;         // subvolume origin, cell row and step
    dim_t                      org_z;
    dim_t                      org_x;         // rest of the subvolume, for the strip descriptor
    dim_t                      size_x;
    dim_t                      size_y;
    dim_t                      size_z;
    logic                      own_plane;     // plane's step cell lies in the subvolume
    logic signed [COORD_W+2:0] own_u_first;   // rays whose cells lie in the subvolume
    logic signed [COORD_W+2:0] own_u_last;
    logic signed [COORD_W+2:0] own_v_first;
    logic signed [COORD_W+2:0] own_v_last;
    logic                      prev_own;  // the same for plane m - 1
    logic signed [COORD_W+2:0] prev_u_first;
    logic signed [COORD_W+2:0] prev_u_last;
    logic signed [COORD_W+2:0] prev_v_first;
    logic signed [COORD_W+2:0] prev_v_last;
    bp_coord_t                 u_first;
    bp_coord_t                 u_last;
    bp_coord_t                 rows_first; // accumulator rows of the strip
    bp_coord_t                 rows_last;
    logic                      partial;
    logic [STRIP_IDX_W-1:0]    strip;
    logic [STRIP_SEQ_W-1:0]    strip_seq;
  } sb_plane_t;

  // Gradient lane: differences, shear removal, magnitude and cube-map coordinates
  localparam int unsigned GR_DIFF_W = FINE_W + 1;
  localparam int unsigned GR_ABS_W = GRAD_W - 1;
  localparam int unsigned GR_STEP_W = VOXEL_W + 3;  // component rounded to whole steps
  localparam int unsigned GR_SQ_SUM_W = 2 * GR_STEP_W + 2;

  typedef struct packed {
    logic  exists;
    fine_t fine;
  } gr_neighbour_t;

  // Centre sample and its six neighbours, in permuted axes
  typedef struct packed {
    lane_sample_t  centre;
    gr_neighbour_t x_low;
    gr_neighbour_t x_high;
    gr_neighbour_t y_low;
    gr_neighbour_t y_high;
    gr_neighbour_t w_low;   // plane m - 1
    gr_neighbour_t w_high;  // plane m + 1
  } gr_stencil_t;

  // Cycles from a stencil to its lane_grad_t
  function automatic int unsigned gr_lane_latency();
    return 4 + mul_latency(SHEAR_W, GR_DIFF_W, 1'b1) + mul_latency(GR_STEP_W, GR_STEP_W, 1'b0) +
        sqrt_latency(GR_SQ_SUM_W) + 2;
  endfunction

  // ---------------------------------------------------------------------
  // Warp types
  // ---------------------------------------------------------------------

  localparam int unsigned WP_POS_W = 52;  // image-to-base-plane position, Q.16
  localparam int unsigned WP_TAP_W = WP_POS_W - 16;  // integer base-plane coordinate
  localparam int unsigned WP_CACHE_SIDE = 32;  // cached base-plane pixels per axis
  localparam int unsigned WP_BANK_DEPTH = WP_CACHE_SIDE * WP_CACHE_SIDE / 4;
  localparam int unsigned WP_EVT_N = 6;  // tile read, image write, four cache banks

  // One image pixel to resample; dummy pixels pad the last beat of a row
  typedef struct packed {
    logic                       dummy;
    logic signed [WP_POS_W-1:0] u;
    logic signed [WP_POS_W-1:0] v;
  } wp_pixel_t;

  // Clipped base-plane box of one fill, inclusive
  typedef struct packed {
    bp_coord_t u_first;
    bp_coord_t u_last;
    bp_coord_t v_first;
    bp_coord_t v_last;
  } wp_box_t;

  // Image write burst before the 4 KiB split
  typedef struct packed {
    axi_addr_t  addr;
    logic [2:0] beats;
  } wp_aw_t;

  // Four taps of a pixel in the order (iu, iv), (iu+1, iv), (iu, iv+1), (iu+1, iv+1)
  typedef struct packed {
    logic             dummy;
    logic [7:0]       fu;
    logic [7:0]       fv;
    logic [3:0][63:0] tap;
  } wp_taps_t;

  // ---------------------------------------------------------------------
  // Gradient types
  // ---------------------------------------------------------------------

  // Cycles from an issue bundle to its interpolated samples (three lerp stages)
  function automatic int unsigned ip_latency();
    return 3 * (mul_latency(FINE_W, WEIGHT_W, 1'b0) + 1);
  endfunction

endpackage
