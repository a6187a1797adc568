// Test-plan cover points of mvr_top

package mvr_cover_pkg;

  // Read channel of one AXI port in one cycle
  typedef struct packed {
    logic       stall;
    logic       ready_stall;
    logic       beat;
    logic       early_last;
    logic       late_beat;
    logic       stray_beat;
    logic [5:0] outstanding;
  } read_port_t;

endpackage

// Read bursts of one port: IDs in flight, requested and returned beats
module mvr_cover_read_port
  import mvr_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  axi_req_t                  req_i,
    input  axi_rsp_t                  rsp_i,
    output mvr_cover_pkg::read_port_t port_o
);

  localparam int unsigned IDS = 1 << AXI_ID_W;

  logic address;
  logic beat;
  axi_id_t beat_id;
  logic [IDS-1:0][5:0] open_q;
  logic [IDS-1:0][AXI_LEN_W:0] length_q;
  logic [IDS-1:0][AXI_LEN_W:0] count_q;
  logic [5:0] outstanding_q;
  logic in_flight;
  logic presented;

  assign address = req_i.ar_valid && rsp_i.ar_ready;
  assign beat = rsp_i.r_valid && req_i.r_ready;
  assign beat_id = rsp_i.r.id;
  assign in_flight = open_q[beat_id] != 0;
  assign presented = req_i.ar_valid && req_i.ar.id == beat_id;

  assign port_o.stall = req_i.ar_valid && !rsp_i.ar_ready;
  assign port_o.ready_stall = rsp_i.r_valid && !req_i.r_ready;
  assign port_o.beat = beat;
  assign port_o.early_last = beat && in_flight && rsp_i.r.last &&
      count_q[beat_id] < length_q[beat_id];
  assign port_o.late_beat = beat && in_flight && count_q[beat_id] > length_q[beat_id];
  assign port_o.stray_beat = beat && !in_flight && !presented;
  assign port_o.outstanding = outstanding_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      length_q <= '0;
      count_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (address) begin
        open_q[req_i.ar.id] <= open_q[req_i.ar.id] + 1;
        if (open_q[req_i.ar.id] == 0) begin
          length_q[req_i.ar.id] <= {1'b0, req_i.ar.len};
          count_q[req_i.ar.id]  <= '0;
        end
      end
      if (beat && in_flight) begin
        count_q[beat_id] <= count_q[beat_id] + 1;
        if (rsp_i.r.last) begin
          open_q[beat_id]  <= open_q[beat_id] - 1 + (address && req_i.ar.id == beat_id);
          count_q[beat_id] <= '0;
        end
      end
      outstanding_q <= outstanding_q + address - (beat && in_flight && rsp_i.r.last);
    end
  end

endmodule

module mvr_cover_points
  import mvr_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input logic     clk_i,
    input logic     rst_ni,
    input apb_req_t apb_req_i,
    input apb_rsp_t apb_rsp_o,
    input axi_req_t vox0_req_o,
    input axi_rsp_t vox0_rsp_i,
    input axi_req_t vox1_req_o,
    input axi_rsp_t vox1_rsp_i,
    input axi_req_t shr_req_o,
    input axi_rsp_t shr_rsp_i,
    input logic     irq_o,
    input logic     load_valid,
    input logic     load_draining,
    input logic     render_valid,
    input logic     render_aborting,
    input logic     render_watchdog,
    input logic     render_super,
    input logic     warp_valid,
    input logic     render_blocked
);

  localparam int unsigned LATE_RESPONSE = 120;

  int unsigned hits[string];

  // APB transfers and the register state they set
  logic apb_access;
  logic apb_write;
  logic apb_read;
  logic [APB_ADDR_W-1:0] apb_addr;
  logic [31:0] apb_wdata;
  logic [31:0] apb_rdata;
  logic apb_error;
  logic enable_q;
  logic [1:0] policy_q;
  logic rst_q;
  logic traffic_q;
  logic rendering_q;

  assign apb_access = apb_req_i.psel && apb_req_i.penable && apb_rsp_o.pready;
  assign apb_write  = apb_access && apb_req_i.pwrite;
  assign apb_read   = apb_access && !apb_req_i.pwrite;
  assign apb_addr   = apb_req_i.paddr;
  assign apb_wdata  = apb_req_i.pwdata;
  assign apb_rdata  = apb_rsp_o.prdata;
  assign apb_error  = apb_rsp_o.pslverr;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      policy_q <= '0;
    end else if (apb_write && !apb_error) begin
      if (apb_addr == REG_CTRL) enable_q <= apb_wdata[0];
      if (apb_addr == REG_ABORT_POLICY) policy_q <= apb_wdata[1:0];
    end
  end

  function automatic logic mapped(logic [APB_ADDR_W-1:0] addr);
    return addr inside {REG_ID, REG_BUILD, REG_BUILD_DIM, REG_CTRL, REG_STATUS, REG_RING_BASE_LO,
                        REG_RING_BASE_HI, REG_RING_SIZE, REG_RING_HEAD, REG_RING_TAIL,
                        REG_REC_BASE_LO, REG_REC_BASE_HI, REG_WIN_BASE_LO, REG_WIN_BASE_HI,
                        REG_WIN_LIMIT_LO, REG_WIN_LIMIT_HI, REG_ABORT_POLICY, REG_WDOG_LIMIT,
                        REG_RSP_TIMEOUT, REG_SCRUB_IVAL, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_FATAL,
                        REG_JOBS_DONE, REG_ELOG_COUNT, REG_ELOG_INFO, REG_ELOG_INDEX,
                        REG_ELOG_POP, REG_ELOG_LOST};
  endfunction

  function automatic logic lockable(logic [APB_ADDR_W-1:0] addr);
    return addr inside {REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE, REG_REC_BASE_LO,
                        REG_REC_BASE_HI, REG_WIN_BASE_LO, REG_WIN_BASE_HI, REG_WIN_LIMIT_LO,
                        REG_WIN_LIMIT_HI};
  endfunction

  function automatic logic read_only(logic [APB_ADDR_W-1:0] addr);
    return addr inside {REG_ID, REG_BUILD, REG_BUILD_DIM, REG_STATUS, REG_RING_TAIL, REG_FATAL,
                        REG_JOBS_DONE, REG_ELOG_COUNT, REG_ELOG_INFO, REG_ELOG_INDEX};
  endfunction

  function automatic logic error_resp(logic [1:0] resp);
    return resp == AXI_RESP_SLVERR || resp == AXI_RESP_DECERR;
  endfunction

  mvr_cover_pkg::read_port_t vox0;
  mvr_cover_pkg::read_port_t vox1;
  mvr_cover_pkg::read_port_t shr;

  mvr_cover_read_port u_vox0_reads (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (vox0_req_o),
      .rsp_i (vox0_rsp_i),
      .port_o(vox0)
  );

  mvr_cover_read_port u_vox1_reads (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (vox1_req_o),
      .rsp_i (vox1_rsp_i),
      .port_o(vox1)
  );

  mvr_cover_read_port u_shr_reads (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (shr_req_o),
      .rsp_i (shr_rsp_i),
      .port_o(shr)
  );

  // Shared-port handshakes
  logic shr_ar;
  logic shr_aw;
  logic shr_w;
  logic shr_r;
  logic shr_b;

  assign shr_ar = shr_req_o.ar_valid && shr_rsp_i.ar_ready;
  assign shr_aw = shr_req_o.aw_valid && shr_rsp_i.aw_ready;
  assign shr_w  = shr_req_o.w_valid && shr_rsp_i.w_ready;
  assign shr_r  = shr_rsp_i.r_valid && shr_req_o.r_ready;
  assign shr_b  = shr_rsp_i.b_valid && shr_req_o.b_ready;

  // Write bursts: address order, data order, responses and their wait
  int unsigned writes_open;
  int unsigned jobs_open;
  int unsigned descriptors_open;
  logic w_first_q;
  axi_id_t aw_ids[$];
  axi_data_t w_firsts[$];
  longint unsigned bp_issued[$];
  longint unsigned cycle;
  longint unsigned bp_wait;

  always_comb begin
    bp_wait = 0;
    if (shr_b && shr_rsp_i.b.id == 4'd2 && bp_issued.size() != 0) bp_wait = cycle - bp_issued[0];
  end

  // Records decoded from the first beat of every ID 7 write
  logic record_valid;
  record_t record;
  logic [31:0] record_control;
  logic record_known;

  // Descriptor word 0 and the largest dimension, by job ID, from the first beat of each read
  logic [31:0] desc_control[job_id_t];
  logic desc_large[job_id_t];
  logic desc_first_q;
  axi_id_t pair_id;
  axi_data_t pair_data;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
      writes_open <= 0;
      jobs_open <= 0;
      descriptors_open <= 0;
      w_first_q <= 1'b1;
      desc_first_q <= 1'b1;
      record_valid <= 1'b0;
      record <= '0;
      record_control <= '0;
      record_known <= 1'b0;
      aw_ids.delete();
      w_firsts.delete();
      bp_issued.delete();
    end else begin
      cycle <= cycle + 1;
      if (shr_aw) begin
        aw_ids.push_back(shr_req_o.aw.id);
        if (shr_req_o.aw.id == 4'd2) bp_issued.push_back(cycle);
      end
      if (shr_w) begin
        if (w_first_q) w_firsts.push_back(shr_req_o.w.data);
        w_first_q <= shr_req_o.w.last;
      end
      if (shr_b && shr_rsp_i.b.id == 4'd2 && bp_issued.size() != 0) void'(bp_issued.pop_front());
      writes_open <= writes_open + shr_aw - shr_b;
      descriptors_open <= descriptors_open + (shr_ar && shr_req_o.ar.id == 4'd0) -
          (shr_r && shr_rsp_i.r.id == 4'd0 && shr_rsp_i.r.last);
      jobs_open <= jobs_open + (shr_ar && shr_req_o.ar.id == 4'd0) -
          (shr_b && shr_rsp_i.b.id == 4'd7);

      // Pair write addresses with their data in order
      record_valid <= 1'b0;
      if (aw_ids.size() != 0 && w_firsts.size() != 0) begin
        pair_id   = aw_ids.pop_front();
        pair_data = w_firsts.pop_front();
        if (pair_id == 4'd7) begin
          record_valid <= 1'b1;
          record <= record_t'({128'd0, pair_data});
          record_known <= desc_control.exists(pair_data[15:0]);
          record_control <= desc_control.exists(
              pair_data[15:0]
          ) ? desc_control[pair_data[15:0]] : '0;
        end
      end

      // Keep each descriptor's first beat
      if (shr_r && shr_rsp_i.r.id == 4'd0) begin
        if (desc_first_q && !error_resp(shr_rsp_i.r.resp)) begin
          desc_control[shr_rsp_i.r.data[15:0]] = shr_rsp_i.r.data[31:0];
          desc_large[shr_rsp_i.r.data[15:0]] = shr_rsp_i.r.data[64+:12] > CFG.max_dim ||
              shr_rsp_i.r.data[80+:12] > CFG.max_dim || shr_rsp_i.r.data[96+:12] > CFG.max_dim;
        end
        desc_first_q <= shr_rsp_i.r.last;
      end
    end
  end

  // Phases of a supervolume job in the render stage: the clear runs until the first partial read
  logic render_q;
  logic render_partial_q;
  logic late_response_q;
  logic clear_phase;
  logic partial_phase;
  logic [3:0] partial_open;
  logic abort_write;
  logic [3:0] abort_write_age;
  logic render_abort_start;
  logic load_drain_start;
  logic render_aborting_q;
  logic load_draining_q;

  assign clear_phase = render_valid && render_super && !render_partial_q;
  assign partial_phase = render_valid && partial_open != 0;
  assign abort_write = apb_write && apb_addr == REG_CTRL && apb_wdata[1];
  assign render_abort_start = render_aborting && !render_aborting_q;
  assign load_drain_start = load_draining && !load_draining_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      render_q <= 1'b0;
      render_partial_q <= 1'b0;
      late_response_q <= 1'b0;
      partial_open <= '0;
      abort_write_age <= '1;
      render_aborting_q <= 1'b0;
      load_draining_q <= 1'b0;
    end else begin
      render_q <= render_valid;
      render_aborting_q <= render_aborting;
      load_draining_q <= load_draining;
      if (render_valid && !render_q) begin
        render_partial_q <= 1'b0;
        late_response_q  <= 1'b0;
      end else begin
        if (shr_ar && shr_req_o.ar.id == 4'd3) begin
          render_partial_q <= 1'b1;
          late_response_q  <= 1'b0;
        end
        if (bp_wait >= LATE_RESPONSE) late_response_q <= 1'b1;
      end
      partial_open <= partial_open + (shr_ar && shr_req_o.ar.id == 4'd3) -
          (shr_r && shr_rsp_i.r.id == 4'd3 && shr_rsp_i.r.last);
      if (abort_write) abort_write_age <= '0;
      else if (abort_write_age != '1) abort_write_age <= abort_write_age + 1;
    end
  end

  always @(posedge clk_i) rst_q <= rst_ni;

  // Sample the state at the reset edge, before the reset clears the counters. A reset that
  // starts on a clock edge would hide it from a register of the previous cycle.
  always @(negedge rst_ni) begin
    traffic_q <= vox0.outstanding != 0 || vox1.outstanding != 0 || shr.outstanding != 0 ||
        writes_open != 0;
    rendering_q <= render_valid;
  end

  // APB transfers
  apb_write_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && !apb_error)
    hits["apb_write_ok"]++;
  apb_read_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_read && !apb_error)
    hits["apb_read_ok"]++;
  apb_access_after_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.psel && !rst_q)
    hits["apb_access_after_reset"]++;
  apb_unmapped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_access && !mapped(
      {apb_addr[APB_ADDR_W-1:2], 2'b00}
  ) && apb_error)
    hits["apb_unmapped"]++;
  apb_unaligned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_access && apb_addr[1:0] != 0 && apb_error)
    hits["apb_unaligned"]++;
  apb_partial_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_req_i.pstrb != 4'hF && apb_error)
    hits["apb_partial_strobe"]++;
  apb_read_only_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && read_only(
      apb_addr
  ) && apb_error)
    hits["apb_read_only_write"]++;
  apb_locked_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && lockable(
      apb_addr
  ) && enable_q && apb_error)
    hits["apb_locked_write"]++;
  apb_ring_size_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_RING_SIZE && apb_wdata[15:0] == 0 && apb_error)
    hits["apb_ring_size_zero"]++;
  apb_ring_head_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_RING_HEAD && apb_error)
    hits["apb_ring_head_range"]++;
  apb_elog_pop_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_POP && !apb_error)
    hits["apb_elog_pop_read"]++;

  // Register writes
  ctrl_enable_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_CTRL && apb_wdata[0])
    hits["ctrl_enable_set"]++;
  ctrl_enable_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_CTRL && !apb_wdata[0] && enable_q)
    hits["ctrl_enable_clear"]++;
  ctrl_abort_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_write) hits["ctrl_abort_write"]++;
  doorbell_enabled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_RING_HEAD && enable_q && !apb_error)
    hits["doorbell_enabled"]++;
  doorbell_during_descriptor :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_RING_HEAD && !apb_error && descriptors_open != 0)
    hits["doorbell_during_descriptor"]++;
  policy_abort_ecc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_ABORT_POLICY && apb_wdata[0])
    hits["policy_abort_ecc"]++;
  policy_abort_axi :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_ABORT_POLICY && apb_wdata[1])
    hits["policy_abort_axi"]++;
  wdog_limit_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_WDOG_LIMIT && !apb_error)
    hits["wdog_limit_write"]++;
  rsp_timeout_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_RSP_TIMEOUT && !apb_error)
    hits["rsp_timeout_write"]++;
  scrub_off :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_SCRUB_IVAL && apb_wdata[15:0] == 0)
    hits["scrub_off"]++;
  irq_enable_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_IRQ_ENABLE && apb_wdata[8:0] != 0)
    hits["irq_enable_write"]++;
  irq_status_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_IRQ_STATUS && apb_wdata[8:0] != 0)
    hits["irq_status_clear"]++;
  elog_pop_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && apb_addr == REG_ELOG_POP)
    hits["elog_pop_write"]++;
  elog_lost_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && apb_addr == REG_ELOG_LOST)
    hits["elog_lost_clear"]++;

  // Register reads
  status_busy_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_STATUS && !apb_rdata[0])
    hits["status_busy_read"]++;
  status_recq_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_STATUS && apb_rdata[11:8] == 4'd4)
    hits["status_recq_full"]++;
  status_fatal_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_STATUS && apb_rdata[5])
    hits["status_fatal_read"]++;
  fatal_tmo_vox0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_TMO_VOX0)
    hits["fatal_tmo_vox0"]++;
  fatal_tmo_vox1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_TMO_VOX1)
    hits["fatal_tmo_vox1"]++;
  fatal_tmo_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_TMO_SHARED)
    hits["fatal_tmo_shared"]++;
  fatal_wdog_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_WDOG_CHECK)
    hits["fatal_wdog_check"]++;
  fatal_wdog_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_WDOG_LOAD)
    hits["fatal_wdog_load"]++;
  fatal_wdog_warp :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_WDOG_WARP)
    hits["fatal_wdog_warp"]++;
  fatal_wdog_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_WDOG_DRAIN)
    hits["fatal_wdog_drain"]++;
  jobs_done_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_JOBS_DONE && apb_rdata != 0)
    hits["jobs_done_read"]++;
  ring_tail_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_RING_TAIL && apb_rdata != 0)
    hits["ring_tail_read"]++;
  elog_full_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_COUNT && apb_rdata[4:0] == 5'd16)
    hits["elog_full_read"]++;
  elog_lost_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_LOST && apb_rdata != 0)
    hits["elog_lost_read"]++;
  elog_index_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INDEX && apb_rdata != 0)
    hits["elog_index_read"]++;

  // Interrupt status bits seen set, and the line
  irq_job_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_JOB_DONE])
    hits["irq_job_done"]++;
  irq_job_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_JOB_ERROR])
    hits["irq_job_error"]++;
  irq_job_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_JOB_ABORT])
    hits["irq_job_abort"]++;
  irq_job_reject :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_JOB_REJECT])
    hits["irq_job_reject"]++;
  irq_ecc_corr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_ECC_CORR])
    hits["irq_ecc_corr"]++;
  irq_ecc_uncorr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_ECC_UNCORR])
    hits["irq_ecc_uncorr"]++;
  irq_axi_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_AXI_ERROR])
    hits["irq_axi_error"]++;
  irq_fatal :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_FATAL])
    hits["irq_fatal"]++;
  irq_elog_ovf :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_ELOG_OVF])
    hits["irq_elog_ovf"]++;
  irq_line_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_o) hits["irq_line_high"]++;

  // Error log entries by array and kind
  ecc_corr_color_lut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_COLOR_LUT && apb_rdata[21:20] == 1)
    hits["ecc_corr_color_lut"]++;
  ecc_corr_gm_lut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_GM_LUT && apb_rdata[21:20] == 1)
    hits["ecc_corr_gm_lut"]++;
  ecc_corr_refl_lut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_REFL_LUT && apb_rdata[21:20] == 1)
    hits["ecc_corr_refl_lut"]++;
  ecc_corr_accum :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_ACCUM && apb_rdata[21:20] == 1)
    hits["ecc_corr_accum"]++;
  ecc_corr_slice :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_SLICE && apb_rdata[21:20] == 1)
    hits["ecc_corr_slice"]++;
  ecc_corr_plane :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_PLANE && apb_rdata[21:20] == 1)
    hits["ecc_corr_plane"]++;
  ecc_corr_beam :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_BEAM && apb_rdata[21:20] == 1)
    hits["ecc_corr_beam"]++;
  ecc_corr_staging :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_STAGING && apb_rdata[21:20] == 1)
    hits["ecc_corr_staging"]++;
  ecc_corr_rob :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_ROB && apb_rdata[21:20] == 1)
    hits["ecc_corr_rob"]++;
  ecc_corr_tile :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_TILE && apb_rdata[21:20] == 1)
    hits["ecc_corr_tile"]++;
  ecc_corr_recq :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_RECQ && apb_rdata[21:20] == 1)
    hits["ecc_corr_recq"]++;
  ecc_corr_lut_dma :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_LUT_DMA && apb_rdata[21:20] == 1)
    hits["ecc_corr_lut_dma"]++;
  ecc_uncorr_color_lut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_COLOR_LUT && apb_rdata[21:20] == 2)
    hits["ecc_uncorr_color_lut"]++;
  ecc_uncorr_gm_lut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_GM_LUT && apb_rdata[21:20] == 2)
    hits["ecc_uncorr_gm_lut"]++;
  ecc_uncorr_refl_lut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_REFL_LUT && apb_rdata[21:20] == 2)
    hits["ecc_uncorr_refl_lut"]++;
  ecc_uncorr_accum :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_ACCUM && apb_rdata[21:20] == 2)
    hits["ecc_uncorr_accum"]++;
  ecc_uncorr_slice :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_SLICE && apb_rdata[21:20] == 2)
    hits["ecc_uncorr_slice"]++;
  ecc_uncorr_plane :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_PLANE && apb_rdata[21:20] == 2)
    hits["ecc_uncorr_plane"]++;
  ecc_uncorr_beam :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_BEAM && apb_rdata[21:20] == 2)
    hits["ecc_uncorr_beam"]++;
  ecc_uncorr_staging :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_STAGING && apb_rdata[21:20] == 2)
    hits["ecc_uncorr_staging"]++;
  ecc_uncorr_rob :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_ROB && apb_rdata[21:20] == 2)
    hits["ecc_uncorr_rob"]++;
  ecc_uncorr_tile :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_TILE && apb_rdata[21:20] == 2)
    hits["ecc_uncorr_tile"]++;
  ecc_uncorr_recq :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_RECQ && apb_rdata[21:20] == 2)
    hits["ecc_uncorr_recq"]++;
  ecc_uncorr_lut_dma :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_LUT_DMA && apb_rdata[21:20] == 2)
    hits["ecc_uncorr_lut_dma"]++;
  elog_axi_vox0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_AXI_VOX0 && apb_rdata[21:20] == 3)
    hits["elog_axi_vox0"]++;
  elog_axi_vox1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_AXI_VOX1 && apb_rdata[21:20] == 3)
    hits["elog_axi_vox1"]++;
  elog_axi_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_AXI_SHARED && apb_rdata[21:20] == 3)
    hits["elog_axi_shared"]++;

  // Read channels of the voxel ports
  vox0_ar_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox0.stall) hits["vox0_ar_stall"]++;
  vox1_ar_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox1.stall) hits["vox1_ar_stall"]++;
  vox0_r_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox0.ready_stall) hits["vox0_r_stall"]++;
  vox1_r_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox1.ready_stall) hits["vox1_r_stall"]++;
  vox0_outstanding_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      vox0.outstanding == 6'(CFG.vox_outstanding))
    hits["vox0_outstanding_full"]++;
  vox1_outstanding_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      vox1.outstanding == 6'(CFG.vox_outstanding))
    hits["vox1_outstanding_full"]++;
  vox0_r_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox0.beat && error_resp(
      vox0_rsp_i.r.resp
  ))
    hits["vox0_r_error"]++;
  vox1_r_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox1.beat && error_resp(
      vox1_rsp_i.r.resp
  ))
    hits["vox1_r_error"]++;
  vox_r_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (vox0.beat && vox0_rsp_i.r.resp == AXI_RESP_DECERR) || (vox1.beat && vox1_rsp_i.r.resp == AXI_RESP_DECERR))
    hits["vox_r_decerr"]++;
  vox_rlast_early :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox0.early_last || vox1.early_last)
    hits["vox_rlast_early"]++;
  vox_rlast_late :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox0.late_beat || vox1.late_beat)
    hits["vox_rlast_late"]++;
  vox_stray_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox0.stray_beat || vox1.stray_beat)
    hits["vox_stray_beat"]++;

  // Shared port channels
  shr_ar_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr.stall) hits["shr_ar_stall"]++;
  shr_r_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr.ready_stall) hits["shr_r_stall"]++;
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_req_o.aw_valid && !shr_rsp_i.aw_ready)
    hits["shr_aw_stall"]++;
  shr_w_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_req_o.w_valid && !shr_rsp_i.w_ready)
    hits["shr_w_stall"]++;
  shr_b_late :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bp_wait >= LATE_RESPONSE)
    hits["shr_b_late"]++;
  shr_w_partial_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_w && shr_req_o.w.strb != '1)
    hits["shr_w_partial_strobe"]++;
  shr_outstanding_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      32'(shr.outstanding) + writes_open == CFG.shr_outstanding)
    hits["shr_outstanding_full"]++;

  // Shared port clients, and an error response on each
  shr_descriptor_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_ar && shr_req_o.ar.id == 4'd0)
    hits["shr_descriptor_read"]++;
  shr_lut_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_ar && shr_req_o.ar.id == 4'd1)
    hits["shr_lut_read"]++;
  shr_partial_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_ar && shr_req_o.ar.id == 4'd3)
    hits["shr_partial_read"]++;
  shr_tile_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_ar && shr_req_o.ar.id == 4'd4)
    hits["shr_tile_read"]++;
  shr_crc_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_ar && shr_req_o.ar.id == 4'd5)
    hits["shr_crc_read"]++;
  shr_bp_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_aw && shr_req_o.aw.id == 4'd2)
    hits["shr_bp_write"]++;
  shr_image_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_aw && shr_req_o.aw.id == 4'd6)
    hits["shr_image_write"]++;
  shr_record_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_aw && shr_req_o.aw.id == 4'd7)
    hits["shr_record_write"]++;
  error_descriptor :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_r && shr_rsp_i.r.id == 4'd0 && error_resp(
      shr_rsp_i.r.resp
  ))
    hits["error_descriptor"]++;
  error_lut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_r && shr_rsp_i.r.id == 4'd1 && error_resp(
      shr_rsp_i.r.resp
  ))
    hits["error_lut"]++;
  error_partial :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_r && shr_rsp_i.r.id == 4'd3 && error_resp(
      shr_rsp_i.r.resp
  ))
    hits["error_partial"]++;
  error_tile :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_r && shr_rsp_i.r.id == 4'd4 && error_resp(
      shr_rsp_i.r.resp
  ))
    hits["error_tile"]++;
  error_crc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_r && shr_rsp_i.r.id == 4'd5 && error_resp(
      shr_rsp_i.r.resp
  ))
    hits["error_crc"]++;
  error_bp_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_b && shr_rsp_i.b.id == 4'd2 && error_resp(
      shr_rsp_i.b.resp
  ))
    hits["error_bp_write"]++;
  error_image :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_b && shr_rsp_i.b.id == 4'd6 && error_resp(
      shr_rsp_i.b.resp
  ))
    hits["error_image"]++;
  error_record :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_b && shr_rsp_i.b.id == 4'd7 && error_resp(
      shr_rsp_i.b.resp
  ))
    hits["error_record"]++;

  // Record statuses
  record_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_valid && record.status == ST_OK)
    hits["record_ok"]++;
  record_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_valid && record.status == ST_ERROR)
    hits["record_error"]++;
  record_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_ABORTED)
    hits["record_aborted"]++;
  record_watchdog :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_WATCHDOG)
    hits["record_watchdog"]++;
  record_integrity :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_INTEGRITY)
    hits["record_integrity"]++;
  reject_desc_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_DESC_ERR)
    hits["reject_desc_err"]++;
  reject_desc_err_first_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_DESC_ERR && record.job_id == 0)
    hits["reject_desc_err_first_beat"]++;
  reject_reserved :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_RESERVED)
    hits["reject_reserved"]++;
  reject_format :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_FORMAT)
    hits["reject_format"]++;
  reject_ss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_valid && record.status == ST_REJ_SS)
    hits["reject_ss"]++;
  reject_dims :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_DIMS)
    hits["reject_dims"]++;
  reject_align :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_ALIGN)
    hits["reject_align"]++;
  reject_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_RANGE)
    hits["reject_range"]++;
  reject_view :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_VIEW)
    hits["reject_view"]++;
  reject_fit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_FIT)
    hits["reject_fit"]++;
  reject_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_OVERLAP)
    hits["reject_overlap"]++;
  record_lut_loaded :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.flags[REC_FLAG_LUT_LOADED])
    hits["record_lut_loaded"]++;
  record_poisoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.flags[REC_FLAG_POISONED])
    hits["record_poisoned"]++;
  record_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_valid && record.corrected != 0)
    hits["record_corrected"]++;
  record_uncorrected :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_valid && record.uncorrected != 0)
    hits["record_uncorrected"]++;
  record_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jobs_open == CFG.rec_depth)
    hits["record_queue_full"]++;

  // Jobs that end in ST_OK, by descriptor option
  ok_u8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_FORMAT_LSB+:2] == FMT_U8))
    hits["ok_u8"]++;
  ok_u12 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_FORMAT_LSB+:2] == FMT_U12))
    hits["ok_u12"]++;
  ok_u16 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_FORMAT_LSB+:2] == FMT_U16))
    hits["ok_u16"]++;
  ok_composite :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_MODE_LSB+:2] == MODE_COMPOSITE))
    hits["ok_composite"]++;
  ok_mip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_MODE_LSB+:2] == MODE_MIP))
    hits["ok_mip"]++;
  ok_minip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_MODE_LSB+:2] == MODE_MINIP))
    hits["ok_minip"]++;
  ok_ss1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SS_LSB+:2] == 2'd0))
    hits["ok_ss1"]++;
  ok_ss2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SS_LSB+:2] == 2'd1))
    hits["ok_ss2"]++;
  ok_ss4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SS_LSB+:2] == 2'd2))
    hits["ok_ss4"]++;
  ok_reload :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_RELOAD]))
    hits["ok_reload"]++;
  ok_skip_en :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SKIP_EN]))
    hits["ok_skip_en"]++;
  ok_term_skip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_TERM_SKIP]))
    hits["ok_term_skip"]++;
  ok_crop_inside :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_CROP_LSB+:2] == CROP_INSIDE))
    hits["ok_crop_inside"]++;
  ok_crop_outside :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_CROP_LSB+:2] == CROP_OUTSIDE))
    hits["ok_crop_outside"]++;
  ok_cut_between :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_CUT_LSB+:2] == CUT_BETWEEN))
    hits["ok_cut_between"]++;
  ok_cut_outside :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_CUT_LSB+:2] == CUT_OUTSIDE))
    hits["ok_cut_outside"]++;
  ok_super :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SUPER]))
    hits["ok_super"]++;
  ok_super_ss2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SUPER] && record_control[D0_SS_LSB+:2] == 2'd1))
    hits["ok_super_ss2"]++;
  ok_super_ss4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SUPER] && record_control[D0_SS_LSB+:2] == 2'd2))
    hits["ok_super_ss4"]++;
  ok_super_mip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SUPER] && record_control[D0_MODE_LSB+:2] == MODE_MIP))
    hits["ok_super_mip"]++;
  ok_super_minip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SUPER] && record_control[D0_MODE_LSB+:2] == MODE_MINIP))
    hits["ok_super_minip"]++;
  ok_super_skip_en :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SUPER] && record_control[D0_SKIP_EN]))
    hits["ok_super_skip_en"]++;
  ok_super_large :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SUPER] && desc_large[record.job_id]))
    hits["ok_super_large"]++;

  // Supervolume clear and partial loads
  super_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      clear_phase && shr_aw && shr_req_o.aw.id == 4'd2)
    hits["super_clear"]++;
  super_clear_late_response :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clear_phase && bp_wait >= LATE_RESPONSE)
    hits["super_clear_late_response"]++;
  super_partial_after_late_response :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_ar && shr_req_o.ar.id == 4'd3 && late_response_q)
    hits["super_partial_after_late_response"]++;
  super_clear_write_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      clear_phase && shr_b && shr_rsp_i.b.id == 4'd2 && error_resp(
      shr_rsp_i.b.resp
  ))
    hits["super_clear_write_error"]++;

  // Aborts by cause and stage
  abort_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_drain_start) hits["abort_load"]++;
  abort_render_host :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      render_abort_start && abort_write_age < 4'd4)
    hits["abort_render_host"]++;
  abort_render_axi :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      render_abort_start && policy_q[POLICY_ABORT_AXI] && abort_write_age >= 4'd4 && !render_watchdog)
    hits["abort_render_axi"]++;
  abort_render_ecc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      render_abort_start && policy_q == 2'b01 && abort_write_age >= 4'd4 && !render_watchdog)
    hits["abort_render_ecc"]++;
  abort_render_watchdog :
  cover property (@(posedge clk_i) disable iff (!rst_ni) render_abort_start && render_watchdog)
    hits["abort_render_watchdog"]++;
  abort_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) render_abort_start && clear_phase)
    hits["abort_clear"]++;
  abort_partial_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) render_abort_start && partial_phase)
    hits["abort_partial_load"]++;
  abort_during_warp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) render_abort_start && warp_valid)
    hits["abort_during_warp"]++;
  abort_next_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) render_abort_start && load_valid)
    hits["abort_next_waiting"]++;
  abort_idle_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_write && !render_valid)
    hits["abort_idle_write"]++;
  abort_repeat_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_write && render_aborting)
    hits["abort_repeat_write"]++;

  // Stage overlap
  render_during_warp :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      render_valid && !render_aborting && warp_valid)
    hits["render_during_warp"]++;
  render_blocked_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) render_blocked)
    hits["render_blocked_overlap"]++;

  // Resets, which the other points mask, so these have no disable
  reset_in_traffic :
  cover property (@(posedge clk_i) !rst_ni && traffic_q) hits["reset_in_traffic"]++;

  reset_during_job :
  cover property (@(posedge clk_i) !rst_ni && rendering_q) hits["reset_during_job"]++;

  final begin
    foreach (hits[name]) $display("COVER %s %0d", name, hits[name]);
  end

