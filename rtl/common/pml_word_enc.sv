// Check-bit encoder of a covered stored word

module pml_word_enc
  import pml_pkg::*;
#(
    parameter  int WIDTH   = 64,
    localparam int CHECK_W = word_check_w(WIDTH)
) (
    input  logic [  WIDTH-1:0] i_data,
    output logic [CHECK_W-1:0] o_check
);

  // The (72,64) code on 64-bit words, the extended Hamming code otherwise
  if (WIDTH == TCM_DATA_W) begin : g_secded
    assign o_check = secded_check(i_data);
  end else begin : g_hamming
    pml_ecc_enc #(
        .WIDTH(WIDTH)
    ) u_enc (
        .i_data (i_data),
        .o_check(o_check)
    );
  end

endmodule
