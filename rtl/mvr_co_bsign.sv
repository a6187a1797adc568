// Write-signature hash at one beat a cycle

module mvr_co_bsign #(
    localparam int unsigned LINE_W = mvr_pkg::AXI_ADDR_W - 4
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            job_start_i,
    // Restart the alternation after a flush
    input  logic                            clear_i,
    // Beat address in 16-byte units, then the beat's data the next cycle
    input  logic                            beat_i,
    input  logic               [LINE_W-1:0] line_i,
    input  logic                            data_valid_i,
    input  mvr_pkg::axi_data_t              data_i,
    // Sum of the hashes since the job start
    output logic               [      31:0] signature_o,
    output logic                            busy_o
);

  logic unit_q;
  logic data_unit_q;
  logic [1:0] unit_busy;
  logic [31:0] unit_signature[2];

  // Alternate beats between two hash units
  // A beat's hash takes an address step and a data step, so one unit keeps up with a beat
  // every other cycle. The hashes are summed, so the split does not change the signature.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_q      <= 1'b0;
      data_unit_q <= 1'b0;
    end else begin
      if (beat_i) begin
        data_unit_q <= unit_q;
        unit_q      <= !unit_q;
      end
      if (clear_i) unit_q <= 1'b0;
    end
  end

  for (genvar unit = 0; unit < 2; unit++) begin : g_hash
    mvr_co_bhash u_hash (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .job_start_i(job_start_i),
        .addr_step_i(beat_i && unit_q == unit[0]),
        .line_i     (line_i),
        .data_step_i(data_valid_i && data_unit_q == unit[0]),
        .data_i     (data_i),
        .signature_o(unit_signature[unit]),
        .busy_o     (unit_busy[unit])
    );
  end

  assign signature_o = unit_signature[0] + unit_signature[1];
  assign busy_o      = unit_busy != '0;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid_i |-> $past(beat_i))
  else $error("beat data without its address the cycle before");
`endif

endmodule
