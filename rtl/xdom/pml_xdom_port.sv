// Port-side link transducer

module pml_xdom_port
  import pml_pkg::*;
#(
    parameter  int PORT_WINDOW  = 8,
    parameter  int REACH        = 4,
    parameter  int FIFO_DEPTH   = 8,
    localparam int SEQ_W        = 6,
    localparam int EPOCH_W      = 2,
    localparam int PTR_W        = $clog2(FIFO_DEPTH) + 1,
    localparam int HEAD_W       = SEQ_W + EPOCH_W,
    localparam int HEAD_CHECK_W = ecc_check_w(HEAD_W),
    localparam int REQ_ENTRY_W  = HEAD_CHECK_W + HEAD_W + ecc_check_w(COP_REQ_W) + COP_REQ_W,
    localparam int RSP_ENTRY_W  = HEAD_CHECK_W + HEAD_W + ecc_check_w(COP_RSP_W) + COP_RSP_W,
    localparam int CUT_W        = SEQ_W + EPOCH_W + PTR_W + 3,
    localparam int CUT_ENTRY_W  = ecc_check_w(CUT_W) + CUT_W
) (
    input logic i_port_clk,
    input logic i_port_rst_n,

    // Coprocessor
    output logic                 o_cop_req_valid,
    input  logic                 i_cop_req_ready,
    output logic [COP_REQ_W-1:0] o_cop_req_data,
    input  logic                 i_cop_rsp_valid,
    output logic                 o_cop_rsp_ready,
    input  logic [COP_RSP_W-1:0] i_cop_rsp_data,
    output logic                 o_cop_rollback_valid,
    output logic [   DIST_W-1:0] o_cop_rollback_distance,
    input  logic                 i_cop_rollback_valid,
    input  logic [   DIST_W-1:0] i_cop_rollback_distance,

    // Link state
    output logic o_link_ready,
    input  logic i_peer_ready,
    output logic o_link_live,
    output logic o_link_clear_n,
    output logic o_data_fault,

    // Request stream and cuts
    input  logic [REQ_ENTRY_W-1:0] i_req_entry,
    input  logic [REQ_ENTRY_W-1:0] i_req_entry_next,
    input  logic [      PTR_W-1:0] i_req_rd_ptr,
    input  logic [      PTR_W-1:0] i_req_wr_ptr,
    output logic                   o_req_pop,
    input  logic                   i_req_cut_valid,
    input  logic [CUT_ENTRY_W-1:0] i_req_cut,
    input  logic [CUT_ENTRY_W-1:0] i_req_cut_next,
    output logic                   o_req_cut_pop,

    // Response stream and cuts
    output logic                   o_rsp_push,
    input  logic                   i_rsp_space,
    output logic [RSP_ENTRY_W-1:0] o_rsp_entry,
    input  logic [      PTR_W-1:0] i_rsp_wr_ptr,
    output logic                   o_rsp_cut_push,
    input  logic                   i_rsp_cut_space,
    output logic [CUT_ENTRY_W-1:0] o_rsp_cut
);

  localparam int REQ_WORD_W = ecc_check_w(COP_REQ_W) + COP_REQ_W;

  logic                  rst_n;
  logic                  up;
  logic                  quiet;
  logic                  void_valid;
  logic                  void_ok;
  logic [    DIST_W-1:0] void_age;
  logic                  command_r;
  logic [    DIST_W-1:0] command_distance_r;
  logic                  rollback_valid;
  logic [    DIST_W-1:0] rollback_distance;
  logic                  held_unused;
  logic [REQ_WORD_W-1:0] word_unused;
  logic                  corrected_unused;

  pml_reset_sync #(
      .STAGES(2)
  ) u_reset_sync (
      .i_clk  (i_port_clk),
      .i_rst_n(i_port_rst_n),
      .o_rst_n(rst_n)
  );

  pml_xdom_link u_link (
      .i_clk       (i_port_clk),
      .i_rst_n     (rst_n),
      .i_enable    (1'b1),
      .i_quiet     (quiet),
      .i_peer_ready(i_peer_ready),
      .o_ready     (o_link_ready),
      .o_up        (up),
      .o_clear_n   (o_link_clear_n)
  );

  // Command a rollback that undoes the earliest void consumption
  // The command leaves a cycle after the cut, so the distance is one more
  // than the monitor position and also undoes the cut's own cycle.
  always_ff @(posedge i_port_clk) begin
    if (!rst_n) begin
      command_r          <= 1'b0;
      command_distance_r <= '0;
    end else begin
      command_r          <= void_valid;
      command_distance_r <= void_ok ? void_age + DIST_W'(1) : DIST_W'(PORT_WINDOW + 1);
    end
  end

  // Merge the command with a rollback that the coprocessor reports itself
  // In a cycle with both, the coprocessor rolls back the larger distance.
  assign rollback_valid = command_r | i_cop_rollback_valid;

  always_comb begin
    rollback_distance = command_r ? command_distance_r : '0;
    if (i_cop_rollback_valid && i_cop_rollback_distance > rollback_distance) begin
      rollback_distance = i_cop_rollback_distance;
    end
  end

  pml_xdom_end #(
      .WINDOW        (PORT_WINDOW),
      .SEND_W        (COP_RSP_W),
      .RECV_W        (COP_REQ_W),
      .FIFO_DEPTH    (FIFO_DEPTH),
      .GUARD         (0),
      .OWE_DELIVERIES(1'b0),
      .EARLY_ANSWER  (1'b1),
      .LOST_DATA     ('0)
  ) u_end (
      .i_clk               (i_port_clk),
      .i_rst_n             (rst_n),
      .i_up                (up),
      .i_rollback_valid    (rollback_valid),
      .i_rollback_distance (rollback_distance),
      .i_rollback_asks     (i_cop_rollback_valid),
      .i_hold              (1'b0),
      .i_send_valid        (i_cop_rsp_valid),
      .o_send_ready        (o_cop_rsp_ready),
      .i_send_data         (i_cop_rsp_data),
      .o_stream_valid      (o_rsp_push),
      .i_stream_ready      (i_rsp_space),
      .o_stream_data       (o_rsp_entry),
      .i_stream_ptr        (i_rsp_wr_ptr),
      .o_cut_valid         (o_rsp_cut_push),
      .i_cut_ready         (i_rsp_cut_space),
      .o_cut_data          (o_rsp_cut),
      .i_peer_data         (i_req_entry),
      .i_peer_next_data    (i_req_entry_next),
      .i_peer_ptr          (i_req_rd_ptr),
      .i_peer_wr_ptr       (i_req_wr_ptr),
      .o_peer_pop          (o_req_pop),
      .i_peer_cut_valid    (i_req_cut_valid),
      .i_peer_cut_data     (i_req_cut),
      .i_peer_cut_next_data(i_req_cut_next),
      .o_peer_cut_pop      (o_req_cut_pop),
      .o_deliver_valid     (o_cop_req_valid),
      .i_deliver_ready     (i_cop_req_ready),
      .o_deliver_data      (o_cop_req_data),
      .o_deliver_word      (word_unused),
      .o_deliver_corrected (corrected_unused),
      .o_void_valid        (void_valid),
      .o_void_ok           (void_ok),
      .o_void_age          (void_age),
      .o_fault             (o_data_fault),
      .o_held              (held_unused),
      .o_quiet             (quiet)
  );

  assign o_cop_rollback_valid    = command_r;
  assign o_cop_rollback_distance = command_distance_r;
  assign o_link_live             = up;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_port_clk),
      .i_rst_n(rst_n),
      .o_on   (checks_on)
  );

  a_own_rollback_reach :
  assert property (@(posedge i_port_clk) disable iff (!rst_n || !checks_on)
      i_cop_rollback_valid |-> 32'(i_cop_rollback_distance) <= REACH
          && i_cop_rollback_distance != '0)
  else $error("coprocessor rollback of %0d beyond its reach %0d", i_cop_rollback_distance, REACH);

  a_command_in_window :
  assert property (@(posedge i_port_clk) disable iff (!rst_n || !checks_on)
      command_r |-> 32'(command_distance_r) <= PORT_WINDOW + 1)
  else $error("commanded rollback of %0d beyond the port window", command_distance_r);

  a_no_transfer_in_reset :
  assert property (@(posedge i_port_clk) disable iff (!checks_on) !rst_n |=> !o_cop_req_valid && !o_cop_rsp_ready)
  else $error("port offers a transfer in reset");
`endif

endmodule
