// Test-plan cover points of mvr_top

package mvr_cover_pkg;

  // Read channel of one AXI port in one cycle
  typedef struct packed {
    logic       stall;
    logic       ready_stall;
    logic       beat;
    logic       interleave;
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
  axi_id_t last_id_q;
  logic mid_burst_q;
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
  assign port_o.interleave = beat && mid_burst_q && beat_id != last_id_q;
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
      last_id_q <= '0;
      mid_burst_q <= 1'b0;
    end else begin
      if (address) begin
        open_q[req_i.ar.id] <= open_q[req_i.ar.id] + 1;
        if (open_q[req_i.ar.id] == 0) begin
          length_q[req_i.ar.id] <= {1'b0, req_i.ar.len};
          count_q[req_i.ar.id] <= '0;
        end
      end
      if (beat && in_flight) begin
        count_q[beat_id] <= count_q[beat_id] + 1;
        if (rsp_i.r.last) begin
          open_q[beat_id] <= open_q[beat_id] - 1 + (address && req_i.ar.id == beat_id);
          count_q[beat_id] <= '0;
        end
      end
      outstanding_q <= outstanding_q + address - (beat && in_flight && rsp_i.r.last);
      if (beat) begin
        last_id_q <= beat_id;
        mid_burst_q <= !rsp_i.r.last;
      end
    end
  end

endmodule

// Count a point's hits and print them at the end of the run
`define MVR_COVER(name, expr) \
  initial hits[`"name`"] = 0; \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (expr)) hits[`"name`"]++;

`define MVR_COVER_FRAGILE(name, expr) \
  initial fragile[`"name`"] = 1; \
  `MVR_COVER(name, expr)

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
    input logic     warp_valid,
    input logic     render_blocked
);

  localparam int unsigned LATE_RESPONSE = 120;

  int unsigned hits[string];
  bit fragile[string];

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

  assign apb_access = apb_req_i.psel && apb_req_i.penable && apb_rsp_o.pready;
  assign apb_write = apb_access && apb_req_i.pwrite;
  assign apb_read = apb_access && !apb_req_i.pwrite;
  assign apb_addr = apb_req_i.paddr;
  assign apb_wdata = apb_req_i.pwdata;
  assign apb_rdata = apb_rsp_o.prdata;
  assign apb_error = apb_rsp_o.pslverr;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      policy_q <= '0;
    end else if (apb_write && !apb_error) begin
      if (apb_addr == REG_CTRL) enable_q <= apb_wdata[0];
      if (apb_addr == REG_ABORT_POLICY) policy_q <= apb_wdata[1:0];
    end
  end

  always @(posedge clk_i) rst_q <= rst_ni;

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
  logic vox_ar;

  assign shr_ar = shr_req_o.ar_valid && shr_rsp_i.ar_ready;
  assign shr_aw = shr_req_o.aw_valid && shr_rsp_i.aw_ready;
  assign shr_w = shr_req_o.w_valid && shr_rsp_i.w_ready;
  assign shr_r = shr_rsp_i.r_valid && shr_req_o.r_ready;
  assign shr_b = shr_rsp_i.b_valid && shr_req_o.b_ready;
  assign vox_ar = (vox0_req_o.ar_valid && vox0_rsp_i.ar_ready) ||
      (vox1_req_o.ar_valid && vox1_rsp_i.ar_ready);

  // Write bursts: address order, data order, responses and their wait
  int unsigned aw_count;
  int unsigned w_first_count;
  int unsigned writes_open;
  int unsigned jobs_open;
  logic w_first_q;
  axi_id_t aw_ids[$];
  axi_data_t w_firsts[$];
  longint unsigned bp_issued[$];
  longint unsigned cycle;
  longint unsigned bp_wait;
  logic data_before_address;

  assign data_before_address = shr_w && w_first_q && w_first_count >= aw_count;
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
      aw_count <= 0;
      w_first_count <= 0;
      writes_open <= 0;
      jobs_open <= 0;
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
        aw_count <= aw_count + 1;
        aw_ids.push_back(shr_req_o.aw.id);
        if (shr_req_o.aw.id == 4'd2) bp_issued.push_back(cycle);
      end
      if (shr_w) begin
        if (w_first_q) begin
          w_first_count <= w_first_count + 1;
          w_firsts.push_back(shr_req_o.w.data);
        end
        w_first_q <= shr_req_o.w.last;
      end
      if (shr_b && shr_rsp_i.b.id == 4'd2 && bp_issued.size() != 0) void'(bp_issued.pop_front());
      writes_open <= writes_open + shr_aw - shr_b;
      jobs_open <= jobs_open + (shr_ar && shr_req_o.ar.id == 4'd0) -
          (shr_b && shr_rsp_i.b.id == 4'd7);

      // Pair write addresses with their data in order
      record_valid <= 1'b0;
      if (aw_ids.size() != 0 && w_firsts.size() != 0) begin
        pair_id = aw_ids.pop_front();
        pair_data = w_firsts.pop_front();
        if (pair_id == 4'd7) begin
          record_valid <= 1'b1;
          record <= record_t'({128'd0, pair_data});
          record_known <= desc_control.exists(pair_data[15:0]);
          record_control <= desc_control.exists(pair_data[15:0]) ? desc_control[pair_data[15:0]] : '0;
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

  // Render-stage phases of a supervolume job: the clear runs before any voxel or partial read
  logic render_q;
  logic render_voxels_q;
  logic render_partial_q;
  logic render_bp_write_q;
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

  assign clear_phase = render_valid && render_bp_write_q && !render_voxels_q && !render_partial_q;
  assign partial_phase = render_valid && partial_open != 0;
  assign abort_write = apb_write && apb_addr == REG_CTRL && apb_wdata[1];
  assign render_abort_start = render_aborting && !render_aborting_q;
  assign load_drain_start = load_draining && !load_draining_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      render_q <= 1'b0;
      render_voxels_q <= 1'b0;
      render_partial_q <= 1'b0;
      render_bp_write_q <= 1'b0;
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
        render_voxels_q <= 1'b0;
        render_partial_q <= 1'b0;
        render_bp_write_q <= 1'b0;
        late_response_q <= 1'b0;
      end else begin
        if (vox_ar) render_voxels_q <= 1'b1;
        if (shr_ar && shr_req_o.ar.id == 4'd3) begin
          render_partial_q <= 1'b1;
          late_response_q <= 1'b0;
        end
        if (shr_aw && shr_req_o.aw.id == 4'd2) render_bp_write_q <= 1'b1;
        if (bp_wait >= LATE_RESPONSE) late_response_q <= 1'b1;
      end
      partial_open <= partial_open + (shr_ar && shr_req_o.ar.id == 4'd3) -
          (shr_r && shr_rsp_i.r.id == 4'd3 && shr_rsp_i.r.last);
      if (abort_write) abort_write_age <= '0;
      else if (abort_write_age != '1) abort_write_age <= abort_write_age + 1;
    end
  end

  // APB transfers
  `MVR_COVER(apb_write_ok, apb_write && !apb_error)
  `MVR_COVER(apb_read_ok, apb_read && !apb_error)
  `MVR_COVER(apb_access_after_reset, apb_req_i.psel && !rst_q)
  `MVR_COVER(apb_unmapped, apb_access && !mapped({apb_addr[APB_ADDR_W-1:2], 2'b00}) && apb_error)
  `MVR_COVER(apb_unaligned, apb_access && apb_addr[1:0] != 0 && apb_error)
  `MVR_COVER(apb_partial_strobe, apb_write && apb_req_i.pstrb != 4'hF && apb_error)
  `MVR_COVER(apb_read_only_write, apb_write && read_only(apb_addr) && apb_error)
  `MVR_COVER(apb_locked_write, apb_write && lockable(apb_addr) && enable_q && apb_error)
  `MVR_COVER(apb_ring_size_zero, apb_write && apb_addr == REG_RING_SIZE && apb_wdata[15:0] == 0 &&
             apb_error)
  `MVR_COVER(apb_ring_head_range, apb_write && apb_addr == REG_RING_HEAD && apb_error)
  `MVR_COVER(apb_elog_pop_read, apb_read && apb_addr == REG_ELOG_POP && !apb_error)

  // Register writes
  `MVR_COVER(ctrl_enable_set, apb_write && apb_addr == REG_CTRL && apb_wdata[0])
  `MVR_COVER(ctrl_enable_clear, apb_write && apb_addr == REG_CTRL && !apb_wdata[0] && enable_q)
  `MVR_COVER(ctrl_abort_write, abort_write)
  `MVR_COVER(doorbell_enabled, apb_write && apb_addr == REG_RING_HEAD && enable_q && !apb_error)
  `MVR_COVER(doorbell_during_descriptor, apb_write && apb_addr == REG_RING_HEAD && !apb_error &&
             shr.outstanding != 0 && shr_req_o.ar.id == 4'd0)
  `MVR_COVER(policy_abort_ecc, apb_write && apb_addr == REG_ABORT_POLICY && apb_wdata[0])
  `MVR_COVER(policy_abort_axi, apb_write && apb_addr == REG_ABORT_POLICY && apb_wdata[1])
  `MVR_COVER(wdog_limit_write, apb_write && apb_addr == REG_WDOG_LIMIT && !apb_error)
  `MVR_COVER(rsp_timeout_write, apb_write && apb_addr == REG_RSP_TIMEOUT && !apb_error)
  `MVR_COVER(scrub_off, apb_write && apb_addr == REG_SCRUB_IVAL && apb_wdata[15:0] == 0)
  `MVR_COVER(irq_enable_write, apb_write && apb_addr == REG_IRQ_ENABLE && apb_wdata[8:0] != 0)
  `MVR_COVER(irq_status_clear, apb_write && apb_addr == REG_IRQ_STATUS && apb_wdata[8:0] != 0)
  `MVR_COVER(elog_pop_write, apb_write && apb_addr == REG_ELOG_POP)
  `MVR_COVER(elog_lost_clear, apb_write && apb_addr == REG_ELOG_LOST)

  // Register reads
  `MVR_COVER(status_busy_read, apb_read && apb_addr == REG_STATUS && !apb_rdata[0])
  `MVR_COVER(status_recq_full, apb_read && apb_addr == REG_STATUS && apb_rdata[11:8] == 4'd4)
  `MVR_COVER(status_fatal_read, apb_read && apb_addr == REG_STATUS && apb_rdata[5])
  `MVR_COVER(fatal_tmo_vox0, apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_TMO_VOX0)
  `MVR_COVER(fatal_tmo_vox1, apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_TMO_VOX1)
  `MVR_COVER(fatal_tmo_shared, apb_read && apb_addr == REG_FATAL &&
             apb_rdata[3:0] == FATAL_TMO_SHARED)
  `MVR_COVER(fatal_wdog_check, apb_read && apb_addr == REG_FATAL &&
             apb_rdata[3:0] == FATAL_WDOG_CHECK)
  `MVR_COVER(fatal_wdog_load, apb_read && apb_addr == REG_FATAL &&
             apb_rdata[3:0] == FATAL_WDOG_LOAD)
  `MVR_COVER(fatal_wdog_warp, apb_read && apb_addr == REG_FATAL &&
             apb_rdata[3:0] == FATAL_WDOG_WARP)
  `MVR_COVER(fatal_wdog_drain, apb_read && apb_addr == REG_FATAL &&
             apb_rdata[3:0] == FATAL_WDOG_DRAIN)
  `MVR_COVER(jobs_done_read, apb_read && apb_addr == REG_JOBS_DONE && apb_rdata != 0)
  `MVR_COVER(ring_tail_read, apb_read && apb_addr == REG_RING_TAIL && apb_rdata != 0)
  `MVR_COVER(elog_full_read, apb_read && apb_addr == REG_ELOG_COUNT && apb_rdata[4:0] == 5'd16)
  `MVR_COVER(elog_lost_read, apb_read && apb_addr == REG_ELOG_LOST && apb_rdata != 0)
  `MVR_COVER(elog_index_read, apb_read && apb_addr == REG_ELOG_INDEX && apb_rdata != 0)

  // Interrupt status bits seen set, and the line
  `MVR_COVER(irq_job_done, apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_JOB_DONE])
  `MVR_COVER(irq_job_error, apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_JOB_ERROR])
  `MVR_COVER(irq_job_abort, apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_JOB_ABORT])
  `MVR_COVER(irq_job_reject, apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_JOB_REJECT])
  `MVR_COVER(irq_ecc_corr, apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_ECC_CORR])
  `MVR_COVER(irq_ecc_uncorr, apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_ECC_UNCORR])
  `MVR_COVER(irq_axi_error, apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_AXI_ERROR])
  `MVR_COVER(irq_fatal, apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_FATAL])
  `MVR_COVER(irq_elog_ovf, apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_ELOG_OVF])
  `MVR_COVER(irq_line_high, irq_o)

  // Error log entries by array and kind
  `define MVR_COVER_ELOG(name, array, kind) \
    `MVR_COVER(name, apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == array && \
               apb_rdata[21:20] == kind)

  `MVR_COVER_ELOG(ecc_corr_color_lut, ARR_COLOR_LUT, 1)
  `MVR_COVER_ELOG(ecc_corr_gm_lut, ARR_GM_LUT, 1)
  `MVR_COVER_ELOG(ecc_corr_refl_lut, ARR_REFL_LUT, 1)
  `MVR_COVER_ELOG(ecc_corr_accum, ARR_ACCUM, 1)
  `MVR_COVER_ELOG(ecc_corr_slice, ARR_SLICE, 1)
  `MVR_COVER_ELOG(ecc_corr_plane, ARR_PLANE, 1)
  `MVR_COVER_ELOG(ecc_corr_beam, ARR_BEAM, 1)
  `MVR_COVER_ELOG(ecc_corr_staging, ARR_STAGING, 1)
  `MVR_COVER_ELOG(ecc_corr_rob, ARR_ROB, 1)
  `MVR_COVER_ELOG(ecc_corr_tile, ARR_TILE, 1)
  `MVR_COVER_ELOG(ecc_corr_recq, ARR_RECQ, 1)
  `MVR_COVER_ELOG(ecc_corr_lut_dma, ARR_LUT_DMA, 1)
  `MVR_COVER_ELOG(ecc_uncorr_color_lut, ARR_COLOR_LUT, 2)
  `MVR_COVER_ELOG(ecc_uncorr_gm_lut, ARR_GM_LUT, 2)
  `MVR_COVER_ELOG(ecc_uncorr_refl_lut, ARR_REFL_LUT, 2)
  `MVR_COVER_ELOG(ecc_uncorr_accum, ARR_ACCUM, 2)
  `MVR_COVER_ELOG(ecc_uncorr_slice, ARR_SLICE, 2)
  `MVR_COVER_ELOG(ecc_uncorr_plane, ARR_PLANE, 2)
  `MVR_COVER_ELOG(ecc_uncorr_beam, ARR_BEAM, 2)
  `MVR_COVER_ELOG(ecc_uncorr_staging, ARR_STAGING, 2)
  `MVR_COVER_ELOG(ecc_uncorr_rob, ARR_ROB, 2)
  `MVR_COVER_ELOG(ecc_uncorr_tile, ARR_TILE, 2)
  `MVR_COVER_ELOG(ecc_uncorr_recq, ARR_RECQ, 2)
  `MVR_COVER_ELOG(ecc_uncorr_lut_dma, ARR_LUT_DMA, 2)
  `MVR_COVER_ELOG(elog_axi_vox0, ARR_AXI_VOX0, 3)
  `MVR_COVER_ELOG(elog_axi_vox1, ARR_AXI_VOX1, 3)
  `MVR_COVER_ELOG(elog_axi_shared, ARR_AXI_SHARED, 3)

  // Read channels of the voxel ports
  `MVR_COVER(vox0_ar_stall, vox0.stall)
  `MVR_COVER(vox1_ar_stall, vox1.stall)
  `MVR_COVER(vox0_r_stall, vox0.ready_stall)
  `MVR_COVER(vox1_r_stall, vox1.ready_stall)
  `MVR_COVER(vox0_r_interleave, vox0.interleave)
  `MVR_COVER(vox1_r_interleave, vox1.interleave)
  `MVR_COVER(vox0_outstanding_full, vox0.outstanding == 6'(CFG.vox_outstanding))
  `MVR_COVER(vox1_outstanding_full, vox1.outstanding == 6'(CFG.vox_outstanding))
  `MVR_COVER(vox0_r_error, vox0.beat && error_resp(vox0_rsp_i.r.resp))
  `MVR_COVER(vox1_r_error, vox1.beat && error_resp(vox1_rsp_i.r.resp))
  `MVR_COVER(vox_r_decerr, (vox0.beat && vox0_rsp_i.r.resp == AXI_RESP_DECERR) ||
             (vox1.beat && vox1_rsp_i.r.resp == AXI_RESP_DECERR))
  `MVR_COVER(vox_rlast_early, vox0.early_last || vox1.early_last)
  `MVR_COVER(vox_rlast_late, vox0.late_beat || vox1.late_beat)
  `MVR_COVER(vox_stray_beat, vox0.stray_beat || vox1.stray_beat)

  // Shared port channels
  `MVR_COVER(shr_ar_stall, shr.stall)
  `MVR_COVER(shr_r_stall, shr.ready_stall)
  `MVR_COVER(shr_r_interleave, shr.interleave)
  `MVR_COVER(shr_aw_stall, shr_req_o.aw_valid && !shr_rsp_i.aw_ready)
  `MVR_COVER(shr_w_stall, shr_req_o.w_valid && !shr_rsp_i.w_ready)
  `MVR_COVER(shr_b_late, bp_wait >= LATE_RESPONSE)
  `MVR_COVER(shr_w_before_aw, data_before_address)
  `MVR_COVER(shr_w_partial_strobe, shr_w && shr_req_o.w.strb != '1)
  `MVR_COVER(shr_outstanding_full, 32'(shr.outstanding) + writes_open == CFG.shr_outstanding)

  // Shared port clients, and an error response on each
  `MVR_COVER(shr_descriptor_read, shr_ar && shr_req_o.ar.id == 4'd0)
  `MVR_COVER(shr_lut_read, shr_ar && shr_req_o.ar.id == 4'd1)
  `MVR_COVER(shr_partial_read, shr_ar && shr_req_o.ar.id == 4'd3)
  `MVR_COVER(shr_tile_read, shr_ar && shr_req_o.ar.id == 4'd4)
  `MVR_COVER(shr_crc_read, shr_ar && shr_req_o.ar.id == 4'd5)
  `MVR_COVER(shr_bp_write, shr_aw && shr_req_o.aw.id == 4'd2)
  `MVR_COVER(shr_image_write, shr_aw && shr_req_o.aw.id == 4'd6)
  `MVR_COVER(shr_record_write, shr_aw && shr_req_o.aw.id == 4'd7)
  `MVR_COVER(error_descriptor, shr_r && shr_rsp_i.r.id == 4'd0 && error_resp(shr_rsp_i.r.resp))
  `MVR_COVER(error_lut, shr_r && shr_rsp_i.r.id == 4'd1 && error_resp(shr_rsp_i.r.resp))
  `MVR_COVER(error_partial, shr_r && shr_rsp_i.r.id == 4'd3 && error_resp(shr_rsp_i.r.resp))
  `MVR_COVER(error_tile, shr_r && shr_rsp_i.r.id == 4'd4 && error_resp(shr_rsp_i.r.resp))
  `MVR_COVER(error_crc, shr_r && shr_rsp_i.r.id == 4'd5 && error_resp(shr_rsp_i.r.resp))
  `MVR_COVER(error_bp_write, shr_b && shr_rsp_i.b.id == 4'd2 && error_resp(shr_rsp_i.b.resp))
  `MVR_COVER(error_image, shr_b && shr_rsp_i.b.id == 4'd6 && error_resp(shr_rsp_i.b.resp))
  `MVR_COVER(error_record, shr_b && shr_rsp_i.b.id == 4'd7 && error_resp(shr_rsp_i.b.resp))

  // Record statuses
  `MVR_COVER(record_ok, record_valid && record.status == ST_OK)
  `MVR_COVER(record_error, record_valid && record.status == ST_ERROR)
  `MVR_COVER(record_aborted, record_valid && record.status == ST_ABORTED)
  `MVR_COVER(record_watchdog, record_valid && record.status == ST_WATCHDOG)
  `MVR_COVER(record_integrity, record_valid && record.status == ST_INTEGRITY)
  `MVR_COVER(reject_desc_err, record_valid && record.status == ST_REJ_DESC_ERR)
  `MVR_COVER(reject_desc_err_first_beat, record_valid && record.status == ST_REJ_DESC_ERR &&
             record.job_id == 0)
  `MVR_COVER(reject_reserved, record_valid && record.status == ST_REJ_RESERVED)
  `MVR_COVER(reject_format, record_valid && record.status == ST_REJ_FORMAT)
  `MVR_COVER(reject_ss, record_valid && record.status == ST_REJ_SS)
  `MVR_COVER(reject_dims, record_valid && record.status == ST_REJ_DIMS)
  `MVR_COVER(reject_align, record_valid && record.status == ST_REJ_ALIGN)
  `MVR_COVER(reject_range, record_valid && record.status == ST_REJ_RANGE)
  `MVR_COVER(reject_view, record_valid && record.status == ST_REJ_VIEW)
  `MVR_COVER(reject_fit, record_valid && record.status == ST_REJ_FIT)
  `MVR_COVER(reject_overlap, record_valid && record.status == ST_REJ_OVERLAP)
  `MVR_COVER(record_lut_loaded, record_valid && record.flags[REC_FLAG_LUT_LOADED])
  `MVR_COVER(record_poisoned, record_valid && record.flags[REC_FLAG_POISONED])
  `MVR_COVER(record_corrected, record_valid && record.corrected != 0)
  `MVR_COVER(record_uncorrected, record_valid && record.uncorrected != 0)
  `MVR_COVER(record_queue_full, jobs_open == CFG.rec_depth)

  // Jobs that end in ST_OK, by descriptor option
  `define MVR_COVER_OK(name, expr) \
    `MVR_COVER(name, record_valid && record_known && record.status == ST_OK && (expr))

  `MVR_COVER_OK(ok_u8, record_control[D0_FORMAT_LSB+:2] == FMT_U8)
  `MVR_COVER_OK(ok_u12, record_control[D0_FORMAT_LSB+:2] == FMT_U12)
  `MVR_COVER_OK(ok_u16, record_control[D0_FORMAT_LSB+:2] == FMT_U16)
  `MVR_COVER_OK(ok_composite, record_control[D0_MODE_LSB+:2] == MODE_COMPOSITE)
  `MVR_COVER_OK(ok_mip, record_control[D0_MODE_LSB+:2] == MODE_MIP)
  `MVR_COVER_OK(ok_minip, record_control[D0_MODE_LSB+:2] == MODE_MINIP)
  `MVR_COVER_OK(ok_ss1, record_control[D0_SS_LSB+:2] == 2'd0)
  `MVR_COVER_OK(ok_ss2, record_control[D0_SS_LSB+:2] == 2'd1)
  `MVR_COVER_OK(ok_ss4, record_control[D0_SS_LSB+:2] == 2'd2)
  `MVR_COVER_OK(ok_reload, record_control[D0_RELOAD])
  `MVR_COVER_OK(ok_skip_en, record_control[D0_SKIP_EN])
  `MVR_COVER_OK(ok_term_skip, record_control[D0_TERM_SKIP])
  `MVR_COVER_OK(ok_crop_inside, record_control[D0_CROP_LSB+:2] == CROP_INSIDE)
  `MVR_COVER_OK(ok_crop_outside, record_control[D0_CROP_LSB+:2] == CROP_OUTSIDE)
  `MVR_COVER_OK(ok_cut_between, record_control[D0_CUT_LSB+:2] == CUT_BETWEEN)
  `MVR_COVER_OK(ok_cut_outside, record_control[D0_CUT_LSB+:2] == CUT_OUTSIDE)
  `MVR_COVER_OK(ok_super, record_control[D0_SUPER])
  `MVR_COVER_OK(ok_super_ss2, record_control[D0_SUPER] && record_control[D0_SS_LSB+:2] == 2'd1)
  `MVR_COVER_OK(ok_super_ss4, record_control[D0_SUPER] && record_control[D0_SS_LSB+:2] == 2'd2)
  `MVR_COVER_OK(ok_super_mip, record_control[D0_SUPER] &&
                record_control[D0_MODE_LSB+:2] == MODE_MIP)
  `MVR_COVER_OK(ok_super_minip, record_control[D0_SUPER] &&
                record_control[D0_MODE_LSB+:2] == MODE_MINIP)
  `MVR_COVER_OK(ok_super_skip_en, record_control[D0_SUPER] && record_control[D0_SKIP_EN])
  `MVR_COVER_OK(ok_super_large, record_control[D0_SUPER] && desc_large[record.job_id])
  `MVR_COVER(super_reject_fit, record_valid && record_known && record_control[D0_SUPER] &&
             record.status == ST_REJ_FIT)

  // Supervolume clear and partial loads
  `MVR_COVER(super_clear, clear_phase && shr_aw && shr_req_o.aw.id == 4'd2)
  `MVR_COVER(super_clear_late_response, clear_phase && bp_wait >= LATE_RESPONSE)
  `MVR_COVER(super_partial_after_late_response, shr_ar && shr_req_o.ar.id == 4'd3 &&
             late_response_q)
  `MVR_COVER(super_clear_write_error, clear_phase && shr_b && shr_rsp_i.b.id == 4'd2 &&
             error_resp(shr_rsp_i.b.resp))

  // Aborts by cause and stage
  `MVR_COVER_FRAGILE(abort_load, load_drain_start)
  `MVR_COVER_FRAGILE(abort_render_host, render_abort_start && abort_write_age < 4'd4)
  `MVR_COVER_FRAGILE(abort_render_axi, render_abort_start && policy_q[POLICY_ABORT_AXI] &&
                     abort_write_age >= 4'd4 && !render_watchdog)
  `MVR_COVER_FRAGILE(abort_render_ecc, render_abort_start && policy_q == 2'b01 &&
                     abort_write_age >= 4'd4 && !render_watchdog)
  `MVR_COVER_FRAGILE(abort_render_watchdog, render_abort_start && render_watchdog)
  `MVR_COVER_FRAGILE(abort_clear, render_abort_start && clear_phase)
  `MVR_COVER_FRAGILE(abort_partial_load, render_abort_start && partial_phase)
  `MVR_COVER_FRAGILE(abort_during_warp, render_abort_start && warp_valid)
  `MVR_COVER_FRAGILE(abort_next_waiting, render_abort_start && load_valid)
  `MVR_COVER_FRAGILE(abort_idle_write, abort_write && !render_valid)
  `MVR_COVER_FRAGILE(abort_repeat_write, abort_write && render_aborting)

  // Stage overlap
  `MVR_COVER_FRAGILE(render_during_warp, render_valid && !render_aborting && warp_valid)
  `MVR_COVER_FRAGILE(render_blocked_overlap, render_blocked)

  // Resets, which the other points mask
  initial hits["reset_in_traffic"] = 0;
  reset_in_traffic: cover property (@(posedge clk_i)
      !rst_ni && rst_q && (vox0.outstanding != 0 || vox1.outstanding != 0 || shr.outstanding != 0 ||
                           writes_open != 0)) hits["reset_in_traffic"]++;

  initial hits["reset_during_job"] = 0;
  reset_during_job: cover property (@(posedge clk_i)
      !rst_ni && rst_q && render_valid) hits["reset_during_job"]++;

  final begin
    foreach (hits[name])
      $display("COVER %s %0d%s", name, hits[name], fragile.exists(name) ? " fragile" : "");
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
    .warp_valid     (u_frontend.u_cover_stages.warp_valid),
    .render_blocked (u_frontend.u_cover_stages.render_blocked)
);

// Stage states of the front end, read by the points above
module mvr_cover_stages (
    input logic load_valid,
    input logic load_draining,
    input logic render_valid,
    input logic render_aborting,
    input logic render_watchdog,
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
    .warp_valid     (warp_valid_q),
    .render_blocked (load_valid_q && load_state_q == LOAD_READY && !render_valid_q && warp_overlap)
);