endmodule

bind mvr_top mvr_cover_points #(
    .CFG(CFG)
) u_cover_points (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .apb_req_i      (apb_req_i),
    .apb_rsp_o      (apb_rsp_o),
    .vox0_req_o     (vox0_req_o),
    .vox0_rsp_i     (vox0_rsp_i),
    .vox1_req_o     (vox1_req_o),
    .vox1_rsp_i     (vox1_rsp_i),
    .shr_req_o      (shr_req_o),
    .shr_rsp_i      (shr_rsp_i),
    .irq_o          (irq_o),
    .load_valid     (u_frontend.u_cover_stages.load_valid),
    .load_draining  (u_frontend.u_cover_stages.load_draining),
    .render_valid   (u_frontend.u_cover_stages.render_valid),
    .render_aborting(u_frontend.u_cover_stages.render_aborting),
    .render_watchdog(u_frontend.u_cover_stages.render_watchdog),
    .render_super   (u_frontend.u_cover_stages.render_super),
    .warp_valid     (u_frontend.u_cover_stages.warp_valid),
    .render_blocked (u_frontend.u_cover_stages.render_blocked)
);

// Stage states of the front end, read by the points above. The states are compared inside
// the front end's own scope, because Verilator refuses enum names reached through the
// hierarchy.
module mvr_cover_stages (
    input logic load_valid,
    input logic load_draining,
    input logic render_valid,
    input logic render_aborting,
    input logic render_watchdog,
    input logic render_super,
    input logic warp_valid,
    input logic render_blocked
);
endmodule

bind mvr_frontend mvr_cover_stages u_cover_stages (
    .load_valid     (load_valid_q),
    .load_draining  (load_valid_q && load_state_q == LOAD_DRAIN),
    .render_valid   (render_valid_q),
    .render_aborting(render_valid_q && render_state_q == RENDER_ABORT),
    .render_watchdog(render_abort_status_q == mvr_pkg::ST_WATCHDOG),
    .render_super   (render_cfg_q.desc.supervolume),
    .warp_valid     (warp_valid_q),
    .render_blocked (load_valid_q && load_state_q == LOAD_READY && !render_valid_q && warp_overlap)
);
