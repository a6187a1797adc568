// Dual-port RAM with SECDED

module mvr_ram_dp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned DATA_W = 32,
    parameter mvr_pkg::array_id_e ARRAY_ID = mvr_pkg::ARR_SLICE,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [DATA_W-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic              rvalid_o,
    output logic [DATA_W-1:0] rdata_o,
    output logic              rpoison_o,
    output logic              ecc_corr_o,
    output logic              ecc_uncorr_o,
    output logic [ADDR_W-1:0] ecc_addr_o
);

  localparam int unsigned CheckW = mvr_pkg::secded_check_w(DATA_W);
  localparam int unsigned CodeW = DATA_W + CheckW;
  localparam bit UseMacro = longint'(DEPTH) * longint'(CodeW) > longint'(mvr_pkg::RAM_FLOP_BITS_MAX);

  // Kit macros considered, numbered by kind below, with their area in um2
  localparam int unsigned MacroKinds = 7;
  localparam int unsigned MacroHalo = 20000;
  localparam int unsigned FlopArea = 49;
  localparam int unsigned ClockPeriodPs = 10400;
  localparam int unsigned UncertaintyPs = 300;
  localparam int unsigned SetupPs = 300;
  localparam int unsigned AccessBudgetPs = ClockPeriodPs - UncertaintyPs - SetupPs;

  function automatic int unsigned macro_depth(int unsigned kind);
    case (kind)
      0: return 64;
      1, 2: return 256;
      3, 4: return 512;
      default: return 1024;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned kind);
    case (kind)
      1, 3, 5: return 16;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_area(int unsigned kind);
    case (kind)
      0: return 52621;
      1: return 57520;
      2: return 96267;
      3: return 88482;
      4: return 150650;
      5: return 155152;
      default: return 264166;
    endcase
  endfunction

  // Clock to read data at the slow corner in ps, from the kit's timing views
  function automatic int unsigned macro_access(int unsigned kind);
    case (kind)
      0: return 5213;
      1: return 5075;
      2: return 5255;
      3: return 6358;
      4: return 6556;
      5: return 7205;
      default: return 7408;
    endcase
  endfunction

  // Choose the macro that tiles the array in the least area, counting the read register
  // behind each macro, among those whose access time fits in the cycle
  function automatic int unsigned best_macro(int unsigned depth, int unsigned width);
    longint best_cost;
    longint cost;
    longint tiles;
    int unsigned rows;
    int unsigned best;
    bit best_fits;
    bit fits;
    best      = 0;
    best_cost = -1;
    best_fits = 1'b0;
    for (int unsigned kind = 0; kind < MacroKinds; kind++) begin
      rows = (depth + macro_depth(kind) - 1) / macro_depth(kind);
      fits = macro_access(kind) <= AccessBudgetPs;
      tiles = longint'(rows) *
          ((longint'(width) + longint'(macro_width(kind)) - 1) / longint'(macro_width(kind)));
      cost = tiles * (longint'(macro_area(kind)) + longint'(MacroHalo) +
                      longint'(macro_width(kind)) * longint'(FlopArea));
      if (best_cost < 0 || (fits && !best_fits) || (fits == best_fits && cost < best_cost)) begin
        best_cost = cost;
        best      = kind;
        best_fits = fits;
      end
    end
    return best;
  endfunction

  localparam int unsigned Kind = best_macro(DEPTH, CodeW);
  localparam int unsigned MacroDepth = macro_depth(Kind);
  localparam int unsigned MacroW = macro_width(Kind);
  localparam int unsigned Rows = UseMacro ? (DEPTH + MacroDepth - 1) / MacroDepth : 1;
  localparam int unsigned Cols = UseMacro ? (CodeW + MacroW - 1) / MacroW : 1;
  localparam int unsigned LocalW = $clog2(MacroDepth);
  localparam int unsigned RowW = Rows > 1 ? $clog2(Rows) : 1;
  localparam bit MeetsClock = !UseMacro || macro_access(Kind) <= AccessBudgetPs;

  logic [CodeW-1:0] write_code;
  logic [CodeW-1:0] stored_code;
  logic [CodeW-1:0] read_code;
  logic [CodeW-1:0] bypass_code;
  logic [CodeW-1:0] bypass_code_q;
  logic bypass;
  logic bypass_q;
  logic decode_bypass_q;
  logic access_q;
  logic read_q;
  logic [ADDR_W-1:0] addr_q;
  logic [ADDR_W-1:0] decode_addr_q;
  logic [DATA_W-1:0] decoded;
  logic corrected;
  logic uncorrected;
  logic [CheckW-1:0] unused_syndrome;
  logic rvalid;
  logic ecc_corr;
  logic ecc_uncorr;

  // Encode write data
  mvr_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(wdata_i),
      .code_o(write_code)
  );

  // Storage
  // The read data of the flops or of each macro row is registered before the bank mux and
  // the decode, so only the macro's access time lies in front of that register.
  if (!UseMacro) begin : g_flops
    logic [CodeW-1:0] flops_code;
    logic [CodeW-1:0] code_q;

    mvr_ram_flops #(
        .DEPTH(DEPTH),
        .WIDTH(CodeW)
    ) u_flops (
        .clk_i  (clk_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(write_code),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(flops_code)
    );

    always_ff @(posedge clk_i) begin
      if (access_q) code_q <= flops_code;
    end

    assign stored_code = code_q;
  end else begin : g_macros
    logic [Cols*MacroW-1:0] write_wide;
    logic [Cols*MacroW-1:0] read_wide[Rows];
    logic [Cols*MacroW-1:0] wide_q[2**RowW];
    logic [LocalW-1:0] local_waddr;
    logic [LocalW-1:0] local_raddr;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;
    logic [RowW-1:0] read_row_q;
    logic [RowW-1:0] decode_row_q;

    assign write_wide = (Cols * MacroW)'(write_code);

    if (Rows > 1) begin : g_split
      assign local_waddr = waddr_i[LocalW-1:0];
      assign local_raddr = raddr_i[LocalW-1:0];
      assign write_row   = RowW'(waddr_i >> LocalW);
      assign read_row    = RowW'(raddr_i >> LocalW);
    end else begin : g_single
      assign local_waddr = LocalW'(waddr_i);
      assign local_raddr = LocalW'(raddr_i);
      assign write_row   = '0;
      assign read_row    = '0;
    end

    // Remember the bank of a read for the output mux
    always_ff @(posedge clk_i) begin
      if (re_i) read_row_q <= read_row;
      if (access_q) decode_row_q <= read_row_q;
    end

    assign stored_code = CodeW'(wide_q[decode_row_q]);

    // Tie off the banks past the last row, so the mux never reads past the array
    for (genvar r = Rows; r < 2 ** RowW; r++) begin : g_unused_row
      assign wide_q[r] = '0;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        mvr_ram_macro_dp #(
            .MACRO_DEPTH(MacroDepth),
            .MACRO_W    (MacroW)
        ) u_macro (
            .clk_i  (clk_i),
            .we_i   (we_i && write_row == RowW'(r)),
            .waddr_i(local_waddr),
            .wdata_i(write_wide[c*MacroW+:MacroW]),
            .re_i   (re_i && read_row == RowW'(r)),
            .raddr_i(local_raddr),
            .rdata_o(read_wide[r][c*MacroW+:MacroW])
        );
      end

      // Register the read row's output
      always_ff @(posedge clk_i) begin
        if (access_q && read_row_q == RowW'(r)) wide_q[r] <= read_wide[r];
      end
    end
  end

  // Forward a write to a read of the same row in the same cycle
  // The macros leave such a read undefined, so the new codeword is taken from a register
  // instead, and the flop array follows the same rule. The codeword waits one more cycle
  // beside the registered read data.
  assign bypass = re_i && we_i && raddr_i == waddr_i;

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      bypass_q <= bypass;
      addr_q   <= raddr_i;
    end
    if (bypass) bypass_code <= write_code;
    if (access_q) begin
      decode_bypass_q <= bypass_q;
      decode_addr_q   <= addr_q;
    end
    if (access_q && bypass_q) bypass_code_q <= bypass_code;
  end

  assign read_code = decode_bypass_q ? bypass_code_q : stored_code;

  // Track reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q   <= 1'b0;
      read_q     <= 1'b0;
      rvalid     <= 1'b0;
      ecc_corr   <= 1'b0;
      ecc_uncorr <= 1'b0;
    end else begin
      access_q   <= re_i;
      read_q     <= access_q;
      rvalid     <= read_q;
      ecc_corr   <= read_q && corrected;
      ecc_uncorr <= read_q && uncorrected;
    end
  end

  // Decode and register read data
  mvr_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i       (read_code),
      .data_o       (decoded),
      .corrected_o  (corrected),
      .uncorrected_o(uncorrected),
      .syndrome_o   (unused_syndrome)
  );

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      rdata_o    <= decoded;
      rpoison_o  <= uncorrected;
      ecc_addr_o <= decode_addr_q;
    end
  end

  assign rvalid_o     = rvalid;
  assign ecc_corr_o   = ecc_corr;
  assign ecc_uncorr_o = ecc_uncorr;

`ifndef SYNTHESIS
  // The checks use the reset only to disable themselves
  // verilator lint_off SYNCASYNCNET
  // Backdoor for ECC tests: <RAM instance>.flip_bit(addr, bitpos) inverts bit bitpos of the
  // stored codeword at addr (data in bits DATA_W-1:0, check bits above). It reaches the flop
  // array or the macro model that holds the bit, each of which has a flip_bit of its own at
  // g_flops.u_flops or g_macros.g_row[r].g_col[c].u_macro.g_macro.u_sram.
  // Requests are kept in order, so several flips within one time step all take effect.
  // Each holder counts the requests it has seen from zero, in simulation only.
  // verilator lint_off PROCASSINIT
  event flip_event;
  int flip_rows[$];
  int flip_positions[$];

  task automatic flip_bit(input int addr, input int bitpos);
    assert (addr >= 0 && addr < int'(DEPTH) && bitpos >= 0 && bitpos < int'(CodeW))
    else $fatal(1, "%m: flip_bit(%0d, %0d) outside the array", addr, bitpos);
    flip_rows.push_back(addr);
    flip_positions.push_back(bitpos);
    ->flip_event;
  endtask

  if (!UseMacro) begin : g_flip_flops
    int applied = 0;
    always @(flip_event) begin
      for (; applied < flip_rows.size(); applied++) begin
        g_flops.u_flops.flip_bit(flip_rows[applied], flip_positions[applied]);
      end
    end
  end else begin : g_flip_macros
    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        localparam int FirstRow = r * MacroDepth;
        localparam int FirstBit = c * MacroW;
        int applied = 0;
        always @(flip_event) begin
          for (; applied < flip_rows.size(); applied++) begin
            if (flip_rows[applied] >= FirstRow && flip_rows[applied] < FirstRow + int'(MacroDepth) &&
                flip_positions[applied] >= FirstBit &&
                flip_positions[applied] < FirstBit + int'(MacroW)) begin
              g_macros.g_row[r].g_col[c].u_macro.flip_bit(flip_rows[applied] - FirstRow,
                                                          flip_positions[applied] - FirstBit);
            end
          end
        end
      end
    end
  end

  // verilator lint_on PROCASSINIT

  // Report the mapping once
  initial begin
    if (!MeetsClock)
      $warning(
          "%m: %s %0dx%0d reads too slowly for the clock on any macro",
          ARRAY_ID.name(),
          DEPTH,
          CodeW
      );
    if (UseMacro)
      $info(
          "%m: %s %0dx%0d on %0d x %0d macros of %0dx%0d",
          ARRAY_ID.name(),
          DEPTH,
          CodeW,
          Rows,
          Cols,
          MacroDepth,
          MacroW
      );
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({we_i, re_i}))
  else $error("%s: unknown enable", ARRAY_ID.name());

  assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> !$isunknown(
      waddr_i
  ) && 32'(waddr_i) < DEPTH)
  else $error("%s: write address unknown or out of range", ARRAY_ID.name());

  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> !$isunknown(
      raddr_i
  ) && 32'(raddr_i) < DEPTH)
  else $error("%s: read address unknown or out of range", ARRAY_ID.name());

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q |-> !$isunknown(read_code))
  else $error("%s: read of a row never written", ARRAY_ID.name());

  assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> ##(mvr_pkg::RAM_READ_LATENCY) rvalid_o)
  else $error("%s: read data late", ARRAY_ID.name());

  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_o |-> $past(
      re_i, mvr_pkg::RAM_READ_LATENCY
  ))
  else $error("%s: read data without a read", ARRAY_ID.name());

  assert property (@(posedge clk_i) disable iff (!rst_ni) ecc_corr || ecc_uncorr |-> rvalid)
  else $error("%s: ECC event without a read", ARRAY_ID.name());

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ecc_corr && ecc_uncorr))
  else $error("%s: corrected and uncorrectable at once", ARRAY_ID.name());
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
