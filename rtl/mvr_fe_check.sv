// Descriptor check stage

module mvr_fe_check #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                        in_valid_i,
    output logic                        in_ready_o,
    input  mvr_pkg::desc_words_t        in_words_i,
    input  logic                 [15:0] in_slot_i,
    input  mvr_pkg::rec_idx_t           in_index_i,
    input  logic                        in_error_i,

    input mvr_pkg::axi_addr_t        win_base_i,
    input mvr_pkg::axi_addr_t        win_limit_i,
    input mvr_pkg::axi_addr_t        ring_base_i,
    input logic               [15:0] ring_size_i,
    input mvr_pkg::axi_addr_t        rec_base_i,

    output logic                         setup_valid_o,
    input  logic                         setup_ready_i,
    output mvr_pkg::job_desc_t           setup_desc_o,
    output mvr_pkg::view_matrix_t        setup_matrix_o,
    output logic                  [31:0] setup_bp_size_o,
    input  logic                         setup_done_i,
    input  mvr_pkg::job_setup_t          setup_i,
    input  mvr_pkg::status_e             setup_status_i,

    output logic                     pass_valid_o,
    input  logic                     pass_ready_i,
    output mvr_pkg::job_cfg_t        pass_cfg_o,
    output mvr_pkg::rec_idx_t        pass_index_o,
    output logic              [48:0] pass_bp_end_o,
    output logic              [48:0] pass_img_end_o,

    output logic              done_valid_o,
    output mvr_pkg::fe_done_t done_o,

    output logic busy_o,
    output logic working_o
);

  import mvr_pkg::*;

  localparam int unsigned ExtentW = 48;
  localparam int unsigned EndW = ExtentW + 1;
  localparam int unsigned MulAW = 32;
  localparam int unsigned MulBW = 16;
  localparam int unsigned MulOps = 5;
  localparam int unsigned OpIdxW = 3;
  localparam int unsigned Outputs = 2;
  localparam int unsigned Regions = 7;
  localparam int unsigned SuperDimMax = 2048;

  typedef logic [ExtentW-1:0] extent_t;
  typedef logic [EndW-1:0] end_t;

  typedef enum logic [2:0] {
    CHK_IDLE,
    CHK_MUL,
    CHK_SUM,
    CHK_FIELDS,
    CHK_SETUP_REQ,
    CHK_SETUP_WAIT,
    CHK_IMAGE,
    CHK_PASS
  } check_state_e;

  // The job's outputs come first, each checked against the regions after it
  typedef enum int unsigned {
    RegionImage,
    RegionPlane,
    RegionVolume,
    RegionBitmap,
    RegionLut,
    RegionRing,
    RegionRecord
  } region_e;

  // Decode the fields of the descriptor words
  function automatic job_desc_t decode(input desc_words_t w);
    job_desc_t d;
    d             = '0;
    d.job_id      = w[DW_CTRL][D0_JOB_ID_LSB+:16];
    d.format      = vox_fmt_e'(w[DW_CTRL][D0_FORMAT_LSB+:2]);
    d.mode        = render_mode_e'(w[DW_CTRL][D0_MODE_LSB+:2]);
    d.ss_log2     = w[DW_CTRL][D0_SS_LSB+:2];
    d.reload      = w[DW_CTRL][D0_RELOAD];
    d.skip_en     = w[DW_CTRL][D0_SKIP_EN];
    d.term_skip   = w[DW_CTRL][D0_TERM_SKIP];
    d.crop_mode   = crop_mode_e'(w[DW_CTRL][D0_CROP_LSB+:2]);
    d.cut_mode    = cut_mode_e'(w[DW_CTRL][D0_CUT_LSB+:2]);
    d.supervolume = w[DW_CTRL][D0_SUPER];
    d.lut_set     = w[DW_LUT][7:0];
    d.threshold   = w[DW_LUT][19:8];
    d.gm_shift    = w[DW_LUT][23:20];
    d.nx          = w[DW_DIM_XY][11:0];
    d.ny          = w[DW_DIM_XY][27:16];
    d.nz          = w[DW_DIM_Z][11:0];
    d.win_lo      = w[DW_WINDOW][15:0];
    d.win_scale   = w[DW_WINDOW][31:16];
    d.win_shift   = w[DW_WIN_SHIFT][4:0];
    d.vol_base    = {w[DW_VOL_HI][7:0], w[DW_VOL_LO]};
    d.map_base    = {w[DW_MAP_HI][7:0], w[DW_MAP_LO]};
    d.lut_base    = {w[DW_LUTA_HI][7:0], w[DW_LUTA_LO]};
    d.bp_base     = {w[DW_BP_HI][7:0], w[DW_BP_LO]};
    d.bp_pitch    = w[DW_BP_PITCH];
    d.img_base    = {w[DW_IMG_HI][7:0], w[DW_IMG_LO]};
    d.img_width   = w[DW_IMG_DIM][15:0];
    d.img_height  = w[DW_IMG_DIM][31:16];
    d.img_pitch   = w[DW_IMG_PITCH];
    d.ke          = w[DW_LIGHT_K][11:0];
    d.kd          = w[DW_LIGHT_K][27:16];
    d.ks          = w[DW_LIGHT_S][11:0];
    d.spec_rgb    = w[DW_SPEC_RGB][23:0];
    d.crop_x.lo   = w[DW_CROP_X][15:0];
    d.crop_x.hi   = w[DW_CROP_X][31:16];
    d.crop_y.lo   = w[DW_CROP_Y][15:0];
    d.crop_y.hi   = w[DW_CROP_Y][31:16];
    d.crop_z.lo   = w[DW_CROP_Z][15:0];
    d.crop_z.hi   = w[DW_CROP_Z][31:16];
    d.cut_a       = w[DW_CUT_AB][15:0];
    d.cut_b       = w[DW_CUT_AB][31:16];
    d.cut_c       = w[DW_CUT_C][15:0];
    d.cut_near    = w[DW_CUT_NEAR];
    d.cut_far     = w[DW_CUT_FAR];
    return d;
  endfunction

  // Bricks along one axis
  function automatic logic [DIM_W-1:0] bricks(input dim_t n);
    return DIM_W'((13'(n) + 13'd3) >> 2);
  endfunction

  function automatic logic dim_bad(input dim_t n, input logic tiled);
    return n == '0 || 32'(n) > (tiled ? SuperDimMax : CFG.max_dim);
  endfunction

  function automatic logic in_window(input axi_addr_t base, input end_t last, input axi_addr_t lo,
                                     input axi_addr_t hi);
    return base >= lo && last <= end_t'(hi);
  endfunction

  function automatic logic overlaps(input axi_addr_t base_a, input end_t end_a,
                                    input axi_addr_t base_b, input end_t end_b);
    return end_t'(base_a) < end_b && end_t'(base_b) < end_a;
  endfunction

  check_state_e state_q;
  job_desc_t desc_q;
  view_matrix_t matrix_q;
  logic [31:0] bp_size_q;
  job_setup_t setup_q;
  logic [15:0] slot_q;
  rec_idx_t index_q;
  logic desc_error_q;
  logic reserved_q;
  logic high_bits_q;
  logic matrix_bad_q;
  logic [OpIdxW-1:0] issue_q;
  logic [OpIdxW-1:0] return_q;
  extent_t product_q[MulOps];
  end_t map_lines_q;
  end_t vol_end_q;
  end_t map_end_q;
  end_t lut_end_q;
  end_t bp_end_q;
  end_t img_end_q;
  end_t ring_end_q;
  end_t rec_end_q;
  logic [Outputs-1:0][Regions-1:0] overlap_q;
  logic done_valid_q;
  fe_done_t done_q;

  desc_words_t words;
  job_desc_t decoded;
  logic mul_valid;
  logic [MulAW-1:0] mul_a;
  logic [MulBW-1:0] mul_b;
  logic mul_out_valid;
  logic [MulAW+MulBW-1:0] mul_p;
  logic [DIM_W-1:0] bricks_x;
  logic [DIM_W-1:0] bricks_x_padded;
  logic [DIM_W-1:0] bricks_y;
  logic [DIM_W-1:0] bricks_z;
  logic format_bad;
  logic ss_bad;
  logic dims_bad;
  logic align_bad;
  logic range_bad;
  status_e field_status;
  status_e image_status;
  axi_addr_t region_base[Regions];
  end_t region_end[Regions];
  logic [Regions-1:0] region_used;
  logic finish;
  status_e finish_status;
  logic finish_sized;
  bp_coord_t finish_width;
  bp_coord_t finish_height;

  assign words = in_words_i;
  assign decoded = decode(words);

  assign bricks_x = bricks(desc_q.nx);
  assign bricks_x_padded = (bricks_x + DIM_W'(7)) & ~DIM_W'(7);
  assign bricks_y = bricks(desc_q.ny);
  assign bricks_z = bricks(desc_q.nz);

  // Extent products, two rounds because the volume and bitmap need three factors
  always_comb begin
    mul_valid = 1'b0;
    mul_a     = '0;
    mul_b     = '0;
    if (state_q == CHK_MUL) begin
      unique case (issue_q)
        3'd0: begin
          mul_valid = 1'b1;
          mul_a     = MulAW'(bricks_x_padded);
          mul_b     = MulBW'(bricks_y);
        end
        3'd1: begin
          mul_valid = 1'b1;
          mul_a     = MulAW'(bricks_x);
          mul_b     = MulBW'(bricks_y);
        end
        3'd2: begin
          mul_valid = 1'b1;
          mul_a     = desc_q.img_pitch;
          mul_b     = desc_q.img_height;
        end
        3'd3: begin
          mul_valid = return_q >= 3'd1;
          mul_a     = MulAW'(product_q[0]);
          mul_b     = MulBW'(bricks_z);
        end
        3'd4: begin
          mul_valid = return_q >= 3'd2;
          mul_a     = MulAW'(product_q[1]);
          mul_b     = MulBW'(bricks_z);
        end
        default: ;
      endcase
    end
  end

  mvr_mul #(
      .A_W   (MulAW),
      .B_W   (MulBW),
      .SIGNED(1'b0)
  ) u_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_valid),
      .a_i    (mul_a),
      .b_i    (mul_b),
      .valid_o(mul_out_valid),
      .p_o    (mul_p)
  );

  // Field checks before the setup engine
  assign format_bad = desc_q.format > FMT_U16 || desc_q.mode > MODE_MINIP ||
      desc_q.crop_mode > CROP_OUTSIDE || desc_q.cut_mode > CUT_OUTSIDE;
  assign ss_bad = desc_q.ss_log2 == 2'd3;
  assign dims_bad = dim_bad(
      desc_q.nx, desc_q.supervolume
  ) || dim_bad(
      desc_q.ny, desc_q.supervolume
  ) || dim_bad(
      desc_q.nz, desc_q.supervolume
  );
  assign align_bad = (desc_q.format == FMT_U8 ? desc_q.vol_base[5:0] != '0 :
                                                desc_q.vol_base[6:0] != '0) ||
      desc_q.map_base[3:0] != '0 || desc_q.lut_base[3:0] != '0 || desc_q.bp_base[3:0] != '0 ||
      desc_q.bp_pitch[3:0] != '0 || desc_q.img_base[3:0] != '0 || desc_q.img_pitch[3:0] != '0;
  assign range_bad = high_bits_q || !in_window(
      desc_q.vol_base, vol_end_q, win_base_i, win_limit_i
  ) || (desc_q.skip_en && !in_window(
      desc_q.map_base, map_end_q, win_base_i, win_limit_i
  )) || !in_window(
      desc_q.lut_base, lut_end_q, win_base_i, win_limit_i
  ) || !in_window(
      desc_q.bp_base, bp_end_q, win_base_i, win_limit_i
  );

  // Reject precedence, first failing check wins:
  //   descriptor read error, reserved bits, format/mode/crop/cut codes,
  //   supersampling code, volume dimensions, alignment, address ranges (upper address bits,
  //   volume, bitmap when skipping, LUT image, base-plane buffer), matrix entries,
  //   then the setup engine's view and fit results,
  //   then the image: zero size, width against pitch, image range,
  //   and last the overlap of the image or base plane with another region.
  always_comb begin
    if (desc_error_q) field_status = ST_REJ_DESC_ERR;
    else if (reserved_q) field_status = ST_REJ_RESERVED;
    else if (format_bad) field_status = ST_REJ_FORMAT;
    else if (ss_bad) field_status = ST_REJ_SS;
    else if (dims_bad) field_status = ST_REJ_DIMS;
    else if (align_bad) field_status = ST_REJ_ALIGN;
    else if (range_bad) field_status = ST_REJ_RANGE;
    else if (matrix_bad_q) field_status = ST_REJ_VIEW;
    else field_status = ST_OK;
  end

  always_comb begin
    if (desc_q.img_width == '0 || desc_q.img_height == '0) image_status = ST_REJ_DIMS;
    else if (34'({desc_q.img_width, 2'b00}) > 34'(desc_q.img_pitch)) image_status = ST_REJ_FIT;
    else if (!in_window(desc_q.img_base, img_end_q, win_base_i, win_limit_i))
      image_status = ST_REJ_RANGE;
    else if (overlap_q != '0) image_status = ST_REJ_OVERLAP;
    else image_status = ST_OK;
  end

  // Leave the stage with a rejection
  always_comb begin
    finish        = 1'b0;
    finish_status = ST_OK;
    unique case (state_q)
      CHK_FIELDS: begin
        finish        = field_status != ST_OK;
        finish_status = field_status;
      end
      CHK_SETUP_WAIT: begin
        finish        = setup_done_i && setup_status_i != ST_OK;
        finish_status = setup_status_i;
      end
      CHK_IMAGE: begin
        finish        = image_status != ST_OK;
        finish_status = image_status;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= CHK_IDLE;
      issue_q      <= '0;
      return_q     <= '0;
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= finish;

      unique case (state_q)
        CHK_IDLE: begin
          if (in_valid_i) begin
            state_q  <= CHK_MUL;
            issue_q  <= '0;
            return_q <= '0;
          end
        end
        CHK_MUL: begin
          if (mul_valid) issue_q <= issue_q + 1'b1;
          if (mul_out_valid) return_q <= return_q + 1'b1;
          if (mul_out_valid && 32'(return_q) == MulOps - 1) state_q <= CHK_SUM;
        end
        CHK_SUM: state_q <= CHK_FIELDS;
        CHK_FIELDS: state_q <= finish ? CHK_IDLE : CHK_SETUP_REQ;
        CHK_SETUP_REQ: begin
          if (setup_ready_i) state_q <= CHK_SETUP_WAIT;
        end
        CHK_SETUP_WAIT: begin
          if (setup_done_i) state_q <= finish ? CHK_IDLE : CHK_IMAGE;
        end
        CHK_IMAGE: state_q <= finish ? CHK_IDLE : CHK_PASS;
        CHK_PASS: begin
          if (pass_valid_o && pass_ready_i) state_q <= CHK_IDLE;
        end
        default: state_q <= CHK_IDLE;
      endcase
    end
  end

  // Latch the checks that need raw words
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_error_q <= 1'b0;
      reserved_q   <= 1'b0;
      high_bits_q  <= 1'b0;
      matrix_bad_q <= 1'b0;
    end else if (state_q == CHK_IDLE && in_valid_i) begin
      desc_error_q <= in_error_i;
      reserved_q   <= words[DW_CTRL][31:30] != '0 || words[DW_LUT][31:24] != '0;
      high_bits_q  <= words[DW_VOL_HI][31:8] != '0 || words[DW_MAP_HI][31:8] != '0 ||
          words[DW_LUTA_HI][31:8] != '0 || words[DW_BP_HI][31:8] != '0 ||
          words[DW_IMG_HI][31:8] != '0;
      matrix_bad_q <= 1'b0;
      for (int unsigned row = 0; row < 3; row++) begin
        for (int unsigned col = 0; col < 3; col++) begin
          if (words[DW_MATRIX+4*row+col][31:23] != '0 && words[DW_MATRIX+4*row+col][31:23] != '1)
            matrix_bad_q <= 1'b1;
        end
      end
    end
  end

  // Latch the decoded descriptor
  always_ff @(posedge clk_i) begin
    if (state_q == CHK_IDLE && in_valid_i) begin
      desc_q <= decoded;
      bp_size_q <= words[DW_BP_SIZE];
      slot_q <= in_slot_i;
      index_q <= in_index_i;
      for (int unsigned row = 0; row < 3; row++) begin
        for (int unsigned col = 0; col < 4; col++) begin
          matrix_q[row][col] <= words[DW_MATRIX+4*row+col];
        end
      end
    end
    if (state_q == CHK_MUL && mul_out_valid) product_q[return_q] <= ExtentW'(mul_p);

    // Round the bitmap extent to whole lines as its product arrives, so the range end
    // takes one adder
    if (state_q == CHK_MUL && mul_out_valid && 32'(return_q) == MulOps - 1)
      map_lines_q <= (end_t'(ExtentW'(mul_p)) + end_t'(127)) >> 7;
    if (state_q == CHK_SETUP_WAIT && setup_done_i) setup_q <= setup_i;
  end

  // Range ends
  always_ff @(posedge clk_i) begin
    if (state_q == CHK_SUM) begin
      vol_end_q <= end_t'(desc_q.vol_base) +
          (desc_q.format == FMT_U8 ? end_t'(product_q[3]) << 6 : end_t'(product_q[3]) << 7);
      map_end_q <= end_t'(desc_q.map_base) + (map_lines_q << 4);
      lut_end_q <= end_t'(desc_q.lut_base) + end_t'(LUT_IMAGE_BYTES);
      bp_end_q <= end_t'(desc_q.bp_base) + end_t'(bp_size_q);
      img_end_q <= end_t'(desc_q.img_base) + end_t'(product_q[2]);
      ring_end_q <= end_t'(ring_base_i) + (end_t'(ring_size_i) << 8);
      rec_end_q <= end_t'(rec_base_i) + (end_t'(ring_size_i) << 5);
    end
  end

  // Collect the regions
  assign region_base[RegionImage] = desc_q.img_base;
  assign region_base[RegionPlane] = desc_q.bp_base;
  assign region_base[RegionVolume] = desc_q.vol_base;
  assign region_base[RegionBitmap] = desc_q.map_base;
  assign region_base[RegionLut] = desc_q.lut_base;
  assign region_base[RegionRing] = ring_base_i;
  assign region_base[RegionRecord] = rec_base_i;

  assign region_end[RegionImage] = img_end_q;
  assign region_end[RegionPlane] = bp_end_q;
  assign region_end[RegionVolume] = vol_end_q;
  assign region_end[RegionBitmap] = map_end_q;
  assign region_end[RegionLut] = lut_end_q;
  assign region_end[RegionRing] = ring_end_q;
  assign region_end[RegionRecord] = rec_end_q;

  always_comb begin
    region_used = '1;
    region_used[RegionBitmap] = desc_q.skip_en;
  end

  // Compare the outputs with the other regions, one cycle after the ends
  // The result waits in a register until the image checks, so the comparators are off the
  // path of the status decision.
  always_ff @(posedge clk_i) begin
    if (state_q == CHK_FIELDS) begin
      for (int unsigned out = 0; out < Outputs; out++) begin
        for (int unsigned other = 0; other < Regions; other++) begin
          overlap_q[out][other] <= other > out && region_used[other] &&
              overlaps(region_base[out], region_end[out], region_base[other], region_end[other]);
        end
      end
    end
  end

  // Give the base-plane size with the fit and range rejections after the view setup
  assign finish_sized = (state_q == CHK_SETUP_WAIT || state_q == CHK_IMAGE) &&
      (finish_status == ST_REJ_FIT || finish_status == ST_REJ_RANGE);
  assign finish_width = state_q == CHK_SETUP_WAIT ? setup_i.bp_width : setup_q.bp_width;
  assign finish_height = state_q == CHK_SETUP_WAIT ? setup_i.bp_height : setup_q.bp_height;

  // Send a rejected job to the record queue
  always_ff @(posedge clk_i) begin
    if (finish) begin
      done_q        <= '0;
      done_q.index  <= index_q;
      done_q.job_id <= desc_q.job_id;
      done_q.status <= finish_status;
      if (finish_sized) begin
        done_q.bp_width  <= 16'(finish_width);
        done_q.bp_height <= 16'(finish_height);
      end
    end
  end

  assign in_ready_o = state_q == CHK_IDLE;
  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign busy_o = state_q != CHK_IDLE;
  assign working_o = state_q != CHK_IDLE && state_q != CHK_PASS;

  assign setup_valid_o = state_q == CHK_SETUP_REQ;
  assign setup_desc_o = desc_q;
  assign setup_matrix_o = matrix_q;
  assign setup_bp_size_o = bp_size_q;

  assign pass_valid_o = state_q == CHK_PASS;
  assign pass_cfg_o.desc = desc_q;
  assign pass_cfg_o.setup = setup_q;
  assign pass_cfg_o.ring_slot = slot_q;
  assign pass_index_o = index_q;
  assign pass_bp_end_o = bp_end_q;
  assign pass_img_end_o = img_end_q;

`ifndef SYNTHESIS
  // Hand-shakes held until accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      setup_valid_o && !setup_ready_i |=> setup_valid_o && $stable(
      setup_desc_o
  ))
  else $error("setup request dropped or changed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_o && !pass_ready_i |=> pass_valid_o && $stable(
      pass_cfg_o
  ))
  else $error("checked job dropped or changed");

  // Only a job that passed every check leaves for the load stage
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid_o |-> field_status == ST_OK && image_status == ST_OK)
  else $error("failed job handed on");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(pass_valid_o && done_valid_o))
  else $error("job both passed and finished");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == CHK_MUL |-> 32'(issue_q) <= MulOps && return_q <= issue_q)
  else $error("extent product count out of step");

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> done_o.status != ST_OK)
  else $error("finished job without a reject status");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == CHK_SUM |-> map_lines_q == (end_t'(product_q[MulOps-1]) + end_t'(127)) >> 7)
  else $error("bitmap lines out of step with the extent product");
`endif

endmodule
