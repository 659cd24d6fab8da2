// Syndrome of a covered stored word

module pml_word_syn
  import pml_pkg::*;
#(
    parameter  int WIDTH   = 64,
    localparam int CHECK_W = word_check_w(WIDTH)
) (
    input  logic [  WIDTH-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [CHECK_W-1:0] o_syndrome
);

  logic [CHECK_W-1:0] recomputed;

  pml_word_enc #(
      .WIDTH(WIDTH)
  ) u_enc (
      .i_data (i_data),
      .o_check(recomputed)
  );

  // The extended Hamming syndrome carries the parity of the whole stored word
  // in its top bit, which is what the classifier needs.
  if (WIDTH == TCM_DATA_W) begin : g_secded
    assign o_syndrome = i_check ^ recomputed;
  end else begin : g_hamming
    localparam int HAMMING_W = CHECK_W - 1;
    logic unused_parity;
    assign unused_parity = recomputed[HAMMING_W];
    assign o_syndrome = {^{i_data, i_check}, i_check[HAMMING_W-1:0] ^ recomputed[HAMMING_W-1:0]};
  end

endmodule
