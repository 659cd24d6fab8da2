// Reset synchronizer

module pml_reset_sync (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  logic meta_r;
  logic sync_r;

  // Release two edges after the input rises
  // The input is an asynchronous board reset, so it is sampled like data and
  // the synchronized copy is used as a synchronous reset everywhere else.
  always_ff @(posedge i_clk) begin
    meta_r <= i_rst_n;
    sync_r <= meta_r & i_rst_n;
  end

  assign o_rst_n = sync_r;

endmodule
