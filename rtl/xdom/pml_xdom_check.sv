// Link entry check bits

module pml_xdom_check
  import pml_pkg::*;
#(
    parameter  int SEND_W       = 64,
    parameter  int RECV_W       = 64,
    parameter  int HEAD_W       = 8,
    parameter  int EPOCH_W      = 2,
    parameter  int CUT_W        = 15,
    localparam int HEAD_CHECK_W = ecc_check_w(HEAD_W),
    localparam int SEND_CHECK_W = ecc_check_w(SEND_W),
    localparam int RECV_CHECK_W = ecc_check_w(RECV_W),
    localparam int CUT_CHECK_W  = ecc_check_w(CUT_W),
    localparam int SEND_WORD_W  = SEND_CHECK_W + SEND_W,
    localparam int RECV_WORD_W  = RECV_CHECK_W + RECV_W,
    localparam int SEND_ENTRY_W = HEAD_CHECK_W + HEAD_W + SEND_WORD_W,
    localparam int RECV_ENTRY_W = HEAD_CHECK_W + HEAD_W + RECV_WORD_W,
    localparam int CUT_ENTRY_W  = CUT_CHECK_W + CUT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Outgoing stream entry, with the header it takes after a cut
    input  logic [      HEAD_W-1:0] i_send_head,
    input  logic [      HEAD_W-1:0] i_send_head_cut,
    input  logic                    i_send_after_cut,
    input  logic [      SEND_W-1:0] i_send_data,
    output logic [SEND_ENTRY_W-1:0] o_send_entry,

    // Incoming stream head
    input  logic [RECV_ENTRY_W-1:0] i_peer_entry,
    input  logic [RECV_ENTRY_W-1:0] i_peer_next_entry,
    output logic [      HEAD_W-1:0] o_peer_head,
    output logic                    o_peer_head_bad,
    output logic [ RECV_WORD_W-1:0] o_peer_word,
    input  logic                    i_peer_pop,
    input  logic [     EPOCH_W-1:0] i_recv_epoch,
    output logic                    o_head_epoch_ok,
    output logic                    o_head_found_bad,

    // Incoming cut and the one behind it, decoded a cycle ahead
    input  logic [CUT_ENTRY_W-1:0] i_peer_cut_entry,
    input  logic [CUT_ENTRY_W-1:0] i_peer_cut_next_entry,
    input  logic                   i_peer_cut_pop,
    output logic [      CUT_W-1:0] o_peer_cut,
    output logic                   o_peer_cut_bad,

    // Payloads to present in the next cycle, from the stream and the replay
    // log, and the payload presented in this cycle
    input  logic [RECV_WORD_W-1:0] i_log_word,
    input  logic [RECV_WORD_W-1:0] i_log_next_word,
    input  logic                   i_log_take,
    input  logic                   i_offer_log,
    output logic [RECV_WORD_W-1:0] o_offer_word,
    output logic [     RECV_W-1:0] o_offer_data,
    output logic                   o_offer_single,
    output logic                   o_offer_bad
);

  localparam int HEAD_FULL_W = HEAD_CHECK_W + HEAD_W;

  logic [HEAD_CHECK_W-1:0] send_head_check;
  logic [HEAD_CHECK_W-1:0] send_head_cut_check;
  logic [SEND_CHECK_W-1:0] send_data_check;
  logic [HEAD_CHECK_W-1:0] peer_head_check;
  logic [      HEAD_W-1:0] peer_head_raw;
  logic [HEAD_CHECK_W-1:0] peer_head_recheck;
  logic                    peer_head_clean;
  logic [     EPOCH_W-1:0] head_epoch_r;
  logic                    head_bad_r;
  logic                    head_popped_q;
  logic [       CUT_W-1:0] cut_decoded;
  logic                    cut_decoded_bad;
  logic [       CUT_W-1:0] cut_next_decoded;
  logic                    cut_next_decoded_bad;
  logic [ RECV_WORD_W-1:0] peer_next_word;
  logic [ RECV_WORD_W-1:0] offer_words_r          [2];
  logic [      RECV_W-1:0] offer_data             [2];
  logic [             1:0] offer_single;
  logic [             1:0] offer_bad;
  logic [ HEAD_FULL_W-1:0] peer_next_head_unused;
  logic                    head_single_unused;
  logic                    cut_single_unused;
  logic                    cut_next_single_unused;

  // Encode the outgoing entry
  // Both headers are encoded ahead of the late choice between them.
  pml_ecc_enc #(
      .WIDTH(HEAD_W)
  ) u_send_head_enc (
      .i_data (i_send_head),
      .o_check(send_head_check)
  );

  pml_ecc_enc #(
      .WIDTH(HEAD_W)
  ) u_send_head_cut_enc (
      .i_data (i_send_head_cut),
      .o_check(send_head_cut_check)
  );

  pml_ecc_enc #(
      .WIDTH(SEND_W)
  ) u_send_data_enc (
      .i_data (i_send_data),
      .o_check(send_data_check)
  );

  assign o_send_entry = i_send_after_cut
      ? {send_head_cut_check, i_send_head_cut, send_data_check, i_send_data}
      : {send_head_check, i_send_head, send_data_check, i_send_data};

  // Correct the header of the incoming head
  // The payload keeps its check bits into the replay log and is corrected
  // only where it is presented.
  assign {peer_head_check, peer_head_raw, o_peer_word} = i_peer_entry;

  pml_ecc_dec #(
      .WIDTH(HEAD_W)
  ) u_peer_head_dec (
      .i_data  (peer_head_raw),
      .i_check (peer_head_check),
      .o_data  (o_peer_head),
      .o_single(head_single_unused),
      .o_double(o_peer_head_bad)
  );

  // Tell a clean header quickly, with no correction
  pml_ecc_enc #(
      .WIDTH(HEAD_W)
  ) u_peer_head_enc (
      .i_data (peer_head_raw),
      .o_check(peer_head_recheck)
  );

  assign peer_head_clean = peer_head_recheck == peer_head_check;

  // Check the head's epoch on the raw header when it is clean
  // Otherwise the decode taken at the last edge serves, which after a pop
  // costs one cycle, because the corrected header is too slow for the valid.
  // The slot is written before its pointer starts through the synchronizer,
  // so the decode taken at the edge that makes an entry visible is good.
  always_ff @(posedge i_clk) begin
    head_epoch_r <= o_peer_head[EPOCH_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_bad_r    <= 1'b0;
      head_popped_q <= 1'b0;
    end else begin
      head_bad_r    <= o_peer_head_bad;
      head_popped_q <= i_peer_pop;
    end
  end

  assign o_head_epoch_ok = peer_head_clean ? peer_head_raw[EPOCH_W-1:0] == i_recv_epoch
      : !head_popped_q & !head_bad_r & (head_epoch_r == i_recv_epoch);
  assign o_head_found_bad = !head_popped_q & head_bad_r;

  // Decode the head cut and the one behind it
  pml_ecc_dec #(
      .WIDTH(CUT_W)
  ) u_peer_cut_dec (
      .i_data  (i_peer_cut_entry[CUT_W-1:0]),
      .i_check (i_peer_cut_entry[CUT_ENTRY_W-1:CUT_W]),
      .o_data  (cut_decoded),
      .o_single(cut_single_unused),
      .o_double(cut_decoded_bad)
  );

  pml_ecc_dec #(
      .WIDTH(CUT_W)
  ) u_peer_cut_next_dec (
      .i_data  (i_peer_cut_next_entry[CUT_W-1:0]),
      .i_check (i_peer_cut_next_entry[CUT_ENTRY_W-1:CUT_W]),
      .o_data  (cut_next_decoded),
      .o_single(cut_next_single_unused),
      .o_double(cut_next_decoded_bad)
  );

  // Load the cut that heads the FIFO in the next cycle
  // A pop loads the decode of the entry behind, so a cut that becomes the
  // head by a pop can be applied in its first cycle there. Each entry is
  // written before its pointer starts through the synchronizer, so the
  // decode taken at the edge that makes it visible is good in either case.
  always_ff @(posedge i_clk) begin
    o_peer_cut <= i_peer_cut_pop ? cut_next_decoded : cut_decoded;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_peer_cut_bad <= 1'b0;
    end else begin
      o_peer_cut_bad <= i_peer_cut_pop ? cut_next_decoded_bad : cut_decoded_bad;
    end
  end

  // Load the payloads of the next cycle
  // Each source has its own presentation register, loaded from where its
  // head will be, so the decode starts from a flop instead of a FIFO or log
  // read. The pop and the delivery arrive late and only pick at the register.
  assign {peer_next_head_unused, peer_next_word} = i_peer_next_entry;

  always_ff @(posedge i_clk) begin
    offer_words_r[0] <= i_peer_pop ? peer_next_word : o_peer_word;
    offer_words_r[1] <= i_log_take ? i_log_next_word : i_log_word;
  end

  // Check and correct both, then choose
  // The choice has a large fanout, so it is made last.
  for (genvar source = 0; source < 2; source++) begin : g_offer
    pml_ecc_dec #(
        .WIDTH(RECV_W)
    ) u_dec (
        .i_data  (offer_words_r[source][RECV_W-1:0]),
        .i_check (offer_words_r[source][RECV_WORD_W-1:RECV_W]),
        .o_data  (offer_data[source]),
        .o_single(offer_single[source]),
        .o_double(offer_bad[source])
    );
  end

  assign o_offer_word = offer_words_r[i_offer_log];
  assign o_offer_data = offer_data[i_offer_log];
  assign o_offer_single = offer_single[i_offer_log];
  assign o_offer_bad = offer_bad[i_offer_log];

endmodule
