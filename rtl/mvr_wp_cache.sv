// Warp tile cache

module mvr_wp_cache (
    input logic clk_i,
    input logic rst_ni,

    input mvr_pkg::bp_coord_t bp_width_i,
    input mvr_pkg::bp_coord_t bp_height_i,

    // Fill beats
    input logic         write_i,
    input logic         write_buffer_i,
    input logic         write_parity_i,
    input logic [  7:0] write_addr_i,
    input logic [127:0] write_data_i,

    // Pixels in, taps out, valid only
    input  logic               pix_valid_i,
    input  mvr_pkg::wp_pixel_t pix_i,
    input  logic               pix_buffer_i,
    output logic               taps_valid_o,
    output mvr_pkg::wp_taps_t  taps_o,

    output logic                error_o,
    output mvr_pkg::ecc_event_t evt_o  [4]
);

  import mvr_pkg::*;

  localparam int unsigned Banks = 4;
  // Each bank has two halves in RAMs of their own: the fill of the next part writes one
  // while the pixels read the other
  localparam int unsigned Halves = 2;
  localparam int unsigned HalfAddrW = $clog2(WP_BANK_DEPTH);
  localparam int unsigned BankAddrW = HalfAddrW + 1;
  localparam int unsigned PixelW = 64;
  localparam int unsigned Latency = RAM_READ_LATENCY;

  typedef logic signed [WP_TAP_W-1:0] tap_t;

  typedef struct packed {
    logic       dummy;
    logic [7:0] fu;
    logic [7:0] fv;
    logic       odd_u;
    logic       odd_v;
  } meta_t;

  tap_t iu;
  tap_t iv;
  tap_t iu_next;
  tap_t iv_next;
  logic [1:0] inside_u;
  logic [1:0] inside_v;
  logic [Banks-1:0] read_req;
  logic [Banks-1:0][BankAddrW-1:0] read_addr;
  logic [Banks-1:0] bank_match;

  logic [Banks-1:0] read_q;
  logic [Banks-1:0][BankAddrW-1:0] read_addr_q;
  logic valid_q;
  meta_t meta_q;
  logic [Latency-1:0] valid_d;
  meta_t meta_d[Latency];
  logic [Banks-1:0] read_d[Latency];

  logic [Banks-1:0] bank_rvalid;
  logic [Banks-1:0][PixelW-1:0] bank_rdata;
  logic [Banks-1:0] bank_poison;
  logic [Banks-1:0] bank_corr;
  logic [Banks-1:0] bank_uncorr;
  logic [Banks-1:0][BankAddrW-1:0] bank_ecc_addr;

  logic taps_valid_q;
  wp_taps_t taps_q;

  assign iu = tap_t'(pix_i.u >>> 16);
  assign iv = tap_t'(pix_i.v >>> 16);
  assign iu_next = iu + 1'b1;
  assign iv_next = iv + 1'b1;
  assign inside_u[0] = iu >= 0 && iu < tap_t'(bp_width_i);
  assign inside_u[1] = iu_next >= 0 && iu_next < tap_t'(bp_width_i);
  assign inside_v[0] = iv >= 0 && iv < tap_t'(bp_height_i);
  assign inside_v[1] = iv_next >= 0 && iv_next < tap_t'(bp_height_i);

  // Each bank holds exactly one tap, chosen by the parity of iu and iv. A tap outside the
  // base plane is not read, so no word is read that this job's fills did not write.
  always_comb begin
    for (int unsigned bank = 0; bank < Banks; bank++) begin
      logic column_next;
      logic row_next;
      logic [4:0] column;
      logic [4:0] row;
      column_next = iu[0] != bank[0];
      row_next = iv[0] != bank[1];
      column = column_next ? iu_next[4:0] : iu[4:0];
      row = row_next ? iv_next[4:0] : iv[4:0];
      read_req[bank] = pix_valid_i && !pix_i.dummy && inside_u[column_next] && inside_v[row_next];
      read_addr[bank] = {pix_buffer_i, row[4:1], column[4:1]};
      bank_match[bank] = column[0] == bank[0] && row[0] == bank[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q       <= '0;
      valid_q      <= 1'b0;
      valid_d      <= '0;
      taps_valid_q <= 1'b0;
      for (int unsigned stage = 0; stage < Latency; stage++) read_d[stage] <= '0;
    end else begin
      read_q    <= read_req;
      valid_q   <= pix_valid_i;
      valid_d   <= {valid_d[Latency-2:0], valid_q};
      read_d[0] <= read_q;
      for (int unsigned stage = 1; stage < Latency; stage++) read_d[stage] <= read_d[stage-1];
      taps_valid_q <= valid_d[Latency-1];
    end
  end

  always_ff @(posedge clk_i) begin
    read_addr_q <= read_addr;
    meta_q.dummy <= pix_i.dummy;
    meta_q.fu <= pix_i.u[15:8];
    meta_q.fv <= pix_i.v[15:8];
    meta_q.odd_u <= iu[0];
    meta_q.odd_v <= iv[0];
    meta_d[0] <= meta_q;
    for (int unsigned stage = 1; stage < Latency; stage++) meta_d[stage] <= meta_d[stage-1];
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic bank_write;
    logic [Halves-1:0] half_rvalid;
    logic [Halves-1:0][PixelW-1:0] half_rdata;
    logic [Halves-1:0] half_poison;
    logic [Halves-1:0] half_corr;
    logic [Halves-1:0] half_uncorr;
    logic [Halves-1:0][HalfAddrW-1:0] half_ecc_addr;

    assign bank_write = write_i && write_parity_i == bank[1];

    for (genvar half = 0; half < Halves; half++) begin : g_half
      logic half_write;
      logic half_read;
      assign half_write = bank_write && write_buffer_i == half[0];
      assign half_read  = read_q[bank] && read_addr_q[bank][HalfAddrW] == half[0];

      mvr_ram_sp #(
          .DEPTH   (WP_BANK_DEPTH),
          .DATA_W  (PixelW),
          .ARRAY_ID(ARR_TILE)
      ) u_ram (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .req_i       (half_write || half_read),
          .we_i        (half_write),
          .addr_i      (half_write ? write_addr_i : read_addr_q[bank][HalfAddrW-1:0]),
          .wdata_i     (write_data_i[PixelW*bank[0]+:PixelW]),
          .rvalid_o    (half_rvalid[half]),
          .rdata_o     (half_rdata[half]),
          .rpoison_o   (half_poison[half]),
          .ecc_corr_o  (half_corr[half]),
          .ecc_uncorr_o(half_uncorr[half]),
          .ecc_addr_o  (half_ecc_addr[half])
      );
    end

    // Merge the halves, of which at most one returns data in a cycle
    assign bank_rvalid[bank] = |half_rvalid;
    assign bank_rdata[bank] = half_rvalid[1] ? half_rdata[1] : half_rdata[0];
    assign bank_poison[bank] = half_rvalid[1] ? half_poison[1] : half_poison[0];
    assign bank_corr[bank] = |half_corr;
    assign bank_uncorr[bank] = |half_uncorr;
    assign bank_ecc_addr[bank] = half_rvalid[1] ? {1'b1, half_ecc_addr[1]} :
        {1'b0, half_ecc_addr[0]};

    // Register the bank's event
    logic corr_q;
    logic uncorr_q;
    logic [BankAddrW-1:0] event_index_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        corr_q        <= 1'b0;
        uncorr_q      <= 1'b0;
        event_index_q <= '0;
      end else begin
        corr_q        <= bank_corr[bank];
        uncorr_q      <= bank_uncorr[bank];
        event_index_q <= bank_ecc_addr[bank];
      end
    end

    assign evt_o[bank].corrected = ecc_count_t'(corr_q);
    assign evt_o[bank].uncorrected = ecc_count_t'(uncorr_q);
    assign evt_o[bank].array_id = ARR_TILE;
    assign evt_o[bank].index = 32'({2'(bank), event_index_q});
  end

  // Taps back in filter order, zero outside the base plane or when poisoned
  always_ff @(posedge clk_i) begin
    taps_q.dummy <= meta_d[Latency-1].dummy;
    taps_q.fu <= meta_d[Latency-1].fu;
    taps_q.fv <= meta_d[Latency-1].fv;
    for (int unsigned tap = 0; tap < 4; tap++) begin
      logic [1:0] bank;
      bank = {meta_d[Latency-1].odd_v ^ tap[1], meta_d[Latency-1].odd_u ^ tap[0]};
      taps_q.tap[tap] <= read_d[Latency-1][bank] && !bank_poison[bank] ? bank_rdata[bank] : '0;
    end
  end

  assign taps_valid_o = taps_valid_q;
  assign taps_o = taps_q;
  assign error_o = |bank_uncorr;

  logic unused;
  assign unused = ^{bank_rvalid, pix_i.u[7:0], pix_i.v[7:0]};

`ifndef SYNTHESIS
  // Fills and tap reads never meet in one half, and the four taps never share a bank
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_i && read_q != '0 |-> write_buffer_i != read_addr_q[0][HalfAddrW])
  else $error("tile fill meets a tap read in the same half");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      g_bank[0].half_rvalid
  ) && $onehot0(
      g_bank[1].half_rvalid
  ) && $onehot0(
      g_bank[2].half_rvalid
  ) && $onehot0(
      g_bank[3].half_rvalid
  ))
  else $error("both halves of a bank return data");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pix_valid_i |-> &bank_match)
  else $error("bilinear taps collide in a bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_d[Latency-1] == bank_rvalid)
  else $error("tap read lost");
`endif

endmodule
