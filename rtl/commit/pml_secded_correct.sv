// SECDED correction of 64-bit lanes

module pml_secded_correct
  import pml_pkg::*;
#(
    parameter int LANES = 2
) (
    input  logic [LANES-1:0][ TCM_DATA_W-1:0] i_data,
    input  logic [LANES-1:0][TCM_CHECK_W-1:0] i_check,
    output logic [LANES-1:0][ TCM_DATA_W-1:0] o_data,
    output logic                              o_single,
    output logic                              o_uncorrectable
);

  logic [LANES-1:0] lane_single;
  logic [LANES-1:0] lane_double;

  // Decode each lane as one codeword
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [TCM_CHECK_W-1:0] syndrome;

    pml_secded_dec u_dec (
        .i_code    ({i_check[lane], i_data[lane]}),
        .o_syndrome(syndrome),
        .o_single  (lane_single[lane]),
        .o_double  (lane_double[lane]),
        .o_data    (o_data[lane])
    );

    // Only the correction and the flags leave this module
    logic unused_lane;
    assign unused_lane = ^syndrome;
  end

  assign o_single = |lane_single;
  assign o_uncorrectable = |lane_double;

  // Assertions
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_one_flip :
    assert final ($isunknown(
        {i_check[lane], i_data[lane]}
    ) || $countones(
        o_data[lane] ^ i_data[lane]
    ) <= 1)
    else $error("lane %0d corrected more than one bit", lane);
  end
`endif

endmodule
