// Permanent-fault classifier

module pml_fault_class
  import pml_pkg::*;
#(
    parameter int CHANNELS = 2,
    parameter int LINK_PORTS = 2,
    localparam int SLOTS = CHANNELS + 3 + LINK_PORTS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Kept reports of the report cycle, one a detector slot
    input logic       [   SLOTS-1:0] i_kept,
    input signature_t [   SLOTS-1:0] i_signature,
    input logic       [CHANNELS-1:0] i_restore_signature,
    input logic       [CHANNELS-1:0] i_store_double,
    input logic       [CHANNELS-1:0] i_repair_written,

    // Decision of the report cycle
    input logic      i_broadcast,
    input logic      i_retry,
    input logic      i_escalate,
    input escalate_e i_escalate_cause,
    input logic      i_defer,
    input logic      i_deferred_escalate,

    // Fence decided in the cycle after a deferral
    input logic i_fence,

    // Odd channel of the comparator reports of the cycle before
    input logic  i_odd_valid,
    input chan_e i_odd_channel,

    // Verdict on a deferral, in the cycle after its report cycle
    output logic  o_verdict_valid,
    output chan_e o_verdict_channel,

    // Escalation record, from the cycle after the escalation cycle on
    output escalate_e  o_cause,
    output signature_t o_signature,
    output suspect_e   o_suspect,
    output logic       o_permanent,

    // Degradation record, from the cycle after the fence decision on
    output logic       o_degrade_valid,
    output chan_e      o_degrade_channel,
    output escalate_e  o_degrade_cause,
    output signature_t o_degrade_signature,
    output logic       o_degraded
);

  // Slots in record order: covered state by channel, parity, comparator, TCM, links
  localparam int SLOT_PARITY = CHANNELS;
  localparam int SLOT_CMP = CHANNELS + 1;

  // Covered-state source of a physical channel
  function automatic sig_source_e store_source(input int channel);
    unique case (channel)
      0: return SIG_PRI_STORE;
      1: return SIG_CHK_STORE;
      default: return SIG_THIRD_STORE;
    endcase
  endfunction

  // Covered-state structures that take a repair
  function automatic logic takes_repair(input signature_t signature);
    logic [3:0] structure;
    structure = signature.location[11:8];
    return (signature.source == SIG_PRI_STORE || signature.source == SIG_CHK_STORE
        || signature.source == SIG_THIRD_STORE)
        && (structure == SIG_RF_WORD || structure == SIG_CSR_WORD || structure == SIG_SCRUB
        || structure == SIG_RF_DATA || structure == SIG_CSR_DATA);
  endfunction

  function automatic logic one_channel(input logic [CHANNELS-1:0] channels);
    return channels != '0 && (channels & (channels - 1'b1)) == '0;
  endfunction

  // Channel of a covered-state signature, the odd channel of a comparator one
  function automatic suspect_e suspect_of(input signature_t signature);
    unique case (signature.source)
      SIG_PRI_STORE: return SUSPECT_PRI;
      SIG_CHK_STORE: return SUSPECT_CHK;
      SIG_THIRD_STORE: return SUSPECT_THIRD;
      SIG_CMP: begin
        if (signature.location[9:8] == 2'd0) return SUSPECT_UNKNOWN;
        return suspect_e'({1'b0, signature.location[9:8]});
      end
      default: return SUSPECT_NONE;
    endcase
  endfunction

  // Report cycle, registered
  logic       [   SLOTS-1:0] kept_r;
  signature_t [   SLOTS-1:0] signature_r;
  logic       [CHANNELS-1:0] restore_signature_r;
  logic       [CHANNELS-1:0] store_double_r;
  logic       [CHANNELS-1:0] repair_written_r;
  logic                      broadcast_r;
  logic                      retry_r;
  logic                      escalate_r;
  escalate_e                 escalate_cause_r;
  logic                      defer_r;
  logic                      deferred_escalate_r;

  // Run state
  logic       [   SLOTS-1:0] candidate_r;
  signature_t [   SLOTS-1:0] candidate_signature_r;
  logic       [CHANNELS-1:0] repair_seen_r;

  // Record of a deferral, kept for its escalation
  signature_t                pending_signature_r;
  logic                      pending_permanent_r;

  // Records
  escalate_e                 record_cause_r;
  signature_t                record_signature_r;
  suspect_e                  record_suspect_r;
  logic                      record_permanent_r;
  logic                      degrade_valid_r;
  chan_e                     degrade_channel_r;
  escalate_e                 degrade_cause_r;
  signature_t                degrade_signature_r;
  logic                      degraded_r;

  // Classification terms
  signature_t [   SLOTS-1:0] signature_now;
  logic       [CHANNELS-1:0] repair_seen;
  logic       [   SLOTS-1:0] survive;
  logic       [   SLOTS-1:0] reported;
  logic                      permanent;
  signature_t                survivor_signature;
  signature_t                report_signature;
  signature_t                record_signature;
  logic       [CHANNELS-1:0] named;
  logic       [CHANNELS-1:0] verdict_onehot;
  logic                      retry_verdict;
  logic                      store_verdict;
  chan_e                     verdict_channel;
  signature_t                verdict_signature;

  // Register the report cycle
  // The classification runs one cycle behind the decision, so that no path
  // leads from a report through the decision into the record. Report cycles
  // are classified in order, one a cycle, so back-to-back broadcasts still see
  // the candidates of the one before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_r              <= '0;
      signature_r         <= '0;
      restore_signature_r <= '0;
      store_double_r      <= '0;
      repair_written_r    <= '0;
      broadcast_r         <= 1'b0;
      retry_r             <= 1'b0;
      escalate_r          <= 1'b0;
      escalate_cause_r    <= ESC_NONE;
      defer_r             <= 1'b0;
      deferred_escalate_r <= 1'b0;
    end else begin
      kept_r              <= i_kept;
      signature_r         <= i_signature;
      restore_signature_r <= i_restore_signature;
      store_double_r      <= i_store_double;
      repair_written_r    <= i_repair_written;
      broadcast_r         <= i_broadcast;
      retry_r             <= i_retry;
      escalate_r          <= i_escalate;
      escalate_cause_r    <= i_escalate_cause;
      defer_r             <= i_defer;
      deferred_escalate_r <= i_deferred_escalate;
    end
  end

  // Put in the restore check's signatures and the odd channel
  // A restore double takes its signature only after the register, because a
  // channel's own double, which keeps the channel's signature, comes late.
  always_comb begin
    signature_now = signature_r;
    for (int c = 0; c < CHANNELS; c++) begin
      if (restore_signature_r[c]) begin
        signature_now[c] = '{
            source: store_source(c),
            location: SIG_LOCATION_W'(SIG_RESTORE) << 8
        };
      end
    end
    signature_now[SLOT_CMP].location[9:8] = i_odd_valid ? i_odd_channel : CHAN_NONE;
  end

  // Count the repairs written since the last report cycle of the run
  assign repair_seen = repair_seen_r | repair_written_r;

  // Match every candidate against the report cycle
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      survive[s] = candidate_r[s] && kept_r[s] && signature_now[s] == candidate_signature_r[s];
      if (s < CHANNELS && takes_repair(candidate_signature_r[s]) && !repair_seen[s]) begin
        survive[s] = 1'b0;
      end
    end
  end

  // Take a covered-state double as a report of its channel
  always_comb begin
    reported = kept_r;
    for (int c = 0; c < CHANNELS; c++) reported[c] = kept_r[c] || store_double_r[c];
  end

  // Pick the first survivor and the first report
  always_comb begin
    survivor_signature = '0;
    report_signature   = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (survive[s]) survivor_signature = signature_now[s];
      if (reported[s]) report_signature = signature_now[s];
    end
  end

  assign permanent = escalate_cause_r == ESC_RETRY && |survive;
  assign record_signature = permanent ? survivor_signature : report_signature;

  // Name the channels of the candidates left
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      named[c] = survive[c] || (survive[SLOT_CMP]
          && signature_now[SLOT_CMP].location[9:8] == 2'(c + 1));
    end
  end

  // Give a verdict when every channel named is one and the same
  // A parity candidate left names a stage outside the channels, so it rules
  // a degradation out.
  assign retry_verdict = escalate_cause_r == ESC_RETRY && !survive[SLOT_PARITY] && one_channel(
      named
  );
  assign store_verdict = escalate_cause_r == ESC_STORE && one_channel(store_double_r);
  assign verdict_onehot = store_verdict ? store_double_r : named;

  always_comb begin
    verdict_channel   = CHAN_NONE;
    verdict_signature = record_signature;
    for (int c = 0; c < CHANNELS; c++) begin
      if (verdict_onehot[c]) begin
        verdict_channel = chan_e'(c + 1);
        if (store_verdict) verdict_signature = signature_now[c];
      end
    end
  end

  // Start a run or narrow it at each retry
  // A fence ends the run, so the next broadcast starts a new one. The fence
  // comes late in its cycle, so it clears only the candidate flags and leaves
  // the signatures, which no flag then selects, to load as usual.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      candidate_r   <= '0;
      repair_seen_r <= '0;
    end else if (i_fence) begin
      candidate_r   <= '0;
      repair_seen_r <= '0;
    end else if (broadcast_r) begin
      candidate_r   <= retry_r ? survive : kept_r;
      repair_seen_r <= '0;
    end else begin
      repair_seen_r <= repair_seen;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      candidate_signature_r <= '0;
    end else if (broadcast_r && !retry_r) begin
      candidate_signature_r <= signature_now;
    end
  end

  // Keep the records of a deferral for the escalation or the fence that follows
  // The fence only marks the degradation, so that it drives no wide enable.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_signature_r <= '0;
      pending_permanent_r <= 1'b0;
      degrade_channel_r   <= CHAN_NONE;
      degrade_cause_r     <= ESC_NONE;
      degrade_signature_r <= '0;
    end else if (defer_r && !degraded_r) begin
      pending_signature_r <= record_signature;
      pending_permanent_r <= permanent;
      degrade_channel_r   <= verdict_channel;
      degrade_cause_r     <= escalate_cause_r;
      degrade_signature_r <= verdict_signature;
    end
  end

  // Keep the record of the escalation until reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_cause_r     <= ESC_NONE;
      record_signature_r <= '0;
      record_suspect_r   <= SUSPECT_NONE;
      record_permanent_r <= 1'b0;
    end else if (escalate_r && deferred_escalate_r) begin
      record_cause_r     <= escalate_cause_r;
      record_signature_r <= pending_signature_r;
      record_suspect_r   <= suspect_of(pending_signature_r);
      record_permanent_r <= pending_permanent_r;
    end else if (escalate_r) begin
      record_cause_r     <= escalate_cause_r;
      record_signature_r <= record_signature;
      record_suspect_r   <= suspect_of(record_signature);
      record_permanent_r <= permanent;
    end
  end

  // Mark the degradation until reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      degrade_valid_r <= 1'b0;
      degraded_r      <= 1'b0;
    end else begin
      degrade_valid_r <= i_fence;
      degraded_r      <= degraded_r || i_fence;
    end
  end

  assign o_verdict_valid     = defer_r && (retry_verdict || store_verdict);
  assign o_verdict_channel   = verdict_channel;
  assign o_cause             = record_cause_r;
  assign o_signature         = record_signature_r;
  assign o_suspect           = record_suspect_r;
  assign o_permanent         = record_permanent_r;
  assign o_degrade_valid     = degrade_valid_r;
  assign o_degrade_channel   = degraded_r ? degrade_channel_r : CHAN_NONE;
  assign o_degrade_cause     = degraded_r ? degrade_cause_r : ESC_NONE;
  assign o_degrade_signature = degraded_r ? degrade_signature_r : '0;
  assign o_degraded          = degraded_r;

`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_no_broadcast_with_escalation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !(i_broadcast && i_escalate))
  else $error("broadcast and escalation in one report cycle");

  a_defer_is_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_defer |-> i_broadcast && (i_escalate_cause == ESC_RETRY || i_escalate_cause == ESC_STORE))
  else $error("deferral without a broadcast or of a cause that cannot degrade");

  a_fence_on_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_fence |-> o_verdict_valid && o_verdict_channel != CHAN_NONE)
  else $error("fence without a verdict naming a channel");

  a_permanent_only_retry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_escalate && i_escalate_cause != ESC_RETRY |=> ##1 !o_permanent)
  else $error("permanent mark on an escalation that is not a retry limit");

  a_suspect_follows_signature :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_suspect == suspect_of(
      o_signature
  ))
  else $error("suspect channel does not follow the record's signature");

  a_degrade_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_degraded |-> o_degrade_channel != CHAN_NONE
      && (o_degrade_cause == ESC_RETRY || o_degrade_cause == ESC_STORE))
  else $error("degradation record without a channel or with cause %0d", o_degrade_cause);
`endif

endmodule
