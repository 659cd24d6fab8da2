// Decoder of a covered stored word

module pml_word_dec
  import pml_pkg::*;
#(
    parameter  int WIDTH   = 64,
    localparam int CHECK_W = word_check_w(WIDTH)
) (
    input  logic [  WIDTH-1:0] i_data,
    input  logic [CHECK_W-1:0] i_check,
    output logic [  WIDTH-1:0] o_data,
    output logic [CHECK_W-1:0] o_check,
    output logic               o_single,
    output logic               o_check_single,
    output logic               o_double
);

  logic [CHECK_W-1:0] syndrome;
  logic [  WIDTH-1:0] correction;
  logic [CHECK_W-1:0] check_correction;

  pml_word_syn #(
      .WIDTH(WIDTH)
  ) u_syn (
      .i_data    (i_data),
      .i_check   (i_check),
      .o_syndrome(syndrome)
  );

  pml_word_fix #(
      .WIDTH(WIDTH)
  ) u_fix (
      .i_syndrome  (syndrome),
      .o_flip      (correction),
      .o_check_flip(check_correction),
      .o_single    (o_single),
      .o_double    (o_double)
  );

  // Correct the whole codeword, and flag a single that names a check bit
  assign o_data = i_data ^ correction;
  assign o_check = i_check ^ check_correction;
  assign o_check_single = |check_correction;

endmodule
