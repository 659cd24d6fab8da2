// Classifier and correction mask of a covered stored word

module pml_word_fix
  import pml_pkg::*;
#(
    parameter  int WIDTH   = 64,
    localparam int CHECK_W = word_check_w(WIDTH)
) (
    input  logic [CHECK_W-1:0] i_syndrome,
    output logic [  WIDTH-1:0] o_flip,
    output logic [CHECK_W-1:0] o_check_flip,
    output logic               o_single,
    output logic               o_double
);

  if (WIDTH == TCM_DATA_W) begin : g_secded
    logic [CHECK_W-1:0] check_flip;

    // Match every data column and the weight-one check columns
    for (genvar i = 0; i < WIDTH; i++) begin : g_data_column
      localparam logic [CHECK_W-1:0] COLUMN = secded_column(i);
      assign o_flip[i] = i_syndrome == COLUMN;
    end

    for (genvar j = 0; j < CHECK_W; j++) begin : g_check_column
      localparam logic [CHECK_W-1:0] COLUMN = CHECK_W'(1) << j;
      assign check_flip[j] = i_syndrome == COLUMN;
    end

    assign o_check_flip = check_flip;
    assign o_single = (|o_flip) | (|check_flip);
    assign o_double = (|i_syndrome) & ~o_single;
  end else begin : g_hamming
    localparam int HAMMING_W = CHECK_W - 1;

    logic                 parity;
    logic [HAMMING_W-1:0] syndrome;
    logic [HAMMING_W-1:0] check_flip;
    logic                 known;

    assign parity   = i_syndrome[HAMMING_W];
    assign syndrome = i_syndrome[HAMMING_W-1:0];

    for (genvar i = 0; i < WIDTH; i++) begin : g_data_position
      localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(ecc_position(i));
      assign o_flip[i] = parity & (syndrome == POSITION);
    end

    for (genvar j = 0; j < HAMMING_W; j++) begin : g_check_position
      localparam logic [HAMMING_W-1:0] POSITION = HAMMING_W'(1) << j;
      assign check_flip[j] = syndrome == POSITION;
    end

    // An odd flip count whose syndrome names no position is three or more
    // flips and is uncorrectable.
    assign known    = (syndrome == '0) | (|o_flip) | (|check_flip);
    assign o_check_flip = parity ? {syndrome == '0, check_flip} : '0;
    assign o_single = parity & known;
    assign o_double = (parity | (|syndrome)) & ~o_single;
  end

  // Assertions
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(i_syndrome)) begin
      a_one_class :
      assert (!(o_single && o_double))
      else $error("syndrome %h classed as both single and double", i_syndrome);
      a_one_flip :
      assert ($countones({o_check_flip, o_flip}) <= 1)
      else $error("syndrome %h matches more than one bit", i_syndrome);
    end
  end
`endif

endmodule
