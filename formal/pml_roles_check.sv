// Channel role, fence and presentation properties

module pml_roles_check
  import pml_pkg::*;
#(
    parameter int CHANNELS = 2,
    parameter int WINDOW = 8,
    parameter int REQUEST_W = 8,
    parameter int REPORT_W = 8,
    parameter int STATE_W = 8,
    parameter int AXI_DATA_W = 64,
    parameter int COP_PORTS = 1,
    parameter logic [REQUEST_W-1:0] REQUEST_VALIDS = '0,
    localparam int SKEW_W = skew_w(AXI_DATA_W, COP_PORTS),
    localparam int R_WORD_W = r_word_w(AXI_DATA_W)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_late_rst_n,

    input logic [CHANNELS_MAX-1:0] i_mode_run,
    input logic [             1:0] i_mode_lead,

    input logic               i_rollback_valid,
    input logic  [DIST_W-1:0] i_rollback_distance,
    input logic               i_lead_stall,
    input logic               i_safe_state,
    input logic               i_fence_valid,
    input chan_e              i_fence_channel,

    input logic [CHANNELS-1:0][REQUEST_W-1:0] i_request,
    input logic [CHANNELS-1:0][ REPORT_W-1:0] i_report,
    input logic [CHANNELS-1:0]                i_restrobe,
    input logic [CHANNELS-1:0]                i_restore_valid,
    input logic [CHANNELS-1:0][  STATE_W-1:0] i_restore_state,

    input logic [    CHANNELS-1:0]                     i_csr_wr_ready,
    input logic                                        i_axi_awready,
    input logic                                        i_axi_wready,
    input logic                                        i_axi_arready,
    input logic                                        i_axi_bvalid,
    input logic [    AXI_ID_W-1:0]                     i_axi_bid,
    input logic [  AXI_RESP_W-1:0]                     i_axi_bresp,
    input logic [    B_WORD_W-1:0]                     i_axi_b_word,
    input logic                                        i_axi_rvalid,
    input logic [    AXI_ID_W-1:0]                     i_axi_rid,
    input logic [  AXI_DATA_W-1:0]                     i_axi_rdata,
    input logic [  AXI_RESP_W-1:0]                     i_axi_rresp,
    input logic                                        i_axi_rlast,
    input logic [    R_WORD_W-1:0]                     i_axi_r_word,
    input logic [  TCM_DATA_W-1:0]                     i_tcm_data,
    input logic                                        i_tcm_poison,
    input logic [  TCM_CODE_W-1:0]                     i_tcm_code,
    input logic                                        i_tcm_held,
    input logic [TCM_POISON_W-1:0]                     i_tcm_poison_copies,
    input logic                                        i_irq_valid,
    input logic [    IRQ_ID_W-1:0]                     i_irq_id,
    input logic [  IRQ_WORD_W-1:0]                     i_irq_word,
    input logic [   COP_PORTS-1:0]                     i_cop_req_ready,
    input logic [   COP_PORTS-1:0]                     i_cop_rsp_valid,
    input logic [   COP_PORTS-1:0][     COP_RSP_W-1:0] i_cop_rsp_data,
    input logic [   COP_PORTS-1:0][COP_RSP_CODE_W-1:0] i_cop_rsp_word,
    input logic [      SKEW_W-1:0]                     i_tap1,
    input logic [      SKEW_W-1:0]                     i_tap2,

    input logic [CHANNELS-1:0][  AXI_ID_W-1:0]                i_present_axi_rid,
    input logic [CHANNELS-1:0][AXI_DATA_W-1:0]                i_present_axi_rdata,
    input logic [CHANNELS-1:0][AXI_RESP_W-1:0]                i_present_axi_rresp,
    input logic [CHANNELS-1:0]                                i_present_axi_rlast,
    input logic [CHANNELS-1:0][  AXI_ID_W-1:0]                i_present_axi_bid,
    input logic [CHANNELS-1:0][AXI_RESP_W-1:0]                i_present_axi_bresp,
    input logic [CHANNELS-1:0][  IRQ_ID_W-1:0]                i_present_irq_id,
    input logic [CHANNELS-1:0][TCM_DATA_W-1:0]                i_present_tcm_data,
    input logic [CHANNELS-1:0]                                i_present_tcm_poison,
    input logic [CHANNELS-1:0][ COP_PORTS-1:0][COP_RSP_W-1:0] i_present_cop_rsp_data,

    input roles_t                                  o_roles,
    input logic                                    o_voting,
    input logic   [ CHANNELS-1:0][SKEW_CODE_W-1:0] o_skew,
    input logic   [ CHANNELS-1:0]                  o_fence,
    input logic                                    o_lead_stall,
    input logic                                    o_lead_restrobe,
    input logic   [REQUEST_W-1:0]                  o_lead_request,
    input logic   [ CHANNELS-1:0][   REPORT_W-1:0] o_report,
    input logic   [ CHANNELS-1:0]                  o_restrobe,
    input logic   [ REPORT_W-1:0]                  o_lead_report,
    input logic   [ CHANNELS-1:0]                  o_rollback_valid,
    input logic   [ CHANNELS-1:0][     DIST_W-1:0] o_rollback_distance,
    input logic   [ CHANNELS-1:0]                  o_stall,
    input logic   [ CHANNELS-1:0]                  o_core_rollback_valid,
    input logic   [ CHANNELS-1:0]                  o_restore_valid,
    input logic   [ CHANNELS-1:0][    STATE_W-1:0] o_restore_state,

    input logic [CHANNELS-1:0][    R_WORD_W-1:0]                     o_present_r_word,
    input logic [CHANNELS-1:0][    B_WORD_W-1:0]                     o_present_b_word,
    input logic [CHANNELS-1:0][  IRQ_WORD_W-1:0]                     o_present_irq_word,
    input logic [CHANNELS-1:0][   COP_PORTS-1:0][COP_RSP_CODE_W-1:0] o_present_cop_rsp_word,
    input logic [CHANNELS-1:0][  TCM_CODE_W-1:0]                     o_present_tcm_code,
    input logic [CHANNELS-1:0]                                       o_present_tcm_held,
    input logic [CHANNELS-1:0][TCM_POISON_W-1:0]                     o_present_tcm_poison_copies,

    input logic [CHANNELS-1:0]                                o_csr_wr_ready,
    input logic [CHANNELS-1:0]                                o_axi_awready,
    input logic [CHANNELS-1:0]                                o_axi_wready,
    input logic [CHANNELS-1:0]                                o_axi_arready,
    input logic [CHANNELS-1:0]                                o_axi_bvalid,
    input logic [CHANNELS-1:0][  AXI_ID_W-1:0]                o_axi_bid,
    input logic [CHANNELS-1:0][AXI_RESP_W-1:0]                o_axi_bresp,
    input logic [CHANNELS-1:0]                                o_axi_rvalid,
    input logic [CHANNELS-1:0][  AXI_ID_W-1:0]                o_axi_rid,
    input logic [CHANNELS-1:0][AXI_DATA_W-1:0]                o_axi_rdata,
    input logic [CHANNELS-1:0][AXI_RESP_W-1:0]                o_axi_rresp,
    input logic [CHANNELS-1:0]                                o_axi_rlast,
    input logic [CHANNELS-1:0][TCM_DATA_W-1:0]                o_tcm_data,
    input logic [CHANNELS-1:0]                                o_tcm_poison,
    input logic [CHANNELS-1:0]                                o_irq_valid,
    input logic [CHANNELS-1:0][  IRQ_ID_W-1:0]                o_irq_id,
    input logic [CHANNELS-1:0][ COP_PORTS-1:0]                o_cop_req_ready,
    input logic [CHANNELS-1:0][ COP_PORTS-1:0]                o_cop_rsp_valid,
    input logic [CHANNELS-1:0][ COP_PORTS-1:0][COP_RSP_W-1:0] o_cop_rsp_data
);

  // Skew-line fields in the order of the skew-line table
  typedef struct packed {
    logic                                     csr_wr_ready;
    logic                                     awready;
    logic                                     wready;
    logic                                     arready;
    logic                                     bvalid;
    logic [B_WORD_W-1:0]                      b_word;
    logic                                     rvalid;
    logic [R_WORD_W-1:0]                      r_word;
    logic [TCM_CODE_W-1:0]                    tcm_code;
    logic                                     tcm_held;
    logic [TCM_POISON_W-1:0]                  tcm_poison_copies;
    logic                                     irq_valid;
    logic [IRQ_WORD_W-1:0]                    irq_word;
    logic [COP_PORTS-1:0]                     cop_req_ready;
    logic [COP_PORTS-1:0]                     cop_rsp_valid;
    logic [COP_PORTS-1:0][COP_RSP_CODE_W-1:0] cop_rsp_word;
  } skew_t;

  // Valids and readies, then data, of one channel's presentations
  localparam int VALIDS_W = 7 + 2 * COP_PORTS;
  localparam int DATA_W = 2 * AXI_ID_W + 2 * AXI_RESP_W + AXI_DATA_W + 1 + TCM_DATA_W + 1 + IRQ_ID_W
      + COP_PORTS * COP_RSP_W;
  localparam int CODES_W = R_WORD_W + B_WORD_W + IRQ_WORD_W + COP_PORTS * COP_RSP_CODE_W
      + TCM_CODE_W + 1 + TCM_POISON_W;
  localparam logic [CHANNELS_MAX-1:0] BUILD = CHANNELS_MAX'((1 << CHANNELS) - 1);

  function automatic chan_e code_of(input int channel);
    return chan_e'(channel + 1);
  endfunction

  // Roles that the mode inputs select, worked out channel by channel
  function automatic roles_t roles_of(input logic [CHANNELS_MAX-1:0] run_pins,
                                      input logic [1:0] lead_pins);
    roles_t                    roles;
    logic   [CHANNELS_MAX-1:0] run;
    logic   [             1:0] lead;
    run  = run_pins & BUILD;
    lead = lead_pins;
    if (lead == 2'd3 || !run[lead]) begin
      run  = 3'b011;
      lead = 2'd0;
    end
    roles = '0;
    roles.running = run;
    roles.fenced = BUILD & ~run;
    roles.lead = chan_e'(lead + 2'd1);
    for (int step = 1; step < CHANNELS_MAX; step++) begin
      int channel;
      channel = (int'(lead) + step) % CHANNELS_MAX;
      if (run[channel]) begin
        if (run == 3'b111 && step == 1) roles.mid = code_of(channel);
        else roles.check = code_of(channel);
      end
    end
    return roles;
  endfunction

  // Roles after a fence of the given channel in voting mode
  function automatic roles_t fenced_roles(input roles_t roles, input chan_e channel);
    roles_t result;
    result = roles;
    if (roles.mid != CHAN_NONE && channel != CHAN_NONE && roles.running[channel-1]) begin
      result.running[channel-1] = 1'b0;
      result.fenced[channel-1]  = 1'b1;
      if (roles.lead == channel) result.lead = roles.mid;
      if (roles.check == channel) result.check = roles.mid;
      result.mid = CHAN_NONE;
    end
    return result;
  endfunction

  function automatic logic [SKEW_CODE_W-1:0] skew_in(input roles_t roles, input int channel);
    if (roles.lead == code_of(channel)) return 2'd0;
    if (roles.mid == code_of(channel)) return 2'd1;
    if (roles.check == code_of(channel)) return 2'd2;
    return SKEW_FENCED;
  endfunction

  logic                                                  first_r = 1'b1;
  logic                                                  reset_r = 1'b0;
  logic                                                  run_r = 1'b0;
  roles_t                                                pins_roles;
  roles_t                                                expected_r;
  roles_t                                                roles_r;
  logic                                                  lead_fenced_r;
  logic   [          2:1]                                lead_stall_r;
  logic   [          2:1]                                broadcast_r;
  logic   [     WINDOW:1][CHANNELS-1:0][SKEW_CODE_W-1:0] skew_r;
  logic                                                  lead_stall;
  logic                                                  present;
  logic   [ CHANNELS-1:0]                                lead;
  logic   [ CHANNELS-1:0]                                mid;
  logic   [ CHANNELS-1:0]                                check;
  logic   [ CHANNELS-1:0]                                fenced;
  logic   [ CHANNELS-1:0]                                rollback;
  logic   [ CHANNELS-1:0][  DIST_W-1:0]                  distance;
  logic   [ CHANNELS-1:0]                                stall;
  logic   [ CHANNELS-1:0][VALIDS_W-1:0]                  valids_out;
  logic   [ CHANNELS-1:0][  DATA_W-1:0]                  data_out;
  logic   [ CHANNELS-1:0][ CODES_W-1:0]                  codes_out;
  logic   [ VALIDS_W-1:0]                                lead_valids;
  logic   [   DATA_W-1:0]                                lead_data;
  logic   [REQUEST_W-1:0]                                lead_request;
  logic   [ REPORT_W-1:0]                                lead_report;
  logic                                                  lead_restrobe;
  skew_t                                                 tap1;
  skew_t                                                 tap2;

  assign pins_roles = roles_of(i_mode_run, i_mode_lead);
  assign tap1 = i_tap1;
  assign tap2 = i_tap2;

  // Follow the roles: the pins in reset, then a fence now and then
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    reset_r <= !i_rst_n;
    run_r <= i_rst_n && !first_r;
    roles_r <= o_roles;
    expected_r <= !i_rst_n ? pins_roles : i_fence_valid ? fenced_roles(
        o_roles, i_fence_channel
    ) : o_roles;
  end

  // Keep each channel's skew of the last WINDOW cycles, reset filling it
  // with the skews that the pins give
  always_ff @(posedge i_clk) begin
    for (int back = 1; back <= WINDOW; back++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        if (!i_rst_n) skew_r[back][c] <= skew_in(pins_roles, c);
        else if (back == 1) skew_r[back][c] <= o_skew[c];
        else skew_r[back][c] <= skew_r[back-1][c];
      end
    end
  end

  // Remember the broadcasts, the lead stalls and a lead fence
  assign lead_stall = i_lead_stall || !i_late_rst_n;
  assign present = !lead_stall;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_stall_r  <= '1;
      broadcast_r   <= '0;
      lead_fenced_r <= 1'b0;
    end else begin
      lead_stall_r  <= {lead_stall_r[1], lead_stall};
      broadcast_r   <= {broadcast_r[1], i_rollback_valid};
      lead_fenced_r <= i_fence_valid && o_voting && i_fence_channel == o_roles.lead;
    end
  end

  // Work out each channel's role, command and stall from its skew
  always_comb begin
    lead_request  = '0;
    lead_report   = '0;
    lead_restrobe = lead_fenced_r && !i_rollback_valid;
    for (int c = 0; c < CHANNELS; c++) begin
      logic [SKEW_CODE_W-1:0] then_skew;
      lead[c] = o_roles.lead == code_of(c);
      mid[c] = o_roles.mid == code_of(c);
      check[c] = o_roles.check == code_of(c);
      fenced[c] = o_roles.fenced[c];
      if (lead[c]) begin
        lead_request  = i_request[c] & (~REQUEST_VALIDS | {REQUEST_W{present}});
        lead_report   = i_report[c];
        lead_restrobe = lead_restrobe || i_restrobe[c];
      end
      then_skew = skew_r[1][c];
      for (int back = 1; back <= WINDOW; back++) begin
        if (i_rollback_distance == DIST_W'(back)) then_skew = skew_r[back][c];
      end
      rollback[c] = i_rollback_valid && !fenced[c] && then_skew != SKEW_FENCED
          && DIST_W'(then_skew) <= i_rollback_distance;
      distance[c] = rollback[c] ? i_rollback_distance - DIST_W'(then_skew) : '0;
      case (o_skew[c])
        2'd0: stall[c] = lead_stall;
        2'd1: stall[c] = broadcast_r[1] || lead_stall_r[1];
        2'd2: stall[c] = broadcast_r[1] || broadcast_r[2] || lead_stall_r[2];
        default: stall[c] = 1'b1;
      endcase
      stall[c] = stall[c] || i_safe_state || !i_late_rst_n;
    end
  end

  // Gather what each channel is presented, and what the lead and the taps offer
  for (genvar c = 0; c < CHANNELS; c++) begin : g_out
    assign valids_out[c] = {
      o_csr_wr_ready[c],
      o_axi_awready[c],
      o_axi_wready[c],
      o_axi_arready[c],
      o_axi_bvalid[c],
      o_axi_rvalid[c],
      o_irq_valid[c],
      o_cop_req_ready[c],
      o_cop_rsp_valid[c]
    };
    assign data_out[c] = {
      o_axi_bid[c],
      o_axi_bresp[c],
      o_axi_rid[c],
      o_axi_rdata[c],
      o_axi_rresp[c],
      o_axi_rlast[c],
      o_tcm_data[c],
      o_tcm_poison[c],
      o_irq_id[c],
      o_cop_rsp_data[c]
    };
    assign codes_out[c] = {
      o_present_r_word[c],
      o_present_b_word[c],
      o_present_irq_word[c],
      o_present_cop_rsp_word[c],
      o_present_tcm_code[c],
      o_present_tcm_held[c],
      o_present_tcm_poison_copies[c]
    };
  end

  logic [COP_PORTS-1:0][COP_RSP_W-1:0] lead_cop_rsp_data;

  for (genvar port = 0; port < COP_PORTS; port++) begin : g_port
    assign lead_cop_rsp_data[port] = i_cop_rsp_valid[port] ? i_cop_rsp_data[port] : '0;
  end

  assign lead_valids = {
    |(i_csr_wr_ready & lead),
    i_axi_awready,
    i_axi_wready,
    i_axi_arready,
    i_axi_bvalid,
    i_axi_rvalid,
    i_irq_valid,
    i_cop_req_ready,
    i_cop_rsp_valid
  } & {VALIDS_W{present}};
  assign lead_data = {
    i_axi_bid,
    i_axi_bresp,
    i_axi_rid,
    i_axi_rdata,
    i_axi_rresp,
    i_axi_rlast,
    i_tcm_data,
    i_tcm_poison,
    i_irq_id,
    lead_cop_rsp_data
  };

  // Compare every channel against its role
  logic                                 roles_ok;
  logic                                 one_lead;
  logic                                 fence_kept;
  logic                                 commands_ok;
  logic                                 stalls_ok;
  logic                                 requests_ok;
  logic                                 reports_ok;
  logic                                 restores_ok;
  logic                                 fenced_quiet;
  logic                                 lead_ok;
  logic                                 trailing_ok;
  logic                                 reset_quiet;
  logic [CHANNELS-1:0][SKEW_CODE_W-1:0] skews;

  always_comb begin
    one_lead = lead != '0 && (lead & (lead - 1'b1)) == '0 && (lead & fenced) == '0 && o_roles.running != '0 &&
        o_roles.running == (BUILD & ~o_roles.fenced);
    commands_ok = o_rollback_valid == rollback && o_rollback_distance == distance
        && o_core_rollback_valid == (rollback & {CHANNELS{i_late_rst_n}});
    stalls_ok = o_stall == stall && o_lead_stall == lead_stall && o_lead_restrobe == lead_restrobe;
    requests_ok = o_lead_request == lead_request && o_lead_report == lead_report;
    reports_ok = 1'b1;
    restores_ok = 1'b1;
    fenced_quiet = 1'b1;
    lead_ok = 1'b1;
    trailing_ok = 1'b1;
    for (int c = 0; c < CHANNELS; c++) begin
      skews[c] = skew_in(o_roles, c);
      reports_ok &= o_report[c] == (fenced[c] ? '0 : i_report[c])
          && o_restrobe[c] == (i_restrobe[c] && !fenced[c]);
      restores_ok &= o_restore_valid[c] == (i_restore_valid[c] && !fenced[c] && i_late_rst_n)
          && o_restore_state[c] == (fenced[c] ? '0 : i_restore_state[c]);
      if (fenced[c]) begin
        fenced_quiet &= o_stall[c] && !o_rollback_valid[c] && o_rollback_distance[c] == '0
            && !o_restore_valid[c] && o_restore_state[c] == '0 && valids_out[c] == '0
            && data_out[c] == '0 && codes_out[c] == '0 && o_report[c] == '0 && !o_restrobe[c];
      end
      if (lead[c]) begin
        lead_ok &= valids_out[c] == lead_valids && data_out[c] == lead_data && codes_out[c] == '0;
      end
      if (mid[c] || check[c]) begin
        skew_t tap;
        tap = mid[c] ? tap1 : tap2;
        trailing_ok &= codes_out[c] == {
          tap.r_word,
          tap.b_word,
          tap.irq_word,
          tap.cop_rsp_word,
          tap.tcm_code,
          tap.tcm_held,
          tap.tcm_poison_copies
        } && valids_out[c] == ({
          tap.csr_wr_ready,
          tap.awready,
          tap.wready,
          tap.arready,
          tap.bvalid,
          tap.rvalid,
          tap.irq_valid,
          tap.cop_req_ready,
          tap.cop_rsp_valid
        } & {VALIDS_W{i_late_rst_n}}) && data_out[c] == {
          i_present_axi_bid[c],
          i_present_axi_bresp[c],
          i_present_axi_rid[c],
          i_present_axi_rdata[c],
          i_present_axi_rresp[c],
          i_present_axi_rlast[c],
          i_present_tcm_data[c],
          i_present_tcm_poison[c],
          i_present_irq_id[c],
          i_present_cop_rsp_data[c]
        };
      end
    end
    roles_ok = o_roles == expected_r && o_skew == skews && o_fence == fenced
        && o_voting == (o_roles.running == 3'b111);
    fence_kept = (o_roles.fenced & roles_r.fenced) == roles_r.fenced;
    reset_quiet = i_late_rst_n || (&o_stall && o_core_rollback_valid == '0
        && o_restore_valid == '0 && valids_out == '0 && (o_lead_request & REQUEST_VALIDS) == '0);
  end

  // Skew line fields cross-checked against the package width
  if ($bits(skew_t) != SKEW_W) begin : g_skew_check
    $error("skew-line fields are %0d bits, not %0d", $bits(skew_t), SKEW_W);
  end

`ifdef FORMAL
  // Start in reset, and take the coordinator's command as it gives one
  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (i_rollback_valid) begin
      assume (i_rollback_distance != '0 && 32'(i_rollback_distance) <= WINDOW);
    end
    if (i_fence_valid) assume (i_rollback_valid);
  end

  a_roles_sampled :
  assert property (@(posedge i_clk) !reset_r || o_roles == expected_r);
  a_roles_held :
  assert property (@(posedge i_clk) first_r || roles_ok);
  a_one_lead :
  assert property (@(posedge i_clk) first_r || one_lead);
  a_fence_kept :
  assert property (@(posedge i_clk) !run_r || fence_kept);
  a_commands :
  assert property (@(posedge i_clk) first_r || commands_ok);
  a_stalls :
  assert property (@(posedge i_clk) first_r || stalls_ok);
  a_boundary_lead_only :
  assert property (@(posedge i_clk) first_r || (requests_ok && reports_ok));
  a_restores :
  assert property (@(posedge i_clk) first_r || restores_ok);
  a_fenced_quiet :
  assert property (@(posedge i_clk) first_r || fenced_quiet);
  a_lead_presented :
  assert property (@(posedge i_clk) first_r || lead_ok);
  a_trailing_presented :
  assert property (@(posedge i_clk) first_r || trailing_ok);
  a_reset_quiet :
  assert property (@(posedge i_clk) first_r || reset_quiet);
`else
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_roles_sampled :
  assert property (@(posedge i_clk) disable iff (first_r) reset_r |-> o_roles == expected_r)
  else $error("roles do not follow the mode inputs of the last reset cycle");

  a_roles_held :
  assert property (@(posedge i_clk) disable iff (!checks_on) roles_ok)
  else $error("roles, skews or fences changed outside reset other than by a fence");

  a_one_lead :
  assert property (@(posedge i_clk) disable iff (!checks_on) one_lead)
  else $error("no single running lead");

  a_fence_kept :
  assert property (@(posedge i_clk) disable iff (!checks_on) !run_r || fence_kept)
  else $error("a fence lifted outside reset");

  a_commands :
  assert property (@(posedge i_clk) disable iff (!checks_on) commands_ok)
  else $error("a channel's rollback is not C less its skew in the target cycle");

  a_stalls :
  assert property (@(posedge i_clk) disable iff (!checks_on) stalls_ok)
  else $error("a stall or the lead's re-strobe breaks the stall rule");

  a_boundary_lead_only :
  assert property (@(posedge i_clk) disable iff (!checks_on) requests_ok && reports_ok)
  else $error("a boundary request or report is not the lead's, or a fenced report passes");

  a_restores :
  assert property (@(posedge i_clk) disable iff (!checks_on) restores_ok)
  else $error("a restore passes a fence or the reset");

  a_fenced_quiet :
  assert property (@(posedge i_clk) disable iff (!checks_on) fenced_quiet)
  else $error("a fenced channel is not stalled and quiet");

  a_lead_presented :
  assert property (@(posedge i_clk) disable iff (!checks_on) lead_ok)
  else $error("the lead does not see the boundary units' presentations");

  a_trailing_presented :
  assert property (@(posedge i_clk) disable iff (!checks_on) trailing_ok)
  else $error("a trailing channel does not see its own tap");

  a_reset_quiet :
  assert property (@(posedge i_clk) disable iff (!checks_on) reset_quiet)
  else $error("a channel is not stalled and quiet in reset");
`endif

endmodule

bind pml_roles pml_roles_check #(
    .CHANNELS      (CHANNELS),
    .WINDOW        (WINDOW),
    .REQUEST_W     (REQUEST_W),
    .REPORT_W      (REPORT_W),
    .STATE_W       (STATE_W),
    .AXI_DATA_W    (AXI_DATA_W),
    .COP_PORTS     (COP_PORTS),
    .REQUEST_VALIDS(REQUEST_VALIDS)
) u_check (
    .i_clk                      (i_clk),
    .i_rst_n                    (i_rst_n),
    .i_late_rst_n               (i_late_rst_n),
    .i_mode_run                 (i_mode_run),
    .i_mode_lead                (i_mode_lead),
    .i_rollback_valid           (i_rollback_valid),
    .i_rollback_distance        (i_rollback_distance),
    .i_lead_stall               (i_lead_stall),
    .i_safe_state               (i_safe_state),
    .i_fence_valid              (i_fence_valid),
    .i_fence_channel            (i_fence_channel),
    .i_request                  (i_request),
    .i_report                   (i_report),
    .i_restrobe                 (i_restrobe),
    .i_restore_valid            (i_restore_valid),
    .i_restore_state            (i_restore_state),
    .i_csr_wr_ready             (i_csr_wr_ready),
    .i_axi_awready              (i_axi_awready),
    .i_axi_wready               (i_axi_wready),
    .i_axi_arready              (i_axi_arready),
    .i_axi_bvalid               (i_axi_bvalid),
    .i_axi_bid                  (i_axi_bid),
    .i_axi_bresp                (i_axi_bresp),
    .i_axi_b_word               (i_axi_b_word),
    .i_axi_rvalid               (i_axi_rvalid),
    .i_axi_rid                  (i_axi_rid),
    .i_axi_rdata                (i_axi_rdata),
    .i_axi_rresp                (i_axi_rresp),
    .i_axi_rlast                (i_axi_rlast),
    .i_axi_r_word               (i_axi_r_word),
    .i_tcm_data                 (i_tcm_data),
    .i_tcm_poison               (i_tcm_poison),
    .i_tcm_code                 (i_tcm_code),
    .i_tcm_held                 (i_tcm_held),
    .i_tcm_poison_copies        (i_tcm_poison_copies),
    .i_irq_valid                (i_irq_valid),
    .i_irq_id                   (i_irq_id),
    .i_irq_word                 (i_irq_word),
    .i_cop_req_ready            (i_cop_req_ready),
    .i_cop_rsp_valid            (i_cop_rsp_valid),
    .i_cop_rsp_data             (i_cop_rsp_data),
    .i_cop_rsp_word             (i_cop_rsp_word),
    .i_tap1                     (i_tap1),
    .i_tap2                     (i_tap2),
    .i_present_axi_rid          (i_present_axi_rid),
    .i_present_axi_rdata        (i_present_axi_rdata),
    .i_present_axi_rresp        (i_present_axi_rresp),
    .i_present_axi_rlast        (i_present_axi_rlast),
    .i_present_axi_bid          (i_present_axi_bid),
    .i_present_axi_bresp        (i_present_axi_bresp),
    .i_present_irq_id           (i_present_irq_id),
    .i_present_tcm_data         (i_present_tcm_data),
    .i_present_tcm_poison       (i_present_tcm_poison),
    .i_present_cop_rsp_data     (i_present_cop_rsp_data),
    .o_roles                    (o_roles),
    .o_voting                   (o_voting),
    .o_skew                     (o_skew),
    .o_fence                    (o_fence),
    .o_lead_stall               (o_lead_stall),
    .o_lead_restrobe            (o_lead_restrobe),
    .o_lead_request             (o_lead_request),
    .o_report                   (o_report),
    .o_restrobe                 (o_restrobe),
    .o_lead_report              (o_lead_report),
    .o_rollback_valid           (o_rollback_valid),
    .o_rollback_distance        (o_rollback_distance),
    .o_stall                    (o_stall),
    .o_core_rollback_valid      (o_core_rollback_valid),
    .o_restore_valid            (o_restore_valid),
    .o_restore_state            (o_restore_state),
    .o_present_r_word           (o_present_r_word),
    .o_present_b_word           (o_present_b_word),
    .o_present_irq_word         (o_present_irq_word),
    .o_present_cop_rsp_word     (o_present_cop_rsp_word),
    .o_present_tcm_code         (o_present_tcm_code),
    .o_present_tcm_held         (o_present_tcm_held),
    .o_present_tcm_poison_copies(o_present_tcm_poison_copies),
    .o_csr_wr_ready             (o_csr_wr_ready),
    .o_axi_awready              (o_axi_awready),
    .o_axi_wready               (o_axi_wready),
    .o_axi_arready              (o_axi_arready),
    .o_axi_bvalid               (o_axi_bvalid),
    .o_axi_bid                  (o_axi_bid),
    .o_axi_bresp                (o_axi_bresp),
    .o_axi_rvalid               (o_axi_rvalid),
    .o_axi_rid                  (o_axi_rid),
    .o_axi_rdata                (o_axi_rdata),
    .o_axi_rresp                (o_axi_rresp),
    .o_axi_rlast                (o_axi_rlast),
    .o_tcm_data                 (o_tcm_data),
    .o_tcm_poison               (o_tcm_poison),
    .o_irq_valid                (o_irq_valid),
    .o_irq_id                   (o_irq_id),
    .o_cop_req_ready            (o_cop_req_ready),
    .o_cop_rsp_valid            (o_cop_rsp_valid),
    .o_cop_rsp_data             (o_cop_rsp_data)
);
