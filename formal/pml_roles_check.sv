// Channel role and fence properties

module pml_roles_check
  import pml_pkg::*;
#(
    parameter int REQUEST_W = 8,
    parameter int REPORT_W  = 8,
    parameter int PRESENT_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_split,
    input logic i_split_lead,

    input logic [REQUEST_W-1:0] i_pri_request,
    input logic [REQUEST_W-1:0] i_chk_request,
    input logic [ REPORT_W-1:0] i_pri_report,
    input logic [ REPORT_W-1:0] i_chk_report,
    input logic                 i_lead_rollback_valid,
    input logic [   DIST_W-1:0] i_lead_rollback_distance,
    input logic                 i_lead_stall,
    input logic                 i_check_rollback_valid,
    input logic [   DIST_W-1:0] i_check_rollback_distance,
    input logic                 i_check_stall,
    input logic                 i_pri_restore_valid,
    input logic                 i_chk_restore_valid,
    input logic [PRESENT_W-1:0] i_lead_present,
    input logic [PRESENT_W-1:0] i_check_present,

    input mode_e                 o_mode,
    input logic                  o_split,
    input logic                  o_pri_fence,
    input logic                  o_chk_fence,
    input logic  [REQUEST_W-1:0] o_lead_request,
    input logic  [ REPORT_W-1:0] o_lead_report,
    input logic  [ REPORT_W-1:0] o_check_report,
    input logic  [ REPORT_W-1:0] o_pri_report,
    input logic  [ REPORT_W-1:0] o_chk_report,
    input logic                  o_pri_rollback_valid,
    input logic  [   DIST_W-1:0] o_pri_rollback_distance,
    input logic                  o_pri_stall,
    input logic                  o_chk_rollback_valid,
    input logic  [   DIST_W-1:0] o_chk_rollback_distance,
    input logic                  o_chk_stall,
    input logic                  o_pri_restore_valid,
    input logic                  o_chk_restore_valid,
    input logic  [PRESENT_W-1:0] o_pri_present,
    input logic  [PRESENT_W-1:0] o_chk_present
);

  logic  first_r = 1'b1;
  logic  reset_r = 1'b0;
  logic  held_r = 1'b0;
  mode_e mode_r = MODE_LOCKSTEP;
  mode_e pins_r = MODE_LOCKSTEP;
  mode_e pins;
  logic  lockstep;
  logic  pri_leads;
  logic  chk_leads;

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

  assign lockstep  = o_mode == MODE_LOCKSTEP;
  assign pri_leads = o_mode == MODE_SPLIT_PRI;
  assign chk_leads = o_mode == MODE_SPLIT_CHK;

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
      && o_pri_fence == chk_leads && o_chk_fence == pri_leads));
  a_lockstep_roles :
  assert property (@(posedge i_clk) first_r || !lockstep || (o_lead_request == i_pri_request
      && o_lead_report == i_pri_report && o_check_report == i_chk_report
      && o_pri_report == i_pri_report && o_chk_report == i_chk_report));
  a_lockstep_channels :
  assert property (@(posedge i_clk) first_r || !lockstep || (o_pri_present == i_lead_present
      && o_chk_present == i_check_present && o_pri_stall == i_lead_stall
      && o_chk_stall == i_check_stall && o_pri_rollback_valid == i_lead_rollback_valid
      && o_pri_rollback_distance == i_lead_rollback_distance
      && o_chk_rollback_valid == i_check_rollback_valid
      && o_chk_rollback_distance == i_check_rollback_distance
      && o_pri_restore_valid == i_pri_restore_valid && o_chk_restore_valid == i_chk_restore_valid));
  a_chk_fenced_isolated :
  assert property (@(posedge i_clk) first_r || !pri_leads || (o_lead_request == i_pri_request
      && o_lead_report == i_pri_report && o_check_report == '0 && o_pri_report == i_pri_report
      && o_chk_report == '0));
  a_pri_fenced_isolated :
  assert property (@(posedge i_clk) first_r || !chk_leads || (o_lead_request == i_chk_request
      && o_lead_report == i_chk_report && o_check_report == '0 && o_pri_report == '0
      && o_chk_report == i_chk_report));
  a_chk_fenced_quiet :
  assert property (@(posedge i_clk) first_r || !pri_leads || (o_chk_stall && o_chk_present == '0
      && !o_chk_rollback_valid && o_chk_rollback_distance == '0 && !o_chk_restore_valid));
  a_pri_fenced_quiet :
  assert property (@(posedge i_clk) first_r || !chk_leads || (o_pri_stall && o_pri_present == '0
      && !o_pri_rollback_valid && o_pri_rollback_distance == '0 && !o_pri_restore_valid));
  a_pri_leads :
  assert property (@(posedge i_clk) first_r || !pri_leads || (o_pri_present == i_lead_present
      && o_pri_stall == i_lead_stall && o_pri_rollback_valid == i_lead_rollback_valid
      && o_pri_rollback_distance == i_lead_rollback_distance
      && o_pri_restore_valid == i_pri_restore_valid));
  a_chk_leads :
  assert property (@(posedge i_clk) first_r || !chk_leads || (o_chk_present == i_lead_present
      && o_chk_stall == i_lead_stall && o_chk_rollback_valid == i_lead_rollback_valid
      && o_chk_rollback_distance == i_lead_rollback_distance
      && o_chk_restore_valid == i_chk_restore_valid));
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
      o_mode != 2'd3 && o_split == !lockstep && o_pri_fence == chk_leads && o_chk_fence == pri_leads)
  else $error("mode flags disagree with mode %0d", o_mode);

  a_lockstep_roles :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      lockstep |-> o_lead_request == i_pri_request && o_lead_report == i_pri_report
      && o_check_report == i_chk_report && o_pri_report == i_pri_report
      && o_chk_report == i_chk_report)
  else $error("lockstep requests or reports not those of primary and checker");

  a_lockstep_channels :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      lockstep |-> o_pri_present == i_lead_present && o_chk_present == i_check_present
      && o_pri_stall == i_lead_stall && o_chk_stall == i_check_stall
      && o_pri_rollback_valid == i_lead_rollback_valid
      && o_pri_rollback_distance == i_lead_rollback_distance
      && o_chk_rollback_valid == i_check_rollback_valid
      && o_chk_rollback_distance == i_check_rollback_distance
      && o_pri_restore_valid == i_pri_restore_valid && o_chk_restore_valid == i_chk_restore_valid)
  else $error("lockstep channel signals changed by the role selects");

  a_chk_fenced_isolated :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      pri_leads |-> o_lead_request == i_pri_request && o_lead_report == i_pri_report
      && o_check_report == '0 && o_pri_report == i_pri_report && o_chk_report == '0)
  else $error("fenced checker reaches the boundary");

  a_pri_fenced_isolated :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      chk_leads |-> o_lead_request == i_chk_request && o_lead_report == i_chk_report
      && o_check_report == '0 && o_pri_report == '0 && o_chk_report == i_chk_report)
  else $error("fenced primary reaches the boundary");

  a_chk_fenced_quiet :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      pri_leads |-> o_chk_stall && o_chk_present == '0 && !o_chk_rollback_valid
      && o_chk_rollback_distance == '0 && !o_chk_restore_valid)
  else $error("fenced checker not stalled and quiet");

  a_pri_fenced_quiet :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      chk_leads |-> o_pri_stall && o_pri_present == '0 && !o_pri_rollback_valid
      && o_pri_rollback_distance == '0 && !o_pri_restore_valid)
  else $error("fenced primary not stalled and quiet");

  a_pri_leads :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      pri_leads |-> o_pri_present == i_lead_present && o_pri_stall == i_lead_stall
      && o_pri_rollback_valid == i_lead_rollback_valid
      && o_pri_rollback_distance == i_lead_rollback_distance
      && o_pri_restore_valid == i_pri_restore_valid)
  else $error("leading primary does not get the lead's signals");

  a_chk_leads :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      chk_leads |-> o_chk_present == i_lead_present && o_chk_stall == i_lead_stall
      && o_chk_rollback_valid == i_lead_rollback_valid
      && o_chk_rollback_distance == i_lead_rollback_distance
      && o_chk_restore_valid == i_chk_restore_valid)
  else $error("leading checker does not get the lead's signals");
