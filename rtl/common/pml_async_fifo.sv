// Asynchronous FIFO

module pml_async_fifo #(
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 8,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int PTR_W  = ADDR_W + 1
) (
    // Write side
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_live,
    input  logic             i_wr_valid,
    output logic             o_wr_ready,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic [PTR_W-1:0] o_wr_ptr,

    // Read side
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    input  logic             i_rd_live,
    output logic             o_rd_valid,
    input  logic             i_rd_pop,
    output logic [WIDTH-1:0] o_rd_data,
    output logic [WIDTH-1:0] o_rd_next_data,
    output logic [PTR_W-1:0] o_rd_ptr,
    output logic [PTR_W-1:0] o_rd_wr_ptr
);

  logic [PTR_W-1:0]            wr_bin_r;
  logic [PTR_W-1:0]            wr_bin_nxt;
  logic [PTR_W-1:0]            wr_gray_r;
  logic [PTR_W-1:0]            rd_gray_sync;
  logic [PTR_W-1:0]            rd_bin_seen;
  logic                        push;

  logic [PTR_W-1:0]            rd_bin_r;
  logic [PTR_W-1:0]            rd_bin_nxt;
  logic [PTR_W-1:0]            rd_gray_r;
  logic [PTR_W-1:0]            wr_gray_sync;
  logic [PTR_W-1:0]            wr_bin_seen;
  logic                        pop;
  logic [DEPTH-1:0]            rd_row_r;
  logic [DEPTH-1:0]            rd_row_nxt;
  logic [      1:0][DEPTH-1:0] rd_sel;
  logic [      1:0][WIDTH-1:0] rd_data;

  // Convert Gray to binary
  function automatic logic [PTR_W-1:0] gray_to_bin(input logic [PTR_W-1:0] gray);
    logic [PTR_W-1:0] bin;
    bin[PTR_W-1] = gray[PTR_W-1];
    for (int i = PTR_W - 2; i >= 0; i--) begin
      bin[i] = bin[i+1] ^ gray[i];
    end
    return bin;
  endfunction

  // Write pointer
  // The other side's pointer means nothing while the link is not live, because
  // that side clears it on the way down.
  assign o_wr_ready = i_wr_live & ((wr_bin_r - rd_bin_seen) != PTR_W'(DEPTH));
  assign push = i_wr_valid & o_wr_ready;
  assign wr_bin_nxt = wr_bin_r + PTR_W'(push);
  assign o_wr_ptr = wr_bin_r;

  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_bin_r  <= '0;
      wr_gray_r <= '0;
    end else begin
      wr_bin_r  <= wr_bin_nxt;
      wr_gray_r <= wr_bin_nxt ^ (wr_bin_nxt >> 1);
    end
  end

  // Storage, read combinationally at the head and the entry behind it. The
  // head's row is kept one-hot beside the read pointer, so that no address
  // decode lies on the read.
  assign rd_sel[0] = rd_row_r;
  assign rd_sel[1] = {rd_row_r[DEPTH-2:0], rd_row_r[DEPTH-1]};

  pml_ram_sel #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .READS (2),
      .WRITES(1)
  ) u_ram (
      .i_clk    (i_wr_clk),
      .i_wr_en  (push),
      .i_wr_addr(wr_bin_r[ADDR_W-1:0]),
      .i_wr_data(i_wr_data),
      .i_rd_sel (rd_sel),
      .o_rd_data(rd_data)
  );

  assign o_rd_data      = rd_data[0];
  assign o_rd_next_data = rd_data[1];

  // Pass each Gray pointer to the other side
  pml_sync #(
      .WIDTH(PTR_W)
  ) u_rd_to_wr (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_async(rd_gray_r),
      .o_sync (rd_gray_sync)
  );

  pml_sync #(
      .WIDTH(PTR_W)
  ) u_wr_to_rd (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_async(wr_gray_r),
      .o_sync (wr_gray_sync)
  );

  assign rd_bin_seen = gray_to_bin(rd_gray_sync);
  assign wr_bin_seen = gray_to_bin(wr_gray_sync);

  // Read pointer
  assign o_rd_valid = i_rd_live & (rd_bin_r != wr_bin_seen);
  assign pop = i_rd_pop & o_rd_valid;
  assign rd_bin_nxt = rd_bin_r + PTR_W'(pop);
  assign rd_row_nxt = pop ? rd_sel[1] : rd_row_r;
  assign o_rd_ptr = rd_bin_r;
  assign o_rd_wr_ptr = wr_bin_seen;

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_bin_r  <= '0;
      rd_gray_r <= '0;
      rd_row_r  <= DEPTH'(1);
    end else begin
      rd_bin_r  <= rd_bin_nxt;
      rd_gray_r <= rd_bin_nxt ^ (rd_bin_nxt >> 1);
      rd_row_r  <= rd_row_nxt;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  if (DEPTH != (1 << ADDR_W) || DEPTH < 2) begin : g_depth_check
    $error("FIFO depth %0d is not a power of two of at least 2", DEPTH);
  end

  logic [PTR_W-1:0] wr_gray_q;
  logic [PTR_W-1:0] rd_gray_q;
  logic [PTR_W-1:0] wr_used;
  logic [PTR_W-1:0] rd_used;

  assign wr_used = wr_bin_r - rd_bin_seen;
  assign rd_used = wr_bin_seen - rd_bin_r;

  always_ff @(posedge i_wr_clk) wr_gray_q <= wr_gray_r;
  always_ff @(posedge i_rd_clk) rd_gray_q <= rd_gray_r;

  // Start the checks once each side has held its reset for three edges
  // A reset that comes through a synchronizer is unknown for its first
  // edges, so a shorter run proves nothing. Only these checks use the
  // initial value.
  logic [1:0] wr_reset_edges;
  logic [1:0] rd_reset_edges;
  logic       wr_started;
  logic       rd_started;

  initial begin
    wr_reset_edges = '0;
    rd_reset_edges = '0;
  end

  always @(posedge i_wr_clk) begin
    if (i_wr_rst_n && !wr_started) wr_reset_edges <= '0;
    else if (!wr_started) wr_reset_edges <= wr_reset_edges + 2'd1;
  end

  always @(posedge i_rd_clk) begin
    if (i_rd_rst_n && !rd_started) rd_reset_edges <= '0;
    else if (!rd_started) rd_reset_edges <= rd_reset_edges + 2'd1;
  end

  assign wr_started = wr_reset_edges == 2'd3;
  assign rd_started = rd_reset_edges == 2'd3;

  a_no_overflow :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !wr_started)
      push |-> 32'(wr_used) < DEPTH)
  else $error("write into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_started)
      pop |-> rd_used != '0)
  else $error("read from an empty FIFO");

  a_occupancy_write :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !wr_started)
      i_wr_live |-> 32'(wr_used) <= DEPTH)
  else $error("write side sees more than %0d entries", DEPTH);

  a_occupancy_read :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_started)
      i_rd_live |-> 32'(rd_used) <= DEPTH)
  else $error("read side sees more than %0d entries", DEPTH);

  a_read_row :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_started)
      rd_row_r == DEPTH'(1) << rd_bin_r[ADDR_W-1:0])
  else $error("read row %b does not match read pointer %0d", rd_row_r, rd_bin_r);

  // Each side moves its own Gray pointer by at most one bit a cycle
  a_gray_write :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n || !wr_started) $past(
      i_wr_rst_n
  ) |-> $countones(
      wr_gray_r ^ wr_gray_q
  ) <= 1)
  else $error("write pointer changed by more than one bit");

  a_gray_read :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_started) $past(
      i_rd_rst_n
  ) |-> $countones(
      rd_gray_r ^ rd_gray_q
  ) <= 1)
  else $error("read pointer changed by more than one bit");
`endif

endmodule
