// Covered state of one channel

module pml_chan
  import pml_pkg::*;
#(
    parameter int XLEN       = 64,
    parameter int ISSUE      = 2,
    parameter int READ_PORTS = 4,
    parameter int WINDOW     = 8,
    parameter int CSR_SLOTS  = 2,
    parameter int STATE_W    = 1024
) (
    input logic i_clk,
    input logic i_rst_n,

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

    output logic o_csr_overflow
);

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
      .o_rd_data          (o_rf_rd_data)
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
      .o_overflow         (o_csr_overflow)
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
      .o_restore_valid    (o_restore_valid),
      .o_restore_state    (o_restore_state)
  );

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
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_restore_valid == i_rollback_valid)
  else $error("restore strobe without a rollback");
`endif

endmodule
