// Compositor strip queue and base-plane side

module mvr_co_strips #(
    parameter  mvr_pkg::cfg_t CFG        = mvr_pkg::CFG_DEFAULT,
    parameter  type           axi_req_t  = mvr_pkg::axi_req_t,
    parameter  type           axi_rsp_t  = mvr_pkg::axi_rsp_t,
    parameter  int unsigned   STAGE_DATA = 4,
    localparam int unsigned   ROW_W      = $clog2(2 * CFG.max_dim),
    localparam int unsigned   GROUPS     = CFG.strip_w / CFG.npipe,
    localparam int unsigned   WORD_W     = GROUPS * 4 * mvr_pkg::ACC_W
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  mvr_pkg::job_cfg_t                               job_i,
    input  logic                                            job_start_i,
    input  logic                                            abort_i,
    output logic                                            aborting_o,
    // Strip descriptors
    input  logic                                            desc_valid_i,
    output logic                                            desc_ready_o,
    input  mvr_pkg::strip_desc_t                            desc_i,
    // Strip and job end tokens leaving the lanes
    input  logic                                            strip_end_i,
    input  logic                                            job_end_i,
    input  logic                 [               ROW_W-1:0] end_row_i,
    input  mvr_pkg::bp_coord_t                              end_u0_i,
    input  logic                 [mvr_pkg::STRIP_SEQ_W-1:0] end_seq_i,
    // Drain reads of the accumulator banks
    output logic                                            drain_wanted_o,
    input  logic                                            drain_read_i,
    output logic                 [               ROW_W-1:0] drain_row_o,
    output logic                                            drain_unwritten_o,
    output logic                 [               ROW_W-1:0] lookup_row_o,
    input  logic                 [              GROUPS-1:0] lookup_fresh_i,
    output logic                                            drain_bank_o,
    output logic                 [              GROUPS-1:0] drain_fresh_o,
    input  logic                 [              WORD_W-1:0] drain_word_i     [CFG.npipe],
    output logic                                            row_freed_o,
    output logic                 [               ROW_W-1:0] freed_row_o,
    // Loaded rows
    output logic                                            load_valid_o,
    output logic                 [  mvr_pkg::ACC_ROW_W-1:0] load_position_o,
    output logic                 [      CFG.strip_w*64-1:0] load_pixels_o,
    input  logic                                            load_go_i,
    output logic                                            load_poison_o,
    // Accumulator ring
    output logic                 [  mvr_pkg::ACC_ROW_W-1:0] rows_ready_o,
    // Base-plane writes
    output axi_req_t                                        bp_req_o,
    input  axi_rsp_t                                        bp_rsp_i,
    output logic                                            bp_writes_done_o,
    output logic                 [                    31:0] bp_signature_o,
    output logic                                            bp_axi_error_o,
    // Partial-result reads
    output axi_req_t                                        part_req_o,
    input  axi_rsp_t                                        part_rsp_i,
    output mvr_pkg::ecc_event_t                             part_evt_o,
    output logic                                            abort_done_o,
    input  logic                                            events_idle_i
);

  import mvr_pkg::*;

  localparam int unsigned Npipe = CFG.npipe;
  localparam int unsigned StripW = CFG.strip_w;
  localparam int unsigned Groups = GROUPS;
  localparam int unsigned RingRows = 2 * CFG.max_dim;
  localparam int unsigned RayW = 4 * ACC_W;
  localparam int unsigned StripDepth = 8;
  localparam int unsigned StData = STAGE_DATA;

  typedef logic [ROW_W-1:0] row_t;
  typedef logic [Groups-1:0] groups_t;

  typedef struct packed {
    row_t      row;
    bp_coord_t u0;
    bp_coord_t last;
    logic      tracked;
    logic      live;
  } strip_t;

  logic aborting_q;
  logic flush;
  row_t drain_row;
  logic drain_unwritten;
  logic drain_wanted;
  logic row_freed;
  row_t freed_row;
  groups_t drain_fresh_q[1:StData];
  logic [BP_COORD_W-1:0] drain_v_q;
  logic drain_busy_q;
  row_t drain_row_q[1:StData];
  logic [StData:1] drain_live_q;
  logic [StData:1] drain_first_q;
  bp_coord_t drain_u0_q[1:StData];

  assign flush = abort_i || aborting_q;


  logic strip_push;
  logic strip_ready;
  logic strip_valid;
  logic strip_valid_q;
  groups_t drain_fresh;
  strip_t strip_head;
  logic strip_pop;
  logic [$clog2(StripDepth+1)-1:0] strip_count;
  logic row_ready;
  logic drain_idle;
  logic [StripW*64-1:0] row_pixels;
  logic [ACC_ROW_W-1:0] free_count_q;
  logic job_end_q;
  logic [31:0] signature;
  logic strip_tracked;
  strip_desc_t end_desc;
  logic end_valid;
  axi_addr_t head_line;
  axi_addr_t writer_base_q;
  logic clear_valid;
  logic clear_take;
  logic clear_first;
  bp_coord_t clear_u0;
  logic clear_done;
  logic load_hold;
  logic load_idle;
  logic [ACC_ROW_W-1:0] loaded;
  logic [31:0] load_signature;
  logic unloaded;
  logic [ACC_ROW_W-1:0] loaded_ahead;
  logic skip_go;
  logic drain_pending;
  strip_t strip_in;

  assign strip_push = strip_end_i && !flush;

  // Pair the strip end with its descriptor, which gives a partial strip's rows
  assign strip_tracked = end_valid && end_desc.strip_seq == end_seq_i;

  always_comb begin
    strip_in = '{
        row: end_row_i,
        u0: end_u0_i,
        last: job_i.setup.bp_height - 1'b1,
        tracked: strip_tracked,
        live: 1'b1
    };
    if (strip_tracked && end_desc.partial) begin
      strip_in.row  = row_t'(end_desc.acc_row_first);
      strip_in.u0   = end_desc.u_first;
      strip_in.last = end_desc.v_last - end_desc.v_first;
      strip_in.live = end_desc.live;
    end
  end

  mvr_fifo #(
      .T    (strip_t),
      .DEPTH(StripDepth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(strip_push),
      .push_ready_o(strip_ready),
      .push_data_i (strip_in),
      .pop_valid_o (strip_valid),
      .pop_ready_i (strip_pop || (flush && strip_valid)),
      .pop_data_o  (strip_head),
      .count_o     (strip_count)
  );

  // Find the next row to drain and its fresh bits one cycle ahead
  // A drain read keeps the drain busy for longer than that, and the head of the strip queue
  // must be valid for two cycles, so the registered row is never stale when it is read. A
  // finished strip's rows take no more writes, so their fresh bits hold.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) strip_valid_q <= 1'b0;
    else strip_valid_q <= strip_valid && !flush;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_row   <= '0;
      drain_fresh <= '1;
    end else begin
      drain_row   <= strip_head.row + row_t'(drain_v_q);
      drain_fresh <= lookup_fresh_i;
    end
  end

  // A partial strip's row drains only once it is loaded, and never past a waiting load
  assign unloaded = job_i.desc.supervolume && free_count_q == loaded;
  assign drain_unwritten = drain_fresh == '1;
  assign drain_wanted = strip_valid && strip_valid_q && strip_head.live && !drain_busy_q &&
      row_ready && !aborting_q && !load_hold && !unloaded;

  // Tell the loader whether the writer has a loaded row to write
  assign drain_pending = strip_valid && strip_valid_q && strip_head.live && !unloaded;

  // Give back a strip that was never live in one step, once the loader has passed it
  // Its rows were neither loaded nor written, so they are still fresh and not opaque.
  assign loaded_ahead = loaded - free_count_q;
  assign skip_go = strip_valid && strip_valid_q && !strip_head.live && !drain_busy_q && !flush &&
      loaded_ahead > ACC_ROW_W'(strip_head.last);

  assign strip_pop = drain_read_i && drain_v_q == strip_head.last || skip_go;

  // Give the writer the first line of the strip being drained, or the base for the clear
  // The value is set well ahead of the strip's first row and held until the next strip, so
  // the writer may register it.
  always_ff @(posedge clk_i) begin
    if (job_start_i) writer_base_q <= job_i.desc.bp_base;
    else if (drain_read_i && drain_v_q == '0) begin
      writer_base_q <= strip_head.tracked ? head_line : job_i.desc.bp_base;
    end
  end

  // Read one row at a time, then free it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_v_q     <= '0;
      drain_busy_q  <= 1'b0;
      drain_live_q  <= '0;
      drain_first_q <= '0;
    end else begin
      drain_live_q  <= {drain_live_q[StData-1:1], drain_read_i};
      drain_first_q <= {drain_first_q[StData-1:1], drain_v_q == '0};
      if (flush) begin
        drain_v_q    <= '0;
        drain_busy_q <= 1'b0;
        drain_live_q <= '0;
      end else begin
        if (drain_read_i) begin
          drain_busy_q <= 1'b1;
          drain_v_q    <= strip_pop ? '0 : drain_v_q + 1'b1;
        end
        if (drain_live_q[StData]) drain_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= StData; stage++) begin
        drain_row_q[stage]   <= '0;
        drain_u0_q[stage]    <= '0;
        drain_fresh_q[stage] <= '1;
      end
    end else begin
      drain_row_q[1] <= drain_row;
      drain_u0_q[1] <= strip_head.u0;
      drain_fresh_q[1] <= drain_fresh;
      for (int unsigned stage = 2; stage <= StData; stage++) begin
        drain_row_q[stage] <= drain_row_q[stage-1];
        drain_u0_q[stage] <= drain_u0_q[stage-1];
        drain_fresh_q[stage] <= drain_fresh_q[stage-1];
      end
    end
  end

  // Rows with no written group are not read and drain as zero
  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        row_pixels[(group*Npipe+lane)*RayW+:RayW] = drain_fresh_q[StData] == '1 ? '0 :
            drain_word_i[lane][group*RayW+:RayW];
      end
    end
  end

  assign row_freed = drain_live_q[StData] && !flush;
  assign freed_row = drain_row_q[StData];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    // The ring is empty after an abort, and the issue stage restarts it at row 0
    if (!rst_ni) free_count_q <= '0;
    else if (abort_i) free_count_q <= '0;
    else if (skip_go) free_count_q <= free_count_q + ACC_ROW_W'(strip_head.last) + 1'b1;
    else if (row_freed) free_count_q <= free_count_q + 1'b1;
  end

  // Offer a supervolume job's rows as they are loaded rather than as they drain
  assign rows_ready_o = job_i.desc.supervolume ? loaded : free_count_q + ACC_ROW_W'(RingRows);

  // Feed clear rows to the writer ahead of any drained row
  assign clear_take   = clear_valid && row_ready && !row_freed;

  mvr_co_load #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_load (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_i           (job_i),
      .job_start_i     (job_start_i),
      .abort_i         (abort_i),
      .desc_valid_i    (desc_valid_i),
      .desc_ready_o    (desc_ready_o),
      .desc_i          (desc_i),
      .clear_valid_o   (clear_valid),
      .clear_take_i    (clear_take),
      .clear_first_o   (clear_first),
      .clear_u0_o      (clear_u0),
      .clear_done_o    (clear_done),
      .writes_idle_i   (drain_idle && !drain_busy_q),
      .writer_pending_i(drain_pending),
      .drained_i       (free_count_q),
      .hold_drain_o    (load_hold),
      .end_valid_o     (end_valid),
      .end_desc_o      (end_desc),
      .end_take_i      (strip_push && strip_tracked),
      .head_line_o     (head_line),
      .close_i         (strip_pop && strip_head.tracked),
      .row_valid_o     (load_valid_o),
      .row_o           (load_position_o),
      .row_pixels_o    (load_pixels_o),
      .row_ack_i       (load_go_i),
      .loaded_o        (loaded),
      .part_req_o      (part_req_o),
      .part_rsp_i      (part_rsp_i),
      .signature_o     (load_signature),
      .evt_o           (part_evt_o),
      .poison_o        (load_poison_o),
      .idle_o          (load_idle)
  );

  mvr_co_drain #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_drain (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bp_base_i   (writer_base_q),
      .bp_pitch_i  (job_i.desc.bp_pitch),
      .bp_width_i  (job_i.setup.bp_width),
      .job_start_i (job_start_i),
      .abort_i     (abort_i),
      .row_valid_i (row_freed || clear_take),
      .row_ready_o (row_ready),
      .row_first_i (row_freed ? drain_first_q[StData] : clear_first),
      .row_u0_i    (row_freed ? drain_u0_q[StData] : clear_u0),
      .row_pixels_i(row_freed ? row_pixels : '0),
      .bp_req_o    (bp_req_o),
      .bp_rsp_i    (bp_rsp_i),
      .idle_o      (drain_idle),
      .signature_o (signature),
      .axi_error_o (bp_axi_error_o)
  );

  // Report the job's writes once all have their responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_end_q        <= 1'b0;
      aborting_q       <= 1'b0;
      bp_writes_done_o <= 1'b0;
      abort_done_o     <= 1'b0;
      bp_signature_o   <= '0;
    end else begin
      bp_writes_done_o <= 1'b0;
      abort_done_o     <= 1'b0;
      if (abort_i) begin
        aborting_q <= 1'b1;
        job_end_q  <= 1'b0;
      end else if (aborting_q) begin
        if (drain_idle && !drain_busy_q && load_idle && events_idle_i) begin
          aborting_q   <= 1'b0;
          abort_done_o <= 1'b1;
        end
      end else if (job_start_i) begin
        job_end_q <= 1'b0;
      end else if (job_end_i) begin
        job_end_q <= 1'b1;
      end else if (job_end_q && !strip_valid && !drain_busy_q && drain_idle && load_idle &&
                   clear_done) begin
        job_end_q        <= 1'b0;
        bp_writes_done_o <= 1'b1;
        bp_signature_o   <= signature - load_signature;
      end
    end
  end

  assign aborting_o        = aborting_q;
  assign drain_wanted_o    = drain_wanted;
  assign drain_row_o       = drain_row;
  assign drain_unwritten_o = drain_unwritten;
  assign lookup_row_o      = strip_head.row + row_t'(drain_v_q);
  assign drain_bank_o      = drain_row_q[StData][0];
  assign drain_fresh_o     = drain_fresh_q[StData];
  assign row_freed_o       = row_freed;
  assign freed_row_o       = freed_row;

  logic unused_inputs;
  assign unused_inputs = ^{strip_count, end_desc.strip, end_desc.u_last, end_desc.subvol,
                          job_i.ring_slot};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) strip_push |-> strip_ready)
  else $error("more strips waiting to drain than the queue holds");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      strip_push && job_i.desc.supervolume |-> strip_tracked && end_desc.partial)
  else $error("supervolume strip end without its partial strip descriptor");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_freed |-> freed_row == row_t'(free_count_q))
  else $error("drained row %0d is not the oldest allocated row", freed_row);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      skip_go |-> !row_freed && strip_head.row == row_t'(free_count_q) && drain_v_q == '0 &&
      job_i.desc.supervolume)
  else $error("strip given back out of ring order");
`endif

endmodule
