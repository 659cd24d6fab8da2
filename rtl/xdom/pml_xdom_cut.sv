// Link cut writer

module pml_xdom_cut
  import pml_pkg::*;
#(
    parameter  int WINDOW      = 8,
    parameter  int SEQ_W       = 6,
    parameter  int EPOCH_W     = 2,
    parameter  int PTR_W       = 4,
    parameter  int ANSWER_W    = 2,
    localparam int TALLY_W     = $clog2(WINDOW + 1),
    localparam int CUT_W       = SEQ_W + EPOCH_W + PTR_W + ANSWER_W + 1,
    localparam int CUT_CHECK_W = ecc_check_w(CUT_W),
    localparam int CUT_ENTRY_W = CUT_CHECK_W + CUT_W
) (
    // Sends of the last 0 to WINDOW cycles, and how many cycles are undone
    input logic [  SEQ_W-1:0]              i_send_next,
    input logic [   WINDOW:0][TALLY_W-1:0] i_send_counts,
    input logic [TALLY_W-1:0]              i_reach,

    output logic [TALLY_W-1:0] o_rewind_sends,
    output logic [  SEQ_W-1:0] o_send_kept,

    // Cut fields and the written cut
    input  logic [    EPOCH_W-1:0] i_epoch,
    input  logic [      PTR_W-1:0] i_wr_ptr,
    input  logic [   ANSWER_W-1:0] i_answers,
    input  logic                   i_asks,
    output logic [CUT_ENTRY_W-1:0] o_cut_entry
);

  logic [       WINDOW:0][      SEQ_W-1:0] kept_next;
  logic [       WINDOW:0][      SEQ_W-1:0] kept_last;
  logic [      SEQ_W-1:0]                  last;
  logic [       WINDOW:0][CUT_CHECK_W-1:0] last_check;
  logic [CUT_CHECK_W-1:0]                  last_checks;
  logic [CUT_CHECK_W-1:0]                  rest_check;
  logic [CUT_CHECK_W-1:0]                  asks_check;

  // Form the kept count and the cut number for every reach ahead
  // The reach arrives late in the cycle, so it only selects among values
  // formed from registers. The cut code is linear, so the check bits of each
  // number are formed here too and combined with those of the other fields.
  for (genvar reach = 0; reach <= WINDOW; reach++) begin : g_kept
    assign kept_next[reach] = i_send_next - SEQ_W'(i_send_counts[reach]);
    assign kept_last[reach] = kept_next[reach] - SEQ_W'(1);

    pml_ecc_enc #(
        .WIDTH(CUT_W)
    ) u_last_enc (
        .i_data ({kept_last[reach], (CUT_W - SEQ_W)'(0)}),
        .o_check(last_check[reach])
    );
  end

  // Select the values of this cycle's reach
  always_comb begin
    o_rewind_sends = '0;
    o_send_kept    = '0;
    last           = '0;
    last_checks    = '0;
    for (int reach = 0; reach <= WINDOW; reach++) begin
      if (i_reach == TALLY_W'(reach)) begin
        o_rewind_sends = i_send_counts[reach];
        o_send_kept    = kept_next[reach];
        last           = kept_last[reach];
        last_checks    = last_check[reach];
      end
    end
  end

  // Encode the other fields and add the late asks bit
  pml_ecc_enc #(
      .WIDTH(CUT_W)
  ) u_rest_enc (
      .i_data ({SEQ_W'(0), i_epoch, i_wr_ptr, i_answers, 1'b0}),
      .o_check(rest_check)
  );

  pml_ecc_enc #(
      .WIDTH(CUT_W)
  ) u_asks_enc (
      .i_data (CUT_W'(1)),
      .o_check(asks_check)
  );

  assign o_cut_entry = {
    last_checks ^ rest_check ^ (i_asks ? asks_check : '0),
    last,
    i_epoch,
    i_wr_ptr,
    i_answers,
    i_asks
  };

endmodule
