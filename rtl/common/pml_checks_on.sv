// Assertion enable after reset

module pml_checks_on (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_on
);

`ifndef SYNTHESIS
  // Enable the checks one edge after a reset has been seen
  // The simulator reads disable iff on current values, so an enable that rose
  // in the reset edge itself would check the state from before the reset.
  logic reset_seen;
  logic on_r;

  initial begin
    reset_seen = 1'b0;
    on_r       = 1'b0;
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) reset_seen <= 1'b1;
    on_r <= reset_seen;
  end

  assign o_on = on_r;
`else
  assign o_on = 1'b0;

  logic unused_inputs;
  assign unused_inputs = i_clk ^ i_rst_n;
`endif

endmodule
