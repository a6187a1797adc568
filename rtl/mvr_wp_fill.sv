// Warp tile fill

module mvr_wp_fill #(
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              stop_i,
    input  mvr_pkg::job_cfg_t job_i,
    output logic              idle_o,

    input  logic             box_valid_i,
    output logic             box_ready_o,
    input  mvr_pkg::wp_box_t box_i,
    input  logic             box_empty_i,
    input  logic             box_buffer_i,
    output logic             done_o,

    // Tile reads on the shared manager
    output axi_req_t tile_req_o,
    input  axi_rsp_t tile_rsp_i,

    // Beat into the cache: even pixel in the low half
    output logic                        write_o,
    output logic                        write_buffer_o,
    output logic                        write_parity_o,
    output logic                [  7:0] write_addr_o,
    output logic                [127:0] write_data_o,
    output logic                        error_o,
    output mvr_pkg::ecc_event_t         evt_o
);

  import mvr_pkg::*;

  // Six row bursts in flight cover the 40-cycle memory at about one beat per cycle
  localparam int unsigned MaxOutstanding = 6;
  localparam int unsigned OutstandingW = $clog2(MaxOutstanding + 1);
  localparam int unsigned PitchW = 32;

  typedef logic [BP_COORD_W-2:0] beat_idx_t;

  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_ROW,
    FILL_RUN,
    FILL_DRAIN
  } fill_state_e;

  fill_state_e state_q;
  wp_box_t box_q;
  logic buffer_q;
  logic [OutstandingW-1:0] outstanding_q;
  logic ar_hold_q;
  logic ar_done_q;
  logic r_done_q;
  logic error_q;
  logic done_q;
  ecc_event_t evt_q;

  axi_addr_t ar_row_addr_q;
  axi_addr_t ar_addr_q;
  logic [4:0] ar_left_q;
  bp_coord_t ar_row_q;
  bp_coord_t r_row_q;
  beat_idx_t r_beat_q;
  axi_addr_t r_row_addr_q;
  axi_addr_t r_beat_addr;

  beat_idx_t beat_first;
  beat_idx_t beat_last;
  logic [4:0] row_beats;
  logic [8:0] to_boundary;
  logic [4:0] burst_beats;
  logic ar_fire;
  logic r_fire;
  logic r_row_end;
  logic row_mul_valid;
  logic [BP_COORD_W+PitchW-1:0] row_offset;

  assign beat_first = box_q.u_first[BP_COORD_W-1:1];
  assign beat_last  = box_q.u_last[BP_COORD_W-1:1];
  assign row_beats  = 5'(beat_last - beat_first) + 5'd1;

  // Row start address of the box's first row
  mvr_mul #(
      .A_W   (BP_COORD_W),
      .B_W   (PitchW),
      .SIGNED(1'b0)
  ) u_row_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(box_valid_i && box_ready_o && !box_empty_i),
      .a_i    (box_i.v_first),
      .b_i    (job_i.desc.bp_pitch),
      .valid_o(row_mul_valid),
      .p_o    (row_offset)
  );

  // Split each row at 4 KiB
  assign to_boundary = 9'd256 - 9'(ar_addr_q[11:4]);
  assign burst_beats = 9'(ar_left_q) < to_boundary ? ar_left_q : 5'(to_boundary);

  assign ar_fire = tile_req_o.ar_valid && tile_rsp_i.ar_ready;
  assign r_fire = tile_rsp_i.r_valid;
  assign r_row_end = r_beat_q == beat_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= FILL_IDLE;
      outstanding_q <= '0;
      ar_hold_q     <= 1'b0;
      ar_done_q     <= 1'b1;
      r_done_q      <= 1'b1;
      ar_left_q     <= '0;
      ar_row_q      <= '0;
      r_row_q       <= '0;
      r_beat_q      <= '0;
      evt_q         <= '0;
      error_q       <= 1'b0;
      done_q        <= 1'b0;
    end else begin
      ar_hold_q <= tile_req_o.ar_valid && !tile_rsp_i.ar_ready;
      outstanding_q <= outstanding_q + OutstandingW'(ar_fire) -
          OutstandingW'(r_fire && tile_rsp_i.r.last);
      evt_q <= '0;
      error_q <= 1'b0;
      done_q <= 1'b0;

      unique case (state_q)
        FILL_IDLE: begin
          if (box_valid_i && box_empty_i) begin
            done_q <= 1'b1;
          end else if (box_valid_i) begin
            state_q   <= FILL_ROW;
            ar_done_q <= 1'b0;
            r_done_q  <= 1'b0;
          end
        end
        FILL_ROW: begin
          if (row_mul_valid) begin
            state_q   <= FILL_RUN;
            ar_row_q  <= box_q.v_first;
            ar_left_q <= row_beats;
            r_row_q   <= box_q.v_first;
            r_beat_q  <= beat_first;
          end
        end
        FILL_RUN: begin
          if (r_done_q) begin
            state_q <= FILL_IDLE;
            done_q  <= 1'b1;
          end
        end
        FILL_DRAIN: if (outstanding_q == '0 && !ar_hold_q) state_q <= FILL_IDLE;
        default: state_q <= FILL_IDLE;
      endcase
      if (stop_i && state_q != FILL_IDLE && state_q != FILL_DRAIN) state_q <= FILL_DRAIN;

      // Walk requests row by row
      if (ar_fire) begin
        if (burst_beats == ar_left_q) begin
          ar_left_q <= row_beats;
          ar_row_q  <= ar_row_q + 1'b1;
          if (ar_row_q == box_q.v_last) ar_done_q <= 1'b1;
        end else begin
          ar_left_q <= ar_left_q - burst_beats;
        end
      end

      // Walk responses the same way
      if (r_fire && state_q == FILL_RUN) begin
        if (tile_rsp_i.r.resp[1]) begin
          error_q           <= 1'b1;
          evt_q.uncorrected <= ecc_count_t'(1);
          evt_q.array_id    <= ARR_AXI_SHARED;
          evt_q.index       <= r_beat_addr[35:4];
        end
        if (r_row_end) begin
          r_beat_q <= beat_first;
          r_row_q  <= r_row_q + 1'b1;
          if (r_row_q == box_q.v_last) r_done_q <= 1'b1;
        end else begin
          r_beat_q <= r_beat_q + 1'b1;
        end
      end
    end
  end

  // Take the box and its buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      box_q    <= '0;
      buffer_q <= 1'b0;
    end else if (state_q == FILL_IDLE && box_valid_i) begin
      box_q    <= box_i;
      buffer_q <= box_buffer_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == FILL_ROW && row_mul_valid) begin
      ar_row_addr_q <= job_i.desc.bp_base + AXI_ADDR_W'(row_offset);
      ar_addr_q <= job_i.desc.bp_base + AXI_ADDR_W'(row_offset) + AXI_ADDR_W'({beat_first, 4'h0});
      r_row_addr_q <= job_i.desc.bp_base + AXI_ADDR_W'(row_offset);
    end
    if (r_fire && state_q == FILL_RUN && r_row_end) begin
      r_row_addr_q <= r_row_addr_q + AXI_ADDR_W'(job_i.desc.bp_pitch);
    end
    if (ar_fire) begin
      if (burst_beats == ar_left_q) begin
        ar_row_addr_q <= ar_row_addr_q + AXI_ADDR_W'(job_i.desc.bp_pitch);
        ar_addr_q <= ar_row_addr_q + AXI_ADDR_W'(job_i.desc.bp_pitch) +
            AXI_ADDR_W'({beat_first, 4'h0});
      end else begin
        ar_addr_q <= ar_addr_q + AXI_ADDR_W'({burst_beats, 4'h0});
      end
    end
  end

  always_comb begin
    tile_req_o = '0;
    tile_req_o.ar.id = AXI_ID_W'(4);
    tile_req_o.ar.addr = ar_addr_q;
    tile_req_o.ar.len = AXI_LEN_W'(burst_beats - 5'd1);
    tile_req_o.ar.size = 3'd4;
    tile_req_o.ar.burst = AXI_BURST_INCR;
    tile_req_o.ar.cache = 4'b0011;
    tile_req_o.ar_valid = (state_q == FILL_RUN && !ar_done_q && !stop_i &&
                           32'(outstanding_q) < MaxOutstanding) || ar_hold_q;
    tile_req_o.r_ready = 1'b1;
    tile_req_o.b_ready = 1'b1;
  end

  // A beat that returned an error enters the cache as zero
  assign write_o = r_fire && state_q == FILL_RUN;
  assign write_buffer_o = buffer_q;
  assign write_parity_o = r_row_q[0];
  assign write_addr_o = {r_row_q[4:1], r_beat_q[3:0]};
  assign write_data_o = tile_rsp_i.r.resp[1] ? '0 : tile_rsp_i.r.data;

  assign box_ready_o = state_q == FILL_IDLE;
  assign done_o = done_q;
  assign idle_o = state_q == FILL_IDLE && outstanding_q == '0 && !ar_hold_q;
  assign error_o = error_q;
  assign evt_o = evt_q;

  // Address of the beat now arriving, for the error log
  assign r_beat_addr = r_row_addr_q + AXI_ADDR_W'({r_beat_q, 4'h0});

  logic unused;
  assign unused = ^{r_beat_addr[39:36], r_beat_addr[3:0],
                    tile_rsp_i.aw_ready, tile_rsp_i.w_ready, tile_rsp_i.b, tile_rsp_i.b_valid,
                    tile_rsp_i.r.id, tile_rsp_i.r.resp[0], row_offset, job_i};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tile_req_o.ar_valid && !tile_rsp_i.ar_ready |=> tile_req_o.ar_valid && $stable(
      tile_req_o.ar
  ))
  else $error("tile read request dropped or changed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tile_req_o.ar_valid |-> tile_req_o.ar.addr[11:4] + 9'(tile_req_o.ar.len) <= 9'd255)
  else $error("tile burst crosses a 4 KiB boundary");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tile_req_o.ar_valid |-> tile_req_o.ar.len < 8'd16)
  else $error("tile burst too long");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      box_valid_i && box_ready_o && !box_empty_i |->
      box_i.u_last[BP_COORD_W-1:1] - box_i.u_first[BP_COORD_W-1:1] < (BP_COORD_W - 1)'(WP_CACHE_SIDE / 2) &&
      box_i.v_last - box_i.v_first < bp_coord_t'(WP_CACHE_SIDE))
  else $error("tile box larger than the cache");

  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> outstanding_q != '0)
  else $error("tile beat without a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !tile_req_o.aw_valid && !tile_req_o.w_valid)
  else $error("write on the tile port");
`endif

endmodule
