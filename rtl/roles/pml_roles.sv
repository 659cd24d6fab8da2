// Channel roles and fence

module pml_roles
  import pml_pkg::*;
#(
    parameter int REQUEST_W = 8,
    parameter int REPORT_W  = 8,
    parameter int PRESENT_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Mode pins and register
    input  logic  i_split,
    input  logic  i_split_lead,
    output mode_e o_mode,
    output logic  o_split,
    output logic  o_pri_fence,
    output logic  o_chk_fence,

    // Requests of each channel to the boundary units
    input  logic [REQUEST_W-1:0] i_pri_request,
    input  logic [REQUEST_W-1:0] i_chk_request,
    output logic [REQUEST_W-1:0] o_lead_request,

    // Covered-state reports of each channel
    input  logic [REPORT_W-1:0] i_pri_report,
    input  logic [REPORT_W-1:0] i_chk_report,
    output logic [REPORT_W-1:0] o_lead_report,
    output logic [REPORT_W-1:0] o_check_report,
    output logic [REPORT_W-1:0] o_pri_report,
    output logic [REPORT_W-1:0] o_chk_report,

    // Coordinator commands and stalls by role
    input  logic              i_lead_rollback_valid,
    input  logic [DIST_W-1:0] i_lead_rollback_distance,
    input  logic              i_lead_stall,
    input  logic              i_check_rollback_valid,
    input  logic [DIST_W-1:0] i_check_rollback_distance,
    input  logic              i_check_stall,
    output logic              o_pri_rollback_valid,
    output logic [DIST_W-1:0] o_pri_rollback_distance,
    output logic              o_pri_stall,
    output logic              o_chk_rollback_valid,
    output logic [DIST_W-1:0] o_chk_rollback_distance,
    output logic              o_chk_stall,

    // Restore strobes of each channel
    input  logic i_pri_restore_valid,
    input  logic i_chk_restore_valid,
    output logic o_pri_restore_valid,
    output logic o_chk_restore_valid,

    // Presentations by role
    input  logic [PRESENT_W-1:0] i_lead_present,
    input  logic [PRESENT_W-1:0] i_check_present,
    output logic [PRESENT_W-1:0] o_pri_present,
    output logic [PRESENT_W-1:0] o_chk_present
);

  mode_e mode_nxt;
  logic  lockstep_r;
  logic  pri_fence_r;
  logic  chk_fence_r;

  // Sample the mode pins in every reset cycle
  // Each role gets its own flop, so that every select below is driven
  // straight from a register and costs one gate.
  always_comb begin
    mode_nxt = MODE_LOCKSTEP;
    if (i_split) mode_nxt = i_split_lead ? MODE_SPLIT_CHK : MODE_SPLIT_PRI;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lockstep_r  <= mode_nxt == MODE_LOCKSTEP;
      pri_fence_r <= mode_nxt == MODE_SPLIT_CHK;
      chk_fence_r <= mode_nxt == MODE_SPLIT_PRI;
    end
  end

  assign o_mode = pri_fence_r ? MODE_SPLIT_CHK : (chk_fence_r ? MODE_SPLIT_PRI : MODE_LOCKSTEP);
  assign o_split = ~lockstep_r;
  assign o_pri_fence = pri_fence_r;
  assign o_chk_fence = chk_fence_r;

  // Select the lead's requests and reports
  assign o_lead_request = pri_fence_r ? i_chk_request : i_pri_request;
  assign o_lead_report = pri_fence_r ? i_chk_report : i_pri_report;

  // Pass the checker's reports in lockstep only
  assign o_check_report = i_chk_report & {REPORT_W{lockstep_r}};

  // Drop the reports of a fenced channel
  assign o_pri_report = i_pri_report & {REPORT_W{~pri_fence_r}};
  assign o_chk_report = i_chk_report & {REPORT_W{~chk_fence_r}};

  // Route the commands and stalls
  // The checker's select is an AND-OR of two registered enables, one of
  // which is high in each mode, and a fenced checker sees neither.
  assign o_pri_rollback_valid = i_lead_rollback_valid & ~pri_fence_r;
  assign o_pri_rollback_distance = i_lead_rollback_distance & {DIST_W{~pri_fence_r}};
  assign o_pri_stall = i_lead_stall | pri_fence_r;

  assign o_chk_rollback_valid = (i_lead_rollback_valid & pri_fence_r)
      | (i_check_rollback_valid & lockstep_r);
  assign o_chk_rollback_distance = (i_lead_rollback_distance & {DIST_W{pri_fence_r}})
      | (i_check_rollback_distance & {DIST_W{lockstep_r}});
  assign o_chk_stall = (i_lead_stall & pri_fence_r) | (i_check_stall & lockstep_r) | chk_fence_r;

  // Give no restore to a fenced channel
  assign o_pri_restore_valid = i_pri_restore_valid & ~pri_fence_r;
  assign o_chk_restore_valid = i_chk_restore_valid & ~chk_fence_r;

  // Route the presentations
  assign o_pri_present = i_lead_present & {PRESENT_W{~pri_fence_r}};
  assign o_chk_present = (i_lead_present & {PRESENT_W{pri_fence_r}})
      | (i_check_present & {PRESENT_W{lockstep_r}});

`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_one_mode :
  assert property (@(posedge i_clk) disable iff (!checks_on) $onehot(
      {lockstep_r, pri_fence_r, chk_fence_r}
  ))
  else $error("mode register holds no single mode");
`endif

endmodule
