// Permanent-fault classifier

module pml_fault_class
  import pml_pkg::*;
#(
    parameter int LINK_PORTS = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Kept reports of the report cycle, one a detector slot
    input logic       [LINK_PORTS+3:0] i_kept,
    input signature_t [LINK_PORTS+3:0] i_signature,
    input logic       [           1:0] i_store_double,
    input logic       [           1:0] i_repair_written,

    // Decision of the report cycle
    input logic      i_broadcast,
    input logic      i_retry,
    input logic      i_escalate,
    input escalate_e i_escalate_cause,

    // Escalation record, from the cycle after the escalation cycle on
    output escalate_e  o_cause,
    output signature_t o_signature,
    output suspect_e   o_suspect,
    output logic       o_permanent
);

  // Slots in record order: lead and check covered state, comparator, TCM, links
  localparam int SLOT_LEAD = 0;
  localparam int SLOT_CHECK = 1;
  localparam int SLOTS = 4 + LINK_PORTS;

  // Covered-state structures that take a repair
  function automatic logic takes_repair(input signature_t signature);
    logic [3:0] structure;
    structure = signature.location[11:8];
    return (signature.source == SIG_PRI_STORE || signature.source == SIG_CHK_STORE)
        && (structure == SIG_RF_WORD || structure == SIG_CSR_WORD || structure == SIG_SCRUB
        || structure == SIG_RF_DATA || structure == SIG_CSR_DATA);
  endfunction

  function automatic suspect_e suspect_of(input sig_source_e source);
    unique case (source)
      SIG_PRI_STORE: return SUSPECT_PRI;
      SIG_CHK_STORE: return SUSPECT_CHK;
      SIG_CMP: return SUSPECT_UNKNOWN;
      default: return SUSPECT_NONE;
    endcase
  endfunction

  // Report cycle, registered
  logic       [SLOTS-1:0] kept_r;
  signature_t [SLOTS-1:0] signature_r;
  logic       [      1:0] store_double_r;
  logic       [      1:0] repair_written_r;
  logic                   broadcast_r;
  logic                   retry_r;
  logic                   escalate_r;
  escalate_e              escalate_cause_r;

  // Run state
  logic       [SLOTS-1:0] candidate_r;
  signature_t [SLOTS-1:0] candidate_signature_r;
  logic       [      1:0] repair_seen_r;

  // Record
  escalate_e              record_cause_r;
  signature_t             record_signature_r;
  suspect_e               record_suspect_r;
  logic                   record_permanent_r;

  // Classification terms
  logic       [      1:0] repair_seen;
  logic       [SLOTS-1:0] survive;
  logic       [SLOTS-1:0] reported;
  logic                   permanent;
  signature_t             survivor_signature;
  signature_t             report_signature;
  signature_t             record_signature;

  // Register the report cycle
  // The classification runs one cycle behind the decision, so that no path
  // leads from a report through the decision into the record. Report cycles
  // are classified in order, one a cycle, so back-to-back broadcasts still see
  // the candidates of the one before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kept_r           <= '0;
      signature_r      <= '0;
      store_double_r   <= '0;
      repair_written_r <= '0;
      broadcast_r      <= 1'b0;
      retry_r          <= 1'b0;
      escalate_r       <= 1'b0;
      escalate_cause_r <= ESC_NONE;
    end else begin
      kept_r           <= i_kept;
      signature_r      <= i_signature;
      store_double_r   <= i_store_double;
      repair_written_r <= i_repair_written;
      broadcast_r      <= i_broadcast;
      retry_r          <= i_retry;
      escalate_r       <= i_escalate;
      escalate_cause_r <= i_escalate_cause;
    end
  end

  // Count the repairs written since the last report cycle of the run
  assign repair_seen = repair_seen_r | repair_written_r;

  // Match every candidate against the report cycle
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      survive[s] = candidate_r[s] && kept_r[s] && signature_r[s] == candidate_signature_r[s];
      if (s <= SLOT_CHECK && takes_repair(candidate_signature_r[s]) && !repair_seen[s]) begin
        survive[s] = 1'b0;
      end
    end
  end

  // Take a covered-state double as a report of its channel
  always_comb begin
    reported = kept_r;
    reported[SLOT_LEAD] = kept_r[SLOT_LEAD] || store_double_r[0];
    reported[SLOT_CHECK] = kept_r[SLOT_CHECK] || store_double_r[1];
  end

  // Pick the first survivor and the first report
  always_comb begin
    survivor_signature = '0;
    report_signature   = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (survive[s]) survivor_signature = signature_r[s];
      if (reported[s]) report_signature = signature_r[s];
    end
  end

  assign permanent = escalate_cause_r == ESC_RETRY && |survive;
  assign record_signature = permanent ? survivor_signature : report_signature;

  // Start a run or narrow it at each retry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      candidate_r <= '0;
      candidate_signature_r <= '0;
      repair_seen_r <= '0;
    end else if (broadcast_r) begin
      candidate_r <= retry_r ? survive : kept_r;
      if (!retry_r) candidate_signature_r <= signature_r;
      repair_seen_r <= '0;
    end else begin
      repair_seen_r <= repair_seen;
    end
  end

  // Keep the record of the escalation until reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_cause_r     <= ESC_NONE;
      record_signature_r <= '0;
      record_suspect_r   <= SUSPECT_NONE;
      record_permanent_r <= 1'b0;
    end else if (escalate_r) begin
      record_cause_r     <= escalate_cause_r;
      record_signature_r <= record_signature;
      record_suspect_r   <= suspect_of(record_signature.source);
      record_permanent_r <= permanent;
    end
  end

  assign o_cause     = record_cause_r;
  assign o_signature = record_signature_r;
  assign o_suspect   = record_suspect_r;
  assign o_permanent = record_permanent_r;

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

  a_permanent_only_retry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_escalate && i_escalate_cause != ESC_RETRY |=> ##1 !o_permanent)
  else $error("permanent mark on an escalation that is not a retry limit");

  a_suspect_follows_signature :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_suspect == suspect_of(
      o_signature.source
  ))
  else $error("suspect channel does not follow the record's signature");
`endif

endmodule
