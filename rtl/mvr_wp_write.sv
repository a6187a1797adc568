// Warp image writes

module mvr_wp_write #(
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t,
    parameter int unsigned WRITE_BEATS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic stop_i,
    input  logic walk_idle_i,
    output logic idle_o,

    // Bursts from the walk
    input  logic            aw_valid_i,
    output logic            aw_ready_o,
    input  mvr_pkg::wp_aw_t aw_i,

    // Pixels issued by the walk and pixels from the filter
    input  logic        issue_i,
    input  logic        pix_valid_i,
    input  logic        pix_dummy_i,
    input  logic [31:0] pix_rgba_i,
    output logic [ 1:0] beat_free_o,

    // Image writes on the shared manager
    output axi_req_t img_req_o,
    input  axi_rsp_t img_rsp_i,

    output logic                error_o,
    output mvr_pkg::ecc_event_t evt_o
);

  import mvr_pkg::*;

  localparam int unsigned InflightW = 6;
  localparam int unsigned BurstDepth = 4;
  localparam int unsigned BresW = 5;
  localparam int unsigned ResponseDepth = 8;

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
  } beat_t;

  typedef enum logic [1:0] {
    WRITE_IDLE,
    WRITE_ADDR,
    WRITE_DATA
  } write_state_e;

  write_state_e state_q;

  logic [1:0] slot_q;
  beat_t assembly_q;
  logic [InflightW-1:0] inflight_q;

  logic beat_push;
  beat_t beat_in;
  logic beat_push_ready;
  logic beat_valid;
  logic beat_pop;
  beat_t beat_out;
  logic [$clog2(WRITE_BEATS+1)-1:0] beat_count;

  logic burst_valid;
  logic burst_pop;
  wp_aw_t burst_head;
  logic [$clog2(BurstDepth+1)-1:0] burst_count;

  logic current_valid_q;
  axi_addr_t current_addr_q;
  logic [2:0] current_left_q;
  axi_ax_t aw_q;
  logic [4:0] data_left_q;
  logic [BresW-1:0] bresp_q;
  logic flush_partial;

  logic [8:0] to_boundary;
  logic [2:0] burst_beats;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic error_q;
  ecc_event_t evt_q;
  logic index_ready;
  logic index_valid;
  logic [31:0] index_head;
  logic [$clog2(ResponseDepth+1)-1:0] index_count;

  // Pack pixels into beats, R in the lowest byte
  assign beat_push = pix_valid_i && slot_q == 2'd3;
  always_comb begin
    beat_in = assembly_q;
    beat_in.data[32*slot_q+:32] = pix_rgba_i;
    beat_in.strb[4*slot_q+:4] = pix_dummy_i ? 4'h0 : 4'hF;
  end

  mvr_fifo #(
      .T    (beat_t),
      .DEPTH(WRITE_BEATS)
  ) u_beats (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(beat_push),
      .push_ready_o(beat_push_ready),
      .push_data_i (beat_in),
      .pop_valid_o (beat_valid),
      .pop_ready_i (beat_pop),
      .pop_data_o  (beat_out),
      .count_o     (beat_count)
  );

  mvr_fifo #(
      .T    (wp_aw_t),
      .DEPTH(BurstDepth)
  ) u_bursts (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_valid_i),
      .push_ready_o(aw_ready_o),
      .push_data_i (aw_i),
      .pop_valid_o (burst_valid),
      .pop_ready_i (burst_pop),
      .pop_data_o  (burst_head),
      .count_o     (burst_count)
  );

  // Keep the first beat address of each burst until its write response
  mvr_fifo #(
      .T    (logic [31:0]),
      .DEPTH(ResponseDepth)
  ) u_indices (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_fire),
      .push_ready_o(index_ready),
      .push_data_i (32'(aw_q.addr >> 4)),
      .pop_valid_o (index_valid),
      .pop_ready_i (b_fire),
      .pop_data_o  (index_head),
      .count_o     (index_count)
  );

  // Split at 4 KiB and send a burst only once all its beats are buffered
  assign to_boundary = 9'd256 - 9'(current_addr_q[11:4]);
  assign burst_beats = 9'(current_left_q) < to_boundary ? current_left_q : 3'(to_boundary);
  assign burst_pop = burst_valid && (!current_valid_q || stop_i);

  assign aw_fire = img_req_o.aw_valid && img_rsp_i.aw_ready;
  assign w_fire = img_req_o.w_valid && img_rsp_i.w_ready;
  assign b_fire = img_rsp_i.b_valid;
  assign beat_pop = w_fire || (stop_i && state_q == WRITE_IDLE && beat_valid);
  // After an abort the walk may have stopped inside a beat. Drop that beat once nothing is in
  // flight, and hand its credit back, so the walk ends with all its credits.
  assign flush_partial = stop_i && walk_idle_i && inflight_q == '0 && slot_q != 2'd0 &&
      !pix_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= WRITE_IDLE;
      slot_q          <= '0;
      inflight_q      <= '0;
      current_valid_q <= 1'b0;
      current_left_q  <= '0;
      data_left_q     <= '0;
      bresp_q         <= '0;
      error_q         <= 1'b0;
      evt_q           <= '0;
    end else begin
      inflight_q <= inflight_q + InflightW'(issue_i) - InflightW'(pix_valid_i);
      bresp_q <= bresp_q + BresW'(aw_fire) - BresW'(b_fire);
      error_q <= 1'b0;
      evt_q <= '0;

      if (pix_valid_i) slot_q <= slot_q + 1'b1;
      if (flush_partial) slot_q <= '0;

      if (burst_pop) begin
        current_valid_q <= !stop_i;
        current_left_q  <= burst_head.beats;
      end

      unique case (state_q)
        WRITE_IDLE: begin
          if (stop_i) begin
            current_valid_q <= 1'b0;
          end else if (current_valid_q && 32'(beat_count) >= 32'(burst_beats) && index_ready) begin
            state_q <= WRITE_ADDR;
            data_left_q <= 5'(burst_beats);
            if (burst_beats == current_left_q) current_valid_q <= 1'b0;
            current_left_q <= current_left_q - burst_beats;
          end
        end
        WRITE_ADDR: if (aw_fire) state_q <= WRITE_DATA;
        WRITE_DATA: begin
          if (w_fire) begin
            data_left_q <= data_left_q - 1'b1;
            if (data_left_q == 5'd1) state_q <= WRITE_IDLE;
          end
        end
        default: state_q <= WRITE_IDLE;
      endcase

      if (b_fire && img_rsp_i.b.resp[1]) begin
        error_q           <= 1'b1;
        evt_q.uncorrected <= ecc_count_t'(1);
        evt_q.array_id    <= ARR_AXI_SHARED;
        evt_q.index       <= index_head;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pix_valid_i) assembly_q <= beat_in;
    if (burst_pop) current_addr_q <= burst_head.addr;
    if (state_q == WRITE_IDLE && current_valid_q && 32'(beat_count) >= 32'(burst_beats) &&
        index_ready) begin
      aw_q <= '0;
      aw_q.id <= AXI_ID_W'(6);
      aw_q.addr <= current_addr_q;
      aw_q.len <= AXI_LEN_W'(burst_beats - 3'd1);
      aw_q.size <= 3'd4;
      aw_q.burst <= AXI_BURST_INCR;
      aw_q.cache <= 4'b0011;
      current_addr_q <= current_addr_q + AXI_ADDR_W'({burst_beats, 4'h0});
    end
  end

  always_comb begin
    img_req_o = '0;
    img_req_o.aw = aw_q;
    img_req_o.aw_valid = state_q == WRITE_ADDR;
    img_req_o.w.data = beat_out.data;
    img_req_o.w.strb = beat_out.strb;
    img_req_o.w.last = data_left_q == 5'd1;
    img_req_o.w_valid = state_q == WRITE_DATA && beat_valid;
    img_req_o.b_ready = 1'b1;
    img_req_o.r_ready = 1'b1;
  end

  assign beat_free_o = 2'(beat_pop) + 2'(flush_partial);
  assign idle_o = state_q == WRITE_IDLE && !current_valid_q && !burst_valid && !beat_valid &&
      slot_q == '0 && inflight_q == '0 && bresp_q == '0;
  assign error_o = error_q;
  assign evt_o = evt_q;

  logic unused;
  assign unused = ^{burst_count, index_count, img_rsp_i.ar_ready, img_rsp_i.r, img_rsp_i.r_valid,
                    img_rsp_i.b.id, img_rsp_i.b.resp[0]};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      img_req_o.aw_valid && !img_rsp_i.aw_ready |=> img_req_o.aw_valid && $stable(
      img_req_o.aw
  ))
  else $error("image write address dropped or changed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      img_req_o.w_valid && !img_rsp_i.w_ready |=> img_req_o.w_valid && $stable(
      img_req_o.w
  ))
  else $error("image write data dropped or changed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      img_req_o.aw_valid |-> img_req_o.aw.addr[11:4] + 9'(img_req_o.aw.len) <= 9'd255)
  else $error("image burst crosses a 4 KiB boundary");

  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_push |-> beat_push_ready)
  else $error("image beat buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> bresp_q != '0 && index_valid)
  else $error("image write response without a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> index_ready)
  else $error("image burst address queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !img_req_o.ar_valid)
  else $error("read on the image port");
`endif

endmodule
