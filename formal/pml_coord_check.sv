// Rollback coordinator properties

module pml_coord_check
  import pml_pkg::*;
#(
    parameter int CHANNELS = 2,
    parameter int WINDOW = 8,
    parameter int LINK_PORTS = 2,
    localparam int TIMEOUT_W = 16,
    localparam int ELAPSED_W = TIMEOUT_W + 1,
    localparam int COUNTED_W = $clog2(WINDOW + 2)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [TIMEOUT_W-1:0] i_safe_timeout,
    input logic                 i_egress_idle,
    input logic                 i_link_wait,
    input logic                 i_lead_restrobe,
    input logic                 i_voting,
    input logic                 i_degrade_enable,

    input logic [CHANNELS-1:0][SKEW_CODE_W-1:0] i_skew,

    input logic                                   i_cmp_state_valid,
    input logic                                   i_cmp_output_valid,
    input logic                                   i_parity_tap1,
    input logic                                   i_parity_tap2,
    input logic [           2:0]                  i_parity_state,
    input logic [           2:0][GROUP_COUNT-1:1] i_parity_output,
    input logic                                   i_tcm_valid,
    input logic [LINK_PORTS-1:0]                  i_link_valid,
    input logic                                   i_data_fault,

    input logic   [CHANNELS-1:0] i_store_report,
    input logic   [CHANNELS-1:0] i_store_tag,
    input logic   [CHANNELS-1:0] i_store_double,
    input store_e [CHANNELS-1:0] i_store_where,
    input logic   [CHANNELS-1:0] i_restore_fail,
    input logic   [CHANNELS-1:0] i_restrobe,
    input logic   [CHANNELS-1:0] i_overflow,

    input logic                     o_rollback_valid,
    input logic       [ DIST_W-1:0] o_rollback_distance,
    input logic                     o_lead_stall,
    input logic                     o_fence_valid,
    input chan_e                    o_fence_channel,
    input logic                     o_safe_state,
    input logic                     o_safe_request,
    input logic       [RETRY_W-1:0] o_retry_count,
    input logic                     o_escalate_valid,
    input escalate_e                o_escalate_cause,
    input escalate_e                o_record_cause,
    input signature_t               o_escalate_signature,
    input suspect_e                 o_escalate_suspect,
    input logic                     o_escalate_permanent,
    input logic                     o_degrade_valid,
    input chan_e                    o_degrade_channel,
    input escalate_e                o_degrade_cause,
    input signature_t               o_degrade_signature,
    input logic                     o_degraded,

    input logic [TIMEOUT_W-1:0] safe_elapsed_r,
    input logic                 deferred_r
);

  logic                                   first_r = 1'b1;
  logic  [          2:1]                  broadcast_r;
  logic  [          3:1]                  restrobe_r;
  logic  [          3:1][     DIST_W-1:0] distance_r;
  logic  [          1:0]                  cycle_r;
  logic  [ CHANNELS-1:0][SKEW_CODE_W-1:0] skew_r;
  logic  [          3:0]                  discarded;
  logic  [          3:0]                  gone;
  logic                                   others_quiet;
  logic                                   store_alone;
  logic  [ CHANNELS-1:0]                  store_one;
  logic  [ CHANNELS-1:0]                  store_kept;
  logic  [ CHANNELS-1:0]                  store_early;
  logic  [ CHANNELS-1:0][            1:0] named_age;
  logic  [ CHANNELS-1:0][            1:0] own_age;
  logic  [   DIST_W-1:0]                  store_distance;
  logic                                   store_kept_r;
  logic                                   store_dropped_r;
  logic                                   store_reset_r;
  logic  [   DIST_W-1:0]                  store_distance_r;
  logic                                   safe_r;
  logic                                   safe_idle_r;
  logic  [TIMEOUT_W-1:0]                  timeout_r;
  logic  [ELAPSED_W-1:0]                  elapsed_r;
  logic  [ELAPSED_W-1:0]                  bound;
  logic  [ELAPSED_W-1:0]                  timer;
  logic  [COUNTED_W-1:0]                  counted_r;
  logic                                   window_open;
  logic                                   open_r;
  logic  [  RETRY_W-1:0]                  count_r;
  logic  [  RETRY_W-1:0]                  count_next;
  logic                                   live_r;
  logic                                   restore_alone;
  logic  [     DIST_W:0]                  restore_distance;
  logic                                   restore_undone;
  logic                                   restore_kept_r;
  logic                                   restore_dropped_r;
  logic  [     DIST_W:0]                  restore_distance_r;
  logic  [ CHANNELS-1:0]                  restore_one_r;
  logic                                   restore_as_double;
  logic                                   restore_defer_r;
  logic  [ CHANNELS-1:0]                  restore_defer_one_r;
  logic                                   quiet_but_doubles;
  logic                                   double_alone;
  logic  [ CHANNELS-1:0]                  double_one_r;
  logic                                   double_own;
  logic                                   double_other;
  logic                                   double_other_r;
  chan_e                                  double_channel;
  chan_e                                  restore_channel;
  logic  [    SIG_W+6:0]                  record;
  logic  [    SIG_W+6:0]                  record_r;
  logic                                   escalated_r;
  logic                                   deferred_k_r;
  logic                                   fence_r;
  chan_e                                  fence_channel_r;
  logic                                   voting_r;
  logic                                   enable_r;
  logic  [    SIG_W+4:0]                  degrade_record;
  logic  [    SIG_W+4:0]                  degrade_record_r;
  logic                                   degraded_r;

  // Remember the last broadcasts and the time in the safe state
  always_ff @(posedge i_clk) begin
    first_r   <= 1'b0;
    timeout_r <= i_safe_timeout;
    skew_r    <= i_skew;
    voting_r  <= i_voting;
    enable_r  <= i_degrade_enable;
    if (!i_rst_n) begin
      cycle_r     <= '0;
      broadcast_r <= '0;
      restrobe_r  <= '0;
      distance_r  <= '0;
      safe_r      <= 1'b0;
      safe_idle_r <= 1'b0;
      elapsed_r   <= '0;
    end else begin
      if (cycle_r != 2'd3) cycle_r <= cycle_r + 2'd1;
      broadcast_r <= {broadcast_r[1], o_rollback_valid};
      restrobe_r  <= {restrobe_r[2:1], i_lead_restrobe};
      distance_r  <= {distance_r[2:1], o_rollback_valid ? o_rollback_distance : DIST_W'(0)};
      safe_r      <= o_safe_state;
      safe_idle_r <= o_safe_state & i_egress_idle;
      if (o_safe_state && elapsed_r != '1) elapsed_r <= elapsed_r + ELAPSED_W'(1);
    end
  end

  // Mark the discarded cycles r - a for a up to 3
  // A broadcast in r - j with distance C discards r - j - C to r - j, and a
  // re-strobe or a lead void discards its own cycle.
  always_comb begin
    for (int a = 0; a <= 3; a++) begin
      discarded[a] = (a == 0) ? i_lead_restrobe : restrobe_r[a];
      if (o_rollback_valid && 32'(o_rollback_distance) >= a) discarded[a] = 1'b1;
      for (int j = 1; j <= a; j++) begin
        if (distance_r[j] != '0 && 32'(distance_r[j]) >= a - j) discarded[a] = 1'b1;
      end
    end
  end

  // Mark for tag reports the cycles that are discarded or before cycle 0
  always_comb begin
    for (int a = 0; a <= 3; a++) gone[a] = discarded[a] || 32'(cycle_r) < a;
  end

  // Follow one covered-state report of one channel that comes alone
  // The read names the lead's cycle r - 1 - s(r - 1), and a tag report about a
  // gone cycle the channel's own cycle r - s(r), unless that cycle is gone as
  // well. A read report about a cycle before cycle 0 is kept and escalates, so
  // it is followed by a property of its own.
  assign quiet_but_doubles = !o_safe_state && !i_cmp_state_valid && !i_cmp_output_valid
      && !i_tcm_valid && i_link_valid == '0 && !i_parity_tap1 && !i_parity_tap2
      && i_parity_state == '0 && i_parity_output == '0 && i_overflow == '0 && !i_data_fault;
  assign others_quiet = quiet_but_doubles && i_store_double == '0;
  assign store_alone = others_quiet && i_restore_fail == '0 && i_store_report != '0
      && (i_store_report & (i_store_report - 1'b1)) == '0;

  always_comb begin
    store_distance = '0;
    for (int c = 0; c < CHANNELS; c++) begin
      named_age[c] = 2'(skew_r[c]) + 2'd1;
      own_age[c] = 2'(i_skew[c]);
      store_one[c] = store_alone && i_store_report[c];
      store_kept[c] = i_store_tag[c] ? !gone[named_age[c]] || !gone[own_age[c]]
          : !discarded[named_age[c]];
      store_early[c] = !i_store_tag[c] && cycle_r < named_age[c];
      if (store_one[c]) begin
        store_distance = (i_store_tag[c] && gone[named_age[c]]) ? DIST_W'(own_age[c]) + DIST_W'(1)
            : DIST_W'(named_age[c]) + DIST_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_kept_r     <= 1'b0;
      store_dropped_r  <= 1'b0;
      store_reset_r    <= 1'b0;
      store_distance_r <= '0;
    end else begin
      store_kept_r     <= |(store_one & store_kept & ~store_early);
      store_dropped_r  <= |(store_one & ~store_kept);
      store_reset_r    <= |(store_one & store_kept & store_early);
      store_distance_r <= store_distance;
    end
  end

  // Follow one channel's restore-check report that comes alone
  // It names the target of the broadcast two cycles back, or of the broadcast
  // three cycles back when the channel re-strobed in between. A broadcast in
  // the report cycle or the one before that reaches the target drops it.
  assign restore_alone = others_quiet && i_store_report == '0 && i_restore_fail != '0
      && (i_restore_fail & (i_restore_fail - 1'b1)) == '0;
  assign restore_distance = (distance_r[2] != '0) ? (DIST_W + 1)'(distance_r[2]) + 3'd3
      : (DIST_W + 1)'(distance_r[3]) + 3'd4;
  assign restore_undone = (o_rollback_valid
      && (DIST_W + 1)'(o_rollback_distance) + 1'b1 >= restore_distance)
      || (distance_r[1] != '0 && (DIST_W + 1)'(distance_r[1]) + 2'd2 >= restore_distance);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restore_kept_r     <= 1'b0;
      restore_dropped_r  <= 1'b0;
      restore_distance_r <= '0;
      restore_one_r      <= '0;
    end else begin
      restore_kept_r     <= restore_alone && !restore_undone;
      restore_dropped_r  <= restore_alone && restore_undone;
      restore_distance_r <= restore_distance;
      restore_one_r      <= i_restore_fail;
    end
  end

  // Count a kept restore check of one channel alone as a double in voting mode
  // Outside the cycle after a deferral it defers, and the verdict that follows
  // names its channel.
  assign restore_as_double = CHANNELS == 3 && restore_kept_r && voting_r && enable_r;

  always_comb begin
    restore_channel = CHAN_NONE;
    double_channel  = CHAN_NONE;
    for (int c = 0; c < CHANNELS; c++) begin
      if (restore_defer_one_r[c]) restore_channel = chan_e'(c + 1);
      if (double_one_r[c]) double_channel = chan_e'(c + 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restore_defer_r     <= 1'b0;
      restore_defer_one_r <= '0;
    end else begin
      restore_defer_r     <= restore_as_double && !deferred_k_r && o_rollback_valid;
      restore_defer_one_r <= restore_one_r;
    end
  end

  // Follow a double of one channel alone into the cycle after its deferral
  // There a double of the same channel is dropped with the fence, and one of
  // another channel escalates with cause 7.
  assign double_alone = quiet_but_doubles && i_store_report == '0 && i_restore_fail == '0
      && i_store_double != '0 && (i_store_double & (i_store_double - 1'b1)) == '0 && !deferred_r;
  assign double_own = double_one_r != '0 && deferred_r && quiet_but_doubles
      && i_store_report == '0 && i_restore_fail == '0 && (i_store_double & ~double_one_r) == '0;
  assign double_other = double_one_r != '0 && deferred_r && quiet_but_doubles
      && (i_store_double & ~double_one_r) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      double_one_r   <= '0;
      double_other_r <= 1'b0;
    end else begin
      double_one_r   <= double_alone ? i_store_double : '0;
      double_other_r <= double_other;
    end
  end

  // Keep the escalation and degradation records of the last cycle
  assign record = {o_record_cause, o_escalate_permanent, o_escalate_suspect, o_escalate_signature};
  assign degrade_record = {o_degrade_channel, o_degrade_cause, o_degrade_signature};

  always_ff @(posedge i_clk) begin
    record_r <= record;
    degrade_record_r <= degrade_record;
    if (!i_rst_n) begin
      escalated_r <= 1'b0;
      deferred_k_r <= 1'b0;
      fence_r <= 1'b0;
      fence_channel_r <= CHAN_NONE;
      degraded_r <= 1'b0;
    end else begin
      escalated_r <= o_escalate_valid;
      deferred_k_r <= deferred_r;
      fence_r <= o_fence_valid;
      fence_channel_r <= o_fence_channel;
      degraded_r <= o_degraded;
    end
  end

  // Count the cycles without a link wait since the last broadcast
  // A fence closes the window.
  assign window_open = (o_rollback_valid || counted_r < COUNTED_W'(WINDOW + 1)) && !o_fence_valid;

  always_ff @(posedge i_clk) begin
    open_r  <= window_open;
    count_r <= o_retry_count;
    if (!i_rst_n) begin
      counted_r <= COUNTED_W'(WINDOW + 1);
      live_r    <= 1'b0;
    end else begin
      live_r <= 1'b1;
      if (o_fence_valid) counted_r <= COUNTED_W'(WINDOW + 1);
      else if (o_rollback_valid) counted_r <= COUNTED_W'(!i_link_wait);
      else if (!i_link_wait && counted_r < COUNTED_W'(WINDOW + 1)) counted_r <= counted_r + 1'b1;
    end
  end

  // Step the retry count, which stops at its top value
  assign count_next = (count_r == '1) ? count_r : count_r + 1'b1;

  // Set the request deadline, never before the cycle after the first
  // safe-state cycle
  assign bound = (i_safe_timeout == '0) ? ELAPSED_W'(1) : ELAPSED_W'(i_safe_timeout);

  // Predict the escalation timer, which saturates one count early
  assign timer = (elapsed_r >= ELAPSED_W'({TIMEOUT_W{1'b1}})) ? ELAPSED_W'({TIMEOUT_W{1'b1}})
      : elapsed_r + ELAPSED_W'(1);

`ifdef FORMAL
  // Keep the time-out register unchanged in the safe state
  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (safe_r && i_rst_n) assume (i_safe_timeout == timeout_r);
  end

  // Re-strobe only in the cycle after a broadcast and never beside one
  // Restore checks come two or three cycles after a broadcast, and a restored
  // snapshot's double in the cycle after.
  always_comb begin
    if (i_rst_n && (i_lead_restrobe || i_restrobe != '0)) begin
      assume (broadcast_r[1] && !o_rollback_valid);
    end
    if (i_rst_n && i_restore_fail != '0) assume (distance_r[2] != '0 || distance_r[3] != '0);
    for (int c = 0; c < CHANNELS; c++) begin
      if (i_rst_n && i_store_double[c] && i_store_where[c] == STORE_SNAPSHOT) begin
        assume (broadcast_r[1]);
      end
    end
  end

  // Keep a fenced channel fenced and silent, and voting mode off after a fence
  always_comb begin
    for (int c = 0; c < CHANNELS; c++) begin
      if (i_rst_n && skew_r[c] == SKEW_FENCED) assume (i_skew[c] == SKEW_FENCED);
      if (i_skew[c] == SKEW_FENCED) begin
        assume (!i_store_report[c] && !i_store_double[c] && !i_restore_fail[c] && !i_restrobe[c]
            && !i_overflow[c]);
      end
    end
    if (i_rst_n && (fence_r || degraded_r)) assume (!i_voting);
  end

  a_distance_range :
  assert property (@(posedge i_clk)
      !i_rst_n || !o_rollback_valid || (o_rollback_distance >= 1
      && 32'(o_rollback_distance) <= WINDOW));
  a_safe_quiet :
  assert property (@(posedge i_clk)
      !i_rst_n || !o_safe_state || (!o_rollback_valid && !o_fence_valid && o_lead_stall));
  a_safe_sticky :
  assert property (@(posedge i_clk) !i_rst_n || !safe_r || o_safe_state);
  a_lead_stall :
  assert property (@(posedge i_clk) !i_rst_n || o_lead_stall == (o_safe_state || i_lead_restrobe));
  a_restrobe_safe :
  assert property (@(posedge i_clk)
      !i_rst_n || !i_lead_restrobe || !o_safe_state || o_escalate_valid);
  a_request_in_safe :
  assert property (@(posedge i_clk) !i_rst_n || !o_safe_request || o_safe_state);
  a_request_when_idle :
  assert property (@(posedge i_clk) !i_rst_n || !safe_idle_r || o_safe_request);
  a_request_by_timeout :
  assert property (@(posedge i_clk) !i_rst_n || !o_safe_state || elapsed_r < bound || o_safe_request);
  a_timer_match :
  assert property (@(posedge i_clk) !i_rst_n || ELAPSED_W'(safe_elapsed_r) == (o_safe_state ? timer : 1)
      && (o_safe_state || elapsed_r == '0));
  a_retry_step :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || !o_rollback_valid
      || o_retry_count == (open_r ? count_next : '0));
  a_retry_held :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || o_rollback_valid
      || o_retry_count == (open_r ? count_r : '0));
  a_store_kept :
  assert property (@(posedge i_clk) !i_rst_n || !store_kept_r
      || (o_escalate_valid && (o_escalate_cause == ESC_RETRY
      || (deferred_k_r && o_escalate_cause == ESC_STORE)))
      || (o_rollback_valid && o_rollback_distance == store_distance_r));
  a_store_dropped :
  assert property (@(posedge i_clk) !i_rst_n || !store_dropped_r
      || (!o_rollback_valid && (!o_escalate_valid || deferred_k_r)));
  a_restore_kept :
  assert property (@(posedge i_clk) !i_rst_n || !restore_kept_r || o_escalate_valid
      || (o_rollback_valid && (DIST_W + 1)'(o_rollback_distance) == restore_distance_r)
      || (restore_as_double && deferred_k_r && fence_r));
  a_restore_escalates :
  assert property (@(posedge i_clk) !i_rst_n || !restore_kept_r
      || 32'(restore_distance_r) <= WINDOW || o_escalate_valid
      || (restore_as_double && deferred_k_r && fence_r));
  a_restore_double_cause :
  assert property (@(posedge i_clk) !i_rst_n || !restore_as_double || !o_escalate_valid
      || o_escalate_cause == ESC_STORE);
  a_restore_double_defers :
  assert property (@(posedge i_clk) !i_rst_n || !restore_as_double || deferred_k_r
      || o_escalate_valid || deferred_r);
  a_restore_double_fences :
  assert property (@(posedge i_clk) !i_rst_n || !restore_defer_r || o_escalate_valid
      || (fence_r && fence_channel_r == restore_channel));
  a_double_dropped_in_k :
  assert property (@(posedge i_clk) !i_rst_n || !double_own
      || (o_fence_valid && o_fence_channel == double_channel));
  a_double_other_in_k :
  assert property (@(posedge i_clk) !i_rst_n || !double_other || !o_fence_valid);
  a_double_other_escalates :
  assert property (@(posedge i_clk) !i_rst_n || !double_other_r
      || (o_escalate_valid && o_escalate_cause == ESC_STORE));
  a_restore_dropped :
  assert property (@(posedge i_clk) !i_rst_n || !restore_dropped_r
      || (!o_rollback_valid && (!o_escalate_valid || deferred_k_r)));
  a_record_quiet :
  assert property (@(posedge i_clk) !i_rst_n || (o_safe_state && !o_escalate_valid) || record == '0);
  a_record_held :
  assert property (@(posedge i_clk) !i_rst_n || !safe_r || escalated_r || record == record_r);
  a_record_cause :
  assert property (@(posedge i_clk) !i_rst_n || !escalated_r || o_record_cause == o_escalate_cause);
  a_permanent_retry :
  assert property (@(posedge i_clk) !i_rst_n || !o_escalate_permanent || o_record_cause == ESC_RETRY);
  a_store_reset :
  assert property (@(posedge i_clk) !i_rst_n || !store_reset_r
      || (!o_rollback_valid && o_escalate_valid && o_escalate_cause == ESC_RESET));
  a_deferral_voting :
  assert property (@(posedge i_clk) !i_rst_n || !deferred_r
      || (CHANNELS == 3 && voting_r && enable_r && o_rollback_valid));
  a_fence_deferral :
  assert property (@(posedge i_clk) !i_rst_n || !o_fence_valid
      || (deferred_r && o_rollback_valid && !o_safe_state && o_fence_channel != CHAN_NONE
      && 32'(o_fence_channel) <= CHANNELS));
  a_deferral_decided :
  assert property (@(posedge i_clk) !i_rst_n || !deferred_k_r || (fence_r != o_escalate_valid));
  a_deferral_no_broadcast :
  assert property (@(posedge i_clk) !i_rst_n || !deferred_k_r || fence_r || !o_rollback_valid);
  a_fence_once :
  assert property (@(posedge i_clk) !i_rst_n || !o_degraded || !o_fence_valid);
  a_fence_run :
  assert property (@(posedge i_clk) !i_rst_n || !fence_r
      || (o_degrade_valid && o_degraded && o_degrade_channel == fence_channel_r
      && o_retry_count == '0 && !o_safe_state));
  a_degrade_pulse :
  assert property (@(posedge i_clk) !i_rst_n || !live_r || o_degrade_valid == fence_r);
  a_degrade_record :
  assert property (@(posedge i_clk) !i_rst_n || (o_degraded
      ? (o_degrade_cause == ESC_RETRY || o_degrade_cause == ESC_STORE)
      : degrade_record == '0));
  a_degrade_held :
  assert property (@(posedge i_clk) !i_rst_n || !degraded_r || degrade_record == degrade_record_r);
`else
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_distance_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_rollback_valid |-> o_rollback_distance >= 1 && 32'(o_rollback_distance) <= WINDOW)
  else $error("broadcast distance %0d outside 1 to %0d", o_rollback_distance, WINDOW);

  a_safe_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_safe_state |-> !o_rollback_valid && !o_fence_valid && o_lead_stall)
  else $error("broadcast, fence or running lead in the safe state");

  a_safe_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_safe_state |=> o_safe_state)
  else $error("safe state left without reset");

  a_lead_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_lead_stall == (o_safe_state || i_lead_restrobe))
  else $error("lead stall %0d outside the safe state and the re-strobes", o_lead_stall);

  a_restrobe_safe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_lead_restrobe && o_safe_state |-> o_escalate_valid)
  else $error("re-strobe after the first cycle of the safe state");

  a_request_in_safe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_safe_request |-> o_safe_state)
  else $error("safe-state request outside the safe state");

  a_request_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_safe_state && i_egress_idle |=> o_safe_request)
  else $error("no safe-state request one cycle after an idle egress");

  a_request_by_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_safe_state && elapsed_r >= bound |-> o_safe_request)
  else $error("no safe-state request %0d cycles after escalation", elapsed_r);

  a_timer_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      ELAPSED_W'(safe_elapsed_r) == (o_safe_state ? timer : 1) && (o_safe_state || elapsed_r == '0))
  else $error("escalation timer %0d, expected %0d", safe_elapsed_r, timer);

  a_retry_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      live_r && o_rollback_valid |-> o_retry_count == (open_r ? count_next : '0))
  else
    $error(
        "retry count %0d after a broadcast, expected %0d", o_retry_count, open_r ? count_next : '0
    );

  a_retry_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      live_r && !o_rollback_valid |-> o_retry_count == (open_r ? count_r : '0))
  else
    $error(
        "retry count %0d without a broadcast, expected %0d", o_retry_count, open_r ? count_r : '0
    );

  a_store_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      store_kept_r |-> (o_escalate_valid && (o_escalate_cause == ESC_RETRY
      || (deferred_k_r && o_escalate_cause == ESC_STORE)))
      || (o_rollback_valid && o_rollback_distance == store_distance_r))
  else
    $error(
        "kept covered-state report gave distance %0d or cause %0d, expected distance %0d",
        o_rollback_distance,
        o_escalate_cause,
        store_distance_r
    );

  a_store_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      store_dropped_r |-> !o_rollback_valid && (!o_escalate_valid || deferred_k_r))
  else $error("covered-state report about discarded work was acted on");

  a_restore_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      restore_kept_r |-> o_escalate_valid
      || (o_rollback_valid && (DIST_W + 1)'(o_rollback_distance) == restore_distance_r)
      || (restore_as_double && deferred_k_r && fence_r))
  else
    $error(
        "restore check gave distance %0d, expected %0d", o_rollback_distance, restore_distance_r
    );

  a_restore_escalates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      restore_kept_r && 32'(restore_distance_r) > WINDOW |-> o_escalate_valid
      || (restore_as_double && deferred_k_r && fence_r))
  else $error("restore check beyond the window did not escalate");

  a_restore_double_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      restore_as_double && o_escalate_valid |-> o_escalate_cause == ESC_STORE)
  else $error("restore check taken as a double escalated with cause %0d", o_escalate_cause);

  a_restore_double_defers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      restore_as_double && !deferred_k_r |-> o_escalate_valid || deferred_r)
  else $error("restore check taken as a double neither deferred nor escalated");

  a_restore_double_fences :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      restore_defer_r |-> o_escalate_valid || (fence_r && fence_channel_r == restore_channel))
  else $error("restore check taken as a double did not fence channel code %0d", restore_channel);

  a_double_dropped_in_k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      double_own |-> o_fence_valid && o_fence_channel == double_channel)
  else $error("double of the channel being fenced stopped the fence of code %0d", double_channel);

  a_double_other_in_k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      double_other |-> !o_fence_valid)
  else $error("fence beside a double of another channel");

  a_double_other_escalates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      double_other_r |-> o_escalate_valid && o_escalate_cause == ESC_STORE)
  else $error("double of another channel in the verdict cycle did not escalate with cause 7");

  a_restore_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      restore_dropped_r |-> !o_rollback_valid && (!o_escalate_valid || deferred_k_r))
  else $error("restore check about an undone target was acted on");

  a_record_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !o_safe_state || o_escalate_valid |-> record == '0)
  else $error("escalation record before the second cycle of the safe state");

  a_record_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      safe_r && !escalated_r |-> record == record_r)
  else $error("escalation record changed in the safe state");

  a_record_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      escalated_r |-> o_record_cause == o_escalate_cause)
  else $error("record cause %0d, escalation cause %0d", o_record_cause, o_escalate_cause);

  a_permanent_retry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_escalate_permanent |-> o_record_cause == ESC_RETRY)
  else $error("permanent mark on an escalation that is not a retry limit");

  a_store_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      store_reset_r |-> !o_rollback_valid && o_escalate_valid && o_escalate_cause == ESC_RESET)
  else $error("read report about a cycle before cycle 0 gave cause %0d", o_escalate_cause);

  a_deferral_voting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      deferred_r |-> CHANNELS == 3 && voting_r && enable_r && o_rollback_valid)
  else $error("deferral outside voting mode with degradation enabled, or without a broadcast");

  a_fence_deferral :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_fence_valid |-> deferred_r && o_rollback_valid && !o_safe_state
      && o_fence_channel != CHAN_NONE && 32'(o_fence_channel) <= CHANNELS)
  else $error("fence of channel code %0d outside the broadcast of a deferral", o_fence_channel);

  a_deferral_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      deferred_k_r |-> fence_r != o_escalate_valid)
  else $error("deferral neither fenced nor escalated, or both");

  a_deferral_no_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      deferred_k_r && !fence_r |-> !o_rollback_valid)
  else $error("broadcast beside the escalation of a deferral");

  a_fence_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_degraded |-> !o_fence_valid)
  else $error("second fence after a degradation");

  a_fence_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      fence_r |-> o_degrade_valid && o_degraded && o_degrade_channel == fence_channel_r
      && o_retry_count == '0 && !o_safe_state)
  else $error("fence without its record, or with retry count %0d", o_retry_count);

  a_degrade_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      live_r |-> o_degrade_valid == fence_r)
  else $error("degradation pulse outside the cycle after a fence");

  a_degrade_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_degraded ? (o_degrade_cause == ESC_RETRY || o_degrade_cause == ESC_STORE)
      : degrade_record == '0)
  else
    $error(
        "degradation record %0h without a degradation or of cause %0d",
        degrade_record,
        o_degrade_cause
    );

  a_degrade_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      degraded_r |-> degrade_record == degrade_record_r)
  else $error("degradation record changed after the fence");
