// Partial-result clear and load

module mvr_co_load #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  mvr_pkg::job_cfg_t                             job_i,
    input  logic                                          job_start_i,
    input  logic                                          abort_i,
    // Strip descriptors from the issue stage
    input  logic                                          desc_valid_i,
    output logic                                          desc_ready_o,
    input  mvr_pkg::strip_desc_t                          desc_i,
    // Clear rows for the base-plane writer
    output logic                                          clear_valid_o,
    input  logic                                          clear_take_i,
    output logic                                          clear_first_o,
    output mvr_pkg::bp_coord_t                            clear_u0_o,
    output logic                                          clear_done_o,
    // Writer and drain state
    input  logic                                          writes_idle_i,
    input  logic                                          writer_pending_i,
    input  logic                 [mvr_pkg::ACC_ROW_W-1:0] drained_i,
    output logic                                          hold_drain_o,
    // Strip end pairing and close
    output logic                                          end_valid_o,
    output mvr_pkg::strip_desc_t                          end_desc_o,
    input  logic                                          end_take_i,
    output mvr_pkg::axi_addr_t                            head_line_o,
    input  logic                                          close_i,
    // Loaded rows into the accumulator ring
    output logic                                          row_valid_o,
    output logic                 [mvr_pkg::ACC_ROW_W-1:0] row_o,
    output logic                 [    CFG.strip_w*64-1:0] row_pixels_o,
    input  logic                                          row_ack_i,
    output logic                 [mvr_pkg::ACC_ROW_W-1:0] loaded_o,
    // Partial-result reads
    output axi_req_t                                      part_req_o,
    input  axi_rsp_t                                      part_rsp_i,
    output logic                 [                  31:0] signature_o,
    output mvr_pkg::ecc_event_t                           evt_o,
    output logic                                          poison_o,
    output logic                                          idle_o
);

  import mvr_pkg::*;

  localparam int unsigned StripW = CFG.strip_w;
  localparam int unsigned RingRows = 2 * CFG.max_dim;
  localparam int unsigned RowW = $clog2(RingRows);
  localparam int unsigned BeatsMax = StripW / 2;
  localparam int unsigned BeatW = $clog2(BeatsMax + 1);
  localparam int unsigned BeatIndexW = $clog2(BeatsMax);
  localparam int unsigned PixW = $clog2(StripW + 1);
  localparam int unsigned Open = 8;
  localparam int unsigned OpenW = $clog2(Open);
  localparam int unsigned RowsOut = 8;
  localparam int unsigned RowsOutW = $clog2(RowsOut + 1);
  localparam int unsigned WindowRows = 2;
  localparam int unsigned Bursts = 8;
  localparam int unsigned BurstLimit = 6;
  localparam int unsigned BurstW = $clog2(Bursts);
  localparam int unsigned PendW = 4;
  localparam int unsigned PageBeats = 4096 / 16;
  localparam int unsigned MulSteps = BP_COORD_W;
  localparam logic [AXI_ID_W-1:0] ReadId = AXI_ID_W'(3);

  typedef logic [ACC_ROW_W-1:0] count_t;

  typedef struct packed {
    strip_desc_t desc;
    count_t      base;
    axi_addr_t   line;
  } open_t;

  typedef struct packed {
    count_t           position;
    logic [BeatW-1:0] beats;
    logic [PixW-1:0]  cols;
  } row_info_t;

  typedef enum logic [2:0] {
    LdIdle,
    LdMul,
    LdAddr,
    LdLine,
    LdRow
  } load_state_e;

  logic flush;
  logic aborting_q;
  axi_addr_t base_q;
  logic [31:0] pitch_q;
  bp_coord_t width_q;
  bp_coord_t height_q;

  assign flush = abort_i || aborting_q;

  // ---------------------------------------------------------------------
  // Clear
  // ---------------------------------------------------------------------

  logic clear_done;

  mvr_co_clear #(
      .CFG(CFG)
  ) u_clear (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .job_start_i  (job_start_i),
      .supervolume_i(job_i.desc.supervolume),
      .width_i      (width_q),
      .height_i     (height_q),
      .take_i       (clear_take_i),
      .writes_idle_i(writes_idle_i),
      .valid_o      (clear_valid_o),
      .first_o      (clear_first_o),
      .u0_o         (clear_u0_o),
      .done_o       (clear_done)
  );

  assign clear_done_o = clear_done;

  // ---------------------------------------------------------------------
  // Open strips
  // ---------------------------------------------------------------------

  open_t open_q[Open];
  logic [Open-1:0] open_valid_q;
  logic [OpenW-1:0] head_q;
  logic [OpenW-1:0] tail_q;
  logic [OpenW-1:0] end_q;
  logic [OpenW-1:0] load_q;
  logic [OpenW:0] end_count_q;
  logic [OpenW:0] load_count_q;
  logic load_next;
  count_t alloc_q;
  logic desc_fire;
  count_t desc_rows;
  logic line_write;
  axi_addr_t line_value;

  assign desc_ready_o = !open_valid_q[tail_q] && !flush;
  assign desc_fire    = desc_valid_i && desc_ready_o;
  assign desc_rows    = count_t'(desc_i.v_last - desc_i.v_first) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_valid_q <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      end_q        <= '0;
      end_count_q  <= '0;
      load_count_q <= '0;
      alloc_q      <= '0;
    end else if (flush) begin
      open_valid_q <= '0;
      head_q       <= '0;
      tail_q       <= '0;
      end_q        <= '0;
      end_count_q  <= '0;
      load_count_q <= '0;
      alloc_q      <= '0;
    end else begin
      if (job_start_i) alloc_q <= drained_i;

      // Accept a descriptor at the ring position that follows the previous strip
      if (desc_fire) begin
        open_valid_q[tail_q] <= 1'b1;
        open_q[tail_q].desc  <= desc_i;
        open_q[tail_q].base  <= alloc_q;
        open_q[tail_q].line  <= job_i.desc.bp_base;
        tail_q               <= tail_q + 1'b1;
        alloc_q              <= alloc_q + desc_rows;
      end

      if (line_write) open_q[load_q].line <= line_value;

      if (end_take_i) end_q <= end_q + 1'b1;
      end_count_q  <= end_count_q + (OpenW + 1)'(desc_fire) - (OpenW + 1)'(end_take_i);
      load_count_q <= load_count_q + (OpenW + 1)'(desc_fire) - (OpenW + 1)'(load_next);

      if (close_i) begin
        open_valid_q[head_q] <= 1'b0;
        head_q               <= head_q + 1'b1;
      end
    end
  end

  assign end_valid_o = end_count_q != '0;
  assign end_desc_o  = open_q[end_q].desc;
  assign head_line_o = open_q[head_q].line;

  // ---------------------------------------------------------------------
  // Load requests
  // ---------------------------------------------------------------------

  load_state_e state_q;
  open_t current;
  logic [$clog2(MulSteps+1)-1:0] mul_step_q;
  axi_addr_t mul_q;
  bp_coord_t mul_v_q;
  bp_coord_t v_q;
  bp_coord_t v_last_q;
  logic [STRIP_IDX_W-1:0] strip_q;
  count_t position_q;
  axi_addr_t line_q;
  axi_addr_t column_q;
  axi_addr_t burst_addr_q;
  logic [BeatW-1:0] beat_q;
  logic [BeatW-1:0] beats;
  logic [BeatW-1:0] beats_q;
  logic [PixW-1:0] cols;
  logic [PixW-1:0] cols_q;
  logic [BP_COORD_W:0] cols_wide;
  logic [BeatW-1:0] burst_beats;
  logic burst_ends_row;
  logic ar_valid_q;
  axi_addr_t ar_addr_q;
  logic [AXI_LEN_W-1:0] ar_len_q;
  logic ar_fire;
  logic order_blocked;
  logic order_blocked_q;
  logic row_free;
  logic info_room;
  logic burst_room;
  logic row_ready;
  logic issue;
  logic [PendW-1:0] bursts_q;
  logic [PendW-1:0] unstarted_q;
  logic hold_q;
  logic window_q;
  logic window_open;
  logic window_next;
  logic can_issue;
  logic [RowsOutW-1:0] rows_out_q;
  logic row_done;
  logic skip;
  count_t skip_rows;

  // Hold the job's base-plane geometry
  // The copies lag the job by a cycle, which the clear's late start and the load's
  // multiply both cover.
  always_ff @(posedge clk_i) begin
    base_q   <= job_i.desc.bp_base;
    pitch_q  <= job_i.desc.bp_pitch;
    width_q  <= job_i.setup.bp_width;
    height_q <= job_i.setup.bp_height;
  end

  assign current = open_q[load_q];
  assign load_next = !flush && (state_q == LdIdle && load_count_q != '0 && !current.desc.partial ||
      skip || row_done);

  // Clip the strip to the base-plane width
  always_comb begin
    cols_wide = {1'b0, width_q} - {1'b0, current.desc.u_first};
    if (cols_wide >= (BP_COORD_W + 1)'(StripW)) cols = PixW'(StripW);
    else cols = PixW'(cols_wide);
    beats = BeatW'((32'(cols) + 1) >> 1);
  end

  // Size the burst to the row and the 4 KB page
  always_comb begin
    burst_beats = BeatW'(PageBeats - 32'(burst_addr_q[11:4]));
    if (PageBeats - 32'(burst_addr_q[11:4]) > 32'(beats_q - beat_q)) burst_beats = beats_q - beat_q;
  end

  assign burst_ends_row = beat_q + burst_beats == beats_q;

  // Hold a load behind any older open strip of the same index, whose store must land first
  // The flag is registered. It can only fall late, which delays a read by a cycle.
  always_comb begin
    order_blocked = 1'b0;
    for (int unsigned slot = 0; slot < Open; slot++) begin
      if (open_valid_q[slot] && OpenW'(slot - head_q) < OpenW'(load_q - head_q) &&
          open_q[slot].desc.strip == strip_q && open_q[slot].desc.live) begin
        order_blocked = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) order_blocked_q <= 1'b1;
    else order_blocked_q <= order_blocked || state_q != LdRow;
  end

  assign row_free = count_t'(position_q - drained_i) < count_t'(RingRows);
  assign info_room = beat_q != '0 || rows_out_q < RowsOutW'(RowsOut);
  assign burst_room = bursts_q < PendW'(BurstLimit);
  assign can_issue = state_q == LdRow && clear_done && !order_blocked_q && row_free &&
      info_room && burst_room && !aborting_q;
  assign row_ready = can_issue && !ar_valid_q;

  // Every earlier base-plane write must have its response before the read goes out, and
  // the writer must already be held so that it takes no row in the same cycle
  assign issue = row_ready && hold_q && writes_idle_i && !abort_i;

  // Open a read window when few rows are in flight or the writer has nothing to write
  // Each window costs the writer its write responses and the first beat of every read, so
  // the loader gathers as many rows as it has room for and then lets the writer run while
  // their data streams in.
  assign window_open = row_ready && (rows_out_q <= RowsOutW'(WindowRows) || !writer_pending_i);
  assign window_next = !flush && (window_open || window_q && (can_issue || state_q == LdLine));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) window_q <= 1'b0;
    else window_q <= window_next;
  end

  // Keep the writer quiet through the window and until its reads have reached memory
  // Memory shows a read has arrived only by its first beat. The shared manager queues the
  // read, so a write started after it could otherwise reach memory first. The hold is
  // registered to keep the load state off the bank controls.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_q <= 1'b0;
    else hold_q <= window_next || !flush && unstarted_q != '0;
  end

  assign hold_drain_o = hold_q;

  assign ar_fire = ar_valid_q && part_rsp_i.ar_ready;
  assign row_done = issue && burst_ends_row && v_q == v_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= LdIdle;
      load_q       <= '0;
      mul_step_q   <= '0;
      mul_q        <= '0;
      mul_v_q      <= '0;
      v_q          <= '0;
      v_last_q     <= '0;
      strip_q      <= '0;
      position_q   <= '0;
      line_q       <= '0;
      column_q     <= '0;
      burst_addr_q <= '0;
      beat_q       <= '0;
      beats_q      <= '0;
      cols_q       <= '0;
      ar_valid_q   <= 1'b0;
      ar_addr_q    <= '0;
      ar_len_q     <= '0;
    end else begin
      if (ar_fire) ar_valid_q <= 1'b0;

      if (flush) begin
        state_q <= LdIdle;
        load_q  <= '0;
        beat_q  <= '0;
      end else begin
        case (state_q)
          LdIdle: begin
            if (skip) begin
              load_q <= load_q + 1'b1;
            end else if (load_count_q != '0) begin
              if (current.desc.partial && current.desc.live) begin
                state_q    <= LdMul;
                mul_step_q <= '0;
                mul_q      <= '0;
                mul_v_q    <= current.desc.v_first;
                v_q        <= current.desc.v_first;
                v_last_q   <= current.desc.v_last;
                strip_q    <= current.desc.strip;
                position_q <= current.base;
                column_q   <= AXI_ADDR_W'({current.desc.u_first, 3'b000});
                cols_q     <= cols;
                beats_q    <= beats;
              end else if (!current.desc.partial) begin
                load_q <= load_q + 1'b1;
              end
            end
          end

          // Form v_first * pitch one bit a cycle, most significant bit first
          LdMul: begin
            mul_q <= (mul_q << 1) + (mul_v_q[BP_COORD_W-1] ? AXI_ADDR_W'(pitch_q) : '0);
            mul_v_q <= mul_v_q << 1;
            mul_step_q <= mul_step_q + 1'b1;
            if (32'(mul_step_q) == MulSteps - 1) state_q <= LdAddr;
          end

          // Take the strip's first line
          LdAddr: begin
            line_q  <= line_value;
            state_q <= LdLine;
          end

          // Start the row at the strip's first column
          LdLine: begin
            burst_addr_q <= line_q + column_q;
            beat_q       <= '0;
            state_q      <= LdRow;
          end

          default: begin
            if (issue) begin
              ar_valid_q <= 1'b1;
              ar_addr_q  <= burst_addr_q;
              ar_len_q   <= AXI_LEN_W'(burst_beats - 1'b1);
              if (burst_ends_row) begin
                v_q        <= v_q + 1'b1;
                position_q <= position_q + 1'b1;
                line_q     <= line_q + AXI_ADDR_W'(pitch_q);
                state_q    <= LdLine;
                if (row_done) begin
                  state_q <= LdIdle;
                  load_q  <= load_q + 1'b1;
                end
              end else begin
                // A burst that leaves the row unfinished was cut at the page, so the next
                // one starts the next page. Stepping the page number keeps the burst size
                // off the address path.
                beat_q       <= beat_q + burst_beats;
                burst_addr_q <= {burst_addr_q[AXI_ADDR_W-1:12] + 1'b1, 8'h00, burst_addr_q[3:0]};
              end
            end
          end
        endcase
      end
    end
  end

  assign line_write = state_q == LdAddr && !flush;
  assign line_value = base_q + mul_q;

  // ---------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------

  row_info_t info_q[RowsOut];
  logic [$clog2(RowsOut)-1:0] info_head_q;
  logic [$clog2(RowsOut)-1:0] info_tail_q;
  axi_addr_t burst_q[Bursts];
  logic [BurstW-1:0] burst_head_q;
  logic [BurstW-1:0] burst_tail_q;
  logic [BeatW-1:0] burst_beat_q;
  logic r_fire;
  logic r_error;
  logic first_issue;

  logic beat_valid_q;
  axi_data_t beat_data_q;
  axi_addr_t beat_burst_q;
  logic [BeatW-1:0] beat_index_q;
  logic [BeatW-1:0] row_beat_q;
  logic [StripW*64-1:0] row_q;
  logic row_full_q;
  logic place;
  logic sign_valid_q;
  axi_data_t sign_data_q;
  logic [AXI_ADDR_W-5:0] hash_line;
  logic hash_busy;
  count_t loaded_q;

  assign first_issue = issue && beat_q == '0;
  assign r_fire = part_rsp_i.r_valid && part_req_o.r_ready;
  assign r_error = r_fire && part_rsp_i.r.resp[1];
  assign place = beat_valid_q && !row_full_q && !aborting_q;

  // Count rows and bursts in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q     <= '0;
      unstarted_q  <= '0;
      burst_head_q <= '0;
      burst_tail_q <= '0;
      burst_beat_q <= '0;
      rows_out_q   <= '0;
      info_head_q  <= '0;
      info_tail_q  <= '0;
    end else begin
      bursts_q <= bursts_q + PendW'(issue && !flush) - PendW'(r_fire && part_rsp_i.r.last);
      unstarted_q <= unstarted_q + PendW'(issue && !flush) - PendW'(r_fire && burst_beat_q == '0);
      if (issue && !flush) begin
        burst_q[burst_tail_q] <= burst_addr_q;
        burst_tail_q <= burst_tail_q + 1'b1;
      end
      if (r_fire) begin
        burst_beat_q <= part_rsp_i.r.last ? '0 : burst_beat_q + 1'b1;
        if (part_rsp_i.r.last) burst_head_q <= burst_head_q + 1'b1;
      end
      if (flush) begin
        rows_out_q  <= '0;
        info_head_q <= '0;
        info_tail_q <= '0;
      end else begin
        rows_out_q <= rows_out_q + RowsOutW'(first_issue) - RowsOutW'(row_ack_i);
        if (first_issue) begin
          info_q[info_tail_q] <= '{position: position_q, beats: beats_q, cols: cols_q};
          info_tail_q <= info_tail_q + 1'b1;
        end
        if (row_ack_i) info_head_q <= info_head_q + 1'b1;
      end
    end
  end

  // Take a beat every cycle and place it in the row the cycle after
  // The row register is single, so the first beat of the next row waits until the banks
  // have taken the full row.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      row_beat_q   <= '0;
      row_full_q   <= 1'b0;
      loaded_q     <= '0;
      poison_o     <= 1'b0;
      sign_valid_q <= 1'b0;
    end else begin
      poison_o <= r_error && !aborting_q;
      sign_valid_q <= place && !flush;

      if (flush) begin
        beat_valid_q <= 1'b0;
        row_beat_q   <= '0;
        row_full_q   <= 1'b0;
        if (abort_i) loaded_q <= '0;
      end else begin
        if (job_start_i) loaded_q <= drained_i;
        if (place) begin
          beat_valid_q <= 1'b0;
          if (row_beat_q + 1'b1 == info_q[info_head_q].beats) begin
            row_beat_q <= '0;
            row_full_q <= 1'b1;
          end else begin
            row_beat_q <= row_beat_q + 1'b1;
          end
        end
        if (r_fire) beat_valid_q <= 1'b1;
        if (row_ack_i) begin
          row_full_q <= 1'b0;
          loaded_q   <= loaded_q + 1'b1;
        end
        if (skip) loaded_q <= loaded_q + skip_rows;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      beat_data_q  <= part_rsp_i.r.resp[1] ? '0 : part_rsp_i.r.data;
      beat_burst_q <= burst_q[burst_head_q];
      beat_index_q <= burst_beat_q;
    end
    if (place) begin
      row_q[row_beat_q[BeatIndexW-1:0]*128+:128] <= beat_data_q;
      sign_data_q <= beat_data_q;
    end
  end

  // Sign each beat with its address, then its data, as the writer does
  assign hash_line = beat_burst_q[AXI_ADDR_W-1:4] + (AXI_ADDR_W - 4)'(beat_index_q);

  mvr_co_bsign u_sign (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .job_start_i (job_start_i),
      .clear_i     (flush),
      .beat_i      (place),
      .line_i      (hash_line),
      .data_valid_i(sign_valid_q),
      .data_i      (sign_data_q),
      .signature_o (signature_o),
      .busy_o      (hash_busy)
  );

  // Offer the assembled row, pixels past the base-plane edge as zero
  always_comb begin
    row_pixels_o = row_q;
    for (int unsigned pixel = 0; pixel < StripW; pixel++) begin
      if (pixel >= 32'(info_q[info_head_q].cols)) row_pixels_o[pixel*64+:64] = '0;
    end
  end

  // Leave the abort input off the bank controls; a write in its cycle is undone by the flush
  assign row_valid_o = row_full_q && !aborting_q;
  assign row_o       = info_q[info_head_q].position;
  assign loaded_o    = loaded_q;

  // Count each erroring beat, dropped or not
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o <= '0;
    end else begin
      evt_o             <= '0;
      evt_o.uncorrected <= ecc_count_t'(r_error);
      evt_o.array_id    <= ARR_AXI_SHARED;
      evt_o.index       <= burst_q[burst_head_q][35:4];
    end
  end

  // Pass over a partial strip that was never live once every earlier row has landed
  // Its rows count as loaded from then on, although nothing is read.
  assign skip = !flush && state_q == LdIdle && load_count_q != '0 && current.desc.partial &&
      !current.desc.live && loaded_q == current.base;
  assign skip_rows = count_t'(current.desc.v_last - current.desc.v_first) + 1'b1;

  // Drop outstanding bursts after an abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aborting_q <= 1'b0;
    else if (abort_i) aborting_q <= 1'b1;
    else if (aborting_q && idle_o) aborting_q <= 1'b0;
  end

  assign idle_o = !ar_valid_q && bursts_q == '0 && !beat_valid_q && !sign_valid_q && !hash_busy;

  always_comb begin
    part_req_o          = '0;
    part_req_o.ar_valid = ar_valid_q;
    part_req_o.ar.id    = ReadId;
    part_req_o.ar.addr  = ar_addr_q;
    part_req_o.ar.len   = ar_len_q;
    part_req_o.ar.size  = 3'd4;
    part_req_o.ar.burst = AXI_BURST_INCR;
    part_req_o.r_ready  = aborting_q || !beat_valid_q || place;
  end

  logic unused_rsp;
  assign unused_rsp = ^{part_rsp_i.aw_ready, part_rsp_i.w_ready, part_rsp_i.b, part_rsp_i.b_valid,
                        part_rsp_i.r.id, part_rsp_i.r.resp[0], current.line,
                        beat_burst_q[3:0], job_i.ring_slot};

`ifndef SYNTHESIS
  // A burst short of the row's end reaches the page's end
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == LdRow && issue &&
      !burst_ends_row |-> 9'(burst_addr_q[11:4]) + 9'(burst_beats) == 9'(PageBeats))
  else $error("partial-load burst cut short of its page");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_q && !part_rsp_i.ar_ready |=>
      ar_valid_q && $stable(
      ar_addr_q
  ) && $stable(
      ar_len_q
  ))
  else $error("partial read address changed before it was accepted");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_q |-> 32'(ar_addr_q[11:4]) + 32'(ar_len_q) < PageBeats)
  else $error("partial read crosses a 4 KB page");

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> clear_done && writes_idle_i)
  else $error("partial read before the base-plane writes were answered");

  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> bursts_q != '0)
  else $error("partial read data without a burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      part_rsp_i.r_valid |-> part_rsp_i.r.id == ReadId)
  else $error("partial read data with a foreign ID");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_fire |-> RowW'(desc_i.acc_row_first) == RowW'(alloc_q))
  else $error("strip descriptor does not start at the next ring row");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_fire |-> desc_i.v_first <= desc_i.v_last && desc_i.v_last < job_i.setup.bp_height)
  else $error("strip descriptor rows out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_ack_i |-> row_full_q && info_q[info_head_q].position == loaded_q)
  else $error("loaded row out of ring order");

  assert property (@(posedge clk_i) disable iff (!rst_ni) close_i |-> open_valid_q[head_q])
  else $error("strip closed with no open descriptor");

  assert property (@(posedge clk_i) disable iff (!rst_ni) skip |-> !row_ack_i && !row_full_q &&
      rows_out_q == '0 && bursts_q == '0)
  else $error("strip passed over while earlier rows are in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_fire |-> desc_i.live || desc_i.partial)
  else $error("plain strip descriptor without live");
`endif

endmodule
