// Control register file properties

module pml_csr_check
  import pml_pkg::*;
#(
    parameter int XLEN = 64,
    parameter int WINDOW = 8,
    parameter int SLOTS = 2,
    localparam int COUNT_W = $clog2(WINDOW + 1),
    localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1,
    localparam int STAMP_W = 4,
    localparam int CHECK_W = word_check_w(XLEN),
    localparam int TAG_CHECK_W = CSR_TAG_CODE_W - CSR_TAG_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_hold,

    input logic                  i_wr_valid,
    input logic                  i_wr_grant,
    input logic                  o_wr_ready,
    input logic [CSR_ADDR_W-1:0] i_wr_addr,
    input logic [      XLEN-1:0] i_wr_data,

    input logic [CSR_ADDR_W-1:0] i_rd_addr,
    input logic [      XLEN-1:0] o_rd_data,

    input logic [CSR_ADDR_W-1:0] i_scrub_addr,

    input logic o_overflow,
    input logic o_report,
    input logic o_corrected,
    input logic o_double,

    input logic [SLOTS-1:0] entry_valid,

    // Stored codewords of the entries
    input logic [SLOTS-1:0][   XLEN-1:0] entry_data,
    input logic [SLOTS-1:0][CHECK_W-1:0] entry_check,
    input logic [SLOTS-1:0][CSR_TAG_CODE_W-1:0] entry_tag_code,

    // Writes, reads and repairs of the storage
    input logic                  push,
    input logic [    SLOT_W-1:0] tail_r,
    input logic [    SLOT_W-1:0] head_r,
    input logic                  retire_write,
    input logic [CSR_ADDR_W-1:0] retire_addr,
    input logic                  read_entry,
    input logic [    SLOT_W-1:0] read_slot,
    input logic                  repair_from_read,
    input logic                  repair_entry_en,
    input logic                  repair_file_en,
    input logic                  repair_bypass,
    input logic [    SLOT_W-1:0] repair_slot,
    input logic [CSR_ADDR_W-1:0] repair_addr
);

  logic                            first_r = 1'b1;
  logic [      WINDOW:1]           taken_r;
  logic [      WINDOW:0]           hole_r;
  logic [   COUNT_W-1:0]           since_r;
  logic                            track_r;
  logic [CSR_ADDR_W-1:0]           track_addr_r;
  logic [      XLEN-1:0]           value_r;
  logic [      WINDOW:1][XLEN-1:0] history_r;

  logic                            accept;
  logic [      WINDOW:1]           discard;
  logic [   COUNT_W-1:0]           live_count;
  logic [   COUNT_W-1:0]           recent_count;
  logic [   COUNT_W-1:0]           entry_count;
  logic [      XLEN-1:0]           restored;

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
    end else if (accept && !track_r) begin
      track_r      <= 1'b1;
      track_addr_r <= i_wr_addr;
    end
  end
