// Coordinator beside a mutant of itself

module pml_coord_twin
  import pml_pkg::*;
#(
    parameter int WINDOW = 8,
    parameter int LINK_PORTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                              i_cmp_state_valid,
    input logic                              i_cmp_output_valid,
    input logic [GROUP_COUNT-1:0]            i_cmp_groups,
    input logic                              i_tcm_valid,
    input logic [      AGE_W-1:0]            i_tcm_age,
    input logic [ TCM_ADDR_W-1:0]            i_tcm_addr,
    input logic [ LINK_PORTS-1:0]            i_link_valid,
    input logic [ LINK_PORTS-1:0][AGE_W-1:0] i_link_age,
    input logic                              i_pri_store_valid,
    input logic                              i_pri_store_tag,
    input logic                              i_chk_store_valid,
    input logic                              i_chk_store_tag,
    input logic                              i_lead_restore_fail,
    input logic                              i_check_restore_fail,
    input logic                              i_overflow,
    input logic                              i_data_fault,
    input logic                              i_store_fault,

    input signature_t i_lead_store_signature,
    input signature_t i_check_store_signature,
    input logic       i_lead_store_double,
    input logic       i_check_store_double,
    input logic       i_lead_repair_written,
    input logic       i_check_repair_written,

    input logic i_restrobe,
    input logic i_check_restrobe,
    input logic i_link_wait,

    input logic [  RETRY_W-1:0] i_retry_limit,
    input logic [TIMEOUT_W-1:0] i_safe_timeout,
    input logic                 i_egress_idle
);

  typedef struct packed {
    logic              rollback_valid;
    logic [DIST_W-1:0] rollback_distance;
    logic              chk_rollback_valid;
    logic [DIST_W-1:0] chk_rollback_distance;
    logic              pri_stall;
    logic              chk_stall;
    logic              safe_state;
    logic              safe_request;
    logic              escalate_valid;
    escalate_e         escalate_cause;
    logic [RETRY_W-1:0] retry_count;
    escalate_e         record_cause;
    signature_t        escalate_signature;
    suspect_e          escalate_suspect;
    logic              escalate_permanent;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;
  logic     settled_r = 1'b0;

  // Drive both copies from the same inputs
  pml_coord #(
      .WINDOW    (WINDOW),
      .LINK_PORTS(LINK_PORTS)
  ) u_original (
      .*,
      .o_rollback_valid       (original.rollback_valid),
      .o_rollback_distance    (original.rollback_distance),
      .o_chk_rollback_valid   (original.chk_rollback_valid),
      .o_chk_rollback_distance(original.chk_rollback_distance),
      .o_pri_stall            (original.pri_stall),
      .o_chk_stall            (original.chk_stall),
      .o_safe_state           (original.safe_state),
      .o_safe_request         (original.safe_request),
      .o_escalate_valid       (original.escalate_valid),
      .o_escalate_cause       (original.escalate_cause),
      .o_retry_count          (original.retry_count),
      .o_record_cause         (original.record_cause),
      .o_escalate_signature   (original.escalate_signature),
      .o_escalate_suspect     (original.escalate_suspect),
      .o_escalate_permanent   (original.escalate_permanent)
  );

  pml_coord_mutant #(
      .WINDOW    (WINDOW),
      .LINK_PORTS(LINK_PORTS)
  ) u_mutant (
      .*,
      .o_rollback_valid       (mutant.rollback_valid),
      .o_rollback_distance    (mutant.rollback_distance),
      .o_chk_rollback_valid   (mutant.chk_rollback_valid),
      .o_chk_rollback_distance(mutant.chk_rollback_distance),
      .o_pri_stall            (mutant.pri_stall),
      .o_chk_stall            (mutant.chk_stall),
      .o_safe_state           (mutant.safe_state),
      .o_safe_request         (mutant.safe_request),
      .o_escalate_valid       (mutant.escalate_valid),
      .o_escalate_cause       (mutant.escalate_cause),
      .o_retry_count          (mutant.retry_count),
      .o_record_cause         (mutant.record_cause),
      .o_escalate_signature   (mutant.escalate_signature),
      .o_escalate_suspect     (mutant.escalate_suspect),
      .o_escalate_permanent   (mutant.escalate_permanent)
  );

  // Compare from the cycle after the opening reset
  // The checker assumes reset in the first cycle, and no flop is defined
  // before it.
  always_ff @(posedge i_clk) settled_r <= 1'b1;

  a_same_outputs :
  assert property (@(posedge i_clk) !settled_r || original == mutant);

endmodule
