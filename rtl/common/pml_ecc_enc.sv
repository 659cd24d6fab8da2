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

  // Fold each data bit into the checks of its position
  always_comb begin
    hamming = '0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (i_data[i]) hamming ^= HAMMING_W'(ecc_position(i));
    end
  end

  // Close with the parity of the stored word
  assign o_check = {^{i_data, hamming}, hamming};

endmodule
