// Channel role, fence and presentation properties

module pml_roles_check
  import pml_pkg::*;
#(
    parameter int CHANNELS = 2,
    parameter int REQUEST_W = 8,
    parameter int REPORT_W = 8,
    parameter int STATE_W = 8,
    parameter int PRESENT_W = 8,
    parameter int COP_PORTS = 1,
    parameter logic [REQUEST_W-1:0] REQUEST_VALIDS = '0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_late_rst_n,

    input logic i_split,
    input logic i_split_lead,

    input logic [ CHANNELS-1:0][REQUEST_W-1:0] i_request,
    input logic [ CHANNELS-1:0][ REPORT_W-1:0] i_report,
    input logic                                i_lead_rollback_valid,
    input logic [   DIST_W-1:0]                i_lead_rollback_distance,
    input logic                                i_lead_stall,
    input logic                                i_check_rollback_valid,
    input logic [   DIST_W-1:0]                i_check_rollback_distance,
    input logic                                i_check_stall,
    input logic [ CHANNELS-1:0]                i_restore_valid,
    input logic [ CHANNELS-1:0][  STATE_W-1:0] i_restore_state,
    input logic [PRESENT_W-1:0]                lead_presentation,
    input logic [PRESENT_W-1:0]                check_presentation,

    input mode_e                                o_mode,
    input logic                                 o_split,
    input logic  [ CHANNELS-1:0]                o_fence,
    input logic  [REQUEST_W-1:0]                o_lead_request,
    input logic  [ REPORT_W-1:0]                o_lead_report,
    input logic  [ REPORT_W-1:0]                o_check_report,
    input logic  [ CHANNELS-1:0][ REPORT_W-1:0] o_report,
    input logic                                 o_lead_stall,
    input logic  [ CHANNELS-1:0]                o_rollback_valid,
    input logic  [ CHANNELS-1:0][   DIST_W-1:0] o_rollback_distance,
    input logic  [ CHANNELS-1:0]                o_stall,
    input logic  [ CHANNELS-1:0]                o_core_rollback_valid,
    input logic  [ CHANNELS-1:0]                o_restore_valid,
    input logic  [ CHANNELS-1:0][  STATE_W-1:0] o_restore_state,
    input logic  [ CHANNELS-1:0][PRESENT_W-1:0] presentation,
    input logic  [ CHANNELS-1:0]                o_csr_wr_ready,
    input logic  [ CHANNELS-1:0]                o_axi_awready,
    input logic  [ CHANNELS-1:0]                o_axi_wready,
    input logic  [ CHANNELS-1:0]                o_axi_arready,
    input logic  [ CHANNELS-1:0]                o_axi_bvalid,
    input logic  [ CHANNELS-1:0]                o_axi_rvalid,
    input logic  [ CHANNELS-1:0]                o_irq_valid,
    input logic  [ CHANNELS-1:0][COP_PORTS-1:0] o_cop_req_ready,
    input logic  [ CHANNELS-1:0][COP_PORTS-1:0] o_cop_rsp_valid
);

  localparam int PRIMARY = 0;
  localparam int CHECKER = 1;

  logic                  first_r = 1'b1;
  logic                  reset_r = 1'b0;
  logic                  held_r = 1'b0;
  mode_e                 mode_r = MODE_LOCKSTEP;
  mode_e                 pins_r = MODE_LOCKSTEP;
  mode_e                 pins;
  logic                  lockstep;
  logic                  pri_leads;
  logic                  chk_leads;
  logic                  lead_stall;
  logic                  check_stall;
  logic  [REQUEST_W-1:0] live_request;
  logic  [ CHANNELS-1:0] valid_out;

  // Decode the pins as the register should
  always_comb begin
    pins = MODE_LOCKSTEP;
    if (i_split) pins = i_split_lead ? MODE_SPLIT_CHK : MODE_SPLIT_PRI;
  end

  // Remember the last edge's reset, pins and mode
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    reset_r <= !i_rst_n;
    held_r  <= i_rst_n && !first_r;
    mode_r  <= o_mode;
    pins_r  <= pins;
  end

  assign lockstep = o_mode == MODE_LOCKSTEP;
  assign pri_leads = o_mode == MODE_SPLIT_PRI;
  assign chk_leads = o_mode == MODE_SPLIT_CHK;

  // Work out the stalls by role and the request valids that the lead may raise
  assign lead_stall = i_lead_stall || !i_late_rst_n;
  assign check_stall = i_check_stall || !i_late_rst_n;
  assign live_request = ~REQUEST_VALIDS | {REQUEST_W{!lead_stall}};

  // Gather every valid and ready presented to each channel
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_valid_out
    assign valid_out[channel] = o_csr_wr_ready[channel] || o_axi_awready[channel]
        || o_axi_wready[channel] || o_axi_arready[channel] || o_axi_bvalid[channel]
        || o_axi_rvalid[channel] || o_irq_valid[channel] || (|o_cop_req_ready[channel])
        || (|o_cop_rsp_valid[channel]);
  end

