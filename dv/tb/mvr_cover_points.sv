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

  // Point indices, printed by name in lower case without the prefix
  typedef enum int unsigned {
    COVER_APB_WRITE_OK,
    COVER_APB_READ_OK,
    COVER_APB_ACCESS_AFTER_RESET,
    COVER_APB_UNMAPPED,
    COVER_APB_UNALIGNED,
    COVER_APB_PARTIAL_STROBE,
    COVER_APB_READ_ONLY_WRITE,
    COVER_APB_LOCKED_WRITE,
    COVER_APB_RING_SIZE_ZERO,
    COVER_APB_RING_HEAD_RANGE,
    COVER_APB_ELOG_POP_READ,
    COVER_CTRL_ENABLE_SET,
    COVER_CTRL_ENABLE_CLEAR,
    COVER_CTRL_ABORT_WRITE,
    COVER_DOORBELL_ENABLED,
    COVER_DOORBELL_DURING_DESCRIPTOR,
    COVER_POLICY_ABORT_ECC,
    COVER_POLICY_ABORT_AXI,
    COVER_WDOG_LIMIT_WRITE,
    COVER_RSP_TIMEOUT_WRITE,
    COVER_SCRUB_OFF,
    COVER_IRQ_ENABLE_WRITE,
    COVER_IRQ_STATUS_CLEAR,
    COVER_ELOG_POP_WRITE,
    COVER_ELOG_LOST_CLEAR,
    COVER_STATUS_BUSY_READ,
    COVER_STATUS_RECQ_FULL,
    COVER_STATUS_FATAL_READ,
    COVER_FATAL_TMO_VOX0,
    COVER_FATAL_TMO_VOX1,
    COVER_FATAL_TMO_SHARED,
    COVER_FATAL_WDOG_CHECK,
    COVER_FATAL_WDOG_LOAD,
    COVER_FATAL_WDOG_WARP,
    COVER_FATAL_WDOG_DRAIN,
    COVER_JOBS_DONE_READ,
    COVER_RING_TAIL_READ,
    COVER_ELOG_FULL_READ,
    COVER_ELOG_LOST_READ,
    COVER_ELOG_INDEX_READ,
    COVER_IRQ_JOB_DONE,
    COVER_IRQ_JOB_ERROR,
    COVER_IRQ_JOB_ABORT,
    COVER_IRQ_JOB_REJECT,
    COVER_IRQ_ECC_CORR,
    COVER_IRQ_ECC_UNCORR,
    COVER_IRQ_AXI_ERROR,
    COVER_IRQ_FATAL,
    COVER_IRQ_ELOG_OVF,
    COVER_IRQ_LINE_HIGH,
    COVER_ECC_CORR_COLOR_LUT,
    COVER_ECC_CORR_GM_LUT,
    COVER_ECC_CORR_REFL_LUT,
    COVER_ECC_CORR_ACCUM,
    COVER_ECC_CORR_SLICE,
    COVER_ECC_CORR_PLANE,
    COVER_ECC_CORR_BEAM,
    COVER_ECC_CORR_STAGING,
    COVER_ECC_CORR_ROB,
    COVER_ECC_CORR_TILE,
    COVER_ECC_CORR_RECQ,
    COVER_ECC_CORR_LUT_DMA,
    COVER_ECC_CORR_BITMAP,
    COVER_ECC_UNCORR_COLOR_LUT,
    COVER_ECC_UNCORR_GM_LUT,
    COVER_ECC_UNCORR_REFL_LUT,
    COVER_ECC_UNCORR_ACCUM,
    COVER_ECC_UNCORR_SLICE,
    COVER_ECC_UNCORR_PLANE,
    COVER_ECC_UNCORR_BEAM,
    COVER_ECC_UNCORR_STAGING,
    COVER_ECC_UNCORR_ROB,
    COVER_ECC_UNCORR_TILE,
    COVER_ECC_UNCORR_RECQ,
    COVER_ECC_UNCORR_LUT_DMA,
    COVER_ECC_UNCORR_BITMAP,
    COVER_ELOG_AXI_VOX0,
    COVER_ELOG_AXI_VOX1,
    COVER_ELOG_AXI_SHARED,
    COVER_VOX0_AR_STALL,
    COVER_VOX1_AR_STALL,
    COVER_VOX0_R_STALL,
    COVER_VOX1_R_STALL,
    COVER_VOX0_OUTSTANDING_FULL,
    COVER_VOX1_OUTSTANDING_FULL,
    COVER_VOX0_R_ERROR,
    COVER_VOX1_R_ERROR,
    COVER_VOX_R_DECERR,
    COVER_VOX_RLAST_EARLY,
    COVER_VOX_RLAST_LATE,
    COVER_VOX_STRAY_BEAT,
    COVER_SHR_AR_STALL,
    COVER_SHR_R_STALL,
    COVER_SHR_AW_STALL,
    COVER_SHR_W_STALL,
    COVER_SHR_B_LATE,
    COVER_SHR_W_PARTIAL_STROBE,
    COVER_SHR_OUTSTANDING_FULL,
    COVER_SHR_DESCRIPTOR_READ,
    COVER_SHR_LUT_READ,
    COVER_SHR_PARTIAL_READ,
    COVER_SHR_TILE_READ,
    COVER_SHR_CRC_READ,
    COVER_SHR_BP_WRITE,
    COVER_SHR_IMAGE_WRITE,
    COVER_SHR_RECORD_WRITE,
    COVER_ERROR_DESCRIPTOR,
    COVER_ERROR_LUT,
    COVER_ERROR_PARTIAL,
    COVER_ERROR_TILE,
    COVER_ERROR_CRC,
    COVER_ERROR_BP_WRITE,
    COVER_ERROR_IMAGE,
    COVER_ERROR_RECORD,
    COVER_RECORD_OK,
    COVER_RECORD_ERROR,
    COVER_RECORD_ABORTED,
    COVER_RECORD_WATCHDOG,
    COVER_RECORD_INTEGRITY,
    COVER_REJECT_DESC_ERR,
    COVER_REJECT_DESC_ERR_FIRST_BEAT,
    COVER_REJECT_RESERVED,
    COVER_REJECT_FORMAT,
    COVER_REJECT_SS,
    COVER_REJECT_DIMS,
    COVER_REJECT_ALIGN,
    COVER_REJECT_RANGE,
    COVER_REJECT_VIEW,
    COVER_REJECT_FIT,
    COVER_REJECT_OVERLAP,
    COVER_RECORD_LUT_LOADED,
    COVER_RECORD_POISONED,
    COVER_RECORD_CORRECTED,
    COVER_RECORD_UNCORRECTED,
    COVER_RECORD_QUEUE_FULL,
    COVER_OK_U8,
    COVER_OK_U12,
    COVER_OK_U16,
    COVER_OK_COMPOSITE,
    COVER_OK_MIP,
    COVER_OK_MINIP,
    COVER_OK_SS1,
    COVER_OK_SS2,
    COVER_OK_SS4,
    COVER_OK_RELOAD,
    COVER_OK_SKIP_EN,
    COVER_OK_TERM_SKIP,
    COVER_OK_CROP_INSIDE,
    COVER_OK_CROP_OUTSIDE,
    COVER_OK_CUT_BETWEEN,
    COVER_OK_CUT_OUTSIDE,
    COVER_OK_SUPER,
    COVER_OK_SUPER_SS2,
    COVER_OK_SUPER_SS4,
    COVER_OK_SUPER_MIP,
    COVER_OK_SUPER_MINIP,
    COVER_OK_SUPER_SKIP_EN,
    COVER_OK_SUPER_LARGE,
    COVER_SUPER_CLEAR,
    COVER_SUPER_CLEAR_LATE_RESPONSE,
    COVER_SUPER_PARTIAL_AFTER_LATE_RESPONSE,
    COVER_SUPER_CLEAR_WRITE_ERROR,
    COVER_ABORT_LOAD,
    COVER_ABORT_RENDER_HOST,
    COVER_ABORT_RENDER_AXI,
    COVER_ABORT_RENDER_ECC,
    COVER_ABORT_RENDER_WATCHDOG,
    COVER_ABORT_CLEAR,
    COVER_ABORT_PARTIAL_LOAD,
    COVER_ABORT_DURING_WARP,
    COVER_ABORT_NEXT_WAITING,
    COVER_ABORT_IDLE_WRITE,
    COVER_ABORT_REPEAT_WRITE,
    COVER_RENDER_DURING_WARP,
    COVER_RENDER_BLOCKED_OVERLAP,
    COVER_RESET_IN_TRAFFIC,
    COVER_RESET_DURING_JOB,
    POINTS
  } point_e;

  int unsigned hits[POINTS];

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
                        REG_ELOG_POP, REG_ELOG_LOST, REG_STOP_COUNT};
  endfunction

  function automatic logic lockable(logic [APB_ADDR_W-1:0] addr);
    return addr inside {REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE, REG_REC_BASE_LO,
                        REG_REC_BASE_HI, REG_WIN_BASE_LO, REG_WIN_BASE_HI, REG_WIN_LIMIT_LO,
                        REG_WIN_LIMIT_HI};
  endfunction

  function automatic logic read_only(logic [APB_ADDR_W-1:0] addr);
    return addr inside {REG_ID, REG_BUILD, REG_BUILD_DIM, REG_STATUS, REG_RING_TAIL, REG_FATAL,
                        REG_JOBS_DONE, REG_ELOG_COUNT, REG_ELOG_INFO, REG_ELOG_INDEX,
                        REG_STOP_COUNT};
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

  // Write bursts: address order, data order, responses and their wait. Fixed rings and
  // arrays hold the pairing state, because queues and maps here cost about a third of a
  // short test's run time.
  localparam int unsigned RING = 256;
  localparam int unsigned JOBS = 1 << $bits(job_id_t);

  int unsigned writes_open;
  int unsigned jobs_open;
  int unsigned descriptors_open;
  logic w_first_q;
  axi_id_t aw_ids[RING];
  axi_data_t w_firsts[RING];
  longint unsigned bp_issued[RING];
  int unsigned aw_head;
  int unsigned aw_tail;
  int unsigned w_head;
  int unsigned w_tail;
  int unsigned bp_head_q;
  int unsigned bp_tail_q;
  longint unsigned cycle;
  logic bp_response;
  logic bp_late;

  assign bp_response = shr_b && shr_rsp_i.b.id == 4'd2 && bp_head_q != bp_tail_q;
  assign bp_late = bp_response && cycle - bp_issued[bp_head_q % RING] >= LATE_RESPONSE;

  // Records decoded from the first beat of every ID 7 write
  logic record_valid;
  record_t record;
  logic [31:0] record_control;
  logic record_known;

  // Descriptor word 0 and the largest dimension, by job ID, from the first beat of each read
  logic [31:0] desc_control[JOBS];
  bit desc_large[JOBS];
  bit desc_seen[JOBS];
  logic desc_first_q;

  // Count the open transfers and track the response wait of ID 2 writes
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
      writes_open <= 0;
      jobs_open <= 0;
      descriptors_open <= 0;
      bp_head_q <= 0;
      bp_tail_q <= 0;
    end else begin
      cycle <= cycle + 1;
      if (shr_aw && shr_req_o.aw.id == 4'd2) begin
        bp_issued[bp_tail_q % RING] <= cycle;
        bp_tail_q <= bp_tail_q + 1;
      end
      if (bp_response) bp_head_q <= bp_head_q + 1;
      if (shr_aw || shr_b) writes_open <= writes_open + shr_aw - shr_b;
      if (shr_ar || shr_r || shr_b) begin
        descriptors_open <= descriptors_open + (shr_ar && shr_req_o.ar.id == 4'd0) -
            (shr_r && shr_rsp_i.r.id == 4'd0 && shr_rsp_i.r.last);
        jobs_open <= jobs_open + (shr_ar && shr_req_o.ar.id == 4'd0) -
            (shr_b && shr_rsp_i.b.id == 4'd7);
      end
    end
  end

  // Pair write addresses with the first data beats in order, one pair a cycle
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_first_q <= 1'b1;
      record_valid <= 1'b0;
      record <= '0;
      record_control <= '0;
      record_known <= 1'b0;
      aw_head = 0;
      aw_tail = 0;
      w_head = 0;
      w_tail = 0;
    end else begin
      if (shr_aw) begin
        aw_ids[aw_tail % RING] = shr_req_o.aw.id;
        aw_tail++;
      end
      if (shr_w) begin
        if (w_first_q) begin
          w_firsts[w_tail % RING] = shr_req_o.w.data;
          w_tail++;
        end
        w_first_q <= shr_req_o.w.last;
      end
      if (record_valid) record_valid <= 1'b0;
      if (aw_head != aw_tail && w_head != w_tail) begin
        if (aw_ids[aw_head % RING] == 4'd7) begin
          logic [15:0] job;
          job = w_firsts[w_head % RING][15:0];
          record_valid <= 1'b1;
          record <= record_t'({128'd0, w_firsts[w_head % RING]});
          record_known <= desc_seen[job];
          record_control <= desc_seen[job] ? desc_control[job] : '0;
        end
        aw_head++;
        w_head++;
      end
    end
  end

  // Check that the pairing rings never wrap onto unpaired entries
  always @(posedge clk_i) begin
    if (rst_ni && (aw_tail - aw_head > RING || w_tail - w_head > RING ||
                   bp_tail_q - bp_head_q > RING))
      $error("cover points: write pairing ring of %0d entries overflowed", RING);
  end

  // Keep each descriptor's first beat, across resets
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_first_q <= 1'b1;
    end else if (shr_r && shr_rsp_i.r.id == 4'd0) begin
      if (desc_first_q && !error_resp(shr_rsp_i.r.resp)) begin
        desc_seen[shr_rsp_i.r.data[15:0]] <= 1'b1;
        desc_control[shr_rsp_i.r.data[15:0]] <= shr_rsp_i.r.data[31:0];
        desc_large[shr_rsp_i.r.data[15:0]] <= shr_rsp_i.r.data[64+:12] > CFG.max_dim ||
            shr_rsp_i.r.data[80+:12] > CFG.max_dim || shr_rsp_i.r.data[96+:12] > CFG.max_dim;
      end
      desc_first_q <= shr_rsp_i.r.last;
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
        if (bp_late) late_response_q <= 1'b1;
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
    hits[COVER_APB_WRITE_OK]++;
  apb_read_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_read && !apb_error)
    hits[COVER_APB_READ_OK]++;
  apb_access_after_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_req_i.psel && !rst_q)
    hits[COVER_APB_ACCESS_AFTER_RESET]++;
  apb_unmapped :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_access && !mapped(
      {apb_addr[APB_ADDR_W-1:2], 2'b00}
  ) && apb_error)
    hits[COVER_APB_UNMAPPED]++;
  apb_unaligned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_access && apb_addr[1:0] != 0 && apb_error)
    hits[COVER_APB_UNALIGNED]++;
  apb_partial_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_req_i.pstrb != 4'hF && apb_error)
    hits[COVER_APB_PARTIAL_STROBE]++;
  apb_read_only_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && read_only(
      apb_addr
  ) && apb_error)
    hits[COVER_APB_READ_ONLY_WRITE]++;
  apb_locked_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && lockable(
      apb_addr
  ) && enable_q && apb_error)
    hits[COVER_APB_LOCKED_WRITE]++;
  apb_ring_size_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_RING_SIZE && apb_wdata[15:0] == 0 && apb_error)
    hits[COVER_APB_RING_SIZE_ZERO]++;
  apb_ring_head_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_RING_HEAD && apb_error)
    hits[COVER_APB_RING_HEAD_RANGE]++;
  apb_elog_pop_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_POP && !apb_error)
    hits[COVER_APB_ELOG_POP_READ]++;

  // Register writes
  ctrl_enable_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_CTRL && apb_wdata[0])
    hits[COVER_CTRL_ENABLE_SET]++;
  ctrl_enable_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_CTRL && !apb_wdata[0] && enable_q)
    hits[COVER_CTRL_ENABLE_CLEAR]++;
  ctrl_abort_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_write) hits[COVER_CTRL_ABORT_WRITE]++;
  doorbell_enabled :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_RING_HEAD && enable_q && !apb_error)
    hits[COVER_DOORBELL_ENABLED]++;
  doorbell_during_descriptor :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_RING_HEAD && !apb_error && descriptors_open != 0)
    hits[COVER_DOORBELL_DURING_DESCRIPTOR]++;
  policy_abort_ecc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_ABORT_POLICY && apb_wdata[0])
    hits[COVER_POLICY_ABORT_ECC]++;
  policy_abort_axi :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_ABORT_POLICY && apb_wdata[1])
    hits[COVER_POLICY_ABORT_AXI]++;
  wdog_limit_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_WDOG_LIMIT && !apb_error)
    hits[COVER_WDOG_LIMIT_WRITE]++;
  rsp_timeout_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_RSP_TIMEOUT && !apb_error)
    hits[COVER_RSP_TIMEOUT_WRITE]++;
  scrub_off :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_SCRUB_IVAL && apb_wdata[15:0] == 0)
    hits[COVER_SCRUB_OFF]++;
  irq_enable_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_IRQ_ENABLE && apb_wdata[8:0] != 0)
    hits[COVER_IRQ_ENABLE_WRITE]++;
  irq_status_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_write && apb_addr == REG_IRQ_STATUS && apb_wdata[8:0] != 0)
    hits[COVER_IRQ_STATUS_CLEAR]++;
  elog_pop_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && apb_addr == REG_ELOG_POP)
    hits[COVER_ELOG_POP_WRITE]++;
  elog_lost_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) apb_write && apb_addr == REG_ELOG_LOST)
    hits[COVER_ELOG_LOST_CLEAR]++;

  // Register reads
  status_busy_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_STATUS && !apb_rdata[0])
    hits[COVER_STATUS_BUSY_READ]++;
  status_recq_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_STATUS && apb_rdata[11:8] == 4'd4)
    hits[COVER_STATUS_RECQ_FULL]++;
  status_fatal_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_STATUS && apb_rdata[5])
    hits[COVER_STATUS_FATAL_READ]++;
  fatal_tmo_vox0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_TMO_VOX0)
    hits[COVER_FATAL_TMO_VOX0]++;
  fatal_tmo_vox1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_TMO_VOX1)
    hits[COVER_FATAL_TMO_VOX1]++;
  fatal_tmo_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_TMO_SHARED)
    hits[COVER_FATAL_TMO_SHARED]++;
  fatal_wdog_check :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_WDOG_CHECK)
    hits[COVER_FATAL_WDOG_CHECK]++;
  fatal_wdog_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_WDOG_LOAD)
    hits[COVER_FATAL_WDOG_LOAD]++;
  fatal_wdog_warp :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_WDOG_WARP)
    hits[COVER_FATAL_WDOG_WARP]++;
  fatal_wdog_drain :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_FATAL && apb_rdata[3:0] == FATAL_WDOG_DRAIN)
    hits[COVER_FATAL_WDOG_DRAIN]++;
  jobs_done_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_JOBS_DONE && apb_rdata != 0)
    hits[COVER_JOBS_DONE_READ]++;
  ring_tail_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_RING_TAIL && apb_rdata != 0)
    hits[COVER_RING_TAIL_READ]++;
  elog_full_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_COUNT && apb_rdata[4:0] == 5'd16)
    hits[COVER_ELOG_FULL_READ]++;
  elog_lost_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_LOST && apb_rdata != 0)
    hits[COVER_ELOG_LOST_READ]++;
  elog_index_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INDEX && apb_rdata != 0)
    hits[COVER_ELOG_INDEX_READ]++;

  // Interrupt status bits seen set, and the line
  irq_job_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_JOB_DONE])
    hits[COVER_IRQ_JOB_DONE]++;
  irq_job_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_JOB_ERROR])
    hits[COVER_IRQ_JOB_ERROR]++;
  irq_job_abort :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_JOB_ABORT])
    hits[COVER_IRQ_JOB_ABORT]++;
  irq_job_reject :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_JOB_REJECT])
    hits[COVER_IRQ_JOB_REJECT]++;
  irq_ecc_corr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_ECC_CORR])
    hits[COVER_IRQ_ECC_CORR]++;
  irq_ecc_uncorr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_ECC_UNCORR])
    hits[COVER_IRQ_ECC_UNCORR]++;
  irq_axi_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_AXI_ERROR])
    hits[COVER_IRQ_AXI_ERROR]++;
  irq_fatal :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_FATAL])
    hits[COVER_IRQ_FATAL]++;
  irq_elog_ovf :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_IRQ_STATUS && apb_rdata[IRQ_ELOG_OVF])
    hits[COVER_IRQ_ELOG_OVF]++;
  irq_line_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_o) hits[COVER_IRQ_LINE_HIGH]++;

  // Error log entries by array and kind
  ecc_corr_color_lut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_COLOR_LUT && apb_rdata[21:20] == 1)
    hits[COVER_ECC_CORR_COLOR_LUT]++;
  ecc_corr_gm_lut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_GM_LUT && apb_rdata[21:20] == 1)
    hits[COVER_ECC_CORR_GM_LUT]++;
  ecc_corr_refl_lut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_REFL_LUT && apb_rdata[21:20] == 1)
    hits[COVER_ECC_CORR_REFL_LUT]++;
  ecc_corr_accum :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_ACCUM && apb_rdata[21:20] == 1)
    hits[COVER_ECC_CORR_ACCUM]++;
  ecc_corr_slice :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_SLICE && apb_rdata[21:20] == 1)
    hits[COVER_ECC_CORR_SLICE]++;
  ecc_corr_plane :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_PLANE && apb_rdata[21:20] == 1)
    hits[COVER_ECC_CORR_PLANE]++;
  ecc_corr_beam :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_BEAM && apb_rdata[21:20] == 1)
    hits[COVER_ECC_CORR_BEAM]++;
  ecc_corr_staging :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_STAGING && apb_rdata[21:20] == 1)
    hits[COVER_ECC_CORR_STAGING]++;
  ecc_corr_rob :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_ROB && apb_rdata[21:20] == 1)
    hits[COVER_ECC_CORR_ROB]++;
  ecc_corr_tile :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_TILE && apb_rdata[21:20] == 1)
    hits[COVER_ECC_CORR_TILE]++;
  ecc_corr_recq :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_RECQ && apb_rdata[21:20] == 1)
    hits[COVER_ECC_CORR_RECQ]++;
  ecc_corr_lut_dma :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_LUT_DMA && apb_rdata[21:20] == 1)
    hits[COVER_ECC_CORR_LUT_DMA]++;
  ecc_corr_bitmap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_BITMAP && apb_rdata[21:20] == 1)
    hits[COVER_ECC_CORR_BITMAP]++;
  ecc_uncorr_color_lut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_COLOR_LUT && apb_rdata[21:20] == 2)
    hits[COVER_ECC_UNCORR_COLOR_LUT]++;
  ecc_uncorr_gm_lut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_GM_LUT && apb_rdata[21:20] == 2)
    hits[COVER_ECC_UNCORR_GM_LUT]++;
  ecc_uncorr_refl_lut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_REFL_LUT && apb_rdata[21:20] == 2)
    hits[COVER_ECC_UNCORR_REFL_LUT]++;
  ecc_uncorr_accum :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_ACCUM && apb_rdata[21:20] == 2)
    hits[COVER_ECC_UNCORR_ACCUM]++;
  ecc_uncorr_slice :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_SLICE && apb_rdata[21:20] == 2)
    hits[COVER_ECC_UNCORR_SLICE]++;
  ecc_uncorr_plane :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_PLANE && apb_rdata[21:20] == 2)
    hits[COVER_ECC_UNCORR_PLANE]++;
  ecc_uncorr_beam :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_BEAM && apb_rdata[21:20] == 2)
    hits[COVER_ECC_UNCORR_BEAM]++;
  ecc_uncorr_staging :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_STAGING && apb_rdata[21:20] == 2)
    hits[COVER_ECC_UNCORR_STAGING]++;
  ecc_uncorr_rob :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_ROB && apb_rdata[21:20] == 2)
    hits[COVER_ECC_UNCORR_ROB]++;
  ecc_uncorr_tile :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_TILE && apb_rdata[21:20] == 2)
    hits[COVER_ECC_UNCORR_TILE]++;
  ecc_uncorr_recq :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_RECQ && apb_rdata[21:20] == 2)
    hits[COVER_ECC_UNCORR_RECQ]++;
  ecc_uncorr_lut_dma :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_LUT_DMA && apb_rdata[21:20] == 2)
    hits[COVER_ECC_UNCORR_LUT_DMA]++;
  ecc_uncorr_bitmap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_BITMAP && apb_rdata[21:20] == 2)
    hits[COVER_ECC_UNCORR_BITMAP]++;
  elog_axi_vox0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_AXI_VOX0 && apb_rdata[21:20] == 3)
    hits[COVER_ELOG_AXI_VOX0]++;
  elog_axi_vox1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_AXI_VOX1 && apb_rdata[21:20] == 3)
    hits[COVER_ELOG_AXI_VOX1]++;
  elog_axi_shared :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      apb_read && apb_addr == REG_ELOG_INFO && apb_rdata[19:16] == ARR_AXI_SHARED && apb_rdata[21:20] == 3)
    hits[COVER_ELOG_AXI_SHARED]++;

  // Read channels of the voxel ports
  vox0_ar_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox0.stall) hits[COVER_VOX0_AR_STALL]++;
  vox1_ar_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox1.stall) hits[COVER_VOX1_AR_STALL]++;
  vox0_r_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox0.ready_stall) hits[COVER_VOX0_R_STALL]++;
  vox1_r_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox1.ready_stall) hits[COVER_VOX1_R_STALL]++;
  vox0_outstanding_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      vox0.outstanding == 6'(CFG.vox_outstanding))
    hits[COVER_VOX0_OUTSTANDING_FULL]++;
  vox1_outstanding_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      vox1.outstanding == 6'(CFG.vox_outstanding))
    hits[COVER_VOX1_OUTSTANDING_FULL]++;
  vox0_r_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox0.beat && error_resp(
      vox0_rsp_i.r.resp
  ))
    hits[COVER_VOX0_R_ERROR]++;
  vox1_r_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox1.beat && error_resp(
      vox1_rsp_i.r.resp
  ))
    hits[COVER_VOX1_R_ERROR]++;
  vox_r_decerr :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      (vox0.beat && vox0_rsp_i.r.resp == AXI_RESP_DECERR) || (vox1.beat && vox1_rsp_i.r.resp == AXI_RESP_DECERR))
    hits[COVER_VOX_R_DECERR]++;
  vox_rlast_early :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox0.early_last || vox1.early_last)
    hits[COVER_VOX_RLAST_EARLY]++;
  vox_rlast_late :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox0.late_beat || vox1.late_beat)
    hits[COVER_VOX_RLAST_LATE]++;
  vox_stray_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) vox0.stray_beat || vox1.stray_beat)
    hits[COVER_VOX_STRAY_BEAT]++;

  // Shared port channels
  shr_ar_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr.stall) hits[COVER_SHR_AR_STALL]++;
  shr_r_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr.ready_stall) hits[COVER_SHR_R_STALL]++;
  shr_aw_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_req_o.aw_valid && !shr_rsp_i.aw_ready)
    hits[COVER_SHR_AW_STALL]++;
  shr_w_stall :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_req_o.w_valid && !shr_rsp_i.w_ready)
    hits[COVER_SHR_W_STALL]++;
  shr_b_late :
  cover property (@(posedge clk_i) disable iff (!rst_ni) bp_late)
    hits[COVER_SHR_B_LATE]++;
  shr_w_partial_strobe :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_w && shr_req_o.w.strb != '1)
    hits[COVER_SHR_W_PARTIAL_STROBE]++;
  shr_outstanding_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      32'(shr.outstanding) + writes_open == CFG.shr_outstanding)
    hits[COVER_SHR_OUTSTANDING_FULL]++;

  // Shared port clients, and an error response on each
  shr_descriptor_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_ar && shr_req_o.ar.id == 4'd0)
    hits[COVER_SHR_DESCRIPTOR_READ]++;
  shr_lut_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_ar && shr_req_o.ar.id == 4'd1)
    hits[COVER_SHR_LUT_READ]++;
  shr_partial_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_ar && shr_req_o.ar.id == 4'd3)
    hits[COVER_SHR_PARTIAL_READ]++;
  shr_tile_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_ar && shr_req_o.ar.id == 4'd4)
    hits[COVER_SHR_TILE_READ]++;
  shr_crc_read :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_ar && shr_req_o.ar.id == 4'd5)
    hits[COVER_SHR_CRC_READ]++;
  shr_bp_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_aw && shr_req_o.aw.id == 4'd2)
    hits[COVER_SHR_BP_WRITE]++;
  shr_image_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_aw && shr_req_o.aw.id == 4'd6)
    hits[COVER_SHR_IMAGE_WRITE]++;
  shr_record_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shr_aw && shr_req_o.aw.id == 4'd7)
    hits[COVER_SHR_RECORD_WRITE]++;
  error_descriptor :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_r && shr_rsp_i.r.id == 4'd0 && error_resp(
      shr_rsp_i.r.resp
  ))
    hits[COVER_ERROR_DESCRIPTOR]++;
  error_lut :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_r && shr_rsp_i.r.id == 4'd1 && error_resp(
      shr_rsp_i.r.resp
  ))
    hits[COVER_ERROR_LUT]++;
  error_partial :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_r && shr_rsp_i.r.id == 4'd3 && error_resp(
      shr_rsp_i.r.resp
  ))
    hits[COVER_ERROR_PARTIAL]++;
  error_tile :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_r && shr_rsp_i.r.id == 4'd4 && error_resp(
      shr_rsp_i.r.resp
  ))
    hits[COVER_ERROR_TILE]++;
  error_crc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_r && shr_rsp_i.r.id == 4'd5 && error_resp(
      shr_rsp_i.r.resp
  ))
    hits[COVER_ERROR_CRC]++;
  error_bp_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_b && shr_rsp_i.b.id == 4'd2 && error_resp(
      shr_rsp_i.b.resp
  ))
    hits[COVER_ERROR_BP_WRITE]++;
  error_image :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_b && shr_rsp_i.b.id == 4'd6 && error_resp(
      shr_rsp_i.b.resp
  ))
    hits[COVER_ERROR_IMAGE]++;
  error_record :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_b && shr_rsp_i.b.id == 4'd7 && error_resp(
      shr_rsp_i.b.resp
  ))
    hits[COVER_ERROR_RECORD]++;

  // Record statuses
  record_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_valid && record.status == ST_OK)
    hits[COVER_RECORD_OK]++;
  record_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_valid && record.status == ST_ERROR)
    hits[COVER_RECORD_ERROR]++;
  record_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_ABORTED)
    hits[COVER_RECORD_ABORTED]++;
  record_watchdog :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_WATCHDOG)
    hits[COVER_RECORD_WATCHDOG]++;
  record_integrity :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_INTEGRITY)
    hits[COVER_RECORD_INTEGRITY]++;
  reject_desc_err :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_DESC_ERR)
    hits[COVER_REJECT_DESC_ERR]++;
  reject_desc_err_first_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_DESC_ERR && record.job_id == 0)
    hits[COVER_REJECT_DESC_ERR_FIRST_BEAT]++;
  reject_reserved :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_RESERVED)
    hits[COVER_REJECT_RESERVED]++;
  reject_format :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_FORMAT)
    hits[COVER_REJECT_FORMAT]++;
  reject_ss :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_valid && record.status == ST_REJ_SS)
    hits[COVER_REJECT_SS]++;
  reject_dims :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_DIMS)
    hits[COVER_REJECT_DIMS]++;
  reject_align :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_ALIGN)
    hits[COVER_REJECT_ALIGN]++;
  reject_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_RANGE)
    hits[COVER_REJECT_RANGE]++;
  reject_view :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_VIEW)
    hits[COVER_REJECT_VIEW]++;
  reject_fit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_FIT)
    hits[COVER_REJECT_FIT]++;
  reject_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.status == ST_REJ_OVERLAP)
    hits[COVER_REJECT_OVERLAP]++;
  record_lut_loaded :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.flags[REC_FLAG_LUT_LOADED])
    hits[COVER_RECORD_LUT_LOADED]++;
  record_poisoned :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record.flags[REC_FLAG_POISONED])
    hits[COVER_RECORD_POISONED]++;
  record_corrected :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_valid && record.corrected != 0)
    hits[COVER_RECORD_CORRECTED]++;
  record_uncorrected :
  cover property (@(posedge clk_i) disable iff (!rst_ni) record_valid && record.uncorrected != 0)
    hits[COVER_RECORD_UNCORRECTED]++;
  record_queue_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) jobs_open == CFG.rec_depth)
    hits[COVER_RECORD_QUEUE_FULL]++;

  // Jobs that end in ST_OK, by descriptor option
  ok_u8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_FORMAT_LSB+:2] == FMT_U8))
    hits[COVER_OK_U8]++;
  ok_u12 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_FORMAT_LSB+:2] == FMT_U12))
    hits[COVER_OK_U12]++;
  ok_u16 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_FORMAT_LSB+:2] == FMT_U16))
    hits[COVER_OK_U16]++;
  ok_composite :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_MODE_LSB+:2] == MODE_COMPOSITE))
    hits[COVER_OK_COMPOSITE]++;
  ok_mip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_MODE_LSB+:2] == MODE_MIP))
    hits[COVER_OK_MIP]++;
  ok_minip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_MODE_LSB+:2] == MODE_MINIP))
    hits[COVER_OK_MINIP]++;
  ok_ss1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SS_LSB+:2] == 2'd0))
    hits[COVER_OK_SS1]++;
  ok_ss2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SS_LSB+:2] == 2'd1))
    hits[COVER_OK_SS2]++;
  ok_ss4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SS_LSB+:2] == 2'd2))
    hits[COVER_OK_SS4]++;
  ok_reload :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_RELOAD]))
    hits[COVER_OK_RELOAD]++;
  ok_skip_en :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SKIP_EN]))
    hits[COVER_OK_SKIP_EN]++;
  ok_term_skip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_TERM_SKIP]))
    hits[COVER_OK_TERM_SKIP]++;
  ok_crop_inside :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_CROP_LSB+:2] == CROP_INSIDE))
    hits[COVER_OK_CROP_INSIDE]++;
  ok_crop_outside :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_CROP_LSB+:2] == CROP_OUTSIDE))
    hits[COVER_OK_CROP_OUTSIDE]++;
  ok_cut_between :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_CUT_LSB+:2] == CUT_BETWEEN))
    hits[COVER_OK_CUT_BETWEEN]++;
  ok_cut_outside :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_CUT_LSB+:2] == CUT_OUTSIDE))
    hits[COVER_OK_CUT_OUTSIDE]++;
  ok_super :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SUPER]))
    hits[COVER_OK_SUPER]++;
  ok_super_ss2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SUPER] && record_control[D0_SS_LSB+:2] == 2'd1))
    hits[COVER_OK_SUPER_SS2]++;
  ok_super_ss4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SUPER] && record_control[D0_SS_LSB+:2] == 2'd2))
    hits[COVER_OK_SUPER_SS4]++;
  ok_super_mip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SUPER] && record_control[D0_MODE_LSB+:2] == MODE_MIP))
    hits[COVER_OK_SUPER_MIP]++;
  ok_super_minip :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SUPER] && record_control[D0_MODE_LSB+:2] == MODE_MINIP))
    hits[COVER_OK_SUPER_MINIP]++;
  ok_super_skip_en :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SUPER] && record_control[D0_SKIP_EN]))
    hits[COVER_OK_SUPER_SKIP_EN]++;
  ok_super_large :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      record_valid && record_known && record.status == ST_OK && (record_control[D0_SUPER] && desc_large[record.job_id]))
    hits[COVER_OK_SUPER_LARGE]++;

  // Supervolume clear and partial loads
  super_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      clear_phase && shr_aw && shr_req_o.aw.id == 4'd2)
    hits[COVER_SUPER_CLEAR]++;
  super_clear_late_response :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clear_phase && bp_late)
    hits[COVER_SUPER_CLEAR_LATE_RESPONSE]++;
  super_partial_after_late_response :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      shr_ar && shr_req_o.ar.id == 4'd3 && late_response_q)
    hits[COVER_SUPER_PARTIAL_AFTER_LATE_RESPONSE]++;
  super_clear_write_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      clear_phase && shr_b && shr_rsp_i.b.id == 4'd2 && error_resp(
      shr_rsp_i.b.resp
  ))
    hits[COVER_SUPER_CLEAR_WRITE_ERROR]++;

  // Aborts by cause and stage
  abort_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) load_drain_start) hits[COVER_ABORT_LOAD]++;
  abort_render_host :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      render_abort_start && abort_write_age < 4'd4)
    hits[COVER_ABORT_RENDER_HOST]++;
  abort_render_axi :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      render_abort_start && policy_q[POLICY_ABORT_AXI] && abort_write_age >= 4'd4 && !render_watchdog)
    hits[COVER_ABORT_RENDER_AXI]++;
  abort_render_ecc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      render_abort_start && policy_q == 2'b01 && abort_write_age >= 4'd4 && !render_watchdog)
    hits[COVER_ABORT_RENDER_ECC]++;
  abort_render_watchdog :
  cover property (@(posedge clk_i) disable iff (!rst_ni) render_abort_start && render_watchdog)
    hits[COVER_ABORT_RENDER_WATCHDOG]++;
  abort_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) render_abort_start && clear_phase)
    hits[COVER_ABORT_CLEAR]++;
  abort_partial_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) render_abort_start && partial_phase)
    hits[COVER_ABORT_PARTIAL_LOAD]++;
  abort_during_warp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) render_abort_start && warp_valid)
    hits[COVER_ABORT_DURING_WARP]++;
  abort_next_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) render_abort_start && load_valid)
    hits[COVER_ABORT_NEXT_WAITING]++;
  abort_idle_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_write && !render_valid)
    hits[COVER_ABORT_IDLE_WRITE]++;
  abort_repeat_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_write && render_aborting)
    hits[COVER_ABORT_REPEAT_WRITE]++;

  // Stage overlap
  render_during_warp :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      render_valid && !render_aborting && warp_valid)
    hits[COVER_RENDER_DURING_WARP]++;
  render_blocked_overlap :
  cover property (@(posedge clk_i) disable iff (!rst_ni) render_blocked)
    hits[COVER_RENDER_BLOCKED_OVERLAP]++;

  // Resets, which the other points mask, so these have no disable
  reset_in_traffic :
  cover property (@(posedge clk_i) !rst_ni && traffic_q) hits[COVER_RESET_IN_TRAFFIC]++;

  reset_during_job :
  cover property (@(posedge clk_i) !rst_ni && rendering_q) hits[COVER_RESET_DURING_JOB]++;

  // Print the points that were hit, sorted by name
  final begin
    int unsigned sorted[string];
    point_e index;
    string name;
    for (int point = 0; point < POINTS; point++) begin
      if (hits[point] != 0) begin
        index = point_e'(point);
        name = index.name();
        sorted[name.substr(6, name.len() - 1).tolower()] = hits[point];
      end
    end
    foreach (sorted[key]) $display("COVER %s %0d", key, sorted[key]);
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
