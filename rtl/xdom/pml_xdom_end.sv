// Link end: sender of one stream, consumer of the other

module pml_xdom_end
  import pml_pkg::*;
#(
    parameter int WINDOW = 8,
    parameter int SEND_W = 64,
    parameter int RECV_W = 64,
    parameter int FIFO_DEPTH = 8,
    parameter int GUARD = 0,
    parameter bit OWE_DELIVERIES = 1'b1,
    parameter bit EARLY_ANSWER = 1'b0,
    parameter logic [RECV_W-1:0] LOST_DATA = '1,
    localparam int SEQ_W = 6,
    localparam int EPOCH_W = 2,
    localparam int ANSWER_W = 2,
    localparam int PTR_W = $clog2(FIFO_DEPTH) + 1,
    localparam int HEAD_W = SEQ_W + EPOCH_W,
    localparam int HEAD_CHECK_W = ecc_check_w(HEAD_W),
    localparam int RECV_WORD_W = ecc_check_w(RECV_W) + RECV_W,
    localparam int SEND_WORD_W = ecc_check_w(SEND_W) + SEND_W,
    localparam int SEND_ENTRY_W = HEAD_CHECK_W + HEAD_W + SEND_WORD_W,
    localparam int RECV_ENTRY_W = HEAD_CHECK_W + HEAD_W + RECV_WORD_W,
    localparam int CUT_W = SEQ_W + EPOCH_W + PTR_W + ANSWER_W + 1,
    localparam int CUT_CHECK_W = ecc_check_w(CUT_W),
    localparam int CUT_ENTRY_W = CUT_CHECK_W + CUT_W
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_up,

    // Rollback of this side and stalled cycles
    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_rollback_asks,
    input logic              i_hold,

    // Local producer
    input  logic              i_send_valid,
    output logic              o_send_ready,
    input  logic [SEND_W-1:0] i_send_data,

    // Outgoing stream and cuts
    output logic                    o_stream_valid,
    input  logic                    i_stream_ready,
    output logic [SEND_ENTRY_W-1:0] o_stream_data,
    input  logic [       PTR_W-1:0] i_stream_ptr,
    output logic                    o_cut_valid,
    input  logic                    i_cut_ready,
    output logic [ CUT_ENTRY_W-1:0] o_cut_data,

    // Incoming stream and cuts
    input  logic [RECV_ENTRY_W-1:0] i_peer_data,
    input  logic [RECV_ENTRY_W-1:0] i_peer_next_data,
    input  logic [       PTR_W-1:0] i_peer_ptr,
    input  logic [       PTR_W-1:0] i_peer_wr_ptr,
    output logic                    o_peer_pop,
    input  logic                    i_peer_cut_valid,
    input  logic [ CUT_ENTRY_W-1:0] i_peer_cut_data,
    input  logic [ CUT_ENTRY_W-1:0] i_peer_cut_next_data,
    output logic                    o_peer_cut_pop,

    // Local consumer
    output logic                   o_deliver_valid,
    input  logic                   i_deliver_ready,
    output logic [     RECV_W-1:0] o_deliver_data,
    output logic [RECV_WORD_W-1:0] o_deliver_word,
    output logic                   o_deliver_corrected,

    // Consumptions voided by a cut
    output logic              o_void_valid,
    output logic              o_void_ok,
    output logic [DIST_W-1:0] o_void_age,

    // Uncorrectable entry found, and own asking cut unanswered
    output logic o_fault,
    output logic o_held,

    output logic o_quiet
);

  localparam int ADDR_W = $clog2(FIFO_DEPTH);
  localparam int HALF = 1 << (SEQ_W - 1);
  localparam int TALLY_W = $clog2(WINDOW + 1);
  localparam int LOG_ADDR_W = $clog2(WINDOW);
  localparam int LOG_PTR_W = LOG_ADDR_W + 1;

  typedef struct packed {
    logic [SEQ_W-1:0]    seq;
    logic [EPOCH_W-1:0]  epoch;
    logic [PTR_W-1:0]    wr_ptr;
    logic [ANSWER_W-1:0] answers;
    logic                asks;
  } cut_t;

  // Sender state
  logic [      SEQ_W-1:0]              send_next_r;
  logic [      SEQ_W-1:0]              send_next_nxt;
  logic [    EPOCH_W-1:0]              send_epoch_r;
  logic [    EPOCH_W-1:0]              send_epoch_nxt;
  logic                                pend_r;
  logic                                pend_nxt;
  logic                                pend_asks_r;
  logic                                pend_asks_nxt;
  logic [   ANSWER_W-1:0]              pend_answers_r;
  logic [   ANSWER_W-1:0]              pend_answers_nxt;
  logic [   ANSWER_W-1:0]              unanswered_r;
  logic [   ANSWER_W-1:0]              unanswered_nxt;
  logic                                held_r;
  logic                                held_nxt;

  // Consumer state
  logic [      SEQ_W-1:0]              recv_next_r;
  logic [      SEQ_W-1:0]              recv_next_nxt;
  logic [    EPOCH_W-1:0]              recv_epoch_r;
  logic [    EPOCH_W-1:0]              recv_epoch_nxt;
  logic [      PTR_W-1:0]              old_left_r;
  logic [      PTR_W-1:0]              old_left_nxt;
  logic [ FIFO_DEPTH-1:0]              void_r;
  logic [ FIFO_DEPTH-1:0]              void_nxt;
  logic [  LOG_PTR_W-1:0]              head_r;
  logic [  LOG_PTR_W-1:0]              head_nxt;
  logic [  LOG_PTR_W-1:0]              tail_r;
  logic [  LOG_PTR_W-1:0]              tail_nxt;

  // Lost transfers while the link is down
  logic                                void_q;

  logic                                ignore;
  logic                                forced_now;
  logic                                send_rewind;
  logic [     DIST_W-1:0]              send_distance;
  logic                                send;
  logic                                deliver;
  logic                                deliver_stream;
  logic                                deliver_log;
  logic                                drop;
  logic                                pop;
  logic                                cut_write;
  logic                                rollback_voids;
  logic [      SEQ_W-1:0]              send_kept;
  logic                                cut_asks;
  logic                                answer_now;

  // Incoming head and cut
  logic [      SEQ_W-1:0]              head_seq;
  logic [    EPOCH_W-1:0]              head_epoch;
  logic [RECV_WORD_W-1:0]              head_word;
  logic                                head_visible;
  logic                                head_guarded;
  logic                                head_old;
  logic                                head_void;
  logic                                head_current;
  logic [      PTR_W-1:0]              guard_ptr;
  logic [     ADDR_W-1:0]              head_slot;
  logic [      PTR_W-1:0]              cut_old;
  logic [      SEQ_W-1:0]              ahead;
  logic [      PTR_W-1:0]              keep;
  logic [ FIFO_DEPTH-1:0]              live_old;
  logic [ FIFO_DEPTH-1:0]              void_mark;
  logic [ FIFO_DEPTH-1:0]              earlier;
  cut_t                                cut_in;
  logic                                cut_head;
  logic [    EPOCH_W-1:0]              cut_epoch;
  logic [   ANSWER_W-1:0]              cut_answers;
  logic                                cut_visible;
  logic                                apply;
  logic [      SEQ_W-1:0]              cut_next;
  logic [      SEQ_W-1:0]              behind;
  logic                                behind_any;
  logic [  LOG_PTR_W-1:0]              pending;
  logic                                void_survives;
  logic                                void_any;
  logic [      SEQ_W-1:0]              void_count;

  // Monitors
  logic [    TALLY_W-1:0]              rewind_sends;
  logic [    TALLY_W-1:0]              send_reach;
  logic [       WINDOW:0][TALLY_W-1:0] send_counts;
  logic [    TALLY_W-1:0]              send_rewind_unused;
  logic [       WINDOW:0][TALLY_W-1:0] deliver_counts;
  logic [    TALLY_W-1:0]              rewind_deliveries;
  logic                                send_empty;
  logic                                deliver_empty;
  logic [    TALLY_W-1:0]              find_count;
  logic                                find_ok;
  logic [     DIST_W-1:0]              find_age;
  logic [     DIST_W-1:0]              deliver_distance;
  logic                                trim;
  logic [    TALLY_W-1:0]              log_rewind;
  logic [ LOG_ADDR_W-1:0]              head_rewound;
  logic [ LOG_ADDR_W-1:0]              head_after;
  logic [RECV_WORD_W-1:0]              log_word;
  logic [RECV_WORD_W-1:0]              log_next_word;
  logic [RECV_WORD_W-1:0]              lost_word;
  logic                                send_find_ok_unused;
  logic [     DIST_W-1:0]              send_find_age_unused;

  // Check bits
  logic                                head_bad;
  logic                                head_epoch_ok;
  logic                                head_found_bad;
  logic                                cut_bad;
  logic [RECV_WORD_W-1:0]              offer_word;
  logic [     RECV_W-1:0]              offer_data;
  logic                                offer_single;
  logic                                offer_bad;

  logic                                stop;
  logic                                fault_r;
  logic                                owing;
  logic [      SEQ_W-1:0]              taken;

  // Later in modular order
  function automatic logic seq_after(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    logic [SEQ_W-1:0] diff;
    diff = a - b;
    return (diff != '0) && (32'(diff) < HALF);
  endfunction

  assign ignore = i_rollback_valid | i_hold;

  // Check and correct the entries as they cross
  // A send in the cycle of a cut follows that cut, so it takes the new epoch.
  pml_xdom_check #(
      .SEND_W (SEND_W),
      .RECV_W (RECV_W),
      .HEAD_W (HEAD_W),
      .EPOCH_W(EPOCH_W),
      .CUT_W  (CUT_W)
  ) u_check (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_send_head          ({send_next_r, send_epoch_r}),
      .i_send_head_cut      ({send_next_r, cut_epoch}),
      .i_send_after_cut     (cut_write),
      .i_send_data          (i_send_data),
      .o_send_entry         (o_stream_data),
      .i_peer_entry         (i_peer_data),
      .i_peer_next_entry    (i_peer_next_data),
      .o_peer_head          ({head_seq, head_epoch}),
      .o_peer_head_bad      (head_bad),
      .o_peer_word          (head_word),
      .i_peer_pop           (pop),
      .i_recv_epoch         (recv_epoch_r),
      .o_head_epoch_ok      (head_epoch_ok),
      .o_head_found_bad     (head_found_bad),
      .i_peer_cut_entry     (i_peer_cut_data),
      .i_peer_cut_next_entry(i_peer_cut_next_data),
      .i_peer_cut_pop       (o_peer_cut_pop),
      .o_peer_cut           (cut_in),
      .o_peer_cut_bad       (cut_bad),
      .i_log_word           (log_word),
      .i_log_next_word      (log_next_word),
      .i_log_take           (deliver & deliver_log),
      .i_offer_log          (deliver_log),
      .o_offer_word         (offer_word),
      .o_offer_data         (offer_data),
      .o_offer_single       (offer_single),
      .o_offer_bad          (offer_bad)
  );

  // Hold each arrival for the guard before it can be delivered
  if (GUARD > 0) begin : g_guard
    logic [PTR_W-1:0] guard_r[GUARD];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_up) begin
        for (int stage = 0; stage < GUARD; stage++) guard_r[stage] <= '0;
      end else begin
        guard_r[0] <= i_peer_wr_ptr;
        for (int stage = 1; stage < GUARD; stage++) guard_r[stage] <= guard_r[stage-1];
      end
    end

    assign guard_ptr = guard_r[GUARD-1];
  end else begin : g_no_guard
    assign guard_ptr = i_peer_wr_ptr;
  end

  // Classify the head of the incoming stream
  // Entries written before the last applied cut are old, and each old entry
  // carries a void mark set when the cut was applied. A newer entry waits
  // until its own epoch's cut has been applied.
  assign head_slot = i_peer_ptr[ADDR_W-1:0];
  assign head_visible = i_peer_ptr != i_peer_wr_ptr;
  assign head_guarded = PTR_W'(guard_ptr - i_peer_ptr - PTR_W'(1)) < PTR_W'(FIFO_DEPTH);
  assign head_old = old_left_r != '0;
  assign head_void = head_old & void_r[head_slot];
  assign head_current = head_old ? !head_void : head_epoch_ok;

  assign cut_head = i_peer_cut_valid;

  // Apply a cut once every entry written ahead of it is visible
  assign cut_visible = PTR_W'(i_peer_wr_ptr - i_peer_ptr) >= PTR_W'(cut_in.wr_ptr - i_peer_ptr);
  assign apply = i_up & cut_head & cut_visible & !stop;
  assign o_peer_cut_pop = apply;

  // Count the consumptions that the cut voids
  assign cut_next = cut_in.seq + SEQ_W'(1);
  assign behind = recv_next_r - cut_next;
  assign behind_any = seq_after(recv_next_r, cut_next);
  assign pending = tail_r - head_r;
  assign void_count = behind - SEQ_W'(pending);
  assign find_count = (32'(void_count) > WINDOW) ? '1 : TALLY_W'(void_count);

  // A rollback in the cut cycle already undoes the void consumptions of its
  // own cycles, so only an earlier one needs a rollback of this side.
  assign void_survives = !i_rollback_valid | !find_ok | (find_age > i_rollback_distance);
  assign void_any = apply & behind_any & (32'(behind) > 32'(pending)) & void_survives;

  // Mark the old entries past the cut, keeping the first surviving ones
  // Surviving old entries hold consecutive numbers from recv_next, so the
  // first unmarked ones in stream order, as many as keep, survive and the
  // rest are void.
  assign cut_old = cut_in.wr_ptr - i_peer_ptr;
  assign ahead = cut_next - recv_next_r;
  assign keep = behind_any ? '0 : (32'(ahead) > FIFO_DEPTH) ? PTR_W'(FIFO_DEPTH) : PTR_W'(ahead);

  always_comb begin
    for (int position = 0; position < FIFO_DEPTH; position++) begin
      live_old[position] = (PTR_W'(position) < cut_old)
          & !void_r[ADDR_W'(head_slot + ADDR_W'(position))];
    end
  end

  always_comb begin
    void_mark = '0;
    for (int position = 0; position < FIFO_DEPTH; position++) begin
      earlier = live_old & ((FIFO_DEPTH'(1) << position) - FIFO_DEPTH'(1));
      if (live_old[position] && PTR_W'($countones(earlier)) >= keep) begin
        void_mark[ADDR_W'(head_slot+ADDR_W'(position))] = 1'b1;
      end
    end
  end

  assign o_void_valid = void_any;
  assign o_void_ok = find_ok;
  assign o_void_age = find_age;

  // Drop the void consumptions from the monitor
  // The monitor takes no trim in a rollback cycle, so there the rollback is
  // stretched back to the earliest void consumption instead. The log head
  // then comes from the cut, not from the rewind count.
  assign trim = void_any & !i_rollback_valid;
  assign deliver_distance = (void_any && find_age > i_rollback_distance) ? find_age
      : i_rollback_distance;

  // Encode the data offered while the link is down
  pml_ecc_enc #(
      .WIDTH(RECV_W)
  ) u_lost_enc (
      .i_data (LOST_DATA),
      .o_check(lost_word[RECV_WORD_W-1:RECV_W])
  );

  assign lost_word[RECV_W-1:0] = LOST_DATA;

  // Deliver the replay log first, then the stream
  assign deliver_log = i_up & (head_r != tail_r);

  // Stop at an uncorrectable entry
  // Nothing is delivered, dropped or applied after a bad header, cut or
  // payload, so the bad entry waits until the escalation takes the link down.
  assign stop = (head_visible & head_found_bad) | (cut_head & cut_bad)
      | ((deliver_log | head_visible) & offer_bad);

  always_comb begin
    if (!i_up) begin
      o_deliver_valid = OWE_DELIVERIES & owing;
      o_deliver_data  = LOST_DATA;
      o_deliver_word  = lost_word;
    end else if (deliver_log) begin
      o_deliver_valid = !held_r & !apply & !stop;
      o_deliver_data  = offer_data;
      o_deliver_word  = offer_word;
    end else begin
      o_deliver_valid = !held_r & !apply & !stop & head_visible & head_guarded & head_current;
      o_deliver_data  = offer_data;
      o_deliver_word  = offer_word;
    end

    // Offer nothing in reset, from its first cycle
    if (!i_rst_n) o_deliver_valid = 1'b0;
  end

  assign deliver = o_deliver_valid & i_deliver_ready & !ignore;
  assign deliver_stream = deliver & i_up & !deliver_log;

  // Flag a taken delivery whose decode corrected a single
  // A link that is down delivers the lost value, which is never decoded.
  assign o_deliver_corrected = deliver & i_up & offer_single;
  assign drop = i_up & !apply & !stop & head_visible & head_void;
  assign pop = drop | deliver_stream;
  assign o_peer_pop = pop;

  // Accept from the local producer
  always_comb begin
    if (!i_up) begin
      o_send_ready = !OWE_DELIVERIES & owing;
    end else begin
      o_send_ready = !pend_r & !held_r & i_stream_ready;
    end
    if (!i_rst_n) o_send_ready = 1'b0;
  end

  // Refuse a send in a cycle whose cut brings a forced rollback
  // The command of the next cycle discards this cycle too, so the producer
  // offers the entry again.
  assign send = i_send_valid & o_send_ready & !ignore & !forced_now;
  assign o_stream_valid = send & i_up;

  // Count the sends that this cycle's rollback voids
  // With an early answer, a cut that voids consumptions also undoes the sends
  // of the forced rollback it brings, so the answer names them and the forced
  // rollback finds none. Without one, the cut is held for the cycle after the
  // void, when the rollback arrives.
  assign forced_now = EARLY_ANSWER & void_any;
  assign send_rewind = i_rollback_valid | forced_now;
  assign send_distance = (forced_now && find_age > i_rollback_distance) ? find_age
      : i_rollback_distance;

  assign send_reach = !send_rewind ? '0
      : (32'(send_distance) > WINDOW) ? TALLY_W'(WINDOW) : TALLY_W'(send_distance);

  // Write a cut, taking in the sends that this cycle's rollback voids and
  // the answer to a cut applied in this cycle
  pml_xdom_cut #(
      .WINDOW  (WINDOW),
      .SEQ_W   (SEQ_W),
      .EPOCH_W (EPOCH_W),
      .PTR_W   (PTR_W),
      .ANSWER_W(ANSWER_W)
  ) u_cut (
      .i_send_next   (send_next_r),
      .i_send_counts (send_counts),
      .i_reach       (send_reach),
      .o_rewind_sends(rewind_sends),
      .o_send_kept   (send_kept),
      .i_epoch       (cut_epoch),
      .i_wr_ptr      (i_stream_ptr),
      .i_answers     (cut_answers),
      .i_asks        (cut_asks),
      .o_cut_entry   (o_cut_data)
  );

  assign rollback_voids = send_rewind & (rewind_sends != '0);
  assign cut_asks = pend_asks_r | (rollback_voids & i_rollback_asks);
  assign cut_epoch = send_epoch_r + EPOCH_W'(1);
  assign answer_now = apply & cut_in.asks & (EARLY_ANSWER | !void_any);
  assign cut_answers = pend_answers_r + ANSWER_W'(answer_now);
  assign o_cut_valid = i_up & (pend_r | rollback_voids | answer_now)
      & (EARLY_ANSWER | i_rollback_valid | !void_q);
  assign cut_write = o_cut_valid & i_cut_ready;


  // Transaction monitors
  pml_xdom_monitor #(
      .WINDOW(WINDOW)
  ) u_send_monitor (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_event            (send),
      .i_rollback_valid   (send_rewind),
      .i_rollback_distance(send_distance),
      .o_rewind_count     (send_rewind_unused),
      .i_find_count       ('0),
      .o_find_ok          (send_find_ok_unused),
      .o_find_age         (send_find_age_unused),
      .i_trim_valid       (1'b0),
      .i_trim_age         ('0),
      .o_counts           (send_counts),
      .o_empty            (send_empty)
  );

  pml_xdom_monitor #(
      .WINDOW(WINDOW)
  ) u_deliver_monitor (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_event            (deliver),
      .i_rollback_valid   (i_rollback_valid),
      .i_rollback_distance(deliver_distance),
      .o_rewind_count     (rewind_deliveries),
      .i_find_count       (find_count),
      .o_find_ok          (find_ok),
      .o_find_age         (find_age),
      .i_trim_valid       (trim),
      .i_trim_age         (find_age),
      .o_counts           (deliver_counts),
      .o_empty            (deliver_empty)
  );

  // Replay log of the consumed entries
  // It is read where the log head will be in the next cycle, with and without
  // a delivery from the log in this one. A rollback rewinds the head by the
  // broadcast's own distance here, because the distance stretched to a void
  // consumption comes too late for the read. A cut with such a void empties
  // the log, so the log presents nothing then.
  always_comb begin
    log_rewind = deliver_counts[WINDOW];
    for (int age = 0; age < WINDOW; age++) begin
      if (i_rollback_distance == DIST_W'(age)) log_rewind = deliver_counts[age];
    end
  end

  assign head_rewound = LOG_ADDR_W'(i_rollback_valid ? head_r - LOG_PTR_W'(log_rewind) : head_r);
  assign head_after   = LOG_ADDR_W'(head_r + LOG_PTR_W'(1));

  pml_ram_ar #(
      .WIDTH (RECV_WORD_W),
      .DEPTH (WINDOW),
      .READS (2),
      .WRITES(1)
  ) u_log (
      .i_clk    (i_clk),
      .i_wr_en  (deliver_stream),
      .i_wr_addr(tail_r[LOG_ADDR_W-1:0]),
      .i_wr_data(head_word),
      .i_rd_addr({head_after, head_rewound}),
      .o_rd_data({log_next_word, log_word})
  );

  // Sender update
  always_comb begin
    send_next_nxt    = send_next_r + SEQ_W'(send & i_up);
    send_epoch_nxt   = send_epoch_r;
    pend_nxt         = pend_r;
    pend_asks_nxt    = pend_asks_r;
    pend_answers_nxt = pend_answers_r;
    unanswered_nxt   = unanswered_r;

    if (rollback_voids) begin
      send_next_nxt = send_kept;
      pend_nxt      = 1'b1;
      pend_asks_nxt = cut_asks;
    end

    if (cut_write) begin
      send_epoch_nxt   = cut_epoch;
      unanswered_nxt   = unanswered_r + ANSWER_W'(cut_asks);
      pend_nxt         = 1'b0;
      pend_asks_nxt    = 1'b0;
      pend_answers_nxt = '0;
    end

    if (apply) begin
      unanswered_nxt = unanswered_nxt - cut_in.answers;
      if (cut_in.asks && !(cut_write && answer_now)) begin
        pend_nxt         = 1'b1;
        pend_answers_nxt = pend_answers_nxt + ANSWER_W'(1);
      end
    end

    held_nxt = (unanswered_nxt != '0) | (pend_nxt & pend_asks_nxt);
  end

  // Consumer update
  always_comb begin
    recv_next_nxt  = recv_next_r + SEQ_W'(deliver_stream);
    recv_epoch_nxt = recv_epoch_r;
    old_left_nxt   = old_left_r - PTR_W'(pop & head_old);
    void_nxt       = void_r;
    if (pop) void_nxt[head_slot] = 1'b0;
    head_nxt = head_r + LOG_PTR_W'(deliver & i_up);
    tail_nxt = tail_r + LOG_PTR_W'(deliver_stream);

    // A rollback rewinds the head by the deliveries of the broadcast's own
    // distance, the log read's count. A void consumption stretches the
    // monitor's rewind further, but the cut that brings it also moves the
    // head to the tail below, so the stretched count never reaches the head
    // and the find stays off this path.
    if (i_rollback_valid) begin
      head_nxt = head_r - LOG_PTR_W'(log_rewind);
    end

    if (apply) begin
      recv_epoch_nxt = cut_in.epoch;
      old_left_nxt   = cut_old;
      void_nxt       = void_r | void_mark;
      if (behind_any) begin
        recv_next_nxt = cut_next;
        tail_nxt = tail_r - LOG_PTR_W'(behind);
        if (void_any) head_nxt = tail_nxt;
      end
    end
  end

  // Count the transfers owed while the link is down
  assign taken = recv_next_r - SEQ_W'(pending);

  pml_xdom_owed #(
      .WINDOW        (WINDOW),
      .SEQ_W         (SEQ_W),
      .OWE_DELIVERIES(OWE_DELIVERIES)
  ) u_owed (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_up               (i_up),
      .i_rollback_valid   (i_rollback_valid),
      .i_rollback_distance(i_rollback_distance),
      .i_ignore           (ignore),
      .i_send_valid       (i_send_valid),
      .i_deliver_ready    (i_deliver_ready),
      .i_send_next        (send_next_r),
      .i_taken            (taken),
      .i_send_counts      (send_counts),
      .i_deliver_counts   (deliver_counts),
      .o_owing            (owing)
  );

  // Report an uncorrectable entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_r <= 1'b0;
    end else begin
      fault_r <= i_up & stop;
    end
  end

  // Link state, cleared while the link is down
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_up) begin
      send_next_r    <= '0;
      send_epoch_r   <= '0;
      pend_r         <= 1'b0;
      pend_asks_r    <= 1'b0;
      pend_answers_r <= '0;
      unanswered_r   <= '0;
      held_r         <= 1'b0;
      recv_next_r    <= '0;
      recv_epoch_r   <= '0;
      old_left_r     <= '0;
      head_r         <= '0;
      tail_r         <= '0;
      void_q         <= '0;
      void_r         <= '0;
    end else begin
      send_next_r    <= send_next_nxt;
      send_epoch_r   <= send_epoch_nxt;
      pend_r         <= pend_nxt;
      pend_asks_r    <= pend_asks_nxt;
      pend_answers_r <= pend_answers_nxt;
      unanswered_r   <= unanswered_nxt;
      held_r         <= held_nxt;
      recv_next_r    <= recv_next_nxt;
      recv_epoch_r   <= recv_epoch_nxt;
      old_left_r     <= old_left_nxt;
      head_r         <= head_nxt;
      tail_r         <= tail_nxt;
      void_q         <= void_any;
      void_r         <= void_nxt;
    end
  end

  assign o_quiet = !i_up & !owing & send_empty & deliver_empty;
  assign o_fault = fault_r;
  assign o_held  = held_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  if (WINDOW != (1 << LOG_ADDR_W)) begin : g_window_check
    $error("window %0d is not a power of two", WINDOW);
  end

  a_no_delivery_while_unanswered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_up && deliver |-> unanswered_r == '0)
  else $error("delivery while a cut is unanswered");

  a_sequence_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      deliver_stream |-> head_seq == recv_next_r)
  else $error("entry %0d delivered, %0d expected", head_seq, recv_next_r);

  a_epoch_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_up && head_visible && !head_old && !head_bad
          |-> EPOCH_W'(head_epoch - recv_epoch_r) <= EPOCH_W'(2))
  else $error("entry from unexpected epoch %0d", head_epoch);

  a_cut_epoch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      apply |-> cut_in.epoch == recv_epoch_r + EPOCH_W'(1))
  else $error("cut of epoch %0d after epoch %0d", cut_in.epoch, recv_epoch_r);

  a_cut_answers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) apply |-> cut_in.answers <= unanswered_r)
  else $error("cut answers %0d of %0d open cuts", cut_in.answers, unanswered_r);

  a_open_cuts_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !(cut_write && cut_asks && unanswered_r == '1))
  else $error("too many open cuts");

  a_void_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) void_any |-> find_ok)
  else $error("cut voids a consumption beyond the window");

  a_log_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      32'(LOG_PTR_W'(tail_r - head_r)) <= WINDOW)
  else $error("replay log holds more than the window");

  a_rewind_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_up && i_rollback_valid |-> 32'(pending) + 32'(rewind_deliveries) <= WINDOW)
  else $error("rewind passes the oldest logged entry");

  a_no_stream_while_down :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !i_up |-> !o_stream_valid && !pop && !apply && !o_cut_valid)
  else $error("link transfer while the link is down");

  a_quiet_in_reset :
  assert property (@(posedge i_clk) disable iff (!checks_on) !i_rst_n |-> !o_deliver_valid && !o_send_ready)
  else $error("transfer offered in reset");

  a_stream_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_stream_valid |-> i_stream_ready)
  else $error("stream entry written into a full FIFO");

  a_rollback_cut_log :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      apply && i_rollback_valid |-> 32'(LOG_PTR_W'(tail_nxt - head_nxt)) <= WINDOW)
  else $error("cut in a rollback cycle leaves the log head past its tail");

  a_rollback_cut_drops_voids :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      void_any && i_rollback_valid && find_ok |-> rewind_deliveries == find_count)
  else $error("rollback drops %0d of %0d void consumptions", rewind_deliveries, find_count);

  a_log_rewind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      i_rollback_valid && !void_any |-> log_rewind == rewind_deliveries)
  else $error("log read rewinds %0d, head rewinds %0d", log_rewind, rewind_deliveries);

  a_rollback_cut_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      answer_now && i_rollback_valid && i_cut_ready |-> cut_write)
  else $error("answer held back by a rollback in its cut cycle");
`endif

endmodule
