// APB register block

module mvr_regs #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    parameter type apb_req_t = mvr_pkg::apb_req_t,
    parameter type apb_rsp_t = mvr_pkg::apb_rsp_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  apb_req_t                                apb_req_i,
    output apb_rsp_t                                apb_rsp_o,
    // Control to the engine
    output logic                                    enable_o,
    output logic                                    soft_abort_o,
    output mvr_pkg::axi_addr_t                      ring_base_o,
    output logic               [              15:0] ring_size_o,
    output logic               [              15:0] ring_head_o,
    output logic                                    ring_reset_o,
    output mvr_pkg::axi_addr_t                      rec_base_o,
    output mvr_pkg::axi_addr_t                      win_base_o,
    output mvr_pkg::axi_addr_t                      win_limit_o,
    output logic               [               1:0] abort_policy_o,
    output logic               [              31:0] wdog_limit_o,
    output logic               [              31:0] rsp_timeout_o,
    output logic               [              15:0] scrub_ival_o,
    // Status from the engine
    input  logic               [              15:0] ring_tail_i,
    input  logic                                    idle_i,
    input  logic               [               3:0] stage_busy_i,
    input  logic               [               3:0] recq_count_i,
    input  logic                                    fatal_i,
    input  mvr_pkg::fatal_e                         fatal_src_i,
    input  logic                                    record_written_i,
    input  logic               [mvr_pkg::IRQ_W-1:0] irq_set_i,
    // Error log head
    input  logic               [               4:0] elog_count_i,
    input  logic               [              31:0] elog_info_i,
    input  logic               [              31:0] elog_index_i,
    output logic                                    elog_pop_o,
    input  logic               [              31:0] elog_lost_i,
    // Strips stopped early
    input  logic                                    strip_stopped_i,
    // Interrupt
    output logic                                    irq_o
);

  import mvr_pkg::*;

  localparam logic [31:0] WDOG_RESET = 32'h0100_0000;
  localparam logic [31:0] TIMEOUT_RESET = 32'h0010_0000;
  localparam logic [15:0] SCRUB_RESET = 16'd1024;
  localparam logic [15:0] VERSION = 16'h0100;

  // Registered state
  logic             enable_q;
  logic             soft_abort_q;
  logic [     31:8] ring_base_lo_q;
  logic [      7:0] ring_base_hi_q;
  logic [     15:0] ring_size_q;
  logic [     15:0] ring_head_q;
  logic             elog_pop_q;
  logic [     31:5] rec_base_lo_q;
  logic [      7:0] rec_base_hi_q;
  logic [     31:4] win_base_lo_q;
  logic [      7:0] win_base_hi_q;
  logic [     31:4] win_limit_lo_q;
  logic [      7:0] win_limit_hi_q;
  logic [      1:0] policy_q;
  logic [     31:0] wdog_q;
  logic [     31:0] timeout_q;
  logic [     15:0] scrub_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  logic [     31:0] jobs_done_q;
  logic [     31:0] elog_lost_q;
  logic [     31:0] stop_count_q;
  logic [     31:0] rdata_out;
  logic             slverr_out;

  // The log's info word uses bits 21:0 only
  logic             unused_elog_info;
  assign unused_elog_info = ^elog_info_i[31:22];

  // Decode the access phase
  logic                  access;
  logic                  wr;
  logic                  rd;
  logic [APB_ADDR_W-1:0] addr;

  assign access = apb_req_i.psel && apb_req_i.penable && rst_ni;
  assign wr     = access && apb_req_i.pwrite;

  // Protection attributes are accepted and not checked
  logic unused_pprot;
  assign unused_pprot = ^apb_req_i.pprot;
  assign rd           = access && !apb_req_i.pwrite;
  assign addr         = {apb_req_i.paddr[APB_ADDR_W-1:2], 2'b00};

  logic misaligned;
  assign misaligned = apb_req_i.paddr[1:0] != 2'b00;

  // Ring and window registers are locked while the engine runs
  logic unlocked;
  assign unlocked = !enable_q && idle_i;

  // Read mux and address check
  logic [31:0] rdata;
  logic        mapped;
  logic        writable;

  always_comb begin
    rdata    = '0;
    mapped   = 1'b1;
    writable = 1'b1;
    unique case (addr)
      REG_ID: begin
        rdata    = MVR_ID_VALUE;
        writable = 1'b0;
      end
      REG_BUILD: begin
        rdata    = {8'(CFG.vox_outstanding), 8'(CFG.rec_depth), 8'(CFG.strip_w), 8'(CFG.npipe)};
        writable = 1'b0;
      end
      REG_BUILD_DIM: begin
        rdata    = {VERSION, 16'(CFG.max_dim)};
        writable = 1'b0;
      end
      REG_CTRL:         rdata = {30'd0, 1'b0, enable_q};
      REG_STATUS: begin
        rdata    = {20'd0, recq_count_i, 2'd0, fatal_i, stage_busy_i, idle_i};
        writable = 1'b0;
      end
      REG_RING_BASE_LO: rdata = {ring_base_lo_q, 8'd0};
      REG_RING_BASE_HI: rdata = {24'd0, ring_base_hi_q};
      REG_RING_SIZE:    rdata = {16'd0, ring_size_q};
      REG_RING_HEAD:    rdata = {16'd0, ring_head_q};
      REG_RING_TAIL: begin
        rdata    = {16'd0, ring_tail_i};
        writable = 1'b0;
      end
      REG_REC_BASE_LO:  rdata = {rec_base_lo_q, 5'd0};
      REG_REC_BASE_HI:  rdata = {24'd0, rec_base_hi_q};
      REG_WIN_BASE_LO:  rdata = {win_base_lo_q, 4'd0};
      REG_WIN_BASE_HI:  rdata = {24'd0, win_base_hi_q};
      REG_WIN_LIMIT_LO: rdata = {win_limit_lo_q, 4'd0};
      REG_WIN_LIMIT_HI: rdata = {24'd0, win_limit_hi_q};
      REG_ABORT_POLICY: rdata = {30'd0, policy_q};
      REG_WDOG_LIMIT:   rdata = wdog_q;
      REG_RSP_TIMEOUT:  rdata = timeout_q;
      REG_SCRUB_IVAL:   rdata = {16'd0, scrub_q};
      REG_IRQ_STATUS:   rdata = 32'(irq_status_q);
      REG_IRQ_ENABLE:   rdata = 32'(irq_enable_q);
      REG_FATAL: begin
        rdata    = {28'd0, fatal_src_i};
        writable = 1'b0;
      end
      REG_JOBS_DONE: begin
        rdata    = jobs_done_q;
        writable = 1'b0;
      end
      REG_ELOG_COUNT: begin
        rdata    = {27'd0, elog_count_i};
        writable = 1'b0;
      end
      REG_ELOG_INFO: begin
        rdata    = {10'd0, elog_info_i[21:0]};
        writable = 1'b0;
      end
      REG_ELOG_INDEX: begin
        rdata    = elog_index_i;
        writable = 1'b0;
      end
      REG_ELOG_POP:     rdata = '0;  // write only
      REG_ELOG_LOST:    rdata = elog_lost_q;
      REG_STOP_COUNT: begin
        rdata    = stop_count_q;
        writable = 1'b0;
      end
      default: begin
        mapped   = 1'b0;
        writable = 1'b0;
      end
    endcase
  end

  // Accept only aligned full-word writes with legal values
  logic [31:0] wval;
  logic        write_ok;
  logic        locked_reg;
  logic        bad_value;

  assign wval = apb_req_i.pwdata;

  always_comb begin
    locked_reg = 1'b0;
    bad_value  = 1'b0;
    unique case (addr)
      REG_RING_BASE_LO, REG_RING_BASE_HI, REG_REC_BASE_LO, REG_REC_BASE_HI, REG_WIN_BASE_LO,
      REG_WIN_BASE_HI, REG_WIN_LIMIT_LO, REG_WIN_LIMIT_HI: begin
        locked_reg = !unlocked;
      end
      REG_RING_SIZE: begin
        locked_reg = !unlocked;
        bad_value  = wval[15:0] == '0 || wval[31:16] != '0;
      end
      REG_RING_HEAD: begin
        bad_value = wval[31:16] != '0 || wval[15:0] >= ring_size_q;
      end
      default: ;
    endcase
  end

  assign write_ok = wr && mapped && writable && !misaligned && apb_req_i.pstrb == 4'b1111 &&
                    !locked_reg && !bad_value;

  // Write side
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q       <= 1'b0;
      soft_abort_q   <= 1'b0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_size_q    <= 16'd1;
      ring_head_q    <= '0;
      rec_base_lo_q  <= '0;
      rec_base_hi_q  <= '0;
      win_base_lo_q  <= '0;
      win_base_hi_q  <= '0;
      win_limit_lo_q <= '0;
      win_limit_hi_q <= '0;
      policy_q       <= '0;
      wdog_q         <= WDOG_RESET;
      timeout_q      <= TIMEOUT_RESET;
      scrub_q        <= SCRUB_RESET;
      irq_enable_q   <= '0;
    end else begin
      soft_abort_q <= 1'b0;
      if (write_ok) begin
        unique case (addr)
          REG_CTRL: begin
            enable_q     <= wval[0];
            soft_abort_q <= wval[1];
          end
          REG_RING_BASE_LO: ring_base_lo_q <= wval[31:8];
          REG_RING_BASE_HI: ring_base_hi_q <= wval[7:0];
          REG_RING_SIZE: begin
            ring_size_q <= wval[15:0];
            ring_head_q <= '0;
          end
          REG_RING_HEAD:    ring_head_q <= wval[15:0];
          REG_REC_BASE_LO:  rec_base_lo_q <= wval[31:5];
          REG_REC_BASE_HI:  rec_base_hi_q <= wval[7:0];
          REG_WIN_BASE_LO:  win_base_lo_q <= wval[31:4];
          REG_WIN_BASE_HI:  win_base_hi_q <= wval[7:0];
          REG_WIN_LIMIT_LO: win_limit_lo_q <= wval[31:4];
          REG_WIN_LIMIT_HI: win_limit_hi_q <= wval[7:0];
          REG_ABORT_POLICY: policy_q <= wval[1:0];
          REG_WDOG_LIMIT:   wdog_q <= wval;
          REG_RSP_TIMEOUT:  timeout_q <= wval;
          REG_SCRUB_IVAL:   scrub_q <= wval[15:0];
          REG_IRQ_ENABLE:   irq_enable_q <= wval[IRQ_W-1:0];
          default: ;
        endcase
      end
    end
  end

  // Interrupt status: set by events, cleared by writing ones
  logic [IRQ_W-1:0] irq_clear;

  assign irq_clear = (write_ok && addr == REG_IRQ_STATUS) ? wval[IRQ_W-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      // Set wins over a clear in the same cycle, so no event is lost
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set_i;
    end
  end

  // Level interrupt, registered
  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  // Records written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_done_q <= '0;
    end else if (record_written_i) begin
      jobs_done_q <= jobs_done_q + 32'd1;
    end
  end

  // Events the error log did not take, saturating
  // A clearing write drops the old count only, so events of the same cycle are kept.
  logic        lost_clear;
  logic [32:0] lost_sum;

  assign lost_clear = write_ok && addr == REG_ELOG_LOST;
  assign lost_sum   = (lost_clear ? 33'd0 : {1'b0, elog_lost_q}) + {1'b0, elog_lost_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elog_lost_q <= '0;
    end else begin
      elog_lost_q <= lost_sum[32] ? '1 : lost_sum[31:0];
    end
  end

  // Count strips stopped early
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stop_count_q <= '0;
    else if (strip_stopped_i) stop_count_q <= stop_count_q + 32'd1;
  end

  // Pop the error log a cycle after the write
  // The next access phase comes two cycles after this one at the earliest, so a read of
  // the log still sees the next entry. The pop is dropped when the log is empty at the
  // write, so that an entry arriving in that cycle is kept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) elog_pop_q <= 1'b0;
    else elog_pop_q <= write_ok && addr == REG_ELOG_POP && elog_count_i != '0;
  end

  // Read data is returned in the access phase
  always_comb begin
    rdata_out  = rd && mapped && !misaligned ? rdata : '0;
    slverr_out = access && (!mapped || misaligned || (wr && !write_ok));
  end

  // Ready follows the synchronously released reset, so an access phase in the first
  // cycle after reset completes without a wait state
  assign apb_rsp_o.pready  = rst_ni;
  assign apb_rsp_o.prdata  = rdata_out;
  assign apb_rsp_o.pslverr = slverr_out;

  assign elog_pop_o        = elog_pop_q;
  assign ring_reset_o      = write_ok && addr == REG_RING_SIZE;

  // Outputs
  assign enable_o          = enable_q;
  assign soft_abort_o      = soft_abort_q;
  assign ring_base_o       = {ring_base_hi_q, ring_base_lo_q, 8'd0};
  assign ring_size_o       = ring_size_q;
  assign ring_head_o       = ring_head_q;
  assign rec_base_o        = {rec_base_hi_q, rec_base_lo_q, 5'd0};
  assign win_base_o        = {win_base_hi_q, win_base_lo_q, 4'd0};
  assign win_limit_o       = {win_limit_hi_q, win_limit_lo_q, 4'd0};
  assign abort_policy_o    = policy_q;
  assign wdog_limit_o      = wdog_q;
  assign rsp_timeout_o     = timeout_q;
  assign scrub_ival_o      = scrub_q;
  assign irq_o             = irq_q;

`ifndef SYNTHESIS
  // Access phase follows a setup phase with stable controls
  a_apb_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable &&
      $stable(
      apb_req_i.paddr
  ) && $stable(
      apb_req_i.pwrite
  ));

  // Interrupt follows the enabled status bits a cycle later
  a_irq_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |(irq_status_q & irq_enable_q) |=> irq_o);
`endif

endmodule
