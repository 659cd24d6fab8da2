// Link transfers owed while down

module pml_xdom_owed
  import pml_pkg::*;
#(
    parameter  int WINDOW         = 8,
    parameter  int SEQ_W          = 6,
    parameter  bit OWE_DELIVERIES = 1'b1,
    localparam int TALLY_W        = $clog2(WINDOW + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_up,

    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_ignore,
    input logic              i_send_valid,
    input logic              i_deliver_ready,

    // Sends and consumptions so far, and of the last 0 to WINDOW cycles
    input logic [SEQ_W-1:0]              i_send_next,
    input logic [SEQ_W-1:0]              i_taken,
    input logic [ WINDOW:0][TALLY_W-1:0] i_send_counts,
    input logic [ WINDOW:0][TALLY_W-1:0] i_deliver_counts,

    output logic o_owing
);

  logic [  SEQ_W-1:0] owed_r;
  logic [  SEQ_W-1:0] owed_nxt;
  logic [  SEQ_W-1:0] owed_base;
  logic [    SEQ_W:0] owed_sum;
  logic               up_q;
  logic               deliver_down;
  logic               send_down;
  logic [TALLY_W-1:0] down_reach;
  logic [TALLY_W-1:0] down_sends;
  logic [TALLY_W-1:0] down_deliveries;

  // Take the handshakes of the down branches
  // The count is kept only while the link is down, so it stays clear of the
  // long paths of a live link.
  assign deliver_down = OWE_DELIVERIES & o_owing & i_deliver_ready & !i_ignore;
  assign send_down = !OWE_DELIVERIES & o_owing & i_send_valid & !i_ignore;
  assign down_reach = !i_rollback_valid ? '0
      : (32'(i_rollback_distance) > WINDOW) ? TALLY_W'(WINDOW) : TALLY_W'(i_rollback_distance);

  always_comb begin
    down_sends      = '0;
    down_deliveries = '0;
    for (int reach = 0; reach <= WINDOW; reach++) begin
      if (down_reach == TALLY_W'(reach)) begin
        down_sends      = i_send_counts[reach];
        down_deliveries = i_deliver_counts[reach];
      end
    end
  end

  // Settle the transfers lost with the link
  // The hub answers each request still outstanding with the lost-response
  // word, and the port drains the coprocessor's answers to requests it took.
  // A rollback while down moves the count like the transfers it undoes.
  always_comb begin
    if (up_q) begin
      owed_base = OWE_DELIVERIES ? i_send_next - i_taken : i_taken - i_send_next;
    end else begin
      owed_base = owed_r;
    end
    if (OWE_DELIVERIES) begin
      owed_sum = {1'b0, owed_base} + (SEQ_W + 1)'(down_deliveries)
          - (SEQ_W + 1)'(down_sends) - (SEQ_W + 1)'(deliver_down);
    end else begin
      owed_sum = {1'b0, owed_base} + (SEQ_W + 1)'(down_sends)
          - (SEQ_W + 1)'(down_deliveries) - (SEQ_W + 1)'(send_down);
    end
    owed_nxt = owed_sum[SEQ_W] ? '0 : owed_sum[SEQ_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= '0;
      up_q   <= 1'b0;
    end else begin
      owed_r <= i_up ? '0 : owed_nxt;
      up_q   <= i_up;
    end
  end

  assign o_owing = owed_r != '0;

endmodule
