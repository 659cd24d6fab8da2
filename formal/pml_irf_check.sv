// Integer register file properties

module pml_irf_check
  import pml_pkg::*;
#(
    parameter int XLEN = 64,
    parameter int ISSUE = 2,
    parameter int READ_PORTS = 4,
    parameter int WINDOW = 8,
    localparam int COUNT_W = $clog2(WINDOW + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_hold,

    input logic [ISSUE-1:0]                 i_wr_valid,
    input logic [ISSUE-1:0][REG_ADDR_W-1:0] i_wr_addr,
    input logic [ISSUE-1:0][      XLEN-1:0] i_wr_data,

    input logic [READ_PORTS-1:0][REG_ADDR_W-1:0] i_rd_addr,
    input logic [READ_PORTS-1:0][      XLEN-1:0] o_rd_data
);

  logic                            first_r = 1'b1;
  logic [      WINDOW:0]           hole_r;
  logic [   COUNT_W-1:0]           since_r;
  logic                            track_r;
  logic [REG_ADDR_W-1:0]           track_addr_r;
  logic [      XLEN-1:0]           value_r;
  logic [      WINDOW:1][XLEN-1:0] history_r;

  logic [     ISSUE-1:0]           keep;
  logic [REG_ADDR_W-1:0]           first_addr;
  logic [REG_ADDR_W-1:0]           match_addr;
  logic [      XLEN-1:0]           written;
  logic                            write_hit;
  logic [      XLEN-1:0]           restored;
  logic [READ_PORTS-1:0]           read_good;

  // Pick the tracked register, a free constant in the formal run and the
  // first one written after reset in simulation
`ifdef FORMAL
  // Hold the unset start value, so that the proof takes a free constant
  always_ff @(posedge i_clk) track_addr_r <= track_addr_r;
  assign track_r = 1'b1;
`else
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_r <= 1'b0;
    end else if (|keep && !track_r) begin
      track_r      <= 1'b1;
      track_addr_r <= first_addr;
    end
  end
`endif

  // Take the highest kept write port that hits the tracked register
  assign keep = i_wr_valid & {ISSUE{~i_hold & ~i_rollback_valid}};

  always_comb begin
    first_addr = '0;
    for (int port = 0; port < ISSUE; port++) begin
      if (keep[port]) first_addr = i_wr_addr[port];
    end
  end

  assign match_addr = track_r ? track_addr_r : first_addr;

  always_comb begin
    written   = value_r;
    write_hit = 1'b0;
    for (int port = 0; port < ISSUE; port++) begin
      if (keep[port] && i_wr_addr[port] == match_addr) begin
        written   = i_wr_data[port];
        write_hit = 1'b1;
      end
    end
  end

  // Age the discarded cycles
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      hole_r  <= '0;
      since_r <= '0;
    end else begin
      hole_r[0] <= 1'b0;
      for (int age = 1; age <= WINDOW; age++) begin
        hole_r[age] <= hole_r[age-1] | (i_rollback_valid && 32'(i_rollback_distance) >= age - 1);
      end
      if (32'(since_r) < WINDOW) since_r <= since_r + COUNT_W'(1);
    end
  end

  // Keep the tracked register and its recent values
  always_comb begin
    restored = value_r;
    for (int age = 1; age <= WINDOW; age++) begin
      if (32'(i_rollback_distance) == age) restored = history_r[age];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      value_r   <= '0;
      history_r <= '0;
    end else begin
      history_r <= {history_r[WINDOW-1:1], value_r};
      if (i_rollback_valid) value_r <= restored;
      else if (write_hit) value_r <= written;
    end
  end

  for (genvar read = 0; read < READ_PORTS; read++) begin : g_read
    assign read_good[read] = !track_r || i_rd_addr[read] != track_addr_r
        || o_rd_data[read] == value_r;
  end

`ifdef FORMAL
  // Read the tracked register, and keep each target after reset and
  // outside the cycles that a rollback discarded
  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (i_rd_addr[0] == track_addr_r);
    if (i_rollback_valid) begin
      assume (32'(i_rollback_distance) <= WINDOW);
      assume (i_rollback_distance <= DIST_W'(since_r));
      assume (!hole_r[i_rollback_distance]);
    end
  end

  a_read_restored :
  assert property (@(posedge i_clk) !i_rst_n || &read_good);
`else
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_read_restored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) &read_good)
  else $error("register %0d reads differ from %0h", track_addr_r, value_r);
`endif

endmodule

bind pml_irf pml_irf_check #(
    .XLEN      (XLEN),
    .ISSUE     (ISSUE),
    .READ_PORTS(READ_PORTS),
    .WINDOW    (WINDOW)
) u_check (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_rollback_valid   (i_rollback_valid),
    .i_rollback_distance(i_rollback_distance),
    .i_hold             (i_hold),
    .i_wr_valid         (i_wr_valid),
    .i_wr_addr          (i_wr_addr),
    .i_wr_data          (i_wr_data),
    .i_rd_addr          (i_rd_addr),
    .o_rd_data          (o_rd_data)
);
