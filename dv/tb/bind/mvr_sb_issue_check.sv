// Group dropping checks

module mvr_sb_issue_check (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    abort_i,
    input logic                                    desc_valid_i,
    input logic               [mvr_pkg::STRIP_SEQ_W-1:0] strip_seq_i,
    input logic               [                31:0] plane_i,
    input logic signed        [                31:0] beam_i,
    input logic signed        [                31:0] walk_i,
    input logic               [                 3:0] group_i,
    input logic                                    issue_i,
    input logic                                    computes_centre_i,
    input logic                                    centre_off_i,
    input logic                                    step_i,
    input logic               [                15:0] dropped_i
);

  // Words of groups left out in the strip being issued, by plane, beam and group
  bit dropped_words[longint];
  logic [mvr_pkg::STRIP_SEQ_W-1:0] seq_q;
  int unsigned left_out_count;
  int unsigned centres_off;

  function automatic longint word_key(longint plane, longint beam, longint group);
    return (plane << 24) | ((beam & 64'hFFFF) << 8) | group;
  endfunction

  // Check the five words that a computed centre reads
  always @(posedge clk_i) begin
    if (!rst_ni || abort_i) begin
      if (abort_i && left_out_count != 0) begin
        $display("[drop] strip %0d aborted: %0d groups left out, %0d issued without their centre",
                 seq_q, left_out_count, centres_off);
      end
      left_out_count = 0;
      centres_off = 0;
      dropped_words.delete();
    end else if (desc_valid_i) begin
      longint plane;
      longint beam;
      longint walk;
      longint group;
      longint reads[5];
      plane = longint'(plane_i);
      beam  = longint'(beam_i);
      walk  = longint'(walk_i);
      group = longint'(group_i);
      if (seq_q != strip_seq_i) begin
        if (left_out_count != 0) begin
          $display("[drop] strip %0d: %0d groups left out, %0d issued without their centre",
                   seq_q, left_out_count, centres_off);
        end
        left_out_count = 0;
        centres_off = 0;
        dropped_words.delete();
      end
      if (issue_i && centre_off_i) centres_off++;
      if (issue_i && computes_centre_i) begin
        reads = '{
            word_key(plane - 1, beam - walk, group),
            word_key(plane - 1, beam - 2 * walk, group),
            word_key(plane - 1, beam, group),
            word_key(plane - 2, beam - walk, group),
            word_key(plane, beam - walk, group)
        };
        foreach (reads[index]) begin
          if (dropped_words.exists(reads[index])) begin
            $error("centre of m %0d v %0d group %0d reads a word left out", plane - 1,
                   beam - walk, group);
          end
        end
      end
      if (issue_i) dropped_words.delete(word_key(plane, beam, group));
      if (step_i) begin
        for (int index = 0; index < 16; index++) begin
          if (dropped_i[index]) begin
            dropped_words[word_key(plane, beam, longint'(index))] = 1'b1;
            left_out_count++;
          end
        end
      end
    end
  end

  always @(posedge clk_i) seq_q <= strip_seq_i;

endmodule

bind mvr_sb_issue mvr_sb_issue_check u_drop_check (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .abort_i          (abort_i),
    .desc_valid_i     (desc_valid_i),
    .strip_seq_i      (desc_i.strip_seq),
    .plane_i          (32'(desc_i.m)),
    .beam_i           (32'(v_now)),
    .walk_i           (desc_i.reverse ? -32'sd1 : 32'sd1),
    .group_i          (4'(g_now)),
    .issue_i          (issue_group),
    .computes_centre_i(meta.owns_centre),
    .centre_off_i     (centre_off),
    .step_i           (step_walk),
    .dropped_i        (16'(dropped))
);
