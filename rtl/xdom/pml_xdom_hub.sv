// Hub-side link transducer

module pml_xdom_hub
  import pml_pkg::*;
#(
    parameter int WINDOW = 8,
    parameter int REACH = 4,
    parameter int FIFO_DEPTH = 8,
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
    localparam int CUT_ENTRY_W = ecc_check_w(CUT_W) + CUT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Coordinator
    input  logic              i_rollback_valid,
    input  logic [DIST_W-1:0] i_rollback_distance,
    input  logic              i_hold,
    input  logic              i_safe_state,
    output logic              o_report_valid,
    output logic [ AGE_W-1:0] o_report_age,
    output logic              o_link_up,
    output logic              o_data_fault,
    output logic              o_cut_wait,

    // Primary channel
    input  logic                      i_req_valid,
    output logic                      o_req_ready,
    input  logic [     COP_REQ_W-1:0] i_req_data,
    output logic                      o_rsp_valid,
    input  logic                      i_rsp_ready,
    output logic [     COP_RSP_W-1:0] o_rsp_data,
    output logic [COP_RSP_CODE_W-1:0] o_rsp_word,
    output logic                      o_rsp_corrected,

    // Link state
    output logic o_link_ready,
    input  logic i_peer_ready,
    output logic o_link_live,
    output logic o_link_clear_n,

    // Request stream and cuts
    output logic                   o_req_push,
    input  logic                   i_req_space,
    output logic [REQ_ENTRY_W-1:0] o_req_entry,
    input  logic [      PTR_W-1:0] i_req_wr_ptr,
    output logic                   o_req_cut_push,
    input  logic                   i_req_cut_space,
    output logic [CUT_ENTRY_W-1:0] o_req_cut,

    // Response stream and cuts
    input  logic [RSP_ENTRY_W-1:0] i_rsp_entry,
    input  logic [RSP_ENTRY_W-1:0] i_rsp_entry_next,
    input  logic [      PTR_W-1:0] i_rsp_rd_ptr,
    input  logic [      PTR_W-1:0] i_rsp_wr_ptr,
    output logic                   o_rsp_pop,
    input  logic                   i_rsp_cut_valid,
    input  logic [CUT_ENTRY_W-1:0] i_rsp_cut,
    input  logic [CUT_ENTRY_W-1:0] i_rsp_cut_next,
    output logic                   o_rsp_cut_pop,

    // Port-side fault and port reset pin, asynchronous
    input logic i_peer_fault,
    input logic i_peer_rst_n
);

  // Response guard in core cycles
  // The port writes the cut for a coprocessor rollback in the cycle of the
  // report, at most REACH port cycles after the response it voids. Each
  // response is held long enough that such a cut, a core cycle of phase
  // later, is reported within the window, with one cycle to spare.
  localparam int SPREAD = (REACH * PORT_PERIOD_PS) / CORE_PERIOD_PS + 1;
  localparam int GUARD = (SPREAD + 3 > WINDOW) ? SPREAD + 3 - WINDOW : 0;

  logic              up;
  logic              quiet;
  logic              void_valid;
  logic              void_ok;
  logic [DIST_W-1:0] void_age;
  logic              report_r;
  logic [ AGE_W-1:0] report_age_r;
  logic              fault;
  logic              peer_fault;
  logic              held;
  logic              peer_out_of_reset;

  // Keep the link down while the port's reset pin is asserted
  // A port whose clock is stopped in reset never resets its own flops, so
  // its link ready and fault are not to be trusted until the pin is released.
  pml_sync #(
      .WIDTH(1)
  ) u_peer_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_peer_rst_n),
      .o_sync (peer_out_of_reset)
  );

  pml_xdom_link u_link (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (!i_safe_state & peer_out_of_reset),
      .i_quiet     (quiet),
      .i_peer_ready(i_peer_ready),
      .o_ready     (o_link_ready),
      .o_up        (up),
      .o_clear_n   (o_link_clear_n)
  );

  pml_xdom_end #(
      .WINDOW        (WINDOW),
      .SEND_W        (COP_REQ_W),
      .RECV_W        (COP_RSP_W),
      .FIFO_DEPTH    (FIFO_DEPTH),
      .GUARD         (GUARD),
      .OWE_DELIVERIES(1'b1),
      .LOST_DATA     ('1)
  ) u_end (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_up                (up),
      .i_rollback_valid    (i_rollback_valid),
      .i_rollback_distance (i_rollback_distance),
      .i_rollback_asks     (1'b1),
      .i_hold              (i_hold),
      .i_send_valid        (i_req_valid),
      .o_send_ready        (o_req_ready),
      .i_send_data         (i_req_data),
      .o_stream_valid      (o_req_push),
      .i_stream_ready      (i_req_space),
      .o_stream_data       (o_req_entry),
      .i_stream_ptr        (i_req_wr_ptr),
      .o_cut_valid         (o_req_cut_push),
      .i_cut_ready         (i_req_cut_space),
      .o_cut_data          (o_req_cut),
      .i_peer_data         (i_rsp_entry),
      .i_peer_next_data    (i_rsp_entry_next),
      .i_peer_ptr          (i_rsp_rd_ptr),
      .i_peer_wr_ptr       (i_rsp_wr_ptr),
      .o_peer_pop          (o_rsp_pop),
      .i_peer_cut_valid    (i_rsp_cut_valid),
      .i_peer_cut_data     (i_rsp_cut),
      .i_peer_cut_next_data(i_rsp_cut_next),
      .o_peer_cut_pop      (o_rsp_cut_pop),
      .o_deliver_valid     (o_rsp_valid),
      .i_deliver_ready     (i_rsp_ready),
      .o_deliver_data      (o_rsp_data),
      .o_deliver_word      (o_rsp_word),
      .o_deliver_corrected (o_rsp_corrected),
      .o_void_valid        (void_valid),
      .o_void_ok           (void_ok),
      .o_void_age          (void_age),
      .o_fault             (fault),
      .o_held              (held),
      .o_quiet             (quiet)
  );

  // Report a void delivery to the coordinator
  // The report leaves a cycle after the cut, so its age is one more than the
  // monitor position. A delivery beyond the window reports past N, which
  // escalates.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_r     <= 1'b0;
      report_age_r <= '0;
    end else begin
      report_r     <= void_valid;
      report_age_r <= void_ok ? AGE_W'(void_age) + AGE_W'(1) : AGE_W'(WINDOW + 1);
    end
  end

  // Bring the port-side fault into the core domain
  // It counts only while the link is up, because the port's flops hold
  // their power-up values while its clock is stopped in reset.
  pml_sync #(
      .WIDTH(1)
  ) u_peer_fault (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_peer_fault),
      .o_sync (peer_fault)
  );

  assign o_data_fault   = fault | (peer_fault & up);
  assign o_cut_wait     = held & up;

  assign o_report_valid = report_r;
  assign o_report_age   = report_age_r;
  assign o_link_up      = up;
  assign o_link_live    = up;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_report_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      report_r |-> 32'(report_age_r) + 1 <= WINDOW)
  else $error("link report of age %0d gives a distance beyond the window", report_age_r);

  a_no_request_in_safe_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_safe_state |-> !o_req_push)
  else $error("request sent in the safe state");
`endif

endmodule