`ifdef FORMAL
  // Start in reset
  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  a_mode_held :
  assert property (@(posedge i_clk) !held_r || o_mode == mode_r);
  a_mode_sampled :
  assert property (@(posedge i_clk) !reset_r || o_mode == pins_r);
  a_mode_flags :
  assert property (@(posedge i_clk) first_r || (o_mode != 2'd3 && o_split == !lockstep
      && o_fence[PRIMARY] == chk_leads && o_fence[CHECKER] == pri_leads));
  a_reset_quiet :
  assert property (@(posedge i_clk) i_late_rst_n || (&o_stall && o_core_rollback_valid == '0
      && o_restore_valid == '0 && valid_out == '0 && (o_lead_request & REQUEST_VALIDS) == '0));
  a_lead_stall :
  assert property (@(posedge i_clk) o_lead_stall == lead_stall);
  a_stalled_lead_quiet :
  assert property (@(posedge i_clk) first_r || !lead_stall
      || !valid_out[chk_leads ? CHECKER : PRIMARY]);
  a_lockstep_roles :
  assert property (@(posedge i_clk) first_r || !lockstep || (o_lead_request
      == (i_request[PRIMARY] & live_request) && o_lead_report == i_report[PRIMARY]
      && o_check_report == i_report[CHECKER] && o_report == i_report));
  a_lockstep_channels :
  assert property (@(posedge i_clk) first_r || !lockstep || (
      presentation[PRIMARY] == lead_presentation && presentation[CHECKER] == check_presentation
      && o_stall[PRIMARY] == lead_stall && o_stall[CHECKER] == check_stall
      && o_rollback_valid[PRIMARY] == i_lead_rollback_valid
      && o_rollback_distance[PRIMARY] == i_lead_rollback_distance
      && o_rollback_valid[CHECKER] == i_check_rollback_valid
      && o_rollback_distance[CHECKER] == i_check_rollback_distance
      && o_core_rollback_valid == (o_rollback_valid & {CHANNELS{i_late_rst_n}})
      && o_restore_valid == (i_restore_valid & {CHANNELS{i_late_rst_n}})
      && o_restore_state == i_restore_state));
  a_chk_fenced_isolated :
  assert property (@(posedge i_clk) first_r || !pri_leads || (o_lead_request
      == (i_request[PRIMARY] & live_request) && o_lead_report == i_report[PRIMARY]
      && o_check_report == '0 && o_report[PRIMARY] == i_report[PRIMARY]
      && o_report[CHECKER] == '0));
  a_pri_fenced_isolated :
  assert property (@(posedge i_clk) first_r || !chk_leads || (o_lead_request
      == (i_request[CHECKER] & live_request) && o_lead_report == i_report[CHECKER]
      && o_check_report == '0 && o_report[PRIMARY] == '0
      && o_report[CHECKER] == i_report[CHECKER]));
  a_chk_fenced_quiet :
  assert property (@(posedge i_clk) first_r || !pri_leads || (o_stall[CHECKER]
      && presentation[CHECKER] == '0 && !o_rollback_valid[CHECKER]
      && o_rollback_distance[CHECKER] == '0 && !o_core_rollback_valid[CHECKER]
      && !o_restore_valid[CHECKER] && o_restore_state[CHECKER] == '0));
  a_pri_fenced_quiet :
  assert property (@(posedge i_clk) first_r || !chk_leads || (o_stall[PRIMARY]
      && presentation[PRIMARY] == '0 && !o_rollback_valid[PRIMARY]
      && o_rollback_distance[PRIMARY] == '0 && !o_core_rollback_valid[PRIMARY]
      && !o_restore_valid[PRIMARY] && o_restore_state[PRIMARY] == '0));
  a_pri_leads :
  assert property (@(posedge i_clk) first_r || !pri_leads || (
      presentation[PRIMARY] == lead_presentation && o_stall[PRIMARY] == lead_stall
      && o_rollback_valid[PRIMARY] == i_lead_rollback_valid
      && o_rollback_distance[PRIMARY] == i_lead_rollback_distance
      && o_core_rollback_valid[PRIMARY] == (i_lead_rollback_valid && i_late_rst_n)
      && o_restore_valid[PRIMARY] == (i_restore_valid[PRIMARY] && i_late_rst_n)
      && o_restore_state[PRIMARY] == i_restore_state[PRIMARY]));
  a_chk_leads :
  assert property (@(posedge i_clk) first_r || !chk_leads || (
      presentation[CHECKER] == lead_presentation && o_stall[CHECKER] == lead_stall
      && o_rollback_valid[CHECKER] == i_lead_rollback_valid
      && o_rollback_distance[CHECKER] == i_lead_rollback_distance
      && o_core_rollback_valid[CHECKER] == (i_lead_rollback_valid && i_late_rst_n)
      && o_restore_valid[CHECKER] == (i_restore_valid[CHECKER] && i_late_rst_n)
      && o_restore_state[CHECKER] == i_restore_state[CHECKER]));
`else
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_mode_held :
  assert property (@(posedge i_clk) disable iff (!checks_on) i_rst_n |=> $stable(o_mode))
  else $error("mode changed outside reset");

  a_mode_sampled :
  assert property (@(posedge i_clk) disable iff (!checks_on) !i_rst_n |=> o_mode == $past(pins))
  else $error("mode %0d does not follow the pins of the last reset cycle", o_mode);

  a_mode_flags :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      o_mode != 2'd3 && o_split == !lockstep && o_fence[PRIMARY] == chk_leads
      && o_fence[CHECKER] == pri_leads)
  else $error("mode flags disagree with mode %0d", o_mode);

  a_reset_quiet :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      !i_late_rst_n |-> &o_stall && o_core_rollback_valid == '0 && o_restore_valid == '0
      && valid_out == '0 && (o_lead_request & REQUEST_VALIDS) == '0)
  else $error("a channel is not stalled and quiet in reset");

  a_lead_stall :
  assert property (@(posedge i_clk) disable iff (!checks_on) o_lead_stall == lead_stall)
  else $error("lead stall not the coordinator's stall or the reset");

  a_stalled_lead_quiet :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      lead_stall |-> !valid_out[chk_leads ? CHECKER : PRIMARY])
  else $error("stalled lead sees a valid or a ready");

  a_lockstep_roles :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      lockstep |-> o_lead_request == (i_request[PRIMARY] & live_request)
      && o_lead_report == i_report[PRIMARY] && o_check_report == i_report[CHECKER]
      && o_report == i_report)
  else $error("lockstep requests or reports not those of primary and checker");

  a_lockstep_channels :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      lockstep |-> presentation[PRIMARY] == lead_presentation
      && presentation[CHECKER] == check_presentation && o_stall[PRIMARY] == lead_stall
      && o_stall[CHECKER] == check_stall && o_rollback_valid[PRIMARY] == i_lead_rollback_valid
      && o_rollback_distance[PRIMARY] == i_lead_rollback_distance
      && o_rollback_valid[CHECKER] == i_check_rollback_valid
      && o_rollback_distance[CHECKER] == i_check_rollback_distance
      && o_core_rollback_valid == (o_rollback_valid & {CHANNELS{i_late_rst_n}})
      && o_restore_valid == (i_restore_valid & {CHANNELS{i_late_rst_n}})
      && o_restore_state == i_restore_state)
  else $error("lockstep channel signals changed by the role selects");

  a_chk_fenced_isolated :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      pri_leads |-> o_lead_request == (i_request[PRIMARY] & live_request)
      && o_lead_report == i_report[PRIMARY] && o_check_report == '0
      && o_report[PRIMARY] == i_report[PRIMARY] && o_report[CHECKER] == '0)
  else $error("fenced checker reaches the boundary");

  a_pri_fenced_isolated :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      chk_leads |-> o_lead_request == (i_request[CHECKER] & live_request)
      && o_lead_report == i_report[CHECKER] && o_check_report == '0
      && o_report[PRIMARY] == '0 && o_report[CHECKER] == i_report[CHECKER])
  else $error("fenced primary reaches the boundary");

  a_chk_fenced_quiet :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      pri_leads |-> o_stall[CHECKER] && presentation[CHECKER] == '0
      && !o_rollback_valid[CHECKER] && o_rollback_distance[CHECKER] == '0
      && !o_core_rollback_valid[CHECKER] && !o_restore_valid[CHECKER]
      && o_restore_state[CHECKER] == '0)
  else $error("fenced checker not stalled and quiet");

  a_pri_fenced_quiet :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      chk_leads |-> o_stall[PRIMARY] && presentation[PRIMARY] == '0
      && !o_rollback_valid[PRIMARY] && o_rollback_distance[PRIMARY] == '0
      && !o_core_rollback_valid[PRIMARY] && !o_restore_valid[PRIMARY]
      && o_restore_state[PRIMARY] == '0)
  else $error("fenced primary not stalled and quiet");

  a_pri_leads :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      pri_leads |-> presentation[PRIMARY] == lead_presentation
      && o_stall[PRIMARY] == lead_stall && o_rollback_valid[PRIMARY] == i_lead_rollback_valid
      && o_rollback_distance[PRIMARY] == i_lead_rollback_distance
      && o_core_rollback_valid[PRIMARY] == (i_lead_rollback_valid && i_late_rst_n)
      && o_restore_valid[PRIMARY] == (i_restore_valid[PRIMARY] && i_late_rst_n)
      && o_restore_state[PRIMARY] == i_restore_state[PRIMARY])
  else $error("leading primary does not get the lead's signals");

  a_chk_leads :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      chk_leads |-> presentation[CHECKER] == lead_presentation
      && o_stall[CHECKER] == lead_stall && o_rollback_valid[CHECKER] == i_lead_rollback_valid
      && o_rollback_distance[CHECKER] == i_lead_rollback_distance
      && o_core_rollback_valid[CHECKER] == (i_lead_rollback_valid && i_late_rst_n)
      && o_restore_valid[CHECKER] == (i_restore_valid[CHECKER] && i_late_rst_n)
      && o_restore_state[CHECKER] == i_restore_state[CHECKER])
  else $error("leading checker does not get the lead's signals");
