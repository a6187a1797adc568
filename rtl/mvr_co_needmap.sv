// Compositor need map

module mvr_co_needmap #(
    parameter  int unsigned ROWS    = 130,
    parameter  int unsigned COLUMNS = 16,
    localparam int unsigned ROW_W   = $clog2(ROWS)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Every word to zero, ahead of this cycle's writes
    input  logic                              clear_i,
    // Planes cleared for another layer, ahead of this cycle's need
    input  logic                [        1:0] take_over_i,
    // Columns needed in one or two adjacent rows of one plane
    input  logic                              need_i,
    input  logic                              need_plane_i,
    input  logic                [  ROW_W-1:0] need_row_lo_i,
    input  logic                [  ROW_W-1:0] need_row_hi_i,
    input  logic                [COLUMNS-1:0] need_cols_i,
    // Row that a block report is checked against, before this cycle's need
    input  logic                              check_i,
    input  logic                              check_plane_i,
    input  logic                [  ROW_W-1:0] check_row_i,
    output logic                [COLUMNS-1:0] check_cols_o,
    output logic                              uncorrectable_o,
    output mvr_pkg::ecc_event_t               ecc_o
);

  import mvr_pkg::*;

  localparam int unsigned CheckW = secded_check_w(COLUMNS);
  localparam int unsigned CodeW = COLUMNS + CheckW;
  localparam int unsigned Words = ROWS / 2;
  localparam int unsigned WordW = Words > 1 ? $clog2(Words) : 1;
  localparam int unsigned LogBase = 1024;
  localparam int unsigned PlaneStride = 256;
  localparam int unsigned AddressW = $clog2(2 * PlaneStride);

  // Read ports: the need's row of each parity, then the checked row
  localparam int unsigned Ports = 3;
  localparam int unsigned CheckPort = 2;

  typedef logic [CodeW-1:0] code_t;
  typedef logic [COLUMNS-1:0] cols_t;
  typedef logic [AddressW-1:0] address_t;

  logic [1:0] need_touch;
  logic [ROW_W-1:0] need_row[2];
  logic [Ports-1:0] port_plane;
  logic [ROW_W-1:0] port_row[Ports];
  code_t port_code[Ports];
  cols_t port_cols[Ports];
  logic [Ports-1:0] port_corrected;
  logic [Ports-1:0] port_uncorrected;
  logic [Ports-1:0] read;
  logic duplicate;
  logic fix;
  code_t need_code[2];
  code_t fix_code;

  // Find the row of each parity that the need changes
  always_comb begin
    for (int unsigned parity = 0; parity < 2; parity++) begin
      need_touch[parity] = need_i &&
          (need_row_lo_i[0] == parity[0] || need_row_hi_i[0] == parity[0]);
      need_row[parity] = need_row_lo_i[0] == parity[0] ? need_row_lo_i : need_row_hi_i;
      port_row[parity] = need_row[parity];
      port_plane[parity] = need_plane_i;
    end
    port_row[CheckPort]   = check_row_i;
    port_plane[CheckPort] = check_plane_i;
  end

  // ---------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------

  // Hold each plane's rows in two banks by row parity
  // A need names two adjacent rows at most, so it reads and writes one word of each bank.
  // The words are plain always blocks, because the backdoor below also writes them in
  // simulation.
  for (genvar plane = 0; plane < 2; plane++) begin : g_plane
    for (genvar parity = 0; parity < 2; parity++) begin : g_parity
      code_t code_q[Words];
      code_t need_stored;
      code_t check_stored;
      logic need_here;
      logic fix_here;

      // Read the need's word and the checked word
      always_comb begin
        need_stored  = '0;
        check_stored = '0;
        for (int unsigned word = 0; word < Words; word++) begin
          if (need_row[parity][ROW_W-1:1] == WordW'(word)) need_stored = code_q[word];
          if (check_row_i[ROW_W-1:1] == WordW'(word)) check_stored = code_q[word];
        end
      end

      assign need_here = need_touch[parity] && need_plane_i == plane[0];
      assign fix_here  = fix && check_plane_i == plane[0] && check_row_i[0] == parity[0];

      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          for (int unsigned word = 0; word < Words; word++) code_q[word] <= '0;
        end else if (clear_i) begin
          for (int unsigned word = 0; word < Words; word++) code_q[word] <= '0;
        end else begin
          for (int unsigned word = 0; word < Words; word++) begin
            if (need_here && need_row[parity][ROW_W-1:1] == WordW'(word)) begin
              code_q[word] <= need_code[parity];
            end else if (fix_here && check_row_i[ROW_W-1:1] == WordW'(word)) begin
              code_q[word] <= fix_code;
            end else if (take_over_i[plane]) begin
              code_q[word] <= '0;
            end
          end
        end
      end
    end
  end

  // Pick each port's word from its plane and parity
  logic [1:0] check_bank;

  assign check_bank = {check_plane_i, check_row_i[0]};

  always_comb begin
    if (need_plane_i) begin
      port_code[0] = g_plane[1].g_parity[0].need_stored;
      port_code[1] = g_plane[1].g_parity[1].need_stored;
    end else begin
      port_code[0] = g_plane[0].g_parity[0].need_stored;
      port_code[1] = g_plane[0].g_parity[1].need_stored;
    end
    case (check_bank)
      2'b00:   port_code[CheckPort] = g_plane[0].g_parity[0].check_stored;
      2'b01:   port_code[CheckPort] = g_plane[0].g_parity[1].check_stored;
      2'b10:   port_code[CheckPort] = g_plane[1].g_parity[0].check_stored;
      default: port_code[CheckPort] = g_plane[1].g_parity[1].check_stored;
    endcase
  end

  // ---------------------------------------------------------------------
  // Decode, merge and write back
  // ---------------------------------------------------------------------

  cols_t port_data[Ports];

  for (genvar port = 0; port < Ports; port++) begin : g_port
    logic [CheckW-1:0] unused_syndrome;

    mvr_secded_dec #(
        .DATA_W(COLUMNS)
    ) u_dec (
        .code_i       (port_code[port]),
        .data_o       (port_data[port]),
        .corrected_o  (port_corrected[port]),
        .uncorrected_o(port_uncorrected[port]),
        .syndrome_o   (unused_syndrome)
    );

    // Use an uncorrectable word as 0
    assign port_cols[port] = port_uncorrected[port] ? '0 : port_data[port];
  end

  // Count a word once a cycle, also when the need and the check both read it
  // A plane taken over is not read, because its words are replaced.
  logic [1:0] need_read;

  assign need_read = take_over_i[need_plane_i] ? 2'b00 : need_touch;
  assign duplicate = need_read[check_row_i[0]] && need_plane_i == check_plane_i &&
      need_row[check_row_i[0]] == check_row_i;
  assign read = {check_i && !duplicate, need_read};

  // Merge the need's columns into the corrected word
  for (genvar parity = 0; parity < 2; parity++) begin : g_merge
    mvr_secded_enc #(
        .DATA_W(COLUMNS)
    ) u_enc (
        .data_i((take_over_i[need_plane_i] ? '0 : port_cols[parity]) | need_cols_i),
        .code_o(need_code[parity])
    );
  end

  // Write every checked word back, which changes it only when it was corrected or found
  // uncorrectable
  // The enable then waits for no decoder. A word that the need also writes takes the need's
  // merge instead.
  assign fix = read[CheckPort];

  mvr_secded_enc #(
      .DATA_W(COLUMNS)
  ) u_fix_enc (
      .data_i(port_cols[CheckPort]),
      .code_o(fix_code)
  );

  // Give the checked word unmasked, because an uncorrectable read sets the flag by itself
  assign check_cols_o = port_data[CheckPort];
  assign uncorrectable_o = (read & port_uncorrected) != '0;

  // ---------------------------------------------------------------------
  // Error events
  // ---------------------------------------------------------------------

  // Log the lowest word with an error, numbered by plane and row
  // The words are ordered ahead of the decoders, which then only pick one of them.
  address_t port_address[Ports];
  logic [Ports-1:0] port_error;
  logic [Ports-1:0] below[Ports];
  address_t event_address;

  always_comb begin
    for (int unsigned port = 0; port < Ports; port++) begin
      port_address[port] = address_t'(32'(port_plane[port]) * PlaneStride + 32'(port_row[port]));
      port_error[port]   = read[port] && (port_corrected[port] || port_uncorrected[port]);
    end
    for (int unsigned port = 0; port < Ports; port++) begin
      for (int unsigned other = 0; other < Ports; other++) begin
        below[port][other] = port_address[other] < port_address[port] ||
            (port_address[other] == port_address[port] && other < port);
      end
    end
    event_address = '0;
    for (int unsigned port = 0; port < Ports; port++) begin
      if (port_error[port] && (port_error & below[port]) == '0) begin
        event_address |= port_address[port];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_o <= '{corrected: '0, uncorrected: '0, array_id: ARR_ACCUM, index: '0};
    end else begin
      ecc_o <= '{
          corrected: ecc_count_t'($countones(read & port_corrected)),
          uncorrected: ecc_count_t'($countones(read & port_uncorrected)),
          array_id: ARR_ACCUM,
          index: 32'(LogBase) + 32'(event_address)
      };
    end
  end

  // ---------------------------------------------------------------------
  // Checks and backdoor
  // ---------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (ROWS % 2 == 0 && ROWS <= PlaneStride && Words * CodeW <= RAM_FLOP_BITS_MAX)
    else $fatal(1, "need map of %0d rows of %0d bits does not fit its banks", ROWS, CodeW);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      need_i |-> need_row_hi_i - need_row_lo_i <= ROW_W'(1) && need_row_hi_i < ROW_W'(ROWS))
  else $error("need of rows %0d to %0d", need_row_lo_i, need_row_hi_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_i |-> !take_over_i[check_plane_i] && check_row_i < ROW_W'(ROWS))
  else $error("check of row %0d in a plane taken over", check_row_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni) need_i |-> !clear_i)
  else $error("need in a clear");

  // Backdoor for ECC tests: <map instance>.flip_bit(word, bitpos) inverts bit bitpos of the
  // codeword of row word % 256 in plane word / 256 (data in bits COLUMNS-1:0)
  task automatic flip_bit(input int word, input int bitpos);
    int row;
    int plane;
    row   = word % int'(PlaneStride);
    plane = word / int'(PlaneStride);
    assert (plane < 2 && row < int'(ROWS) && bitpos >= 0 && bitpos < int'(CodeW))
    else $fatal(1, "%m: flip_bit(%0d, %0d) outside the map", word, bitpos);
    case ({
      plane[0], row[0]
    })
      2'b00:
      g_plane[0].g_parity[0].code_q[row/2][bitpos] = ~g_plane[0].g_parity[0].code_q[row/2][bitpos];
      2'b01:
      g_plane[0].g_parity[1].code_q[row/2][bitpos] = ~g_plane[0].g_parity[1].code_q[row/2][bitpos];
      2'b10:
      g_plane[1].g_parity[0].code_q[row/2][bitpos] = ~g_plane[1].g_parity[0].code_q[row/2][bitpos];
      default:
      g_plane[1].g_parity[1].code_q[row/2][bitpos] = ~g_plane[1].g_parity[1].code_q[row/2][bitpos];
    endcase
  endtask

  // Give the ECC test's probe the words read and written in this cycle, numbered as flip_bit
  // numbers them
  function automatic int read_word(logic [1:0] port);
    if (!read[port]) return -1;
    return int'(port_plane[port]) * int'(PlaneStride) + int'(port_row[port]);
  endfunction

  function automatic bit read_corrected(logic [1:0] port);
    return read[port] && port_corrected[port];
  endfunction

  function automatic bit read_uncorrected(logic [1:0] port);
    return read[port] && port_uncorrected[port];
  endfunction

  function automatic bit word_written(int word);
    int row;
    int plane;
    row   = word % int'(PlaneStride);
    plane = word / int'(PlaneStride);
    if (clear_i || take_over_i[plane]) return 1'b1;
    for (int unsigned parity = 0; parity < 2; parity++) begin
      if (need_touch[parity] && int'(need_plane_i) == plane && int'(need_row[parity]) == row) begin
        return 1'b1;
      end
    end
    return fix && int'(check_plane_i) == plane && int'(check_row_i) == row;
  endfunction
`endif

endmodule
