// Covered state of one channel

module pml_chan
  import pml_pkg::*;
#(
    parameter int XLEN       = 64,
    parameter int ISSUE      = 2,
    parameter int READ_PORTS = 4,
    parameter int WINDOW     = 8,
    parameter int CSR_SLOTS  = 2,
    parameter int STATE_W    = 1024,
    parameter int CHANNEL    = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_fence,

    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_hold,

    input  logic [     ISSUE-1:0]                 i_rf_wr_valid,
    input  logic [     ISSUE-1:0][REG_ADDR_W-1:0] i_rf_wr_addr,
    input  logic [     ISSUE-1:0][      XLEN-1:0] i_rf_wr_data,
    input  logic [READ_PORTS-1:0][REG_ADDR_W-1:0] i_rf_rd_addr,
    output logic [READ_PORTS-1:0][      XLEN-1:0] o_rf_rd_data,

    input  logic                  i_csr_wr_valid,
    input  logic                  i_csr_wr_grant,
    output logic                  o_csr_wr_ready,
    input  logic [CSR_ADDR_W-1:0] i_csr_wr_addr,
    input  logic [      XLEN-1:0] i_csr_wr_data,
    input  logic [CSR_ADDR_W-1:0] i_csr_rd_addr,
    output logic [      XLEN-1:0] o_csr_rd_data,

    input  logic [STATE_W-1:0] i_state,
    output logic               o_restore_valid,
    output logic [STATE_W-1:0] o_restore_state,

    output logic o_csr_overflow,

    input  logic   [SCRUB_INTERVAL_W-1:0] i_scrub_interval,
    output logic   [   SCRUB_INDEX_W-1:0] o_scrub_index,
    output logic   [   SCRUB_SWEEP_W-1:0] o_scrub_sweeps,
    output logic                          o_store_report,
    output logic                          o_store_tag_report,
    output logic                          o_store_corrected,
    output logic                          o_store_double,
    output store_e                        o_store_where,
    output logic   [           SIG_W-1:0] o_store_signature,
    output logic                          o_repair_written,
    output logic                          o_restore_fail,
    output logic                          o_restrobe
);

  localparam sig_source_e SOURCE = CHANNEL == 0 ? SIG_PRI_STORE
      : CHANNEL == 1 ? SIG_CHK_STORE : SIG_THIRD_STORE;

  if (CHANNEL < 0 || CHANNEL >= CHANNELS_MAX) begin : g_channel_check
    $error("CHANNEL must name a channel from 0 to 2");
  end

  logic       [SCRUB_INTERVAL_W-1:0] scrub_count_r;
  logic       [SCRUB_INTERVAL_W-1:0] scrub_count_nxt;
  logic       [   SCRUB_INDEX_W-1:0] scrub_index_r;
  logic       [   SCRUB_INDEX_W-1:0] scrub_index_nxt;
  logic       [   SCRUB_SWEEP_W-1:0] scrub_sweeps_r;
  logic       [   SCRUB_SWEEP_W-1:0] scrub_sweeps_nxt;
  logic                              scrub_step;

  logic                              rf_scrub_valid;
  logic       [      REG_ADDR_W-1:0] rf_scrub_addr;
  logic                              csr_scrub_valid;
  logic       [      CSR_ADDR_W-1:0] csr_scrub_addr;

  logic                              rf_report;
  logic                              rf_tag_report;
  logic                              rf_corrected;
  logic                              rf_double;
  store_e                            rf_double_where;
  logic                              csr_report;
  logic                              csr_tag_report;
  logic                              csr_corrected;
  logic                              csr_double;
  store_e                            csr_double_where;
  logic                              shadow_corrected;
  logic                              shadow_double;
  logic       [                 6:0] shadow_double_slice;
  logic                              shadow_restore_fail;
  logic                              shadow_restore_valid;
  logic                              shadow_restrobe;
  logic                              csr_overflow;

  sig_store_e                        rf_report_structure;
  logic       [                 6:0] rf_report_word;
  sig_store_e                        rf_double_structure;
  logic       [                 6:0] rf_double_word;
  logic                              rf_repair_written;
  sig_store_e                        csr_report_structure;
  logic       [                 6:0] csr_report_word;
  sig_store_e                        csr_double_structure;
  logic       [                 6:0] csr_double_word;
  logic                              csr_repair_written;
  logic                              finding;
  sig_store_e                        finding_structure;
  logic       [                 6:0] finding_word;
  signature_t                        signature;

  // Count the cycles to the next scrub step
  // An interval written below the running count steps at once, and 0 parks
  // the walker on its current word. A fenced channel never steps.
  always_comb begin
    scrub_step      = 1'b0;
    scrub_count_nxt = '0;
    if (i_scrub_interval != '0 && !i_fence) begin
      if (scrub_count_r >= i_scrub_interval) begin
        scrub_step      = 1'b1;
        scrub_count_nxt = SCRUB_INTERVAL_W'(1);
      end else begin
        scrub_count_nxt = scrub_count_r + 1'b1;
      end
    end
  end

  // Walk the register file, then the control file
  always_comb begin
    scrub_index_nxt  = scrub_index_r;
    scrub_sweeps_nxt = scrub_sweeps_r;
    if (scrub_step) begin
      if (scrub_index_r == SCRUB_INDEX_W'(SCRUB_WORDS - 1)) begin
        scrub_index_nxt  = '0;
        scrub_sweeps_nxt = scrub_sweeps_r + 1'b1;
      end else begin
        scrub_index_nxt = scrub_index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_count_r  <= '0;
      scrub_index_r  <= '0;
      scrub_sweeps_r <= '0;
    end else begin
      scrub_count_r  <= scrub_count_nxt;
      scrub_index_r  <= scrub_index_nxt;
      scrub_sweeps_r <= scrub_sweeps_nxt;
    end
  end

  assign o_scrub_index   = scrub_index_r;
  assign o_scrub_sweeps  = scrub_sweeps_r;

  // Send the step to the file that holds the word
  assign rf_scrub_valid  = scrub_step & (scrub_index_r < SCRUB_INDEX_W'(REG_COUNT));
  assign rf_scrub_addr   = scrub_index_r[REG_ADDR_W-1:0];
  assign csr_scrub_valid = scrub_step & (scrub_index_r >= SCRUB_INDEX_W'(REG_COUNT));
  assign csr_scrub_addr  = CSR_ADDR_W'(scrub_index_r - SCRUB_INDEX_W'(REG_COUNT));

  // Integer register file
  pml_irf #(
      .XLEN      (XLEN),
      .ISSUE     (ISSUE),
      .READ_PORTS(READ_PORTS),
      .WINDOW    (WINDOW)
  ) u_irf (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rollback_valid   (i_rollback_valid),
      .i_rollback_distance(i_rollback_distance),
      .i_hold             (i_hold),
      .i_wr_valid         (i_rf_wr_valid),
      .i_wr_addr          (i_rf_wr_addr),
      .i_wr_data          (i_rf_wr_data),
      .i_rd_addr          (i_rf_rd_addr),
      .o_rd_data          (o_rf_rd_data),
      .i_scrub_valid      (rf_scrub_valid),
      .i_scrub_addr       (rf_scrub_addr),
      .i_fence            (i_fence),
      .o_report           (rf_report),
      .o_tag_report       (rf_tag_report),
      .o_corrected        (rf_corrected),
      .o_double           (rf_double),
      .o_double_where     (rf_double_where),
      .o_report_structure (rf_report_structure),
      .o_report_word      (rf_report_word),
      .o_double_structure (rf_double_structure),
      .o_double_word      (rf_double_word),
      .o_repair_written   (rf_repair_written)
  );

  // Control registers
  pml_csr #(
      .XLEN  (XLEN),
      .WINDOW(WINDOW),
      .SLOTS (CSR_SLOTS)
  ) u_csr (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rollback_valid   (i_rollback_valid),
      .i_rollback_distance(i_rollback_distance),
      .i_hold             (i_hold),
      .i_wr_valid         (i_csr_wr_valid),
      .i_wr_grant         (i_csr_wr_grant),
      .o_wr_ready         (o_csr_wr_ready),
      .i_wr_addr          (i_csr_wr_addr),
      .i_wr_data          (i_csr_wr_data),
      .i_rd_addr          (i_csr_rd_addr),
      .o_rd_data          (o_csr_rd_data),
      .o_overflow         (csr_overflow),
      .i_scrub_valid      (csr_scrub_valid),
      .i_scrub_addr       (csr_scrub_addr),
      .i_fence            (i_fence),
      .o_report           (csr_report),
      .o_tag_report       (csr_tag_report),
      .o_corrected        (csr_corrected),
      .o_double           (csr_double),
      .o_double_where     (csr_double_where),
      .o_report_structure (csr_report_structure),
      .o_report_word      (csr_report_word),
      .o_double_structure (csr_double_structure),
      .o_double_word      (csr_double_word),
      .o_repair_written   (csr_repair_written)
  );

  // State list snapshots
  pml_shadow #(
      .STATE_W(STATE_W),
      .WINDOW (WINDOW)
  ) u_shadow (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rollback_valid   (i_rollback_valid),
      .i_rollback_distance(i_rollback_distance),
      .i_state            (i_state),
      .o_restore_valid    (shadow_restore_valid),
      .o_restore_state    (o_restore_state),
      .i_fence            (i_fence),
      .o_restrobe         (shadow_restrobe),
      .o_corrected        (shadow_corrected),
      .o_double           (shadow_double),
      .o_double_slice     (shadow_double_slice),
      .o_restore_fail     (shadow_restore_fail)
  );

  // Merge the check results
  // A fence can rise at run time while a check, a re-strobe or an overflow of
  // the cycle before is still registered in a unit, so every result is gated
  // here from the first cycle of the fence.
  assign o_restrobe         = ~i_fence & shadow_restrobe;
  assign o_restore_valid    = ~i_fence & shadow_restore_valid;
  assign o_csr_overflow     = ~i_fence & csr_overflow;
  assign o_store_report     = ~i_fence & (rf_report | csr_report);
  assign o_store_tag_report = ~i_fence & (rf_tag_report | csr_tag_report);
  assign o_store_corrected  = ~i_fence & (rf_corrected | csr_corrected | shadow_corrected);
  assign o_store_double     = ~i_fence & (rf_double | csr_double | shadow_double);
  assign o_repair_written   = ~i_fence & (rf_repair_written | csr_repair_written);
  assign o_restore_fail     = ~i_fence & shadow_restore_fail;

  // Pick the first finding for the signature
  always_comb begin
    finding           = 1'b1;
    finding_structure = SIG_RESTORE;
    finding_word      = '0;
    if (rf_double) begin
      finding_structure = rf_double_structure;
      finding_word      = rf_double_word;
    end else if (csr_double) begin
      finding_structure = csr_double_structure;
      finding_word      = csr_double_word;
    end else if (shadow_double) begin
      finding_structure = SIG_SNAPSHOT;
      finding_word      = shadow_double_slice;
    end else if (rf_report) begin
      finding_structure = rf_report_structure;
      finding_word      = rf_report_word;
    end else if (csr_report) begin
      finding_structure = csr_report_structure;
      finding_word      = csr_report_word;
    end else if (!shadow_restore_fail) begin
      finding = 1'b0;
    end
  end

  always_comb begin
    signature = '0;
    if (finding && !i_fence) begin
      signature.source         = SOURCE;
      signature.location[11:8] = finding_structure;
      signature.location[6:0]  = finding_word;
    end
  end

  assign o_store_signature = signature;

  always_comb begin
    if (rf_double) begin
      o_store_where = rf_double_where;
    end else if (csr_double) begin
      o_store_where = csr_double_where;
    end else begin
      o_store_where = STORE_SNAPSHOT;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_distance_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_rollback_valid |-> 32'(i_rollback_distance) <= WINDOW)
  else $error("rollback distance %0d beyond window %0d", i_rollback_distance, WINDOW);

  a_restore_with_rollback :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_restore_valid == (~i_fence & (i_rollback_valid | o_restrobe)))
  else $error("restore strobe without a rollback or a re-strobe");

  a_tag_report_is_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_store_tag_report |-> o_store_report)
  else $error("tag report without a covered-state report");

  a_scrub_index_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    32'(scrub_index_r) < SCRUB_WORDS)
  else $error("scrub index %0d beyond the last word", scrub_index_r);

  a_scrub_step_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    scrub_step |-> i_scrub_interval != '0)
  else $error("scrub step with the scrubber stopped");
`endif

endmodule
