// Occupancy bitmap lookup

module mvr_vf_bmp #(
    parameter int unsigned LINES = 32,
    parameter int unsigned QUEUE_DEPTH = 32,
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
    output mvr_pkg::neighbours_t         out_near_o,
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
    output logic               [    1:0] axi_errors_o,
    output logic               [   31:0] axi_err_index_o,
    output mvr_pkg::ecc_event_t          ecc_o,
    output logic                         idle_o
);

  import mvr_pkg::*;

  localparam int unsigned LineW = $clog2(LINES);
  localparam int unsigned OffsetW = $clog2(AXI_DATA_W);
  localparam int unsigned NumW = BRICK_ROW_W - OffsetW;
  localparam int unsigned SeqW = $clog2(QUEUE_DEPTH) + 1;
  localparam int unsigned IdW = AXI_ID_W;
  localparam int unsigned Near = NEIGHBOUR_N;
  localparam int unsigned CheckW = secded_check_w(AXI_DATA_W);
  localparam int unsigned CodeW = AXI_DATA_W + CheckW;
  localparam int unsigned AddrLowW = 6;

  // Waiting brick, only what its lookup and the dispatch need
  // The bit offsets of the neighbours and the brick address's low bits are the same for
  // every brick of a job, so the queue keeps them once, taken from the latest brick.
  typedef struct packed {
    brick_pos_t                   pos;
    logic [AXI_ADDR_W-1:AddrLowW] addr;
    logic                         port;
    logic                         last;
    neighbours_t                  need;
    logic [Near-1:0][LineW-1:0]   line;
    logic [OffsetW-1:0]           offset;
  } wait_t;

  typedef struct packed {
    logic [AddrLowW-1:0] addr;
    logic [OffsetW-1:0]  stride_y;
    logic [OffsetW-1:0]  stride_z;
  } common_t;

  // Brick at the tag compares, with the line numbers of its nine bits
  typedef struct packed {
    brick_pos_t                   pos;
    logic [AXI_ADDR_W-1:AddrLowW] addr;
    logic                         port;
    logic                         last;
    logic                         fresh;
    common_t                      common;
    logic [OffsetW-1:0]           offset;
    neighbours_t                  need;
    logic [Near-1:0][NumW-1:0]    num;
  } look_t;

  // Line buffer
  logic      [   CodeW-1:0]  line_code_q   [LINES];
  logic      [   LINES-1:0]  line_known_q;
  logic      [   LINES-1:0]  line_filled_q;
  logic      [   LINES-1:0]  line_pending_q;
  logic      [   LINES-1:0]  line_err_q;
  logic      [   LINES-1:0]  line_over_q;
  logic      [   LINES-1:0]  line_held_q;
  logic      [   LINES-1:0]  line_fixing_q;
  logic      [  CheckW-1:0]  line_syndrome_q[LINES];
  axi_id_t                   line_id_q     [LINES];
  logic      [    NumW-1:0]  line_num_q    [LINES];
  logic      [    SeqW-1:0]  line_user_q   [LINES];
  logic      [   LineW-1:0]  victim_q;
  logic      [     IDS-1:0]  busy_q;
  logic      [    SeqW-1:0]  push_seq_q;
  logic      [    SeqW-1:0]  pop_seq_q;
  logic                      cleared_q;

  logic                      ar_valid_q;
  axi_addr_t                 ar_addr_q;
  axi_id_t                   ar_id_q;
  logic      [   LineW-1:0]  ar_line_q;
  logic      [         1:0]  axi_errors_q;
  logic      [        31:0]  axi_err_index_q;
  logic      [         1:0]  err_events_q;
  logic      [    NumW-1:0]  err_num_q;

  // Pick a free ID that the reorder buffer will not take next
  logic    id_found;
  axi_id_t free_id;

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

  // Name the nine bits of the brick and its neighbours
  look_t look_in;
  look_t look_q;
  logic  look_valid_q;
  logic  look_ready;
  logic  look_fire;

  always_comb begin
    look_in = '{
        pos: in_i.pos,
        addr: in_i.addr[AXI_ADDR_W-1:AddrLowW],
        port: in_i.port,
        last: in_i.last,
        fresh: in_i.fresh,
        common: '{
            addr: in_i.addr[AddrLowW-1:0],
            stride_y: in_i.stride_y[OffsetW-1:0],
            stride_z: in_i.stride_z[OffsetW-1:0]
        },
        offset: in_i.map_bit[OffsetW-1:0],
        need: '0,
        num: '0
    };
    for (int unsigned neighbour = 0; neighbour < Near; neighbour++) begin
      logic [BRICK_ROW_W-1:0] index;
      index = in_i.map_bit;
      if (neighbour % 3 == 0) index = index - in_i.stride_y;
      if (neighbour % 3 == 2) index = index + in_i.stride_y;
      if (neighbour / 3 == 0) index = index - in_i.stride_z;
      if (neighbour / 3 == 2) index = index + in_i.stride_z;
      look_in.num[neighbour]  = index[BRICK_ROW_W-1:OffsetW];
      look_in.need[neighbour] = job_cfg_i.desc.skip_en &&
          (neighbour == 32'(NEIGHBOUR_SELF) || in_i.near_valid[neighbour]);
    end
  end

  // Register the line numbers ahead of the tag compares, dropped by an abort
  assign in_ready_o = !flush_i && (!look_valid_q || look_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) look_valid_q <= 1'b0;
    else if (flush_i) look_valid_q <= 1'b0;
    else if (in_valid_i && in_ready_o) look_valid_q <= 1'b1;
    else if (look_fire) look_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) look_q <= look_in;
  end

  // Find each bit's line in the buffer
  logic [Near-1:0][LineW-1:0] hit_line;
  neighbours_t                missing;
  logic [   LINES-1:0]        protect;
  logic [    NumW-1:0]        miss_num;
  logic                       miss_found;

  always_comb begin
    protect    = '0;
    miss_found = 1'b0;
    miss_num   = '0;
    for (int unsigned neighbour = 0; neighbour < Near; neighbour++) begin
      logic found;
      found = 1'b0;
      hit_line[neighbour] = '0;
      for (int unsigned line = 0; line < LINES; line++) begin
        if (line_known_q[line] && line_num_q[line] == look_q.num[neighbour]) begin
          found = 1'b1;
          hit_line[neighbour] = LineW'(line);
        end
      end
      missing[neighbour] = look_q.need[neighbour] && !found;
      if (look_q.need[neighbour] && found) protect[hit_line[neighbour]] = 1'b1;
      if (missing[neighbour] && !miss_found) begin
        miss_found = 1'b1;
        miss_num   = look_q.num[neighbour];
      end
    end
  end

  // Replace the line allocated longest ago, passing over the lines of the brick itself
  // The choice depends on the lookup order alone, so that the line reads and their error
  // counts do not change with response timing. A line that a waiting brick still needs is
  // not passed over but waited for.
  logic             victim_found;
  logic             victim_free;
  logic [LineW-1:0] victim;

  always_comb begin
    victim_found = 1'b0;
    victim       = '0;
    for (int unsigned step = 0; step < LINES; step++) begin
      logic [LineW-1:0] line;
      line = victim_q + LineW'(step);
      if (!victim_found && !protect[line]) begin
        victim_found = 1'b1;
        victim       = line;
      end
    end
    victim_free = victim_found && !line_held_q[victim] && !line_pending_q[victim];
  end

  // Issue one missing line a cycle, and queue the brick once all its lines are known
  // The buffer is emptied in the cycle a strip's first brick arrives, and the brick
  // looks up its lines from the next cycle.
  logic  clear;
  logic  request;
  logic  queue_ready;
  logic  queue_valid;
  logic  queue_pop;
  wait_t queue_in;
  wait_t queue_out;
  common_t common_q;
  logic [SeqW-1:0] queue_count;

  assign clear = look_valid_q && look_q.fresh && job_cfg_i.desc.skip_en && !cleared_q && !flush_i;
  assign request = look_valid_q && !flush_i && !clear && miss_found && victim_free && id_found &&
      (!ar_valid_q || ar_ready_i);
  assign look_ready = !flush_i && !clear && queue_ready && !miss_found;
  assign look_fire = look_valid_q && look_ready;

  assign queue_in = '{
          pos: look_q.pos,
          addr: look_q.addr,
          port: look_q.port,
          last: look_q.last,
          need: look_q.need,
          line: hit_line,
          offset: look_q.offset
      };

  // Keep the waiting bricks in order, all dropped at once by an abort
  wait_t queue_q[QUEUE_DEPTH];

  assign queue_count = push_seq_q - pop_seq_q;
  assign queue_valid = queue_count != '0;
  assign queue_ready = queue_count != SeqW'(QUEUE_DEPTH);
  assign queue_out = queue_q[pop_seq_q[SeqW-2:0]];

  always_ff @(posedge clk_i) begin
    if (look_fire) queue_q[push_seq_q[SeqW-2:0]] <= queue_in;
  end

  always_ff @(posedge clk_i) begin
    if (look_fire) common_q <= look_q.common;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cleared_q <= 1'b0;
    else if (flush_i || look_fire) cleared_q <= 1'b0;
    else if (clear) cleared_q <= 1'b1;
  end

  // Issue line reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ar_valid_q <= 1'b0;
    else if (request) ar_valid_q <= 1'b1;
    else if (ar_ready_i || ar_drop_i) ar_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (request) begin
      ar_addr_q <= job_cfg_i.desc.map_base + (AXI_ADDR_W'(miss_num) << 4);
      ar_id_q   <= free_id;
      ar_line_q <= victim;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_addr_o  = ar_addr_q;
  assign ar_id_o    = ar_id_q;

  // Match a response to its line
  logic [LINES-1:0] r_match;
  logic [LineW-1:0] r_line;
  logic             r_take;
  logic             r_first;
  logic             beat_err;
  logic             len_err;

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

  // Look up the head brick's nine bits
  logic        [Near-1:0][OffsetW-1:0] head_offset;
  logic        [Near-1:0][ CheckW-1:0] head_syndrome;
  neighbours_t                         head_ready;
  neighbours_t                         head_bit;
  neighbours_t                         head_err;
  neighbours_t                         head_corr;
  neighbours_t                         head_uncorr;
  logic                                out_fire;
  logic                                drained;

  // Reads of the leaving bricks, and the write-backs of corrected lines
  neighbours_t                         taken_corr_q;
  neighbours_t                         taken_uncorr_q;
  logic        [Near-1:0][  LineW-1:0] taken_line_q;
  logic        [Near-1:0][ CheckW-1:0] taken_syndrome_q;
  logic        [    LINES-1:0]         landed_q;
  neighbours_t                         read_corr;
  neighbours_t                         read_uncorr;
  logic        [    LINES-1:0]         read_fix;
  logic        [    LINES-1:0]         fix_done;
  logic                                fix_valid;
  logic        [    LineW-1:0]         fix_line;
  logic        [   CheckW-1:0]         fix_syndrome;
  logic        [    CodeW-1:0]         fix_mask;
  logic        [    LineW-1:0]         read_line;
  ecc_event_t                          ecc_q;

  // Step from the brick's bit to its neighbours' within a line
  always_comb begin
    for (int unsigned neighbour = 0; neighbour < Near; neighbour++) begin
      logic [OffsetW-1:0] offset;
      offset = queue_out.offset;
      if (neighbour % 3 == 0) offset = offset - common_q.stride_y;
      if (neighbour % 3 == 2) offset = offset + common_q.stride_y;
      if (neighbour / 3 == 0) offset = offset - common_q.stride_z;
      if (neighbour / 3 == 2) offset = offset + common_q.stride_z;
      head_offset[neighbour] = offset;
    end
  end

  // Check the word of each bit, and correct the bit
  // The word is decoded here rather than by mvr_secded_dec, because the formal flow reads no
  // $onehot, and only one bit of each word is wanted.
  localparam secded_matrix_t Matrix = secded_matrix(AXI_DATA_W);

  always_comb begin
    for (int unsigned neighbour = 0; neighbour < Near; neighbour++) begin
      logic [  CodeW-1:0] code;
      logic [CheckW-1:0] syndrome;
      logic              column;
      logic              single;
      code = line_code_q[queue_out.line[neighbour]];
      syndrome = code[CodeW-1:AXI_DATA_W];
      column = 1'b0;
      for (int unsigned bit_index = 0; bit_index < AXI_DATA_W; bit_index++) begin
        if (code[bit_index]) syndrome ^= Matrix[bit_index][CheckW-1:0];
      end
      for (int unsigned bit_index = 0; bit_index < AXI_DATA_W; bit_index++) begin
        if (syndrome == Matrix[bit_index][CheckW-1:0]) column = 1'b1;
      end
      single = ^syndrome && (column || (syndrome & (syndrome - 1'b1)) == '0);

      head_syndrome[neighbour] = syndrome;
      head_ready[neighbour]  = !queue_out.need[neighbour] ||
          line_filled_q[queue_out.line[neighbour]];
      head_bit[neighbour]    = code[{1'b0, head_offset[neighbour]}] ^
          (syndrome == Matrix[head_offset[neighbour]][CheckW-1:0]);
      head_corr[neighbour]   = single;
      head_uncorr[neighbour] = syndrome != '0 && !single;

      // Take an uncorrectable word as an erroring line
      head_err[neighbour]    = line_err_q[queue_out.line[neighbour]] || head_uncorr[neighbour];
    end
  end

  assign out_valid_o = queue_valid && &head_ready && !flush_i;
  assign out_fire = out_valid_o && out_ready_i;
  assign queue_pop = out_fire;

  // Keep the reads of a brick that waits at the output
  // A stored bit can flip while the brick waits, so the brick leaves with what it read
  // when it was first offered. A held corrected read of a line whose write-back lands is
  // dropped, because the read that queued the write-back has already counted that error.
  logic                                hold_q;
  neighbours_t                         held_bit_q;
  neighbours_t                         held_err_q;
  neighbours_t                         held_corr_q;
  neighbours_t                         held_uncorr_q;
  logic        [Near-1:0][ CheckW-1:0] held_syndrome_q;
  neighbours_t                         offer_bit;
  neighbours_t                         offer_err;
  neighbours_t                         offer_corr;
  neighbours_t                         offer_uncorr;
  logic        [Near-1:0][ CheckW-1:0] offer_syndrome;
  neighbours_t                         landing;

  assign offer_bit      = hold_q ? held_bit_q : head_bit;
  assign offer_err      = hold_q ? held_err_q : head_err;
  assign offer_corr     = hold_q ? held_corr_q : head_corr;
  assign offer_uncorr   = hold_q ? held_uncorr_q : head_uncorr;
  assign offer_syndrome = hold_q ? held_syndrome_q : head_syndrome;

  always_comb begin
    for (int unsigned neighbour = 0; neighbour < Near; neighbour++) begin
      landing[neighbour] = fix_done[queue_out.line[neighbour]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_q <= 1'b0;
    else hold_q <= out_valid_o && !out_ready_i;
  end

  always_ff @(posedge clk_i) begin
    held_bit_q      <= offer_bit;
    held_err_q      <= offer_err;
    held_corr_q     <= offer_corr & ~landing;
    held_uncorr_q   <= offer_uncorr;
    held_syndrome_q <= offer_syndrome;
  end

  // Rebuild the request with the fields the dispatch reads
  always_comb begin
    out_o      = '0;
    out_o.pos  = queue_out.pos;
    out_o.addr = {queue_out.addr, common_q.addr};
    out_o.port = queue_out.port;
    out_o.last = queue_out.last;
  end
  assign out_error_o = queue_out.need[NEIGHBOUR_SELF] && offer_err[NEIGHBOUR_SELF];
  assign out_empty_o = queue_out.need[NEIGHBOUR_SELF] && !offer_err[NEIGHBOUR_SELF] &&
      !offer_bit[NEIGHBOUR_SELF];

  // Count an erroring neighbour line as occupied
  always_comb begin
    out_near_o = queue_out.need & ~offer_err & ~offer_bit;
    out_near_o[NEIGHBOUR_SELF] = 1'b0;
  end

  assign drained = flush_i && line_pending_q == '0 && !ar_valid_q;

  // Track lines and IDs
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_known_q   <= '0;
      line_filled_q  <= '0;
      line_pending_q <= '0;
      line_err_q     <= '0;
      line_over_q    <= '0;
      line_held_q    <= '0;
      line_fixing_q  <= '0;
      victim_q       <= '0;
      busy_q         <= '0;
      push_seq_q     <= '0;
      pop_seq_q      <= '0;
      for (int unsigned line = 0; line < LINES; line++) begin
        line_id_q[line]   <= '0;
        line_user_q[line] <= '0;
      end
    end else begin
      if (clear) line_known_q <= '0;

      // Drop the waiting bricks of an abort
      if (flush_i) begin
        pop_seq_q   <= push_seq_q;
        line_held_q <= '0;
      end

      // Release the lines whose last user leaves
      if (queue_pop && !flush_i) begin
        pop_seq_q <= pop_seq_q + 1'b1;
        for (int unsigned line = 0; line < LINES; line++) begin
          if (line_user_q[line] == pop_seq_q) line_held_q[line] <= 1'b0;
        end
      end

      // Hold the lines of a queued brick
      if (look_fire) begin
        push_seq_q <= push_seq_q + 1'b1;
        for (int unsigned neighbour = 0; neighbour < Near; neighbour++) begin
          if (look_q.need[neighbour]) begin
            line_held_q[hit_line[neighbour]] <= 1'b1;
            line_user_q[hit_line[neighbour]] <= push_seq_q;
          end
        end
      end

      if (request) begin
        line_known_q[victim]   <= 1'b1;
        line_num_q[victim]     <= miss_num;
        line_filled_q[victim]  <= 1'b0;
        line_pending_q[victim] <= 1'b1;
        line_err_q[victim]     <= 1'b0;
        line_over_q[victim]    <= 1'b0;
        line_id_q[victim]      <= free_id;
        victim_q               <= victim + 1'b1;
        busy_q[free_id]        <= 1'b1;
      end

      // Forget a line read that an abort dropped before it was issued
      if (ar_drop_i) begin
        line_known_q[ar_line_q]   <= 1'b0;
        line_pending_q[ar_line_q] <= 1'b0;
        busy_q[ar_id_q]           <= 1'b0;
      end

      // Hold each corrected line until its write-back lands, and drop the write-back of a
      // line that is replaced first
      line_fixing_q <= (line_fixing_q | read_fix) & ~fix_done;
      if (request) line_fixing_q[victim] <= 1'b0;
      if (r_first) line_fixing_q[r_line] <= 1'b0;

      if (beat_err || len_err) line_err_q[r_line] <= 1'b1;
      if (len_err) line_over_q[r_line] <= 1'b1;
      if (r_take && r_last_i) begin
        line_filled_q[r_line]  <= 1'b1;
        line_pending_q[r_line] <= 1'b0;
        busy_q[r_id_i]         <= 1'b0;
      end

      // Forget every line once an abort has no read left
      if (drained) begin
        line_known_q  <= '0;
        line_filled_q <= '0;
        line_held_q   <= '0;
        line_fixing_q <= '0;
      end
    end
  end

  // Encode a line as it arrives
  // A plain always block, because the backdoor below also writes the lines in simulation.
  logic [CodeW-1:0] r_code;

  mvr_secded_enc #(
      .DATA_W(AXI_DATA_W)
  ) u_enc (
      .data_i(r_data_i),
      .code_o(r_code)
  );

  // Write back one corrected word a cycle, ahead of a fill of the same line, which wins
  // Only the bad bit is turned, so that a bit flipped after the read is kept for its own read.
  always @(posedge clk_i) begin
    if (fix_valid) line_code_q[fix_line] <= line_code_q[fix_line] ^ fix_mask;
    if (r_first) line_code_q[r_line] <= r_code;
  end

  // Take the reads of a leaving brick, to be counted in the next cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_corr_q   <= '0;
      taken_uncorr_q <= '0;
      landed_q       <= '0;
    end else begin
      taken_corr_q   <= out_fire ? queue_out.need & offer_corr : '0;
      taken_uncorr_q <= out_fire ? queue_out.need & offer_uncorr : '0;
      landed_q       <= fix_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_fire) begin
      taken_line_q     <= queue_out.line;
      taken_syndrome_q <= offer_syndrome;
    end
  end

  // Count a corrected line once, at its first read, and queue its write-back
  // Several of the nine bits can lie in one line, and a line reads as corrected until its
  // write-back lands. A read taken while the write-back waited, or in the cycle it landed,
  // is of a line already counted.
  // Compare the lines of the nine reads pairwise, so that no read waits on another's result.
  // The reads of one line in a cycle share their syndrome, so theirs are merged.
  logic [LINES-1:0]             counted;
  logic [LINES-1:0][CheckW-1:0] read_syndrome;

  assign counted = line_fixing_q | landed_q;

  always_comb begin
    read_corr     = '0;
    read_fix      = '0;
    read_syndrome = '0;
    read_uncorr   = taken_uncorr_q;
    for (int unsigned neighbour = 0; neighbour < Near; neighbour++) begin
      logic repeated;
      repeated = 1'b0;
      for (int unsigned earlier = 0; earlier < neighbour; earlier++) begin
        if (taken_corr_q[earlier] && taken_line_q[earlier] == taken_line_q[neighbour]) begin
          repeated = 1'b1;
        end
      end
      read_corr[neighbour] = taken_corr_q[neighbour] && !repeated &&
          !counted[taken_line_q[neighbour]];
    end
    for (int unsigned line = 0; line < LINES; line++) begin
      for (int unsigned neighbour = 0; neighbour < Near; neighbour++) begin
        if (taken_corr_q[neighbour] && taken_line_q[neighbour] == LineW'(line)) begin
          read_fix[line]      = !counted[line];
          read_syndrome[line] = read_syndrome[line] | taken_syndrome_q[neighbour];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned line = 0; line < LINES; line++) begin
      if (read_fix[line]) line_syndrome_q[line] <= read_syndrome[line];
    end
  end

  // Pick the lowest line waiting for its write-back, and turn the bit its syndrome names
  always_comb begin
    fix_valid = 1'b0;
    fix_line  = '0;
    for (int line = LINES - 1; line >= 0; line--) begin
      if (line_fixing_q[line]) begin
        fix_valid = 1'b1;
        fix_line  = LineW'(line);
      end
    end
    fix_syndrome = line_syndrome_q[fix_line];
    for (int unsigned bit_index = 0; bit_index < AXI_DATA_W; bit_index++) begin
      fix_mask[bit_index] = fix_syndrome == Matrix[bit_index][CheckW-1:0];
    end
    for (int unsigned check = 0; check < CheckW; check++) begin
      fix_mask[AXI_DATA_W+check] = fix_syndrome == (CheckW'(1) << check);
    end
    fix_done = fix_valid ? LINES'(1) << fix_line : '0;
  end

  always_comb begin
    read_line   = '0;
    for (int neighbour = Near - 1; neighbour >= 0; neighbour--) begin
      if (read_corr[neighbour] || read_uncorr[neighbour]) read_line = taken_line_q[neighbour];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_q <= '0;
    end else begin
      ecc_q.corrected   <= ecc_count_t'($countones(read_corr));
      ecc_q.uncorrected <= ecc_count_t'($countones(read_uncorr));
      ecc_q.array_id    <= ARR_BITMAP;
      ecc_q.index       <= 32'(read_line);
    end
  end

  assign ecc_o = ecc_q;

  assign id_busy_o = busy_q;

  // Report an erroring line with its address
  // An erroring beat without RLAST has two events, the beat's and the burst's. The line
  // number is registered before the sum with the map base, to keep the response's ID
  // match and the adder in separate cycles.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_events_q    <= '0;
      err_num_q       <= '0;
      axi_errors_q    <= '0;
      axi_err_index_q <= '0;
    end else begin
      err_events_q    <= 2'(beat_err) + 2'(len_err);
      err_num_q       <= line_num_q[r_line];
      axi_errors_q    <= err_events_q;
      axi_err_index_q <= job_cfg_i.desc.map_base[35:4] + 32'(err_num_q);
    end
  end

  assign axi_errors_o = axi_errors_q;
  assign axi_err_index_o = axi_err_index_q;
  assign idle_o = !look_valid_q && !queue_valid && line_pending_q == '0 && !ar_valid_q && err_events_q == '0 &&
      taken_corr_q == '0 && taken_uncorr_q == '0;

  logic unused_cfg;
  assign unused_cfg = ^{job_cfg_i, in_i.first};

  if (2 ** (SeqW - 1) != QUEUE_DEPTH) begin : g_depth_check
    $error("QUEUE_DEPTH must be a power of two");
  end

`ifndef SYNTHESIS
  // Backdoor for ECC tests: <lookup instance>.flip_bit(line, bitpos)
  // The indices are plain ints for the testbench, so their upper bits go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic flip_bit(input int line, input int bitpos);
    line_code_q[line][bitpos] = ~line_code_q[line][bitpos];
  endtask

  // Keep each read's event and line for the ECC test's probe
  neighbours_t             read_corr_q;
  neighbours_t             read_uncorr_q;
  logic        [LineW-1:0] read_line_q   [Near];

  always_ff @(posedge clk_i) begin
    read_corr_q   <= rst_ni ? read_corr : '0;
    read_uncorr_q <= rst_ni ? read_uncorr : '0;
    for (int unsigned neighbour = 0; neighbour < Near; neighbour++) begin
      read_line_q[neighbour] <= taken_line_q[neighbour];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count <= SeqW'(QUEUE_DEPTH))
  else $error("wait queue past its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> !queue_valid)
  else $error("waiting bricks kept through an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (line_filled_q & line_pending_q) == '0)
  else $error("line both filled and pending");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      queue_valid |-> (queue_out.need & ~head_ready) == '0 || !out_valid_o)
  else $error("brick given out before its lines");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(r_match))
  else $error("two lines wait on one ID");

  assert property (@(posedge clk_i) disable iff (!rst_ni) request |-> !id_used_i[free_id])
  else $error("line read took an ID of the reorder buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) request |-> !line_held_q[victim])
  else $error("line replaced while a brick needs it");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (line_over_q & ~line_err_q) == '0)
  else $error("line read of the wrong length not poisoned");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (line_fixing_q & ~line_filled_q) == '0)
  else $error("write-back waiting on a line that is not filled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fix_valid |-> fix_mask != '0 && (fix_mask & (fix_mask - 1'b1)) == '0)
  else $error("write-back turns other than one bit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      look_fire |-> look_q.common.addr == job_cfg_i.desc.vol_base[AddrLowW-1:0])
  else $error("brick address not aligned to the volume base");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      look_fire && queue_count > SeqW'(queue_pop) |-> look_q.common == common_q)
  else $error("bitmap strides or address bits changed while bricks wait");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i && !ar_drop_i |=> ar_valid_o && $stable(
      {ar_addr_o, ar_id_o}
  ))
  else $error("line read address changed before acceptance");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_drop_i |-> flush_i && !ar_ready_i)
  else $error("line read dropped outside an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      {out_o, out_empty_o, out_error_o, out_near_o}
  ))
  else $error("brick request changed before acceptance");
`endif

endmodule
