// Voxel fetch

module mvr_vfetch #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t,
    parameter int unsigned LEAD_BLOCKS = 2
) (
    input  logic                                             clk_i,
    input  logic                                             rst_ni,
    input  mvr_pkg::job_cfg_t                                job_cfg_i,
    // Block commands
    input  logic                                             cmd_valid_i,
    output logic                                             cmd_ready_o,
    input  mvr_pkg::block_cmd_t                              cmd_i,
    input  logic                                             sb_take_i,
    input  logic                                             hold_yield_i,
    // Opaque flags of the compositor
    output logic                                             opq_query_valid_o,
    input  logic                                             opq_query_ready_i,
    output mvr_pkg::bp_coord_t                               opq_query_v_o,
    output logic                  [mvr_pkg::STRIP_SEQ_W-1:0] opq_query_seq_o,
    input  logic                                             opq_rsp_valid_i,
    input  logic                  [         CFG.strip_w-1:0] opq_rsp_rays_i,
    input  logic                                             opq_strip_done_i,
    input  logic                  [mvr_pkg::STRIP_SEQ_W-1:0] opq_strip_done_seq_i,
    // Bricks to the slice buffer
    output logic                                             brick_valid_o,
    input  logic                                             brick_ready_i,
    output mvr_pkg::fetch_brick_t                            brick_o,
    // Voxel read managers
    output axi_req_t                                         vox0_req_o,
    input  axi_rsp_t                                         vox0_rsp_i,
    output axi_req_t                                         vox1_req_o,
    input  axi_rsp_t                                         vox1_rsp_i,
    // Control and status
    input  logic                                             abort_i,
    output logic                                             abort_done_o,
    output logic                                             idle_o,
    input  logic                  [                    31:0] rsp_timeout_i,
    output logic                  [                     1:0] fatal_o,
    output mvr_pkg::ecc_event_t   [                     1:0] axi_err_o,
    output logic                  [                     1:0] axi_stray_o,
    output mvr_pkg::ecc_event_t   [                     1:0] rob_ecc_o,
    output mvr_pkg::ecc_event_t                              map_ecc_o
);

  import mvr_pkg::*;

  localparam int unsigned Ports = 2;
  localparam int unsigned Ids = 2 ** AXI_ID_W;
  localparam int unsigned TagW = $clog2(CFG.rob_depth);
  localparam int unsigned BeatW = 3;
  localparam int unsigned OrderDepth = 2 * CFG.rob_depth;
  localparam int unsigned OutstandingW = $clog2(CFG.vox_outstanding + 1);
  localparam int unsigned CountW = TagW + 1;
  localparam int unsigned Slots = (CFG.strip_w + 14) / 4;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned SkipDepth = 8;
  localparam int unsigned OpqEntryW = 3;
  localparam int unsigned NumberW = 8;

  typedef enum logic [1:0] {
    SrcPort0,
    SrcPort1,
    SrcNone
  } source_e;

  typedef struct packed {
    brick_pos_t             pos;
    neighbours_t            near_empty;
    source_e                source;
    logic                   skipped;
    logic                   poisoned;
  } order_t;

  typedef struct packed {
    brick_idx_t             first;
    logic [OpqEntryW-1:0]   entry;
    logic                   stoppable;
    logic [STRIP_SEQ_W-1:0] strip_seq;
    logic [NumberW-1:0]     number;
  } skip_t;

  typedef enum logic {
    StRun,
    StAbort
  } state_e;

  state_e state_q;
  logic flush;
  logic run_q;

  // Opacity query
  logic opq_ready;
  logic opq_valid;
  block_cmd_t opq_cmd;
  logic [OpqEntryW-1:0] opq_entry;
  logic [Slots-1:0] opq_skip;
  logic opq_idle;
  logic skip_push;
  logic skip_push_ready;
  logic skip_valid;
  skip_t skip_head;
  logic skip_pop;
  logic opaque_skip;
  logic [$clog2(SkipDepth+1)-1:0] skip_count;
  logic [NumberW-1:0] sent_blocks_q;
  logic [NumberW-1:0] taken_blocks_q;
  logic signed [NumberW-1:0] lead;
  logic hold;
  logic walk_valid;

  // Address generation
  logic addr_ready_cmd;
  logic addr_valid;
  logic addr_ready;
  vf_req_t addr_req;
  logic addr_idle;

  // Bitmap lookup
  logic map_valid;
  logic map_ready;
  vf_req_t map_req;
  logic map_empty;
  logic map_error;
  neighbours_t map_near;
  logic map_ar_valid;
  logic map_ar_ready;
  logic map_ar_drop;
  axi_addr_t map_ar_addr;
  axi_id_t map_ar_id;
  logic [Ids-1:0] map_busy;
  logic map_r_valid;
  logic map_r_own;
  logic [1:0] map_axi_errors;
  logic [31:0] map_axi_err_index;
  logic map_idle;

  // Reorder buffers
  logic [Ports-1:0] alloc_valid;
  logic [Ports-1:0] alloc_ready;
  logic [BeatW-1:0] alloc_len;
  logic [Ports-1:0][Ids-1:0] rob_busy;
  axi_id_t [Ports-1:0] rob_next_id;
  logic [Ports-1:0][Ids-1:0] rob_reserved;
  logic [Ports-1:0] rob_ar_valid;
  logic [Ports-1:0] rob_ar_ready;
  logic [Ports-1:0] rob_ar_drop;
  axi_addr_t [Ports-1:0] rob_ar_addr;
  axi_id_t [Ports-1:0] rob_ar_id;
  logic [Ports-1:0][BeatW-1:0] rob_ar_len;
  logic [Ports-1:0] rob_r_ready;
  logic [Ports-1:0] rob_r_valid;
  axi_rsp_t [Ports-1:0] rsp;
  logic [Ports-1:0] beat_valid;
  logic [Ports-1:0] beat_ready;
  axi_data_t [Ports-1:0] beat_data;
  logic [Ports-1:0] beat_last;
  logic [Ports-1:0] beat_poison;
  logic [Ports-1:0][TagW-1:0] beat_tag;
  logic [Ports-1:0] rob_axi_err;
  logic [Ports-1:0][31:0] rob_axi_err_index;
  logic [Ports-1:0][OutstandingW-1:0] rob_outstanding;
  logic [Ports-1:0][CountW-1:0] rob_count;
  logic [Ports-1:0] rob_idle;

  // Brick assembly
  logic [Ports-1:0] packed_valid;
  logic [Ports-1:0] packed_ready;
  logic [Ports-1:0][BRICK_VOX-1:0][VOXEL_W-1:0] packed_voxels;
  logic [Ports-1:0] packed_poison;

  // Request order
  logic order_push_valid;
  logic order_push_ready;
  order_t order_in;
  logic order_valid;
  logic order_pop;
  order_t order_out;
  logic [$clog2(OrderDepth+1)-1:0] order_count;
  logic no_fetch;
  logic head_ready;
  logic load;

  // Port 0 read address arbitration
  logic ar0_valid;
  logic ar0_ready;
  logic ar0_from_map;
  logic ar0_lock_q;
  logic ar0_lock_map_q;

  logic out_valid_q;
  fetch_brick_t out_q;
  logic abort_done_q;
  logic drained;
  logic unused_fields;

  assign flush  = state_q == StAbort || abort_i;
  assign rsp[0] = vox0_rsp_i;
  assign rsp[1] = vox1_rsp_i;

  // Ask the compositor whether the block's rays are all opaque
  mvr_vf_opq #(
      .CFG(CFG)
  ) u_opq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush),
      .job_cfg_i       (job_cfg_i),
      .cmd_valid_i     (cmd_valid_i && run_q && !flush),
      .cmd_ready_o     (opq_ready),
      .cmd_i           (cmd_i),
      .out_valid_o     (opq_valid),
      .out_ready_i     (addr_ready_cmd && skip_push_ready),
      .out_o           (opq_cmd),
      .out_entry_o     (opq_entry),
      .disp_entry_i    (skip_head.entry),
      .disp_skip_o     (opq_skip),
      .disp_done_i     (skip_pop && skip_head.stoppable),
      .query_valid_o   (opq_query_valid_o),
      .query_ready_i   (opq_query_ready_i),
      .query_v_o       (opq_query_v_o),
      .query_seq_o     (opq_query_seq_o),
      .rsp_valid_i     (opq_rsp_valid_i),
      .rsp_rays_i      (opq_rsp_rays_i),
      .idle_o          (opq_idle)
  );

  // Accept and drop commands while aborting
  mvr_vf_addr u_addr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush),
      .job_cfg_i  (job_cfg_i),
      .cmd_valid_i(opq_valid && skip_push_ready),
      .cmd_ready_o(addr_ready_cmd),
      .cmd_i      (opq_cmd),
      .req_valid_o(addr_valid),
      .req_ready_i(addr_ready),
      .req_o      (addr_req),
      .idle_o     (addr_idle)
  );

  assign cmd_ready_o = run_q && (flush || opq_ready);

  // Keep each walked block's skip decision until its own bricks leave the bitmap lookup
  assign skip_push = opq_valid && skip_push_ready && addr_ready_cmd && !opq_cmd.flush &&
      !opq_cmd.empty;
  assign skip_pop = map_valid && map_ready && map_req.last;

  mvr_fifo #(
      .T    (skip_t),
      .DEPTH(SkipDepth)
  ) u_skip (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(skip_push && !flush),
      .push_ready_o(skip_push_ready),
      .push_data_i ('{
          first: opq_cmd.bx_first,
          entry: opq_entry,
          stoppable: job_cfg_i.desc.term_skip && job_cfg_i.desc.mode == MODE_COMPOSITE,
          strip_seq: opq_cmd.strip_seq,
          number: sent_blocks_q
      }),
      .pop_valid_o (skip_valid),
      .pop_ready_i (skip_pop || (flush && skip_valid)),
      .pop_data_o  (skip_head),
      .count_o     (skip_count)
  );

  // Read the brick's skip bit by its place in the window, when its bricks are sent
  // The bits are padded to a power of two, so that no place reads past them. A stopped
  // strip skips the rest of its bricks here.
  logic [2**SlotW-1:0] opq_skip_padded;

  assign opq_skip_padded = (2 ** SlotW)'(opq_skip);
  assign opaque_skip = skip_valid && skip_head.stoppable &&
      (opq_skip_padded[SlotW'(map_req.pos.px - skip_head.first)] ||
       (opq_strip_done_i && opq_strip_done_seq_i == skip_head.strip_seq));

  // Number the blocks that leave the query and those the slice buffer takes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_blocks_q  <= '0;
      taken_blocks_q <= '0;
    end else if (flush) begin
      sent_blocks_q  <= '0;
      taken_blocks_q <= '0;
    end else begin
      if (opq_valid && addr_ready_cmd && skip_push_ready) sent_blocks_q <= sent_blocks_q + 1'b1;
      if (sb_take_i) taken_blocks_q <= taken_blocks_q + 1'b1;
    end
  end

  // Hold a brick read of an opacity job while its block lies LEAD_BLOCKS after the slice
  // buffer's last block and a window of bricks waits for the slice buffer
  // Without it the walk runs the order queue's depth ahead of the issue stage, and its
  // decisions are that much older. The window of bricks left keeps the slice buffer fed.
  // The hold yields for the rest of a strip in which the issue stage, leaving groups out,
  // has waited for bricks, because it then takes blocks faster than the lead can feed.
  assign lead = NumberW'(skip_head.number - taken_blocks_q);
  assign hold = !flush && skip_valid && skip_head.stoppable && !map_empty && !map_error &&
      !opaque_skip && !hold_yield_i && lead >= $signed(NumberW'(LEAD_BLOCKS)) &&
      32'(order_count) >= Slots;

  // Look up occupancy
  mvr_vf_bmp u_bmp (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .job_cfg_i      (job_cfg_i),
      .in_valid_i     (addr_valid),
      .in_ready_o     (addr_ready),
      .in_i           (addr_req),
      .out_valid_o    (map_valid),
      .out_ready_i    (map_ready),
      .out_o          (map_req),
      .out_empty_o    (map_empty),
      .out_error_o    (map_error),
      .out_near_o     (map_near),
      .ar_valid_o     (map_ar_valid),
      .ar_ready_i     (map_ar_ready),
      .ar_drop_i      (map_ar_drop),
      .ar_addr_o      (map_ar_addr),
      .ar_id_o        (map_ar_id),
      .id_used_i      (rob_busy[0]),
      .id_next_i      (rob_next_id[0]),
      .id_busy_o      (map_busy),
      .r_valid_i      (map_r_valid),
      .r_id_i         (vox0_rsp_i.r.id),
      .r_data_i       (vox0_rsp_i.r.data),
      .r_err_i        (vox0_rsp_i.r.resp[1]),
      .r_last_i       (vox0_rsp_i.r.last),
      .axi_errors_o   (map_axi_errors),
      .axi_err_index_o(map_axi_err_index),
      .ecc_o          (map_ecc_o),
      .idle_o         (map_idle)
  );

  // Dispatch each brick to its port or straight to the order queue
  // A skipped brick's neighbours cannot skip more samples than the brick itself, so
  // only a brick that is not skipped carries them.
  assign no_fetch = map_empty || map_error || opaque_skip;
  assign alloc_len = job_cfg_i.desc.format == FMT_U8 ? BeatW'(3) : BeatW'(7);
  assign walk_valid = map_valid && !hold;
  assign map_ready = walk_valid && order_push_ready && (no_fetch || alloc_ready[map_req.port]);
  assign order_push_valid = walk_valid && (no_fetch || alloc_ready[map_req.port]);
  assign alloc_valid[0] = walk_valid && !no_fetch && !map_req.port && order_push_ready;
  assign alloc_valid[1] = walk_valid && !no_fetch && map_req.port && order_push_ready;
  assign order_in = '{
          pos: map_req.pos,
          near_empty: map_empty || opaque_skip ? '0 : map_near,
          source: no_fetch ? SrcNone : (map_req.port ? SrcPort1 : SrcPort0),
          skipped: map_empty || opaque_skip,
          poisoned: map_error
      };

  assign rob_reserved[0] = map_busy;
  assign rob_reserved[1] = '0;

  // Steer port 0 beats by ID
  // A beat on the ID of a line read whose address waits is sent to the reorder buffer, which
  // does not own the ID and drops the beat as a stray one.
  assign map_r_own = map_busy[vox0_rsp_i.r.id] &&
      !(map_ar_valid && map_ar_id == vox0_rsp_i.r.id);
  assign rob_r_valid[0] = vox0_req_o.r_ready && vox0_rsp_i.r_valid && !map_r_own;
  assign rob_r_valid[1] = vox1_req_o.r_ready && vox1_rsp_i.r_valid;
  assign map_r_valid = vox0_req_o.r_ready && vox0_rsp_i.r_valid && map_r_own;

  for (genvar port = 0; port < Ports; port++) begin : g_port
    mvr_vf_rob #(
        .CFG          (CFG),
        .ARRAY_ID     (ARR_ROB),
        .ECC_INDEX_TAG(4'(port))
    ) u_rob (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .flush_i        (flush),
        .alloc_valid_i  (alloc_valid[port]),
        .alloc_ready_o  (alloc_ready[port]),
        .alloc_addr_i   (map_req.addr),
        .alloc_len_i    (alloc_len),
        .id_reserved_i  (rob_reserved[port]),
        .id_busy_o      (rob_busy[port]),
        .next_id_o      (rob_next_id[port]),
        .ar_valid_o     (rob_ar_valid[port]),
        .ar_ready_i     (rob_ar_ready[port]),
        .ar_drop_i      (rob_ar_drop[port]),
        .ar_addr_o      (rob_ar_addr[port]),
        .ar_id_o        (rob_ar_id[port]),
        .ar_len_o       (rob_ar_len[port]),
        .r_ready_o      (rob_r_ready[port]),
        .r_valid_i      (rob_r_valid[port]),
        .r_id_i         (rsp[port].r.id),
        .r_data_i       (rsp[port].r.data),
        .r_err_i        (rsp[port].r.resp[1]),
        .r_last_i       (rsp[port].r.last),
        .out_valid_o    (beat_valid[port]),
        .out_ready_i    (beat_ready[port]),
        .out_data_o     (beat_data[port]),
        .out_last_o     (beat_last[port]),
        .out_poison_o   (beat_poison[port]),
        .out_tag_o      (beat_tag[port]),
        .axi_err_o      (rob_axi_err[port]),
        .axi_err_index_o(rob_axi_err_index[port]),
        .axi_stray_o    (axi_stray_o[port]),
        .ecc_event_o    (rob_ecc_o[port]),
        .outstanding_o  (rob_outstanding[port]),
        .count_o        (rob_count[port]),
        .idle_o         (rob_idle[port])
    );

    mvr_vf_pack u_pack (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .flush_i       (flush),
        .format_i      (job_cfg_i.desc.format),
        .beat_valid_i  (beat_valid[port]),
        .beat_ready_o  (beat_ready[port]),
        .beat_data_i   (beat_data[port]),
        .beat_last_i   (beat_last[port]),
        .beat_poison_i (beat_poison[port]),
        .brick_valid_o (packed_valid[port]),
        .brick_ready_i (packed_ready[port]),
        .brick_voxels_o(packed_voxels[port]),
        .brick_poison_o(packed_poison[port])
    );
  end

  // Keep request order across both ports
  mvr_fifo #(
      .T    (order_t),
      .DEPTH(OrderDepth)
  ) u_order (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(order_push_valid),
      .push_ready_o(order_push_ready),
      .push_data_i (order_in),
      .pop_valid_o (order_valid),
      .pop_ready_i (order_pop),
      .pop_data_o  (order_out),
      .count_o     (order_count)
  );

  always_comb begin
    case (order_out.source)
      SrcPort0: head_ready = packed_valid[0];
      SrcPort1: head_ready = packed_valid[1];
      default:  head_ready = 1'b1;
    endcase
  end

  assign load = !flush && order_valid && head_ready && (!out_valid_q || brick_ready_i);
  assign order_pop = load || (flush && order_valid);
  assign packed_ready[0] = load && order_out.source == SrcPort0;
  assign packed_ready[1] = load && order_out.source == SrcPort1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush) begin
      out_valid_q <= 1'b0;
    end else if (load) begin
      out_valid_q <= 1'b1;
    end else if (brick_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      out_q.pos <= order_out.pos;
      out_q.peek <= 1'b0;
      out_q.neighbour <= NEIGHBOUR_SELF;
      out_q.near_empty <= order_out.near_empty;
      out_q.skipped <= order_out.skipped;
      case (order_out.source)
        SrcPort0: begin
          out_q.poisoned <= packed_poison[0];
          out_q.voxels   <= packed_voxels[0];
        end
        SrcPort1: begin
          out_q.poisoned <= packed_poison[1];
          out_q.voxels   <= packed_voxels[1];
        end
        default: begin
          out_q.poisoned <= order_out.poisoned;
          out_q.voxels   <= '0;
        end
      endcase
    end
  end

  assign brick_valid_o = out_valid_q;
  assign brick_o = out_q;

  // Share port 0 between line reads and bricks
  // The grant holds while an address waits, so the channel never changes
  // under a valid request.
  // From the cycle of an abort only an address already waiting on the port goes out. One
  // that waited behind the other source's grant is dropped by its source.
  assign map_ar_drop = flush && map_ar_valid && !(ar0_lock_q && ar0_lock_map_q);
  assign rob_ar_drop[0] = flush && rob_ar_valid[0] && !(ar0_lock_q && !ar0_lock_map_q);
  assign rob_ar_drop[1] = 1'b0;
  assign ar0_from_map = ar0_lock_q ? ar0_lock_map_q : map_ar_valid;
  assign ar0_valid = ar0_from_map ? map_ar_valid && !map_ar_drop :
      rob_ar_valid[0] && !rob_ar_drop[0];
  assign ar0_ready = run_q && vox0_rsp_i.ar_ready;
  assign map_ar_ready = ar0_from_map && ar0_valid && ar0_ready;
  assign rob_ar_ready[0] = !ar0_from_map && ar0_valid && ar0_ready;
  assign rob_ar_ready[1] = run_q && vox1_rsp_i.ar_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar0_lock_q     <= 1'b0;
      ar0_lock_map_q <= 1'b0;
    end else begin
      ar0_lock_q     <= ar0_valid && !ar0_ready;
      ar0_lock_map_q <= ar0_from_map;
    end
  end

  // Drive the managers
  always_comb begin
    vox0_req_o = '0;
    vox0_req_o.ar_valid = run_q && ar0_valid;
    vox0_req_o.ar.id = ar0_from_map ? map_ar_id : rob_ar_id[0];
    vox0_req_o.ar.addr = ar0_from_map ? map_ar_addr : rob_ar_addr[0];
    vox0_req_o.ar.len = ar0_from_map ? '0 : AXI_LEN_W'(rob_ar_len[0]);
    vox0_req_o.ar.size = 3'd4;
    vox0_req_o.ar.burst = AXI_BURST_INCR;
    vox0_req_o.r_ready = run_q && rob_r_ready[0];
    vox0_req_o.b_ready = run_q;

    vox1_req_o = '0;
    vox1_req_o.ar_valid = run_q && rob_ar_valid[1];
    vox1_req_o.ar.id = rob_ar_id[1];
    vox1_req_o.ar.addr = rob_ar_addr[1];
    vox1_req_o.ar.len = AXI_LEN_W'(rob_ar_len[1]);
    vox1_req_o.ar.size = 3'd4;
    vox1_req_o.ar.burst = AXI_BURST_INCR;
    vox1_req_o.r_ready = run_q && rob_r_ready[1];
    vox1_req_o.b_ready = run_q;
  end

  // Time each port from its last handshake
  // Leave out the ID of an address that still waits, because a burst is outstanding only
  // from its handshake. The port's own valid covers the wait.
  logic [Ports-1:0][Ids-1:0] issued_ids;
  logic [Ports-1:0] port_busy;
  logic [Ports-1:0] port_handshake;

  always_comb begin
    issued_ids[0] = map_busy | rob_busy[0];
    issued_ids[1] = rob_busy[1];
    if (map_ar_valid) issued_ids[0][map_ar_id] = 1'b0;
    for (int unsigned port = 0; port < Ports; port++) begin
      if (rob_ar_valid[port]) issued_ids[port][rob_ar_id[port]] = 1'b0;
    end
  end

  assign port_busy[0] = vox0_req_o.ar_valid || issued_ids[0] != '0;
  assign port_busy[1] = vox1_req_o.ar_valid || issued_ids[1] != '0;
  assign port_handshake[0] = (vox0_req_o.ar_valid && vox0_rsp_i.ar_ready) ||
      (vox0_req_o.r_ready && vox0_rsp_i.r_valid);
  assign port_handshake[1] = (vox1_req_o.ar_valid && vox1_rsp_i.ar_ready) ||
      (vox1_req_o.r_ready && vox1_rsp_i.r_valid);

  for (genvar port = 0; port < Ports; port++) begin : g_timer
    mvr_rsp_timer u_timer (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .handshake_i  (port_handshake[port]),
        .busy_i       (port_busy[port]),
        .rsp_timeout_i(rsp_timeout_i),
        .timeout_o    (fatal_o[port])
    );
  end

  // Report erroring beats to the RAS
  always_comb begin
    axi_err_o[0] = '0;
    axi_err_o[0].array_id = ARR_AXI_VOX0;
    axi_err_o[0].uncorrected = ecc_count_t'(rob_axi_err[0]) + ecc_count_t'(map_axi_errors);
    axi_err_o[0].index = map_axi_errors != '0 ? map_axi_err_index : rob_axi_err_index[0];
    axi_err_o[1] = '0;
    axi_err_o[1].array_id = ARR_AXI_VOX1;
    axi_err_o[1].uncorrected = ecc_count_t'(rob_axi_err[1]);
    axi_err_o[1].index = rob_axi_err_index[1];
  end

  // Tags and block flags are for checks only
  assign unused_fields = ^{beat_tag, map_req.map_bit, map_req.first, rob_next_id[1],
                          skip_count, map_req.stride_y, map_req.stride_z, map_req.near_valid,
                          map_req.fresh};

  // Abort and drain
  assign drained = opq_idle && addr_idle && map_idle && (&rob_idle) && !order_valid &&
      !(|packed_valid) && !skip_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q        <= 1'b0;
      state_q      <= StRun;
      abort_done_q <= 1'b0;
    end else begin
      run_q        <= 1'b1;
      abort_done_q <= 1'b0;
      if (state_q == StRun && abort_i) begin
        state_q <= StAbort;
      end else if (state_q == StAbort && drained) begin
        state_q      <= StRun;
        abort_done_q <= 1'b1;
      end
    end
  end

  assign abort_done_o = abort_done_q;
  assign idle_o = state_q == StRun && drained && !out_valid_q && !cmd_valid_i;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush) map_valid |-> skip_valid)
  else $error("brick or lookup without the skip decision of its block");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush) map_valid |->
                   map_req.pos.px >= skip_head.first &&
                   32'(map_req.pos.px - skip_head.first) < Slots)
  else $error("brick outside its block's window");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rob_axi_err[0] && map_axi_errors != '0))
  else $error("two error events on port 0 in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (map_ar_valid && rob_ar_valid[0]) |-> map_ar_id != rob_ar_id[0])
  else $error("line read and brick share an ID");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (map_busy & rob_busy[0]) == '0)
  else $error("ID in flight twice on port 0");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush) order_count >= ($clog2(
      OrderDepth + 1
  ))'(rob_count[0]) + ($clog2(
      OrderDepth + 1
  ))'(rob_count[1]))
  else $error("reorder buffer entry without its place in the order queue");

  for (genvar port = 0; port < Ports; port++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rob_outstanding[port] <= OutstandingW'(CFG.vox_outstanding))
    else $error("too many bursts outstanding on one port");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vox0_req_o.ar_valid && !vox0_rsp_i.ar_ready |=> vox0_req_o.ar_valid && $stable(
      vox0_req_o.ar
  ))
  else $error("port 0 read address changed before acceptance");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      vox1_req_o.ar_valid && !vox1_rsp_i.ar_ready |=> vox1_req_o.ar_valid && $stable(
      vox1_req_o.ar
  ))
  else $error("port 1 read address changed before acceptance");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      flush
  ) |-> !vox0_req_o.ar_valid || $past(
      vox0_req_o.ar_valid && !vox0_rsp_i.ar_ready
  ))
  else $error("port 0 read address issued during an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      flush
  ) |-> !vox1_req_o.ar_valid || $past(
      vox1_req_o.ar_valid && !vox1_rsp_i.ar_ready
  ))
  else $error("port 1 read address issued during an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush || abort_i)
      brick_valid_o && !brick_ready_i |=> brick_valid_o && $stable(
      brick_o
  ))
  else $error("brick changed before acceptance");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
      cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("block command withdrawn before acceptance");

  // Count the cycles of a flush
  int unsigned flush_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_cycles <= 0;
    else if (!flush) flush_cycles <= 0;
    else flush_cycles <= flush_cycles + 1;
  end

  // Empty the queues one entry a cycle during a flush, also the abort proof's invariants
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush && skip_count != '0 |->
                   32'(skip_count) + flush_cycles <= SkipDepth)
  else $error("skip decisions left late in a flush");

  assert property (@(posedge clk_i) disable iff (!rst_ni) flush && order_count != '0 |->
                   32'(order_count) + flush_cycles <= OrderDepth)
  else $error("request order left late in a flush");

  assert property (@(posedge clk_i) disable iff (!rst_ni) flush && $past(
      flush
  ) |-> packed_valid == '0)
  else $error("packed brick left after the first cycle of a flush");
`endif

endmodule
