// Skid buffer

module mvr_skid #(
    parameter type T = logic [7:0]
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic in_valid_i,
    output logic in_ready_o,
    input  T     in_data_i,
    output logic out_valid_o,
    input  logic out_ready_i,
    output T     out_data_o
);

  logic out_valid;
  logic skid_valid;
  T     out_data;
  T     skid_data;
  logic in_fire;
  logic out_free;
  logic running;

  assign in_ready_o  = running && !skid_valid;
  assign out_valid_o = out_valid;
  assign out_data_o  = out_data;
  assign in_fire     = in_valid_i && in_ready_o;
  assign out_free    = !out_valid || out_ready_i;

  // Refuse input until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running <= 1'b0;
    else running <= 1'b1;
  end

  // Track occupancy
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (out_free) begin
      out_valid  <= skid_valid || in_fire;
      skid_valid <= 1'b0;
    end else if (in_fire) begin
      skid_valid <= 1'b1;
    end
  end

  // Move payload
  always_ff @(posedge clk_i) begin
    if (out_free) begin
      if (skid_valid) out_data <= skid_data;
      else if (in_fire) out_data <= in_data_i;
    end else if (in_fire) begin
      skid_data <= in_data_i;
    end
  end

`ifndef SYNTHESIS
  // The checks use the reset only to disable themselves
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ))
  else $error("output dropped or changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) skid_valid |-> out_valid)
  else $error("skid entry without an output entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i && !in_ready_o |=> in_valid_i)
  else $error("input withdrawn before it was accepted");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
