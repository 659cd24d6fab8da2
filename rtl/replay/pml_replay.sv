// Replay buffer for responses and interrupts

module pml_replay
  import pml_pkg::*;
#(
    parameter  int WINDOW     = 8,
    parameter  int AXI_DATA_W = 128,
    parameter  int R_DEPTH    = 16,
    parameter  int B_DEPTH    = 8,
    parameter  int IRQ_DEPTH  = 4,
    localparam int R_WORD_W   = r_word_w(AXI_DATA_W)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_hold,
    input logic              i_safe_state,

    // SoC side
    input  logic                  i_m_axi_rvalid,
    output logic                  o_m_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic [AXI_RESP_W-1:0] i_m_axi_rresp,
    input  logic                  i_m_axi_rlast,
    input  logic                  i_m_axi_bvalid,
    output logic                  o_m_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [AXI_RESP_W-1:0] i_m_axi_bresp,
    input  logic                  i_irq_valid,
    output logic                  o_irq_ready,
    input  logic [  IRQ_ID_W-1:0] i_irq_id,

    // Primary side
    output logic                  o_axi_rvalid,
    input  logic                  i_axi_rready,
    output logic [  AXI_ID_W-1:0] o_axi_rid,
    output logic [AXI_DATA_W-1:0] o_axi_rdata,
    output logic [AXI_RESP_W-1:0] o_axi_rresp,
    output logic                  o_axi_rlast,
    output logic [  R_WORD_W-1:0] o_axi_r_word,
    output logic                  o_axi_bvalid,
    input  logic                  i_axi_bready,
    output logic [  AXI_ID_W-1:0] o_axi_bid,
    output logic [AXI_RESP_W-1:0] o_axi_bresp,
    output logic [  B_WORD_W-1:0] o_axi_b_word,
    output logic                  o_irq_valid,
    output logic [  IRQ_ID_W-1:0] o_irq_id,
    output logic [IRQ_WORD_W-1:0] o_irq_word,
    input  logic                  i_irq_ack,
    output logic                  o_uncorrectable,
    output logic                  o_corrected
);

  localparam int LANES = AXI_DATA_W / TCM_DATA_W;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_RESP_W-1:0] resp;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } r_entry_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_RESP_W-1:0] resp;
  } b_entry_t;

  r_entry_t r_in;
  r_entry_t r_out;
  b_entry_t b_in;
  b_entry_t b_out;
  logic     r_bad;
  logic     b_bad;
  logic     irq_bad;
  logic     r_corrected;
  logic     b_corrected;
  logic     irq_corrected;
  logic     uncorrectable_r;

  // R log
  assign r_in = '{
          id: i_m_axi_rid,
          resp: i_m_axi_rresp,
          last: i_m_axi_rlast,
          data: i_m_axi_rdata
      };

  pml_replay_log #(
      .WINDOW  (WINDOW),
      .LANES   (LANES),
      .FIELDS_W(R_FIELDS_W),
      .DEPTH   (R_DEPTH)
  ) u_r (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rollback_valid   (i_rollback_valid),
      .i_rollback_distance(i_rollback_distance),
      .i_hold             (i_hold),
      .i_safe_state       (i_safe_state),
      .i_in_valid         (i_m_axi_rvalid),
      .o_in_ready         (o_m_axi_rready),
      .i_in_data          (r_in),
      .o_out_valid        (o_axi_rvalid),
      .i_out_ready        (i_axi_rready),
      .o_out_data         (r_out),
      .o_out_word         (o_axi_r_word),
      .o_out_bad          (r_bad),
      .o_out_corrected    (r_corrected)
  );

  assign o_axi_rid = r_out.id;
  assign o_axi_rdata = r_out.data;
  assign o_axi_rresp = r_out.resp;
  assign o_axi_rlast = r_out.last;

  // B log
  assign b_in = '{id: i_m_axi_bid, resp: i_m_axi_bresp};

  pml_replay_log #(
      .WINDOW  (WINDOW),
      .LANES   (0),
      .FIELDS_W(B_FIELDS_W),
      .DEPTH   (B_DEPTH)
  ) u_b (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rollback_valid   (i_rollback_valid),
      .i_rollback_distance(i_rollback_distance),
      .i_hold             (i_hold),
      .i_safe_state       (i_safe_state),
      .i_in_valid         (i_m_axi_bvalid),
      .o_in_ready         (o_m_axi_bready),
      .i_in_data          (b_in),
      .o_out_valid        (o_axi_bvalid),
      .i_out_ready        (i_axi_bready),
      .o_out_data         (b_out),
      .o_out_word         (o_axi_b_word),
      .o_out_bad          (b_bad),
      .o_out_corrected    (b_corrected)
  );

  assign o_axi_bid   = b_out.id;
  assign o_axi_bresp = b_out.resp;

  // Interrupt log
  pml_replay_log #(
      .WINDOW  (WINDOW),
      .LANES   (0),
      .FIELDS_W(IRQ_ID_W),
      .DEPTH   (IRQ_DEPTH)
  ) u_irq (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rollback_valid   (i_rollback_valid),
      .i_rollback_distance(i_rollback_distance),
      .i_hold             (i_hold),
      .i_safe_state       (i_safe_state),
      .i_in_valid         (i_irq_valid),
      .o_in_ready         (o_irq_ready),
      .i_in_data          (i_irq_id),
      .o_out_valid        (o_irq_valid),
      .i_out_ready        (i_irq_ack),
      .o_out_data         (o_irq_id),
      .o_out_word         (o_irq_word),
      .o_out_bad          (irq_bad),
      .o_out_corrected    (irq_corrected)
  );

  // Report every cycle in which a log holds back an uncorrectable entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      uncorrectable_r <= 1'b0;
    end else begin
      uncorrectable_r <= r_bad | b_bad | irq_bad;
    end
  end

  assign o_uncorrectable = uncorrectable_r;

  // Flag the primary's handshakes of corrected entries
  assign o_corrected = r_corrected | b_corrected | irq_corrected;

  // Assertions
`ifndef SYNTHESIS
  if ($bits(r_entry_t) != AXI_DATA_W + R_FIELDS_W) begin : g_r_fields_check
    $error("R entry fields are %0d bits, not %0d", $bits(r_entry_t) - AXI_DATA_W, R_FIELDS_W);
  end

  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_distance_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_rollback_valid |-> i_rollback_distance != '0 && 32'(i_rollback_distance) <= WINDOW)
  else $error("rollback distance %0d outside 1 to %0d", i_rollback_distance, WINDOW);

  a_nothing_in_safe_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_safe_state |-> !o_axi_rvalid && !o_axi_bvalid && !o_irq_valid)
  else $error("presentation to the core in the safe state");

  a_drain_in_safe_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $past(
      i_safe_state
  ) && i_safe_state |-> o_m_axi_rready && o_m_axi_bready && o_irq_ready)
  else $error("SoC-side ready low in the safe state");
`endif

endmodule
