// SECDED (72,64) decoder

module pml_secded_dec
  import pml_pkg::*;
(
    input logic [TCM_CODE_W-1:0] i_code,

    output logic [TCM_CHECK_W-1:0] o_syndrome,
    output logic                   o_single,
    output logic                   o_double,
    output logic [ TCM_DATA_W-1:0] o_data
);

  logic [ TCM_DATA_W-1:0] code_data;
  logic [TCM_CHECK_W-1:0] code_check;
  logic [TCM_CHECK_W-1:0] syndrome;
  logic [ TCM_DATA_W-1:0] data_flip;
  logic [TCM_CHECK_W-1:0] check_flip;
  logic [ TCM_DATA_W-1:0] correction;

  assign code_data  = i_code[TCM_DATA_W-1:0];
  assign code_check = i_code[TCM_CODE_W-1:TCM_DATA_W];

  // Recompute the check bits
  assign syndrome   = code_check ^ secded_check(code_data);

  // Match every data column in parallel
  for (genvar i = 0; i < TCM_DATA_W; i++) begin : g_data_column
    localparam logic [TCM_CHECK_W-1:0] COLUMN = secded_column(i);
    assign data_flip[i] = (syndrome == COLUMN);
  end

  // Match the weight-one check columns
  for (genvar j = 0; j < TCM_CHECK_W; j++) begin : g_check_column
    localparam logic [TCM_CHECK_W-1:0] COLUMN = TCM_CHECK_W'(1) << j;
    assign check_flip[j] = (syndrome == COLUMN);
  end

  // Classify and correct
  // The correction term is a net of its own so that a testbench can force it.
  assign correction = data_flip;
  assign o_syndrome = syndrome;
  assign o_single   = (|data_flip) | (|check_flip);
  assign o_double   = (|syndrome) & ~o_single;
  assign o_data     = code_data ^ correction;

  // Assertions
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(i_code)) begin
      a_one_class :
      assert (!(o_single && o_double))
      else $error("syndrome %h classed as both single and double", syndrome);
      a_one_flip :
      assert ($countones({data_flip, check_flip}) <= 1)
      else $error("syndrome %h matches more than one column", syndrome);
    end
  end
`endif

endmodule
