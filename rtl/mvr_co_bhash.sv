// Write-signature beat hash

module mvr_co_bhash #(
    localparam int unsigned LINE_W = mvr_pkg::AXI_ADDR_W - 4
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            job_start_i,
    // Beat address in 16-byte units, then the beat's data a later cycle
    input  logic                            addr_step_i,
    input  logic               [LINE_W-1:0] line_i,
    input  logic                            data_step_i,
    input  mvr_pkg::axi_data_t              data_i,
    // Sum of the hashes since the job start
    output logic               [      31:0] signature_o,
    output logic                            busy_o
);

  import mvr_pkg::*;

  localparam int unsigned AddrBytes = 5;
  localparam int unsigned DataBytes = 16;

  logic crc_valid;
  logic data_step;
  logic [127:0] crc_data;
  logic [4:0] crc_bytes;
  logic [31:0] crc;
  logic [CRC32_LATENCY-1:0] sum_q;
  logic sum_ready_q;
  logic [31:0] sum_term_q;
  logic [31:0] signature_q;

  // Start the CRC on the address, then run the data through it
  assign data_step = data_step_i && !addr_step_i;
  assign crc_valid = addr_step_i || data_step_i;

  always_comb begin
    crc_data  = data_i;
    crc_bytes = 5'(DataBytes);
    if (addr_step_i) begin
      crc_data  = 128'(line_i);
      crc_bytes = 5'(AddrBytes);
    end
  end

  mvr_crc32 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .init_i (addr_step_i),
      .valid_i(crc_valid),
      .data_i (crc_data),
      .bytes_i(crc_bytes),
      .crc_o  (crc)
  );

  // Add each hash a cycle after it leaves the CRC unit
  // The CRC register also fans out to the whole update matrix and is too slow to feed the
  // adder directly.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q       <= '0;
      sum_ready_q <= 1'b0;
      signature_q <= '0;
    end else begin
      sum_q       <= {sum_q[CRC32_LATENCY-2:0], data_step};
      sum_ready_q <= sum_q[CRC32_LATENCY-1] && !job_start_i;
      if (job_start_i) signature_q <= '0;
      else if (sum_ready_q) signature_q <= signature_q + sum_term_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sum_term_q <= crc;
  end

  assign signature_o = signature_q;
  assign busy_o      = sum_q != '0 || sum_ready_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(addr_step_i && data_step_i))
  else $error("address and data step in one cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({addr_step_i, data_step_i}))
  else $error("unknown step input");
`endif

endmodule
