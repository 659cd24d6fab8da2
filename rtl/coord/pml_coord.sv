// Rollback coordinator

module pml_coord
  import pml_pkg::*;
#(
    parameter int CHANNELS = 2,
    parameter int WINDOW = 8,
    parameter int LINK_PORTS = 2,
    parameter int RETRY_LIMIT = 2,
    parameter int SAFE_TIMEOUT = 1024
) (
    input logic i_clk,
    input logic i_rst_n,

    // Comparator reports, and the odd channel of the reports of the cycle before
    input logic                    i_cmp_state_valid,
    input logic                    i_cmp_output_valid,
    input logic  [GROUP_COUNT-1:0] i_cmp_groups,
    input logic                    i_odd_valid,
    input chan_e                   i_odd_channel,

    // Delay-stage parity: the skew-line taps, and the lead, mid and check operands
    input logic                        i_parity_tap1,
    input logic                        i_parity_tap2,
    input logic [2:0]                  i_parity_state,
    input logic [2:0][GROUP_COUNT-1:1] i_parity_output,

    // TCM and link reports
    input logic                             i_tcm_valid,
    input logic [     AGE_W-1:0]            i_tcm_age,
    input logic [TCM_ADDR_W-1:0]            i_tcm_addr,
    input logic [LINK_PORTS-1:0]            i_link_valid,
    input logic [LINK_PORTS-1:0][AGE_W-1:0] i_link_age,

    // Covered-state reports of each channel
    input logic       [CHANNELS-1:0] i_store_report,
    input logic       [CHANNELS-1:0] i_store_tag,
    input logic       [CHANNELS-1:0] i_store_double,
    input store_e     [CHANNELS-1:0] i_store_where,
    input signature_t [CHANNELS-1:0] i_store_signature,
    input logic       [CHANNELS-1:0] i_repair_written,
    input logic       [CHANNELS-1:0] i_restore_fail,
    input logic       [CHANNELS-1:0] i_restrobe,
    input logic       [CHANNELS-1:0] i_overflow,

    // Held-data faults of the boundary units and links
    input logic i_data_fault,

    // Roles: skew of each channel, voting mode, and the lead's re-strobe or void
    input logic [CHANNELS-1:0][SKEW_CODE_W-1:0] i_skew,
    input logic                                 i_voting,
    input logic                                 i_lead_restrobe,

    // Links awaiting the answer to a hub cut
    input logic i_link_wait,

    // Policy and egress status
    input logic [  RETRY_W-1:0] i_retry_limit,
    input logic                 i_degrade_enable,
    input logic [TIMEOUT_W-1:0] i_safe_timeout,
    input logic                 i_egress_idle,

    // Rollback command and the lead's stall
    output logic              o_rollback_valid,
    output logic [DIST_W-1:0] o_rollback_distance,
    output logic              o_lead_stall,

    // Fence of a degradation, in the broadcast cycle that decides it, and the
    // channel that the verdict names, set ahead of the fence
    output logic  o_fence_valid,
    output chan_e o_fence_channel,
    output chan_e o_fence_target,

    // Safe state
    output logic o_safe_state,
    output logic o_safe_request,

    // Decision record
    output logic                    o_escalate_valid,
    output escalate_e               o_escalate_cause,
    output logic      [RETRY_W-1:0] o_retry_count,

    // Escalation record, from the second cycle of the safe state
    output escalate_e  o_record_cause,
    output signature_t o_escalate_signature,
    output suspect_e   o_escalate_suspect,
    output logic       o_escalate_permanent,

    // Degradation record, from the first cycle of the fence
    output logic       o_degrade_valid,
    output chan_e      o_degrade_channel,
    output escalate_e  o_degrade_cause,
    output signature_t o_degrade_signature,
    output logic       o_degraded
);

  // Report slots: comparator and operand parity, skew-line parity, TCM, then
  // per channel the covered state, the restore check and the restored
  // snapshot's double, then one a link
  localparam int SLOT_STATE = 0;
  localparam int SLOT_OUTPUT = 1;
  localparam int SLOT_PARITY_STATE = 2;
  localparam int SLOT_PARITY_OUTPUT = 3;
  localparam int SLOT_TAP1 = 4;
  localparam int SLOT_TAP2 = 5;
  localparam int SLOT_TCM = 6;
  localparam int SLOT_STORE = 7;
  localparam int SLOT_RESTORE = SLOT_STORE + CHANNELS;
  localparam int SLOT_SNAPSHOT = SLOT_RESTORE + CHANNELS;
  localparam int SLOT_LINK = SLOT_SNAPSHOT + CHANNELS;
  localparam int SLOTS = SLOT_LINK + LINK_PORTS;

  // Classifier slots, in record order
  localparam int CLASS_PARITY = CHANNELS;
  localparam int CLASS_CMP = CHANNELS + 1;
  localparam int CLASS_TCM = CHANNELS + 2;
  localparam int CLASS_LINK = CHANNELS + 3;
  localparam int CLASSES = CLASS_LINK + LINK_PORTS;

  // Forms of a channel's late report
  localparam int FORM_READ = 0;
  localparam int FORM_TAG = 1;
  localparam int FORM_SNAPSHOT = 2;
  localparam int FORMS = 3;

  // Skew-line parity ages
  localparam int TAP1_AGE = 2;
  localparam int TAP2_AGE = 3;

  localparam int MAP_DEPTH = WINDOW + 4;
  localparam int AGE_MAX = 2 ** AGE_W - 1;
  localparam int REACH_W = 2 ** DIST_W - 1;
  localparam int GAP_MAX = WINDOW + 1;
  localparam int GAP_W = $clog2(GAP_MAX + 1);

  // Slots of the channels' covered-state checks, whose flags come late
  function automatic logic late_slot(input int slot);
    return (slot >= SLOT_STORE && slot < SLOT_RESTORE)
        || (slot >= SLOT_SNAPSHOT && slot < SLOT_LINK);
  endfunction

  // Parameter checks
  if (MAP_DEPTH > MAP_MAX) begin : g_map_check
    $error("WINDOW + 4 exceeds MAP_MAX");
  end
  if (WINDOW < CMP_AGE + 1 || WINDOW + 1 > REACH_W) begin : g_window_check
    $error("WINDOW must hold a comparator rollback and fit DIST_W");
  end
  if (RETRY_LIMIT >= 2 ** RETRY_W || SAFE_TIMEOUT >= 2 ** TIMEOUT_W) begin : g_policy_check
    $error("RETRY_LIMIT or SAFE_TIMEOUT does not fit its policy input");
  end
  if (CHANNELS < 2 || CHANNELS > CHANNELS_MAX) begin : g_channels_check
    $error("CHANNELS must be 2 or 3");
  end

  // Broadcast and history registers
  logic                                       rollback_r;
  logic      [   DIST_W-1:0]                  distance_r;
  logic      [     WINDOW:1]                  reach_r;
  logic      [  MAP_DEPTH:1]                  discarded_r;
  logic      [  MAP_DEPTH:1]                  restored_r;
  logic      [    CMP_AGE:1][     DIST_W-1:0] restore_distance_r;
  logic                                       lead_restrobe_r;
  logic      [    AGE_W-1:0]                  cycle_r;
  logic      [    GAP_W-1:0]                  gap_r;
  logic      [  RETRY_W-1:0]                  retry_count_r;

  // Safe state registers
  logic                                       safe_r;
  logic                                       safe_request_r;
  logic      [TIMEOUT_W-1:0]                  safe_elapsed_r;
  logic                                       escalate_r;
  escalate_e                                  escalate_cause_r;

  // Deferred escalation of voting mode
  logic                                       deferred_r;
  escalate_e                                  deferred_cause_r;

  // History seen from the report cycle
  logic      [    AGE_MAX:0]                  discarded_now;
  logic      [    AGE_MAX:0]                  restored_now;
  logic      [    CMP_AGE:0][     DIST_W-1:0] distance_now;
  logic      [   DIST_W-1:0]                  restore_distance_nxt;

  // Restored-state report
  logic                                       restore_seen;
  logic      [    AGE_W-1:0]                  remap_age;
  logic                                       remap_undone;
  logic                                       state_keep;
  logic      [    AGE_W-1:0]                  state_age;
  logic                                       state_orphan;

  // Covered-state reports of each channel
  logic      [ CHANNELS-1:0][SKEW_CODE_W-1:0] skew_r;
  logic                                       doubles_report;
  logic      [ CHANNELS-1:0][      AGE_W-1:0] named_age;
  logic      [ CHANNELS-1:0][      AGE_W-1:0] own_age;
  logic      [ CHANNELS-1:0]                  named_discarded;
  logic      [ CHANNELS-1:0]                  named_gone;
  logic      [ CHANNELS-1:0]                  own_gone;
  logic      [ CHANNELS-1:0]                  double_tag;
  logic      [ CHANNELS-1:0]                  double_other;
  logic      [ CHANNELS-1:0]                  double_snapshot;
  logic      [ CHANNELS-1:0]                  store_tagged;
  logic      [ CHANNELS-1:0]                  store_valid;

  // Restore-check reports and the restored snapshot's doubles
  logic                                       broadcast_last_cycle;
  logic      [ CHANNELS-1:0]                  restrobe_r;
  logic      [ CHANNELS-1:0][      AGE_W-1:0] restore_age_nxt;
  logic      [ CHANNELS-1:0][      AGE_W-1:0] restore_age_r;
  logic      [ CHANNELS-1:0]                  restore_undone_r;
  logic      [    AGE_W-1:0]                  snapshot_age_r;
  logic      [ CHANNELS-1:0]                  restore_kept;
  logic      [ CHANNELS-1:0]                  restore_double;
  logic      [ CHANNELS-1:0]                  doubles;
  logic      [ CHANNELS-1:0]                  fence_mask;

  // Report slots
  logic      [    SLOTS-1:0]                  slot_valid;
  logic      [    SLOTS-1:0]                  slot_keep;
  logic      [    SLOTS-1:0][      AGE_W-1:0] slot_age;
  logic      [    SLOTS-1:0]                  kept;

  // Decision terms
  logic                                       active;
  logic      [  REACH_W-1:0]                  reach;
  logic      [  REACH_W-1:0]                  oldest;
  logic                                       any_kept;
  logic      [  REACH_W-1:0]                  early_reach;
  logic      [  REACH_W-1:0]                  late_reach;
  logic                                       early_reset;
  logic                                       late_reset;
  logic                                       early_far;
  logic                                       late_far;
  logic                                       early_hard;
  logic                                       late_hard;
  logic                                       early_store;
  logic                                       late_store;
  logic                                       rollback_base;
  logic                                       rollback_quiet;
  logic                                       fence_base;
  logic      [    SLOTS-1:0]                  slot_hard;
  logic                                       fence_early;
  logic                                       fence_late;
  logic                                       before_reset;
  logic                                       local_too_far;
  logic                                       link_too_far;
  logic                                       orphan;
  logic                                       overflow;
  logic                                       store_fault;
  logic                                       store_any;
  logic                                       window_open;
  logic                                       retry_exhausted;
  logic                                       retry;
  logic                                       hard_fault;
  logic                                       soft_fault;
  logic                                       degrade_on;
  logic                                       defer;
  logic                                       verdict_valid;
  chan_e                                      verdict_channel;
  logic                                       deferred_fail;
  logic                                       deferred_escalate;
  logic                                       fence;
  logic                                       escalate;
  escalate_e                                  escalate_cause;
  logic                                       rollback_nxt;
  logic      [   DIST_W-1:0]                  distance_nxt;

  assign active = !safe_r;

  // Present the maps with the current broadcast and re-strobe included
  // The restore map takes a re-strobe only once registered. In its own cycle it
  // undoes exactly what its broadcast one cycle earlier undid, so the state
  // report's checks need no path from i_lead_restrobe.
  always_comb begin
    discarded_now = '0;
    restored_now = '0;
    discarded_now[0] = rollback_r || i_lead_restrobe;
    restored_now[0] = rollback_r;
    for (int j = 1; j <= MAP_DEPTH; j++) begin
      discarded_now[j] = discarded_r[j] || (j <= WINDOW && rollback_r && reach_r[j]);
      restored_now[j]  = restored_r[j];
    end
  end

  // Line up the recent restore distances
  always_comb begin
    distance_now[0] = distance_r;
    for (int j = 1; j <= CMP_AGE; j++) distance_now[j] = restore_distance_r[j];
  end

  // Count a re-strobe as a restore of C + 1
  assign restore_distance_nxt = i_lead_restrobe ? distance_now[1] + DIST_W'(1) : distance_r;

  // Retarget a state report on the first cycle after a restore
  // The state seen then was loaded from the snapshot of cycle k' - C', so the
  // suspect work is the cycle before the snapshot and the age grows by C' + 1.
  // A later restore that reaches the snapshot's cycle redoes the load and
  // replaces that state, so it drops the report.
  assign restore_seen = restored_now[CMP_AGE];
  assign remap_age = AGE_W'(distance_now[CMP_AGE]) + AGE_W'(CMP_AGE + 1);

  always_comb begin
    remap_undone = 1'b0;
    for (int j = 0; j < CMP_AGE; j++) begin
      if (restored_now[j] && AGE_W'(distance_now[j]) + AGE_W'(j + 1) >= remap_age) begin
        remap_undone = 1'b1;
      end
    end
  end

  assign state_keep = restore_seen ? !remap_undone : !discarded_now[CMP_AGE];
  assign state_age = restore_seen ? remap_age : AGE_W'(CMP_AGE);
  assign state_orphan = restore_seen && restored_now[remap_age];

  // Take a double as a report of its channel while degradation can follow
  // In the cycle after a deferral a double is no report, because it is either
  // dropped with the fence of its channel or escalates.
  assign doubles_report = CHANNELS == CHANNELS_MAX && i_voting && i_degrade_enable;
  assign degrade_on = doubles_report && !deferred_r;

  // Age each channel's covered-state report from its own skew
  // A read report of cycle r concerns the channel's cycle r - 1, which is the
  // lead's r - 1 - s(r - 1). A tag report about a discarded cycle, or one before
  // cycle 0, names the channel's own cycle r - s(r) instead, whose reads used
  // the flipped tag too, and is dropped only when that cycle is gone as well.
  // A double is aged as a single found by the same check, and one in a
  // restored snapshot as a restore check of the broadcast before.
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      named_age[c] = AGE_W'(skew_r[c]) + AGE_W'(1);
      own_age[c] = AGE_W'(i_skew[c]);
      named_discarded[c] = discarded_now[named_age[c]];
      named_gone[c] = named_discarded[c] || named_age[c] > cycle_r;
      own_gone[c] = discarded_now[own_age[c]] || own_age[c] > cycle_r;

      double_tag[c] = degrade_on && i_store_double[c]
          && (i_store_where[c] == STORE_RF_TAG || i_store_where[c] == STORE_CSR_TAG);
      double_snapshot[c] = degrade_on && i_store_double[c] && i_store_where[c] == STORE_SNAPSHOT;
      double_other[c] = degrade_on && i_store_double[c] && !double_tag[c] && !double_snapshot[c];
      store_tagged[c] = i_store_tag[c] || double_tag[c];
      store_valid[c] = i_store_report[c] || double_tag[c] || double_other[c];
    end
  end

  // Age each channel's restore-check report from its own restore
  // A report leaves the channel two cycles after the restore it checks and
  // names its target k - C. After the channel's own re-strobe it names the
  // target of the broadcast three cycles back. The ages, and the drops by the
  // broadcast before the report, are registered a cycle ahead, so that the
  // decision sees only flops here.
  assign broadcast_last_cycle = restored_r[1] && !lead_restrobe_r;

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      restore_age_nxt[c] = (broadcast_last_cycle && !restrobe_r[c]) ?
          AGE_W'(restore_distance_r[1]) + AGE_W'(2) : AGE_W'(restore_distance_r[2]) + AGE_W'(3);
    end
  end

  // Take a restore check of one channel alone as a double of that channel
  // A stuck restore path gives C + 3 at every retry and would pass N before the
  // retry limit, so it degrades as a double does. Reports of two or more
  // channels point outside the channels and stay ordinary reports.
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      restore_kept[c] = active && i_restore_fail[c] && !restore_undone_r[c]
          && !(rollback_r && AGE_W'(distance_r) >= restore_age_r[c]);
    end
  end

  assign restore_double = (doubles_report && restore_kept != '0
      && (restore_kept & (restore_kept - 1'b1)) == '0) ? restore_kept : '0;
  assign doubles = i_store_double | restore_double;

  logic [CHANNELS-1:0][FORMS-1:0]              form_keep;
  logic [CHANNELS-1:0][FORMS-1:0][  AGE_W-1:0] form_age;
  logic [CHANNELS-1:0][FORMS-1:0][REACH_W-1:0] form_reach;
  logic [CHANNELS-1:0][FORMS-1:0]              form_reset;
  logic [CHANNELS-1:0][FORMS-1:0]              form_far;
  logic [CHANNELS-1:0][FORMS-1:0]              form_hard;
  logic [CHANNELS-1:0][FORMS-1:0]              form_select;

  // Work out each channel's late report in every form
  // A channel's covered-state flags come from its read checks late in the
  // cycle, so the ages are compared from flops first and the flags only pick
  // the result.
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      form_keep[c][FORM_READ] = active && !named_discarded[c];
      form_age[c][FORM_READ] = named_age[c];
      form_keep[c][FORM_TAG] = active && (!named_gone[c] || !own_gone[c]);
      form_age[c][FORM_TAG] = named_gone[c] ? own_age[c] : named_age[c];
      form_keep[c][FORM_SNAPSHOT] = active && !(rollback_r && AGE_W'(distance_r) >= snapshot_age_r);
      form_age[c][FORM_SNAPSHOT] = snapshot_age_r;

      for (int f = 0; f < FORMS; f++) begin
        for (int j = 0; j < REACH_W; j++) begin
          form_reach[c][f][j] = form_keep[c][f] && form_age[c][f] >= AGE_W'(j);
        end
        form_reset[c][f] = form_keep[c][f] && form_age[c][f] > cycle_r;
        form_far[c][f]   = form_keep[c][f] && form_age[c][f] >= AGE_W'(WINDOW);
        form_hard[c][f]  = form_reset[c][f] || form_far[c][f];
      end

      form_select[c][FORM_READ] = store_valid[c] && !store_tagged[c];
      form_select[c][FORM_TAG] = store_valid[c] && store_tagged[c];
      form_select[c][FORM_SNAPSHOT] = double_snapshot[c];
    end
  end

  // Collect the report slots
  always_comb begin
    slot_valid = '0;
    slot_keep = '0;
    slot_age = '0;

    slot_valid[SLOT_STATE] = i_cmp_state_valid;
    slot_keep[SLOT_STATE] = state_keep;
    slot_age[SLOT_STATE] = state_age;

    slot_valid[SLOT_OUTPUT] = i_cmp_output_valid;
    slot_keep[SLOT_OUTPUT] = !discarded_now[CMP_AGE];
    slot_age[SLOT_OUTPUT] = AGE_W'(CMP_AGE);

    // Keep, drop and retarget operand parity as the comparator report
    slot_valid[SLOT_PARITY_STATE] = |i_parity_state;
    slot_keep[SLOT_PARITY_STATE] = state_keep;
    slot_age[SLOT_PARITY_STATE] = state_age;

    slot_valid[SLOT_PARITY_OUTPUT] = |i_parity_output;
    slot_keep[SLOT_PARITY_OUTPUT] = !discarded_now[CMP_AGE];
    slot_age[SLOT_PARITY_OUTPUT] = AGE_W'(CMP_AGE);

    slot_valid[SLOT_TAP1] = i_parity_tap1;
    slot_keep[SLOT_TAP1] = !discarded_now[TAP1_AGE];
    slot_age[SLOT_TAP1] = AGE_W'(TAP1_AGE);

    slot_valid[SLOT_TAP2] = i_parity_tap2;
    slot_keep[SLOT_TAP2] = !discarded_now[TAP2_AGE];
    slot_age[SLOT_TAP2] = AGE_W'(TAP2_AGE);

    slot_valid[SLOT_TCM] = i_tcm_valid;
    slot_keep[SLOT_TCM] = !discarded_now[i_tcm_age];
    slot_age[SLOT_TCM] = i_tcm_age;

    for (int c = 0; c < CHANNELS; c++) begin
      slot_valid[SLOT_STORE+c] = store_valid[c];
      slot_keep[SLOT_STORE+c] = form_keep[c][store_tagged[c]?FORM_TAG : FORM_READ];

      // Drop a report whose target a broadcast in this cycle or the one before
      // undid, and a restore double in the cycle after a deferral
      slot_valid[SLOT_RESTORE+c] = i_restore_fail[c];
      slot_keep[SLOT_RESTORE+c] = restore_kept[c] && !(deferred_r && restore_double[c]);
      slot_age[SLOT_RESTORE+c] = restore_age_r[c];

      slot_valid[SLOT_SNAPSHOT+c] = double_snapshot[c];
      slot_keep[SLOT_SNAPSHOT+c] = form_keep[c][FORM_SNAPSHOT];
    end

    for (int p = 0; p < LINK_PORTS; p++) begin
      slot_valid[SLOT_LINK+p] = i_link_valid[p];
      slot_keep[SLOT_LINK+p]  = !discarded_now[i_link_age[p]];
      slot_age[SLOT_LINK+p]   = i_link_age[p];
    end
  end

  assign kept = active ? slot_valid & slot_keep : '0;

  // Merge the kept ages into one reach vector
  // Bit j of the reach is set when some kept report names cycle r - j or
  // earlier, so the vector is a thermometer and its top bit gives C.
  always_comb begin
    early_reach = '0;
    early_reset = 1'b0;
    early_far = 1'b0;
    link_too_far = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (!late_slot(s)) begin
        for (int j = 0; j < REACH_W; j++) begin
          if (kept[s] && slot_age[s] >= AGE_W'(j)) early_reach[j] = 1'b1;
        end
        if (kept[s] && slot_age[s] > cycle_r) early_reset = 1'b1;
        if (kept[s] && slot_age[s] >= AGE_W'(WINDOW)) begin
          if (s >= SLOT_LINK) link_too_far = 1'b1;
          else early_far = 1'b1;
        end
      end
    end
  end

  // Pick each channel's late report
  always_comb begin
    late_reach = '0;
    late_reset = 1'b0;
    late_far   = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      for (int f = 0; f < FORMS; f++) begin
        if (form_select[c][f]) begin
          late_reach |= form_reach[c][f];
          late_reset |= form_reset[c][f];
          late_far |= form_far[c][f];
        end
      end
    end
  end

  assign reach = early_reach | late_reach;
  assign before_reset = early_reset || late_reset;
  assign local_too_far = early_far || late_far;
  assign any_kept = reach[0];
  assign oldest = reach & ~(reach >> 1);
  assign orphan = (kept[SLOT_STATE] || kept[SLOT_PARITY_STATE]) && state_orphan;

  // Encode the distance
  always_comb begin
    distance_nxt = '0;
    for (int j = 0; j < REACH_W; j++) distance_nxt |= oldest[j] ? DIST_W'(j + 1) : '0;
  end

  // Check the retry budget
  // The limit does not apply in the cycle after a deferral, whose verdict
  // either starts a new run or escalates, and a fence then starts the run.
  assign window_open = gap_r < GAP_W'(GAP_MAX);
  assign retry_exhausted = window_open && retry_count_r >= i_retry_limit && !deferred_r;
  assign retry = window_open && !fence;

  // Split the causes into those that voting mode can defer and the rest
  // A double of the channel that the verdict fences is dropped with the fence.
  // The cause still ranks every double, because it matters only when the
  // cycle escalates, and then no channel is fenced.
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      fence_mask[c] = verdict_valid && verdict_channel == chan_e'(c + 1);
    end
  end

  // Every age term here belongs to a kept report, so none needs any_kept.
  assign overflow = |i_overflow;
  assign store_any = |doubles;
  assign early_store = |(restore_double & ~fence_mask);
  assign late_store = |(i_store_double & ~fence_mask);
  assign store_fault = early_store || late_store;
  assign early_hard = i_data_fault || overflow || early_reset || early_far || link_too_far
      || orphan;
  assign late_hard = late_reset || late_far;
  assign hard_fault = early_hard || late_hard;
  assign soft_fault = store_fault || (any_kept && retry_exhausted);

  // Defer a retry-limit or stored-state escalation into a broadcast
  // A double of another channel found in the cycle after a deferral escalates
  // at once.
  assign defer = active && degrade_on && any_kept && soft_fault && !hard_fault;

  // Escalate a deferral without a verdict, and fence on a verdict
  // An escalation of the cycle after the deferral takes precedence.
  assign deferred_fail = deferred_r && !verdict_valid;
  assign deferred_escalate = active && deferred_fail && !hard_fault && !store_fault;
  assign fence_base = active && deferred_r && verdict_valid;

  // Find the reports of the other slots that would escalate
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_hard[s] = !late_slot(s) && slot_keep[s] &&
          (slot_age[s] > cycle_r || slot_age[s] >= AGE_W'(WINDOW));
    end
  end

  assign fence_early = i_data_fault || overflow || |(slot_valid & slot_hard) || orphan
      || early_store;

  // Take the channels' flags at the last gates of the fence
  // The fence falls only in the cycle after a deferral, where a double is no
  // report, so each channel's read and tag flags pick a result of flops alone.
  always_comb begin
    fence_late = 1'b0;
    for (int c = 0; c < CHANNELS; c++) begin
      fence_late |= i_store_double[c] && !fence_mask[c];
      fence_late |= i_store_report[c]
          && (i_store_tag[c] ? form_hard[c][FORM_TAG] : form_hard[c][FORM_READ]);
    end
  end

  assign fence = fence_base && !fence_early && !fence_late;

  // Decide between rollback and escalation
  assign escalate = active && (hard_fault || (soft_fault && !(degrade_on && any_kept))
      || deferred_fail);

  // Take the channels' late terms at the last gates of the broadcast
  // This is any_kept && !escalate, split into the terms known early in the
  // cycle and those of the covered-state flags.
  assign rollback_base = active && !deferred_fail && !early_hard;
  assign rollback_quiet = !retry_exhausted && !early_store;
  assign rollback_nxt = rollback_base && (early_reach[0] || late_reach[0]) && !late_hard
      && (degrade_on || (rollback_quiet && !late_store));

  // Rank the escalation causes
  always_comb begin
    if (overflow) escalate_cause = ESC_OVERFLOW;
    else if (i_data_fault) escalate_cause = ESC_DATA;
    else if (store_any) escalate_cause = ESC_STORE;
    else if (before_reset) escalate_cause = ESC_RESET;
    else if (local_too_far || orphan) escalate_cause = ESC_DISTANCE;
    else if (link_too_far) escalate_cause = ESC_LINK;
    else if (retry_exhausted) escalate_cause = ESC_RETRY;
    else if (deferred_r) escalate_cause = deferred_cause_r;
    else escalate_cause = ESC_NONE;
  end

  // Classify the escalation
  // The classifier registers the kept slots beside the decision and works on
  // them a cycle later, so it adds no logic before or after the decision. The
  // verdict on a deferral comes from that later cycle too.
  logic       [ CLASSES-1:0] class_kept;
  signature_t [ CLASSES-1:0] class_signature;
  logic       [CHANNELS-1:0] class_restore;
  signature_t                parity_signature;

  // Name the first parity check point with an error
  always_comb begin
    parity_signature = '{source: SIG_PARITY, location: '0};
    if (i_parity_tap1) begin
      parity_signature.location[10:8] = 3'd0;
    end else if (i_parity_tap2) begin
      parity_signature.location[10:8] = 3'd1;
    end else begin
      for (int operand = 2; operand >= 0; operand--) begin
        if (i_parity_state[operand] || |i_parity_output[operand]) begin
          parity_signature.location[10:8] = 3'(operand + 2);
          parity_signature.location[GROUP_COUNT-1:0] = {
            i_parity_output[operand], i_parity_state[operand]
          };
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      class_kept[c] = kept[SLOT_STORE+c] || kept[SLOT_RESTORE+c] || kept[SLOT_SNAPSHOT+c];
      class_signature[c] = i_store_signature[c];
      class_restore[c] = restore_double[c] && !i_store_double[c];
    end
    class_kept[CLASS_PARITY] = kept[SLOT_PARITY_STATE] || kept[SLOT_PARITY_OUTPUT]
        || kept[SLOT_TAP1] || kept[SLOT_TAP2];
    class_kept[CLASS_CMP] = kept[SLOT_STATE] || kept[SLOT_OUTPUT];
    class_kept[CLASS_TCM] = kept[SLOT_TCM];

    class_signature[CLASS_PARITY] = parity_signature;
    class_signature[CLASS_CMP] = '{source: SIG_CMP, location: SIG_LOCATION_W'(i_cmp_groups)};
    class_signature[CLASS_TCM] = '{source: SIG_TCM, location: SIG_LOCATION_W'(i_tcm_addr)};

    for (int p = 0; p < LINK_PORTS; p++) begin
      class_kept[CLASS_LINK+p] = kept[SLOT_LINK+p];
      class_signature[CLASS_LINK+p] = '{source: SIG_LINK, location: SIG_LOCATION_W'(p)};
    end
  end

  pml_fault_class #(
      .CHANNELS  (CHANNELS),
      .LINK_PORTS(LINK_PORTS)
  ) u_fault_class (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_kept             (class_kept),
      .i_signature        (class_signature),
      .i_restore_signature(class_restore),
      .i_store_double     (doubles),
      .i_repair_written   (i_repair_written),
      .i_broadcast        (rollback_nxt),
      .i_retry            (retry),
      .i_escalate         (escalate),
      .i_escalate_cause   (escalate_cause),
      .i_defer            (defer),
      .i_deferred_escalate(deferred_escalate),
      .i_fence            (fence),
      .i_odd_valid        (i_odd_valid),
      .i_odd_channel      (i_odd_channel),
      .o_verdict_valid    (verdict_valid),
      .o_verdict_channel  (verdict_channel),
      .o_cause            (o_record_cause),
      .o_signature        (o_escalate_signature),
      .o_suspect          (o_escalate_suspect),
      .o_permanent        (o_escalate_permanent),
      .o_degrade_valid    (o_degrade_valid),
      .o_degrade_channel  (o_degrade_channel),
      .o_degrade_cause    (o_degrade_cause),
      .o_degrade_signature(o_degrade_signature),
      .o_degraded         (o_degraded)
  );

  // Register the broadcast
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rollback_r <= 1'b0;
      distance_r <= '0;
      reach_r <= '0;
    end else begin
      rollback_r <= rollback_nxt;
      distance_r <= rollback_nxt ? distance_nxt : '0;
      reach_r <= rollback_nxt ? reach[WINDOW-1:0] : '0;
    end
  end

  // Age the discarded-cycle and restore maps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discarded_r <= '0;
      restored_r <= '0;
      restore_distance_r <= '0;
      lead_restrobe_r <= 1'b0;
    end else begin
      discarded_r <= discarded_now[MAP_DEPTH-1:0];
      restored_r <= {restored_now[MAP_DEPTH-1:1], rollback_r || i_lead_restrobe};
      restore_distance_r <= {distance_now[CMP_AGE-1:1], restore_distance_nxt};
      lead_restrobe_r <= i_lead_restrobe;
    end
  end

  // Follow the skews
  // The roles hold their skews through reset, so the register loads in reset
  // as well and gives s(r - 1) from cycle 0 on.
  always_ff @(posedge i_clk) begin
    skew_r <= i_skew;
  end

  // Register the restore-check ages and the targets that the broadcast undid
  // A restored snapshot's double names the target of the broadcast before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restrobe_r <= '0;
      restore_age_r <= '0;
      restore_undone_r <= '0;
      snapshot_age_r <= '0;
    end else begin
      restrobe_r <= i_restrobe;
      restore_age_r <= restore_age_nxt;
      for (int c = 0; c < CHANNELS; c++) begin
        restore_undone_r[c] <= rollback_r && AGE_W'(distance_r) + AGE_W'(1) >= restore_age_nxt[c];
      end
      snapshot_age_r <= AGE_W'(distance_r) + AGE_W'(1);
    end
  end

  // Count cycles since reset and since the last broadcast
  // The gap stands still while a link awaits the answer to a hub cut, because
  // the replay of a repeating fault waits for that answer too. A fence closes
  // the window and clears the count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
      gap_r   <= GAP_W'(GAP_MAX);
    end else begin
      if (cycle_r != AGE_W'(AGE_MAX)) cycle_r <= cycle_r + AGE_W'(1);
      if (rollback_nxt) gap_r <= '0;
      else if (fence) gap_r <= GAP_W'(GAP_MAX);
      else if (!i_link_wait && gap_r != GAP_W'(GAP_MAX)) gap_r <= gap_r + GAP_W'(1);
    end
  end

  // Count retries
  // A deferral at a limit of 15 would count to 16, so the count stops at 15.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_count_r <= '0;
    end else if (rollback_nxt) begin
      if (!retry) retry_count_r <= '0;
      else if (retry_count_r != '1) retry_count_r <= retry_count_r + RETRY_W'(1);
    end else if (!window_open || fence) begin
      retry_count_r <= '0;
    end
  end

  // Hold a deferred escalation for the verdict of the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deferred_r <= 1'b0;
      deferred_cause_r <= ESC_NONE;
    end else begin
      deferred_r <= defer;
      deferred_cause_r <= defer ? escalate_cause : ESC_NONE;
    end
  end

  // Enter and hold the safe state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      safe_r <= 1'b0;
      safe_request_r <= 1'b0;
      safe_elapsed_r <= TIMEOUT_W'(1);
      escalate_r <= 1'b0;
      escalate_cause_r <= ESC_NONE;
    end else begin
      safe_r <= safe_r || escalate;
      escalate_r <= escalate;
      if (escalate) escalate_cause_r <= escalate_cause;
      // Start the timer at 1 so that the request rises i_safe_timeout cycles
      // after the escalation pulse without waiting on the decision logic.
      if (!safe_r) safe_elapsed_r <= TIMEOUT_W'(1);
      else if (safe_elapsed_r != '1) safe_elapsed_r <= safe_elapsed_r + TIMEOUT_W'(1);
      if (safe_r && (i_egress_idle || safe_elapsed_r >= i_safe_timeout)) begin
        safe_request_r <= 1'b1;
      end
    end
  end

  // Drive the outputs
  assign o_rollback_valid = rollback_r;
  assign o_rollback_distance = distance_r;
  assign o_lead_stall = !i_rst_n || safe_r || i_lead_restrobe;
  assign o_fence_valid = fence;
  assign o_fence_channel = fence ? verdict_channel : CHAN_NONE;
  assign o_fence_target = verdict_channel;
  assign o_safe_state = safe_r;
  assign o_safe_request = safe_request_r;
  assign o_escalate_valid = escalate_r;
  assign o_escalate_cause = escalate_cause_r;
  assign o_retry_count = retry_count_r;

`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_distance_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_rollback_valid |-> o_rollback_distance >= DIST_W'(1)
          && o_rollback_distance <= DIST_W'(WINDOW))
  else $error("broadcast distance outside 1..WINDOW");

  a_store_tag_with_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (i_store_tag & ~i_store_report) == '0)
  else $error("tag flag without a covered-state report");

  a_safe_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_safe_state |=> o_safe_state)
  else $error("safe state left without reset");

  a_safe_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_safe_state |-> !o_rollback_valid && !o_fence_valid && o_lead_stall)
  else $error("broadcast, fence or running lead in the safe state");

  a_lead_runs_after_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_rollback_valid |=> !o_lead_stall || i_lead_restrobe || o_safe_state)
  else $error("lead stalled after a broadcast without a re-strobe");

  a_safe_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_safe_request |-> o_safe_state ##1 o_safe_request)
  else $error("safe-state request without the safe state or not held");

  a_escalate_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_escalate_valid |-> o_safe_state ##1 !o_escalate_valid)
  else $error("escalation is not a single pulse into the safe state");

  a_restrobe_after_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_lead_restrobe |-> $past(
      o_rollback_valid
  ) && !o_rollback_valid)
  else $error("lead re-strobe outside the cycle after a broadcast");

  a_restrobe_not_safe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_lead_restrobe |-> !o_safe_state || o_escalate_valid)
  else $error("lead re-strobe after the first cycle of the safe state");

  a_restrobe_stalls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_lead_restrobe |-> o_lead_stall)
  else $error("lead running in its re-strobe");

  a_channel_restrobe_after_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_restrobe != '0 |-> $past(
      o_rollback_valid
  ) && !o_rollback_valid)
  else $error("channel re-strobe outside the cycle after a broadcast");

  a_restore_fail_after_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_restore_fail != '0 |-> $past(
      o_rollback_valid, 2
  ) || $past(
      o_rollback_valid, 3
  ))
  else $error("restore-check report without a broadcast two or three cycles before");

  a_snapshot_double_after_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      double_snapshot != '0 |-> $past(
      o_rollback_valid
  ))
  else $error("restored snapshot's double without a broadcast in the cycle before");

  a_window_paused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_link_wait && !rollback_nxt && !fence |=> gap_r == $past(
      gap_r
  ))
  else $error("retry window advanced while a link awaits an answer");

  a_fence_in_deferral :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_fence_valid |-> o_rollback_valid && $past(
      i_voting && i_degrade_enable
  ) && o_fence_channel != CHAN_NONE)
  else $error("fence outside the broadcast of a deferral in voting mode");

  a_fence_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_degraded |-> !o_fence_valid)
  else $error("second fence after a degradation");

  a_fence_clears_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_fence_valid |=> o_retry_count == '0 && !o_safe_state && o_degrade_valid)
  else $error("fence did not clear the retry count or record the degradation");

  a_deferral_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      deferred_r |-> o_fence_valid || escalate)
  else $error("deferral neither fenced nor escalated");

  for (genvar c = 0; c < CHANNELS; c++) begin : g_channel_checks
    a_fenced_silent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
        i_skew[c] == SKEW_FENCED |-> !i_store_report[c] && !i_store_double[c]
        && !i_restore_fail[c] && !i_restrobe[c] && !i_overflow[c])
    else $error("report from fenced channel %0d", c);
  end
`endif

endmodule
