// Gradient report slot check

module gr_report_check #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    parameter int ID = 0
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  import mvr_pkg::*;

  localparam int unsigned NPIPE = CFG.npipe;
  localparam int unsigned LANES = NPIPE + 2;
  localparam int unsigned Cycles = 20000;
  localparam int unsigned Latency = 4 + RAM_READ_LATENCY + gr_lane_latency();

  // Groups on a plane far past the job's last, so that they read and write no store and
  // every one of them is dropped
  localparam int unsigned FarPlane = 200;

  typedef struct {
    longint     cycle;
    lane_meta_t meta;
  } expected_t;

  logic rst_n;
  job_cfg_t job_cfg;
  logic in_valid;
  lane_meta_t in_meta;
  lane_sample_t in_lane[LANES];
  logic out_valid;
  lane_meta_t out_meta;
  lane_grad_t out_lane[NPIPE];
  ecc_event_t block_ecc;
  ecc_event_t layer_ecc;

  expected_t expected[$];
  longint cycle;
  int unsigned report_id;
  int sent_reports;
  int dropped_reports;
  int run_length;
  int longest_run;
  int passed;
  int received;

  mvr_gradient #(
      .CFG(CFG)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .job_cfg_i  (job_cfg),
      .abort_i    (1'b0),
      .in_valid_i (in_valid),
      .in_meta_i  (in_meta),
      .in_lane_i  (in_lane),
      .out_valid_o(out_valid),
      .out_meta_o (out_meta),
      .out_lane_o (out_lane),
      .block_ecc_o(block_ecc),
      .layer_ecc_o(layer_ecc)
  );

  // Name each report by a mask of its own
  function automatic block_poison_t next_report();
    block_poison_t report;
    report_id++;
    report       = '0;
    report.valid = 1'b1;
    report.bz    = brick_idx_t'($urandom_range(15, 0));
    report.by    = brick_idx_t'($urandom_range(15, 0));
    report.bx    = brick_idx_t'($urandom_range(15, 0));
    report.mask  = WINDOW_BRICKS'(report_id);
    return report;
  endfunction

  // Draw one slot: dropped groups with and without reports, bubbles, report slots and
  // strip ends, and now and then a run of dropped groups that each carry a report
  function automatic lane_meta_t draw_slot(input bit in_run);
    lane_meta_t meta;
    int choice;
    meta           = '0;
    meta.strip_seq = STRIP_SEQ_W'($urandom_range(3, 0));
    meta.m         = PLANE_W'(FarPlane);
    meta.v         = bp_coord_t'($urandom_range(7, 0));
    meta.u0        = '0;
    choice         = in_run ? 0 : $urandom_range(19, 0);
    if (choice < 12) begin
      meta.kind = TOK_GROUP;
      meta.owns_centre = 1'b1;
      if (in_run || $urandom_range(1, 0) == 0) meta.block_poison = next_report();
      else if ($urandom_range(3, 0) == 0) meta.block_poison.valid = 1'b1;
    end else begin
      case (choice)
        12, 13, 14: meta.kind = TOK_SCRUB;
        15, 16, 17: meta.kind = TOK_REPORT;
        default: meta.kind = TOK_STRIP_END;
      endcase
      if (meta.kind == TOK_REPORT || $urandom_range(2, 0) == 0)
        meta.block_poison = next_report();
    end
    return meta;
  endfunction

  // Drive the slots
  initial begin
    int run_left;
    errors = 0;
    done = 1'b0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_meta = '0;
    for (int lane = 0; lane < LANES; lane++) in_lane[lane] = '0;
    report_id = 0;
    sent_reports = 0;
    dropped_reports = 0;
    longest_run = 0;
    run_length = 0;
    passed = 0;
    received = 0;
    run_left = 0;
    job_cfg = '0;
    job_cfg.setup.major = AXIS_Z;
    job_cfg.setup.px = dim_t'(8);
    job_cfg.setup.py = dim_t'(8);
    job_cfg.setup.pz = dim_t'(8);
    job_cfg.setup.bp_width = bp_coord_t'(8);
    job_cfg.setup.bp_height = bp_coord_t'(8);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    for (int step = 0; step < Cycles; step++) begin
      bit pass;
      if (run_left == 0 && $urandom_range(199, 0) == 0) run_left = $urandom_range(16, 4);
      in_valid <= run_left > 0 || $urandom_range(3, 0) != 0;
      in_meta  <= draw_slot(run_left > 0);
      if (run_left > 0) run_left--;
      @(posedge clk);
    end
    in_valid <= 1'b0;
    repeat (Latency + 10) @(posedge clk);
    if (expected.size() != 0) begin
      $error("gradient reports: %0d slots never left", expected.size());
      errors++;
    end
    $display(
        "[%0t] report check %0d: %0d slots passed with a latency of %0d cycles, %0d reports, %0d on dropped groups, longest run of dropped groups with reports %0d",
        $time, ID, received, Latency, sent_reports, dropped_reports, longest_run);
    if (longest_run < 4 || dropped_reports == 0) begin
      $error("no run of dropped groups with reports was sent");
      errors++;
    end
    $display("[%0t] report check %0d finished with %0d errors", $time, ID, errors);
    done = 1'b1;
  end

  // Expect every slot but a dropped group without a poisoned brick, a fixed time later
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && in_valid) begin
      bit carries;
      expected_t item;
      carries = in_meta.block_poison.valid && in_meta.block_poison.mask != '0;
      if (carries) sent_reports++;
      if (in_meta.kind == TOK_GROUP && carries) begin
        dropped_reports++;
        run_length++;
        if (run_length > longest_run) longest_run = run_length;
      end else begin
        run_length = 0;
      end
      if (in_meta.kind != TOK_GROUP || carries) begin
        item.cycle = cycle + Latency;
        item.meta  = in_meta;
        if (in_meta.kind == TOK_GROUP) item.meta.kind = TOK_REPORT;
        expected.push_back(item);
        passed++;
      end
    end else if (rst_n) begin
      run_length = 0;
    end

    // Check the slot that leaves against the oldest expected one
    if (rst_n && out_valid) begin
      received++;
      if (expected.size() == 0 || expected[0].cycle != cycle) begin
        $error("cycle %0d: %s slot with report %p left unexpected", cycle, out_meta.kind.name(),
               out_meta.block_poison);
        errors++;
      end else begin
        expected_t item;
        item = expected.pop_front();
        if (out_meta.kind != item.meta.kind || out_meta.block_poison != item.meta.block_poison ||
            out_meta.strip_seq != item.meta.strip_seq) begin
          $error("cycle %0d: %s slot with report %p, expected %s with %p", cycle,
                 out_meta.kind.name(), out_meta.block_poison, item.meta.kind.name(),
                 item.meta.block_poison);
          errors++;
        end
      end
    end
    if (rst_n && expected.size() != 0 && expected[0].cycle < cycle) begin
      $error("cycle %0d: %s slot with report %p due in cycle %0d did not leave", cycle,
             expected[0].meta.kind.name(), expected[0].meta.block_poison, expected[0].cycle);
      errors++;
      void'(expected.pop_front());
    end
    if (errors > 20) $fatal(1, "too many errors");
  end

endmodule
