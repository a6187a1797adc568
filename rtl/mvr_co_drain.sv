// Base-plane row writer

module mvr_co_drain #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  mvr_pkg::axi_addr_t                      bp_base_i,
    input  logic               [              31:0] bp_pitch_i,
    input  mvr_pkg::bp_coord_t                      bp_width_i,
    input  logic                                    job_start_i,
    input  logic                                    abort_i,
    // One row of the strip, pixel k of the strip in bits 64k+63:64k
    input  logic                                    row_valid_i,
    output logic                                    row_ready_o,
    input  logic                                    row_first_i,
    input  mvr_pkg::bp_coord_t                      row_u0_i,
    input  logic               [CFG.strip_w*64-1:0] row_pixels_i,
    // Base-plane writes
    output axi_req_t                                bp_req_o,
    input  axi_rsp_t                                bp_rsp_i,
    output logic                                    idle_o,
    output logic               [              31:0] signature_o,
    output logic                                    axi_error_o
);

  import mvr_pkg::*;

  localparam int unsigned StripW = CFG.strip_w;
  localparam int unsigned BeatsMax = StripW / 2;
  localparam int unsigned BeatW = $clog2(BeatsMax + 1);
  localparam int unsigned BeatIndexW = $clog2(BeatsMax);
  localparam int unsigned PixW = $clog2(StripW + 1);
  localparam int unsigned PendW = 8;
  localparam logic [AXI_ID_W-1:0] WriteId = AXI_ID_W'(2);
  localparam int unsigned PageBeats = 4096 / 16;

  typedef enum logic [1:0] {
    StIdle,
    StBurst,
    StData
  } state_e;

  state_e state_q;
  logic [StripW*64-1:0] pixels_q;
  logic [BeatsMax-1:0][AXI_DATA_W-1:0] beats;
  logic full_q;
  logic [PixW-1:0] cols_q;
  logic [BeatW-1:0] beats_q;
  logic [BeatW-1:0] beat_q;
  logic [BeatW-1:0] left_q;
  axi_addr_t line_q;
  bp_coord_t row_u0_q;
  logic taken_q;
  axi_addr_t row_addr_q;
  axi_addr_t beat_addr;
  logic [PendW-1:0] pending_q;
  logic aw_valid_q;
  axi_addr_t aw_addr_q;
  logic [AXI_LEN_W-1:0] aw_len_q;
  logic w_valid_q;
  axi_data_t w_data_q;
  logic w_last_q;
  logic aborting_q;
  axi_addr_t base_q;
  logic [31:0] pitch_q;
  bp_coord_t width_q;
  axi_addr_t line_next_q;
  logic send;
  logic sent_q;
  logic hash_busy;
  axi_data_t beat_data;
  logic aw_free;
  logic w_free;
  logic aw_fire;
  logic b_fire;
  logic [BeatW-1:0] burst_beats;
  logic [BeatW-1:0] room;
  logic [PixW-1:0] cols;
  logic [BP_COORD_W:0] cols_wide;
  axi_addr_t line;

  assign aw_free = !aw_valid_q || bp_rsp_i.aw_ready;
  assign w_free  = !w_valid_q || bp_rsp_i.w_ready;
  assign aw_fire = aw_valid_q && bp_rsp_i.aw_ready;
  assign b_fire  = bp_rsp_i.b_valid;

  // Hold the job's base-plane geometry and the next row's line
  // The copies lag the ports by one cycle, which is safe because a job's first row arrives
  // many cycles after its descriptor, and the next line is ready long before a row is
  // taken again. This keeps the port and pitch adders off the row-address path.
  always_ff @(posedge clk_i) begin
    base_q      <= bp_base_i;
    pitch_q     <= bp_pitch_i;
    width_q     <= bp_width_i;
    line_next_q <= line_q + AXI_ADDR_W'(pitch_q);
  end

  // Clip the row to the base-plane width
  always_comb begin
    cols_wide = {1'b0, width_q} - {1'b0, row_u0_q};
    if (cols_wide >= (BP_COORD_W + 1)'(StripW)) cols = PixW'(StripW);
    else cols = PixW'(cols_wide);
    line = row_first_i ? base_q : line_next_q;
  end

  // Size the row and find its address a cycle after it is taken
  // The abort reaches the row's select, so the sums start from the taken row's registers
  // instead. They are first read in the burst state, two cycles after the take.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) taken_q <= 1'b0;
    else taken_q <= row_valid_i && row_ready_o;
  end

  always_ff @(posedge clk_i) begin
    if (taken_q) row_addr_q <= line_q + AXI_ADDR_W'({row_u0_q, 3'b000});
  end

  assign beats = pixels_q;

  assign beat_addr = row_addr_q + AXI_ADDR_W'({beat_q, 4'h0});

  // Size the burst to the row and the 4 KB page
  always_comb begin
    room = BeatW'(PageBeats - 32'(beat_addr[11:4]));
    if (PageBeats - 32'(beat_addr[11:4]) > 32'(beats_q - beat_q)) room = beats_q - beat_q;
    burst_beats = room;
  end

  // Select the beat's two pixels; the half beat after an odd row's last pixel is written
  // as zero, with full strobes like every base-plane beat
  always_comb begin
    logic [31:0] second;
    second    = 32'({beat_q, 1'b1});
    beat_data = beats[beat_q[BeatIndexW-1:0]];
    if (second >= 32'(cols_q)) beat_data[127:64] = '0;
  end

  assign send = state_q == StData && w_free;

  // Sign each beat with its address as it is sent, then with its data a cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sent_q <= 1'b0;
    else sent_q <= send;
  end

  mvr_co_bsign u_sign (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_start_i (job_start_i),
      .clear_i     (1'b0),
      .beat_i      (send),
      .line_i      (beat_addr[AXI_ADDR_W-1:4]),
      .data_valid_i(sent_q),
      .data_i      (w_data_q),
      .signature_o (signature_o),
      .busy_o      (hash_busy)
  );

  // Walk rows, bursts and beats
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      full_q      <= 1'b0;
      aw_valid_q  <= 1'b0;
      w_valid_q   <= 1'b0;
      pending_q   <= '0;
      aborting_q  <= 1'b0;
      axi_error_o <= 1'b0;
      line_q      <= '0;
      cols_q      <= '0;
      beats_q     <= '0;
      beat_q      <= '0;
      left_q      <= '0;
      w_last_q    <= 1'b0;
    end else begin
      axi_error_o <= b_fire && bp_rsp_i.b.resp[1];

      if (abort_i) aborting_q <= 1'b1;
      else if (job_start_i) aborting_q <= 1'b0;

      pending_q <= pending_q + PendW'(aw_fire) - PendW'(b_fire);

      if (aw_fire) aw_valid_q <= 1'b0;
      if (w_valid_q && bp_rsp_i.w_ready) w_valid_q <= 1'b0;

      if (row_valid_i && row_ready_o) begin
        full_q   <= 1'b1;
        pixels_q <= row_pixels_i;
        beat_q   <= '0;
        line_q   <= line;
        row_u0_q <= row_u0_i;
      end
      if (taken_q) begin
        cols_q  <= cols;
        beats_q <= BeatW'((32'(cols) + 1) >> 1);
      end

      case (state_q)
        StIdle: begin
          if (full_q) state_q <= StBurst;
        end
        StBurst: begin
          if (aborting_q || abort_i) begin
            full_q  <= 1'b0;
            state_q <= StIdle;
          end else if (aw_free) begin
            aw_valid_q <= 1'b1;
            aw_addr_q  <= beat_addr;
            aw_len_q   <= AXI_LEN_W'(burst_beats - 1'b1);
            left_q     <= burst_beats;
            state_q    <= StData;
          end
        end
        default: begin
          if (send) begin
            w_valid_q <= 1'b1;
            w_data_q  <= beat_data;
            w_last_q  <= left_q == BeatW'(1);
            beat_q    <= beat_q + 1'b1;
            left_q    <= left_q - 1'b1;
            if (left_q == BeatW'(1)) begin
              if (beat_q + 1'b1 == beats_q) begin
                full_q  <= 1'b0;
                state_q <= StIdle;
              end else begin
                state_q <= StBurst;
              end
            end
          end
        end
      endcase
    end
  end

  assign row_ready_o = !full_q && !aborting_q;
  assign idle_o = !full_q && state_q == StIdle && !aw_valid_q && !w_valid_q && pending_q == '0 &&
      !sent_q && !hash_busy;

  logic unused_rsp;
  assign unused_rsp = ^{bp_rsp_i.ar_ready, bp_rsp_i.r, bp_rsp_i.r_valid, bp_rsp_i.b.resp[0]};

  // Drive the write channels only
  always_comb begin
    bp_req_o          = '0;
    bp_req_o.aw_valid = aw_valid_q;
    bp_req_o.aw.id    = WriteId;
    bp_req_o.aw.addr  = aw_addr_q;
    bp_req_o.aw.len   = aw_len_q;
    bp_req_o.aw.size  = 3'd4;
    bp_req_o.aw.burst = AXI_BURST_INCR;
    bp_req_o.w_valid  = w_valid_q;
    bp_req_o.w.data   = w_data_q;
    bp_req_o.w.strb   = '1;
    bp_req_o.w.last   = w_last_q;
    bp_req_o.b_ready  = 1'b1;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_q && !bp_rsp_i.aw_ready |=>
      aw_valid_q && $stable(
      aw_addr_q
  ) && $stable(
      aw_len_q
  ))
  else $error("write address changed before it was accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid_q && !bp_rsp_i.w_ready |=>
      w_valid_q && $stable(
      w_data_q
  ) && $stable(
      w_last_q
  ))
  else $error("write data changed before it was accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> pending_q != '0 || aw_fire)
  else $error("write response without a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> bp_rsp_i.b.id == WriteId)
  else $error("write response with a foreign ID");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_q |-> 32'(aw_addr_q[11:4]) + 32'(aw_len_q) < PageBeats)
  else $error("burst crosses a 4 KB page");

  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i |-> row_ready_o)
  else $error("row offered while the writer is busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) taken_q |-> state_q == StIdle)
  else $error("row sums not ready before the burst state");

  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i |-> row_u0_i < bp_width_i)
  else $error("row starts past the base-plane width");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_i |-> base_q == bp_base_i && pitch_q == bp_pitch_i && width_q == bp_width_i)
  else $error("base-plane geometry changed within a cycle of a row");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_i && !row_first_i |-> line_next_q == line_q + AXI_ADDR_W'(bp_pitch_i))
  else $error("next row line not ready when the row arrives");
`endif

endmodule
