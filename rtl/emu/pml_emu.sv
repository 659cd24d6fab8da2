// Error management unit

module pml_emu
  import pml_pkg::*;
(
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

    // Split mode, with the comparator off
    input logic i_split,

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
    input logic                   i_tree_fault,

    // Covered state of the report cycle
    input logic   i_pri_store_valid,
    input logic   i_chk_store_valid,
    input logic   i_store_double,
    input logic   i_store_double_chk,
    input store_e i_store_where,

    // Corrected single errors
    input logic i_pri_store_corrected,
    input logic i_chk_store_corrected,
    input logic i_held_corrected,
    input logic i_link_corrected,

    // Latent-fault self-tests
    input  logic   [          15:0] i_selftest_period,
    output logic                    o_cmp_selftest_valid,
    output logic                    o_cmp_selftest_tree,
    output group_e                  o_cmp_selftest_group,
    input  logic                    i_cmp_selftest_done,
    input  logic                    i_cmp_selftest_pass,
    output logic                    o_tcm_selftest_valid,
    output logic   [TCM_CODE_W-1:0] o_tcm_selftest_flip,
    input  logic                    i_tcm_selftest_done,
    input  logic                    i_tcm_selftest_pass,

    // Counters and log
    output logic [COUNT_INDEX_COUNT-1:0][ERROR_COUNT_W-1:0] o_count,
    input  logic [    COUNT_CLEAR_W-1:0]                    i_count_clear,
    input  logic [      LOG_INDEX_W-1:0]                    i_log_index,
    input  logic                                            i_log_read,
    output logic [            LOG_W-1:0]                    o_log_entry,
    output logic [            SIG_W-1:0]                    o_log_signature,
    output logic [        LOG_INDEX_W:0]                    o_log_fill,
    output logic [      LOG_INDEX_W-1:0]                    o_log_head,
    output logic [        LOG_DEPTH-1:0]                    o_log_unread,
    output logic [    ERROR_COUNT_W-1:0]                    o_log_lost,

    // Interrupt events
    output logic o_event_rollback,
    output logic o_event_escalate,
    output logic o_event_latent
);

  localparam int GROUP_SEL_W = $clog2(GROUP_COUNT);
  localparam int FLIP_INDEX_W = $clog2(TCM_CODE_W);
  localparam int EVENT_W = 2;
  localparam int SELFTEST_MIN = 4;
  localparam int STAMP_W = 32;
  localparam int LOG_ADDR_W = 16;
  localparam int LOG_PAD_W = LOG_W - STAMP_W - LOG_ADDR_W - TCM_CHECK_W - GROUP_COUNT - $bits(
      escalate_e
  ) - 1 - DIST_W - 5 - 4 - $bits(
      store_e
  ) - 1 - $bits(
      suspect_e
  );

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
      pri_store_r        <= i_pri_store_valid;
      chk_store_r        <= i_chk_store_valid;
      store_double_r     <= i_store_double;
      store_double_chk_r <= i_store_double & i_store_double_chk;
      store_where_r      <= i_store_double ? i_store_where : STORE_RF_WORD;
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
  logic [    PERIOD_W-1:0] period;
  logic                    selftest_due;
  logic                    selftest_tcm_r;
  logic [   GROUP_SEL_W:0] selftest_step_r;
  logic [FLIP_INDEX_W-1:0] flip_index_r;
  logic                    flip_double_r;

  // Stretch periods under four cycles, so that a test never starts before the last one ends
  assign period = (i_selftest_period < PERIOD_W'(SELFTEST_MIN)) ? PERIOD_W'(SELFTEST_MIN) :
      i_selftest_period;

  // Run only TCM tests in split mode, where the comparator is off
  logic selftest_tcm;

  assign selftest_tcm = selftest_tcm_r | i_split;

  // A period lowered below the running count starts a test at once
  // No test starts in the safe state, because the stalled channels can differ
  // there and a comparator test would find a fault that is not one.
  assign selftest_due = (i_selftest_period != '0) && !i_safe_state
      && (period_count_r >= period - PERIOD_W'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      period_count_r  <= '0;
      selftest_tcm_r  <= 1'b0;
      selftest_step_r <= '0;
      flip_index_r    <= '0;
      flip_double_r   <= 1'b0;
    end else if (selftest_due) begin
      period_count_r <= '0;
      selftest_tcm_r <= ~selftest_tcm_r;
      if (selftest_tcm) begin
        flip_double_r <= ~flip_double_r;
        flip_index_r  <= (flip_index_r == FLIP_INDEX_W'(TCM_CODE_W - 2)) ? '0 : flip_index_r + 1'b1;
      end else begin
        selftest_step_r <= selftest_step_r + 1'b1;
      end
    end else if (i_selftest_period != '0) begin
      period_count_r <= period_count_r + PERIOD_W'(1);
    end else begin
      period_count_r <= '0;
    end
  end

  assign o_cmp_selftest_valid = selftest_due & ~selftest_tcm;
  assign o_cmp_selftest_tree  = selftest_step_r[3];
  assign o_cmp_selftest_group = group_e'(selftest_step_r[GROUP_SEL_W-1:0]);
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

  assign tree_fault = i_tree_fault & ~i_split;
  assign cmp_selftest_fail = i_cmp_selftest_done & ~i_cmp_selftest_pass & ~i_safe_state & ~i_split;
  assign tcm_selftest_fail = i_tcm_selftest_done & ~i_tcm_selftest_pass;
  assign latent = tree_fault | cmp_selftest_fail | tcm_selftest_fail;

  // Error log
  logic                   log_write;
  logic [      LOG_W-1:0] log_record;
  logic [LOG_INDEX_W-1:0] log_head_r;
  logic [  LOG_INDEX_W:0] log_fill_r;
  logic [LOG_INDEX_W-1:0] log_read_addr;
  logic [      LOG_W-1:0] log_read;
  logic                   record_write_r;
  logic [LOG_INDEX_W-1:0] record_index_r;
  logic [      SIG_W+2:0] record_read;

  assign log_write = i_rollback_valid | i_escalate_valid;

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

  assign log_record = {
    stamp_r,
    LOG_ADDR_W'(tcm_addr_r),
    tcm_syndrome_r,
    cmp_groups_r,
    i_escalate_cause,
    i_escalate_valid,
    DIST_W'(i_rollback_distance),
    link_valid_r,
    tcm_double_r,
    tcm_valid_r,
    cmp_output_r,
    cmp_state_r,
    pri_store_r,
    chk_store_r,
    store_double_r,
    store_double_chk_r,
    store_where_r,
    1'b0,
    SUSPECT_NONE,
    LOG_PAD_W'(0)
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

  // Keep the escalation records beside the entries
  // A new entry clears its record on port 0, and the record of the last
  // escalation lands on port 1 a cycle after its entry. The two never share a
  // row, so a log write in the record's cycle goes ahead as well.
  pml_ram_ar #(
      .WIDTH (SIG_W + 3),
      .DEPTH (LOG_DEPTH),
      .WRITES(2)
  ) u_log_record (
      .i_clk(i_clk),
      .i_wr_en({record_write_r, log_write}),
      .i_wr_addr({record_index_r, log_head_r}),
      .i_wr_data({
        {i_escalate_permanent, i_escalate_suspect, i_escalate_signature}, (SIG_W + 3)'(0)
      }),
      .i_rd_addr(log_read_addr),
      .o_rd_data(record_read)
  );

  // Merge the record into the entry
  always_comb begin
    o_log_entry = log_read;
    o_log_entry[LOG_PAD_W+:3] = record_read[SIG_W+:3];
  end

  assign o_log_signature = record_read[SIG_W-1:0];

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
  assign count_step[COUNT_PRI_STORE] = EVENT_W'(i_pri_store_corrected);
  assign count_step[COUNT_CHK_STORE] = EVENT_W'(i_chk_store_corrected);
  assign count_step[COUNT_HELD] = EVENT_W'(i_held_corrected);
  assign count_step[COUNT_LINK_SINGLE] = EVENT_W'(i_link_corrected);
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

  a_written_entry_unread :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      log_write |=> unread_r[$past(
      log_head_r
  )])
  else $error("written log entry not flagged unread");
`endif

endmodule
