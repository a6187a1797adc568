// Issue-stage cycle counts

module mvr_tb_perf (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     abort_i,
    input logic                     desc_valid_i,
    input mvr_pkg::sb_plane_t       desc_i,
    input logic               [1:0] staged_i,
    input logic                     tokens_q,
    input logic                     issue_group,
    input logic                     issue_token,
    input mvr_pkg::tok_kind_e       token_kind,
    input logic                     scrub_due,
    input logic                     rows_free,
    input logic                     hazard,
    input logic                     parity_clash
);

  import mvr_pkg::*;

  typedef enum int {
    CAUSE_ISSUED,
    CAUSE_SPACING,
    CAUSE_SCRUB,
    CAUSE_STAGING,
    CAUSE_DESCRIPTOR,
    CAUSE_ROWS,
    CAUSE_TOKENS,
    CAUSE_IDLE,
    CAUSES
  } cause_e;

  longint unsigned total[CAUSES];
  longint unsigned steady[CAUSES];
  longint unsigned pending[CAUSES];
  longint unsigned parity_bubbles;
  longint unsigned steady_parity;
  longint unsigned pending_parity;
  int unsigned jobs;
  bit in_job;
  bit grouped;
  cause_e cause;
  logic group_phase;

  // Name the cause of this cycle's slot
  assign group_phase = desc_valid_i && desc_i.groups && !tokens_q;

  always_comb begin
    if (issue_group) cause = CAUSE_ISSUED;
    else if (!in_job || abort_i) cause = CAUSE_IDLE;
    else if (scrub_due) cause = CAUSE_SCRUB;
    else if (!desc_valid_i) cause = CAUSE_DESCRIPTOR;
    else if (!staged_i[desc_i.half]) cause = CAUSE_STAGING;
    else if (!group_phase) cause = CAUSE_TOKENS;
    else if (!rows_free) cause = CAUSE_ROWS;
    else if (hazard || parity_clash) cause = CAUSE_SPACING;
    else cause = CAUSE_TOKENS;
  end

  // Count every cycle, and keep a job's cycles from its first group to its last
  // Cycles after a group wait in pending until the next group of the job shows they lie
  // inside the steady-state window.
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      in_job  <= 1'b0;
      grouped <= 1'b0;
    end else begin
      total[cause]++;
      if (cause == CAUSE_SPACING && parity_clash && !hazard) parity_bubbles++;
      if (issue_group) begin
        if (grouped) begin
          foreach (pending[index]) steady[index] += pending[index];
          steady_parity += pending_parity;
        end
        steady[CAUSE_ISSUED]++;
        foreach (pending[index]) pending[index] = 0;
        pending_parity = 0;
        grouped <= 1'b1;
      end else if (grouped) begin
        pending[cause]++;
        if (cause == CAUSE_SPACING && parity_clash && !hazard) pending_parity++;
      end

      // Follow job boundaries
      if (desc_valid_i && !abort_i) in_job <= 1'b1;
      if (abort_i || (issue_token && token_kind == TOK_JOB_END)) begin
        if (in_job) jobs++;
        in_job  <= 1'b0;
        grouped <= 1'b0;
        foreach (pending[index]) pending[index] = 0;
        pending_parity = 0;
      end
    end
  end

  function automatic string cause_name(cause_e value);
    case (value)
      CAUSE_ISSUED:     return "group issued";
      CAUSE_SPACING:    return "bubble for pass spacing";
      CAUSE_SCRUB:      return "bubble for scrub";
      CAUSE_STAGING:    return "starved: voxels not staged";
      CAUSE_DESCRIPTOR: return "starved: no plane descriptor";
      CAUSE_ROWS:       return "waiting for accumulator rows";
      CAUSE_TOKENS:     return "end tokens and empty planes";
      default:          return "idle between jobs";
    endcase
  endfunction

  function automatic string padded(string text, int width);
    string result;
    result = text;
    while (result.len() < width) result = {result, " "};
    return result;
  endfunction

  function automatic real share(longint unsigned count, longint unsigned all);
    return all == 0 ? 0.0 : 100.0 * real'(count) / real'(all);
  endfunction

  // Print the counts, over the whole run and over steady state
  function automatic void report();
    longint unsigned all;
    longint unsigned all_steady;
    longint unsigned starved;
    real part;
    real steady_part;
    all = 0;
    all_steady = 0;
    foreach (total[index]) begin
      all += total[index];
      all_steady += steady[index];
    end
    starved = steady[CAUSE_STAGING] + steady[CAUSE_DESCRIPTOR];
    $display("[perf] issue-stage cycles over %0d jobs: %0d in all, %0d in steady state", jobs, all,
             all_steady);
    $display("[perf] %s         all         %%      steady        %%", padded("cause", 30));
    for (int index = 0; index < CAUSES; index++) begin
      part = share(total[index], all);
      steady_part = share(steady[index], all_steady);
      $display("[perf] %s %10d %7.2f%% %10d %7.2f%%", padded(cause_name(cause_e'(index)), 30),
               total[index], part, steady[index], steady_part);
    end
    part = share(parity_bubbles, all);
    steady_part = share(steady_parity, all_steady);
    $display("[perf] %s %10d %7.2f%% %10d %7.2f%%", padded("  of which parity rule", 30),
             parity_bubbles, part, steady_parity, steady_part);
    steady_part = share(starved, all_steady);
    $display("[perf] starved in steady state: %0d cycles (%0.2f%%)", starved, steady_part);
  endfunction

endmodule

bind mvr_sb_issue mvr_tb_perf u_perf (.*);
