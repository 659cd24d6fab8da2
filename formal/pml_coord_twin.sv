// Coordinator beside a mutant of itself

module pml_coord_twin
  import pml_pkg::*;
#(
    parameter int CHANNELS = 2,
    parameter int WINDOW = 8,
    parameter int LINK_PORTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                    i_cmp_state_valid,
    input logic                    i_cmp_output_valid,
    input logic  [GROUP_COUNT-1:0] i_cmp_groups,
    input logic                    i_odd_valid,
    input chan_e                   i_odd_channel,

    input logic                        i_parity_tap1,
    input logic                        i_parity_tap2,
    input logic [2:0]                  i_parity_state,
    input logic [2:0][GROUP_COUNT-1:1] i_parity_output,

    input logic                             i_tcm_valid,
    input logic [     AGE_W-1:0]            i_tcm_age,
    input logic [TCM_ADDR_W-1:0]            i_tcm_addr,
    input logic [LINK_PORTS-1:0]            i_link_valid,
    input logic [LINK_PORTS-1:0][AGE_W-1:0] i_link_age,

    input logic       [CHANNELS-1:0] i_store_report,
    input logic       [CHANNELS-1:0] i_store_tag,
    input logic       [CHANNELS-1:0] i_store_double,
    input store_e     [CHANNELS-1:0] i_store_where,
    input signature_t [CHANNELS-1:0] i_store_signature,
    input logic       [CHANNELS-1:0] i_repair_written,
    input logic       [CHANNELS-1:0] i_restore_fail,
    input logic       [CHANNELS-1:0] i_restrobe,
    input logic       [CHANNELS-1:0] i_overflow,

    input logic i_data_fault,

    input logic [CHANNELS-1:0][SKEW_CODE_W-1:0] i_skew,
    input logic                                 i_voting,
    input logic                                 i_lead_restrobe,

    input logic i_link_wait,

    input logic [  RETRY_W-1:0] i_retry_limit,
    input logic                 i_degrade_enable,
    input logic [TIMEOUT_W-1:0] i_safe_timeout,
    input logic                 i_egress_idle
);

  typedef struct packed {
    logic               rollback_valid;
    logic [DIST_W-1:0]  rollback_distance;
    logic               lead_stall;
    logic               fence_valid;
    chan_e              fence_channel;
    logic               safe_state;
    logic               safe_request;
    logic               escalate_valid;
    escalate_e          escalate_cause;
    logic [RETRY_W-1:0] retry_count;
    escalate_e          record_cause;
    signature_t         escalate_signature;
    suspect_e           escalate_suspect;
    logic               escalate_permanent;
    logic               degrade_valid;
    chan_e              degrade_channel;
    escalate_e          degrade_cause;
    signature_t         degrade_signature;
    logic               degraded;
  } outputs_t;

  outputs_t original;
  outputs_t mutant;
  chan_e    original_target;
  chan_e    mutant_target;
  logic     settled_r = 1'b0;

  // Drive both copies from the same inputs
  pml_coord #(
      .CHANNELS  (CHANNELS),
      .WINDOW    (WINDOW),
      .LINK_PORTS(LINK_PORTS)
  ) u_original (
      .*,
      .o_rollback_valid    (original.rollback_valid),
      .o_rollback_distance (original.rollback_distance),
      .o_lead_stall        (original.lead_stall),
      .o_fence_valid       (original.fence_valid),
      .o_fence_channel     (original.fence_channel),
      .o_fence_target      (original_target),
      .o_safe_state        (original.safe_state),
      .o_safe_request      (original.safe_request),
      .o_escalate_valid    (original.escalate_valid),
      .o_escalate_cause    (original.escalate_cause),
      .o_retry_count       (original.retry_count),
      .o_record_cause      (original.record_cause),
      .o_escalate_signature(original.escalate_signature),
      .o_escalate_suspect  (original.escalate_suspect),
      .o_escalate_permanent(original.escalate_permanent),
      .o_degrade_valid     (original.degrade_valid),
      .o_degrade_channel   (original.degrade_channel),
      .o_degrade_cause     (original.degrade_cause),
      .o_degrade_signature (original.degrade_signature),
      .o_degraded          (original.degraded)
  );

  pml_coord_mutant #(
      .CHANNELS  (CHANNELS),
      .WINDOW    (WINDOW),
      .LINK_PORTS(LINK_PORTS)
  ) u_mutant (
      .*,
      .o_rollback_valid    (mutant.rollback_valid),
      .o_rollback_distance (mutant.rollback_distance),
      .o_lead_stall        (mutant.lead_stall),
      .o_fence_valid       (mutant.fence_valid),
      .o_fence_channel     (mutant.fence_channel),
      .o_fence_target      (mutant_target),
      .o_safe_state        (mutant.safe_state),
      .o_safe_request      (mutant.safe_request),
      .o_escalate_valid    (mutant.escalate_valid),
      .o_escalate_cause    (mutant.escalate_cause),
      .o_retry_count       (mutant.retry_count),
      .o_record_cause      (mutant.record_cause),
      .o_escalate_signature(mutant.escalate_signature),
      .o_escalate_suspect  (mutant.escalate_suspect),
      .o_escalate_permanent(mutant.escalate_permanent),
      .o_degrade_valid     (mutant.degrade_valid),
      .o_degrade_channel   (mutant.degrade_channel),
      .o_degrade_cause     (mutant.degrade_cause),
      .o_degrade_signature (mutant.degrade_signature),
      .o_degraded          (mutant.degraded)
  );

  // Compare from the cycle after the opening reset
  // The checker assumes reset in the first cycle, and no flop is defined
  // before it.
  always_ff @(posedge i_clk) settled_r <= 1'b1;

  a_same_outputs :
  assert property (@(posedge i_clk) !settled_r || original == mutant);

  // Compare the fence target only beside a fence, the one cycle it is used
  a_same_target :
  assert property (@(posedge i_clk) !settled_r || !original.fence_valid
      || original_target == mutant_target);

endmodule
