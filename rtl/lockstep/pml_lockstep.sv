// Lockstep skew line and duplex comparator

module pml_lockstep
  import pml_pkg::*;
#(
    parameter int STATE_W = 1024,
    parameter int SKEW_W = skew_w(128, 2),
    parameter logic [SKEW_W-1:0] SKEW_CODEWORDS = '0,
    parameter int RFW_W = rf_write_group_w(2, 64),
    parameter int CSRW_W = csr_write_group_w(64),
    parameter int AXI_W = axi_group_w(128),
    parameter int TCM_W = TCM_GROUP_W,
    parameter int IRQ_W = IRQ_GROUP_W,
    parameter int COP_W = cop_group_w(2),
    parameter int RA_W = read_addr_group_w(4),
    parameter int WINDOW = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Split mode turns the skew line and the comparator off
    input logic i_split,

    // Broadcast and channel activity
    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_pri_valid,
    input logic              i_chk_valid,

    // Skew line
    input  logic [SKEW_W-1:0] i_pri_inputs,
    output logic [SKEW_W-1:0] o_chk_inputs,

    // Comparator operands
    input logic [STATE_W-1:0] i_pri_state,
    input logic [STATE_W-1:0] i_chk_state,
    input logic [  RFW_W-1:0] i_pri_rf_write,
    input logic [  RFW_W-1:0] i_chk_rf_write,
    input logic [ CSRW_W-1:0] i_pri_csr_write,
    input logic [ CSRW_W-1:0] i_chk_csr_write,
    input logic [  AXI_W-1:0] i_pri_axi,
    input logic [  AXI_W-1:0] i_chk_axi,
    input logic [  TCM_W-1:0] i_pri_tcm,
    input logic [  TCM_W-1:0] i_chk_tcm,
    input logic [  IRQ_W-1:0] i_pri_irq,
    input logic [  IRQ_W-1:0] i_chk_irq,
    input logic [  COP_W-1:0] i_pri_cop,
    input logic [  COP_W-1:0] i_chk_cop,
    input logic [   RA_W-1:0] i_pri_read_addr,
    input logic [   RA_W-1:0] i_chk_read_addr,

    // Self-test injection
    input logic   i_selftest_valid,
    input logic   i_selftest_tree,
    input group_e i_selftest_group,

    // Reports
    output logic                   o_report_state,
    output logic                   o_report_output,
    output logic [GROUP_COUNT-1:0] o_report_groups,
    output logic                   o_tree_fault,
    output logic                   o_selftest_done,
    output logic                   o_selftest_pass
);

  function automatic int widest(input int widths[GROUP_COUNT]);
    int result = 1;
    for (int g = 0; g < GROUP_COUNT; g++) begin
      if (widths[g] > result) result = widths[g];
    end
    return result;
  endfunction

  localparam int TREES = 2;
  localparam int GROUP_WIDTHS[GROUP_COUNT] = '{
      STATE_W,
      RFW_W,
      CSRW_W,
      AXI_W,
      TCM_W,
      IRQ_W,
      COP_W,
      RA_W
  };
  localparam int BIT_W = $clog2(widest(GROUP_WIDTHS));

  typedef struct packed {
    logic [RFW_W-1:0]  rf_write;
    logic [CSRW_W-1:0] csr_write;
    logic [AXI_W-1:0]  axi;
    logic [TCM_W-1:0]  tcm;
    logic [IRQ_W-1:0]  irq;
    logic [COP_W-1:0]  cop;
    logic [RA_W-1:0]   read_addr;
  } outputs_t;

  logic     [     SKEW_W-1:0]                  skew_d1_r;
  logic     [     SKEW_W-1:0]                  skew_d2_r;

  outputs_t                                    pri_outputs;
  outputs_t                                    chk_outputs;
  outputs_t                                    pri_outputs_d1_r;
  outputs_t                                    pri_outputs_d2_r;
  logic     [    STATE_W-1:0]                  pri_state_d1_r;
  logic     [    STATE_W-1:0]                  pri_state_d2_r;
  logic                                        state_valid_d1_r;
  logic                                        state_valid_d2_r;
  logic                                        outputs_valid_d1_r;
  logic                                        outputs_valid_d2_r;

  logic                                        late_discard;
  logic                                        state_compare;
  logic                                        outputs_compare;

  logic     [GROUP_COUNT-1:0][      BIT_W-1:0] flip_bit_r;
  logic     [GROUP_COUNT-1:0][      TREES-1:0] flip_tested_r;
  logic     [    STATE_W-1:0]                  state_onehot;
  outputs_t                                    output_onehot;
  logic     [      TREES-1:0][GROUP_COUNT-1:0] flip;
  logic     [      TREES-1:0][    STATE_W-1:0] tree_pri_state;
  outputs_t [      TREES-1:0]                  output_flip;
  outputs_t [      TREES-1:0]                  tree_pri_outputs;
  logic     [      TREES-1:0][GROUP_COUNT-1:0] mismatch;
  logic                                        use_second_tree;
  logic     [GROUP_COUNT-1:0]                  report_mismatch;
  logic     [GROUP_COUNT-1:0]                  selftest_mask;

  logic     [GROUP_COUNT-1:1]                  groups_r;
  logic                                        tree_fault_r;
  logic                                        selftest_done_r;
  logic                                        selftest_pass_r;

  // Delay the primary inputs for the checker
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_split) begin
      skew_d1_r <= '0;
      skew_d2_r <= '0;
    end else begin
      skew_d1_r <= i_pri_inputs;
      skew_d2_r <= skew_d1_r;
    end
  end

  assign o_chk_inputs = skew_d2_r;

  // Gather the output groups
  assign pri_outputs = '{
          rf_write: i_pri_rf_write,
          csr_write: i_pri_csr_write,
          axi: i_pri_axi,
          tcm: i_pri_tcm,
          irq: i_pri_irq,
          cop: i_pri_cop,
          read_addr: i_pri_read_addr
      };

  assign chk_outputs = '{
          rf_write: i_chk_rf_write,
          csr_write: i_chk_csr_write,
          axi: i_chk_axi,
          tcm: i_chk_tcm,
          irq: i_chk_irq,
          cop: i_chk_cop,
          read_addr: i_chk_read_addr
      };

  // Delay the primary operands
  always_ff @(posedge i_clk) begin
    pri_state_d1_r   <= i_pri_state;
    pri_state_d2_r   <= pri_state_d1_r;
    pri_outputs_d1_r <= pri_outputs;
    pri_outputs_d2_r <= pri_outputs_d1_r;
  end

  // Track which delayed cycles may be compared
  // The state valid is not squashed by a broadcast, because the coordinator
  // decides about state reports of restored and discarded cycles itself.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_valid_d1_r   <= 1'b0;
      state_valid_d2_r   <= 1'b0;
      outputs_valid_d1_r <= 1'b0;
      outputs_valid_d2_r <= 1'b0;
    end else begin
      state_valid_d1_r   <= i_pri_valid;
      state_valid_d2_r   <= state_valid_d1_r;
      outputs_valid_d1_r <= i_pri_valid && !i_rollback_valid;
      outputs_valid_d2_r <= outputs_valid_d1_r && !i_rollback_valid;
    end
  end

  // Drop the oldest entry when the broadcast reaches back to it
  assign late_discard = i_rollback_valid && i_rollback_distance > DIST_W'(1);
  assign state_compare = state_valid_d2_r && i_chk_valid && !i_split;
  assign outputs_compare = outputs_valid_d2_r && i_chk_valid && !i_split && !late_discard;

  // Walk the flipped bit of each group
  // A group moves to its next bit once the current one has been tested in
  // both trees, whatever order the tests come in.
  for (genvar g = 0; g < GROUP_COUNT; g++) begin : g_walk
    logic [TREES-1:0] tested;

    always_comb begin
      tested = flip_tested_r[g];
      tested[i_selftest_tree] = 1'b1;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flip_bit_r[g] <= '0;
        flip_tested_r[g] <= '0;
      end else if (i_selftest_valid && i_selftest_group == group_e'(g)) begin
        if (&tested) begin
          flip_tested_r[g] <= '0;
          if (flip_bit_r[g] == BIT_W'(GROUP_WIDTHS[g] - 1)) flip_bit_r[g] <= '0;
          else flip_bit_r[g] <= flip_bit_r[g] + BIT_W'(1);
        end else begin
          flip_tested_r[g] <= tested;
        end
      end
    end
  end

  // Decode the flipped bits from registered state
  assign state_onehot = STATE_W'(1) << flip_bit_r[GRP_STATE];
  assign output_onehot = '{
          rf_write: RFW_W'(1) << flip_bit_r[GRP_RF_WRITE],
          csr_write: CSRW_W'(1) << flip_bit_r[GRP_CSR_WRITE],
          axi: AXI_W'(1) << flip_bit_r[GRP_AXI],
          tcm: TCM_W'(1) << flip_bit_r[GRP_TCM],
          irq: IRQ_W'(1) << flip_bit_r[GRP_IRQ],
          cop: COP_W'(1) << flip_bit_r[GRP_COP],
          read_addr: RA_W'(1) << flip_bit_r[GRP_READ_ADDR]
      };

  // Select the tree and group under test
  always_comb begin
    flip = '0;
    if (i_selftest_valid) flip[i_selftest_tree][i_selftest_group] = 1'b1;
  end

  // The flip goes into the registered primary operand, because the checker
  // operand arrives late from its port and must keep a single XOR before the
  // reduction.
  for (genvar t = 0; t < TREES; t++) begin : g_tree
    assign tree_pri_state[t] = pri_state_d2_r ^ (state_onehot & {STATE_W{flip[t][GRP_STATE]}});
    assign output_flip[t] = '{
            rf_write: output_onehot.rf_write & {RFW_W{flip[t][GRP_RF_WRITE]}},
            csr_write: output_onehot.csr_write & {CSRW_W{flip[t][GRP_CSR_WRITE]}},
            axi: output_onehot.axi & {AXI_W{flip[t][GRP_AXI]}},
            tcm: output_onehot.tcm & {TCM_W{flip[t][GRP_TCM]}},
            irq: output_onehot.irq & {IRQ_W{flip[t][GRP_IRQ]}},
            cop: output_onehot.cop & {COP_W{flip[t][GRP_COP]}},
            read_addr: output_onehot.read_addr & {RA_W{flip[t][GRP_READ_ADDR]}}
        };
    assign tree_pri_outputs[t] = pri_outputs_d2_r ^ output_flip[t];

    pml_cmp_tree #(
        .STATE_W(STATE_W),
        .RFW_W  (RFW_W),
        .CSRW_W (CSRW_W),
        .AXI_W  (AXI_W),
        .TCM_W  (TCM_W),
        .IRQ_W  (IRQ_W),
        .COP_W  (COP_W),
        .RA_W   (RA_W)
    ) u_cmp_tree (
        .i_pri_state    (tree_pri_state[t]),
        .i_chk_state    (i_chk_state),
        .i_pri_rf_write (tree_pri_outputs[t].rf_write),
        .i_chk_rf_write (chk_outputs.rf_write),
        .i_pri_csr_write(tree_pri_outputs[t].csr_write),
        .i_chk_csr_write(chk_outputs.csr_write),
        .i_pri_axi      (tree_pri_outputs[t].axi),
        .i_chk_axi      (chk_outputs.axi),
        .i_pri_tcm      (tree_pri_outputs[t].tcm),
        .i_chk_tcm      (chk_outputs.tcm),
        .i_pri_irq      (tree_pri_outputs[t].irq),
        .i_chk_irq      (chk_outputs.irq),
        .i_pri_cop      (tree_pri_outputs[t].cop),
        .i_chk_cop      (chk_outputs.cop),
        .i_pri_read_addr(tree_pri_outputs[t].read_addr),
        .i_chk_read_addr(chk_outputs.read_addr),
        .o_mismatch     (mismatch[t])
    );
  end

  // Report from the tree that carries no flip
  assign use_second_tree = i_selftest_valid && !i_selftest_tree;
  assign report_mismatch = use_second_tree ? mismatch[1] : mismatch[0];

  assign o_report_state  = state_compare && report_mismatch[GRP_STATE];

  // Register the output groups
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      groups_r <= '0;
    end else begin
      groups_r <= outputs_compare ? report_mismatch[GROUP_COUNT-1:1] : '0;
    end
  end

  assign o_report_output = |groups_r;
  assign o_report_groups = {groups_r, o_report_state};

  // Check the trees against each other
  always_comb begin
    selftest_mask = '0;
    if (i_selftest_valid) selftest_mask[i_selftest_group] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_fault_r    <= 1'b0;
      selftest_done_r <= 1'b0;
      selftest_pass_r <= 1'b0;
    end else begin
      tree_fault_r    <= !i_split && |((mismatch[0] ^ mismatch[1]) & ~selftest_mask);
      selftest_done_r <= i_selftest_valid;
      selftest_pass_r <= i_selftest_valid && mismatch[i_selftest_tree][i_selftest_group];
    end
  end

  assign o_tree_fault = tree_fault_r;
  assign o_selftest_done = selftest_done_r;
  assign o_selftest_pass = selftest_pass_r;

