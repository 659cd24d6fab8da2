// Channel roles and presentations

module pml_roles
  import pml_pkg::*;
#(
    parameter int CHANNELS = 2,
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

    // Mode pins and register
    input  logic                 i_split,
    input  logic                 i_split_lead,
    output mode_e                o_mode,
    output logic                 o_split,
    output logic  [CHANNELS-1:0] o_fence,

    // Requests of each channel to the boundary units
    input  logic [ CHANNELS-1:0][REQUEST_W-1:0] i_request,
    output logic [REQUEST_W-1:0]                o_lead_request,

    // Covered-state reports of each channel
    input  logic [CHANNELS-1:0][REPORT_W-1:0] i_report,
    output logic [REPORT_W-1:0]               o_lead_report,
    output logic [REPORT_W-1:0]               o_check_report,
    output logic [CHANNELS-1:0][REPORT_W-1:0] o_report,

    // Coordinator commands and stalls by role
    input  logic              i_lead_rollback_valid,
    input  logic [DIST_W-1:0] i_lead_rollback_distance,
    input  logic              i_lead_stall,
    input  logic              i_check_rollback_valid,
    input  logic [DIST_W-1:0] i_check_rollback_distance,
    input  logic              i_check_stall,
    output logic              o_lead_stall,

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

    // Skew line
    output logic [SKEW_W-1:0] o_skew_inputs,
    input  logic [SKEW_W-1:0] i_skew_inputs,

    // Codewords at the end of the skew line, and the checker's decoded copies
    output logic [    R_WORD_W-1:0]                     o_check_r_word,
    output logic [    B_WORD_W-1:0]                     o_check_b_word,
    output logic [  IRQ_WORD_W-1:0]                     o_check_irq_word,
    output logic [   COP_PORTS-1:0][COP_RSP_CODE_W-1:0] o_check_cop_rsp_word,
    output logic [  TCM_CODE_W-1:0]                     o_check_tcm_code,
    output logic                                        o_check_tcm_held,
    output logic [TCM_POISON_W-1:0]                     o_check_tcm_poison_copies,
    input  logic [    AXI_ID_W-1:0]                     i_check_axi_rid,
    input  logic [  AXI_DATA_W-1:0]                     i_check_axi_rdata,
    input  logic [  AXI_RESP_W-1:0]                     i_check_axi_rresp,
    input  logic                                        i_check_axi_rlast,
    input  logic [    AXI_ID_W-1:0]                     i_check_axi_bid,
    input  logic [  AXI_RESP_W-1:0]                     i_check_axi_bresp,
    input  logic [    IRQ_ID_W-1:0]                     i_check_irq_id,
    input  logic [  TCM_DATA_W-1:0]                     i_check_tcm_data,
    input  logic                                        i_check_tcm_poison,
    input  logic [   COP_PORTS-1:0][     COP_RSP_W-1:0] i_check_cop_rsp_data,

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

  localparam int PRIMARY = 0;
  localparam int CHECKER = 1;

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

  localparam int PRESENT_W = $bits(present_t);

  mode_e                    mode_nxt;
  logic     [ CHANNELS-1:0] lead_nxt;
  logic     [ CHANNELS-1:0] check_nxt;
  logic     [ CHANNELS-1:0] fence_nxt;
  logic     [ CHANNELS-1:0] lead_r;
  logic     [ CHANNELS-1:0] check_r;
  logic     [ CHANNELS-1:0] fence_r;
  logic                     lead_stall;
  logic                     lead_present;
  logic     [REQUEST_W-1:0] lead_request;
  logic                     lead_csr_wr_ready;
  present_t                 lead_presentation;
  present_t                 check_presentation;
  present_t [ CHANNELS-1:0] presentation;

  // Sample the mode pins in every reset cycle
  always_comb begin
    mode_nxt = MODE_LOCKSTEP;
    if (i_split) mode_nxt = i_split_lead ? MODE_SPLIT_CHK : MODE_SPLIT_PRI;
  end

  // Give every channel one role
  // The channels that do not lead check in lockstep and are fenced in split
  // mode. Each role of each channel has its own flop, so that every select
  // below takes its enables straight from a register and costs one gate.
  assign lead_nxt  = mode_nxt == MODE_SPLIT_CHK ? CHANNELS'(1 << CHECKER) : CHANNELS'(1 << PRIMARY);
  assign check_nxt = mode_nxt == MODE_LOCKSTEP ? ~lead_nxt : '0;
  assign fence_nxt = mode_nxt == MODE_LOCKSTEP ? '0 : ~lead_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lead_r  <= lead_nxt;
      check_r <= check_nxt;
      fence_r <= fence_nxt;
    end
  end

  assign o_mode = fence_r[PRIMARY] ? MODE_SPLIT_CHK
      : (fence_r[CHECKER] ? MODE_SPLIT_PRI : MODE_LOCKSTEP);
  assign o_split = ~|check_r;
  assign o_fence = fence_r;

  // Stall the lead from the first edge of reset
  assign lead_stall = i_lead_stall | ~i_late_rst_n;
  assign o_lead_stall = lead_stall;

  // Present to the lead in neither reset nor the safe state
  assign lead_present = ~lead_stall;

  // Select the lead's requests
  // The primary leads unless another channel's lead flop is set. This select
  // lies on the path from the checker's request ports into the boundary units,
  // and an AND-OR over every channel's lead flop came out slower there in
  // synthesis.
  always_comb begin
    lead_request = i_request[PRIMARY];
    for (int channel = PRIMARY + 1; channel < CHANNELS; channel++) begin
      if (lead_r[channel]) lead_request = i_request[channel];
    end
  end

  // Select the lead's reports and control-write ready
  always_comb begin
    o_lead_report = '0;
    lead_csr_wr_ready = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      o_lead_report |= i_report[channel] & {REPORT_W{lead_r[channel]}};
      lead_csr_wr_ready |= i_csr_wr_ready[channel] & lead_r[channel];
    end
  end

  // Select the reports of the check role
  always_comb begin
    o_check_report = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      o_check_report |= i_report[channel] & {REPORT_W{check_r[channel]}};
    end
  end

  // Hold the lead's request valids low while it is stalled
  assign o_lead_request = lead_request & (~REQUEST_VALIDS | {REQUEST_W{lead_present}});

  // Route the commands, stalls and restores of each channel
  // A fenced channel gets no command, no restore and zero restore data, and
  // its reports are dropped. Its read data needs no gate: its files take no
  // write while it is stalled, so every read returns zero. Every channel is
  // stalled from the first edge of reset, before the role flops load at the
  // next edge. A decision registered in the cycle before reset still reaches
  // the command register, so the core's strobes are gated like every other
  // valid.
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    assign o_report[channel] = i_report[channel] & {REPORT_W{~fence_r[channel]}};

    assign o_rollback_valid[channel] = (i_lead_rollback_valid & lead_r[channel])
        | (i_check_rollback_valid & check_r[channel]);
    assign o_rollback_distance[channel] = (i_lead_rollback_distance & {DIST_W{lead_r[channel]}})
        | (i_check_rollback_distance & {DIST_W{check_r[channel]}});
    assign o_stall[channel] = (i_lead_stall & lead_r[channel]) | (i_check_stall & check_r[channel])
        | fence_r[channel] | ~i_late_rst_n;
    assign o_core_rollback_valid[channel] = o_rollback_valid[channel] & i_late_rst_n;

    assign o_restore_valid[channel] = i_restore_valid[channel] & ~fence_r[channel] & i_late_rst_n;
    assign o_restore_state[channel] = i_restore_state[channel] & {STATE_W{~fence_r[channel]}};
  end

  // Zero each response and its codeword while none is offered
  logic [COP_PORTS-1:0][     COP_RSP_W-1:0] cop_rsp_data;
  logic [COP_PORTS-1:0][COP_RSP_CODE_W-1:0] cop_rsp_word;

  for (genvar port = 0; port < COP_PORTS; port++) begin : g_rsp
    assign cop_rsp_data[port] = i_cop_rsp_valid[port] ? i_cop_rsp_data[port] : '0;
    assign cop_rsp_word[port] = i_cop_rsp_valid[port] ? i_cop_rsp_word[port] : '0;
  end

  // Gather the lead's presentations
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
  // the lead's decoder reaches one channel only. The top marks the codeword
  // fields in this order for the skew line.
  assign o_skew_inputs = {
    lead_presentation.csr_wr_ready,
    lead_presentation.awready,
    lead_presentation.wready,
    lead_presentation.arready,
    lead_presentation.bvalid,
    i_axi_b_word,
    lead_presentation.rvalid,
    i_axi_r_word,
    i_tcm_code,
    i_tcm_held,
    i_tcm_poison_copies,
    lead_presentation.irq_valid,
    i_irq_word,
    lead_presentation.cop_req_ready,
    lead_presentation.cop_rsp_valid,
    cop_rsp_word
  };

  // Unpack the end of the skew line, clear in reset
  logic [   SKEW_W-1:0] skew_live;
  logic                 skew_csr_wr_ready;
  logic                 skew_awready;
  logic                 skew_wready;
  logic                 skew_arready;
  logic                 skew_bvalid;
  logic                 skew_rvalid;
  logic                 skew_irq_valid;
  logic [COP_PORTS-1:0] skew_cop_req_ready;
  logic [COP_PORTS-1:0] skew_cop_rsp_valid;

  assign skew_live = i_skew_inputs & {SKEW_W{i_late_rst_n}};

  assign {
    skew_csr_wr_ready,
    skew_awready,
    skew_wready,
    skew_arready,
    skew_bvalid,
    o_check_b_word,
    skew_rvalid,
    o_check_r_word,
    o_check_tcm_code,
    o_check_tcm_held,
    o_check_tcm_poison_copies,
    skew_irq_valid,
    o_check_irq_word,
    skew_cop_req_ready,
    skew_cop_rsp_valid,
    o_check_cop_rsp_word
  } = skew_live;

  // Gather the checker's presentations
  assign check_presentation = '{
          csr_wr_ready: skew_csr_wr_ready,
          awready: skew_awready,
          wready: skew_wready,
          arready: skew_arready,
          bvalid: skew_bvalid,
          bid: i_check_axi_bid,
          bresp: i_check_axi_bresp,
          rvalid: skew_rvalid,
          rid: i_check_axi_rid,
          rdata: i_check_axi_rdata,
          rresp: i_check_axi_rresp,
          rlast: i_check_axi_rlast,
          tcm_data: i_check_tcm_data,
          tcm_poison: i_check_tcm_poison,
          irq_valid: skew_irq_valid,
          irq_id: i_check_irq_id,
          cop_req_ready: skew_cop_req_ready,
          cop_rsp_valid: skew_cop_rsp_valid,
          cop_rsp_data: i_check_cop_rsp_data
      };

  // Route the presentations by role
  // A fenced channel sees every valid low and every data field zero.
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_present
    assign presentation[channel] = (lead_presentation & {PRESENT_W{lead_r[channel]}})
        | (check_presentation & {PRESENT_W{check_r[channel]}});

    assign o_csr_wr_ready[channel] = presentation[channel].csr_wr_ready;
    assign o_axi_awready[channel] = presentation[channel].awready;
    assign o_axi_wready[channel] = presentation[channel].wready;
    assign o_axi_arready[channel] = presentation[channel].arready;
    assign o_axi_bvalid[channel] = presentation[channel].bvalid;
    assign o_axi_bid[channel] = presentation[channel].bid;
    assign o_axi_bresp[channel] = presentation[channel].bresp;
    assign o_axi_rvalid[channel] = presentation[channel].rvalid;
    assign o_axi_rid[channel] = presentation[channel].rid;
    assign o_axi_rdata[channel] = presentation[channel].rdata;
    assign o_axi_rresp[channel] = presentation[channel].rresp;
    assign o_axi_rlast[channel] = presentation[channel].rlast;
    assign o_tcm_data[channel] = presentation[channel].tcm_data;
    assign o_tcm_poison[channel] = presentation[channel].tcm_poison;
    assign o_irq_valid[channel] = presentation[channel].irq_valid;
    assign o_irq_id[channel] = presentation[channel].irq_id;
    assign o_cop_req_ready[channel] = presentation[channel].cop_req_ready;
    assign o_cop_rsp_valid[channel] = presentation[channel].cop_rsp_valid;
    assign o_cop_rsp_data[channel] = presentation[channel].cop_rsp_data;
  end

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

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_check_role
    a_one_role :
    assert property (@(posedge i_clk) disable iff (!checks_on) $onehot(
        {lead_r[channel], check_r[channel], fence_r[channel]}
    ))
    else $error("channel %0d holds no single role", channel);
  end
`endif

endmodule
