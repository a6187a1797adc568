// Slice buffer group dropping

module mvr_sb_drop #(
    parameter  mvr_pkg::cfg_t CFG         = mvr_pkg::CFG_DEFAULT,
    parameter  int unsigned   WAIT_CYCLES = 64,
    localparam int unsigned   SEQ_W       = mvr_pkg::STRIP_SEQ_W
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           abort_i,
    input  mvr_pkg::job_cfg_t                              job_cfg_i,
    input  logic                                           desc_valid_i,
    input  mvr_pkg::sb_plane_t                             desc_i,
    input  logic signed        [     mvr_pkg::COORD_W-1:0] v_i,
    input  logic               [ mvr_pkg::GROUP_IDX_W-1:0] g_walk_i,
    input  logic                                           step_i,
    input  logic                                           wait_bricks_i,
    output logic               [ mvr_pkg::GROUP_IDX_W-1:0] g_o,
    output logic                                           found_o,
    output logic                                           beam_done_o,
    output logic               [CFG.strip_w/CFG.npipe-1:0] dropped_o,
    output logic                                           centre_wait_o,
    output logic                                           centre_off_o,
    output logic                                           hold_yield_o,
    output logic                                           drop_query_valid_o,
    output logic                                           drop_query_refresh_o,
    output mvr_pkg::bp_coord_t                             drop_query_v_o,
    output logic               [                SEQ_W-1:0] drop_query_seq_o,
    input  logic                                           drop_query_ready_i,
    input  logic                                           drop_rsp_valid_i,
    input  logic               [          CFG.strip_w-1:0] drop_rsp_rays_i
);

  import mvr_pkg::*;

  localparam int unsigned WideW = COORD_W + 3;
  localparam int unsigned Groups = CFG.strip_w / CFG.npipe;
  localparam int unsigned CopyRows = 16;
  localparam int unsigned CopyW = $clog2(CopyRows);
  localparam int unsigned GenW = 3;
  localparam int unsigned AskDepth = 8;
  localparam int unsigned AskW = $clog2(AskDepth);
  localparam int unsigned Asks = 4;
  localparam int unsigned WaitW = $clog2(WAIT_CYCLES + 1);

  typedef logic signed [WideW-1:0] wide_t;

  // One beam of the opaque flag copy, a flag per group whose rays are all opaque
  typedef struct packed {
    logic                      held;
    logic                      known;
    logic signed [COORD_W-1:0] v;
    logic [GenW-1:0]           gen;
    logic [Groups-1:0]         opaque;
  } copy_t;

  typedef struct packed {
    logic             stale;
    logic [CopyW-1:0] index;
    logic [GenW-1:0]  gen;
    logic [SEQ_W-1:0] seq;
  } ask_t;

  typedef struct packed {
    logic              known;
    logic [Groups-1:0] opaque;
  } look_t;

  // Flag copy and questions
  copy_t                     copy_q         [CopyRows];
  logic                      copy_live_q;
  logic        [  SEQ_W-1:0] copy_seq_q;
  logic                      left_out_q;
  ask_t                      ask_q          [AskDepth];
  logic        [   AskW-1:0] ask_read_q;
  logic        [   AskW-1:0] ask_write_q;
  logic        [     AskW:0] ask_count_q;
  ask_t                      ask_head;
  logic        [        1:0] refresh_q;
  logic                      drop_on;
  logic                      copy_fresh;
  logic                      left_out;
  logic signed [COORD_W-1:0] step;
  logic signed [COORD_W-1:0] ask_beam       [    Asks];
  logic        [   Asks-1:0] ask_missing;
  logic        [   Asks-1:0] ask_in_rows;
  logic                      ask_valid;
  logic                      ask_alloc;
  logic signed [COORD_W-1:0] ask_v;
  logic                      granted;
  logic        [ Groups-1:0] answer_opaque;
  logic        [  WaitW-1:0] wait_count_q;

  // Decision
  look_t                     look_low;
  look_t                     look_mid;
  look_t                     look_high;
  look_t                     look_centre;
  logic        [ Groups-1:0] drop_mask;
  logic        [ Groups-1:0] ahead_mask;
  logic        [ Groups-1:0] live_mask;
  logic                      groups_dropped;

  // Look up the flag copy of beams v - 1 to v + 1
  // A beam outside the strip's rows is known and never opaque, and the copy of another
  // strip is not used.
  assign drop_on = desc_valid_i && job_cfg_i.desc.term_skip &&
      job_cfg_i.desc.mode == MODE_COMPOSITE && !desc_i.partial;
  assign copy_fresh = !copy_live_q || copy_seq_q != desc_i.strip_seq;
  assign left_out = left_out_q && !copy_fresh;
  assign step = desc_i.reverse ? -COORD_W'(1) : COORD_W'(1);

  function automatic logic beam_in_rows(logic signed [COORD_W-1:0] beam, bp_coord_t first,
                                        bp_coord_t last);
    return wide_t'(beam) >= wide_t'(first) && wide_t'(beam) <= wide_t'(last);
  endfunction

  function automatic look_t look(logic signed [COORD_W-1:0] beam, logic held, logic known,
                                 logic signed [COORD_W-1:0] held_beam, logic [Groups-1:0] opaque,
                                 logic fresh, bp_coord_t first, bp_coord_t last);
    look_t result;
    logic  hit;
    hit = !fresh && held && known && held_beam == beam;
    result.known = !beam_in_rows(beam, first, last) || hit;
    result.opaque = beam_in_rows(beam, first, last) && hit ? opaque : '0;
    return result;
  endfunction

  always_comb begin
    look_t found_look[3];
    for (int index = 0; index < 3; index++) begin
      logic signed [COORD_W-1:0] beam;
      logic [CopyW-1:0] slot;
      beam = v_i + COORD_W'(index) - COORD_W'(1);
      slot = beam[CopyW-1:0];
      found_look[index] = look(
        beam,
        copy_q[slot].held,
        copy_q[slot].known,
        copy_q[slot].v,
        copy_q[slot].opaque,
        copy_fresh,
        desc_i.rows_first,
        desc_i.rows_last
      );
    end
    look_low    = found_look[0];
    look_mid    = found_look[1];
    look_high   = found_look[2];
    look_centre = desc_i.reverse ? look_high : look_low;
  end

  // Leave out the groups whose rays are opaque on all three beams
  assign drop_mask = drop_on && look_low.known && look_mid.known && look_high.known ?
      look_low.opaque & look_mid.opaque & look_high.opaque : '0;

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      ahead_mask[group] = GROUP_IDX_W'(group) >= g_walk_i && GROUP_IDX_W'(group) <= desc_i.g_last;
    end
    live_mask = ahead_mask & ~drop_mask;
    found_o = 1'b0;
    g_o = g_walk_i;
    for (int unsigned group = 0; group < Groups; group++) begin
      if (live_mask[group] && !found_o) begin
        found_o = 1'b1;
        g_o = GROUP_IDX_W'(group);
      end
    end
    beam_done_o = 1'b1;
    for (int unsigned group = 0; group < Groups; group++) begin
      if (live_mask[group] && GROUP_IDX_W'(group) > g_o) beam_done_o = 1'b0;
    end
  end

  assign dropped_o = drop_mask & ahead_mask;
  assign groups_dropped = step_i && dropped_o != '0;

  // Hold an issued group until its centre beam is in the copy, once a group was left out
  // A centre on opaque rays is not computed, because its neighbours may have been left out.
  assign centre_wait_o = drop_on && left_out && !look_centre.known;
  assign centre_off_o = drop_on && left_out && look_centre.known &&
      ((look_centre.opaque >> g_o) & Groups'(1)) != '0;

  // Ask about the beams of the walk, the missing ones first, and otherwise refresh them
  assign ask_beam[0] = v_i - step;
  assign ask_beam[1] = v_i;
  assign ask_beam[2] = v_i + step;
  assign ask_beam[3] = v_i + step + step;

  always_comb begin
    logic found_missing;
    for (int unsigned index = 0; index < Asks; index++) begin
      logic [CopyW-1:0] slot;
      slot = ask_beam[index][CopyW-1:0];
      ask_in_rows[index] = beam_in_rows(ask_beam[index], desc_i.rows_first, desc_i.rows_last);
      ask_missing[index] = ask_in_rows[index] &&
          !(copy_q[slot].held && copy_q[slot].v == ask_beam[index]);
    end
    found_missing = 1'b0;
    ask_alloc = 1'b0;
    ask_v = ask_beam[refresh_q];
    for (int unsigned index = 0; index < Asks; index++) begin
      if (ask_missing[index] && !found_missing) begin
        found_missing = 1'b1;
        ask_alloc = 1'b1;
        ask_v = ask_beam[index];
      end
    end
    ask_valid = drop_on && !copy_fresh && !abort_i && ask_count_q != (AskW + 1)'(AskDepth) &&
        (ask_alloc || ask_in_rows[refresh_q]);
  end

  assign granted = ask_valid && drop_query_ready_i;
  assign drop_query_valid_o = ask_valid;
  assign drop_query_refresh_o = !ask_alloc;
  assign drop_query_v_o = bp_coord_t'(ask_v);
  assign drop_query_seq_o = desc_i.strip_seq;

  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      answer_opaque[group] = &drop_rsp_rays_i[group*CFG.npipe+:CFG.npipe];
    end
  end

  // Keep the flag copy
  // Answers only add flags. An answer counts only for the entry it was asked for, named by
  // the entry's generation, so a copy never goes back to an answer older than one it held.
  // Questions wait in order for their answers, which the port returns to their asker.
  assign ask_head = ask_q[ask_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_live_q <= 1'b0;
      copy_seq_q  <= '0;
      left_out_q  <= 1'b0;
      refresh_q   <= '0;
      ask_read_q  <= '0;
      ask_write_q <= '0;
      ask_count_q <= '0;
      for (int unsigned index = 0; index < CopyRows; index++) copy_q[index] <= '0;
      for (int unsigned index = 0; index < AskDepth; index++) ask_q[index] <= '0;
    end else begin
      // Take answers
      if (drop_rsp_valid_i && !ask_head.stale && copy_live_q && ask_head.seq == copy_seq_q &&
          copy_q[ask_head.index].held && copy_q[ask_head.index].gen == ask_head.gen) begin
        copy_q[ask_head.index].known  <= 1'b1;
        copy_q[ask_head.index].opaque <= copy_q[ask_head.index].opaque | answer_opaque;
      end

      // Track questions in flight
      if (granted) begin
        ask_q[ask_write_q] <= '{
            stale: 1'b0,
            index: ask_v[CopyW-1:0],
            gen: copy_q[ask_v[CopyW-1:0]].gen + GenW'(ask_alloc),
            seq: desc_i.strip_seq
        };
        ask_write_q <= ask_write_q + 1'b1;
      end
      if (drop_rsp_valid_i) ask_read_q <= ask_read_q + 1'b1;
      ask_count_q <= ask_count_q + (AskW + 1)'(granted) - (AskW + 1)'(drop_rsp_valid_i);

      // Place a new beam
      if (granted && ask_alloc) begin
        copy_q[ask_v[CopyW-1:0]] <= '{
            held: 1'b1,
            known: 1'b0,
            v: ask_v,
            gen: copy_q[ask_v[CopyW-1:0]].gen + 1'b1,
            opaque: '0
        };
      end
      if (!ask_alloc && (granted || (drop_on && !ask_in_rows[refresh_q])))
        refresh_q <= refresh_q + 1'b1;

      // Note a strip with a group left out
      if (groups_dropped) left_out_q <= 1'b1;

      // Empty the copy for a new strip and on an abort
      if (abort_i) begin
        copy_live_q <= 1'b0;
        left_out_q  <= 1'b0;
        for (int unsigned index = 0; index < CopyRows; index++) copy_q[index].held <= 1'b0;
        for (int unsigned index = 0; index < AskDepth; index++) ask_q[index].stale <= 1'b1;
      end else if (desc_valid_i && copy_fresh) begin
        copy_live_q <= 1'b1;
        copy_seq_q  <= desc_i.strip_seq;
        left_out_q  <= 1'b0;
        for (int unsigned index = 0; index < CopyRows; index++) copy_q[index].held <= 1'b0;
      end
    end
  end

  // Let the fetch's walk run ahead for the rest of a strip, once groups were left out and
  // the issue stage then waited WAIT_CYCLES cycles for bricks
  // Passing over groups takes blocks faster than the fetch's lead of blocks can feed. In a
  // strip that turns opaque as a whole the hold still pays, because bricks it keeps back are
  // skipped at the stop, and such a strip rarely waits.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_count_q <= '0;
      hold_yield_o <= 1'b0;
    end else begin
      if (abort_i || !left_out_q) wait_count_q <= '0;
      else if (wait_bricks_i && wait_count_q != WaitW'(WAIT_CYCLES))
        wait_count_q <= wait_count_q + 1'b1;
      hold_yield_o <= !abort_i && left_out_q && wait_count_q == WaitW'(WAIT_CYCLES);
    end
  end

  // Fields read elsewhere
  logic unused_inputs;
  assign unused_inputs = ^{job_cfg_i, desc_i};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) drop_rsp_valid_i |-> ask_count_q != '0)
  else $error("flag answer without a question");

  // Leave groups out only in plain composite strips with term_skip
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_i && (!found_o || groups_dropped)
                   |-> drop_on && !desc_i.partial && job_cfg_i.desc.mode == MODE_COMPOSITE)
  else $error("group left out outside a plain composite strip with term_skip");
`endif

endmodule