`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  logic [1:0] out_of_reset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) out_of_reset_r <= '0;
    else out_of_reset_r <= {out_of_reset_r[0], 1'b1};
  end

  a_skew_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || i_split) out_of_reset_r[1] && !$isunknown(
      $past(i_pri_inputs, 2)
  ) |-> (o_chk_inputs & ~SKEW_CODEWORDS) == ($past(
      i_pri_inputs, 2
  ) & ~SKEW_CODEWORDS))
  else $error("skew line is not exactly two cycles");

  a_skew_starts_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !out_of_reset_r[1] |-> o_chk_inputs == '0)
  else $error("skew line does not start from zero");

  a_split_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_split |-> o_chk_inputs == '0 && !o_report_state && !o_report_output && !o_tree_fault)
  else $error("skew line or comparator active in split mode");

  a_distance_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_rollback_valid |-> i_rollback_distance >= DIST_W'(1)
          && i_rollback_distance <= DIST_W'(WINDOW))
  else $error("broadcast distance outside 1..WINDOW");

  a_output_report_compared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_report_output |-> $past(
      outputs_compare
  ))
  else $error("output report without a compare");

  a_state_report_compared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_report_state |-> state_compare)
  else $error("state report without a compare");

  a_selftest_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      out_of_reset_r[0] |-> o_selftest_done == $past(
      i_selftest_valid
  ))
  else $error("self-test result out of step");

  a_one_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $countones(
      tree_pri_state ^ {TREES{pri_state_d2_r}}
  ) + $countones(
      tree_pri_outputs ^ {TREES{pri_outputs_d2_r}}
  ) == (i_selftest_valid ? 1 : 0))
  else $error("self-test flips other than one bit");

  for (genvar g = 0; g < GROUP_COUNT; g++) begin : g_walk_check
    a_bit_in_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        32'(flip_bit_r[g]) < GROUP_WIDTHS[g])
    else $error("flipped bit %0d outside group %0d", flip_bit_r[g], g);
  end
`endif

endmodule