`endif

endmodule

bind pml_roles pml_roles_check #(
    .CHANNELS      (CHANNELS),
    .REQUEST_W     (REQUEST_W),
    .REPORT_W      (REPORT_W),
    .STATE_W       (STATE_W),
    .PRESENT_W     (PRESENT_W),
    .COP_PORTS     (COP_PORTS),
    .REQUEST_VALIDS(REQUEST_VALIDS)
) u_check (
    .i_clk                    (i_clk),
    .i_rst_n                  (i_rst_n),
    .i_late_rst_n             (i_late_rst_n),
    .i_split                  (i_split),
    .i_split_lead             (i_split_lead),
    .i_request                (i_request),
    .i_report                 (i_report),
    .i_lead_rollback_valid    (i_lead_rollback_valid),
    .i_lead_rollback_distance (i_lead_rollback_distance),
    .i_lead_stall             (i_lead_stall),
    .i_check_rollback_valid   (i_check_rollback_valid),
    .i_check_rollback_distance(i_check_rollback_distance),
    .i_check_stall            (i_check_stall),
    .i_restore_valid          (i_restore_valid),
    .i_restore_state          (i_restore_state),
    .lead_presentation        (lead_presentation),
    .check_presentation       (check_presentation),
    .o_mode                   (o_mode),
    .o_split                  (o_split),
    .o_fence                  (o_fence),
    .o_lead_request           (o_lead_request),
    .o_lead_report            (o_lead_report),
    .o_check_report           (o_check_report),
    .o_report                 (o_report),
    .o_lead_stall             (o_lead_stall),
    .o_rollback_valid         (o_rollback_valid),
    .o_rollback_distance      (o_rollback_distance),
    .o_stall                  (o_stall),
    .o_core_rollback_valid    (o_core_rollback_valid),
    .o_restore_valid          (o_restore_valid),
    .o_restore_state          (o_restore_state),
    .presentation             (presentation),
    .o_csr_wr_ready           (o_csr_wr_ready),
    .o_axi_awready            (o_axi_awready),
    .o_axi_wready             (o_axi_wready),
    .o_axi_arready            (o_axi_arready),
    .o_axi_bvalid             (o_axi_bvalid),
    .o_axi_rvalid             (o_axi_rvalid),
    .o_irq_valid              (o_irq_valid),
    .o_cop_req_ready          (o_cop_req_ready),
    .o_cop_rsp_valid          (o_cop_rsp_valid)
);
