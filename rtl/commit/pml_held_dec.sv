// Held-entry correction

module pml_held_dec
  import pml_pkg::*;
#(
    parameter int LANES = 0,
    parameter int FIELDS_W = 8,
    localparam int WIDTH = LANES * TCM_DATA_W + FIELDS_W,
    localparam int STORE_W = LANES * TCM_CODE_W + FIELDS_W + ecc_check_w(FIELDS_W)
) (
    input  logic [STORE_W-1:0] i_word,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_single,
    output logic               o_lane_bad,
    output logic               o_field_bad
);

  localparam int LANE_DATA_W = LANES * TCM_DATA_W;
  localparam int FIELD_CHECK_W = ecc_check_w(FIELDS_W);
  localparam int FIELD_CHECK_LSB = WIDTH + LANES * TCM_CHECK_W;

  logic [WIDTH-1:0] corrected;
  logic [WIDTH-1:0] correction;
  logic             lane_single;
  logic             field_single;

  // Correct the data lanes
  if (LANES > 0) begin : g_lanes
    pml_secded_correct #(
        .LANES(LANES)
    ) u_lanes (
        .i_data         (i_word[LANE_DATA_W-1:0]),
        .i_check        (i_word[FIELD_CHECK_LSB-1:WIDTH]),
        .o_data         (corrected[LANE_DATA_W-1:0]),
        .o_single       (lane_single),
        .o_uncorrectable(o_lane_bad)
    );
  end else begin : g_no_lanes
    assign lane_single = 1'b0;
    assign o_lane_bad  = 1'b0;
  end

  // Correct the other fields
  pml_ecc_dec #(
      .WIDTH(FIELDS_W)
  ) u_field (
      .i_data  (i_word[WIDTH-1:LANE_DATA_W]),
      .i_check (i_word[FIELD_CHECK_LSB+:FIELD_CHECK_W]),
      .o_data  (corrected[WIDTH-1:LANE_DATA_W]),
      .o_single(field_single),
      .o_double(o_field_bad)
  );

  // Apply the correction as one term over the whole entry
  // Fault-injection tests force this net, so it must stay a separate term.
  assign correction = corrected ^ i_word[WIDTH-1:0];
  assign o_data = i_word[WIDTH-1:0] ^ correction;

  // Flag a corrected single in any codeword, for counting only
  assign o_single = lane_single | field_single;

endmodule
