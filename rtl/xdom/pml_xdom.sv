// Coprocessor link

module pml_xdom
  import pml_pkg::*;
#(
    parameter int WINDOW = 8,
    parameter int REACH = 4,
    parameter int PORT_WINDOW = 8,
    parameter int FIFO_DEPTH = 8,
    parameter int CUT_DEPTH = 2,
    parameter int CORE_PERIOD_PS = 2500,
    parameter int PORT_PERIOD_PS = 4000,
    localparam int SEQ_W = 6,
    localparam int EPOCH_W = 2,
    localparam int PTR_W = $clog2(FIFO_DEPTH) + 1,
    localparam int HEAD_W = SEQ_W + EPOCH_W,
    localparam int HEAD_CHECK_W = ecc_check_w(HEAD_W),
    localparam int REQ_ENTRY_W = HEAD_CHECK_W + HEAD_W + ecc_check_w(COP_REQ_W) + COP_REQ_W,
    localparam int RSP_ENTRY_W = HEAD_CHECK_W + HEAD_W + ecc_check_w(COP_RSP_W) + COP_RSP_W,
    localparam int CUT_W = SEQ_W + EPOCH_W + PTR_W + 3,
    localparam int CUT_ENTRY_W = ecc_check_w(CUT_W) + CUT_W,
    localparam int CUT_PTR_W = $clog2(CUT_DEPTH) + 1
) (
    // Core domain
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_rollback_valid,
    input  logic [        DIST_W-1:0] i_rollback_distance,
    input  logic                      i_hold,
    input  logic                      i_safe_state,
    input  logic                      i_req_valid,
    output logic                      o_req_ready,
    input  logic [     COP_REQ_W-1:0] i_req_data,
    output logic                      o_rsp_valid,
    input  logic                      i_rsp_ready,
    output logic [     COP_RSP_W-1:0] o_rsp_data,
    output logic [COP_RSP_CODE_W-1:0] o_rsp_word,
    output logic                      o_rsp_corrected,
    output logic                      o_report_valid,
    output logic [         AGE_W-1:0] o_report_age,
    output logic                      o_link_up,
    output logic                      o_data_fault,
    output logic                      o_cut_wait,

    // Port domain
    input  logic                 i_port_clk,
    input  logic                 i_port_rst_n,
    output logic                 o_cop_req_valid,
    input  logic                 i_cop_req_ready,
    output logic [COP_REQ_W-1:0] o_cop_req_data,
    input  logic                 i_cop_rsp_valid,
    output logic                 o_cop_rsp_ready,
    input  logic [COP_RSP_W-1:0] i_cop_rsp_data,
    output logic                 o_cop_rollback_valid,
    output logic [   DIST_W-1:0] o_cop_rollback_distance,
    input  logic                 i_cop_rollback_valid,
    input  logic [   DIST_W-1:0] i_cop_rollback_distance
);

  // Link state
  logic                   hub_ready;
  logic                   hub_live;
  logic                   hub_clear_n;
  logic                   port_ready;
  logic                   port_live;
  logic                   port_clear_n;
  logic                   port_fault;

  // Request stream, core to port
  logic                   req_push;
  logic                   req_space;
  logic [REQ_ENTRY_W-1:0] req_entry_in;
  logic [      PTR_W-1:0] req_wr_ptr;
  logic [REQ_ENTRY_W-1:0] req_entry_out;
  logic                   req_pop;
  logic [      PTR_W-1:0] req_rd_ptr;
  logic [      PTR_W-1:0] req_wr_ptr_seen;

  // Response stream, port to core
  logic                   rsp_push;
  logic                   rsp_space;
  logic [RSP_ENTRY_W-1:0] rsp_entry_in;
  logic [      PTR_W-1:0] rsp_wr_ptr;
  logic [RSP_ENTRY_W-1:0] rsp_entry_out;
  logic                   rsp_pop;
  logic [      PTR_W-1:0] rsp_rd_ptr;
  logic [      PTR_W-1:0] rsp_wr_ptr_seen;

  // Cuts in each direction
  logic                   req_cut_push;
  logic                   req_cut_space;
  logic [CUT_ENTRY_W-1:0] req_cut_in;
  logic                   req_cut_valid;
  logic [CUT_ENTRY_W-1:0] req_cut_out;
  logic [CUT_ENTRY_W-1:0] req_cut_next;
  logic                   req_cut_pop;
  logic                   rsp_cut_push;
  logic                   rsp_cut_space;
  logic [CUT_ENTRY_W-1:0] rsp_cut_in;
  logic                   rsp_cut_valid;
  logic [CUT_ENTRY_W-1:0] rsp_cut_out;
  logic [CUT_ENTRY_W-1:0] rsp_cut_next;
  logic                   rsp_cut_pop;

  // FIFO outputs that the transducers do not need
  logic                   req_valid_unused;
  logic                   rsp_valid_unused;
  logic [REQ_ENTRY_W-1:0] req_entry_next;
  logic [RSP_ENTRY_W-1:0] rsp_entry_next;
  logic [  CUT_PTR_W-1:0] req_cut_wr_ptr_unused;
  logic [  CUT_PTR_W-1:0] req_cut_rd_ptr_unused;
  logic [  CUT_PTR_W-1:0] req_cut_seen_unused;
  logic [  CUT_PTR_W-1:0] rsp_cut_wr_ptr_unused;
  logic [  CUT_PTR_W-1:0] rsp_cut_rd_ptr_unused;
  logic [  CUT_PTR_W-1:0] rsp_cut_seen_unused;

  pml_xdom_hub #(
      .WINDOW        (WINDOW),
      .REACH         (REACH),
      .FIFO_DEPTH    (FIFO_DEPTH),
      .CORE_PERIOD_PS(CORE_PERIOD_PS),
      .PORT_PERIOD_PS(PORT_PERIOD_PS)
  ) u_hub (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rollback_valid   (i_rollback_valid),
      .i_rollback_distance(i_rollback_distance),
      .i_hold             (i_hold),
      .i_safe_state       (i_safe_state),
      .o_report_valid     (o_report_valid),
      .o_report_age       (o_report_age),
      .o_link_up          (o_link_up),
      .o_data_fault       (o_data_fault),
      .o_cut_wait         (o_cut_wait),
      .i_req_valid        (i_req_valid),
      .o_req_ready        (o_req_ready),
      .i_req_data         (i_req_data),
      .o_rsp_valid        (o_rsp_valid),
      .i_rsp_ready        (i_rsp_ready),
      .o_rsp_data         (o_rsp_data),
      .o_rsp_word         (o_rsp_word),
      .o_rsp_corrected    (o_rsp_corrected),
      .o_link_ready       (hub_ready),
      .i_peer_ready       (port_ready),
      .o_link_live        (hub_live),
      .o_link_clear_n     (hub_clear_n),
      .o_req_push         (req_push),
      .i_req_space        (req_space),
      .o_req_entry        (req_entry_in),
      .i_req_wr_ptr       (req_wr_ptr),
      .o_req_cut_push     (req_cut_push),
      .i_req_cut_space    (req_cut_space),
      .o_req_cut          (req_cut_in),
      .i_rsp_entry        (rsp_entry_out),
      .i_rsp_entry_next   (rsp_entry_next),
      .i_rsp_rd_ptr       (rsp_rd_ptr),
      .i_rsp_wr_ptr       (rsp_wr_ptr_seen),
      .o_rsp_pop          (rsp_pop),
      .i_rsp_cut_valid    (rsp_cut_valid),
      .i_rsp_cut          (rsp_cut_out),
      .i_rsp_cut_next     (rsp_cut_next),
      .o_rsp_cut_pop      (rsp_cut_pop),
      .i_peer_fault       (port_fault),
      .i_peer_rst_n       (i_port_rst_n)
  );

  pml_xdom_port #(
      .PORT_WINDOW(PORT_WINDOW),
      .REACH      (REACH),
      .FIFO_DEPTH (FIFO_DEPTH)
  ) u_port (
      .i_port_clk             (i_port_clk),
      .i_port_rst_n           (i_port_rst_n),
      .o_cop_req_valid        (o_cop_req_valid),
      .i_cop_req_ready        (i_cop_req_ready),
      .o_cop_req_data         (o_cop_req_data),
      .i_cop_rsp_valid        (i_cop_rsp_valid),
      .o_cop_rsp_ready        (o_cop_rsp_ready),
      .i_cop_rsp_data         (i_cop_rsp_data),
      .o_cop_rollback_valid   (o_cop_rollback_valid),
      .o_cop_rollback_distance(o_cop_rollback_distance),
      .i_cop_rollback_valid   (i_cop_rollback_valid),
      .i_cop_rollback_distance(i_cop_rollback_distance),
      .o_link_ready           (port_ready),
      .i_peer_ready           (hub_ready),
      .o_link_live            (port_live),
      .o_link_clear_n         (port_clear_n),
      .o_data_fault           (port_fault),
      .i_req_entry            (req_entry_out),
      .i_req_entry_next       (req_entry_next),
      .i_req_rd_ptr           (req_rd_ptr),
      .i_req_wr_ptr           (req_wr_ptr_seen),
      .o_req_pop              (req_pop),
      .i_req_cut_valid        (req_cut_valid),
      .i_req_cut              (req_cut_out),
      .i_req_cut_next         (req_cut_next),
      .o_req_cut_pop          (req_cut_pop),
      .o_rsp_push             (rsp_push),
      .i_rsp_space            (rsp_space),
      .o_rsp_entry            (rsp_entry_in),
      .i_rsp_wr_ptr           (rsp_wr_ptr),
      .o_rsp_cut_push         (rsp_cut_push),
      .i_rsp_cut_space        (rsp_cut_space),
      .o_rsp_cut              (rsp_cut_in)
  );

  pml_async_fifo #(
      .WIDTH(REQ_ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_req_fifo (
      .i_wr_clk   (i_clk),
      .i_wr_rst_n (hub_clear_n),
      .i_wr_live  (hub_live),
      .i_wr_valid (req_push),
      .o_wr_ready (req_space),
      .i_wr_data  (req_entry_in),
      .o_wr_ptr   (req_wr_ptr),
      .i_rd_clk   (i_port_clk),
      .i_rd_rst_n (port_clear_n),
      .i_rd_live  (port_live),
      .o_rd_valid (req_valid_unused),
      .i_rd_pop   (req_pop),
      .o_rd_data  (req_entry_out),
      .o_rd_next_data(req_entry_next),
      .o_rd_ptr   (req_rd_ptr),
      .o_rd_wr_ptr(req_wr_ptr_seen)
  );

  pml_async_fifo #(
      .WIDTH(RSP_ENTRY_W),
      .DEPTH(FIFO_DEPTH)
  ) u_rsp_fifo (
      .i_wr_clk   (i_port_clk),
      .i_wr_rst_n (port_clear_n),
      .i_wr_live  (port_live),
      .i_wr_valid (rsp_push),
      .o_wr_ready (rsp_space),
      .i_wr_data  (rsp_entry_in),
      .o_wr_ptr   (rsp_wr_ptr),
      .i_rd_clk   (i_clk),
      .i_rd_rst_n (hub_clear_n),
      .i_rd_live  (hub_live),
      .o_rd_valid (rsp_valid_unused),
      .i_rd_pop   (rsp_pop),
      .o_rd_data  (rsp_entry_out),
      .o_rd_next_data(rsp_entry_next),
      .o_rd_ptr   (rsp_rd_ptr),
      .o_rd_wr_ptr(rsp_wr_ptr_seen)
  );

  pml_async_fifo #(
      .WIDTH(CUT_ENTRY_W),
      .DEPTH(CUT_DEPTH)
  ) u_req_cut_fifo (
      .i_wr_clk   (i_clk),
      .i_wr_rst_n (hub_clear_n),
      .i_wr_live  (hub_live),
      .i_wr_valid (req_cut_push),
      .o_wr_ready (req_cut_space),
      .i_wr_data  (req_cut_in),
      .o_wr_ptr   (req_cut_wr_ptr_unused),
      .i_rd_clk   (i_port_clk),
      .i_rd_rst_n (port_clear_n),
      .i_rd_live  (port_live),
      .o_rd_valid (req_cut_valid),
      .i_rd_pop   (req_cut_pop),
      .o_rd_data  (req_cut_out),
      .o_rd_next_data(req_cut_next),
      .o_rd_ptr   (req_cut_rd_ptr_unused),
      .o_rd_wr_ptr(req_cut_seen_unused)
  );

  pml_async_fifo #(
      .WIDTH(CUT_ENTRY_W),
      .DEPTH(CUT_DEPTH)
  ) u_rsp_cut_fifo (
      .i_wr_clk   (i_port_clk),
      .i_wr_rst_n (port_clear_n),
      .i_wr_live  (port_live),
      .i_wr_valid (rsp_cut_push),
      .o_wr_ready (rsp_cut_space),
      .i_wr_data  (rsp_cut_in),
      .o_wr_ptr   (rsp_cut_wr_ptr_unused),
      .i_rd_clk   (i_clk),
      .i_rd_rst_n (hub_clear_n),
      .i_rd_live  (hub_live),
      .o_rd_valid (rsp_cut_valid),
      .i_rd_pop   (rsp_cut_pop),
      .o_rd_data  (rsp_cut_out),
      .o_rd_next_data(rsp_cut_next),
      .o_rd_ptr   (rsp_cut_rd_ptr_unused),
      .o_rd_wr_ptr(rsp_cut_seen_unused)
  );

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  // The counts are compared on the core clock once both sides have been idle
  // for a few core cycles, so the port-domain values are stable.
  localparam int SETTLE = 8;

  logic [ SEQ_W-1:0] hub_sent;
  logic [ SEQ_W-1:0] hub_taken;
  logic [ SEQ_W-1:0] port_sent;
  logic [ SEQ_W-1:0] port_taken;
  logic              link_idle;
  logic [SETTLE-1:0] idle_q;

  assign hub_sent = u_hub.u_end.send_next_r;
  assign hub_taken = u_hub.u_end.recv_next_r;
  assign port_sent = u_port.u_end.send_next_r;
  assign port_taken = u_port.u_end.recv_next_r;
  assign link_idle = hub_live && port_live && !req_push && !rsp_push
      && req_wr_ptr == req_rd_ptr && rsp_wr_ptr == rsp_rd_ptr
      && !req_cut_valid && !rsp_cut_valid && !req_cut_push && !rsp_cut_push
      && !u_hub.u_end.pend_r && !u_port.u_end.pend_r
      && u_hub.u_end.unanswered_r == '0 && u_port.u_end.unanswered_r == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) idle_q <= '0;
    else idle_q <= {idle_q[SETTLE-2:0], link_idle};
  end

  a_counts_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      link_idle && &idle_q |-> hub_sent == port_taken && port_sent == hub_taken)
  else
    $error(
        "transaction counts differ: hub sent %0d, port took %0d, port sent %0d, hub took %0d",
        hub_sent,
        port_taken,
        port_sent,
        hub_taken
    );
`endif

endmodule
