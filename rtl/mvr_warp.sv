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
    input  logic              [ 1:0] abort_policy_i,

    // CRC reads on the shared manager
    output axi_req_t crc_req_o,
    input  axi_rsp_t crc_rsp_i,

    // Result to the record queue
    output logic                       crc_valid_o,
    input  logic                       crc_ready_i,
    output logic                [31:0] crc_o,
    output mvr_pkg::status_e           crc_status_o,
    output mvr_pkg::ecc_event_t        evt_o,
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

  typedef logic [RowBeatsW-1:0] row_beats_t;

  typedef enum logic [2:0] {
    WARP_IDLE,
    WARP_WAIT,
    WARP_CRC,
    WARP_FLUSH,
    WARP_DRAIN,
    WARP_RESULT
  } warp_state_e;

  // CRC-32 of one signature message: address[39:4] in five bytes, then sixteen data bytes
  function automatic logic [31:0] beat_signature(input logic [35:0] line, input logic [127:0] data);
    logic [SigBits-1:0] message;
    logic [31:0] crc;
    message = {data, 4'h0, line};
    crc = 32'hFFFF_FFFF;
    for (int unsigned bit_index = 0; bit_index < SigBits; bit_index++) begin
      crc = (crc >> 1) ^ ((crc[0] ^ message[bit_index]) ? CrcPoly : 32'h0);
    end
    return ~crc;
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
  axi_addr_t r_row_addr_q;
  axi_addr_t r_addr_q;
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

  assign start = state_q == WARP_WAIT && bp_writes_done_i && !abort_i;
  assign stop = abort_i || (crc_rsp_i.r.resp[1] && r_fire && abort_policy_i[POLICY_ABORT_AXI]);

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
  assign beat_masked = (r_row_last && odd_width_q) ? {64'h0, crc_rsp_i.r.data[63:0]} :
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
          if (32'(flush_q) == FlushCycles - 1) begin
            state_q <= WARP_RESULT;
            if (error_q) status_q <= ST_ERROR;
            else if (sig_sum_q != expect_sig_q) status_q <= ST_INTEGRITY;
            else status_q <= ST_OK;
          end
        end
        WARP_DRAIN: begin
          if (outstanding_q == '0 && !ar_hold_q) state_q <= WARP_RESULT;
        end
        WARP_RESULT: begin
          if (crc_ready_i) state_q <= WARP_IDLE;
        end
        default: state_q <= WARP_IDLE;
      endcase
      if (aborted_q && state_q != WARP_RESULT) status_q <= ST_ABORTED;
      if (state_q == WARP_WAIT && abort_i) status_q <= ST_ABORTED;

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
          evt_q.uncorrected <= 1'b1;
          evt_q.array_id    <= ARR_AXI_SHARED;
          evt_q.index       <= 16'd5;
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
  always_ff @(posedge clk_i) begin
    if (state_q == WARP_IDLE && job_valid_i) begin
      job_q       <= job_i;
      row_beats_q <= row_beats_t'((14'(job_i.setup.bp_width) + 14'd1) >> 1);
      odd_width_q <= job_i.setup.bp_width[0];
    end
    if (start) begin
      expect_sig_q  <= bp_signature_i;
      ar_row_addr_q <= job_q.desc.bp_base;
      ar_addr_q     <= job_q.desc.bp_base;
      r_row_addr_q  <= job_q.desc.bp_base;
      r_addr_q      <= job_q.desc.bp_base;
    end
    if (ar_fire) begin
      if (ar_col_q + row_beats_t'(burst_beats) == row_beats_q) begin
        ar_row_addr_q <= ar_row_addr_q + AXI_ADDR_W'(job_q.desc.bp_pitch);
        ar_addr_q     <= ar_row_addr_q + AXI_ADDR_W'(job_q.desc.bp_pitch);
      end else begin
        ar_addr_q <= ar_addr_q + {31'h0, burst_beats, 4'h0};
      end
    end
    if (state_q == WARP_CRC && r_fire) begin
      if (r_row_last) begin
        r_row_addr_q <= r_row_addr_q + AXI_ADDR_W'(job_q.desc.bp_pitch);
        r_addr_q     <= r_row_addr_q + AXI_ADDR_W'(job_q.desc.bp_pitch);
      end else begin
        r_addr_q <= r_addr_q + AXI_ADDR_W'(16);
      end
    end

    // Write signature over the read-back beats
    if (crc_beat) begin
      sig_line_q <= r_addr_q[39:4];
      sig_data_q <= beat_masked;
    end
    if (sig_in_valid_q) sig_crc_q <= beat_signature(sig_line_q, sig_data_q);

    if (state_q == WARP_FLUSH) crc_value_q <= crc_value;
  end

  // Read requests
  always_comb begin
    crc_req_o = '0;
    crc_req_o.ar.id = AXI_ID_W'(5);
    crc_req_o.ar.addr = ar_addr_q;
    crc_req_o.ar.len = AXI_LEN_W'(burst_beats - 5'd1);
    crc_req_o.ar.size = 3'd4;
    crc_req_o.ar.burst = AXI_BURST_INCR;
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
`endif

endmodule