`endif

endmodule

bind pml_roles pml_roles_check #(
    .REQUEST_W(REQUEST_W),
    .REPORT_W (REPORT_W),
    .PRESENT_W(PRESENT_W)
) u_check (
    .i_clk                    (i_clk),
    .i_rst_n                  (i_rst_n),
    .i_split                  (i_split),
    .i_split_lead             (i_split_lead),
    .i_pri_request            (i_pri_request),
    .i_chk_request            (i_chk_request),
    .i_pri_report             (i_pri_report),
    .i_chk_report             (i_chk_report),
    .i_lead_rollback_valid    (i_lead_rollback_valid),
    .i_lead_rollback_distance (i_lead_rollback_distance),
    .i_lead_stall             (i_lead_stall),
    .i_check_rollback_valid   (i_check_rollback_valid),
    .i_check_rollback_distance(i_check_rollback_distance),
    .i_check_stall            (i_check_stall),
    .i_pri_restore_valid      (i_pri_restore_valid),
    .i_chk_restore_valid      (i_chk_restore_valid),
    .i_lead_present           (i_lead_present),
    .i_check_present          (i_check_present),
    .o_mode                   (o_mode),
    .o_split                  (o_split),
    .o_pri_fence              (o_pri_fence),
    .o_chk_fence              (o_chk_fence),
    .o_lead_request           (o_lead_request),
    .o_lead_report            (o_lead_report),
    .o_check_report           (o_check_report),
    .o_pri_report             (o_pri_report),
    .o_chk_report             (o_chk_report),
    .o_pri_rollback_valid     (o_pri_rollback_valid),
    .o_pri_rollback_distance  (o_pri_rollback_distance),
    .o_pri_stall              (o_pri_stall),
    .o_chk_rollback_valid     (o_chk_rollback_valid),
    .o_chk_rollback_distance  (o_chk_rollback_distance),
    .o_chk_stall              (o_chk_stall),
    .o_pri_restore_valid      (o_pri_restore_valid),
    .o_chk_restore_valid      (o_chk_restore_valid),
    .o_pri_present            (o_pri_present),
    .o_chk_present            (o_chk_present)
);
