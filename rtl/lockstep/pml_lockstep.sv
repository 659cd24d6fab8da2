// Skew line and comparator voter

module pml_lockstep
  import pml_pkg::*;
#(
    parameter int CHANNELS = 2,
    parameter int STATE_W = 1024,
    parameter int AXI_DATA_W = 128,
    parameter int COP_PORTS = 2,
    parameter int SKEW_W = skew_w(AXI_DATA_W, COP_PORTS),
    parameter logic [SKEW_W-1:0] SKEW_CODEWORDS = '0,
    parameter int RFW_W = rf_write_group_w(2, 64),
    parameter int CSRW_W = csr_write_group_w(64),
    parameter int AXI_W = axi_group_w(AXI_DATA_W),
    parameter int TCM_W = TCM_GROUP_W,
    parameter int IRQ_W = IRQ_GROUP_W,
    parameter int COP_W = cop_group_w(COP_PORTS),
    parameter int RA_W = read_addr_group_w(4),
    parameter int WINDOW = 8,
    localparam int TREE_SELECT_W = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Roles from the roles unit, registered
    input roles_t i_roles,

    // Broadcast and channel activity
    input logic                i_rollback_valid,
    input logic [  DIST_W-1:0] i_rollback_distance,
    input logic [CHANNELS-1:0] i_valid,

    // Skew line
    input  logic [SKEW_W-1:0] i_lead_inputs,
    output logic [SKEW_W-1:0] o_tap1,
    output logic [SKEW_W-1:0] o_tap2,

    // Comparator operands and group parity, by physical channel
    input logic [CHANNELS-1:0][    STATE_W-1:0] i_state,
    input logic [CHANNELS-1:0][      RFW_W-1:0] i_rf_write,
    input logic [CHANNELS-1:0][     CSRW_W-1:0] i_csr_write,
    input logic [CHANNELS-1:0][      AXI_W-1:0] i_axi,
    input logic [CHANNELS-1:0][      TCM_W-1:0] i_tcm,
    input logic [CHANNELS-1:0][      IRQ_W-1:0] i_irq,
    input logic [CHANNELS-1:0][      COP_W-1:0] i_cop,
    input logic [CHANNELS-1:0][       RA_W-1:0] i_read_addr,
    input logic [CHANNELS-1:0][GROUP_COUNT-1:0] i_parity,

    // Self-test injection
    input logic                       i_selftest_valid,
    input logic   [TREE_SELECT_W-1:0] i_selftest_tree,
    input group_e                     i_selftest_group,

    // Comparator reports
    output logic                   o_report_state,
    output logic                   o_report_output,
    output logic [GROUP_COUNT-1:0] o_report_groups,

    // Delay-stage parity reports, operands ordered lead, mid, check
    output logic                                        o_parity_tap1,
    output logic                                        o_parity_tap2,
    output logic [PARITY_OPERANDS-1:0]                  o_parity_state,
    output logic [PARITY_OPERANDS-1:0]                  o_parity_output,
    output logic [PARITY_OPERANDS-1:0][GROUP_COUNT-1:0] o_parity_groups,

    // Odd channel of the report of the cycle before
    output logic  o_odd_valid,
    output chan_e o_odd_channel,

    // Latent faults and self-test results
    output logic o_tree_fault,
    output logic o_selftest_done,
    output logic o_selftest_pass
);

  function automatic int widest(input int widths[GROUP_COUNT]);
    int result = 1;
    for (int g = 0; g < GROUP_COUNT; g++) begin
      if (widths[g] > result) result = widths[g];
    end
    return result;
  endfunction

  localparam int TREES = CHANNELS;
  localparam int TREE_SLOTS = 1 << TREE_SELECT_W;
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
  localparam int R_WORD_W = r_word_w(AXI_DATA_W);

  // Trees by the pair they compare in voting mode
  localparam int PAIRS = 3;
  localparam int LEAD_CHECK = 0;
  localparam int LEAD_MID = 1;
  localparam int MID_CHECK = 2;

  // Operands in the order of the parity outputs
  localparam int LEAD = 0;
  localparam int MID = 1;
  localparam int CHECK = 2;

  // Mark the skew-line fields that no channel decodes, which parity covers
  localparam logic [SKEW_W-1:0] SKEW_PARITY = {
    {5{1'b1}},
    {B_WORD_W{1'b0}},
    1'b1,
    {R_WORD_W{1'b0}},
    {(TCM_CODE_W + 1 + TCM_POISON_W) {1'b1}},
    1'b1,
    {IRQ_WORD_W{1'b0}},
    {(2 * COP_PORTS) {1'b1}},
    {(COP_PORTS * COP_RSP_CODE_W) {1'b0}}
  };

  if (SKEW_W != skew_w(AXI_DATA_W, COP_PORTS)) begin : g_skew_check
    $error("SKEW_W does not match skew_w of AXI_DATA_W and COP_PORTS");
  end
  if (CHANNELS < 2 || CHANNELS > CHANNELS_MAX) begin : g_channels_check
    $error("CHANNELS must be 2 or 3");
  end

  typedef struct packed {
    logic [RFW_W-1:0]  rf_write;
    logic [CSRW_W-1:0] csr_write;
    logic [AXI_W-1:0]  axi;
    logic [TCM_W-1:0]  tcm;
    logic [IRQ_W-1:0]  irq;
    logic [COP_W-1:0]  cop;
    logic [RA_W-1:0]   read_addr;
  } outputs_t;

  localparam int OUTPUTS_W = $bits(outputs_t);
  localparam int OPERAND_W = STATE_W + OUTPUTS_W;

  function automatic logic [GROUP_COUNT-1:0] group_parity(input logic [STATE_W-1:0] state,
                                                          input outputs_t outputs);
    return {
      ^outputs.read_addr,
      ^outputs.cop,
      ^outputs.irq,
      ^outputs.tcm,
      ^outputs.axi,
      ^outputs.csr_write,
      ^outputs.rf_write,
      ^state
    };
  endfunction

  logic                                            voting;
  logic                                            split;
  logic                                            voting_r;
  logic     [       CHANNELS-1:0]                  lead_onehot;
  logic     [       CHANNELS-1:0]                  mid_onehot;
  logic     [       CHANNELS-1:0]                  check_onehot;

  logic     [         SKEW_W-1:0]                  skew_d1_r;
  logic     [         SKEW_W-1:0]                  skew_d2_r;
  logic                                            skew_d1_parity_r;
  logic                                            skew_d2_parity_r;
  logic                                            parity_tap1_r;
  logic                                            parity_tap2_r;

  logic     [       CHANNELS-1:0][  OPERAND_W-1:0] operand;
  logic     [      OPERAND_W-1:0]                  lead_select;
  logic     [      OPERAND_W-1:0]                  mid_select;
  logic     [      OPERAND_W-1:0]                  check_select;
  logic     [    GROUP_COUNT-1:0]                  lead_parity_select;
  logic     [    GROUP_COUNT-1:0]                  mid_parity_select;
  logic     [    GROUP_COUNT-1:0]                  check_parity_select;
  logic                                            lead_valid_select;
  logic                                            mid_valid_select;
  logic                                            check_valid;

  logic     [        STATE_W-1:0]                  lead_state_d1_r;
  logic     [        STATE_W-1:0]                  lead_state_d2_r;
  outputs_t                                        lead_outputs_d1_r;
  outputs_t                                        lead_outputs_d2_r;
  logic     [    GROUP_COUNT-1:0]                  lead_parity_d1_r;
  logic     [    GROUP_COUNT-1:0]                  lead_parity_d2_r;
  logic     [        STATE_W-1:0]                  mid_state_d1_r;
  outputs_t                                        mid_outputs_d1_r;
  logic     [    GROUP_COUNT-1:0]                  mid_parity_d1_r;
  logic     [      OPERAND_W-1:0]                  tree1_second;

  logic                                            lead_state_valid_d1_r;
  logic                                            lead_state_valid_d2_r;
  logic                                            lead_outputs_valid_d1_r;
  logic                                            lead_outputs_valid_d2_r;
  logic                                            mid_valid_d1_r;
  logic                                            late_discard;
  logic     [          PAIRS-1:0]                  pair_state;
  logic     [          PAIRS-1:0]                  pair_outputs;
  logic     [          TREES-1:0]                  tree_state;
  logic     [          TREES-1:0]                  tree_outputs;

  logic     [    GROUP_COUNT-1:0][      BIT_W-1:0] flip_bit_r;
  logic     [    GROUP_COUNT-1:0][      TREES-1:0] flip_tested_r;
  logic     [          TREES-1:0]                  required_trees;
  logic                                            forget_tested;
  logic     [        STATE_W-1:0]                  state_onehot;
  outputs_t                                        output_onehot;
  logic     [     TREE_SLOTS-1:0][GROUP_COUNT-1:0] flip;
  logic     [          TREES-1:0][    STATE_W-1:0] tree_first_state;
  logic     [          TREES-1:0][    STATE_W-1:0] tree_second_state;
  outputs_t [          TREES-1:0]                  tree_first_outputs;
  outputs_t [          TREES-1:0]                  tree_second_outputs;
  logic     [          TREES-1:0][GROUP_COUNT-1:0] mismatch;

  logic                                            use_second_tree;
  logic     [          TREES-1:0][GROUP_COUNT-1:0] take;
  logic     [          TREES-1:0]                  state_hit;
  logic     [          TREES-1:0][GROUP_COUNT-1:1] outputs_hit;
  logic     [    GROUP_COUNT-1:1]                  groups_nxt;
  logic     [    GROUP_COUNT-1:1]                  groups_r;
  logic     [    GROUP_COUNT-1:0]                  selftest_mask;

  logic     [PARITY_OPERANDS-1:0][GROUP_COUNT-1:0] parity_error;
  logic     [PARITY_OPERANDS-1:0]                  part_state;
  logic     [PARITY_OPERANDS-1:0]                  part_outputs;
  logic     [PARITY_OPERANDS-1:0][GROUP_COUNT-1:1] parity_outputs_r;

  logic     [          TREES-1:0][GROUP_COUNT-1:1] outputs_hit_r;
  logic     [    GROUP_COUNT-1:1]                  outputs_tested_r;
  logic     [          PAIRS-1:0][GROUP_COUNT-1:0] vote_r;
  logic     [    GROUP_COUNT-1:0]                  vote_tested_r;
  logic                                            vote_parity_r;
  logic                                            vote_voting_r;
  chan_e    [PARITY_OPERANDS-1:0]                  vote_roles_r;
  logic                                            odd_valid_r;
  logic     [    GROUP_COUNT-1:0]                  reported;
  logic     [PARITY_OPERANDS-1:0][GROUP_COUNT-1:0] names;
  logic     [PARITY_OPERANDS-1:0]                  odd;
  logic                                            vote_clean;

  logic     [    GROUP_COUNT-1:0]                  one_pair;
  logic                                            tested_mismatch;
  logic                                            tree_fault_r;
  logic                                            selftest_done_r;
  logic                                            selftest_pass_r;

  // Decode the roles
  // The mid role is tied off in a build of two channels, so that synthesis
  // removes the mid stage, the third tree and every parity check.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_role
    assign lead_onehot[c]  = i_roles.lead == chan_e'(c + 1);
    assign mid_onehot[c]   = CHANNELS > 2 && i_roles.mid == chan_e'(c + 1);
    assign check_onehot[c] = i_roles.check == chan_e'(c + 1);
  end

  assign voting = |mid_onehot;
  assign split  = i_roles.check == CHAN_NONE;

  logic unused_roles;
  assign unused_roles = ^{i_roles.running, i_roles.fenced};

  // Delay the lead's inputs for the other channels
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || split) begin
      skew_d1_r <= '0;
      skew_d2_r <= '0;
      skew_d1_parity_r <= 1'b0;
      skew_d2_parity_r <= 1'b0;
    end else begin
      skew_d1_r <= i_lead_inputs;
      skew_d2_r <= skew_d1_r;
      skew_d1_parity_r <= ^(i_lead_inputs & SKEW_PARITY);
      skew_d2_parity_r <= skew_d1_parity_r;
    end
  end

  assign o_tap1 = skew_d1_r;
  assign o_tap2 = skew_d2_r;

  // Check each tap while its channel takes it in voting mode
  // A stalled channel takes nothing from its tap, and a report from its stall
  // would name a cycle that it never ran, before cycle 0 just after reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_tap1_r <= 1'b0;
      parity_tap2_r <= 1'b0;
    end else begin
      parity_tap1_r <= voting && mid_valid_select
          && (^(skew_d1_r & SKEW_PARITY) != skew_d1_parity_r);
      parity_tap2_r <= voting && check_valid && (^(skew_d2_r & SKEW_PARITY) != skew_d2_parity_r);
    end
  end

  assign o_parity_tap1 = parity_tap1_r;
  assign o_parity_tap2 = parity_tap2_r;

  // Gather each channel's operand, the state list on top
  for (genvar c = 0; c < CHANNELS; c++) begin : g_operand
    outputs_t outputs;

    assign outputs = '{
            rf_write: i_rf_write[c],
            csr_write: i_csr_write[c],
            axi: i_axi[c],
            tcm: i_tcm[c],
            irq: i_irq[c],
            cop: i_cop[c],
            read_addr: i_read_addr[c]
        };
    assign operand[c] = {i_state[c], outputs};
  end

  // Select the operands, parity and valids by role
  // Each select is one AND-OR level from registered roles, which is all the
  // check channel's state passes before the trees.
  always_comb begin
    lead_select = '0;
    mid_select = '0;
    check_select = '0;
    lead_parity_select = '0;
    mid_parity_select = '0;
    check_parity_select = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      lead_select |= operand[c] & {OPERAND_W{lead_onehot[c]}};
      mid_select |= operand[c] & {OPERAND_W{mid_onehot[c]}};
      check_select |= operand[c] & {OPERAND_W{check_onehot[c]}};
      lead_parity_select |= i_parity[c] & {GROUP_COUNT{lead_onehot[c]}};
      mid_parity_select |= i_parity[c] & {GROUP_COUNT{mid_onehot[c]}};
      check_parity_select |= i_parity[c] & {GROUP_COUNT{check_onehot[c]}};
    end
  end

  assign lead_valid_select = |(i_valid & lead_onehot);
  assign mid_valid_select  = |(i_valid & mid_onehot);
  assign check_valid       = |(i_valid & check_onehot);

  // Delay the lead's operand by two cycles
  always_ff @(posedge i_clk) begin
    lead_state_d1_r   <= lead_select[OPERAND_W-1-:STATE_W];
    lead_outputs_d1_r <= lead_select[OUTPUTS_W-1:0];
    lead_parity_d1_r  <= lead_parity_select;
    lead_state_d2_r   <= lead_state_d1_r;
    lead_outputs_d2_r <= lead_outputs_d1_r;
    lead_parity_d2_r  <= lead_parity_d1_r;
  end

  // Delay the mid channel's operand by one cycle
  if (CHANNELS > 2) begin : g_mid
    logic [OPERAND_W-1:0] lockstep_check_select;

    always_ff @(posedge i_clk) begin
      mid_state_d1_r   <= mid_select[OPERAND_W-1-:STATE_W];
      mid_outputs_d1_r <= mid_select[OUTPUTS_W-1:0];
      mid_parity_d1_r  <= mid_parity_select;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) mid_valid_d1_r <= 1'b0;
      else mid_valid_d1_r <= mid_valid_select;
    end

    // Give tree 1 the check channel in lockstep and the mid channel in voting
    // mode through a select of its own, to keep the check channel's state to
    // one gate level before the tree.
    always_comb begin
      lockstep_check_select = '0;
      for (int c = 0; c < CHANNELS; c++) begin
        lockstep_check_select |= operand[c] & {OPERAND_W{check_onehot[c] && !voting}};
      end
    end

    assign tree1_second = lockstep_check_select
        | ({mid_state_d1_r, mid_outputs_d1_r} & {OPERAND_W{voting}});
  end else begin : g_no_mid
    assign mid_state_d1_r   = '0;
    assign mid_outputs_d1_r = '0;
    assign mid_parity_d1_r  = '0;
    assign mid_valid_d1_r   = 1'b0;
    assign tree1_second     = check_select;

    logic unused_mid;
    assign unused_mid = ^{mid_select, mid_parity_select, mid_valid_select};
  end

  // Track which lead cycles may be compared
  // The state valid is not squashed by a broadcast, because the coordinator
  // decides about state reports of restored and discarded cycles itself.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_state_valid_d1_r   <= 1'b0;
      lead_state_valid_d2_r   <= 1'b0;
      lead_outputs_valid_d1_r <= 1'b0;
      lead_outputs_valid_d2_r <= 1'b0;
    end else begin
      lead_state_valid_d1_r   <= lead_valid_select;
      lead_state_valid_d2_r   <= lead_state_valid_d1_r;
      lead_outputs_valid_d1_r <= lead_valid_select && !i_rollback_valid;
      lead_outputs_valid_d2_r <= lead_outputs_valid_d1_r && !i_rollback_valid;
    end
  end

  // Drop the oldest entry when the broadcast reaches back to it
  assign late_discard = i_rollback_valid && i_rollback_distance > DIST_W'(1);

  // Enable each pair, then each tree by the mode
  assign pair_state[LEAD_CHECK] = lead_state_valid_d2_r && check_valid;
  assign pair_state[LEAD_MID] = lead_state_valid_d2_r && mid_valid_d1_r && voting;
  assign pair_state[MID_CHECK] = lead_state_valid_d2_r && mid_valid_d1_r && check_valid && voting;
  assign pair_outputs = pair_state & {PAIRS{lead_outputs_valid_d2_r && !late_discard}};

  assign tree_state[0] = pair_state[LEAD_CHECK];
  assign tree_state[1] = voting ? pair_state[LEAD_MID] : pair_state[LEAD_CHECK];
  assign tree_outputs[0] = pair_outputs[LEAD_CHECK];
  assign tree_outputs[1] = voting ? pair_outputs[LEAD_MID] : pair_outputs[LEAD_CHECK];
  if (TREES > 2) begin : g_third_tree_enable
    assign tree_state[2]   = pair_state[MID_CHECK];
    assign tree_outputs[2] = pair_outputs[MID_CHECK];
  end

  // Walk the flipped bit of each group
  // A group moves to its next bit once the current one has been tested in
  // every tree of the mode, whatever order the tests come in. Leaving voting
  // mode forgets the trees tested so far and keeps the bit.
  assign required_trees = voting ? '1 : TREES'(2'b11);
  assign forget_tested  = voting_r && !voting;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) voting_r <= 1'b0;
    else voting_r <= voting;
  end

  for (genvar g = 0; g < GROUP_COUNT; g++) begin : g_walk
    logic [TREES-1:0] tested;

    always_comb begin
      tested = forget_tested ? '0 : flip_tested_r[g];
      for (int t = 0; t < TREES; t++) begin
        if (i_selftest_tree == TREE_SELECT_W'(t)) tested[t] = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        flip_bit_r[g] <= '0;
        flip_tested_r[g] <= '0;
      end else if (i_selftest_valid && i_selftest_group == group_e'(g)) begin
        if (&(tested | ~required_trees)) begin
          flip_tested_r[g] <= '0;
          if (flip_bit_r[g] == BIT_W'(GROUP_WIDTHS[g] - 1)) flip_bit_r[g] <= '0;
          else flip_bit_r[g] <= flip_bit_r[g] + BIT_W'(1);
        end else begin
          flip_tested_r[g] <= tested;
        end
      end else if (forget_tested) begin
        flip_tested_r[g] <= '0;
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

  logic unused_flip;
  assign unused_flip = ^flip[TREE_SLOTS-1:TREES];

  // Build each tree's operands
  // The flip goes into a registered operand, the lead's for trees 0 and 1 and
  // the mid channel's for tree 2, because the check channel's operand arrives
  // late from its port and must keep a single XOR before the reduction.
  for (genvar t = 0; t < TREES; t++) begin : g_tree
    logic     [STATE_W-1:0] first_state;
    outputs_t               first_outputs;
    outputs_t               output_flip;

    if (t < 2) begin : g_lead_first
      assign first_state   = lead_state_d2_r;
      assign first_outputs = lead_outputs_d2_r;
    end else begin : g_mid_first
      assign first_state   = mid_state_d1_r;
      assign first_outputs = mid_outputs_d1_r;
    end

    assign output_flip = '{
            rf_write: output_onehot.rf_write & {RFW_W{flip[t][GRP_RF_WRITE]}},
            csr_write: output_onehot.csr_write & {CSRW_W{flip[t][GRP_CSR_WRITE]}},
            axi: output_onehot.axi & {AXI_W{flip[t][GRP_AXI]}},
            tcm: output_onehot.tcm & {TCM_W{flip[t][GRP_TCM]}},
            irq: output_onehot.irq & {IRQ_W{flip[t][GRP_IRQ]}},
            cop: output_onehot.cop & {COP_W{flip[t][GRP_COP]}},
            read_addr: output_onehot.read_addr & {RA_W{flip[t][GRP_READ_ADDR]}}
        };
    assign tree_first_state[t] = first_state ^ (state_onehot & {STATE_W{flip[t][GRP_STATE]}});
    assign tree_first_outputs[t] = first_outputs ^ output_flip;

    if (t == 1) begin : g_tree1_second
      assign tree_second_state[t]   = tree1_second[OPERAND_W-1-:STATE_W];
      assign tree_second_outputs[t] = tree1_second[OUTPUTS_W-1:0];
    end else begin : g_check_second
      assign tree_second_state[t]   = check_select[OPERAND_W-1-:STATE_W];
      assign tree_second_outputs[t] = check_select[OUTPUTS_W-1:0];
    end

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
        .i_first_state     (tree_first_state[t]),
        .i_second_state    (tree_second_state[t]),
        .i_first_rf_write  (tree_first_outputs[t].rf_write),
        .i_second_rf_write (tree_second_outputs[t].rf_write),
        .i_first_csr_write (tree_first_outputs[t].csr_write),
        .i_second_csr_write(tree_second_outputs[t].csr_write),
        .i_first_axi       (tree_first_outputs[t].axi),
        .i_second_axi      (tree_second_outputs[t].axi),
        .i_first_tcm       (tree_first_outputs[t].tcm),
        .i_second_tcm      (tree_second_outputs[t].tcm),
        .i_first_irq       (tree_first_outputs[t].irq),
        .i_second_irq      (tree_second_outputs[t].irq),
        .i_first_cop       (tree_first_outputs[t].cop),
        .i_second_cop      (tree_second_outputs[t].cop),
        .i_first_read_addr (tree_first_outputs[t].read_addr),
        .i_second_read_addr(tree_second_outputs[t].read_addr),
        .o_mismatch        (mismatch[t])
    );
  end

  // Pick the tree results that report
  // In lockstep one whole tree reports, the second while the first is under
  // test. In voting mode every pair reports except the tree and group under
  // test.
  assign use_second_tree = i_selftest_valid && i_selftest_tree == TREE_SELECT_W'(0);

  for (genvar t = 0; t < TREES; t++) begin : g_take
    if (t == 0) begin : g_first
      assign take[t] = voting ? ~flip[t] : {GROUP_COUNT{!use_second_tree}};
    end else if (t == 1) begin : g_second
      assign take[t] = voting ? ~flip[t] : {GROUP_COUNT{use_second_tree}};
    end else begin : g_third
      assign take[t] = voting ? ~flip[t] : '0;
    end

    assign state_hit[t] = mismatch[t][GRP_STATE] && tree_state[t] && take[t][GRP_STATE];
    assign outputs_hit[t] = mismatch[t][GROUP_COUNT-1:1] & take[t][GROUP_COUNT-1:1]
        & {(GROUP_COUNT - 1) {tree_outputs[t]}};
  end

  assign o_report_state = |state_hit;

  always_comb begin
    groups_nxt = '0;
    for (int t = 0; t < TREES; t++) groups_nxt |= outputs_hit[t];
  end

  // Register the output groups
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      groups_r <= '0;
    end else begin
      groups_r <= groups_nxt;
    end
  end

  assign o_report_output = |groups_r;
  assign o_report_groups = {groups_r, o_report_state};

  // Check the operand parity where the operands enter the trees
  // Each operand is checked in the groups of the pairs it takes part in,
  // before the self-test flip.
  assign parity_error[LEAD] = group_parity(lead_state_d2_r, lead_outputs_d2_r) ^ lead_parity_d2_r;
  assign parity_error[MID] = group_parity(mid_state_d1_r, mid_outputs_d1_r) ^ mid_parity_d1_r;
  assign parity_error[CHECK] = group_parity(
      check_select[OPERAND_W-1-:STATE_W], check_select[OUTPUTS_W-1:0]
  ) ^ check_parity_select;

  assign part_state[LEAD] = voting && (pair_state[LEAD_CHECK] || pair_state[LEAD_MID]);
  assign part_state[MID] = voting && (pair_state[LEAD_MID] || pair_state[MID_CHECK]);
  assign part_state[CHECK] = voting && (pair_state[LEAD_CHECK] || pair_state[MID_CHECK]);
  assign part_outputs[LEAD] = voting && (pair_outputs[LEAD_CHECK] || pair_outputs[LEAD_MID]);
  assign part_outputs[MID] = voting && (pair_outputs[LEAD_MID] || pair_outputs[MID_CHECK]);
  assign part_outputs[CHECK] = voting && (pair_outputs[LEAD_CHECK] || pair_outputs[MID_CHECK]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_outputs_r <= '0;
    end else begin
      for (int p = 0; p < PARITY_OPERANDS; p++) begin
        parity_outputs_r[p] <= parity_error[p][GROUP_COUNT-1:1] & {(GROUP_COUNT - 1) {part_outputs[p]}};
      end
    end
  end

  for (genvar p = 0; p < PARITY_OPERANDS; p++) begin : g_parity_report
    assign o_parity_state[p]  = part_state[p] && parity_error[p][GRP_STATE];
    assign o_parity_output[p] = |parity_outputs_r[p];
    assign o_parity_groups[p] = {parity_outputs_r[p], o_parity_state[p]};
  end

  // Mark the group under test
  always_comb begin
    selftest_mask = '0;
    if (i_selftest_valid) selftest_mask[i_selftest_group] = 1'b1;
  end

  // Register the pair results of each report cycle for the vote
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outputs_hit_r <= '0;
      outputs_tested_r <= '0;
      vote_r <= '0;
      vote_tested_r <= '0;
      vote_parity_r <= 1'b0;
      vote_voting_r <= 1'b0;
      vote_roles_r <= '{default: CHAN_NONE};
      odd_valid_r <= 1'b0;
    end else begin
      outputs_hit_r <= outputs_hit;
      outputs_tested_r <= selftest_mask[GROUP_COUNT-1:1];
      vote_r <= '0;
      for (int t = 0; t < TREES; t++) begin
        vote_r[t] <= {outputs_hit_r[t], state_hit[t]};
      end
      vote_tested_r <= {outputs_tested_r, selftest_mask[GRP_STATE]};
      vote_parity_r <= o_parity_tap1 || o_parity_tap2 || |o_parity_state || |o_parity_output;
      vote_voting_r <= voting;
      vote_roles_r[LEAD] <= i_roles.lead;
      vote_roles_r[MID] <= i_roles.mid;
      vote_roles_r[CHECK] <= i_roles.check;
      odd_valid_r <= o_report_state || o_report_output;
    end
  end

  // Name the odd channel from the registered pair results
  // A group names a channel when the two pairs that hold it differ and the
  // third agrees. The report names one only when every reported group names
  // the same channel, no reported group was under test and no parity report
  // came in the report cycle.
  assign reported = vote_r[LEAD_CHECK] | vote_r[LEAD_MID] | vote_r[MID_CHECK];
  assign names[LEAD] = vote_r[LEAD_MID] & vote_r[LEAD_CHECK] & ~vote_r[MID_CHECK];
  assign names[MID] = vote_r[LEAD_MID] & ~vote_r[LEAD_CHECK] & vote_r[MID_CHECK];
  assign names[CHECK] = ~vote_r[LEAD_MID] & vote_r[LEAD_CHECK] & vote_r[MID_CHECK];
  assign vote_clean = vote_voting_r && !vote_parity_r && (reported & vote_tested_r) == '0;

  for (genvar p = 0; p < PARITY_OPERANDS; p++) begin : g_odd
    assign odd[p] = vote_clean && reported != '0 && (reported & ~names[p]) == '0;
  end

  always_comb begin
    o_odd_channel = CHAN_NONE;
    for (int p = 0; p < PARITY_OPERANDS; p++) begin
      if (odd[p]) o_odd_channel = vote_roles_r[p];
    end
  end

  assign o_odd_valid = odd_valid_r;

  // Check the trees against each other
  // In voting mode equality is transitive, so one pair that differs while
  // the other two agree can only be a wrong tree.
  always_comb begin
    one_pair = '0;
    if (TREES > 2) begin
      one_pair = (mismatch[0] ^ mismatch[1] ^ mismatch[TREES-1])
          & ~(mismatch[0] & mismatch[1] & mismatch[TREES-1]);
    end
  end

  always_comb begin
    tested_mismatch = 1'b0;
    for (int t = 0; t < TREES; t++) begin
      if (i_selftest_tree == TREE_SELECT_W'(t)) tested_mismatch = mismatch[t][i_selftest_group];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tree_fault_r    <= 1'b0;
      selftest_done_r <= 1'b0;
      selftest_pass_r <= 1'b0;
    end else begin
      if (voting) tree_fault_r <= |(one_pair & ~selftest_mask);
      else tree_fault_r <= !split && |((mismatch[0] ^ mismatch[1]) & ~selftest_mask);
      selftest_done_r <= i_selftest_valid;
      selftest_pass_r <= i_selftest_valid && tested_mismatch;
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

  // Parity covers the skew line in voting mode, where tests upset any of its
  // fields, so the exact-delay checks hold outside voting mode.
  a_skew_two_cycles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || split || voting)
      out_of_reset_r[1] && !$isunknown(
      $past(i_lead_inputs, 2)
  ) |-> (o_tap2 & ~SKEW_CODEWORDS) == ($past(
      i_lead_inputs, 2
  ) & ~SKEW_CODEWORDS))
  else $error("skew line is not exactly two cycles");

  a_skew_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || split || voting)
      out_of_reset_r[0] && !$isunknown(
      $past(i_lead_inputs)
  ) |-> (o_tap1 & ~SKEW_CODEWORDS) == ($past(
      i_lead_inputs
  ) & ~SKEW_CODEWORDS))
  else $error("skew line tap 1 is not exactly one cycle");

  a_skew_starts_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !out_of_reset_r[1] |-> o_tap2 == '0)
  else $error("skew line does not start from zero");

  a_split_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      split |-> o_tap1 == '0 && o_tap2 == '0 && !o_report_state && !o_report_output
          && !o_tree_fault && !o_odd_valid)
  else $error("skew line or comparator active in split mode");

  a_distance_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_rollback_valid |-> i_rollback_distance >= DIST_W'(1)
          && i_rollback_distance <= DIST_W'(WINDOW))
  else $error("broadcast distance outside 1..WINDOW");

  a_roles_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_roles.lead != CHAN_NONE && i_roles.lead != i_roles.mid && i_roles.lead != i_roles.check
          && (i_roles.mid == CHAN_NONE || i_roles.mid != i_roles.check)
          && (i_roles.mid == CHAN_NONE || i_roles.check != CHAN_NONE))
  else $error("roles name no lead, one channel twice or a mid without a check");

  a_output_report_compared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_report_output |-> $past(
      |tree_outputs
  ))
  else $error("output report without a compare");

  a_state_report_compared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_report_state |-> |tree_state)
  else $error("state report without a compare");

  a_parity_voting_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !voting |-> o_parity_state == '0)
  else $error("operand parity checked outside voting mode");

  a_tap_parity_voting_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_parity_tap1 || o_parity_tap2 || o_parity_output != '0 |-> $past(
      voting
  ))
  else $error("skew-line or output parity reported outside voting mode");

  a_tap1_parity_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_parity_tap1 |-> $past(
      mid_valid_select
  ))
  else $error("tap 1 parity reported for a cycle in which the mid channel was stalled");

  a_tap2_parity_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_parity_tap2 |-> $past(
      check_valid
  ))
  else $error("tap 2 parity reported for a cycle in which the check channel was stalled");

  a_fenced_pair_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      pair_state != '0 |-> i_roles.check != CHAN_NONE
          && (pair_state[MID_CHECK:LEAD_MID] == '0 || i_roles.mid != CHAN_NONE))
  else $error("a pair without a running channel is compared");

  a_odd_after_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_odd_channel != CHAN_NONE |-> o_odd_valid && $past(
      voting
  ))
  else $error("odd channel named without a voting-mode report");

  a_odd_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      out_of_reset_r[0] |-> o_odd_valid == $past(
      o_report_state || o_report_output
  ))
  else $error("odd channel out of step with the report");

  a_selftest_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      out_of_reset_r[0] |-> o_selftest_done == $past(
      i_selftest_valid
  ))
  else $error("self-test result out of step");

  a_selftest_tree_in_mode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_selftest_valid |-> int'(i_selftest_tree) < (voting ? 3 : 2))
  else $error("self-test of tree %0d outside the trees of the mode", i_selftest_tree);

  a_one_flip :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $countones(
      {tree_first_state[0] ^ lead_state_d2_r, tree_first_state[1] ^ lead_state_d2_r}
  ) + $countones(
      {tree_first_outputs[0] ^ lead_outputs_d2_r, tree_first_outputs[1] ^ lead_outputs_d2_r}
  ) + (TREES > 2 ? $countones(
      {tree_first_state[TREES-1] ^ mid_state_d1_r, tree_first_outputs[TREES-1] ^ mid_outputs_d1_r}
  ) : 0) == (i_selftest_valid ? 1 : 0))
  else $error("self-test flips other than one bit");

  for (genvar g = 0; g < GROUP_COUNT; g++) begin : g_walk_check
    a_bit_in_group :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        32'(flip_bit_r[g]) < GROUP_WIDTHS[g])
    else $error("flipped bit %0d outside group %0d", flip_bit_r[g], g);
  end
`endif

endmodule