`endif

  // Decode writes and the discarded cycles
  assign accept = i_wr_valid & i_wr_grant & ~i_hold & ~i_rollback_valid;

  for (genvar age = 1; age <= WINDOW; age++) begin : g_discard
    assign discard[age] = i_rollback_valid & (32'(i_rollback_distance) >= age);
  end

  always_comb begin
    live_count   = '0;
    recent_count = '0;
    entry_count  = '0;
    for (int age = 1; age <= WINDOW; age++) begin
      live_count += COUNT_W'(taken_r[age]);
      if (age < WINDOW) recent_count += COUNT_W'(taken_r[age]);
    end
    for (int slot = 0; slot < SLOTS; slot++) entry_count += COUNT_W'(entry_valid[slot]);
  end

  // Age the accepted writes and the discarded cycles
  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      taken_r <= '0;
      hole_r  <= '0;
      since_r <= '0;
    end else begin
      taken_r[1] <= accept;
      hole_r[0]  <= 1'b0;
      for (int age = 1; age <= WINDOW; age++) begin
        if (age > 1) taken_r[age] <= taken_r[age-1] & ~discard[age-1];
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
      else if (accept && (i_wr_addr == track_addr_r || !track_r)) value_r <= i_wr_data;
    end
  end

  // Stamp every push and carry the stamp into the tracked file word with its
  // retire, so that a repair can be matched with the write it read
  logic [STAMP_W-1:0]              stamp_r;
  logic [  SLOTS-1:0][STAMP_W-1:0] slot_stamp_r;
  logic [STAMP_W-1:0]              file_stamp_r;
  logic [STAMP_W-1:0]              read_stamp;
  logic [STAMP_W-1:0]              read_stamp_r;
  logic [STAMP_W-1:0]              scrub_stamp_r;
  logic [STAMP_W-1:0]              repair_stamp_r;
  logic                            read_tracked_r;
  logic                            scrub_tracked_r;
  logic                            repair_tracked_r;
  logic                            entry_fits;
  logic                            file_fits;
  logic                            bypass_fits;

  assign read_stamp = read_entry ? slot_stamp_r[read_slot] : file_stamp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stamp_r          <= '0;
      slot_stamp_r     <= '0;
      file_stamp_r     <= '0;
      read_tracked_r   <= 1'b0;
      scrub_tracked_r  <= 1'b0;
      repair_tracked_r <= 1'b0;
    end else begin
      if (push) begin
        stamp_r              <= stamp_r + STAMP_W'(1);
        slot_stamp_r[tail_r] <= stamp_r;
      end
      if (retire_write && retire_addr == track_addr_r) file_stamp_r <= slot_stamp_r[head_r];
      read_tracked_r   <= track_r && (read_entry || i_rd_addr == track_addr_r);
      scrub_tracked_r  <= track_r && i_scrub_addr == track_addr_r;
      repair_tracked_r <= repair_from_read ? read_tracked_r : scrub_tracked_r;
    end
    read_stamp_r   <= read_stamp;
    scrub_stamp_r  <= file_stamp_r;
    repair_stamp_r <= repair_from_read ? read_stamp_r : scrub_stamp_r;
  end

  // A repair must land on the write that its read returned. The retire of
  // the same cycle wins over a file repair, so that case is left out.
  assign entry_fits = !repair_entry_en || slot_stamp_r[repair_slot] == repair_stamp_r;
  assign file_fits   = !repair_file_en || !repair_tracked_r || repair_addr != track_addr_r ||
                       (retire_write && retire_addr == track_addr_r) || file_stamp_r == repair_stamp_r;
  assign bypass_fits = !repair_bypass || slot_stamp_r[head_r] == repair_stamp_r;

  // Encode every live entry again, which must match its stored check bits
  // from the end of its write cycle on
  logic [SLOTS-1:0] entry_clean;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_entry_code
    logic [    CHECK_W-1:0] data_check;
    logic [TAG_CHECK_W-1:0] tag_check;

    pml_word_enc #(
        .WIDTH(XLEN)
    ) u_data_enc (
        .i_data (entry_data[slot]),
        .o_check(data_check)
    );

    pml_word_enc #(
        .WIDTH(CSR_TAG_W)
    ) u_tag_enc (
        .i_data (entry_tag_code[slot][CSR_TAG_W-1:0]),
        .o_check(tag_check)
    );

    assign entry_clean[slot] = !entry_valid[slot] ||
        (entry_check[slot] == data_check &&
         entry_tag_code[slot][CSR_TAG_CODE_W-1:CSR_TAG_W] == tag_check);
  end

`ifdef FORMAL
  // Tie the grant to the ready, read the tracked register, and keep each
  // target after reset and outside the cycles that a rollback discarded
  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (i_wr_grant == o_wr_ready);
    assume (i_rd_addr == track_addr_r);
    if (i_rollback_valid) begin
      assume (32'(i_rollback_distance) <= WINDOW);
      assume (i_rollback_distance <= DIST_W'(since_r));
      assume (!hole_r[i_rollback_distance]);
    end
  end

  a_read_restored :
  assert property (@(posedge i_clk)
      !i_rst_n || !track_r || i_rd_addr != track_addr_r || o_rd_data == value_r);
  a_live_bound :
  assert property (@(posedge i_clk) !i_rst_n || 32'(live_count) <= SLOTS);
  a_entries_match :
  assert property (@(posedge i_clk) !i_rst_n || entry_count == live_count);
  a_ready_rule :
  assert property (@(posedge i_clk) !i_rst_n || o_wr_ready == (32'(recent_count) < SLOTS));
  a_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !o_overflow);
  a_repair_fits :
  assert property (@(posedge i_clk) !i_rst_n || (entry_fits && file_fits && bypass_fits));
  a_entries_clean :
  assert property (@(posedge i_clk) !i_rst_n || &entry_clean);
  a_no_finding :
  assert property (@(posedge i_clk) !i_rst_n || first_r || !(o_report || o_corrected || o_double));
`else
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_read_restored :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      track_r && i_rd_addr == track_addr_r |-> o_rd_data == value_r)
  else $error("register %0d reads %0h, expected %0h", track_addr_r, o_rd_data, value_r);

  a_live_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) 32'(live_count) <= SLOTS)
  else $error("%0d live writes above %0d slots", live_count, SLOTS);

  a_entries_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) entry_count == live_count)
  else $error("buffer holds %0d entries, expected %0d", entry_count, live_count);

  a_ready_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      o_wr_ready == (32'(recent_count) < SLOTS))
  else $error("ready %0d with %0d recent writes", o_wr_ready, recent_count);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_wr_grant == o_wr_ready |-> !o_overflow)
  else $error("overflow under the ready rule");

  a_repair_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) entry_fits && file_fits && bypass_fits)
  else $error("repair overwrites a newer write");

  a_entries_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) &entry_clean)
  else
    $error(
        "live entries %b hold a codeword that differs from its data", entry_valid & ~entry_clean
    );

  a_no_finding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      !(o_report || o_corrected || o_double))
  else $error("check finding with no upset");
`endif

endmodule

bind pml_csr pml_csr_check #(
    .XLEN  (XLEN),
    .WINDOW(WINDOW),
    .SLOTS (SLOTS)
) u_csr_check (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_rollback_valid   (i_rollback_valid),
    .i_rollback_distance(i_rollback_distance),
    .i_hold             (i_hold),
    .i_wr_valid         (i_wr_valid),
    .i_wr_grant         (i_wr_grant),
    .o_wr_ready         (o_wr_ready),
    .i_wr_addr          (i_wr_addr),
    .i_wr_data          (i_wr_data),
    .i_rd_addr          (i_rd_addr),
    .o_rd_data          (o_rd_data),
    .i_scrub_addr       (i_scrub_addr),
    .o_overflow         (o_overflow),
    .o_report           (o_report),
    .o_corrected        (o_corrected),
    .o_double           (o_double),
    .entry_valid        (valid_raw),
    .entry_data         (data_rd[SLOTS-1:0]),
    .entry_check        (check_rd[SLOTS-1:0]),
    .entry_tag_code     (tag_code),
    .push               (push),
    .tail_r             (tail_r),
    .head_r             (head_r),
    .retire_write       (retire_write),
    .retire_addr        (retire_addr),
    .read_entry         (read_target.entry),
    .read_slot          (read_target.slot),
    .repair_from_read   (read_checked_r && read_single && read_follow.live),
    .repair_entry_en    (repair_entry_en),
    .repair_file_en     (repair_file_en),
    .repair_bypass      (repair_bypass),
    .repair_slot        (repair_r.slot),
    .repair_addr        (repair_r.addr)
);
