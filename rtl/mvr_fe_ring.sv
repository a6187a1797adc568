// Descriptor ring fetch

module mvr_fe_ring #(
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                      enable_i,
    input mvr_pkg::axi_addr_t        ring_base_i,
    input logic               [15:0] ring_size_i,
    input logic               [15:0] ring_head_i,
    input logic                      ring_reset_i,
    input logic                      check_free_i,

    output logic                     alloc_valid_o,
    input  logic                     alloc_ready_i,
    output logic              [15:0] alloc_slot_o,
    input  mvr_pkg::rec_idx_t        alloc_index_i,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output logic                        out_valid_o,
    input  logic                        out_ready_i,
    output mvr_pkg::desc_words_t        out_words_o,
    output logic                 [15:0] out_slot_o,
    output mvr_pkg::rec_idx_t           out_index_o,
    output logic                        out_error_o,

    output mvr_pkg::ecc_event_t evt_o,
    output mvr_pkg::job_id_t    evt_job_o,

    output logic busy_o
);

  import mvr_pkg::*;

  localparam int unsigned UsedBeats = DESC_USED_WORDS / 4;
  localparam int unsigned BeatIdxW = $clog2(DESC_BEATS);

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_ADDR,
    FETCH_DATA
  } fetch_state_e;

  fetch_state_e state_q;
  logic [15:0] fetch_ptr_q;
  logic [15:0] slot_q;
  rec_idx_t index_q;
  logic [BeatIdxW-1:0] beat_q;
  logic error_q;
  logic full_q;
  desc_words_t words_q;
  ecc_event_t evt_q;
  job_id_t evt_job_q;
  logic start;
  logic [15:0] next_ptr;

  // Fetch when the ring holds work and the check stage, this buffer included, is free
  assign start = state_q == FETCH_IDLE && enable_i && ring_head_i != fetch_ptr_q && !full_q &&
      check_free_i;
  assign next_ptr = (fetch_ptr_q + 16'd1 >= ring_size_i) ? 16'd0 : fetch_ptr_q + 16'd1;

  assign alloc_valid_o = start;
  assign alloc_slot_o = fetch_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= FETCH_IDLE;
      fetch_ptr_q <= '0;
      slot_q      <= '0;
      index_q     <= '0;
      beat_q      <= '0;
      error_q     <= 1'b0;
      full_q      <= 1'b0;
    end else begin
      // Restart at slot 0 when the ring is resized; the registers allow it only when idle
      if (ring_reset_i) fetch_ptr_q <= '0;
      unique case (state_q)
        FETCH_IDLE: begin
          if (start && alloc_ready_i) begin
            state_q     <= FETCH_ADDR;
            slot_q      <= fetch_ptr_q;
            index_q     <= alloc_index_i;
            fetch_ptr_q <= next_ptr;
            beat_q      <= '0;
            error_q     <= 1'b0;
          end
        end
        FETCH_ADDR: begin
          if (axi_rsp_i.ar_ready) state_q <= FETCH_DATA;
        end
        FETCH_DATA: begin
          if (axi_rsp_i.r_valid) begin
            beat_q <= beat_q + 1'b1;
            if (axi_rsp_i.r.resp[1]) error_q <= 1'b1;
            if (axi_rsp_i.r.last) begin
              state_q <= FETCH_IDLE;
              full_q  <= 1'b1;
            end
          end
        end
        default: state_q <= FETCH_IDLE;
      endcase

      // Hand the buffer to the check stage
      if (out_valid_o && out_ready_i) full_q <= 1'b0;
    end
  end

  // Capture the words that carry fields
  // Store an erroring beat as zeros, so the job ID reads 0 only when the first beat failed
  always_ff @(posedge clk_i) begin
    if (state_q == FETCH_DATA && axi_rsp_i.r_valid && 32'(beat_q) < UsedBeats) begin
      words_q[4*beat_q+:4] <= axi_rsp_i.r.resp[1] ? '0 : axi_rsp_i.r.data;
    end
  end

  // Log each erroring beat for the job ID read so far, 0 while the first beat is missing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_q     <= '0;
      evt_job_q <= '0;
    end else begin
      evt_q             <= '0;
      evt_q.array_id    <= ARR_AXI_SHARED;
      evt_q.uncorrected <= ecc_count_t'(state_q == FETCH_DATA && axi_rsp_i.r_valid &&
                                        axi_rsp_i.r.resp[1]);
      evt_q.index       <= 32'(axi_req_o.ar.addr >> 4) + 32'(beat_q);
      evt_job_q         <= beat_q == '0 ? '0 : words_q[DW_CTRL][D0_JOB_ID_LSB+:16];
    end
  end

  // Read request
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar.id    = AXI_ID_W'(0);
    axi_req_o.ar.addr  = ring_base_i + {16'h0000, slot_q, 8'h00};
    axi_req_o.ar.len   = AXI_LEN_W'(DESC_BEATS - 1);
    axi_req_o.ar.size  = 3'd4;
    axi_req_o.ar.burst = AXI_BURST_INCR;
    axi_req_o.ar_valid = state_q == FETCH_ADDR;
    axi_req_o.r_ready  = state_q == FETCH_DATA;
    axi_req_o.b_ready  = 1'b1;
  end

  // Write channels and read ID are not used on this port
  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.aw_ready, axi_rsp_i.w_ready, axi_rsp_i.b, axi_rsp_i.b_valid,
                        axi_rsp_i.r.id, axi_rsp_i.r.resp[0]};

  assign out_valid_o = full_q;
  assign out_words_o = words_q;
  assign out_slot_o = slot_q;
  assign out_index_o = index_q;
  assign out_error_o = error_q;
  assign evt_o = evt_q;
  assign evt_job_o = evt_job_q;
  assign busy_o = state_q != FETCH_IDLE || full_q;

`ifndef SYNTHESIS
  // Request held until accepted, payload stable
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ))
  else $error("descriptor read request dropped or changed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_slot_o
  ) && $stable(
      out_index_o
  ))
  else $error("descriptor hand-over dropped or changed");

  // The check stage takes the descriptor as it arrives
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_ready_i)
  else $error("fetched descriptor waits for the check stage");

  // Descriptor burst has exactly sixteen beats
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == FETCH_DATA && axi_rsp_i.r_valid |-> axi_rsp_i.r.last == (32'(beat_q) == DESC_BEATS - 1))
  else $error("descriptor burst length mismatch");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid |-> axi_req_o.ar.addr[7:0] == 8'h00)
  else $error("descriptor address not 256-byte aligned");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !axi_req_o.aw_valid && !axi_req_o.w_valid)
  else $error("write on the descriptor port");
`endif

endmodule
