// Gradient store tag check

module mvr_gr_store_check #(
    parameter int unsigned READS = 5,
    parameter int unsigned BLOCK_BANKS = 16,
    parameter int unsigned BLOCK_DEPTH = 64,
    parameter int unsigned LAYER_BANKS = 8,
    parameter int unsigned LAYER_DEPTH = 512,
    localparam int unsigned TagW = mvr_pkg::PLANE_W + mvr_pkg::BP_COORD_W,
    localparam int unsigned BlockAddrW = $clog2(BLOCK_DEPTH),
    localparam int unsigned LayerAddrW = $clog2(LAYER_DEPTH),
    localparam int unsigned Latency = mvr_pkg::RAM_READ_LATENCY
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 slot_valid_i,
    input logic        [            TagW-1:0]   slot_tag_i,
    input logic                                 block_we_i,
    input logic        [                 3:0]   block_wbank_i,
    input logic        [      BlockAddrW-1:0]   block_waddr_i,
    input logic                                 layer_we_i,
    input logic        [                 2:0]   layer_wbank_i,
    input logic        [      LayerAddrW-1:0]   layer_waddr_i,
    input logic        [     BLOCK_BANKS-1:0]   block_re_i,
    input logic        [      BlockAddrW-1:0]   block_raddr_i [BLOCK_BANKS],
    input logic        [     LAYER_BANKS-1:0]   layer_re_i,
    input logic        [      LayerAddrW-1:0]   layer_raddr_i [LAYER_BANKS],
    input logic                                 return_valid_i,
    input logic        [           READS-1:0]   return_real_i,
    input logic        [           READS-1:0]   return_layer_i,
    input logic        [         4*READS-1:0]   return_bank_i,
    input logic        [      TagW*READS-1:0]   return_tag_i,
    input logic        [           READS-1:0]   return_poison_i
);

  typedef struct {
    bit               valid;
    bit               written;
    logic [TagW-1:0]  tag;
  } word_t;

  // Tags of the words each store holds
  word_t block_words[BLOCK_BANKS][BLOCK_DEPTH];
  word_t layer_words[LAYER_BANKS][LAYER_DEPTH];

  // Reads in flight and the last word each bank returned
  word_t block_line[BLOCK_BANKS][Latency];
  word_t layer_line[LAYER_BANKS][Latency];
  word_t block_out[BLOCK_BANKS];
  word_t layer_out[LAYER_BANKS];

  logic [TagW-1:0] write_tag;
  longint checked;

  initial checked = 0;

  always @(posedge clk_i) begin
    // Show the words read Latency cycles ago
    for (int bank = 0; bank < BLOCK_BANKS; bank++)
    if (block_line[bank][Latency-1].valid) block_out[bank] = block_line[bank][Latency-1];
    for (int bank = 0; bank < LAYER_BANKS; bank++)
    if (layer_line[bank][Latency-1].valid) layer_out[bank] = layer_line[bank][Latency-1];

    // Check each returned word against the sample its read expects
    // An uncorrectable word is skipped, because its samples are dropped and the poison flag
    // already marks every gradient that uses it.
    if (rst_ni === 1'b1 && return_valid_i === 1'b1) begin
      for (int index = 0; index < READS; index++) begin
        if (return_real_i[index] === 1'b1 && return_poison_i[index] !== 1'b1) begin
          word_t found;
          logic [TagW-1:0] wanted;
          int bank;
          bank = int'(return_bank_i[4*index+:4]);
          found = return_layer_i[index] ? layer_out[bank%LAYER_BANKS] : block_out[bank];
          wanted = return_tag_i[TagW*index+:TagW];
          checked++;
          if (!found.written)
            $error("read %0d of %s bank %0d found a word never written, expected m %0d v %0d",
                   index, return_layer_i[index] ? "layer" : "block", bank,
                   wanted[TagW-1-:mvr_pkg::PLANE_W],
                   $signed(wanted[mvr_pkg::BP_COORD_W-1:0]));
          else if (found.tag !== wanted)
            $error("read %0d found m %0d v %0d, expected m %0d v %0d", index,
                   found.tag[TagW-1-:mvr_pkg::PLANE_W],
                   $signed(found.tag[mvr_pkg::BP_COORD_W-1:0]),
                   wanted[TagW-1-:mvr_pkg::PLANE_W],
                   $signed(wanted[mvr_pkg::BP_COORD_W-1:0]));
        end
      end
    end

    // Move the reads along
    for (int stage = Latency - 1; stage > 0; stage--) begin
      for (int bank = 0; bank < BLOCK_BANKS; bank++)
      block_line[bank][stage] = block_line[bank][stage-1];
      for (int bank = 0; bank < LAYER_BANKS; bank++)
      layer_line[bank][stage] = layer_line[bank][stage-1];
    end

    // Take the writes, then the reads, which see a write to their own word
    if (rst_ni === 1'b1 && block_we_i === 1'b1) begin
      block_words[block_wbank_i][block_waddr_i].written = 1'b1;
      block_words[block_wbank_i][block_waddr_i].tag = write_tag;
    end
    if (rst_ni === 1'b1 && layer_we_i === 1'b1) begin
      layer_words[layer_wbank_i][layer_waddr_i].written = 1'b1;
      layer_words[layer_wbank_i][layer_waddr_i].tag = write_tag;
    end
    for (int bank = 0; bank < BLOCK_BANKS; bank++) begin
      block_line[bank][0] = '{valid: 1'b0, written: 1'b0, tag: '0};
      if (rst_ni === 1'b1 && block_re_i[bank] === 1'b1) begin
        block_line[bank][0] = block_words[bank][block_raddr_i[bank]];
        block_line[bank][0].valid = 1'b1;
      end
    end
    for (int bank = 0; bank < LAYER_BANKS; bank++) begin
      layer_line[bank][0] = '{valid: 1'b0, written: 1'b0, tag: '0};
      if (rst_ni === 1'b1 && layer_re_i[bank] === 1'b1) begin
        layer_line[bank][0] = layer_words[bank][layer_raddr_i[bank]];
        layer_line[bank][0].valid = 1'b1;
      end
    end

    // Hold the slot's tag for its write a cycle later
    if (slot_valid_i === 1'b1) write_tag = slot_tag_i;
  end

  final
    if (checked != 0)
      $display("[gradient stores] %m: %0d reads checked against their tags", checked);

endmodule

bind mvr_gradient mvr_gr_store_check #(
    .READS      (Reads),
    .BLOCK_BANKS(BlockBanks),
    .BLOCK_DEPTH(BlockDepth),
    .LAYER_BANKS(LayerBanks),
    .LAYER_DEPTH(LayerDepth)
) u_store_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .slot_valid_i   (valid2_q),
    .slot_tag_i     (write_acc.tag),
    .block_we_i     (own_real_q && !write_layer_q),
    .block_wbank_i  (write_bank_q),
    .block_waddr_i  (write_addr_q),
    .layer_we_i     (tail_write_q),
    .layer_wbank_i  (tail_bank_q),
    .layer_waddr_i  (LayerAddrW'(tail_addr_q)),
    .block_re_i     (block_re),
    .block_raddr_i  (block_raddr),
    .layer_re_i     (layer_re),
    .layer_raddr_i  (layer_raddr),
    .return_valid_i (valid_read_q[StData]),
    .return_real_i  ({
      read_q[StData][4].real_pos,
      read_q[StData][3].real_pos,
      read_q[StData][2].real_pos,
      read_q[StData][1].real_pos,
      read_q[StData][0].real_pos
    }),
    .return_layer_i ({
      read_q[StData][4].layer,
      read_q[StData][3].layer,
      read_q[StData][2].layer,
      read_q[StData][1].layer,
      read_q[StData][0].layer
    }),
    .return_bank_i  ({
      read_q[StData][4].bank,
      read_q[StData][3].bank,
      read_q[StData][2].bank,
      read_q[StData][1].bank,
      read_q[StData][0].bank
    }),
    .return_tag_i   ({
      read_q[StData][4].tag,
      read_q[StData][3].tag,
      read_q[StData][2].tag,
      read_q[StData][1].tag,
      read_q[StData][0].tag
    }),
    .return_poison_i({
      read_poison[4],
      read_poison[3],
      read_poison[2],
      read_poison[1],
      read_poison[0]
    })
);
