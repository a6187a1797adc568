// Opacity query of block commands

module mvr_vf_opq #(
    parameter  mvr_pkg::cfg_t CFG   = mvr_pkg::CFG_DEFAULT,
    localparam int unsigned   RAYS  = CFG.strip_w,
    localparam int unsigned   SLOTS = (CFG.strip_w + 14) / 4,
    parameter  int unsigned   DEPTH = 8,
    parameter  int unsigned   LEAD  = 2,
    localparam int unsigned   ENTRY_W = $clog2(DEPTH)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           flush_i,
    input  mvr_pkg::job_cfg_t                              job_cfg_i,
    // Block commands in
    input  logic                                           cmd_valid_i,
    output logic                                           cmd_ready_o,
    input  mvr_pkg::block_cmd_t                            cmd_i,
    // Block commands out, each with its entry
    output logic                                           out_valid_o,
    input  logic                                           out_ready_i,
    output mvr_pkg::block_cmd_t                            out_o,
    output logic                [             ENTRY_W-1:0] out_entry_o,
    // Bricks to skip of the block whose bricks reach the reorder buffers
    input  logic                [             ENTRY_W-1:0] disp_entry_i,
    output logic                [               SLOTS-1:0] disp_skip_o,
    input  logic                                           disp_done_i,
    // Opaque flags of the compositor
    output logic                                           query_valid_o,
    input  logic                                           query_ready_i,
    output mvr_pkg::bp_coord_t                             query_v_o,
    output logic                [mvr_pkg::STRIP_SEQ_W-1:0] query_seq_o,
    input  logic                                           rsp_valid_i,
    input  logic                [                RAYS-1:0] rsp_rays_i,
    output logic                                           idle_o
);

  import mvr_pkg::*;

  localparam int unsigned PlaneW = PLANE_W + 2;
  localparam int unsigned ProdW = PlaneW + POS_W;
  localparam int unsigned CoordW = BP_COORD_W + 3;
  localparam int unsigned PendW = 6;
  localparam int unsigned SlotW = $clog2(SLOTS + 1);
  localparam int unsigned EntryW = ENTRY_W;
  localparam int unsigned CountW = $clog2(DEPTH + 1);

  typedef logic signed [CoordW-1:0] wide_t;

  // Blocks in flight, in command order
  typedef struct packed {
    block_cmd_t cmd;
    logic       wanted;
    logic       ranged;
    wide_t      v_first;
    wide_t      v_last;
    wide_t      col_low;
    wide_t      col_high;
    wide_t      rays_last;
    wide_t      asked;
    wide_t      answered;
    wide_t      beams;
  } entry_t;

  entry_t entry_q[DEPTH];
  logic [RAYS-1:0] opaque_q[DEPTH];
  logic [SLOTS-1:0] skip_q[DEPTH];
  logic [DEPTH-1:0] judged_q;
  logic [DEPTH-1:0] done_q;
  logic [EntryW-1:0] write_q;
  logic [EntryW-1:0] ask_q;
  logic [EntryW-1:0] judge_q;
  logic [EntryW-1:0] head_q;
  logic [EntryW-1:0] retire_q;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] waiting_q;
  logic [CountW-1:0] unasked_q;
  logic [CountW-1:0] unjudged_q;
  logic [PendW-1:0] pending_q;
  logic stale_q;
  logic query_wait_q;

  // Refresh round of the oldest block still sending
  logic refresh_busy_q;
  logic refresh_judge_q;
  logic [EntryW-1:0] refresh_slot_q;
  wide_t refresh_asked_q;
  wide_t refresh_answered_q;
  logic [RAYS-1:0] refresh_opaque_q;

  logic accept;
  logic wanted;
  logic ask_valid;
  logic asked;
  logic query_fire;
  logic ask_done;
  logic answer_found;
  logic [EntryW-1:0] answer_slot;
  logic judge_step;
  logic judge_done;
  logic out_fire;
  logic retire;

  // Query only blocks that fetch bricks in a composite job with term_skip
  assign wanted = job_cfg_i.desc.term_skip && job_cfg_i.desc.mode == MODE_COMPOSITE &&
      !cmd_i.flush && !cmd_i.empty;

  // ---------------------------------------------------------------------
  // Plane offsets at the ends of the stream
  // ---------------------------------------------------------------------

  // A sample's footprint reaches one step past its interpolation cell on both sides, so
  // a plane one step outside pm_first .. pm_last can still read the layer's voxels. The
  // multiplier takes Fy and then Fx of both end planes on four cycles in a row.
  localparam int unsigned MulLatency = mul_latency(PlaneW, POS_W, 1'b1);
  localparam int unsigned DueW = $clog2(MulLatency + 1);

  logic [DueW-1:0] mul_due_q;
  logic mul_in;
  logic mul_valid;
  logic signed [PlaneW-1:0] plane_first;
  logic signed [PlaneW-1:0] plane_last;
  logic signed [3:0][ProdW-1:0] product;
  logic [3:0] product_valid;
  wide_t edge_q[4];
  logic bounds_due_q;

  // Take a block while a place is free and no stale product or answer is due
  assign cmd_ready_o = !flush_i && !stale_q && count_q != CountW'(DEPTH);
  assign accept = cmd_valid_i && cmd_ready_o;
  assign mul_in = accept && wanted;
  assign plane_first = PlaneW'(cmd_i.pm_first) - PlaneW'(1 << job_cfg_i.desc.ss_log2);
  assign plane_last = PlaneW'(cmd_i.pm_last) + PlaneW'(1 << job_cfg_i.desc.ss_log2);

  // Form Fy and then Fx of both end planes side by side
  for (genvar term = 0; term < 4; term++) begin : g_mul
    mvr_mul #(
        .A_W   (PlaneW),
        .B_W   (POS_W),
        .SIGNED(1'b1)
    ) u_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(mul_in),
        .a_i    (term % 2 == 0 ? plane_first : plane_last),
        .b_i    (term < 2 ? job_cfg_i.setup.day : job_cfg_i.setup.dax),
        .valid_o(product_valid[term]),
        .p_o    (product[term])
    );
  end

  assign mul_valid = product_valid[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_due_q    <= '0;
      bounds_due_q <= 1'b0;
    end else begin
      mul_due_q    <= mul_due_q + DueW'(mul_in) - DueW'(mul_valid);
      bounds_due_q <= mul_valid && !flush_i && !stale_q;
    end
  end

  // Take the cell of each product
  always_ff @(posedge clk_i) begin
    if (mul_valid) begin
      for (int unsigned term = 0; term < 4; term++) begin
        pos_t base;
        logic signed [ProdW-1:0] offset;
        base = term < 2 ? job_cfg_i.setup.y0 + job_cfg_i.setup.ay0 :
            job_cfg_i.setup.x0 + job_cfg_i.setup.ax0;
        offset = ProdW'(base) + product[term];
        edge_q[term] <= wide_t'(offset >>> POS_FRAC);
      end
    end
  end

  // Name the oldest block still waiting for its plane offsets
  // Products come back in command order, so the entries that wait for them form a queue.
  logic [EntryW-1:0] range_slot;
  logic range_ready;
  logic range_valid;
  logic [$clog2(DEPTH+1)-1:0] range_count;

  mvr_fifo #(
      .T    (logic [EntryW-1:0]),
      .DEPTH(DEPTH)
  ) u_range (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(accept && wanted),
      .push_ready_o(range_ready),
      .push_data_i (write_q),
      .pop_valid_o (range_valid),
      .pop_ready_i (bounds_due_q || (flush_i && range_valid)),
      .pop_data_o  (range_slot),
      .count_o     (range_count)
  );

  // ---------------------------------------------------------------------
  // Beams and rays the block can feed
  // ---------------------------------------------------------------------

  // A sample of ray (u, v) on plane m reads rows floor(v + Fy(m)) - 1 to + 2 and the
  // same columns around floor(u + Fx(m)). Both offsets are monotonic in m, so the end
  // planes bound the beams of the brick row and the rays of each brick column.
  block_cmd_t range_cmd;
  wide_t brick_y;
  wide_t y_high;
  wide_t y_low;
  wide_t x_high;
  wide_t x_low;
  wide_t rows_first;
  wide_t rows_last;
  wide_t v_low;
  wide_t v_high;

  assign range_cmd = entry_q[range_slot].cmd;
  assign brick_y = wide_t'({range_cmd.brow, 2'b00});
  assign y_high = edge_q[0] > edge_q[1] ? edge_q[0] : edge_q[1];
  assign y_low = edge_q[0] > edge_q[1] ? edge_q[1] : edge_q[0];
  assign x_high = edge_q[2] > edge_q[3] ? edge_q[2] : edge_q[3];
  assign x_low = edge_q[2] > edge_q[3] ? edge_q[3] : edge_q[2];
  assign rows_first = range_cmd.partial ? wide_t'(range_cmd.v_first) : '0;
  assign rows_last = range_cmd.partial ? wide_t'(range_cmd.v_last) :
      wide_t'(job_cfg_i.setup.bp_height) - wide_t'(1);

  always_comb begin
    v_low  = brick_y - wide_t'(2) - y_high;
    v_high = brick_y + wide_t'(4) - y_low;
    if (v_low < rows_first) v_low = rows_first;
    if (v_high > rows_last) v_high = rows_last;
  end

  // ---------------------------------------------------------------------
  // Questions and answers
  // ---------------------------------------------------------------------

  // Ask for the beams of the oldest block not yet asked, one a cycle
  // The questions of a block start once fewer than LEAD older blocks still have bricks to
  // send to the reorder buffers, so that the answers are as recent as the brick walk
  // allows. A block whose answers come too late skips nothing, so the walk never waits.
  entry_t ask_entry;
  logic ask_open;
  logic [CountW-1:0] ask_age;
  logic [CountW-1:0] ahead;

  assign ask_entry = entry_q[ask_q];
  assign ask_age = count_q - unasked_q;

  always_comb begin
    ahead = '0;
    for (int unsigned age = 0; age < DEPTH; age++) begin
      if (CountW'(age) < ask_age && !done_q[retire_q + EntryW'(age)]) ahead = ahead + 1'b1;
    end
  end

  assign ask_open = !flush_i && !stale_q && !refresh_busy_q && unasked_q != '0 &&
      ask_entry.ranged && (!ask_entry.wanted || ahead < CountW'(LEAD));

  // Stop asking about a block whose bricks have all been sent, since its answers can no
  // longer skip any, so that thin blocks do not hold their places for their questions
  // A question that waits for the port is kept until taken.
  logic ask_cut;

  assign ask_cut = ask_open && done_q[ask_q] && !query_wait_q;
  assign ask_valid = ask_open && !ask_cut && ask_entry.asked != ask_entry.beams;
  assign asked = ask_valid && query_ready_i;
  assign ask_done = ask_open && (ask_cut || ask_entry.asked == ask_entry.beams ||
                                 (asked && ask_entry.asked + wide_t'(1) == ask_entry.beams));

  // Ask again about the oldest block still sending whenever no first question is due
  // Its bricks may wait at the walk for the slice buffer, and the compositor's flags have
  // moved on since its first answers. A round runs alone, so that its answers need no tag.
  entry_t refresh_entry;
  logic [EntryW-1:0] refresh_pick;
  logic refresh_found;
  logic refresh_start;
  logic refresh_valid;
  logic refresh_asked;
  logic refresh_answer;
  logic refresh_last;

  always_comb begin
    refresh_found = 1'b0;
    refresh_pick  = retire_q;
    for (int unsigned age = 0; age < DEPTH; age++) begin
      logic [EntryW-1:0] slot;
      slot = retire_q + EntryW'(age);
      if (!refresh_found && CountW'(age) < count_q && !done_q[slot]) begin
        refresh_found = 1'b1;
        refresh_pick  = slot;
      end
    end
  end

  assign refresh_entry = entry_q[refresh_busy_q ? refresh_slot_q : refresh_pick];
  assign refresh_start = !flush_i && !stale_q && !refresh_busy_q && !ask_open &&
      pending_q == '0 && refresh_found && judged_q[refresh_pick] &&
      entry_q[refresh_pick].wanted && entry_q[refresh_pick].beams != '0;
  assign refresh_valid = !flush_i && refresh_busy_q && refresh_asked_q != refresh_entry.beams;
  assign refresh_asked = refresh_valid && query_ready_i;
  assign refresh_answer = refresh_busy_q && rsp_valid_i;
  assign refresh_last = refresh_answer && refresh_answered_q + wide_t'(1) == refresh_entry.beams;

  assign query_valid_o = ask_valid || refresh_valid;
  assign query_fire = asked || refresh_asked;
  assign query_v_o = refresh_busy_q ? bp_coord_t'(refresh_entry.v_first + refresh_asked_q) :
      bp_coord_t'(ask_entry.v_first + ask_entry.asked);
  assign query_seq_o = refresh_busy_q ? refresh_entry.cmd.strip_seq : ask_entry.cmd.strip_seq;

  // Give each answer to the oldest block that still waits for one
  // Answers come back in question order, and every block before that one has all of
  // its answers.
  always_comb begin
    answer_found = 1'b0;
    answer_slot  = retire_q;
    for (int unsigned age = 0; age < DEPTH; age++) begin
      logic [EntryW-1:0] slot;
      slot = retire_q + EntryW'(age);
      if (!answer_found && CountW'(age) < count_q &&
          entry_q[slot].answered != entry_q[slot].asked) begin
        answer_found = 1'b1;
        answer_slot  = slot;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Judge
  // ---------------------------------------------------------------------

  // Judge every brick column of a block in one cycle from the opaque rays of all its beams
  entry_t judge_entry;
  logic [SLOTS-1:0] column_opaque;
  logic [SlotW-1:0] judge_slots;
  logic judge_ready;

  // A refresh round's result takes the judge in the cycle after its last answer, and a
  // first judgement waits for it
  logic [EntryW-1:0] judge_slot;
  logic [RAYS-1:0] judge_opaque;

  assign judge_slot = refresh_judge_q ? refresh_slot_q : judge_q;
  assign judge_opaque = refresh_judge_q ? refresh_opaque_q : opaque_q[judge_q];
  assign judge_entry = entry_q[judge_slot];
  assign judge_slots = SlotW'(judge_entry.cmd.bx_last - judge_entry.cmd.bx_first + 1'b1);
  assign judge_ready = !flush_i && !refresh_judge_q && unjudged_q > unasked_q &&
      entry_q[judge_q].answered == entry_q[judge_q].beams;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      wide_t brick_x;
      wide_t ray_low;
      wide_t ray_high;
      logic [RAYS-1:0] needed;
      brick_x  = wide_t'({judge_entry.cmd.bx_first + brick_idx_t'(slot), 2'b00});
      ray_low  = brick_x + judge_entry.col_low;
      ray_high = brick_x + judge_entry.col_high;
      if (ray_low < 0) ray_low = '0;
      if (ray_high > judge_entry.rays_last) ray_high = judge_entry.rays_last;
      needed = '0;
      for (int unsigned ray = 0; ray < RAYS; ray++) begin
        if (wide_t'(ray) >= ray_low && wide_t'(ray) <= ray_high) needed[ray] = 1'b1;
      end
      column_opaque[slot] = judge_entry.wanted && judge_entry.beams != '0 &&
          SlotW'(slot) < judge_slots && ray_low <= ray_high &&
          (needed & ~judge_opaque) == '0;
    end
  end

  assign judge_step = judge_ready;
  assign judge_done = judge_ready;

  // ---------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------

  assign out_fire = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q   <= '0;
      ask_q     <= '0;
      judge_q   <= '0;
      head_q    <= '0;
      retire_q  <= '0;
      count_q   <= '0;
      waiting_q <= '0;
      unasked_q <= '0;
      unjudged_q <= '0;
      pending_q <= '0;
      judged_q  <= '0;
      done_q    <= '0;
      for (int unsigned slot = 0; slot < DEPTH; slot++) begin
        entry_q[slot]  <= '0;
        opaque_q[slot] <= '0;
        skip_q[slot]   <= '0;
      end
    end else begin
      // Count answers due, also across an abort
      pending_q <= pending_q + PendW'(query_fire) - PendW'(rsp_valid_i);

      if (flush_i) begin
        write_q   <= '0;
        ask_q     <= '0;
        judge_q   <= '0;
        head_q    <= '0;
        retire_q  <= '0;
        count_q   <= '0;
        waiting_q <= '0;
        unasked_q <= '0;
        unjudged_q <= '0;
        for (int unsigned slot = 0; slot < DEPTH; slot++) entry_q[slot].ranged <= 1'b0;
      end else begin
        // Take a block
        if (accept) begin
          entry_q[write_q].cmd      <= cmd_i;
          entry_q[write_q].wanted   <= wanted;
          entry_q[write_q].ranged   <= !wanted;
          entry_q[write_q].asked    <= '0;
          entry_q[write_q].answered <= '0;
          entry_q[write_q].beams    <= '0;
          opaque_q[write_q]         <= '1;
          skip_q[write_q]           <= '0;
          judged_q[write_q]         <= 1'b0;
          done_q[write_q]           <= 1'b0;
          write_q                   <= write_q + 1'b1;
        end

        // Keep the block's beams and ray offsets
        if (bounds_due_q) begin
          entry_q[range_slot].ranged    <= 1'b1;
          entry_q[range_slot].v_first   <= v_low;
          entry_q[range_slot].v_last    <= v_high;
          entry_q[range_slot].beams     <= v_low > v_high ? '0 : v_high - v_low + wide_t'(1);
          entry_q[range_slot].col_low   <= -wide_t'(2) - x_high - wide_t'(range_cmd.u_first);
          entry_q[range_slot].col_high  <= wide_t'(4) - x_low - wide_t'(range_cmd.u_first);
          entry_q[range_slot].rays_last <= wide_t'(range_cmd.u_last) -
              wide_t'(range_cmd.u_first);
        end

        if (asked) entry_q[ask_q].asked <= ask_entry.asked + wide_t'(1);
        if (ask_cut) entry_q[ask_q].beams <= ask_entry.asked;
        if (ask_done) ask_q <= ask_q + 1'b1;

        if (rsp_valid_i && !refresh_busy_q && answer_found) begin
          entry_q[answer_slot].answered <= entry_q[answer_slot].answered + wide_t'(1);
          opaque_q[answer_slot] <= opaque_q[answer_slot] & rsp_rays_i;
        end

        if (judge_step) begin
          skip_q[judge_q]   <= column_opaque;
          judged_q[judge_q] <= 1'b1;
        end

        // Add the columns a refresh round finds opaque, since flags only grow in a strip
        if (refresh_judge_q) skip_q[refresh_slot_q] <= skip_q[refresh_slot_q] | column_opaque;

        // Mark a block done once its last brick has been sent, or as it leaves when it
        // sends none or asks nothing
        if (out_fire && (!entry_q[head_q].wanted || entry_q[head_q].cmd.flush ||
                         entry_q[head_q].cmd.empty)) begin
          done_q[head_q] <= 1'b1;
        end
        if (disp_done_i) done_q[disp_entry_i] <= 1'b1;
        if (judge_done) judge_q <= judge_q + 1'b1;

        if (out_fire) head_q <= head_q + 1'b1;
        if (retire) retire_q <= retire_q + 1'b1;

        count_q    <= count_q + CountW'(accept) - CountW'(retire);
        waiting_q  <= waiting_q + CountW'(accept) - CountW'(out_fire);
        unasked_q  <= unasked_q + CountW'(accept) - CountW'(ask_done);
        unjudged_q <= unjudged_q + CountW'(accept) - CountW'(judge_done);
      end
    end
  end

  // Run a refresh round
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refresh_busy_q     <= 1'b0;
      refresh_judge_q    <= 1'b0;
      refresh_slot_q     <= '0;
      refresh_asked_q    <= '0;
      refresh_answered_q <= '0;
      refresh_opaque_q   <= '0;
    end else if (flush_i) begin
      refresh_busy_q  <= 1'b0;
      refresh_judge_q <= 1'b0;
    end else begin
      refresh_judge_q <= refresh_last;
      if (refresh_start) begin
        refresh_busy_q     <= 1'b1;
        refresh_slot_q     <= refresh_pick;
        refresh_asked_q    <= '0;
        refresh_answered_q <= '0;
        refresh_opaque_q   <= '1;
      end else begin
        if (refresh_last) refresh_busy_q <= 1'b0;
        if (refresh_asked) refresh_asked_q <= refresh_asked_q + wide_t'(1);
        if (refresh_answer) begin
          refresh_answered_q <= refresh_answered_q + wide_t'(1);
          refresh_opaque_q   <= refresh_opaque_q & rsp_rays_i;
        end
      end
    end
  end

  // Note a question left waiting for the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) query_wait_q <= 1'b0;
    else query_wait_q <= query_valid_o && !query_ready_i;
  end

  // Drop the answers and products of an abort before the next block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stale_q <= 1'b0;
    else stale_q <= (flush_i || stale_q) && !(pending_q == PendW'(rsp_valid_i) &&
        mul_due_q == DueW'(mul_valid));
  end

  // Give out the oldest block at once, and keep it until its bricks have been sent
  // A block with no brick to send, or none to judge, is done when it leaves.
  assign retire = !flush_i && count_q > waiting_q && judged_q[retire_q] && done_q[retire_q] &&
      !((refresh_busy_q || refresh_judge_q) && refresh_slot_q == retire_q);
  assign out_valid_o = !flush_i && waiting_q != '0;
  assign out_o = entry_q[head_q].cmd;
  assign out_entry_o = head_q;

  // Skip nothing for a block whose answers are not all in
  assign disp_skip_o = judged_q[disp_entry_i] ? skip_q[disp_entry_i] : '0;

  assign idle_o = count_q == '0 && !range_valid && mul_due_q == '0 && !stale_q;

  // Fields read elsewhere
  logic unused_cfg;
  assign unused_cfg = ^{job_cfg_i, range_count, range_ready, range_cmd, ask_entry, judge_entry,
                       refresh_entry, product_valid};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) bounds_due_q |-> range_valid)
  else $error("plane offsets without a block");

  assert property (@(posedge clk_i) disable iff (!rst_ni) bounds_due_q |->
                   rows_last - rows_first < wide_t'(2 * CFG.max_dim))
  else $error("strip has more rows than the accumulator ring");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> pending_q != '0)
  else $error("opacity answer without a query");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || stale_q)
      rsp_valid_i && !refresh_busy_q |-> answer_found)
  else $error("opacity answer for no block");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q != '1)
  else $error("too many opacity queries outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      query_valid_o && !query_ready_i |=> query_valid_o && $stable(
      query_v_o
  ) && $stable(
      query_seq_o
  ))
  else $error("opacity question changed before the port took it");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> cmd_i.flush || cmd_i.empty ||
                   cmd_i.bx_last - cmd_i.bx_first < brick_idx_t'(SLOTS))
  else $error("brick window wider than the skip vector");

  assert property (@(posedge clk_i) disable iff (!rst_ni) unasked_q <= unjudged_q &&
                   unjudged_q <= count_q && waiting_q <= count_q)
  else $error("blocks out of order between asking, judging and output");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("block command changed before acceptance");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i || stale_q) refresh_busy_q |->
                   32'(pending_q) == 32'(refresh_asked_q - refresh_answered_q))
  else $error("first answers due during a refresh round");

  // Multiplier bookkeeping, also the abort proof's invariants
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(mul_due_q) == $countones(
      g_mul[0].u_mul.valid_q
  ))
  else $error("products due differ from the multiplier's pipeline");

  // Count the cycles of a flush
  int unsigned flush_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_cycles <= 0;
    else if (!flush_i) flush_cycles <= 0;
    else flush_cycles <= flush_cycles + 1;
  end

  // Drain within the multiplier's latency during a flush
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i && flush_cycles != 0 |->
                   count_q == '0)
  else $error("blocks kept through a flush");

  for (genvar stage = 0; stage < MulLatency; stage++) begin : g_mul_stage
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        flush_i && g_mul[0].u_mul.valid_q[stage] |-> flush_cycles <= stage)
    else $error("product still in the multiplier late in a flush");
  end
`endif

endmodule
