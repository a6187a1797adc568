// Occupancy bitmap lookup

module mvr_vf_bmp #(
    parameter int unsigned LINES = 4,
    parameter int unsigned QUEUE_DEPTH = 16,
    localparam int unsigned IDS = 2 ** mvr_pkg::AXI_ID_W
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         flush_i,
    input  mvr_pkg::job_cfg_t            job_cfg_i,
    // Brick requests in block order
    input  logic                         in_valid_i,
    output logic                         in_ready_o,
    input  mvr_pkg::vf_req_t             in_i,
    // Brick requests with their occupancy
    output logic                         out_valid_o,
    input  logic                         out_ready_i,
    output mvr_pkg::vf_req_t             out_o,
    output logic                         out_empty_o,
    output logic                         out_error_o,
    output logic [   2**mvr_pkg::RUN_W-1:0] out_bits_o,
    // Line reads on voxel port 0
    output logic                         ar_valid_o,
    input  logic                         ar_ready_i,
    input  logic                         ar_drop_i,
    output mvr_pkg::axi_addr_t           ar_addr_o,
    output mvr_pkg::axi_id_t             ar_id_o,
    input  logic               [IDS-1:0] id_used_i,
    input  mvr_pkg::axi_id_t             id_next_i,
    output logic               [IDS-1:0] id_busy_o,
    input  logic                         r_valid_i,
    input  mvr_pkg::axi_id_t             r_id_i,
    input  mvr_pkg::axi_data_t           r_data_i,
    input  logic                         r_err_i,
    input  logic                         r_last_i,
    // Status and events
    input  logic               [   31:0] rsp_timeout_i,
    output logic                         timeout_o,
    output logic               [    1:0] axi_errors_o,
    output logic               [   31:0] axi_err_index_o,
    output logic                         idle_o
);

  import mvr_pkg::*;

  localparam int unsigned LineW = $clog2(LINES);
  localparam int unsigned CountW = $clog2(LINES + 1);
  localparam int unsigned OffsetW = $clog2(AXI_DATA_W);
  localparam int unsigned IdW = AXI_ID_W;

  typedef struct packed {
    vf_req_t            req;
    logic               use_map;
    logic               new_line;
    logic [OffsetW-1:0] offset;
  } wait_t;

  // Line buffer, filled in request order
  axi_data_t                             line_data_q      [LINES];
  logic      [                LINES-1:0] line_err_q;
  logic      [                LINES-1:0] line_filled_q;
  logic      [                LINES-1:0] line_pending_q;
  logic      [                LINES-1:0] line_over_q;
  axi_id_t                               line_id_q        [LINES];
  logic      [  BRICK_ROW_W-OffsetW-1:0] line_num_q       [LINES];
  logic      [                LineW-1:0] line_wr_q;
  logic      [                LineW-1:0] line_rd_q;
  logic      [               CountW-1:0] line_count_q;
  logic                                  current_q;
  logic      [                  IDS-1:0] busy_q;

  // Last line requested
  logic                                  last_valid_q;
  logic      [  BRICK_ROW_W-OffsetW-1:0] last_line_q;

  logic      [  BRICK_ROW_W-OffsetW-1:0] in_line;
  logic                                  need_line;
  logic                                  id_found;
  axi_id_t                               free_id;
  logic                                  can_request;
  logic                                  in_fire;
  logic                                  block_open_q;
  logic                                  block_start;
  logic                                  request;
  logic                                  queue_ready;
  logic                                  queue_valid;
  logic                                  queue_pop;
  wait_t                                 queue_in;
  wait_t                                 queue_out;
  logic      [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;

  logic      [                LineW-1:0] target;
  logic                                  target_ready;
  logic                                  out_fire;
  logic      [                LINES-1:0] r_match;
  logic                                  r_take;
  logic                                  r_first;
  logic                                  beat_err;
  logic                                  len_err;
  logic      [                LineW-1:0] r_line;
  logic                                  release_previous;
  logic                                  release_target;

  logic                                  ar_valid_q;
  axi_addr_t                             ar_addr_q;
  axi_id_t                               ar_id_q;
  logic      [                     31:0] timer_q;
  logic                                  timeout_q;
  logic      [                      1:0] axi_errors_q;
  logic      [                     31:0] axi_err_index_q;
  logic                                  drained;

  // Pick a free ID that the reorder buffer will not take next
  always_comb begin
    id_found = 1'b0;
    free_id  = '0;
    for (int unsigned id = 0; id < IDS; id++) begin
      if (!id_found && !id_used_i[id] && !busy_q[id] && IdW'(id) != id_next_i) begin
        id_found = 1'b1;
        free_id  = IdW'(id);
      end
    end
  end

  // Decide whether a brick needs a new line
  // Every block starts with a fresh 16-byte line, so no line outlives its job.
  // Bricks of one line share a read, and up to LINES reads run ahead of the
  // bricks that wait for them.
  // A brick that arrives outside an open block starts one even when it is not marked
  // first. Reusing the last line there could overwrite a slot whose read is pending.
  assign in_line = in_i.map_bit[BRICK_ROW_W-1:OffsetW];
  assign block_start = in_i.first || !block_open_q;
  assign need_line = job_cfg_i.desc.skip_en && (block_start || !last_valid_q ||
      in_line != last_line_q);
  assign can_request = line_count_q != CountW'(LINES) && id_found && (!ar_valid_q || ar_ready_i);
  assign in_ready_o = !flush_i && queue_ready && (!need_line || can_request);
  assign in_fire = in_valid_i && in_ready_o;
  assign request = in_fire && need_line;

  assign queue_in = '{
          req: in_i,
          use_map: job_cfg_i.desc.skip_en,
          new_line: need_line,
          offset: in_i.map_bit[OffsetW-1:0]
      };

  mvr_fifo #(
      .T    (wait_t),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(in_fire),
      .push_ready_o(queue_ready),
      .push_data_i (queue_in),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_out),
      .count_o     (queue_count)
  );

  // Track the open block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) block_open_q <= 1'b0;
    else if (flush_i) block_open_q <= 1'b0;
    else if (in_fire) block_open_q <= job_cfg_i.desc.skip_en && !in_i.last;
  end

  // Issue line reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q   <= 1'b0;
      last_valid_q <= 1'b0;
      last_line_q  <= '0;
    end else begin
      if (request) ar_valid_q <= 1'b1;
      else if (ar_ready_i || ar_drop_i) ar_valid_q <= 1'b0;
      if (request) begin
        last_valid_q <= 1'b1;
        last_line_q  <= in_line;
      end
      if (flush_i) last_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (request) begin
      ar_addr_q <= job_cfg_i.desc.map_base + (AXI_ADDR_W'(in_line) << 4);
      ar_id_q   <= free_id;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_addr_o  = ar_addr_q;
  assign ar_id_o    = ar_id_q;

  // Match a response to its line
  always_comb begin
    r_match = '0;
    r_line  = '0;
    for (int unsigned line = 0; line < LINES; line++) begin
      if (line_pending_q[line] && line_id_q[line] == r_id_i) begin
        r_match[line] = 1'b1;
        r_line = LineW'(line);
      end
    end
  end

  assign r_take = r_valid_i && r_match != '0;

  // Flag a line read whose one beat lacks RLAST, and drop its later beats up to RLAST
  assign r_first = r_take && !line_over_q[r_line];
  assign beat_err = r_first && r_err_i;
  assign len_err = r_first && !r_last_i;

  // Look up the head brick
  assign target = queue_out.new_line && current_q ? line_rd_q + 1'b1 : line_rd_q;
  assign target_ready = !queue_out.use_map || line_filled_q[target];
  assign out_valid_o = queue_valid && target_ready && !flush_i;
  assign out_fire = out_valid_o && out_ready_i;
  assign queue_pop = out_fire || (flush_i && queue_valid);
  assign out_o = queue_out.req;
  assign out_error_o = queue_out.use_map && line_err_q[target];
  assign out_empty_o = queue_out.use_map && !line_err_q[target] &&
      !line_data_q[target][queue_out.offset];

  // Give the bits of a run of bricks, counting an erroring line as occupied
  axi_data_t line_shifted;

  assign line_shifted = line_data_q[target] >> queue_out.offset;
  assign out_bits_o = !queue_out.use_map || line_err_q[target] ? '1 :
      line_shifted[2**RUN_W-1:0];

  assign release_previous = out_fire && queue_out.use_map && queue_out.new_line && current_q;
  assign release_target = out_fire && queue_out.use_map && queue_out.req.last;
  assign drained = flush_i && line_pending_q == '0 && !ar_valid_q;

  // Track lines and IDs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_err_q     <= '0;
      line_filled_q  <= '0;
      line_pending_q <= '0;
      line_over_q    <= '0;
      line_wr_q      <= '0;
      line_rd_q      <= '0;
      line_count_q   <= '0;
      current_q      <= 1'b0;
      busy_q         <= '0;
      for (int unsigned line = 0; line < LINES; line++) line_id_q[line] <= '0;
    end else begin
      if (request) begin
        line_err_q[line_wr_q]     <= 1'b0;
        line_filled_q[line_wr_q]  <= 1'b0;
        line_pending_q[line_wr_q] <= 1'b1;
        line_over_q[line_wr_q]    <= 1'b0;
        line_id_q[line_wr_q]      <= free_id;
        line_wr_q                 <= line_wr_q + 1'b1;
        busy_q[free_id]           <= 1'b1;
      end

      // Forget a line read that an abort dropped before it was issued
      if (ar_drop_i) begin
        line_pending_q[line_wr_q-1'b1] <= 1'b0;
        busy_q[ar_id_q]                <= 1'b0;
      end

      if (beat_err || len_err) line_err_q[r_line] <= 1'b1;
      if (len_err) line_over_q[r_line] <= 1'b1;
      if (r_take && r_last_i) begin
        line_filled_q[r_line]  <= 1'b1;
        line_pending_q[r_line] <= 1'b0;
        busy_q[r_id_i]         <= 1'b0;
      end

      if (out_fire && queue_out.use_map) begin
        line_rd_q <= release_target ? target + 1'b1 : target;
        current_q <= !queue_out.req.last;
      end

      line_count_q <= line_count_q + CountW'(request) - CountW'(release_previous) -
          CountW'(release_target);

      // Forget every line once an abort has no read left
      if (drained) begin
        line_rd_q     <= line_wr_q;
        line_count_q  <= '0;
        line_filled_q <= '0;
        current_q     <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (request) line_num_q[line_wr_q] <= in_line;
    if (r_first) line_data_q[r_line] <= r_data_i;
  end

  assign id_busy_o = busy_q;

  // Time the oldest line read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q   <= '0;
      timeout_q <= 1'b0;
    end else begin
      if (line_pending_q == '0 || r_take) timer_q <= '0;
      else if (timer_q != '1) timer_q <= timer_q + 1'b1;
      if (line_pending_q != '0 && rsp_timeout_i != '0 && timer_q >= rsp_timeout_i) begin
        timeout_q <= 1'b1;
      end
    end
  end

  assign timeout_o = timeout_q;

  // Report an erroring line with its address
  // An erroring beat without RLAST has two events, the beat's and the burst's.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_errors_q    <= '0;
      axi_err_index_q <= '0;
    end else begin
      axi_errors_q    <= 2'(beat_err) + 2'(len_err);
      axi_err_index_q <= job_cfg_i.desc.map_base[35:4] + 32'(line_num_q[r_line]);
    end
  end

  assign axi_errors_o = axi_errors_q;
  assign axi_err_index_o = axi_err_index_q;
  assign idle_o = !queue_valid && line_pending_q == '0 && !ar_valid_q && line_count_q == '0;

  logic unused_cfg;
  assign unused_cfg = ^{job_cfg_i, line_shifted};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_valid == (queue_count != '0))
  else $error("wait queue count out of step");

  assert property (@(posedge clk_i) disable iff (!rst_ni) line_count_q <= CountW'(LINES))
  else $error("more lines than the buffer holds");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(r_match))
  else $error("two lines wait on one ID");

  assert property (@(posedge clk_i) disable iff (!rst_ni) request |-> !id_used_i[free_id])
  else $error("line read took an ID of the reorder buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (line_over_q & ~line_err_q) == '0)
  else $error("line read of the wrong length not poisoned");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i && !ar_drop_i |=> ar_valid_o && $stable(
      {ar_addr_o, ar_id_o}
  ))
  else $error("line read address changed before acceptance");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_drop_i |-> flush_i && !ar_ready_i)
  else $error("line read dropped outside an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("brick request changed before acceptance");
`endif

endmodule
