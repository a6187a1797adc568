// Warp stage

module mvr_warp #(
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Job from the render stage
    input  logic                     job_valid_i,
    output logic                     job_ready_o,
    input  mvr_pkg::job_cfg_t        job_i,
    input  logic                     bp_writes_done_i,
    input  logic              [31:0] bp_signature_i,
    input  logic                     abort_i,

    // CRC reads, tile reads and image writes on the shared manager
    output axi_req_t crc_req_o,
    input  axi_rsp_t crc_rsp_i,
    output axi_req_t tile_req_o,
    input  axi_rsp_t tile_rsp_i,
    output axi_req_t img_req_o,
    input  axi_rsp_t img_rsp_i,

    // Result to the record queue
    output logic                       crc_valid_o,
    input  logic                       crc_ready_i,
    output logic                [31:0] crc_o,
    output mvr_pkg::status_e           crc_status_o,
    output mvr_pkg::ecc_event_t        evt_o,
    output mvr_pkg::ecc_event_t        wp_evt_o    [mvr_pkg::WP_EVT_N],
    output logic                       busy_o
);

  import mvr_pkg::*;

  localparam int unsigned MaxBurst = 16;
  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned OutstandingW = $clog2(MaxOutstanding + 1);
  localparam int unsigned RowBeatsW = BP_COORD_W;
  localparam int unsigned SigBits = 8 * 21;
  localparam logic [31:0] CrcPoly = 32'hEDB8_8320;
  localparam int unsigned FlushCycles = 3;
  localparam int unsigned WriteBeats = 8;

  typedef logic [RowBeatsW-1:0] row_beats_t;

  typedef enum logic [2:0] {
    WARP_IDLE,
    WARP_WAIT,
    WARP_CRC,
    WARP_FLUSH,
    WARP_DRAIN,
    WARP_JOIN,
    WARP_RESULT
  } warp_state_e;

  typedef logic [31:0][SigBits-1:0] sig_masks_t;

  // CRC-32 of a message by the bit-serial rule, for the constants below
  function automatic logic [31:0] serial_crc(input logic [SigBits-1:0] message,
                                             input logic [31:0] seed);
    logic [31:0] crc;
    crc = seed;
    for (int unsigned bit_index = 0; bit_index < SigBits; bit_index++) begin
      crc = (crc >> 1) ^ ((crc[0] ^ message[bit_index]) ? CrcPoly : 32'h0);
    end
    return crc;
  endfunction

  // Message bits that feed each CRC bit
  function automatic sig_masks_t signature_masks();
    sig_masks_t masks;
    for (int unsigned bit_index = 0; bit_index < SigBits; bit_index++) begin
      logic [31:0] column;
      column = serial_crc(SigBits'(1) << bit_index, 32'h0);
      for (int unsigned crc_bit = 0; crc_bit < 32; crc_bit++) begin
        masks[crc_bit][bit_index] = column[crc_bit];
      end
    end
    return masks;
  endfunction

  localparam sig_masks_t SigMasks = signature_masks();
  localparam logic [31:0] SigOffset = ~serial_crc('0, 32'hFFFF_FFFF);

  // CRC-32 of one signature message: address[39:4] in five bytes, then sixteen data bytes.
  // Each CRC bit is written as one parity of the message, so synthesis builds balanced XOR
  // trees rather than the long chain of the bit-serial loop.
  function automatic logic [31:0] beat_signature(input logic [35:0] line, input logic [127:0] data);
    logic [SigBits-1:0] message;
    logic [31:0] crc;
    message = {data, 4'h0, line};
    for (int unsigned crc_bit = 0; crc_bit < 32; crc_bit++) begin
      crc[crc_bit] = SigOffset[crc_bit] ^ ^(message & SigMasks[crc_bit]);
    end
    return crc;
  endfunction

  warp_state_e state_q;
  job_cfg_t job_q;
  row_beats_t row_beats_q;
  logic odd_width_q;
  logic [31:0] expect_sig_q;
  logic aborted_q;
  logic error_q;

  // Request walker
  axi_addr_t ar_row_addr_q;
  axi_addr_t ar_addr_q;
  row_beats_t ar_col_q;
  bp_coord_t ar_row_q;
  logic ar_done_q;
  logic [OutstandingW-1:0] outstanding_q;
  logic ar_hold_q;

  // Response walker
  axi_addr_t r_addr_q;
  axi_addr_t r_row_next_q;
  axi_addr_t r_beat_next_q;
  row_beats_t r_col_q;
  bp_coord_t r_row_q;
  logic r_done_q;

  // Signature pipeline
  logic sig_in_valid_q;
  logic [35:0] sig_line_q;
  logic [127:0] sig_data_q;
  logic sig_crc_valid_q;
  logic [31:0] sig_crc_q;
  logic [31:0] sig_sum_q;
  logic [1:0] flush_q;

  logic [31:0] crc_value_q;
  status_e status_q;
  ecc_event_t evt_q;

  logic start;
  row_beats_t ar_left;
  logic [8:0] to_boundary;
  logic [4:0] burst_beats;
  logic ar_fire;
  logic r_fire;
  logic r_row_last;
  logic [4:0] beat_bytes;
  logic [127:0] beat_masked;
  logic stop;
  logic crc_init;
  logic crc_beat;
  logic [31:0] crc_value;

  // Resampling
  logic rs_stop;
  logic rs_idle;
  logic rs_error;
  logic walk_idle;
  logic fill_idle;
  logic write_idle;
  logic box_valid;
  logic box_ready;
  wp_box_t box;
  logic box_empty;
  logic box_buffer;
  logic fill_done;
  logic pix_valid;
  wp_pixel_t pix;
  logic pix_buffer;
  logic burst_valid;
  logic burst_ready;
  wp_aw_t burst;
  logic [1:0] beat_free;
  logic cache_write;
  logic cache_buffer;
  logic cache_parity;
  logic [7:0] cache_addr;
  logic [127:0] cache_data;
  logic taps_valid;
  wp_taps_t taps;
  logic filtered_valid;
  logic filtered_dummy;
  logic [31:0] filtered_rgba;
  logic fill_error;
  logic cache_error;
  logic write_error;

  assign start = state_q == WARP_WAIT && bp_writes_done_i && !abort_i;
  // Errors in this stage never abort the job, whatever the policy
  assign stop = abort_i;

  // Burst size: up to sixteen beats, inside the row and inside a 4 KiB page
  assign ar_left = row_beats_q - ar_col_q;
  assign to_boundary = 9'd256 - 9'(ar_addr_q[11:4]);
  always_comb begin
    burst_beats = 5'(MaxBurst);
    if (32'(ar_left) < 32'(burst_beats)) burst_beats = 5'(ar_left);
    if (32'(to_boundary) < 32'(burst_beats)) burst_beats = 5'(to_boundary);
  end

  assign ar_fire = crc_req_o.ar_valid && crc_rsp_i.ar_ready;
  assign r_fire = crc_req_o.r_ready && crc_rsp_i.r_valid;

  // The last beat of a row with an odd width holds one pixel
  assign r_row_last = r_col_q == row_beats_q - 1'b1;
  assign beat_bytes = (r_row_last && odd_width_q) ? 5'd8 : 5'd16;
  // An erroring beat enters the CRC and the read-back sum as zero data
  assign beat_masked = crc_rsp_i.r.resp[1] ? '0 :
                       (r_row_last && odd_width_q) ? {64'h0, crc_rsp_i.r.data[63:0]} :
                       crc_rsp_i.r.data;

  assign crc_init = start;
  assign crc_beat = state_q == WARP_CRC && r_fire;

  mvr_crc32 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (crc_init),
      .valid_i(crc_beat),
      .data_i (beat_masked),
      .bytes_i(beat_bytes),
      .crc_o  (crc_value)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= WARP_IDLE;
      aborted_q       <= 1'b0;
      error_q         <= 1'b0;
      ar_done_q       <= 1'b0;
      r_done_q        <= 1'b0;
      outstanding_q   <= '0;
      ar_hold_q       <= 1'b0;
      sig_in_valid_q  <= 1'b0;
      sig_crc_valid_q <= 1'b0;
      sig_sum_q       <= '0;
      flush_q         <= '0;
      status_q        <= ST_OK;
      evt_q           <= '0;
      ar_col_q        <= '0;
      ar_row_q        <= '0;
      r_col_q         <= '0;
      r_row_q         <= '0;
    end else begin
      evt_q <= '0;
      ar_hold_q <= crc_req_o.ar_valid && !crc_rsp_i.ar_ready;
      outstanding_q <= outstanding_q + OutstandingW'(ar_fire) -
          OutstandingW'(r_fire && crc_rsp_i.r.last);

      unique case (state_q)
        WARP_IDLE: begin
          if (job_valid_i) begin
            state_q   <= WARP_WAIT;
            aborted_q <= 1'b0;
            error_q   <= 1'b0;
          end
        end
        WARP_WAIT: begin
          if (abort_i) begin
            state_q   <= WARP_RESULT;
            aborted_q <= 1'b1;
          end else if (start) begin
            state_q   <= WARP_CRC;
            sig_sum_q <= '0;
            ar_col_q  <= '0;
            ar_row_q  <= '0;
            r_col_q   <= '0;
            r_row_q   <= '0;
            ar_done_q <= row_beats_q == '0 || job_q.setup.bp_height == '0;
            r_done_q  <= row_beats_q == '0 || job_q.setup.bp_height == '0;
          end
        end
        WARP_CRC: begin
          if (stop) begin
            state_q   <= WARP_DRAIN;
            aborted_q <= 1'b1;
          end else if (r_done_q) begin
            state_q <= WARP_FLUSH;
            flush_q <= '0;
          end
        end
        WARP_FLUSH: begin
          flush_q <= flush_q + 1'b1;
          if (32'(flush_q) == FlushCycles - 1) state_q <= WARP_JOIN;
        end
        WARP_JOIN: begin
          if (abort_i) begin
            aborted_q <= 1'b1;
          end else if (rs_idle) begin
            state_q <= WARP_RESULT;
            if (error_q || rs_error) status_q <= ST_ERROR;
            else if (sig_sum_q != expect_sig_q) status_q <= ST_INTEGRITY;
            else status_q <= ST_OK;
          end
        end
        WARP_DRAIN: begin
          if (outstanding_q == '0 && !ar_hold_q && rs_idle) state_q <= WARP_RESULT;
        end
        WARP_RESULT: begin
          if (crc_ready_i) state_q <= WARP_IDLE;
        end
        default: state_q <= WARP_IDLE;
      endcase
      if (aborted_q && state_q != WARP_RESULT) status_q <= ST_ABORTED;
      if (state_q == WARP_WAIT && abort_i) status_q <= ST_ABORTED;

      if (rs_error) error_q <= 1'b1;

      // Walk requests in raster order
      if (ar_fire) begin
        if (ar_col_q + row_beats_t'(burst_beats) == row_beats_q) begin
          ar_col_q <= '0;
          ar_row_q <= ar_row_q + 1'b1;
          if (ar_row_q + 1'b1 == job_q.setup.bp_height) ar_done_q <= 1'b1;
        end else begin
          ar_col_q <= ar_col_q + row_beats_t'(burst_beats);
        end
      end

      // Walk responses the same way
      if (state_q == WARP_CRC && r_fire) begin
        if (crc_rsp_i.r.resp[1]) begin
          error_q           <= 1'b1;
          evt_q.uncorrected <= ecc_count_t'(1);
          evt_q.array_id    <= ARR_AXI_SHARED;
          evt_q.index       <= r_addr_q[35:4];
        end
        if (r_row_last) begin
          r_col_q <= '0;
          r_row_q <= r_row_q + 1'b1;
          if (r_row_q + 1'b1 == job_q.setup.bp_height) r_done_q <= 1'b1;
        end else begin
          r_col_q <= r_col_q + 1'b1;
        end
      end

      // Signature valid bits
      sig_in_valid_q  <= crc_beat;
      sig_crc_valid_q <= sig_in_valid_q;
      if (sig_crc_valid_q) sig_sum_q <= sig_sum_q + sig_crc_q;
    end
  end

  // Job and address registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_beats_q <= '0;
      odd_width_q <= 1'b0;
    end else if (state_q == WARP_IDLE && job_valid_i) begin
      row_beats_q <= row_beats_t'((14'(job_i.setup.bp_width) + 14'd1) >> 1);
      odd_width_q <= job_i.setup.bp_width[0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == WARP_IDLE && job_valid_i) job_q <= job_i;
    if (start) begin
      expect_sig_q  <= bp_signature_i;
      ar_row_addr_q <= job_q.desc.bp_base;
      ar_addr_q     <= job_q.desc.bp_base;
      r_addr_q      <= job_q.desc.bp_base;
      r_row_next_q  <= job_q.desc.bp_base + AXI_ADDR_W'(job_q.desc.bp_pitch);
      r_beat_next_q <= job_q.desc.bp_base + AXI_ADDR_W'(16);
    end
    if (ar_fire) begin
      if (ar_col_q + row_beats_t'(burst_beats) == row_beats_q) begin
        ar_row_addr_q <= ar_row_addr_q + AXI_ADDR_W'(job_q.desc.bp_pitch);
        ar_addr_q     <= ar_row_addr_q + AXI_ADDR_W'(job_q.desc.bp_pitch);
      end else begin
        ar_addr_q <= ar_addr_q + {31'h0, burst_beats, 4'h0};
      end
    end
    // Step the read-back address from sums kept ready, so that the response handshake only
    // selects them
    if (state_q == WARP_CRC && r_fire) begin
      if (r_row_last) begin
        r_addr_q      <= r_row_next_q;
        r_row_next_q  <= r_row_next_q + AXI_ADDR_W'(job_q.desc.bp_pitch);
        r_beat_next_q <= r_row_next_q + AXI_ADDR_W'(16);
      end else begin
        r_addr_q      <= r_beat_next_q;
        r_beat_next_q <= r_beat_next_q + AXI_ADDR_W'(16);
      end
    end

    // Sign each read-back beat whole, the padding after an odd row included, so that a
    // changed padding byte breaks the match although it is not part of the CRC
    if (crc_beat) begin
      sig_line_q <= r_addr_q[39:4];
      sig_data_q <= crc_rsp_i.r.resp[1] ? '0 : crc_rsp_i.r.data;
    end
    if (sig_in_valid_q) sig_crc_q <= beat_signature(sig_line_q, sig_data_q);

    if (state_q == WARP_FLUSH) crc_value_q <= crc_value;
  end

  // Resampling runs beside the read-back and stops with it on an abort
  assign rs_stop  = abort_i || stop || aborted_q;
  assign rs_idle  = walk_idle && fill_idle && write_idle;
  assign rs_error = fill_error || cache_error || write_error;

  mvr_wp_walk #(
      .WRITE_BEATS(WriteBeats)
  ) u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .stop_i      (rs_stop),
      .job_i       (job_q),
      .idle_o      (walk_idle),
      .box_valid_o (box_valid),
      .box_ready_i (box_ready),
      .box_o       (box),
      .box_empty_o (box_empty),
      .box_buffer_o(box_buffer),
      .fill_done_i (fill_done),
      .pix_valid_o (pix_valid),
      .pix_o       (pix),
      .pix_buffer_o(pix_buffer),
      .aw_valid_o  (burst_valid),
      .aw_ready_i  (burst_ready),
      .aw_o        (burst),
      .beat_free_i (beat_free)
  );

  mvr_wp_fill #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_fill (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .stop_i        (rs_stop),
      .job_i         (job_q),
      .idle_o        (fill_idle),
      .box_valid_i   (box_valid),
      .box_ready_o   (box_ready),
      .box_i         (box),
      .box_empty_i   (box_empty),
      .box_buffer_i  (box_buffer),
      .done_o        (fill_done),
      .tile_req_o    (tile_req_o),
      .tile_rsp_i    (tile_rsp_i),
      .write_o       (cache_write),
      .write_buffer_o(cache_buffer),
      .write_parity_o(cache_parity),
      .write_addr_o  (cache_addr),
      .write_data_o  (cache_data),
      .error_o       (fill_error),
      .evt_o         (wp_evt_o[0])
  );

  mvr_wp_cache u_cache (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bp_width_i    (job_q.setup.bp_width),
      .bp_height_i   (job_q.setup.bp_height),
      .write_i       (cache_write),
      .write_buffer_i(cache_buffer),
      .write_parity_i(cache_parity),
      .write_addr_i  (cache_addr),
      .write_data_i  (cache_data),
      .pix_valid_i   (pix_valid),
      .pix_i         (pix),
      .pix_buffer_i  (pix_buffer),
      .taps_valid_o  (taps_valid),
      .taps_o        (taps),
      .error_o       (cache_error),
      .evt_o         (wp_evt_o[2:5])
  );

  mvr_wp_filter u_filter (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .taps_valid_i(taps_valid),
      .taps_i      (taps),
      .pix_valid_o (filtered_valid),
      .pix_dummy_o (filtered_dummy),
      .pix_rgba_o  (filtered_rgba)
  );

  mvr_wp_write #(
      .axi_req_t  (axi_req_t),
      .axi_rsp_t  (axi_rsp_t),
      .WRITE_BEATS(WriteBeats)
  ) u_write (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .stop_i     (rs_stop),
      .walk_idle_i(walk_idle),
      .idle_o     (write_idle),
      .aw_valid_i (burst_valid),
      .aw_ready_o (burst_ready),
      .aw_i       (burst),
      .issue_i    (pix_valid),
      .pix_valid_i(filtered_valid),
      .pix_dummy_i(filtered_dummy),
      .pix_rgba_i (filtered_rgba),
      .beat_free_o(beat_free),
      .img_req_o  (img_req_o),
      .img_rsp_i  (img_rsp_i),
      .error_o    (write_error),
      .evt_o      (wp_evt_o[1])
  );

  // Read requests
  always_comb begin
    crc_req_o = '0;
    crc_req_o.ar.id = AXI_ID_W'(5);
    crc_req_o.ar.addr = ar_addr_q;
    crc_req_o.ar.len = AXI_LEN_W'(burst_beats - 5'd1);
    crc_req_o.ar.size = 3'd4;
    crc_req_o.ar.burst = AXI_BURST_INCR;
    crc_req_o.ar.cache = 4'b0011;
    crc_req_o.ar_valid = (state_q == WARP_CRC && !ar_done_q && !stop &&
                          32'(outstanding_q) < MaxOutstanding) ||
        ar_hold_q;
    crc_req_o.r_ready = 1'b1;
    crc_req_o.b_ready = 1'b1;
  end

  // Write channels and read ID are not used on this port
  logic unused;
  assign unused = ^{crc_rsp_i.aw_ready, crc_rsp_i.w_ready, crc_rsp_i.b, crc_rsp_i.b_valid,
                    crc_rsp_i.r.id, crc_rsp_i.r.resp[0], job_q.ring_slot};

  assign job_ready_o = state_q == WARP_IDLE;
  assign crc_valid_o = state_q == WARP_RESULT;
  assign crc_o = aborted_q ? '0 : crc_value_q;
  assign crc_status_o = status_q;
  assign evt_o = evt_q;
  assign busy_o = state_q != WARP_IDLE;

`ifndef SYNTHESIS
  // Request held until accepted, payload stable
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      crc_req_o.ar_valid && !crc_rsp_i.ar_ready |=> crc_req_o.ar_valid && $stable(
      crc_req_o.ar
  ))
  else $error("CRC read request dropped or changed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      crc_req_o.ar_valid |-> crc_req_o.ar.addr[11:4] + 9'(crc_req_o.ar.len) <= 9'd255)
  else $error("CRC burst crosses a 4 KiB boundary");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      crc_req_o.ar_valid |-> crc_req_o.ar.len < 8'(MaxBurst))
  else $error("CRC burst too long");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      crc_valid_o && !crc_ready_i |=> crc_valid_o && $stable(
      crc_o
  ) && $stable(
      crc_status_o
  ))
  else $error("CRC result dropped or changed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> outstanding_q != '0)
  else $error("CRC beat without a burst");

  // Response walker follows the request walker
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == WARP_CRC && r_fire |-> r_addr_q[3:0] == 4'h0)
  else $error("CRC beat address misaligned");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == WARP_RESULT |-> outstanding_q == '0)
  else $error("CRC result with reads outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !crc_req_o.aw_valid && !crc_req_o.w_valid)
  else $error("write on the CRC port");

  // The resampling is finished before the result, and nothing of it starts early
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == WARP_RESULT |-> rs_idle)
  else $error("warp result while resampling");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == WARP_IDLE || state_q == WARP_WAIT |-> !tile_req_o.ar_valid && !img_req_o.aw_valid)
  else $error("resampling before the base plane is complete");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      img_req_o.aw_valid |-> img_req_o.aw.addr >= job_q.desc.img_base &&
      img_req_o.aw.addr + AXI_ADDR_W'({img_req_o.aw.len, 4'h0}) < job_q.desc.img_base +
      AXI_ADDR_W'(job_q.desc.img_pitch) * AXI_ADDR_W'(job_q.desc.img_height))
  else $error("image write beyond the image rows");
`endif

endmodule
