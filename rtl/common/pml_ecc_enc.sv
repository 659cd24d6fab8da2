// Held-field SECDED encoder

module pml_ecc_enc
  import pml_pkg::*;
#(
    parameter  int WIDTH   = 8,
    localparam int CHECK_W = ecc_check_w(WIDTH)
) (
    input  logic [  WIDTH-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  localparam int HAMMING_W = CHECK_W - 1;

  logic [HAMMING_W-1:0] hamming;
  logic [WIDTH-1:0][HAMMING_W-1:0] term;

  // Each data bit's position, fixed at elaboration, where the bit is set
  for (genvar i = 0; i < WIDTH; i++) begin : g_bit
    localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(ecc_position(i));
    assign term[i] = i_data[i] ? POSITION : '0;
  end

  // Fold the positions into the checks
  always_comb begin
    hamming = '0;
    for (int unsigned i = 0; i < WIDTH; i++) hamming ^= term[i];
  end

  // Close with the parity of the stored word
  assign o_check = {^{i_data, hamming}, hamming};

endmodule
