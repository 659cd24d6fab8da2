// Held-field SECDED decoder

module pml_ecc_dec
  import pml_pkg::*;
#(
    parameter  int WIDTH   = 8,
    localparam int CHECK_W = ecc_check_w(WIDTH)
) (
    input  logic [  WIDTH-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_single,
    output logic               o_double
);

  localparam int HAMMING_W = CHECK_W - 1;

  logic [  CHECK_W-1:0] recomputed;
  logic [HAMMING_W-1:0] syndrome;
  logic                 parity;
  logic [    WIDTH-1:0] data_flip;
  logic [    WIDTH-1:0] correction;
  logic [HAMMING_W-1:0] check_flip;
  logic                 known;

  // Recompute the checks
  pml_ecc_enc #(
      .WIDTH(WIDTH)
  ) u_enc (
      .i_data (i_data),
      .o_check(recomputed)
  );

  assign syndrome = i_check[HAMMING_W-1:0] ^ recomputed[HAMMING_W-1:0];
  assign parity   = ^{i_data, i_check};

  // Only the Hamming part of the recomputed checks is compared
  logic unused_parity;
  assign unused_parity = recomputed[HAMMING_W];

  // Match every data position in parallel
  for (genvar i = 0; i < WIDTH; i++) begin : g_data_position
    localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(ecc_position(i));
    assign data_flip[i] = parity & (syndrome == POSITION);
  end

  // Match the check positions
  for (genvar j = 0; j < HAMMING_W; j++) begin : g_check_position
    localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(1) << j;
    assign check_flip[j] = syndrome == POSITION;
  end

  // Classify and correct
  // An odd flip count whose syndrome names no position is three or more flips
  // and is reported as uncorrectable.
  assign known    = (syndrome == '0) | (|data_flip) | (|check_flip);
  assign o_single = parity & known;
  assign o_double = (parity | (|syndrome)) & ~o_single;
  assign correction = data_flip;
  assign o_data   = i_data ^ correction;

  // Assertions
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown({i_data, i_check})) begin
      a_one_class :
      assert (!(o_single && o_double))
      else $error("syndrome %h classed as both single and double", syndrome);
      a_one_flip :
      assert ($countones(data_flip) <= 1)
      else $error("syndrome %h matches more than one data position", syndrome);
    end
  end
`endif

endmodule