`endif

endmodule

bind pml_coord pml_coord_check #(
    .CHANNELS  (CHANNELS),
    .WINDOW    (WINDOW),
    .LINK_PORTS(LINK_PORTS)
) u_check (
    .i_clk               (i_clk),
    .i_rst_n             (i_rst_n),
    .i_safe_timeout      (i_safe_timeout),
    .i_egress_idle       (i_egress_idle),
    .i_link_wait         (i_link_wait),
    .i_lead_restrobe     (i_lead_restrobe),
    .i_voting            (i_voting),
    .i_degrade_enable    (i_degrade_enable),
    .i_skew              (i_skew),
    .i_cmp_state_valid   (i_cmp_state_valid),
    .i_cmp_output_valid  (i_cmp_output_valid),
    .i_parity_tap1       (i_parity_tap1),
    .i_parity_tap2       (i_parity_tap2),
    .i_parity_state      (i_parity_state),
    .i_parity_output     (i_parity_output),
    .i_tcm_valid         (i_tcm_valid),
    .i_link_valid        (i_link_valid),
    .i_data_fault        (i_data_fault),
    .i_store_report      (i_store_report),
    .i_store_tag         (i_store_tag),
    .i_store_double      (i_store_double),
    .i_store_where       (i_store_where),
    .i_restore_fail      (i_restore_fail),
    .i_restrobe          (i_restrobe),
    .i_overflow          (i_overflow),
    .o_rollback_valid    (o_rollback_valid),
    .o_rollback_distance (o_rollback_distance),
    .o_lead_stall        (o_lead_stall),
    .o_fence_valid       (o_fence_valid),
    .o_fence_channel     (o_fence_channel),
    .o_safe_state        (o_safe_state),
    .o_safe_request      (o_safe_request),
    .o_retry_count       (o_retry_count),
    .o_escalate_valid    (o_escalate_valid),
    .o_escalate_cause    (o_escalate_cause),
    .o_record_cause      (o_record_cause),
    .o_escalate_signature(o_escalate_signature),
    .o_escalate_suspect  (o_escalate_suspect),
    .o_escalate_permanent(o_escalate_permanent),
    .o_degrade_valid     (o_degrade_valid),
    .o_degrade_channel   (o_degrade_channel),
    .o_degrade_cause     (o_degrade_cause),
    .o_degrade_signature (o_degrade_signature),
    .o_degraded          (o_degraded),
    .safe_elapsed_r      (safe_elapsed_r),
    .deferred_r          (deferred_r)
);
