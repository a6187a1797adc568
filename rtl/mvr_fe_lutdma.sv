// LUT set tags and DMA

module mvr_fe_lutdma #(
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic               req_valid_i,
    output logic               req_ready_o,
    input  mvr_pkg::axi_addr_t req_base_i,
    input  mvr_pkg::lut_set_t  req_set_i,
    input  logic               req_reload_i,
    input  logic               active_bank_i,
    input  logic               abort_i,
    input  logic               uncorr_i,
    input  logic               uncorr_bank_i,

    output logic                       done_valid_o,
    output logic                       done_bank_o,
    output logic                       done_loaded_o,
    output logic                       done_error_o,
    output logic                [31:0] done_errors_o,
    output logic                       error_o,
    output mvr_pkg::ecc_event_t        evt_o,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output logic                      lut_we_o,
    output mvr_pkg::lut_kind_e        lut_kind_o,
    output logic                      lut_bank_o,
    output logic               [11:0] lut_index_o,
    output logic               [63:0] lut_data_o,
    output logic                      lut_poison_o,

    output logic              [1:0] set_valid_o,
    output mvr_pkg::lut_set_t [1:0] set_tag_o,
    output logic                    busy_o
);

  import mvr_pkg::*;

  localparam int unsigned BeatBytes = AXI_DATA_W / 8;
  localparam int unsigned ColorBeats = COLOR_LUT_ENTRIES * 8 / BeatBytes;
  localparam int unsigned GmBeats = GM_LUT_ENTRIES * 8 / BeatBytes;
  localparam int unsigned ReflBeats = (REFL_LUT_ENTRIES * 4 + BeatBytes - 1) / BeatBytes;
  localparam int unsigned GmFirst = ColorBeats;
  localparam int unsigned ReflFirst = ColorBeats + GmBeats;
  localparam int unsigned LutBeats = ReflFirst + ReflBeats;
  localparam int unsigned ReflLastPieces = REFL_LUT_ENTRIES - 4 * (ReflBeats - 1);
  localparam int unsigned ReadBeats = LUT_IMAGE_BYTES / BeatBytes;
  localparam int unsigned BeatIdxW = $clog2(ReadBeats + 1);
  localparam int unsigned MaxBurst = 16;
  localparam int unsigned MaxOutstanding = 4;
  localparam int unsigned OutstandingW = $clog2(MaxOutstanding + 1);
  // Two whole bursts keep the lanes writing across the memory latency
  localparam int unsigned BufferBeats = 2 * MaxBurst;
  localparam int unsigned BufferPtrW = $clog2(BufferBeats);
  localparam int unsigned BufferCountW = $clog2(BufferBeats + 1);
  localparam int unsigned SkidDepth = RAM_READ_LATENCY + 1;
  localparam int unsigned SkidCountW = $clog2(SkidDepth + 1);

  typedef logic [BeatIdxW-1:0] beat_idx_t;
  typedef logic [BufferPtrW-1:0] buffer_ptr_t;
  typedef logic [BufferCountW-1:0] buffer_count_t;
  typedef logic [SkidCountW-1:0] skid_count_t;

  // A buffered beat with its error response
  typedef struct packed {
    logic      poisoned;
    axi_data_t data;
  } slot_t;

  typedef enum logic [1:0] {
    DMA_IDLE,
    DMA_HIT,
    DMA_LOAD,
    DMA_DRAIN
  } dma_state_e;

  dma_state_e state_q;
  logic [1:0] valid_q;
  lut_set_t [1:0] tag_q;
  logic target_q;
  logic spoiled_q;
  logic error_q;
  logic [31:0] errors_q;
  axi_addr_t ar_addr_q;
  beat_idx_t ar_beat_q;
  beat_idx_t r_beat_q;
  logic [OutstandingW-1:0] outstanding_q;
  logic ar_hold_q;
  logic done_valid_q;
  logic done_loaded_q;
  logic lut_we_q;
  lut_kind_e lut_kind_q;
  logic [11:0] lut_index_q;
  logic [63:0] lut_data_q;
  logic lut_poison_q;

  // Beat buffer and its read side
  buffer_ptr_t write_ptr_q;
  buffer_ptr_t read_ptr_q;
  buffer_count_t stored_q;
  buffer_count_t reserved_q;
  skid_count_t in_flight_q;
  beat_idx_t skid_beat_q;
  logic hold_valid_q;
  slot_t hold_data_q;
  beat_idx_t hold_beat_q;
  logic [1:0] piece_q;

  logic hit_active;
  logic hit_inactive;
  logic accept;
  beat_idx_t beats_left;
  logic [8:0] to_boundary;
  logic [4:0] burst_beats;
  logic burst_room;
  logic ar_fire;
  logic r_fire;
  logic beat_keep;
  logic beat_drop;
  logic buffer_write;
  logic buffer_read;
  logic buffer_rvalid;
  slot_t buffer_rdata;
  logic buffer_poison;
  logic buffer_corr;
  logic buffer_uncorr;
  buffer_ptr_t buffer_ecc_addr;
  logic skid_push_ready;
  logic skid_valid;
  logic skid_pop;
  slot_t skid_in;
  slot_t skid_head;
  skid_count_t skid_count;
  logic hold_write;
  logic last_piece;
  logic [1:0] piece_last;
  logic load_end;
  lut_kind_e kind;
  logic [11:0] index;
  logic [63:0] data;
  beat_idx_t gm_beat;
  beat_idx_t refl_beat;

  // Use, swap or load
  assign hit_active = valid_q[active_bank_i] && tag_q[active_bank_i] == req_set_i && !req_reload_i;
  assign hit_inactive = valid_q[!active_bank_i] && tag_q[!active_bank_i] == req_set_i &&
      !req_reload_i;
  assign accept = req_valid_i && req_ready_o;

  // Burst size: up to sixteen beats, never across a 4 KiB boundary
  // The padding after the reflectance table is read and dropped
  assign beats_left = beat_idx_t'(ReadBeats) - ar_beat_q;
  assign to_boundary = 9'd256 - 9'(ar_addr_q[11:4]);
  always_comb begin
    burst_beats = 5'(MaxBurst);
    if (32'(beats_left) < 32'(burst_beats)) burst_beats = 5'(beats_left);
    if (32'(to_boundary) < 32'(burst_beats)) burst_beats = 5'(to_boundary);
  end

  // A burst is asked for only when the buffer can take all of it, so r_ready stays high.
  // Room for a whole sixteen-beat burst is asked even of a short one, which keeps the burst
  // size out of the request path.
  assign burst_room = 32'(reserved_q) <= BufferBeats - MaxBurst;

  assign ar_fire = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
  assign r_fire = axi_req_o.r_ready && axi_rsp_i.r_valid;

  // Keep table beats, drop the padding and everything of an aborted load
  assign beat_keep = r_fire && state_q == DMA_LOAD && !abort_i && 32'(r_beat_q) < LutBeats;
  assign beat_drop = r_fire && state_q == DMA_LOAD && !abort_i && 32'(r_beat_q) >= LutBeats;
  assign buffer_write = beat_keep;

  // Read a beat when the skid buffer has room for it and every read ahead of it
  assign buffer_read = state_q == DMA_LOAD && !abort_i && stored_q != '0 &&
      32'(skid_count) + 32'(in_flight_q) < SkidDepth;

  mvr_ram_dp #(
      .DEPTH   (BufferBeats),
      .DATA_W  ($bits(slot_t)),
      .ARRAY_ID(ARR_LUT_DMA)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .we_i        (buffer_write),
      .waddr_i     (write_ptr_q),
      .wdata_i     (axi_rsp_i.r.resp[1] ? slot_t'{poisoned: 1'b1, data: '0} :
                                         slot_t'{poisoned: 1'b0, data: axi_rsp_i.r.data}),
      .re_i        (buffer_read),
      .raddr_i     (read_ptr_q),
      .rvalid_o    (buffer_rvalid),
      .rdata_o     (buffer_rdata),
      .rpoison_o   (buffer_poison),
      .ecc_corr_o  (buffer_corr),
      .ecc_uncorr_o(buffer_uncorr),
      .ecc_addr_o  (buffer_ecc_addr)
  );

  // An uncorrectable buffer word is written to the lanes as zero, like an erroring beat
  assign skid_in = buffer_poison ? slot_t'{poisoned: 1'b1, data: '0} : buffer_rdata;

  mvr_fifo #(
      .T    (slot_t),
      .DEPTH(SkidDepth)
  ) u_skid (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(buffer_rvalid),
      .push_ready_o(skid_push_ready),
      .push_data_i (skid_in),
      .pop_valid_o (skid_valid),
      .pop_ready_i (skid_pop),
      .pop_data_o  (skid_head),
      .count_o     (skid_count)
  );

  // Unpack the held beat, two 8-byte entries or four 4-byte entries
  assign gm_beat   = hold_beat_q - beat_idx_t'(GmFirst);
  assign refl_beat = hold_beat_q - beat_idx_t'(ReflFirst);
  always_comb begin
    if (32'(hold_beat_q) < GmFirst) begin
      kind = LUT_COLOR;
      piece_last = 2'd1;
      index = {hold_beat_q[10:0], piece_q[0]};
      data = piece_q[0] ? hold_data_q.data[127:64] : hold_data_q.data[63:0];
    end else if (32'(hold_beat_q) < ReflFirst) begin
      kind = LUT_GM;
      piece_last = 2'd1;
      index = 12'({gm_beat[6:0], piece_q[0]});
      data = piece_q[0] ? hold_data_q.data[127:64] : hold_data_q.data[63:0];
    end else begin
      kind = LUT_REFL;
      piece_last = 32'(hold_beat_q) == LutBeats - 1 ? 2'(ReflLastPieces - 1) : 2'd3;
      index = 12'({refl_beat[8:0], piece_q});
      data = {32'h0, hold_data_q.data[32*piece_q+:32]};
    end
  end
  assign last_piece = piece_q == piece_last;
  assign hold_write = state_q == DMA_LOAD && hold_valid_q && !abort_i;

  // Take the next beat as the last piece of the held one goes out; drop them while draining
  assign skid_pop = skid_valid && (state_q != DMA_LOAD || abort_i || !hold_valid_q || last_piece);

  assign load_end = state_q == DMA_LOAD && 32'(r_beat_q) == ReadBeats && stored_q == '0 &&
      in_flight_q == '0 && !skid_valid && !hold_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= DMA_IDLE;
      valid_q       <= '0;
      tag_q         <= '0;
      target_q      <= 1'b0;
      spoiled_q     <= 1'b0;
      error_q       <= 1'b0;
      errors_q      <= '0;
      ar_addr_q     <= '0;
      ar_beat_q     <= '0;
      r_beat_q      <= '0;
      outstanding_q <= '0;
      ar_hold_q     <= 1'b0;
      write_ptr_q   <= '0;
      read_ptr_q    <= '0;
      stored_q      <= '0;
      reserved_q    <= '0;
      in_flight_q   <= '0;
      skid_beat_q   <= '0;
      hold_valid_q  <= 1'b0;
      hold_beat_q   <= '0;
      piece_q       <= '0;
      done_valid_q  <= 1'b0;
      done_loaded_q <= 1'b0;
      lut_we_q      <= 1'b0;
      lut_kind_q    <= LUT_COLOR;
      lut_index_q   <= '0;
      lut_data_q    <= '0;
      lut_poison_q  <= 1'b0;
    end else begin
      done_valid_q <= 1'b0;
      lut_we_q     <= 1'b0;

      unique case (state_q)
        DMA_IDLE: begin
          if (accept) begin
            error_q    <= 1'b0;
            errors_q   <= '0;
            if (hit_active || hit_inactive) begin
              state_q  <= DMA_HIT;
              target_q <= hit_active ? active_bank_i : !active_bank_i;
            end else begin
              // A reload drops every copy of the set, including the one still rendering
              for (int unsigned bank = 0; bank < 2; bank++) begin
                if (req_reload_i && tag_q[bank] == req_set_i) valid_q[bank] <= 1'b0;
              end
              state_q                 <= DMA_LOAD;
              target_q                <= !active_bank_i;
              valid_q[!active_bank_i] <= 1'b0;
              tag_q[!active_bank_i]   <= req_set_i;
              spoiled_q               <= 1'b0;
              ar_addr_q               <= req_base_i;
              ar_beat_q               <= '0;
              r_beat_q                <= '0;
            end
          end
        end
        DMA_HIT: begin
          state_q       <= DMA_IDLE;
          done_valid_q  <= 1'b1;
          done_loaded_q <= 1'b0;
        end
        DMA_LOAD: begin
          if (abort_i) begin
            state_q <= DMA_DRAIN;
          end else if (load_end) begin
            state_q <= DMA_IDLE;
            done_valid_q <= 1'b1;
            done_loaded_q <= 1'b1;
            valid_q[target_q] <= !error_q && !spoiled_q && !(uncorr_i && uncorr_bank_i == target_q);
          end
        end
        DMA_DRAIN: begin
          if (outstanding_q == '0 && !ar_hold_q && in_flight_q == '0 && !skid_valid) begin
            state_q <= DMA_IDLE;
          end
        end
        default: state_q <= DMA_IDLE;
      endcase

      // Issue bursts; a request already shown stays up through an abort
      ar_hold_q <= axi_req_o.ar_valid && !axi_rsp_i.ar_ready;
      if (ar_fire) begin
        ar_addr_q <= ar_addr_q + {31'h0, burst_beats, 4'h0};
        ar_beat_q <= ar_beat_q + beat_idx_t'(burst_beats);
      end
      outstanding_q <= outstanding_q + OutstandingW'(ar_fire) -
          OutstandingW'(r_fire && axi_rsp_i.r.last);

      // Take every beat as it arrives
      if (r_fire) begin
        r_beat_q <= r_beat_q + 1'b1;
        if (axi_rsp_i.r.resp[1] && state_q == DMA_LOAD) begin
          error_q  <= 1'b1;
          errors_q <= errors_q + 1'b1;
        end
      end

      // Track buffer slots: reserved by a burst, freed by the read of their beat
      if (accept) begin
        write_ptr_q <= '0;
        read_ptr_q  <= '0;
        stored_q    <= '0;
        reserved_q  <= '0;
      end else begin
        if (buffer_write) write_ptr_q <= write_ptr_q + 1'b1;
        if (buffer_read) read_ptr_q <= read_ptr_q + 1'b1;
        stored_q <= stored_q + buffer_count_t'(buffer_write) - buffer_count_t'(buffer_read);
        reserved_q <= reserved_q + (ar_fire ? buffer_count_t'(burst_beats) : '0) -
            buffer_count_t'(buffer_read) - buffer_count_t'(beat_drop);
      end
      in_flight_q <= in_flight_q + skid_count_t'(buffer_read) - skid_count_t'(buffer_rvalid);

      // Write one entry a cycle to the lanes
      if (hold_write) begin
        lut_we_q     <= 1'b1;
        lut_kind_q   <= kind;
        lut_index_q  <= index;
        lut_data_q   <= data;
        lut_poison_q <= hold_data_q.poisoned;
        piece_q      <= piece_q + 1'b1;
      end
      if (accept) skid_beat_q <= '0;
      else if (skid_pop) skid_beat_q <= skid_beat_q + 1'b1;
      if (skid_pop && state_q == DMA_LOAD && !abort_i) begin
        hold_valid_q <= 1'b1;
        hold_beat_q  <= skid_beat_q;
        piece_q      <= '0;
      end else if (state_q != DMA_LOAD || abort_i || (hold_valid_q && last_piece)) begin
        hold_valid_q <= 1'b0;
      end

      // Errors in a copy drop its set
      if (uncorr_i) begin
        valid_q[uncorr_bank_i] <= 1'b0;
        if (state_q == DMA_LOAD && uncorr_bank_i == target_q) spoiled_q <= 1'b1;
      end
      if (buffer_uncorr && state_q == DMA_LOAD) error_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (skid_pop && state_q == DMA_LOAD && !abort_i) hold_data_q <= skid_head;
  end

  // Read requests
  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar.id = AXI_ID_W'(1);
    axi_req_o.ar.addr = ar_addr_q;
    axi_req_o.ar.len = AXI_LEN_W'(burst_beats - 5'd1);
    axi_req_o.ar.size = 3'd4;
    axi_req_o.ar.burst = AXI_BURST_INCR;
    axi_req_o.ar_valid = (state_q == DMA_LOAD && !abort_i && 32'(ar_beat_q) < ReadBeats &&
                          32'(outstanding_q) < MaxOutstanding && burst_room) ||
        ar_hold_q;
    axi_req_o.r_ready = 1'b1;
    axi_req_o.b_ready = 1'b1;
  end

  // Write channels and read ID are not used on this port
  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.aw_ready, axi_rsp_i.w_ready, axi_rsp_i.b, axi_rsp_i.b_valid,
                        axi_rsp_i.r.id, axi_rsp_i.r.resp[0], gm_beat, refl_beat};

  assign req_ready_o = state_q == DMA_IDLE;
  assign done_valid_o = done_valid_q;
  assign done_bank_o = target_q;
  assign done_loaded_o = done_loaded_q;
  assign done_error_o = error_q;
  assign done_errors_o = errors_q;
  assign error_o = r_fire && axi_rsp_i.r.resp[1] && (state_q == DMA_LOAD || state_q == DMA_DRAIN);

  assign evt_o.corrected = ecc_count_t'(buffer_corr);
  assign evt_o.uncorrected = ecc_count_t'(buffer_uncorr);
  assign evt_o.array_id = ARR_LUT_DMA;
  assign evt_o.index = 32'(buffer_ecc_addr);

  assign lut_we_o = lut_we_q;
  assign lut_kind_o = lut_kind_q;
  assign lut_bank_o = target_q;
  assign lut_index_o = lut_index_q;
  assign lut_data_o = lut_data_q;
  assign lut_poison_o = lut_poison_q;

  assign set_valid_o = valid_q;
  assign set_tag_o = tag_q;
  assign busy_o = state_q != DMA_IDLE;

`ifndef SYNTHESIS
  // Request held until accepted, payload stable
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ))
  else $error("LUT read request dropped or changed");

  // New reads only while a load is running
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !ar_hold_q |-> state_q == DMA_LOAD)
  else $error("LUT read outside a load");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid |-> axi_req_o.ar.addr[11:4] + 9'(axi_req_o.ar.len) <= 9'd255)
  else $error("LUT burst crosses a 4 KiB boundary");

  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> outstanding_q != '0)
  else $error("LUT beat without a burst");

  // Every beat has a buffer slot, and the skid buffer never refuses a read
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(reserved_q) <= BufferBeats && stored_q <= reserved_q)
  else $error("LUT buffer overbooked");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      buffer_write |-> 32'(stored_q) < BufferBeats)
  else $error("LUT beat written to a full buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_rvalid |-> skid_push_ready)
  else $error("LUT buffer read lost");

  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.r_ready)
  else $error("LUT read data held");

  // Writes never go to the set in use for rendering
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == DMA_LOAD |-> target_q != active_bank_i)
  else $error("LUT load into the active set");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lut_we_o |-> (lut_kind_o != LUT_REFL || 32'(lut_index_o) < REFL_LUT_ENTRIES))
  else $error("reflectance index out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !axi_req_o.aw_valid && !axi_req_o.w_valid)
  else $error("write on the LUT port");
`endif

endmodule
