// Reset synchronizer

module pml_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  logic [STAGES-1:0] stage_r;

  // Assert at the next edge, release STAGES edges after the input rises
  // The input is an asynchronous board reset, so it is sampled like data and
  // the synchronized copy is used as a synchronous reset everywhere else.
  always_ff @(posedge i_clk) begin
    stage_r <= {stage_r[STAGES-2:0], 1'b1} & {STAGES{i_rst_n}};
  end

  assign o_rst_n = stage_r[STAGES-1];

endmodule
