// Held-entry check bits

module pml_held_enc
  import pml_pkg::*;
#(
    parameter int LANES = 0,
    parameter int FIELDS_W = 8,
    localparam int WIDTH = LANES * TCM_DATA_W + FIELDS_W,
    localparam int STORE_W = LANES * TCM_CODE_W + FIELDS_W + ecc_check_w(FIELDS_W)
) (
    input  logic [  WIDTH-1:0] i_data,
    output logic [STORE_W-1:0] o_word
);

  localparam int LANE_DATA_W = LANES * TCM_DATA_W;
  localparam int FIELD_CHECK_W = ecc_check_w(FIELDS_W);
  localparam int FIELD_CHECK_LSB = WIDTH + LANES * TCM_CHECK_W;

  // Keep the entry as it came
  assign o_word[WIDTH-1:0] = i_data;

  // Add a (72,64) code to each data lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign o_word[WIDTH+lane*TCM_CHECK_W+:TCM_CHECK_W] = secded_check(
        i_data[lane*TCM_DATA_W+:TCM_DATA_W]
    );
  end

  // Add one codeword over the other fields
  pml_ecc_enc #(
      .WIDTH(FIELDS_W)
  ) u_field (
      .i_data (i_data[WIDTH-1:LANE_DATA_W]),
      .o_check(o_word[FIELD_CHECK_LSB+:FIELD_CHECK_W])
  );

endmodule
