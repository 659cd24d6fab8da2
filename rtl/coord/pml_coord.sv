// Rollback coordinator

module pml_coord
  import pml_pkg::*;
#(
    parameter int WINDOW = 8,
    parameter int LINK_PORTS = 2,
    parameter int RETRY_LIMIT = 2,
    parameter int SAFE_TIMEOUT = 1024
) (
    input logic i_clk,
    input logic i_rst_n,

    // Error reports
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

    // Covered-state signatures, doubles and repairs of the lead and check channels
    input signature_t i_lead_store_signature,
    input signature_t i_check_store_signature,
    input logic       i_lead_store_double,
    input logic       i_check_store_double,
    input logic       i_lead_repair_written,
    input logic       i_check_repair_written,

    // Re-strobes of the lead and the check role in the cycle after a broadcast
    input logic i_restrobe,
    input logic i_check_restrobe,

    // Links awaiting the answer to a hub cut
    input logic i_link_wait,

    // Policy and egress status
    input logic [  RETRY_W-1:0] i_retry_limit,
    input logic [TIMEOUT_W-1:0] i_safe_timeout,
    input logic                 i_egress_idle,

    // Rollback commands and stalls
    output logic              o_rollback_valid,
    output logic [DIST_W-1:0] o_rollback_distance,
    output logic              o_chk_rollback_valid,
    output logic [DIST_W-1:0] o_chk_rollback_distance,
    output logic              o_pri_stall,
    output logic              o_chk_stall,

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
    output logic       o_escalate_permanent
);

  // Report slots: the two comparator reports, TCM, covered state, restore checks, then one a link
  localparam int SLOT_STATE = 0;
  localparam int SLOT_OUTPUT = 1;
  localparam int SLOT_TCM = 2;
  localparam int SLOT_PRI_STORE = 3;
  localparam int SLOT_CHK_STORE = 4;
  localparam int SLOT_LEAD_RESTORE = 5;
  localparam int SLOT_CHECK_RESTORE = 6;
  localparam int SLOT_LINK = 7;
  localparam int SLOTS = SLOT_LINK + LINK_PORTS;

  // Classifier slots
  localparam int CLASS_LEAD = 0;
  localparam int CLASS_CHECK = 1;
  localparam int CLASS_CMP = 2;
  localparam int CLASS_TCM = 3;
  localparam int CLASS_LINK = 4;
  localparam int CLASSES = CLASS_LINK + LINK_PORTS;

  // Covered-state report ages in the primary's timeline
  localparam int STORE_AGE = 1;
  localparam int CHK_STORE_AGE = STORE_AGE + 2;

  localparam int MAP_DEPTH = WINDOW + 4;
  localparam int AGE_MAX = 2 ** AGE_W - 1;
  localparam int REACH_W = 2 ** DIST_W - 1;
  localparam int GAP_MAX = WINDOW + 1;
  localparam int GAP_W = $clog2(GAP_MAX + 1);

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

  // Broadcast and history registers
  logic                                  rollback_r;
  logic      [   DIST_W-1:0]             distance_r;
  logic      [     WINDOW:1]             reach_r;
  logic                                  chk_rollback_r;
  logic      [   DIST_W-1:0]             chk_distance_r;
  logic      [  MAP_DEPTH:1]             discarded_r;
  logic      [  MAP_DEPTH:1]             restored_r;
  logic      [    CMP_AGE:1][DIST_W-1:0] restore_distance_r;
  logic      [          1:0]             restrobe_r;
  logic      [    AGE_W-1:0]             cycle_r;
  logic      [    GAP_W-1:0]             gap_r;
  logic      [  RETRY_W-1:0]             retry_count_r;
  logic      [          1:0]             hold_r;

  // Safe state registers
  logic                                  safe_r;
  logic                                  safe_request_r;
  logic      [TIMEOUT_W-1:0]             safe_elapsed_r;
  logic                                  escalate_r;
  escalate_e                             escalate_cause_r;

  // History seen from the report cycle
  logic      [    AGE_MAX:0]             discarded_now;
  logic      [    AGE_MAX:0]             restored_now;
  logic      [    CMP_AGE:0][DIST_W-1:0] distance_now;
  logic      [   DIST_W-1:0]             restore_distance_nxt;

  // Restored-state report
  logic                                  restore_seen;
  logic      [    AGE_W-1:0]             remap_age;
  logic                                  remap_undone;
  logic                                  state_keep;
  logic      [    AGE_W-1:0]             state_age;
  logic                                  state_orphan;

  // Restore-check reports
  logic                                  broadcast_last_cycle;
  logic                                  check_restrobe_r;
  logic      [    AGE_W-1:0]             lead_restore_age_nxt;
  logic      [    AGE_W-1:0]             check_restore_age_nxt;
  logic      [    AGE_W-1:0]             lead_restore_age_r;
  logic      [    AGE_W-1:0]             check_restore_age_r;
  logic                                  lead_restore_undone_r;
  logic                                  check_restore_undone_r;
  logic                                  lead_restore_keep;
  logic                                  check_restore_keep;

  // Report slots
  logic      [    SLOTS-1:0]             slot_valid;
  logic      [    SLOTS-1:0]             slot_keep;
  logic      [    SLOTS-1:0][ AGE_W-1:0] slot_age;
  logic      [    SLOTS-1:0]             kept;

  // Decision terms
  logic                                  active;
  logic      [  REACH_W-1:0]             reach;
  logic      [  REACH_W-1:0]             oldest;
  logic                                  any_kept;
  logic                                  before_reset;
  logic                                  pri_named_gone;
  logic                                  pri_own_gone;
  logic                                  chk_named_gone;
  logic                                  chk_own_gone;
  logic                                  local_too_far;
  logic                                  link_too_far;
  logic                                  retry;
  logic                                  retry_exhausted;
  logic                                  escalate;
  escalate_e                             escalate_cause;
  logic                                  rollback_nxt;
  logic      [   DIST_W-1:0]             distance_nxt;
  logic      [   DIST_W-1:0]             chk_distance_nxt;

  // Present the maps with the current broadcast and re-strobe included
  // The restore map takes a re-strobe only once registered. In its own cycle it
  // undoes exactly what its broadcast one cycle earlier undid, so the state
  // report's checks need no path from i_restrobe.
  always_comb begin
    discarded_now = '0;
    restored_now = '0;
    discarded_now[0] = rollback_r || i_restrobe;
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
  assign restore_distance_nxt = i_restrobe ? distance_now[1] + DIST_W'(1) : distance_r;

  // Retarget a state report on the first cycle after a restore
  // The state seen then was loaded from the snapshot of cycle k' - C', so the
  // suspect work is the cycle before the snapshot and the age grows by C' + 1.
  assign restore_seen = restored_now[CMP_AGE];
  assign remap_age = AGE_W'(distance_now[CMP_AGE]) + AGE_W'(CMP_AGE + 1);

  always_comb begin
    remap_undone = 1'b0;
    for (int j = 0; j < CMP_AGE; j++) begin
      if (restored_now[j] && AGE_W'(distance_now[j]) + AGE_W'(j) >= remap_age) begin
        remap_undone = 1'b1;
      end
    end
  end

  assign state_keep = restore_seen ? !remap_undone : !discarded_now[CMP_AGE];
  assign state_age = restore_seen ? remap_age : AGE_W'(CMP_AGE);
  assign state_orphan = restore_seen && restored_now[remap_age];

  // Age each channel's restore-check report from its own restore
  // A report leaves the channel two cycles after the restore it checks and
  // names its target k - C. After the channel's own re-strobe it names the
  // target of the broadcast three cycles back. The ages, and the drops by the
  // broadcast before the report, are registered a cycle ahead, so that the
  // decision sees only flops here.
  assign broadcast_last_cycle = restored_r[1] && !restrobe_r[0];

  assign lead_restore_age_nxt = broadcast_last_cycle ?
      AGE_W'(restore_distance_r[1]) + AGE_W'(2) : AGE_W'(restore_distance_r[2]) + AGE_W'(3);
  assign check_restore_age_nxt = (broadcast_last_cycle && !check_restrobe_r) ?
      AGE_W'(restore_distance_r[1]) + AGE_W'(2) : AGE_W'(restore_distance_r[2]) + AGE_W'(3);

  // Drop a report whose target a broadcast in this cycle or the one before undid
  assign lead_restore_keep = !lead_restore_undone_r &&
      !(rollback_r && AGE_W'(distance_r) >= lead_restore_age_r);
  assign check_restore_keep = !check_restore_undone_r &&
      !(rollback_r && AGE_W'(distance_r) >= check_restore_age_r);

  // Find tag reports about discarded cycles or cycles before reset
  assign pri_named_gone = discarded_now[STORE_AGE] || (AGE_W'(STORE_AGE) > cycle_r);
  assign pri_own_gone = discarded_now[STORE_AGE-1];
  assign chk_named_gone = discarded_now[CHK_STORE_AGE] || (AGE_W'(CHK_STORE_AGE) > cycle_r);
  assign chk_own_gone = discarded_now[CHK_STORE_AGE-1] || (AGE_W'(CHK_STORE_AGE - 1) > cycle_r);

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

    slot_valid[SLOT_TCM] = i_tcm_valid;
    slot_keep[SLOT_TCM] = !discarded_now[i_tcm_age];
    slot_age[SLOT_TCM] = i_tcm_age;

    // Move a tag report about a discarded cycle to the channel's own cycle
    // The reads of that cycle used the flipped tag too. It is dropped only
    // when that cycle is discarded as well, as in the checker's stalls.
    // Cycles before cycle 0 count as discarded here, because no work was
    // done in them and a tag can flip in the first cycle.
    slot_valid[SLOT_PRI_STORE] = i_pri_store_valid;
    slot_keep[SLOT_PRI_STORE] = i_pri_store_tag ? (!pri_named_gone || !pri_own_gone)
        : !discarded_now[STORE_AGE];
    slot_age[SLOT_PRI_STORE] = (pri_named_gone && i_pri_store_tag) ? AGE_W'(STORE_AGE - 1)
        : AGE_W'(STORE_AGE);

    slot_valid[SLOT_CHK_STORE] = i_chk_store_valid;
    slot_keep[SLOT_CHK_STORE] = i_chk_store_tag ? (!chk_named_gone || !chk_own_gone)
        : !discarded_now[CHK_STORE_AGE];
    slot_age[SLOT_CHK_STORE] = (chk_named_gone && i_chk_store_tag) ? AGE_W'(CHK_STORE_AGE - 1)
        : AGE_W'(CHK_STORE_AGE);

    slot_valid[SLOT_LEAD_RESTORE] = i_lead_restore_fail;
    slot_keep[SLOT_LEAD_RESTORE] = lead_restore_keep;
    slot_age[SLOT_LEAD_RESTORE] = lead_restore_age_r;

    slot_valid[SLOT_CHECK_RESTORE] = i_check_restore_fail;
    slot_keep[SLOT_CHECK_RESTORE] = check_restore_keep;
    slot_age[SLOT_CHECK_RESTORE] = check_restore_age_r;

    for (int p = 0; p < LINK_PORTS; p++) begin
      slot_valid[SLOT_LINK+p] = i_link_valid[p];
      slot_keep[SLOT_LINK+p]  = !discarded_now[i_link_age[p]];
      slot_age[SLOT_LINK+p]   = i_link_age[p];
    end
  end

  assign active = !safe_r;
  assign kept   = active ? slot_valid & slot_keep : '0;

  // Merge the kept ages into one reach vector
  // Bit j of the reach is set when some kept report names cycle r - j or
  // earlier, so the vector is a thermometer and its top bit gives C.
  always_comb begin
    reach = '0;
    before_reset = 1'b0;
    local_too_far = 1'b0;
    link_too_far = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int j = 0; j < REACH_W; j++) begin
        if (kept[s] && slot_age[s] >= AGE_W'(j)) reach[j] = 1'b1;
      end
      if (kept[s] && slot_age[s] > cycle_r) before_reset = 1'b1;
      if (kept[s] && slot_age[s] >= AGE_W'(WINDOW)) begin
        if (s >= SLOT_LINK) link_too_far = 1'b1;
        else local_too_far = 1'b1;
      end
    end
  end

  assign any_kept = reach[0];
  assign oldest   = reach & ~(reach >> 1);

  // Encode the distance for both channels
  always_comb begin
    distance_nxt = '0;
    chk_distance_nxt = '0;
    for (int j = 0; j < REACH_W; j++) begin
      distance_nxt |= oldest[j] ? DIST_W'(j + 1) : '0;
      if (j >= 1) chk_distance_nxt |= oldest[j] ? DIST_W'(j - 1) : '0;
    end
  end

  // Check the retry budget
  assign retry = gap_r < GAP_W'(GAP_MAX);
  assign retry_exhausted = retry && retry_count_r >= i_retry_limit;

  // Decide between rollback and escalation
  assign escalate = active && (i_overflow || i_data_fault || i_store_fault || (any_kept && (
      before_reset || local_too_far || link_too_far || (kept[SLOT_STATE] && state_orphan)
      || retry_exhausted)));
  assign rollback_nxt = any_kept && !escalate;

  // Rank the escalation causes
  always_comb begin
    if (i_overflow) escalate_cause = ESC_OVERFLOW;
    else if (i_data_fault) escalate_cause = ESC_DATA;
    else if (i_store_fault) escalate_cause = ESC_STORE;
    else if (before_reset) escalate_cause = ESC_RESET;
    else if (local_too_far || (kept[SLOT_STATE] && state_orphan)) escalate_cause = ESC_DISTANCE;
    else if (link_too_far) escalate_cause = ESC_LINK;
    else if (retry_exhausted) escalate_cause = ESC_RETRY;
    else escalate_cause = ESC_NONE;
  end

  // Classify the escalation
  // The classifier registers the kept slots beside the decision and works on
  // them a cycle later, so it adds no logic before or after the decision.
  logic       [CLASSES-1:0] class_kept;
  signature_t [CLASSES-1:0] class_signature;

  always_comb begin
    class_kept[CLASS_LEAD] = kept[SLOT_PRI_STORE] || kept[SLOT_LEAD_RESTORE];
    class_kept[CLASS_CHECK] = kept[SLOT_CHK_STORE] || kept[SLOT_CHECK_RESTORE];
    class_kept[CLASS_CMP] = kept[SLOT_STATE] || kept[SLOT_OUTPUT];
    class_kept[CLASS_TCM] = kept[SLOT_TCM];

    class_signature[CLASS_LEAD] = i_lead_store_signature;
    class_signature[CLASS_CHECK] = i_check_store_signature;
    class_signature[CLASS_CMP] = '{source: SIG_CMP, location: SIG_LOCATION_W'(i_cmp_groups)};
    class_signature[CLASS_TCM] = '{source: SIG_TCM, location: SIG_LOCATION_W'(i_tcm_addr)};

    for (int p = 0; p < LINK_PORTS; p++) begin
      class_kept[CLASS_LINK+p] = kept[SLOT_LINK+p];
      class_signature[CLASS_LINK+p] = '{source: SIG_LINK, location: SIG_LOCATION_W'(p)};
    end
  end

  pml_fault_class #(
      .LINK_PORTS(LINK_PORTS)
  ) u_fault_class (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_kept          (class_kept),
      .i_signature     (class_signature),
      .i_store_double  ({i_check_store_double, i_lead_store_double}),
      .i_repair_written({i_check_repair_written, i_lead_repair_written}),
      .i_broadcast     (rollback_nxt),
      .i_retry         (retry),
      .i_escalate      (escalate),
      .i_escalate_cause(escalate_cause),
      .o_cause         (o_record_cause),
      .o_signature     (o_escalate_signature),
      .o_suspect       (o_escalate_suspect),
      .o_permanent     (o_escalate_permanent)
  );

  // Register the broadcast
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rollback_r <= 1'b0;
      distance_r <= '0;
      reach_r <= '0;
      chk_rollback_r <= 1'b0;
      chk_distance_r <= '0;
    end else begin
      rollback_r <= rollback_nxt;
      distance_r <= rollback_nxt ? distance_nxt : '0;
      reach_r <= rollback_nxt ? reach[WINDOW-1:0] : '0;
      chk_rollback_r <= rollback_nxt && reach[1];
      chk_distance_r <= rollback_nxt && reach[1] ? chk_distance_nxt : '0;
    end
  end

  // Age the discarded-cycle and restore maps
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discarded_r <= '0;
      restored_r <= '0;
      restore_distance_r <= '0;
    end else begin
      discarded_r <= discarded_now[MAP_DEPTH-1:0];
      restored_r <= {restored_now[MAP_DEPTH-1:1], rollback_r || i_restrobe};
      restore_distance_r <= {distance_now[CMP_AGE-1:1], restore_distance_nxt};
    end
  end

  // Register the restore-check ages and the targets that the broadcast undid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_restrobe_r <= 1'b0;
      lead_restore_age_r <= '0;
      check_restore_age_r <= '0;
      lead_restore_undone_r <= 1'b0;
      check_restore_undone_r <= 1'b0;
    end else begin
      check_restrobe_r <= i_check_restrobe;
      lead_restore_age_r <= lead_restore_age_nxt;
      check_restore_age_r <= check_restore_age_nxt;
      lead_restore_undone_r <= rollback_r && AGE_W'(distance_r) + AGE_W'(1) >= lead_restore_age_nxt;
      check_restore_undone_r <= rollback_r &&
          AGE_W'(distance_r) + AGE_W'(1) >= check_restore_age_nxt;
    end
  end

  // Count cycles since reset and since the last broadcast
  // The gap stands still while a link awaits the answer to a hub cut, because
  // the replay of a repeating fault waits for that answer too.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
      gap_r   <= GAP_W'(GAP_MAX);
    end else begin
      if (cycle_r != AGE_W'(AGE_MAX)) cycle_r <= cycle_r + AGE_W'(1);
      if (rollback_nxt) gap_r <= '0;
      else if (!i_link_wait && gap_r != GAP_W'(GAP_MAX)) gap_r <= gap_r + GAP_W'(1);
    end
  end

  // Count retries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_count_r <= '0;
    end else if (rollback_nxt) begin
      retry_count_r <= retry ? retry_count_r + RETRY_W'(1) : '0;
    end else if (!retry) begin
      retry_count_r <= '0;
    end
  end

  // Hold the checker for two cycles after reset and after each broadcast
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) hold_r <= 2'b11;
    else hold_r <= {hold_r[0], rollback_r};
  end

  // Hold the checker one cycle more after a re-strobe to keep the skew
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) restrobe_r <= '0;
    else restrobe_r <= {restrobe_r[0], i_restrobe};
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
  assign o_chk_rollback_valid = chk_rollback_r;
  assign o_chk_rollback_distance = chk_distance_r;
  assign o_pri_stall = !i_rst_n || safe_r || i_restrobe;
  assign o_chk_stall = !i_rst_n || safe_r || |hold_r || restrobe_r[1];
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

  a_checker_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_chk_rollback_valid == (o_rollback_valid && o_rollback_distance >= DIST_W'(2)))
  else $error("checker command does not follow the primary broadcast");

  a_checker_distance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_chk_rollback_valid |-> o_chk_rollback_distance == o_rollback_distance - DIST_W'(2))
  else $error("checker distance is not C - 2");

  a_checker_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_rollback_valid |=> o_chk_stall ##1 o_chk_stall)
  else $error("checker not stalled after a broadcast");

  a_store_tag_with_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      (!i_pri_store_tag || i_pri_store_valid) && (!i_chk_store_tag || i_chk_store_valid))
  else $error("tag flag without a covered-state report");

  a_safe_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_safe_state |=> o_safe_state)
  else $error("safe state left without reset");

  a_safe_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_safe_state |-> !o_rollback_valid && o_pri_stall && o_chk_stall)
  else $error("broadcast or running channel in the safe state");

  a_safe_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_safe_request |-> o_safe_state ##1 o_safe_request)
  else $error("safe-state request without the safe state or not held");

  a_escalate_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_escalate_valid |-> o_safe_state ##1 !o_escalate_valid)
  else $error("escalation is not a single pulse into the safe state");

  a_restrobe_after_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_restrobe |-> $past(
      o_rollback_valid
  ) && !o_rollback_valid)
  else $error("re-strobe outside the cycle after a broadcast");

  a_restrobe_not_safe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_restrobe |-> !o_safe_state || o_escalate_valid)
  else $error("re-strobe after the first cycle of the safe state");

  a_restrobe_stalls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_restrobe |-> o_pri_stall && o_chk_stall ##1 o_chk_stall ##1 o_chk_stall)
  else $error("primary running in a re-strobe or checker not stalled for three cycles");

  a_check_restrobe_after_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_check_restrobe |-> $past(
      o_chk_rollback_valid && o_chk_rollback_distance != '0
  ) && !o_chk_rollback_valid)
  else $error("check-role re-strobe outside the cycle after a restore of its own");

  a_restore_fail_after_restore :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_lead_restore_fail || i_check_restore_fail |-> $past(
      o_rollback_valid, 2
  ) || $past(
      o_rollback_valid, 3
  ))
  else $error("restore-check report without a broadcast two or three cycles before");

  a_window_paused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_link_wait && !rollback_nxt |=> gap_r == $past(
      gap_r
  ))
  else $error("retry window advanced while a link awaits an answer");
`endif

endmodule
