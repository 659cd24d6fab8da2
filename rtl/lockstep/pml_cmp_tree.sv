// Compare tree of one channel pair

module pml_cmp_tree
  import pml_pkg::*;
#(
    parameter int STATE_W = 1024,
    parameter int RFW_W = rf_write_group_w(2, 64),
    parameter int CSRW_W = csr_write_group_w(64),
    parameter int AXI_W = axi_group_w(128),
    parameter int TCM_W = TCM_GROUP_W,
    parameter int IRQ_W = IRQ_GROUP_W,
    parameter int COP_W = cop_group_w(2),
    parameter int RA_W = read_addr_group_w(4)
) (
    input logic [STATE_W-1:0] i_first_state,
    input logic [STATE_W-1:0] i_second_state,
    input logic [  RFW_W-1:0] i_first_rf_write,
    input logic [  RFW_W-1:0] i_second_rf_write,
    input logic [ CSRW_W-1:0] i_first_csr_write,
    input logic [ CSRW_W-1:0] i_second_csr_write,
    input logic [  AXI_W-1:0] i_first_axi,
    input logic [  AXI_W-1:0] i_second_axi,
    input logic [  TCM_W-1:0] i_first_tcm,
    input logic [  TCM_W-1:0] i_second_tcm,
    input logic [  IRQ_W-1:0] i_first_irq,
    input logic [  IRQ_W-1:0] i_second_irq,
    input logic [  COP_W-1:0] i_first_cop,
    input logic [  COP_W-1:0] i_second_cop,
    input logic [   RA_W-1:0] i_first_read_addr,
    input logic [   RA_W-1:0] i_second_read_addr,

    output logic [GROUP_COUNT-1:0] o_mismatch
);

  // Build the state reduction as an explicit heap of two-input ORs, because
  // its result feeds the coordinator register in the same cycle and every leaf
  // must see the same depth.
  localparam int STATE_LEVELS = $clog2(STATE_W);
  localparam int STATE_LEAVES = 1 << STATE_LEVELS;

  for (genvar l = 0; l <= STATE_LEVELS; l++) begin : g_state_level
    logic [(STATE_LEAVES>>l)-1:0] node;

    if (l == 0) begin : g_leaves
      // Flag differing state bits
      assign node = STATE_LEAVES'(i_first_state ^ i_second_state);
    end else begin : g_pairs
      // Merge pairs from the level below
      for (genvar n = 0; n < (STATE_LEAVES >> l); n++) begin : g_node
        assign node[n] = g_state_level[l-1].node[2*n] | g_state_level[l-1].node[2*n+1];
      end
    end
  end

  assign o_mismatch[GRP_STATE] = g_state_level[STATE_LEVELS].node[0];

  // Flag differing output bits
  logic [ RFW_W-1:0] rf_write_diff;
  logic [CSRW_W-1:0] csr_write_diff;
  logic [ AXI_W-1:0] axi_diff;
  logic [ TCM_W-1:0] tcm_diff;
  logic [ IRQ_W-1:0] irq_diff;
  logic [ COP_W-1:0] cop_diff;
  logic [  RA_W-1:0] read_addr_diff;

  assign rf_write_diff = i_first_rf_write ^ i_second_rf_write;
  assign csr_write_diff = i_first_csr_write ^ i_second_csr_write;
  assign axi_diff = i_first_axi ^ i_second_axi;
  assign tcm_diff = i_first_tcm ^ i_second_tcm;
  assign irq_diff = i_first_irq ^ i_second_irq;
  assign cop_diff = i_first_cop ^ i_second_cop;
  assign read_addr_diff = i_first_read_addr ^ i_second_read_addr;

  // Reduce the output groups
  assign o_mismatch[GRP_RF_WRITE] = |rf_write_diff;
  assign o_mismatch[GRP_CSR_WRITE] = |csr_write_diff;
  assign o_mismatch[GRP_AXI] = |axi_diff;
  assign o_mismatch[GRP_TCM] = |tcm_diff;
  assign o_mismatch[GRP_IRQ] = |irq_diff;
  assign o_mismatch[GRP_COP] = |cop_diff;
  assign o_mismatch[GRP_READ_ADDR] = |read_addr_diff;

`ifndef SYNTHESIS
  // Check the state tree against a plain compare
  // A fault-injection testbench clears plain_check_on before it plants a stuck
  // leaf, because the tree and the plain compare then differ on purpose.
  logic plain_check_on;
  initial plain_check_on = 1'b1;

  always_comb begin
    if (plain_check_on && !$isunknown({i_first_state, i_second_state})) begin
      assert final (o_mismatch[GRP_STATE] == (i_first_state != i_second_state))
      else $error("state tree disagrees with a plain compare");
    end
  end
`endif

endmodule
