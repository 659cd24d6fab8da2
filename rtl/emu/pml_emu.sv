// Error management unit

module pml_emu
  import pml_pkg::*;
#(
    parameter int CHANNELS = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    // Broadcast and escalation
    input logic                    i_rollback_valid,
    input logic       [DIST_W-1:0] i_rollback_distance,
    input logic                    i_escalate_valid,
    input escalate_e               i_escalate_cause,
    input signature_t              i_escalate_signature,
    input suspect_e                i_escalate_suspect,
    input logic                    i_escalate_permanent,
    input logic                    i_safe_state,

    // Degradation record
    input logic       i_degrade_valid,
    input chan_e      i_degrade_channel,
    input escalate_e  i_degrade_cause,
    input signature_t i_degrade_signature,

    // Running channels, bit i for channel i
    input logic [CHANNELS-1:0] i_running,

    // Detector reports of the report cycle
    input logic                   i_cmp_state_valid,
    input logic                   i_cmp_output_valid,
    input logic [GROUP_COUNT-1:0] i_cmp_groups,
    input logic                   i_tcm_valid,
    input logic                   i_tcm_double,
    input logic [ TCM_ADDR_W-1:0] i_tcm_addr,
    input logic [TCM_CHECK_W-1:0] i_tcm_syndrome,
    input logic                   i_tcm_check_single,
    input logic                   i_link_valid,
    input logic                   i_parity_valid,
    input logic                   i_tree_fault,

    // Odd channel of the comparator reports of the cycle before
    input logic  i_odd_valid,
    input chan_e i_odd_channel,

    // Covered state of the report cycle, by channel
    input logic   [CHANNELS-1:0] i_store_report,
    input logic   [CHANNELS-1:0] i_store_double,
    input store_e [CHANNELS-1:0] i_store_where,

    // Corrected single errors
    input logic [CHANNELS-1:0] i_store_corrected,
    input logic                i_held_corrected,
    input logic                i_link_corrected,

    // Latent-fault self-tests
    input  logic   [          15:0] i_selftest_period,
    input  logic   [          15:0] i_selftest_last,
    output logic                    o_cmp_selftest_valid,
    output logic   [           1:0] o_cmp_selftest_tree,
    output group_e                  o_cmp_selftest_group,
    input  logic                    i_cmp_selftest_done,
    input  logic                    i_cmp_selftest_pass,
    output logic                    o_tcm_selftest_valid,
    output logic   [TCM_CODE_W-1:0] o_tcm_selftest_flip,
    input  logic                    i_tcm_selftest_done,
    input  logic                    i_tcm_selftest_pass,

    // Counters and log
    output logic        [COUNT_INDEX_COUNT-1:0][ERROR_COUNT_W-1:0] o_count,
    input  logic        [    COUNT_CLEAR_W-1:0]                    i_count_clear,
    input  logic        [      LOG_INDEX_W-1:0]                    i_log_index,
    input  logic                                                   i_log_read,
    output log_entry_t                                             o_log_entry,
    output record_reg_t                                            o_log_record,
    output logic        [        LOG_INDEX_W:0]                    o_log_fill,
    output logic        [      LOG_INDEX_W-1:0]                    o_log_head,
    output logic        [        LOG_DEPTH-1:0]                    o_log_unread,
    output logic        [    ERROR_COUNT_W-1:0]                    o_log_lost,

    // Interrupt events
    output logic o_event_rollback,
    output logic o_event_escalate,
    output logic o_event_latent,
    output logic o_event_degrade
);

  localparam int GROUP_SEL_W = $clog2(GROUP_COUNT);
  localparam int FLIP_INDEX_W = $clog2(TCM_CODE_W);
  localparam int EVENT_W = 2;
  localparam int SELFTEST_MIN = 4;
  localparam int STAMP_W = 32;
  localparam bit VOTING_BUILD = CHANNELS == CHANNELS_MAX;

  // Widen the channel inputs to three, so the third channel reads zero in the Small build
  logic   [CHANNELS_MAX-1:0] running;
  logic   [CHANNELS_MAX-1:0] store_report;
  logic   [CHANNELS_MAX-1:0] store_double;
  logic   [CHANNELS_MAX-1:0] store_corrected;
  store_e [CHANNELS_MAX-1:0] store_where;

  assign running = CHANNELS_MAX'(i_running);
  assign store_report = CHANNELS_MAX'(i_store_report);
  assign store_double = CHANNELS_MAX'(i_store_double);
  assign store_corrected = CHANNELS_MAX'(i_store_corrected);
  assign store_where = ($bits(store_where))'(i_store_where);

  // Mode from the running channels
  logic split;
  logic voting;

  assign split  = running == 3'b001 || running == 3'b010 || running == 3'b100;
  assign voting = VOTING_BUILD && running == 3'b111;

  // Voting-mode events, which the Small build never has
  logic  parity;
  logic  degrade;
  chan_e odd_channel;

  assign parity = VOTING_BUILD & i_parity_valid;
  assign degrade = VOTING_BUILD & i_degrade_valid;
  assign odd_channel = (VOTING_BUILD && i_odd_valid) ? i_odd_channel : CHAN_NONE;

  // Structure of the first double, in channel order
  store_e double_where;

  always_comb begin
    if (store_double[0]) double_where = store_where[0];
    else if (store_double[1]) double_where = store_where[1];
    else if (store_double[2]) double_where = store_where[2];
    else double_where = STORE_RF_WORD;
  end

  // Evidence of the report cycle
  logic                     cmp_state_r;
  logic                     cmp_output_r;
  logic   [GROUP_COUNT-1:0] cmp_groups_r;
  logic                     tcm_valid_r;
  logic                     tcm_double_r;
  logic   [ TCM_ADDR_W-1:0] tcm_addr_r;
  logic   [TCM_CHECK_W-1:0] tcm_syndrome_r;
  logic                     link_valid_r;
  logic                     pri_store_r;
  logic                     chk_store_r;
  logic                     store_double_r;
  logic                     store_double_chk_r;
  store_e                   store_where_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmp_state_r        <= 1'b0;
      cmp_output_r       <= 1'b0;
      cmp_groups_r       <= '0;
      tcm_valid_r        <= 1'b0;
      tcm_double_r       <= 1'b0;
      tcm_addr_r         <= '0;
      tcm_syndrome_r     <= '0;
      link_valid_r       <= 1'b0;
      pri_store_r        <= 1'b0;
      chk_store_r        <= 1'b0;
      store_double_r     <= 1'b0;
      store_double_chk_r <= 1'b0;
      store_where_r      <= STORE_RF_WORD;
    end else begin
      cmp_state_r        <= i_cmp_state_valid;
      cmp_output_r       <= i_cmp_output_valid;
      cmp_groups_r       <= i_cmp_groups;
      tcm_valid_r        <= i_tcm_valid;
      tcm_double_r       <= i_tcm_valid & i_tcm_double;
      tcm_addr_r         <= i_tcm_valid ? i_tcm_addr : '0;
      tcm_syndrome_r     <= i_tcm_valid ? i_tcm_syndrome : '0;
      link_valid_r       <= i_link_valid;
      pri_store_r        <= store_report[0];
      chk_store_r        <= store_report[1];
      store_double_r     <= |store_double;
      store_double_chk_r <= store_double[1] & ~store_double[0];
      store_where_r      <= double_where;
    end
  end

  // Evidence of the third channel and the parity checks
  logic third_store_r;
  logic store_double_third_r;
  logic parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      third_store_r        <= 1'b0;
      store_double_third_r <= 1'b0;
      parity_r             <= 1'b0;
    end else begin
      third_store_r        <= store_report[2];
      store_double_third_r <= store_double[2] & ~|store_double[1:0];
      parity_r             <= parity;
    end
  end

  // Cycle stamp
  logic [STAMP_W-1:0] stamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) stamp_r <= '0;
    else stamp_r <= stamp_r + STAMP_W'(1);
  end

  // Self-test scheduler
  // Tests alternate between the comparator trees and the TCM decoders. The
  // TCM test alternates a single and a double flip at a walking position.
  logic [    PERIOD_W-1:0] period_count_r;
  logic                    selftest_due;
  logic                    selftest_tcm_r;
  logic [ GROUP_SEL_W-1:0] selftest_group_r;
  logic [             1:0] selftest_tree_r;
  logic [FLIP_INDEX_W-1:0] flip_index_r;
  logic                    flip_double_r;

  // Run only TCM tests in split mode, where the comparator is off
  logic                    selftest_tcm;

  assign selftest_tcm = selftest_tcm_r | split;

  // Walk the groups tree by tree, over three trees in voting mode
  // The walk starts again from tree 0 in the first lockstep cycle after a
  // degradation, so that a test in that cycle never names tree 2.
  logic                   voting_r;
  logic                   walk_restart;
  logic [GROUP_SEL_W-1:0] walk_group;
  logic [            1:0] walk_tree;
  logic [            1:0] last_tree;

  assign walk_restart = voting_r & ~voting;
  assign walk_group = walk_restart ? '0 : selftest_group_r;
  assign walk_tree = walk_restart ? '0 : selftest_tree_r;
  assign last_tree = voting ? 2'd2 : 2'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) voting_r <= 1'b0;
    else voting_r <= voting;
  end

  // A period lowered below the running count starts a test at once
  // The last count comes with the period, stretched to at least four cycles so
  // that a test never starts before the previous one ends.
  // No test starts in the safe state, because the stalled channels can differ
  // there and a comparator test would find a fault that is not one.
  assign selftest_due = (i_selftest_period != '0) && !i_safe_state
      && (period_count_r >= i_selftest_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_count_r <= '0;
      selftest_tcm_r <= 1'b0;
      flip_index_r   <= '0;
      flip_double_r  <= 1'b0;
    end else if (selftest_due) begin
      period_count_r <= '0;
      selftest_tcm_r <= ~selftest_tcm_r;
      if (selftest_tcm) begin
        flip_double_r <= ~flip_double_r;
        flip_index_r  <= (flip_index_r == FLIP_INDEX_W'(TCM_CODE_W - 2)) ? '0 : flip_index_r + 1'b1;
      end
    end else if (i_selftest_period != '0) begin
      period_count_r <= period_count_r + PERIOD_W'(1);
    end else begin
      period_count_r <= '0;
    end
  end

  // Step the comparator walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      selftest_group_r <= '0;
      selftest_tree_r  <= '0;
    end else if (o_cmp_selftest_valid) begin
      selftest_group_r <= walk_group + 1'b1;
      if (walk_group == GROUP_SEL_W'(GROUP_COUNT - 1)) begin
        selftest_tree_r <= (walk_tree == last_tree) ? '0 : walk_tree + 1'b1;
      end else begin
        selftest_tree_r <= walk_tree;
      end
    end else begin
      selftest_group_r <= walk_group;
      selftest_tree_r  <= walk_tree;
    end
  end

  assign o_cmp_selftest_valid = selftest_due & ~selftest_tcm;
  assign o_cmp_selftest_tree  = walk_tree;
  assign o_cmp_selftest_group = group_e'(walk_group);
  assign o_tcm_selftest_valid = selftest_due & selftest_tcm;

  always_comb begin
    o_tcm_selftest_flip = '0;
    o_tcm_selftest_flip[flip_index_r] = 1'b1;
    if (flip_double_r) o_tcm_selftest_flip[flip_index_r+1'b1] = 1'b1;
  end

  // Latent faults
  // Split mode counts no comparator fault, because the trees see no traffic.
  logic tree_fault;
  logic cmp_selftest_fail;
  logic tcm_selftest_fail;
  logic latent;

  assign tree_fault = i_tree_fault & ~split;
  assign cmp_selftest_fail = i_cmp_selftest_done & ~i_cmp_selftest_pass & ~i_safe_state & ~split;
  assign tcm_selftest_fail = i_tcm_selftest_done & ~i_tcm_selftest_pass;
  assign latent = tree_fault | cmp_selftest_fail | tcm_selftest_fail;

  // Error log
  // The escalation and degradation records sit in a row of their own beside
  // each entry, because the escalation's record comes a cycle late.
  typedef struct packed {
    logic       permanent;
    suspect_e   suspect;
    escalate_e  degrade_cause;
    chan_e      degrade_channel;
    signature_t signature;
  } entry_record_t;

  logic                            log_write;
  log_entry_t                      log_record;
  logic          [LOG_INDEX_W-1:0] log_head_r;
  logic          [  LOG_INDEX_W:0] log_fill_r;
  logic          [LOG_INDEX_W-1:0] log_read_addr;
  log_entry_t                      log_read;
  logic                            record_write_r;
  logic          [LOG_INDEX_W-1:0] record_index_r;
  entry_record_t                   entry_record;
  entry_record_t                   escalate_record;
  entry_record_t                   record_read;

  assign log_write = i_rollback_valid | i_escalate_valid | degrade;

  // Note the escalation's entry for its record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_write_r <= 1'b0;
      record_index_r <= '0;
    end else begin
      record_write_r <= i_escalate_valid;
      if (i_escalate_valid) record_index_r <= log_head_r;
    end
  end

  assign log_record = '{
          stamp: stamp_r,
          tcm_addr: tcm_addr_r,
          tcm_syndrome: tcm_syndrome_r,
          cmp_groups: cmp_groups_r,
          cause: i_escalate_valid ? i_escalate_cause : ESC_NONE,
          escalate: i_escalate_valid,
          distance: i_rollback_valid ? i_rollback_distance : '0,
          link: link_valid_r,
          tcm_double: tcm_double_r,
          tcm: tcm_valid_r,
          cmp_output: cmp_output_r,
          cmp_state: cmp_state_r,
          pri_store: pri_store_r,
          chk_store: chk_store_r,
          store_double: store_double_r,
          store_double_chk: store_double_chk_r,
          store_where: store_where_r,
          permanent: 1'b0,
          suspect: SUSPECT_NONE,
          third_store: third_store_r,
          store_double_third: store_double_third_r,
          parity: parity_r,
          odd_channel: odd_channel,
          fence: degrade,
          reserved: '0
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      log_head_r <= '0;
      log_fill_r <= '0;
    end else if (log_write) begin
      log_head_r <= (log_head_r == LOG_INDEX_W'(LOG_DEPTH - 1)) ? '0 : log_head_r + 1'b1;
      if (log_fill_r != (LOG_INDEX_W + 1)'(LOG_DEPTH)) log_fill_r <= log_fill_r + 1'b1;
    end
  end

  assign log_read_addr = i_log_index;

  pml_ram_ar #(
      .WIDTH(LOG_W),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .i_clk    (i_clk),
      .i_wr_en  (log_write),
      .i_wr_addr(log_head_r),
      .i_wr_data(log_record),
      .i_rd_addr(log_read_addr),
      .o_rd_data(log_read)
  );

  // Give a new entry its degradation record, or a clear one
  always_comb begin
    entry_record = '0;
    if (degrade) begin
      entry_record.degrade_cause = i_degrade_cause;
      entry_record.degrade_channel = i_degrade_channel;
      entry_record.signature = i_degrade_signature;
    end
  end

  assign escalate_record = '{
          permanent: i_escalate_permanent,
          suspect: i_escalate_suspect,
          degrade_cause: ESC_NONE,
          degrade_channel: CHAN_NONE,
          signature: i_escalate_signature
      };

  // Keep the records beside the entries
  // A new entry takes its record on port 0, and the record of the last
  // escalation lands on port 1 a cycle after its entry. The two never share a
  // row, so a log write in the record's cycle goes ahead as well. No entry
  // holds both records, because a fence never meets an escalation or its
  // record cycle.
  pml_ram_ar #(
      .WIDTH ($bits(entry_record_t)),
      .DEPTH (LOG_DEPTH),
      .WRITES(2)
  ) u_log_record (
      .i_clk    (i_clk),
      .i_wr_en  ({record_write_r, log_write}),
      .i_wr_addr({record_index_r, log_head_r}),
      .i_wr_data({escalate_record, entry_record}),
      .i_rd_addr(log_read_addr),
      .o_rd_data(record_read)
  );

  // Merge the record into the entry
  always_comb begin
    o_log_entry = log_read;
    o_log_entry.permanent = record_read.permanent;
    o_log_entry.suspect = record_read.suspect;
  end

  assign o_log_record = '{
          reserved: '0,
          degrade_cause: record_read.degrade_cause,
          degrade_channel: record_read.degrade_channel,
          signature: record_read.signature
      };

  assign o_log_fill = log_fill_r;
  assign o_log_head = log_head_r;

  // Unread flags
  // A read and an overwrite of one entry in the same cycle return the old
  // entry, so the old entry counts as read and the new one stays unread.
  logic [LOG_DEPTH-1:0] unread_r;
  logic [LOG_DEPTH-1:0] unread_set;
  logic [LOG_DEPTH-1:0] unread_clear;
  logic                 log_lost;

  assign unread_set = log_write ? LOG_DEPTH'(1) << log_head_r : '0;
  assign unread_clear = i_log_read ? LOG_DEPTH'(1) << i_log_index : '0;
  assign log_lost = log_write && unread_r[log_head_r] && !(i_log_read && i_log_index == log_head_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) unread_r <= '0;
    else unread_r <= (unread_r & ~unread_clear) | unread_set;
  end

  assign o_log_unread = unread_r;

  // Saturating counters
  // Two latent faults can come in one cycle, so each counter steps by an
  // amount rather than a flag. The last counter holds the lost log entries.
  logic [COUNT_CLEAR_W-1:0][EVENT_W-1:0] count_step;
  logic [COUNT_CLEAR_W-1:0][ERROR_COUNT_W-1:0] count_r;
  logic [COUNT_CLEAR_W-1:0][ERROR_COUNT_W:0] count_sum;

  assign count_step[COUNT_CMP_STATE] = EVENT_W'(i_cmp_state_valid);
  assign count_step[COUNT_CMP_OUTPUT] = EVENT_W'(i_cmp_output_valid);
  assign count_step[COUNT_TCM_SINGLE] = EVENT_W'(i_tcm_valid && !i_tcm_double)
      + EVENT_W'(i_tcm_check_single);
  assign count_step[COUNT_TCM_DOUBLE] = EVENT_W'(i_tcm_valid & i_tcm_double);
  assign count_step[COUNT_LINK] = EVENT_W'(i_link_valid);
  assign count_step[COUNT_ROLLBACK] = EVENT_W'(i_rollback_valid);
  assign count_step[COUNT_ESCALATE] = EVENT_W'(i_escalate_valid);
  assign count_step[COUNT_LATENT] = EVENT_W'(tree_fault | cmp_selftest_fail)
      + EVENT_W'(tcm_selftest_fail);
  assign count_step[COUNT_SELFTEST] = EVENT_W'(i_cmp_selftest_done) + EVENT_W'(i_tcm_selftest_done);
  assign count_step[COUNT_PRI_STORE] = EVENT_W'(store_corrected[0]);
  assign count_step[COUNT_CHK_STORE] = EVENT_W'(store_corrected[1]);
  assign count_step[COUNT_HELD] = EVENT_W'(i_held_corrected);
  assign count_step[COUNT_LINK_SINGLE] = EVENT_W'(i_link_corrected);
  assign count_step[COUNT_THIRD_STORE] = EVENT_W'(store_corrected[2]);
  assign count_step[COUNT_PARITY] = EVENT_W'(parity);
  assign count_step[COUNT_DEGRADE] = EVENT_W'(degrade);
  assign count_step[COUNT_ODD_PRI] = EVENT_W'(odd_channel == CHAN_PRI);
  assign count_step[COUNT_ODD_CHK] = EVENT_W'(odd_channel == CHAN_CHK);
  assign count_step[COUNT_ODD_THIRD] = EVENT_W'(odd_channel == CHAN_THIRD);
  assign count_step[COUNT_INDEX_COUNT] = EVENT_W'(log_lost);

  // Register the steps so that the TCM decode does not reach the adders
  logic [COUNT_CLEAR_W-1:0][EVENT_W-1:0] count_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) count_step_r <= '0;
    else count_step_r <= count_step;
  end

  // Restart a cleared counter from the step of the clearing cycle, so that
  // the events of the cycle before the clear are kept.
  for (genvar index = 0; index < COUNT_CLEAR_W; index++) begin : g_count
    assign count_sum[index] = {1'b0, count_r[index]} + (ERROR_COUNT_W + 1)'(count_step_r[index]);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) count_r[index] <= '0;
      else if (i_count_clear[index]) count_r[index] <= ERROR_COUNT_W'(count_step_r[index]);
      else if (count_sum[index][ERROR_COUNT_W]) count_r[index] <= '1;
      else count_r[index] <= count_sum[index][ERROR_COUNT_W-1:0];
    end
  end

  assign o_count = count_r[COUNT_INDEX_COUNT-1:0];
  assign o_log_lost = count_r[COUNT_INDEX_COUNT];

  // Interrupt events
  assign o_event_rollback = i_rollback_valid;
  assign o_event_escalate = i_escalate_valid;
  assign o_event_latent = latent;
  assign o_event_degrade = degrade;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_fill_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      32'(log_fill_r) <= LOG_DEPTH)
  else $error("log fill %0d beyond depth", log_fill_r);

  a_one_selftest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !(o_cmp_selftest_valid && o_tcm_selftest_valid))
  else $error("two self-tests started in one cycle");

  a_record_own_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      record_write_r && log_write |-> record_index_r != log_head_r)
  else $error("escalation record and a new entry in one log row");

  a_log_head_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      log_write |=> log_head_r != $past(
      log_head_r
  ))
  else $error("log written without moving its head");

  a_selftests_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_cmp_selftest_valid || o_tcm_selftest_valid |=>
      !(o_cmp_selftest_valid || o_tcm_selftest_valid) [* SELFTEST_MIN - 1])
  else $error("self-test started within %0d cycles of the last", SELFTEST_MIN);

  a_flip_weight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_tcm_selftest_valid |-> $countones(
      o_tcm_selftest_flip
  ) inside {1, 2})
  else $error("self-test flip of weight %0d", $countones(o_tcm_selftest_flip));

  a_unread_within_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $countones(
      unread_r
  ) <= 32'(log_fill_r))
  else $error("%0d unread entries in a log of %0d", $countones(unread_r), log_fill_r);

  a_lost_only_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      log_lost |-> 32'(log_fill_r) == LOG_DEPTH)
  else $error("entry lost from a log that is not full");

  a_third_tree_only_voting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_cmp_selftest_valid && !voting |-> o_cmp_selftest_tree != 2'd2)
  else $error("self-test of tree 2 outside voting mode");

  a_tree_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_cmp_selftest_tree != 2'd3)
  else $error("self-test tree 3 selected");

  a_fence_not_with_escalation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      degrade |-> !i_escalate_valid && !record_write_r)
  else $error("fence and escalation record in one log entry");

  a_fence_names_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      degrade |-> i_degrade_channel != CHAN_NONE)
  else $error("degradation names no channel");

  a_written_entry_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      log_write |=> unread_r[$past(
      log_head_r
  )])
  else $error("written log entry not flagged unread");
`endif

endmodule
