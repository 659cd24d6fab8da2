// Commit buffer and AXI4 egress

module pml_commit
  import pml_pkg::*;
#(
    parameter  int WINDOW     = 8,
    parameter  int AXI_DATA_W = 128,
    parameter  int DEPTH      = 2 ** $clog2(WINDOW + 2),
    localparam int AXI_STRB_W = AXI_DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_safe_state,

    // Core side
    input  logic                   i_axi_awvalid,
    output logic                   o_axi_awready,
    input  logic [   AXI_ID_W-1:0] i_axi_awid,
    input  logic [ AXI_ADDR_W-1:0] i_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] i_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] i_axi_awsize,
    input  logic [AXI_BURST_W-1:0] i_axi_awburst,
    input  logic                   i_axi_awlock,
    input  logic [AXI_CACHE_W-1:0] i_axi_awcache,
    input  logic [ AXI_PROT_W-1:0] i_axi_awprot,
    input  logic [  AXI_QOS_W-1:0] i_axi_awqos,
    input  logic                   i_axi_wvalid,
    output logic                   o_axi_wready,
    input  logic [ AXI_DATA_W-1:0] i_axi_wdata,
    input  logic [ AXI_STRB_W-1:0] i_axi_wstrb,
    input  logic                   i_axi_wlast,
    input  logic                   i_axi_arvalid,
    output logic                   o_axi_arready,
    input  logic [   AXI_ID_W-1:0] i_axi_arid,
    input  logic [ AXI_ADDR_W-1:0] i_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] i_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] i_axi_arsize,
    input  logic [AXI_BURST_W-1:0] i_axi_arburst,
    input  logic                   i_axi_arlock,
    input  logic [AXI_CACHE_W-1:0] i_axi_arcache,
    input  logic [ AXI_PROT_W-1:0] i_axi_arprot,
    input  logic [  AXI_QOS_W-1:0] i_axi_arqos,

    // Egress
    output logic                   o_m_axi_awvalid,
    input  logic                   i_m_axi_awready,
    output logic [   AXI_ID_W-1:0] o_m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] o_m_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] o_m_axi_awsize,
    output logic [AXI_BURST_W-1:0] o_m_axi_awburst,
    output logic                   o_m_axi_awlock,
    output logic [AXI_CACHE_W-1:0] o_m_axi_awcache,
    output logic [ AXI_PROT_W-1:0] o_m_axi_awprot,
    output logic [  AXI_QOS_W-1:0] o_m_axi_awqos,
    output logic                   o_m_axi_wvalid,
    input  logic                   i_m_axi_wready,
    output logic [ AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic                   o_m_axi_wlast,
    output logic                   o_m_axi_arvalid,
    input  logic                   i_m_axi_arready,
    output logic [   AXI_ID_W-1:0] o_m_axi_arid,
    output logic [ AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic [  AXI_LEN_W-1:0] o_m_axi_arlen,
    output logic [ AXI_SIZE_W-1:0] o_m_axi_arsize,
    output logic [AXI_BURST_W-1:0] o_m_axi_arburst,
    output logic                   o_m_axi_arlock,
    output logic [AXI_CACHE_W-1:0] o_m_axi_arcache,
    output logic [ AXI_PROT_W-1:0] o_m_axi_arprot,
    output logic [  AXI_QOS_W-1:0] o_m_axi_arqos,

    // Responses, observed only
    input logic i_m_axi_bvalid,
    input logic i_m_axi_bready,
    input logic i_m_axi_rvalid,
    input logic i_m_axi_rready,
    input logic i_m_axi_rlast,

    output logic o_idle,
    output logic o_uncorrectable,
    output logic o_corrected
);

  localparam int ADDR_CH_W = AXI_ADDR_CH_W;
  localparam int LANES = AXI_DATA_W / TCM_DATA_W;
  localparam int W_FIELDS_W = AXI_STRB_W + 1;
  localparam int LEN_STORE_W = AXI_LEN_W + ecc_check_w(AXI_LEN_W);
  localparam int BURST_PTR_W = $clog2(DEPTH);
  localparam int BURST_COUNT_W = BURST_PTR_W + 1;

  // Outstanding transactions are capped so that the counters cannot wrap.
  localparam int ISSUED_W = 8;
  localparam logic [ISSUED_W-1:0] ISSUED_MAX = '1;

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0]  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic                   lock;
    logic [AXI_CACHE_W-1:0] cache;
    logic [AXI_PROT_W-1:0]  prot;
    logic [AXI_QOS_W-1:0]   qos;
  } addr_ch_t;

  typedef struct packed {
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } w_ch_t;

  addr_ch_t                     aw_in;
  addr_ch_t                     aw_out;
  addr_ch_t                     ar_in;
  addr_ch_t                     ar_out;
  w_ch_t                        w_in;
  w_ch_t                        w_out;
  logic                         aw_corrected;
  logic                         w_corrected;
  logic                         ar_corrected;
  logic                         burst_len_single;
  logic                         w_lane_bad;
  logic                         w_field_bad;
  logic                         aw_lane_bad;
  logic                         aw_field_bad;
  logic                         ar_lane_bad;
  logic                         ar_field_bad;
  logic                         burst_len_lane_bad;
  logic                         aw_fault;
  logic                         w_fault;
  logic                         ar_fault;
  logic                         uncorrectable_r;

  logic                         aw_permit;
  logic                         aw_valid;
  logic                         aw_shown;
  logic                         aw_empty;
  logic                         aw_new;
  logic                         w_permit;
  logic                         w_queue_valid;
  logic                         w_shown;
  logic                         w_empty;
  logic                         ar_permit;
  logic                         ar_valid;
  logic                         ar_shown;
  logic                         ar_empty;

  // Bursts whose AW has been presented and whose last W beat has not left
  logic     [  BURST_PTR_W-1:0] burst_wr_ptr_r;
  logic     [  BURST_PTR_W-1:0] burst_rd_ptr_r;
  logic     [BURST_COUNT_W-1:0] burst_count_r;
  logic     [BURST_COUNT_W-1:0] burst_count_nxt;
  logic                         burst_room_r;
  logic     [  LEN_STORE_W-1:0] burst_len_in;
  logic     [  LEN_STORE_W-1:0] burst_len_word;
  logic     [    AXI_LEN_W-1:0] burst_len;
  logic                         burst_len_bad;
  logic                         burst_fault;
  logic     [    AXI_LEN_W-1:0] beat_len;
  logic                         burst_done;

  // W burst in progress on the egress
  logic                         burst_any_r;
  logic     [    AXI_LEN_W-1:0] beat_r;
  logic                         pad_valid;
  logic                         w_accept;
  logic                         w_counted_last;

  // Transactions issued and not yet answered
  logic     [     ISSUED_W-1:0] write_issued_r;
  logic     [     ISSUED_W-1:0] write_issued_nxt;
  logic     [     ISSUED_W-1:0] read_issued_r;
  logic     [     ISSUED_W-1:0] read_issued_nxt;
  logic                         write_room_r;
  logic                         read_room_r;
  logic                         b_done;
  logic                         r_done;
  logic                         ar_new;

  // Pack the core-side channels
  assign aw_in = '{
          id: i_axi_awid,
          addr: i_axi_awaddr,
          len: i_axi_awlen,
          size: i_axi_awsize,
          burst: i_axi_awburst,
          lock: i_axi_awlock,
          cache: i_axi_awcache,
          prot: i_axi_awprot,
          qos: i_axi_awqos
      };

  assign ar_in = '{
          id: i_axi_arid,
          addr: i_axi_araddr,
          len: i_axi_arlen,
          size: i_axi_arsize,
          burst: i_axi_arburst,
          lock: i_axi_arlock,
          cache: i_axi_arcache,
          prot: i_axi_arprot,
          qos: i_axi_arqos
      };

  assign w_in = '{strb: i_axi_wstrb, last: i_axi_wlast, data: i_axi_wdata};

  // AW queue
  assign aw_permit = burst_room_r & write_room_r;

  pml_commit_queue #(
      .WINDOW  (WINDOW),
      .LANES   (0),
      .FIELDS_W(ADDR_CH_W),
      .DEPTH   (DEPTH),
      .HOLD_BAD(1'b1)
  ) u_aw (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rollback_valid   (i_rollback_valid),
      .i_rollback_distance(i_rollback_distance),
      .i_safe_state       (i_safe_state),
      .i_valid            (i_axi_awvalid),
      .o_ready            (o_axi_awready),
      .i_data             (aw_in),
      .i_permit           (aw_permit),
      .o_valid            (aw_valid),
      .i_ready            (i_m_axi_awready),
      .o_data             (aw_out),
      .o_lane_bad         (aw_lane_bad),
      .o_field_bad        (aw_field_bad),
      .o_corrected        (aw_corrected),
      .o_fault            (aw_fault),
      .o_shown            (aw_shown),
      .o_empty            (aw_empty)
  );

  assign aw_new   = aw_valid & ~aw_shown;

  // W queue
  // The first beat of a burst waits until its AW has been presented, in an
  // earlier cycle or in this one.
  assign w_permit = burst_any_r | aw_new;

  pml_commit_queue #(
      .WINDOW  (WINDOW),
      .LANES   (LANES),
      .FIELDS_W(W_FIELDS_W),
      .DEPTH   (DEPTH),
      .HOLD_BAD(1'b0)
  ) u_w (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rollback_valid   (i_rollback_valid),
      .i_rollback_distance(i_rollback_distance),
      .i_safe_state       (i_safe_state),
      .i_valid            (i_axi_wvalid),
      .o_ready            (o_axi_wready),
      .i_data             (w_in),
      .i_permit           (w_permit),
      .o_valid            (w_queue_valid),
      .i_ready            (i_m_axi_wready),
      .o_data             (w_out),
      .o_lane_bad         (w_lane_bad),
      .o_field_bad        (w_field_bad),
      .o_corrected        (w_corrected),
      .o_fault            (w_fault),
      .o_shown            (w_shown),
      .o_empty            (w_empty)
  );

  // AR queue
  assign ar_permit = read_room_r;

  pml_commit_queue #(
      .WINDOW  (WINDOW),
      .LANES   (0),
      .FIELDS_W(ADDR_CH_W),
      .DEPTH   (DEPTH),
      .HOLD_BAD(1'b1)
  ) u_ar (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rollback_valid   (i_rollback_valid),
      .i_rollback_distance(i_rollback_distance),
      .i_safe_state       (i_safe_state),
      .i_valid            (i_axi_arvalid),
      .o_ready            (o_axi_arready),
      .i_data             (ar_in),
      .i_permit           (ar_permit),
      .o_valid            (ar_valid),
      .i_ready            (i_m_axi_arready),
      .o_data             (ar_out),
      .o_lane_bad         (ar_lane_bad),
      .o_field_bad        (ar_field_bad),
      .o_corrected        (ar_corrected),
      .o_fault            (ar_fault),
      .o_shown            (ar_shown),
      .o_empty            (ar_empty)
  );

  assign ar_new = ar_valid & ~ar_shown;

  // Burst lengths of presented AWs
  pml_held_enc #(
      .LANES   (0),
      .FIELDS_W(AXI_LEN_W)
  ) u_burst_enc (
      .i_data(aw_out.len),
      .o_word(burst_len_in)
  );

  pml_ram_ar #(
      .WIDTH (LEN_STORE_W),
      .DEPTH (DEPTH),
      .READS (1),
      .WRITES(1)
  ) u_burst (
      .i_clk    (i_clk),
      .i_wr_en  (aw_new),
      .i_wr_addr(burst_wr_ptr_r),
      .i_wr_data(burst_len_in),
      .i_rd_addr(burst_rd_ptr_r),
      .o_rd_data(burst_len_word)
  );

  pml_held_dec #(
      .LANES   (0),
      .FIELDS_W(AXI_LEN_W)
  ) u_burst_dec (
      .i_word     (burst_len_word),
      .o_data     (burst_len),
      .o_single   (burst_len_single),
      .o_lane_bad (burst_len_lane_bad),
      .o_field_bad(burst_len_bad)
  );

  assign burst_fault = burst_any_r & burst_len_bad;

  // The address queues hold a bad entry back, and the lengths have no lanes
  // A burst length is not an entry that leaves, so its singles are not counted.
  logic unused_bad;
  assign unused_bad = ^{
    aw_lane_bad, aw_field_bad, ar_lane_bad, ar_field_bad, burst_len_lane_bad, burst_len_single
  };

  // Report uncorrectable held entries to the coordinator
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      uncorrectable_r <= 1'b0;
    end else begin
      uncorrectable_r <= aw_fault | w_fault | ar_fault | burst_fault;
    end
  end

  assign o_uncorrectable = uncorrectable_r;

  // Flag egress handshakes of corrected entries
  assign o_corrected = aw_corrected | w_corrected | ar_corrected;

  // Count the last beat of the burst on the egress
  // With no burst begun the beat belongs to the AW presented in this cycle.
  assign beat_len = burst_any_r ? burst_len : aw_out.len;
  assign w_counted_last = (beat_r == beat_len);

  // Pad the begun bursts with empty beats in the safe state
  // The presented queue beat, if any, stays until accepted, and the pad
  // beats that follow take their WLAST from the AW's length.
  assign pad_valid = i_safe_state & ~w_shown & (burst_count_r != '0);

  assign o_m_axi_wvalid = w_queue_valid | pad_valid;
  assign w_accept = o_m_axi_wvalid & i_m_axi_wready;

  // A bad beat writes nothing, and a bad WLAST is replaced by the count
  always_comb begin
    if (pad_valid) begin
      o_m_axi_wdata = '0;
      o_m_axi_wstrb = '0;
      o_m_axi_wlast = w_counted_last;
    end else begin
      o_m_axi_wdata = w_out.data;
      o_m_axi_wstrb = (w_lane_bad | w_field_bad) ? '0 : w_out.strb;
      o_m_axi_wlast = w_field_bad ? w_counted_last : w_out.last;
    end
  end

  assign burst_done = w_accept & o_m_axi_wlast;

  // Track the burst in progress
  assign burst_count_nxt = burst_count_r + BURST_COUNT_W'(aw_new) - BURST_COUNT_W'(burst_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      burst_wr_ptr_r <= '0;
      burst_rd_ptr_r <= '0;
      burst_count_r  <= '0;
      burst_room_r   <= 1'b0;
      burst_any_r    <= 1'b0;
      beat_r         <= '0;
    end else begin
      burst_wr_ptr_r <= burst_wr_ptr_r + BURST_PTR_W'(aw_new);
      burst_rd_ptr_r <= burst_rd_ptr_r + BURST_PTR_W'(burst_done);
      burst_count_r  <= burst_count_nxt;
      burst_room_r   <= (burst_count_nxt != BURST_COUNT_W'(DEPTH));
      burst_any_r    <= (burst_count_nxt != '0);
      if (burst_done) begin
        beat_r <= '0;
      end else if (w_accept) begin
        beat_r <= beat_r + 1'b1;
      end
    end
  end

  // Count outstanding transactions from their first presentation
  assign b_done = i_m_axi_bvalid & i_m_axi_bready;
  assign r_done = i_m_axi_rvalid & i_m_axi_rready & i_m_axi_rlast;

  assign write_issued_nxt = write_issued_r + ISSUED_W'(aw_new) - ISSUED_W'(b_done);
  assign read_issued_nxt = read_issued_r + ISSUED_W'(ar_new) - ISSUED_W'(r_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_issued_r <= '0;
      read_issued_r  <= '0;
      write_room_r   <= 1'b0;
      read_room_r    <= 1'b0;
    end else begin
      write_issued_r <= write_issued_nxt;
      read_issued_r  <= read_issued_nxt;
      write_room_r   <= (write_issued_nxt != ISSUED_MAX);
      read_room_r    <= (read_issued_nxt != ISSUED_MAX);
    end
  end

  // Drive the egress address channels
  assign o_m_axi_awvalid = aw_valid;
  assign o_m_axi_awid = aw_out.id;
  assign o_m_axi_awaddr = aw_out.addr;
  assign o_m_axi_awlen = aw_out.len;
  assign o_m_axi_awsize = aw_out.size;
  assign o_m_axi_awburst = aw_out.burst;
  assign o_m_axi_awlock = aw_out.lock;
  assign o_m_axi_awcache = aw_out.cache;
  assign o_m_axi_awprot = aw_out.prot;
  assign o_m_axi_awqos = aw_out.qos;

  assign o_m_axi_arvalid = ar_valid;
  assign o_m_axi_arid = ar_out.id;
  assign o_m_axi_araddr = ar_out.addr;
  assign o_m_axi_arlen = ar_out.len;
  assign o_m_axi_arsize = ar_out.size;
  assign o_m_axi_arburst = ar_out.burst;
  assign o_m_axi_arlock = ar_out.lock;
  assign o_m_axi_arcache = ar_out.cache;
  assign o_m_axi_arprot = ar_out.prot;
  assign o_m_axi_arqos = ar_out.qos;

  // Idle once nothing is queued, begun or outstanding
  assign o_idle = aw_empty & w_empty & ar_empty & (burst_count_r == '0) &
      (write_issued_r == '0) & (read_issued_r == '0);

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  logic [31:0] aw_presented_r;
  logic [31:0] w_started_r;
  logic        w_open_r;

  // Mark a W burst open from its first presented beat to its last handshake
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_presented_r <= '0;
      w_started_r    <= '0;
      w_open_r       <= 1'b0;
    end else begin
      if (o_m_axi_wvalid) begin
        w_open_r <= ~burst_done;
      end
      aw_presented_r <= aw_presented_r + 32'(aw_new);
      w_started_r    <= w_started_r + 32'(o_m_axi_wvalid && !w_open_r);
    end
  end

  a_awvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_m_axi_awvalid && !i_m_axi_awready |=> o_m_axi_awvalid && $stable(
      aw_out
  ))
  else $error("egress AW dropped or changed before its handshake");

  a_wvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_m_axi_wvalid && !i_m_axi_wready |=> o_m_axi_wvalid && $stable(
      {o_m_axi_wdata, o_m_axi_wstrb, o_m_axi_wlast}
  ))
  else $error("egress W dropped or changed before its handshake");

  a_arvalid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_m_axi_arvalid && !i_m_axi_arready |=> o_m_axi_arvalid && $stable(
      ar_out
  ))
  else $error("egress AR dropped or changed before its handshake");

  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_m_axi_wvalid && !w_open_r |-> w_started_r < aw_presented_r + 32'(aw_new))
  else $error("first W beat of a burst presented before its AW");

  a_burst_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    32'(burst_count_r) <= DEPTH)
  else $error("begun bursts %0d above %0d", burst_count_r, DEPTH);

  a_open_has_burst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    w_open_r |-> burst_count_r != '0)
  else $error("W burst open with no presented AW");

  a_no_new_aw_safe :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_safe_state |-> !aw_new && !ar_new)
  else $error("new egress address presented in the safe state");

  a_bad_beat_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_m_axi_wvalid && !pad_valid && (w_lane_bad || w_field_bad) |-> o_m_axi_wstrb == '0)
  else $error("uncorrectable W beat leaves with strobes");

  a_pad_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    pad_valid |-> o_m_axi_wstrb == '0 && o_m_axi_wdata == '0)
  else $error("pad beat carries data");

  a_write_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    b_done |-> write_issued_r != '0)
  else $error("B response with no write outstanding");

  a_read_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    r_done |-> read_issued_r != '0)
  else $error("last R beat with no read outstanding");
`endif

endmodule
