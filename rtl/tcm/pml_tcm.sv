// TCM read checker

module pml_tcm
  import pml_pkg::*;
#(
    parameter int WINDOW  = 8,
    parameter int ENTRIES = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Rollback broadcast and the primary's re-strobe
    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_restrobe,

    // Primary request and TCM port
    input  logic                  i_pri_req,
    input  logic [TCM_ADDR_W-1:0] i_pri_addr,
    output logic                  o_tcm_req,
    output logic [TCM_ADDR_W-1:0] o_tcm_addr,
    input  logic [TCM_CODE_W-1:0] i_tcm_rdata,

    // Read data to the primary
    output logic [TCM_DATA_W-1:0] o_pri_data,
    output logic                  o_pri_poison,

    // Word for the skew line
    output logic [  TCM_CODE_W-1:0] o_skew_code,
    output logic                    o_skew_held,
    output logic [TCM_POISON_W-1:0] o_skew_poison,

    // Held-word events and check-bit singles of live reads
    output logic o_held_corrected,
    output logic o_held_fault,
    output logic o_check_single,

    // Error report
    output logic                   o_report_valid,
    output logic [      AGE_W-1:0] o_report_age,
    output logic                   o_report_double,
    output logic [ TCM_ADDR_W-1:0] o_report_addr,
    output logic [TCM_CHECK_W-1:0] o_report_syndrome,

    // Decoder self-test
    input  logic                  i_selftest_valid,
    input  logic [TCM_CODE_W-1:0] i_selftest_flip,
    output logic                  o_selftest_done,
    output logic                  o_selftest_pass
);

  localparam int LIFE_W = $clog2(WINDOW + 1);
  localparam int SLOT_W = (WINDOW > 1) ? $clog2(WINDOW) : 1;
  localparam int SUM_W = SLOT_W + 2;
  localparam int WORD_W = TCM_POISON_W + TCM_CODE_W;
  localparam int DECODERS = 2;
  localparam int GROUP_W = 8;
  localparam int GROUPS = TCM_DATA_W / GROUP_W;

  // Request stage
  logic                                     fetch_valid_r;
  logic                                     fetch_valid_nxt;
  logic [  TCM_ADDR_W-1:0]                  fetch_addr_r;
  logic [     ENTRIES-1:0]                  hit_sel_r;
  logic [     ENTRIES-1:0]                  hit_sel_nxt;
  logic                                     hit_any_r;
  logic [     ENTRIES-1:0]                  entry_match;
  logic [     ENTRIES-1:0]                  entry_first;

  // Data stage
  logic [  TCM_CODE_W-1:0]                  entry_code;
  logic [TCM_POISON_W-1:0]                  entry_poison;
  logic                                     held;
  logic [  TCM_CODE_W-1:0]                  held_code;
  logic [TCM_POISON_W-1:0]                  held_poison;
  logic [ TCM_CHECK_W-1:0]                  held_syndrome;
  logic                                     held_single;
  logic                                     held_double;
  logic [  TCM_DATA_W-1:0]                  held_data;
  logic                                     held_vote;
  logic                                     held_fault_r;
  logic                                     present;
  logic                                     carried_r;
  logic [TCM_POISON_W-1:0]                  delivered_poison;
  logic [      WORD_W-1:0]                  delivered_r;
  logic                                     replay_r;
  logic [      SLOT_W-1:0]                  replay_slot_r;
  logic [      SLOT_W-1:0]                  replay_slot_nxt;
  logic [       SUM_W-1:0]                  replay_sum;
  logic [      WORD_W-1:0]                  replay_word;

  // Decode stage
  logic [    DECODERS-1:0][ TCM_CODE_W-1:0] code_r;
  logic [    DECODERS-1:0][ TCM_CODE_W-1:0] code_nxt;
  logic [    DECODERS-1:0][TCM_CHECK_W-1:0] dec_syndrome;
  logic [    DECODERS-1:0]                  dec_single;
  logic [    DECODERS-1:0]                  dec_double;
  logic [    DECODERS-1:0][ TCM_DATA_W-1:0] dec_data;
  logic                                     code_valid_r;
  logic                                     code_valid_nxt;
  logic                                     code_hit_r;
  logic [  TCM_ADDR_W-1:0]                  code_addr_r;
  logic [ TCM_CHECK_W-1:0]                  syndrome;
  logic                                     double_error;
  logic                                     check_error;
  logic [  TCM_DATA_W-1:0]                  corrected;
  logic [ TCM_CHECK_W-1:0]                  corrected_check;
  logic [  TCM_CODE_W-1:0]                  decoded_code;
  logic                                     squash_late;
  logic                                     live_read;
  logic                                     report;

  // Word history
  logic [      SLOT_W-1:0]                  wptr_r;
  logic [      SLOT_W-1:0]                  wptr_nxt;
  logic                                     record_fix;
  logic [      WORD_W-1:0]                  record_word;

  // Correction entries
  logic [     ENTRIES-1:0][ TCM_ADDR_W-1:0] entry_addr_r;
  logic [  TCM_CODE_W-1:0]                  entry_code_r      [ENTRIES];
  logic [TCM_POISON_W-1:0]                  entry_poison_r    [ENTRIES];
  logic [     ENTRIES-1:0][     LIFE_W-1:0] entry_life_r;
  logic [     ENTRIES-1:0][     LIFE_W-1:0] entry_life_nxt;
  logic [     ENTRIES-1:0]                  entry_live;
  logic [     ENTRIES-1:0]                  alloc_ptr_r;
  logic [     ENTRIES-1:0]                  alloc_ptr_nxt;
  logic [     ENTRIES-1:0]                  alloc_ptr_rotated;
  logic [     ENTRIES-1:0]                  alloc_sel;

  // Self-test
  logic                                     serve_r;
  logic                                     serve_nxt;
  logic                                     test_r;
  logic                                     test_odd_r;
  logic [  TCM_DATA_W-1:0]                  test_base_r;
  logic [  TCM_CODE_W-1:0]                  test_base;
  logic [  TCM_CODE_W-1:0]                  test_word;
  logic [      GROUPS-1:0]                  test_mismatch;
  logic                                     check_valid_r;
  logic                                     check_odd_r;
  logic                                     check_single_r;
  logic                                     check_double_r;
  logic [      GROUPS-1:0]                  check_mismatch_r;
  logic                                     check_pass;
  logic                                     done_r;
  logic                                     pass_r;

  // Pass the request through
  assign o_tcm_req = i_pri_req & i_rst_n;
  assign o_tcm_addr = i_pri_addr;

  // Drop a request made in a broadcast cycle
  assign fetch_valid_nxt = i_pri_req & ~i_rollback_valid;

  // Compare the request address with the live entries
  for (genvar e = 0; e < ENTRIES; e++) begin : g_match
    assign entry_match[e] = entry_live[e] && (entry_addr_r[e] == i_pri_addr);
  end

  // Take the lowest matching entry and skip one that is being replaced
  assign entry_first = entry_match & (~entry_match + ENTRIES'(1));
  assign hit_sel_nxt = i_pri_req ? (entry_first & ~alloc_sel) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_valid_r <= 1'b0;
      hit_sel_r     <= '0;
      hit_any_r     <= 1'b0;
    end else begin
      fetch_valid_r <= fetch_valid_nxt;
      hit_sel_r     <= hit_sel_nxt;
      hit_any_r     <= |hit_sel_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_addr_r <= i_pri_addr;
  end

  // Select the hit entry
  always_comb begin
    entry_code   = '0;
    entry_poison = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      entry_code   = entry_code | (entry_code_r[e] & {TCM_CODE_W{hit_sel_r[e]}});
      entry_poison = entry_poison | (entry_poison_r[e] & {TCM_POISON_W{hit_sel_r[e]}});
    end
  end

  // Pick the held word, the replayed one ahead of a hit
  assign held = replay_r | hit_any_r;
  assign held_code = replay_r ? replay_word[TCM_CODE_W-1:0] : entry_code;
  assign held_poison = replay_r ? replay_word[WORD_W-1:TCM_CODE_W] : entry_poison;

  // Decode the held word from registered sources
  pml_secded_dec u_held_dec (
      .i_code    (held_code),
      .o_syndrome(held_syndrome),
      .o_single  (held_single),
      .o_double  (held_double),
      .o_data    (held_data)
  );

  logic unused_held_syndrome;
  assign unused_held_syndrome = ^held_syndrome;

  assign held_vote = (held_poison[0] & held_poison[1]) | (held_poison[0] & held_poison[2])
      | (held_poison[1] & held_poison[2]);

  // Deliver the raw word or the decoded held word
  // The live word bypasses every decoder, so its path is one mux long.
  assign present = i_rst_n & ~i_restrobe;
  assign o_pri_data = held ? held_data : i_tcm_rdata[TCM_DATA_W-1:0];
  assign o_pri_poison = present & held & (held_vote | held_double);

  // Send the codeword and poison copies along the skew line
  assign delivered_poison = (present & held) ? held_poison : '0;
  assign o_skew_code = held ? held_code : i_tcm_rdata;
  assign o_skew_held = held;
  assign o_skew_poison = delivered_poison;

  // Flag a corrected held single and an upset clean held word
  assign o_held_corrected = present & held & held_single;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) held_fault_r <= 1'b0;
    else held_fault_r <= present & held & held_double & ~held_vote;
  end

  assign o_held_fault = held_fault_r;

  // Keep what the primary received for the history record
  // A cycle that carried no word is kept as the zero codeword, because idle
  // bus noise replayed in k + 1 would decode as an uncorrectable held word.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) carried_r <= 1'b0;
    else carried_r <= i_pri_req;
  end

  always_ff @(posedge i_clk) begin
    delivered_r <= (held | carried_r) ? {delivered_poison, o_skew_code} : '0;
  end

  // Find the slot of cycle k - C, as seen from cycle k + 1. For C = N that slot
  // is rewritten at the end of k + 1, after its word has been delivered.
  assign replay_sum = SUM_W'(wptr_nxt) + SUM_W'(WINDOW) - SUM_W'(i_rollback_distance);
  assign replay_slot_nxt = (replay_sum >= SUM_W'(WINDOW)) ? SLOT_W'(replay_sum - SUM_W'(WINDOW))
      : SLOT_W'(replay_sum);

  // Hold the replay over a re-strobe, which comes only in k + 1
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_r <= 1'b0;
    end else begin
      replay_r <= i_rollback_valid | i_restrobe;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_restrobe) replay_slot_r <= replay_slot_nxt;
  end

  // Load the codeword, or a flipped copy into the idle decoder. The flip goes
  // onto the all-zero codeword when the current one is not clean, because an
  // error already in the base would hide or cancel the flip.
  assign serve_nxt = serve_r ^ test_r;
  assign test_base = (|syndrome) ? '0 : code_r[serve_r];
  assign test_word = test_base ^ i_selftest_flip;

  for (genvar d = 0; d < DECODERS; d++) begin : g_decoder
    assign code_nxt[d] = (i_selftest_valid && (serve_nxt != 1'(d))) ? test_word : i_tcm_rdata;

    always_ff @(posedge i_clk) begin
      code_r[d] <= code_nxt[d];
    end

    pml_secded_dec u_dec (
        .i_code    (code_r[d]),
        .o_syndrome(dec_syndrome[d]),
        .o_single  (dec_single[d]),
        .o_double  (dec_double[d]),
        .o_data    (dec_data[d])
    );
  end

  // Drop a request whose data cycle is a broadcast cycle
  assign code_valid_nxt = fetch_valid_r & ~i_rollback_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_valid_r <= 1'b0;
      code_hit_r   <= 1'b0;
    end else begin
      code_valid_r <= code_valid_nxt;
      code_hit_r   <= hit_any_r;
    end
  end

  always_ff @(posedge i_clk) begin
    code_addr_r <= fetch_addr_r;
  end

  // Take the serving decoder's result
  // A weight-one syndrome names a check bit, which is corrected here.
  assign syndrome = dec_syndrome[serve_r];
  assign double_error = dec_double[serve_r];
  assign corrected = dec_data[serve_r];
  assign check_error = (|syndrome) & ~(|(syndrome & (syndrome - TCM_CHECK_W'(1))));
  assign corrected_check = code_r[serve_r][TCM_CODE_W-1:TCM_DATA_W] ^ (check_error ? syndrome : '0);
  assign decoded_code = {corrected_check, corrected};

  // Report unless the request was discarded or served from an entry. A hit
  // delivered a good word, so the bad TCM word behind it needs no rollback.
  // A check-bit single delivered good data too, so it is only counted.
  assign squash_late = i_rollback_valid && (i_rollback_distance >= DIST_W'(TCM_AGE));
  assign live_read = code_valid_r & ~code_hit_r & ~squash_late;
  assign report = live_read & (|syndrome) & ~check_error;
  assign o_check_single = live_read & check_error & i_rst_n;

  assign o_report_valid = report & i_rst_n;
  assign o_report_age = AGE_W'(TCM_AGE);
  assign o_report_double = double_error;
  assign o_report_addr = code_addr_r;
  assign o_report_syndrome = syndrome;

  // Record the word of the previous cycle, as decoded when it came raw. Records
  // of discarded cycles may stay undecoded, since no rollback targets them.
  // A re-strobe skips its write, which belongs to the broadcast cycle, so that
  // the slot of k - C for C = N lasts until the word is delivered in k + 2.
  assign record_fix = code_valid_r & ~code_hit_r;
  assign record_word = record_fix ? {{TCM_POISON_W{double_error}}, decoded_code} : delivered_r;
  assign wptr_nxt = (wptr_r == SLOT_W'(WINDOW - 1)) ? '0 : wptr_r + SLOT_W'(1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wptr_r <= '0;
    end else begin
      wptr_r <= wptr_nxt;
    end
  end

  pml_ram_ar #(
      .WIDTH (WORD_W),
      .DEPTH (WINDOW),
      .READS (1),
      .WRITES(1)
  ) u_history (
      .i_clk    (i_clk),
      .i_wr_en  (~i_restrobe),
      .i_wr_addr(wptr_r),
      .i_wr_data(record_word),
      .i_rd_addr(replay_slot_r),
      .o_rd_data(replay_word)
  );

  // Allocate at the ring pointer. Every entry lives equally long, so the
  // pointer names a free entry if there is one and the oldest otherwise.
  assign alloc_sel = report ? alloc_ptr_r : '0;
  assign alloc_ptr_rotated = (alloc_ptr_r << 1) | (alloc_ptr_r >> (ENTRIES - 1));
  assign alloc_ptr_nxt = report ? alloc_ptr_rotated : alloc_ptr_r;

  // Count each entry down from the broadcast that follows its report
  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    assign entry_live[e] = (entry_life_r[e] != '0);
    assign entry_life_nxt[e] = alloc_sel[e] ? LIFE_W'(WINDOW)
        : entry_live[e] ? entry_life_r[e] - LIFE_W'(1) : '0;

    always_ff @(posedge i_clk) begin
      if (alloc_sel[e]) begin
        entry_addr_r[e]   <= code_addr_r;
        entry_code_r[e]   <= decoded_code;
        entry_poison_r[e] <= {TCM_POISON_W{double_error}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r  <= ENTRIES'(1);
      entry_life_r <= '0;
    end else begin
      alloc_ptr_r  <= alloc_ptr_nxt;
      entry_life_r <= entry_life_nxt;
    end
  end

  // Note the flip parity and the clean base of a new self-test
  always_ff @(posedge i_clk) begin
    if (i_selftest_valid) begin
      test_odd_r  <= ^i_selftest_flip;
      test_base_r <= test_base[TCM_DATA_W-1:0];
    end
  end

  // Compare the idle decoder's word with the base. Only byte-group results are
  // registered here, which keeps the self-test compare out of the decode cycle.
  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    assign test_mismatch[g] = |(dec_data[~serve_r][g*GROUP_W+:GROUP_W]
        ^ test_base_r[g*GROUP_W+:GROUP_W]);
  end

  always_ff @(posedge i_clk) begin
    check_odd_r      <= test_odd_r;
    check_single_r   <= dec_single[~serve_r];
    check_double_r   <= dec_double[~serve_r];
    check_mismatch_r <= test_mismatch;
  end

  // Expect a corrected single for an odd flip and a double for an even one
  assign check_pass = check_odd_r ? (check_single_r & ~check_double_r & ~(|check_mismatch_r))
      : (check_double_r & ~check_single_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      serve_r       <= 1'b0;
      test_r        <= 1'b0;
      check_valid_r <= 1'b0;
      done_r        <= 1'b0;
      pass_r        <= 1'b0;
    end else begin
      serve_r       <= serve_nxt;
      test_r        <= i_selftest_valid;
      check_valid_r <= test_r;
      done_r        <= check_valid_r;
      pass_r        <= check_valid_r & check_pass;
    end
  end

  assign o_selftest_done = done_r & i_rst_n;
  assign o_selftest_pass = pass_r;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_reset_quiet :
  assert property (@(posedge i_clk) disable iff (!checks_on)
      !i_rst_n |-> !o_tcm_req && !o_report_valid && !o_selftest_done)
  else $error("a valid is high in reset");

  // Delay the strobes that the checks below look back at
  logic [1:0] past_req_r;
  logic [1:0] past_rollback_r;
  logic       past_restrobe_r;
  logic [2:0] past_selftest_r;

  always_ff @(posedge i_clk) begin
    past_req_r      <= {past_req_r[0], i_pri_req};
    past_rollback_r <= {past_rollback_r[0], i_rollback_valid};
    past_restrobe_r <= i_restrobe;
    past_selftest_r <= {past_selftest_r[1:0], i_selftest_valid};
  end

  a_report_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_report_valid |-> past_req_r[1] && !past_rollback_r[1] && !past_rollback_r[0] && !squash_late)
  else $error("report without a live request two cycles back");

  a_distance_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_rollback_valid |-> i_rollback_distance >= DIST_W'(1)
        && 32'(i_rollback_distance) <= WINDOW)
  else $error("rollback distance %0d outside 1 to %0d", i_rollback_distance, WINDOW);

  a_replay_after_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    replay_r |-> past_rollback_r[0] || past_restrobe_r)
  else $error("replayed word outside the cycle after a broadcast or a re-strobe");

  a_restrobe_after_broadcast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_restrobe |-> past_rollback_r[0] && !i_rollback_valid && !i_pri_req)
  else $error("re-strobe outside the cycle after a broadcast, or with a request");

  a_entry_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $countones(
      entry_live
  ) <= ENTRIES)
  else $error("more live entries than %0d", ENTRIES);

  a_alloc_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot(alloc_ptr_r))
  else $error("allocation pointer %b not one-hot", alloc_ptr_r);

  a_hit_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(hit_sel_r))
  else $error("hit select %b names more than one entry", hit_sel_r);

  a_replace_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    report && |(alloc_ptr_r & entry_live) |-> &entry_live)
  else $error("live entry replaced while a free entry exists");

  for (genvar e = 0; e < ENTRIES; e++) begin : g_life_check
    a_life_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) 32'(entry_life_r[e]) <= WINDOW)
    else $error("entry %0d life %0d beyond the window", e, entry_life_r[e]);
  end

  a_check_single_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !(o_check_single && o_report_valid))
  else $error("check-bit single raised a report");

  a_held_poison_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !held |-> !o_pri_poison && o_skew_poison == '0)
  else $error("poison with a live word");

  a_selftest_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_selftest_done |-> past_selftest_r[2])
  else $error("self-test result without a request");
`endif

endmodule
