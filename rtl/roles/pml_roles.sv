// Channel roles and presentations

module pml_roles
  import pml_pkg::*;
#(
    parameter int CHANNELS = 2,
    parameter int WINDOW = 8,
    parameter int REQUEST_W = 8,
    parameter int REPORT_W = 8,
    parameter int STATE_W = 8,
    parameter int AXI_DATA_W = 128,
    parameter int COP_PORTS = 2,
    parameter logic [REQUEST_W-1:0] REQUEST_VALIDS = '0,
    localparam int SKEW_W = skew_w(AXI_DATA_W, COP_PORTS),
    localparam int R_WORD_W = r_word_w(AXI_DATA_W)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_late_rst_n,

    // Mode inputs and the registered roles
    input  logic   [CHANNELS_MAX-1:0]                  i_mode_run,
    input  logic   [             1:0]                  i_mode_lead,
    output roles_t                                     o_roles,
    output logic                                       o_voting,
    output logic   [    CHANNELS-1:0][SKEW_CODE_W-1:0] o_skew,
    output logic   [    CHANNELS-1:0]                  o_fence,

    // Coordinator: the lead's command and stall, the safe state, and the fence
    // with its channel, which may be set without the fence
    input  logic               i_rollback_valid,
    input  logic  [DIST_W-1:0] i_rollback_distance,
    input  logic               i_lead_stall,
    input  logic               i_safe_state,
    input  logic               i_fence_valid,
    input  chan_e              i_fence_channel,
    output logic               o_lead_stall,
    output logic               o_lead_restrobe,

    // Requests of each channel to the boundary units
    input  logic [ CHANNELS-1:0][REQUEST_W-1:0] i_request,
    output logic [REQUEST_W-1:0]                o_lead_request,

    // Covered-state reports and re-strobes of each channel
    input  logic [CHANNELS-1:0][REPORT_W-1:0] i_report,
    input  logic [CHANNELS-1:0]               i_restrobe,
    output logic [CHANNELS-1:0][REPORT_W-1:0] o_report,
    output logic [CHANNELS-1:0]               o_restrobe,
    output logic [REPORT_W-1:0]               o_lead_report,

    // Commands and stalls of each channel, to its covered state and its core
    output logic [CHANNELS-1:0]             o_rollback_valid,
    output logic [CHANNELS-1:0][DIST_W-1:0] o_rollback_distance,
    output logic [CHANNELS-1:0]             o_stall,
    output logic [CHANNELS-1:0]             o_core_rollback_valid,

    // Restores of each channel
    input  logic [CHANNELS-1:0]              i_restore_valid,
    input  logic [CHANNELS-1:0][STATE_W-1:0] i_restore_state,
    output logic [CHANNELS-1:0]              o_restore_valid,
    output logic [CHANNELS-1:0][STATE_W-1:0] o_restore_state,

    // Presentations offered to the lead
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

    // Skew line: the lead's presentations in, taps 1 and 2 out
    output logic [SKEW_W-1:0] o_skew_inputs,
    input  logic [SKEW_W-1:0] i_tap1,
    input  logic [SKEW_W-1:0] i_tap2,

    // Codewords for each channel's own decoders, and its decoded copies
    output logic [CHANNELS-1:0][    R_WORD_W-1:0]                     o_present_r_word,
    output logic [CHANNELS-1:0][    B_WORD_W-1:0]                     o_present_b_word,
    output logic [CHANNELS-1:0][  IRQ_WORD_W-1:0]                     o_present_irq_word,
    output logic [CHANNELS-1:0][   COP_PORTS-1:0][COP_RSP_CODE_W-1:0] o_present_cop_rsp_word,
    output logic [CHANNELS-1:0][  TCM_CODE_W-1:0]                     o_present_tcm_code,
    output logic [CHANNELS-1:0]                                       o_present_tcm_held,
    output logic [CHANNELS-1:0][TCM_POISON_W-1:0]                     o_present_tcm_poison_copies,
    input  logic [CHANNELS-1:0][    AXI_ID_W-1:0]                     i_present_axi_rid,
    input  logic [CHANNELS-1:0][  AXI_DATA_W-1:0]                     i_present_axi_rdata,
    input  logic [CHANNELS-1:0][  AXI_RESP_W-1:0]                     i_present_axi_rresp,
    input  logic [CHANNELS-1:0]                                       i_present_axi_rlast,
    input  logic [CHANNELS-1:0][    AXI_ID_W-1:0]                     i_present_axi_bid,
    input  logic [CHANNELS-1:0][  AXI_RESP_W-1:0]                     i_present_axi_bresp,
    input  logic [CHANNELS-1:0][    IRQ_ID_W-1:0]                     i_present_irq_id,
    input  logic [CHANNELS-1:0][  TCM_DATA_W-1:0]                     i_present_tcm_data,
    input  logic [CHANNELS-1:0]                                       i_present_tcm_poison,
    input  logic [CHANNELS-1:0][   COP_PORTS-1:0][     COP_RSP_W-1:0] i_present_cop_rsp_data,

    // Presentations to each channel
    output logic [CHANNELS-1:0]                                o_csr_wr_ready,
    output logic [CHANNELS-1:0]                                o_axi_awready,
    output logic [CHANNELS-1:0]                                o_axi_wready,
    output logic [CHANNELS-1:0]                                o_axi_arready,
    output logic [CHANNELS-1:0]                                o_axi_bvalid,
    output logic [CHANNELS-1:0][  AXI_ID_W-1:0]                o_axi_bid,
    output logic [CHANNELS-1:0][AXI_RESP_W-1:0]                o_axi_bresp,
    output logic [CHANNELS-1:0]                                o_axi_rvalid,
    output logic [CHANNELS-1:0][  AXI_ID_W-1:0]                o_axi_rid,
    output logic [CHANNELS-1:0][AXI_DATA_W-1:0]                o_axi_rdata,
    output logic [CHANNELS-1:0][AXI_RESP_W-1:0]                o_axi_rresp,
    output logic [CHANNELS-1:0]                                o_axi_rlast,
    output logic [CHANNELS-1:0][TCM_DATA_W-1:0]                o_tcm_data,
    output logic [CHANNELS-1:0]                                o_tcm_poison,
    output logic [CHANNELS-1:0]                                o_irq_valid,
    output logic [CHANNELS-1:0][  IRQ_ID_W-1:0]                o_irq_id,
    output logic [CHANNELS-1:0][ COP_PORTS-1:0]                o_cop_req_ready,
    output logic [CHANNELS-1:0][ COP_PORTS-1:0]                o_cop_rsp_valid,
    output logic [CHANNELS-1:0][ COP_PORTS-1:0][COP_RSP_W-1:0] o_cop_rsp_data
);

  localparam int HISTORY = WINDOW + 4;
  localparam logic [CHANNELS_MAX-1:0] BUILD_CHANNELS = CHANNELS_MAX'((1 << CHANNELS) - 1);
  localparam logic [CHANNELS_MAX-1:0] DEFAULT_RUN = 3'b011;
  localparam logic [1:0] DEFAULT_LEAD = 2'd0;
  localparam logic [SKEW_CODE_W-1:0] SKEW_LEAD = 2'd0;
  localparam logic [SKEW_CODE_W-1:0] SKEW_MID = 2'd1;
  localparam logic [SKEW_CODE_W-1:0] SKEW_CHECK = 2'd2;

  if (CHANNELS < 2 || CHANNELS > CHANNELS_MAX) begin : g_channels_check
    $error("CHANNELS must be 2 or 3");
  end
  if (HISTORY > MAP_MAX || WINDOW >= 2 ** DIST_W) begin : g_window_check
    $error("WINDOW + 4 exceeds MAP_MAX or WINDOW does not fit DIST_W");
  end

  typedef struct packed {
    logic                                csr_wr_ready;
    logic                                awready;
    logic                                wready;
    logic                                arready;
    logic                                bvalid;
    logic [AXI_ID_W-1:0]                 bid;
    logic [AXI_RESP_W-1:0]               bresp;
    logic                                rvalid;
    logic [AXI_ID_W-1:0]                 rid;
    logic [AXI_DATA_W-1:0]               rdata;
    logic [AXI_RESP_W-1:0]               rresp;
    logic                                rlast;
    logic [TCM_DATA_W-1:0]               tcm_data;
    logic                                tcm_poison;
    logic                                irq_valid;
    logic [IRQ_ID_W-1:0]                 irq_id;
    logic [COP_PORTS-1:0]                cop_req_ready;
    logic [COP_PORTS-1:0]                cop_rsp_valid;
    logic [COP_PORTS-1:0][COP_RSP_W-1:0] cop_rsp_data;
  } present_t;

  // Skew-line fields, packed in the order of the skew-line table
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

  localparam int PRESENT_W = $bits(present_t);

  if ($bits(skew_t) != SKEW_W) begin : g_skew_check
    $error("skew-line fields are %0d bits, not %0d", $bits(skew_t), SKEW_W);
  end

  function automatic chan_e code_of(input logic [CHANNELS-1:0] onehot);
    chan_e code;
    code = CHAN_NONE;
    for (int c = 0; c < CHANNELS; c++) begin
      if (onehot[c]) code = chan_e'(c + 1);
    end
    return code;
  endfunction

  // Role flops of every channel, with the codes and skews that they give
  typedef struct packed {
    logic [CHANNELS-1:0]                  lead;
    logic [CHANNELS-1:0]                  mid;
    logic [CHANNELS-1:0]                  check;
    logic [CHANNELS-1:0]                  fence;
    logic                                 lead_void;
    logic                                 voting;
    roles_t                               roles;
    logic [CHANNELS-1:0][SKEW_CODE_W-1:0] skew;
  } role_state_t;

  function automatic role_state_t settle(
      input logic [CHANNELS-1:0] lead, input logic [CHANNELS-1:0] mid,
      input logic [CHANNELS-1:0] check, input logic [CHANNELS-1:0] fence, input logic lead_void);
    role_state_t state;
    state.lead = lead;
    state.mid = mid;
    state.check = check;
    state.fence = fence;
    state.lead_void = lead_void;
    state.voting = |mid;
    state.roles = '{
        fenced: CHANNELS_MAX'(fence),
        check: code_of(check),
        mid: code_of(mid),
        lead: code_of(lead),
        running: BUILD_CHANNELS & ~CHANNELS_MAX'(fence)
    };
    for (int c = 0; c < CHANNELS; c++) begin
      state.skew[c] = lead[c] ? SKEW_LEAD : mid[c] ? SKEW_MID : check[c] ? SKEW_CHECK : SKEW_FENCED;
    end
    return state;
  endfunction

  logic        [CHANNELS_MAX-1:0]                                   run_pins;
  logic                                                             lead_pins_ok;
  logic        [CHANNELS_MAX-1:0]                                   mode_run_nxt;
  logic        [             1:0]                                   mode_lead_nxt;

  logic        [    CHANNELS-1:0]                                   mode_lead;
  logic        [    CHANNELS-1:0]                                   mode_mid;
  logic        [    CHANNELS-1:0]                                   mode_check;
  role_state_t                                                      mode_state;
  role_state_t                                                      kept_state;
  role_state_t [    CHANNELS-1:0]                                   fence_state;
  logic        [    CHANNELS-1:0]                                   fence_pick;
  role_state_t                                                      fence_target;
  role_state_t                                                      base_state;
  logic                                                             fenced;
  role_state_t                                                      state_nxt;
  role_state_t                                                      state_r;
  logic        [    CHANNELS-1:0]                                   lead_r;
  logic        [    CHANNELS-1:0]                                   mid_r;
  logic        [    CHANNELS-1:0]                                   check_r;
  logic        [    CHANNELS-1:0]                                   fence_r;
  logic                                                             lead_void_r;
  logic                                                             voting_r;
  roles_t                                                           roles_r;

  logic        [    CHANNELS-1:0][SKEW_CODE_W-1:0]                  skew_r;
  logic        [     HISTORY-1:0][   CHANNELS-1:0][SKEW_CODE_W-1:0] history_nxt;
  logic        [     HISTORY-1:0][   CHANNELS-1:0][SKEW_CODE_W-1:0] history_r;
  logic        [    CHANNELS-1:0][       WINDOW:1]                  reach_nxt;
  logic        [    CHANNELS-1:0][       WINDOW:1][     DIST_W-1:0] distance_nxt;
  logic        [    CHANNELS-1:0][       WINDOW:1]                  reach_r;
  logic        [    CHANNELS-1:0][       WINDOW:1][     DIST_W-1:0] distance_r;
  logic        [    CHANNELS-1:0]                                   reach;
  logic        [    CHANNELS-1:0][     DIST_W-1:0]                  distance;

  logic                                                             lead_stall;
  logic                                                             lead_present;
  logic        [             2:1]                                   lead_stall_r;
  logic        [             2:1]                                   broadcast_r;
  logic        [    CHANNELS-1:0]                                   restrobe;

  // Take the mode inputs as the build allows
  // A lead outside the running set, lead 3 included, or an empty set gives
  // the default of channels 0 and 1 with channel 0 leading.
  assign run_pins = i_mode_run & BUILD_CHANNELS;

  always_comb begin
    lead_pins_ok = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      if (i_mode_lead == 2'(c) && run_pins[c]) lead_pins_ok = 1'b1;
    end
  end

  assign mode_run_nxt  = lead_pins_ok ? run_pins : DEFAULT_RUN;
  assign mode_lead_nxt = lead_pins_ok ? i_mode_lead : DEFAULT_LEAD;

  // Give each running channel its role in the mode
  // With three running, the mid channel is the one after the lead, modulo 3.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_mode_role
    localparam int AFTER_LEAD = (c + CHANNELS_MAX - 1) % CHANNELS_MAX;

    assign mode_lead[c]  = mode_lead_nxt == 2'(c);
    assign mode_mid[c]   = mode_run_nxt == '1 && mode_lead_nxt == 2'(AFTER_LEAD);
    assign mode_check[c] = mode_run_nxt[c] && !mode_lead[c] && !mode_mid[c];
  end

  assign mode_state = settle(mode_lead, mode_mid, mode_check, ~mode_run_nxt[CHANNELS-1:0], 1'b0);

  // Work out the roles after a fence of each channel, ahead of the fence
  // Every fence empties the mid role: a fenced lead or check channel hands
  // its role to the mid channel. The coordinator decides the fence late in
  // the cycle and names its channel early, so the fence valid alone drives
  // the last select in front of the flops.
  assign kept_state = settle(lead_r, mid_r, check_r, fence_r, 1'b0);

  for (genvar f = 0; f < CHANNELS; f++) begin : g_fence_state
    localparam logic [CHANNELS-1:0] HIT = CHANNELS'(1) << f;

    assign fence_state[f] = settle(
        (lead_r & ~HIT) | (mid_r & {CHANNELS{lead_r[f]}}),
        '0,
        (check_r & ~HIT) | (mid_r & {CHANNELS{check_r[f]}}),
        fence_r | HIT,
        lead_r[f]
    );
    assign fence_pick[f] = i_fence_channel == chan_e'(f + 1);
  end

  always_comb begin
    fence_target = '0;
    for (int f = 0; f < CHANNELS; f++) begin
      fence_target |= fence_state[f] & {$bits(role_state_t) {fence_pick[f]}};
    end
  end

  assign base_state = !i_rst_n ? mode_state : kept_state;
  assign fenced = i_fence_valid && i_rst_n && voting_r && fence_pick != '0;
  assign state_nxt = fenced ? fence_target : base_state;

  // Register the roles, from the mode inputs in every reset cycle
  // Each role of each channel has its own flop, so that every select below
  // takes its enables straight from a register and costs one gate.
  always_ff @(posedge i_clk) begin
    state_r <= state_nxt;
  end

  assign lead_r      = state_r.lead;
  assign mid_r       = state_r.mid;
  assign check_r     = state_r.check;
  assign fence_r     = state_r.fence;
  assign lead_void_r = state_r.lead_void;
  assign voting_r    = state_r.voting;
  assign roles_r     = state_r.roles;
  assign skew_r      = state_r.skew;

  assign o_roles     = roles_r;
  assign o_voting    = voting_r;
  assign o_skew      = skew_r;
  assign o_fence     = fence_r;

  // Keep each channel's skew of the last cycles
  // Entry i holds the skew of the cycle i + 1 back. Reset fills it with the
  // skews of the new mode.
  for (genvar i = 0; i < HISTORY; i++) begin : g_history
    if (i == 0) begin : g_newest
      assign history_nxt[i] = !i_rst_n ? mode_state.skew : skew_r;
    end else begin : g_older
      assign history_nxt[i] = !i_rst_n ? mode_state.skew : history_r[i-1];
    end
  end

  // Work out every channel's distance for each C of the next cycle
  // A broadcast of C restores a channel to the lead's cycle k - C, so the
  // channel goes back C - s(k - C) of its own cycles. The table is registered
  // from the history of the next cycle, which keeps the subtraction off the
  // path from the coordinator's distance to the restore data.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_reach
    for (genvar back = 1; back <= WINDOW; back++) begin : g_back
      logic [SKEW_CODE_W-1:0] skew_then;

      assign skew_then = history_nxt[back-1][c];

      if (back >= SKEW_CHECK) begin : g_far
        assign reach_nxt[c][back] = skew_then != SKEW_FENCED;
      end else begin : g_near
        assign reach_nxt[c][back] = skew_then <= SKEW_CODE_W'(back);
      end
      assign distance_nxt[c][back] = reach_nxt[c][back] ? DIST_W'(back) - DIST_W'(skew_then) : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    history_r  <= history_nxt;
    reach_r    <= reach_nxt;
    distance_r <= distance_nxt;
  end

  // Look up the distance of the coordinator's C for each channel
  always_comb begin
    reach    = '0;
    distance = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      for (int back = 1; back <= WINDOW; back++) begin
        if (i_rollback_distance == DIST_W'(back)) begin
          reach[c]    = reach_r[c][back];
          distance[c] = distance_r[c][back];
        end
      end
    end
  end

  // Stall the lead from the first edge of reset
  assign lead_stall   = i_lead_stall | ~i_late_rst_n;
  assign o_lead_stall = lead_stall;
  assign lead_present = ~lead_stall;

  // Remember the broadcasts and lead stalls of the last two cycles
  // Cycles before cycle 0 count as stalled.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_stall_r <= '1;
      broadcast_r  <= '0;
    end else begin
      lead_stall_r <= {lead_stall_r[1], lead_stall};
      broadcast_r  <= {broadcast_r[1], i_rollback_valid};
    end
  end

  // Void the re-strobe of a fenced channel
  // The first cycle after a lead fence is a lead cycle without work, which the
  // coordinator takes as a lead re-strobe. A broadcast in that cycle takes
  // precedence, and the new lead rolls back with its own distance instead.
  assign restrobe = i_restrobe & ~fence_r;
  assign o_restrobe = restrobe;
  assign o_lead_restrobe = |(restrobe & lead_r) | (lead_void_r & ~i_rollback_valid);

  // Select the lead's requests and reports
  logic [REQUEST_W-1:0] lead_request;
  logic                 lead_csr_wr_ready;

  always_comb begin
    lead_request = '0;
    o_lead_report = '0;
    lead_csr_wr_ready = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      lead_request |= i_request[c] & {REQUEST_W{lead_r[c]}};
      o_lead_report |= i_report[c] & {REPORT_W{lead_r[c]}};
      lead_csr_wr_ready |= i_csr_wr_ready[c] & lead_r[c];
    end
  end

  // Hold the lead's request valids low while it is stalled
  assign o_lead_request = lead_request & (~REQUEST_VALIDS | {REQUEST_W{lead_present}});

  // Route the commands, stalls and restores of each channel
  // A channel of skew s is stalled after a broadcast in any of the s cycles
  // before, or when the lead was stalled s cycles before. A fenced channel
  // gets no command and no restore, its restore data is zero and its reports
  // are dropped. Its read data is not gated, to keep the gate off the register
  // read path. A decision registered in the cycle before reset still reaches
  // the command register, so the core's strobes are gated like every other
  // valid.
  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel
    assign o_report[c] = i_report[c] & {REPORT_W{~fence_r[c]}};

    assign o_rollback_valid[c] = i_rollback_valid & reach[c] & ~fence_r[c];
    assign o_rollback_distance[c] = distance[c] & {DIST_W{o_rollback_valid[c]}};
    assign o_stall[c] = (lead_r[c] & lead_stall)
        | (mid_r[c] & (broadcast_r[1] | lead_stall_r[1]))
        | (check_r[c] & (|broadcast_r | lead_stall_r[2]))
        | fence_r[c] | i_safe_state | ~i_late_rst_n;
    assign o_core_rollback_valid[c] = o_rollback_valid[c] & i_late_rst_n;

    assign o_restore_valid[c] = i_restore_valid[c] & ~fence_r[c] & i_late_rst_n;
    assign o_restore_state[c] = i_restore_state[c] & {STATE_W{~fence_r[c]}};
  end

  // Zero each response and its codeword while none is offered
  logic [COP_PORTS-1:0][     COP_RSP_W-1:0] cop_rsp_data;
  logic [COP_PORTS-1:0][COP_RSP_CODE_W-1:0] cop_rsp_word;

  for (genvar port = 0; port < COP_PORTS; port++) begin : g_rsp
    assign cop_rsp_data[port] = i_cop_rsp_valid[port] ? i_cop_rsp_data[port] : '0;
    assign cop_rsp_word[port] = i_cop_rsp_valid[port] ? i_cop_rsp_word[port] : '0;
  end

  // Gather the lead's presentations
  present_t lead_presentation;

  assign lead_presentation = '{
          csr_wr_ready: lead_csr_wr_ready & lead_present,
          awready: i_axi_awready & lead_present,
          wready: i_axi_wready & lead_present,
          arready: i_axi_arready & lead_present,
          bvalid: i_axi_bvalid & lead_present,
          bid: i_axi_bid,
          bresp: i_axi_bresp,
          rvalid: i_axi_rvalid & lead_present,
          rid: i_axi_rid,
          rdata: i_axi_rdata,
          rresp: i_axi_rresp,
          rlast: i_axi_rlast,
          tcm_data: i_tcm_data,
          tcm_poison: i_tcm_poison,
          irq_valid: i_irq_valid & lead_present,
          irq_id: i_irq_id,
          cop_req_ready: i_cop_req_ready & {COP_PORTS{lead_present}},
          cop_rsp_valid: i_cop_rsp_valid & {COP_PORTS{lead_present}},
          cop_rsp_data: cop_rsp_data
      };

  // Pack the lead's presentations for the skew line
  // Presented entries go as stored codewords, so that an upset in or after
  // the lead's decoder reaches one channel only.
  skew_t skew_inputs;

  assign skew_inputs = '{
          csr_wr_ready: lead_presentation.csr_wr_ready,
          awready: lead_presentation.awready,
          wready: lead_presentation.wready,
          arready: lead_presentation.arready,
          bvalid: lead_presentation.bvalid,
          b_word: i_axi_b_word,
          rvalid: lead_presentation.rvalid,
          r_word: i_axi_r_word,
          tcm_code: i_tcm_code,
          tcm_held: i_tcm_held,
          tcm_poison_copies: i_tcm_poison_copies,
          irq_valid: lead_presentation.irq_valid,
          irq_word: i_irq_word,
          cop_req_ready: lead_presentation.cop_req_ready,
          cop_rsp_valid: lead_presentation.cop_rsp_valid,
          cop_rsp_word: cop_rsp_word
      };

  assign o_skew_inputs = skew_inputs;

  // Route the presentations by role
  // The mid channel takes tap 1 and the check channel tap 2, each through its
  // own decoders. A fenced channel sees every valid low and every data field
  // zero. The valids of a tap are held low in reset as well.
  skew_t tap1;
  skew_t tap2;

  assign tap1 = i_tap1;
  assign tap2 = i_tap2;

  for (genvar c = 0; c < CHANNELS; c++) begin : g_present
    skew_t    tap;
    present_t own;
    present_t presentation;
    logic     own_valid;

    assign tap = (tap1 & {SKEW_W{mid_r[c]}}) | (tap2 & {SKEW_W{check_r[c]}});
    assign own_valid = (mid_r[c] | check_r[c]) & i_late_rst_n;

    assign o_present_r_word[c] = tap.r_word;
    assign o_present_b_word[c] = tap.b_word;
    assign o_present_irq_word[c] = tap.irq_word;
    assign o_present_cop_rsp_word[c] = tap.cop_rsp_word;
    assign o_present_tcm_code[c] = tap.tcm_code;
    assign o_present_tcm_held[c] = tap.tcm_held;
    assign o_present_tcm_poison_copies[c] = tap.tcm_poison_copies;

    assign own = '{
            csr_wr_ready: tap.csr_wr_ready & own_valid,
            awready: tap.awready & own_valid,
            wready: tap.wready & own_valid,
            arready: tap.arready & own_valid,
            bvalid: tap.bvalid & own_valid,
            bid: i_present_axi_bid[c],
            bresp: i_present_axi_bresp[c],
            rvalid: tap.rvalid & own_valid,
            rid: i_present_axi_rid[c],
            rdata: i_present_axi_rdata[c],
            rresp: i_present_axi_rresp[c],
            rlast: i_present_axi_rlast[c],
            tcm_data: i_present_tcm_data[c],
            tcm_poison: i_present_tcm_poison[c],
            irq_valid: tap.irq_valid & own_valid,
            irq_id: i_present_irq_id[c],
            cop_req_ready: tap.cop_req_ready & {COP_PORTS{own_valid}},
            cop_rsp_valid: tap.cop_rsp_valid & {COP_PORTS{own_valid}},
            cop_rsp_data: i_present_cop_rsp_data[c]
        };

    assign presentation = (lead_presentation & {PRESENT_W{lead_r[c]}})
        | (own & {PRESENT_W{mid_r[c] | check_r[c]}});

    assign o_csr_wr_ready[c] = presentation.csr_wr_ready;
    assign o_axi_awready[c] = presentation.awready;
    assign o_axi_wready[c] = presentation.wready;
    assign o_axi_arready[c] = presentation.arready;
    assign o_axi_bvalid[c] = presentation.bvalid;
    assign o_axi_bid[c] = presentation.bid;
    assign o_axi_bresp[c] = presentation.bresp;
    assign o_axi_rvalid[c] = presentation.rvalid;
    assign o_axi_rid[c] = presentation.rid;
    assign o_axi_rdata[c] = presentation.rdata;
    assign o_axi_rresp[c] = presentation.rresp;
    assign o_axi_rlast[c] = presentation.rlast;
    assign o_tcm_data[c] = presentation.tcm_data;
    assign o_tcm_poison[c] = presentation.tcm_poison;
    assign o_irq_valid[c] = presentation.irq_valid;
    assign o_irq_id[c] = presentation.irq_id;
    assign o_cop_req_ready[c] = presentation.cop_req_ready;
    assign o_cop_rsp_valid[c] = presentation.cop_rsp_valid;
    assign o_cop_rsp_data[c] = presentation.cop_rsp_data;
  end

  // Only the newest entries reach back to a restore target, so synthesis
  // removes the oldest ones.
  logic unused_history;
  assign unused_history = ^history_r[HISTORY-1:WINDOW-1];

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_one_lead :
  assert property (@(posedge i_clk) disable iff (!checks_on) $onehot(lead_r))
  else $error("role register names no single lead");

  a_roles_held :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_rst_n && !i_fence_valid |=> $stable(
      roles_r
  ))
  else $error("roles changed outside reset without a fence");

  a_fence_held :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_rst_n |=> (fence_r & $past(
      fence_r
  )) == $past(
      fence_r
  ))
  else $error("fence lifted outside reset");

  a_fence_in_voting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_fence_valid |-> voting_r && i_rollback_valid && i_fence_channel != CHAN_NONE)
  else $error("fence outside a broadcast of voting mode");

  a_roles_match_codes :
  assert property (@(posedge i_clk) disable iff (!checks_on) roles_r.lead == code_of(
      lead_r
  ) && roles_r.mid == code_of(
      mid_r
  ) && roles_r.check == code_of(
      check_r
  ) && roles_r.fenced == CHANNELS_MAX'(fence_r) && voting_r == (mid_r != '0))
  else $error("role codes disagree with the role flops");

  for (genvar c = 0; c < CHANNELS; c++) begin : g_check_role
    a_one_role :
    assert property (@(posedge i_clk) disable iff (!checks_on) $onehot(
        {lead_r[c], mid_r[c], check_r[c], fence_r[c]}
    ))
    else $error("channel %0d holds no single role", c);

    a_skew_of_role :
    assert property (@(posedge i_clk) disable iff (!checks_on)
        skew_r[c] == (lead_r[c] ? SKEW_LEAD : mid_r[c] ? SKEW_MID
        : check_r[c] ? SKEW_CHECK : SKEW_FENCED))
    else $error("channel %0d skew disagrees with its role", c);

    a_distance_by_skew :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        o_rollback_valid[c] |-> i_rollback_valid
        && o_rollback_distance[c] <= i_rollback_distance
        && i_rollback_distance - o_rollback_distance[c] <= DIST_W'(SKEW_CHECK))
    else
      $error(
          "channel %0d distance %0d does not follow C %0d",
          c,
          o_rollback_distance[c],
          i_rollback_distance
      );
  end
`endif

endmodule
