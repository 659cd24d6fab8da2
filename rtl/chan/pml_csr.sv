// Control register file with sparse delayed-write buffer

module pml_csr
  import pml_pkg::*;
#(
    parameter int XLEN   = 64,
    parameter int WINDOW = 8,
    parameter int SLOTS  = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_hold,

    input  logic                  i_wr_valid,
    input  logic                  i_wr_grant,
    output logic                  o_wr_ready,
    input  logic [CSR_ADDR_W-1:0] i_wr_addr,
    input  logic [      XLEN-1:0] i_wr_data,

    input  logic [CSR_ADDR_W-1:0] i_rd_addr,
    output logic [      XLEN-1:0] o_rd_data,

    // Scrub read of a file word
    input logic                  i_scrub_valid,
    input logic [CSR_ADDR_W-1:0] i_scrub_addr,

    output logic o_overflow,

    input logic i_fence,

    // Check results of this cycle
    output logic             o_report,
    output logic             o_tag_report,
    output logic             o_corrected,
    output logic             o_double,
    output store_e           o_double_where,
    output sig_store_e       o_report_structure,
    output logic       [6:0] o_report_word,
    output sig_store_e       o_double_structure,
    output logic       [6:0] o_double_word,
    output logic             o_repair_written
);

  localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int CHECK_W = word_check_w(XLEN);
  localparam int WORD_W = CHECK_W + XLEN;
  localparam int TAG_CHECK_W = CSR_TAG_CODE_W - CSR_TAG_W;
  localparam int ADDR_HALF = CSR_ADDR_W / 2;
  localparam int ADDR_ROWS = 1 << ADDR_HALF;

  // A one-entry buffer has one row, and its pointers, random before the first
  // reset, must not name another
  localparam logic [SLOT_W-1:0] SLOT_MASK = (SLOTS > 1) ? '1 : '0;

  typedef struct packed {
    logic [TAG_CHECK_W-1:0] check;
    logic                   valid;
    logic [CSR_ADDR_W-1:0]  tag;
  } tag_code_t;

  // Where a checked word came from and where its repair goes
  typedef struct packed {
    logic                  live;
    logic                  entry;
    logic [SLOT_W-1:0]     slot;
    logic [CSR_ADDR_W-1:0] addr;
  } target_t;

  // Step a ring index back by a constant amount
  function automatic logic [SLOT_W-1:0] slot_back(input logic [SLOT_W-1:0] slot,
                                                  input int unsigned amount);
    logic [SLOT_W:0] sum;
    sum = {1'b0, slot} + (SLOT_W + 1)'(SLOTS - amount);
    if (sum >= (SLOT_W + 1)'(SLOTS)) begin
      sum = sum - (SLOT_W + 1)'(SLOTS);
    end
    return sum[SLOT_W-1:0];
  endfunction

  // Move a repair target along with the retire and the clears of one cycle.
  // An entry that retires takes its repair into the file word it lands in, and
  // a file word written by a retire drops its repair.
  function automatic target_t follow(
      input target_t target, input logic file_write, input logic [SLOT_W-1:0] file_slot,
      input logic [CSR_ADDR_W-1:0] file_addr, input logic [SLOTS-1:0] clear);
    target_t next;
    next = target;
    if (target.entry) begin
      if (file_write && target.slot == file_slot) begin
        next.entry = 1'b0;
        next.addr  = file_addr;
      end else if (clear[target.slot&SLOT_MASK]) begin
        next.live = 1'b0;
      end
    end else if (file_write && target.addr == file_addr) begin
      next.live = 1'b0;
    end
    return next;
  endfunction

  logic [WINDOW-1:0] monitor_r;
  logic [WINDOW-1:0] monitor_nxt;
  logic [CSR_TAG_CODE_W-1:0] tag_code_r[SLOTS];
  tag_code_t [SLOTS-1:0] tag_code_nxt;
  logic [SLOT_W-1:0] head_r;
  logic [SLOT_W-1:0] head_nxt;
  logic [SLOT_W-1:0] tail_r;
  logic [SLOT_W-1:0] tail_nxt;
  logic overflow_r;
  logic overflow_nxt;
  logic [CSR_COUNT-1:0] written_r;
  logic [CSR_COUNT-1:0] written_nxt;

  logic [WORD_W-1:0] read_word_r;
  logic read_source_entry_r;
  logic read_checked_r;
  target_t read_target_r;
  logic [WORD_W-1:0] scrub_word_r;
  logic scrub_checked_r;
  target_t scrub_target_r;
  target_t repair_r;
  target_t repair_nxt;
  logic [WORD_W-1:0] repair_word_r;
  logic [WORD_W-1:0] repair_word_nxt;

  logic room;
  logic accept;
  logic push;
  logic retire;
  logic retire_write;
  logic [WINDOW:0] distance_hit;
  logic [WINDOW-2:0] monitor_clear;
  logic [SLOTS+1:1] invalidate_ge;
  logic [SLOTS:0] remove_count;
  logic [SLOTS-1:0][SLOT_W-1:0] entry_age;
  logic [SLOTS-1:0] entry_drop;
  logic [SLOTS-1:0] entry_clear;
  logic [SLOT_W-1:0] tail_rollback;

  tag_code_t [SLOTS-1:0] tag_code;
  logic [SLOTS-1:0] valid_raw;
  logic [SLOTS-1:0] valid_fixed;
  logic [SLOTS-1:0][CSR_TAG_W-1:0] tag_fixed;
  logic [SLOTS-1:0][TAG_CHECK_W-1:0] tag_check_fixed;
  logic [SLOTS-1:0] tag_found_single;
  logic [SLOTS-1:0] tag_found_check_single;
  logic [SLOTS-1:0] tag_found_double;
  logic [SLOTS-1:0] tag_single;
  logic [SLOTS-1:0] tag_check_single;
  logic [SLOTS-1:0] tag_report;
  logic [SLOTS-1:0] tag_double;

  logic [CHECK_W-1:0] write_check;
  logic [TAG_CHECK_W-1:0] write_tag_check;

  logic [SLOTS:0][SLOT_W-1:0] entry_rd_addr;
  logic [SLOTS:0][XLEN-1:0] data_rd;
  logic [SLOTS:0][CHECK_W-1:0] check_rd;
  logic [1:0][CSR_ADDR_W-1:0] file_rd_addr;
  logic [1:0][WORD_W-1:0] file_rd;
  logic [1:0] file_wr_en;
  logic [1:0][CSR_ADDR_W-1:0] file_wr_addr;
  logic [1:0][WORD_W-1:0] file_wr_data;

  logic [CSR_ADDR_W-1:0] retire_addr;
  logic repair_bypass;
  logic repair_entry_en;
  logic repair_file_en;

  logic [WORD_W-1:0] read_word;
  logic read_checked;
  target_t read_target;
  target_t read_target_nxt;
  target_t scrub_target;
  target_t read_follow;
  target_t scrub_follow;
  logic [WORD_W-1:0] read_fixed;
  logic read_single;
  logic read_check_single;
  logic read_double;
  logic read_report;
  logic [WORD_W-1:0] scrub_fixed;
  logic scrub_single;
  logic scrub_check_single_unused;
  logic scrub_double;
  logic repair_from_read;
  logic repair_reported_r;

  // Throttle at SLOTS writes in the last WINDOW - 1 cycles
  assign room = $countones(monitor_r[WINDOW-2:0]) < SLOTS;
  assign o_wr_ready = room;

  // Accept a write only when granted and live
  assign accept = i_wr_valid & i_wr_grant & ~i_hold & ~i_rollback_valid;

  // Drop a write granted without room and flag it, so that the pointers stay
  // intact. Only the checker's delayed grant can disagree with its own state.
  assign push = accept & room;

  // Decode the rollback distance
  for (genvar distance = 0; distance <= WINDOW; distance++) begin : g_distance
    assign distance_hit[distance] = i_rollback_valid & (i_rollback_distance == DIST_W'(distance));
  end

  // Clear the monitor bits of the discarded cycles
  for (genvar cycle = 0; cycle < WINDOW - 1; cycle++) begin : g_monitor_clear
    assign monitor_clear[cycle] = i_rollback_valid & (DIST_W'(cycle) < i_rollback_distance);
  end

  // Count the discarded writes. The thresholds for every distance come from
  // registered state, so the distance only drives one AND-OR level.
  for (genvar count = 1; count <= SLOTS + 1; count++) begin : g_counter
    logic [WINDOW:0] prefix_ge;
    for (genvar distance = 0; distance <= WINDOW; distance++) begin : g_prefix
      localparam logic [WINDOW-1:0] PREFIX = WINDOW'((64'(1) << distance) - 64'(1));
      assign prefix_ge[distance] = $countones(monitor_r & PREFIX) >= count;
    end
    assign invalidate_ge[count] = |(distance_hit & prefix_ge);
  end

  // Encode the removal count one-hot, clamped at SLOTS
  for (genvar count = 0; count <= SLOTS; count++) begin : g_remove
    if (count == 0) begin : g_none
      assign remove_count[count] = ~invalidate_ge[1];
    end else if (count == SLOTS) begin : g_all
      assign remove_count[count] = invalidate_ge[count];
    end else begin : g_some
      assign remove_count[count] = invalidate_ge[count] & ~invalidate_ge[count+1];
    end
  end

  // Map the count to the youngest entries by their age from the tail
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_mapper
    always_comb begin
      entry_age[slot]  = slot_back(tail_r, 32'(slot) + 1);
      entry_drop[slot] = 1'b0;
      for (int age = 0; age < SLOTS; age++) begin
        entry_drop[slot] |= (entry_age[slot] == SLOT_W'(age)) & invalidate_ge[age+1];
      end
    end
  end

  // Move the tail back past the dropped entries
  always_comb begin
    tail_rollback = '0;
    for (int count = 0; count <= SLOTS; count++) begin
      tail_rollback |= {SLOT_W{remove_count[count]}} & slot_back(tail_r, count);
    end
  end

  // Retire the oldest entry as its monitor bit leaves the window, unless a
  // full-window rollback discards it
  assign retire = monitor_r[WINDOW-1] & ~distance_hit[WINDOW];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_clear
    assign entry_clear[slot] = entry_drop[slot] | (retire & (head_r == SLOT_W'(slot)));
  end

  // Check every tag code. A single that names a check bit leaves the valid
  // bit and tag that reads used intact, so it is corrected without a report.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_tag
    assign tag_code[slot]  = tag_code_t'(tag_code_r[slot]);
    assign valid_raw[slot] = tag_code[slot].valid;

    pml_word_dec #(
        .WIDTH(CSR_TAG_W)
    ) u_dec (
        .i_data        ({tag_code[slot].valid, tag_code[slot].tag}),
        .i_check       (tag_code[slot].check),
        .o_data        (tag_fixed[slot]),
        .o_check       (tag_check_fixed[slot]),
        .o_single      (tag_found_single[slot]),
        .o_check_single(tag_found_check_single[slot]),
        .o_double      (tag_found_double[slot])
    );

    // Silence the tag check of a fenced channel, corrections included
    assign tag_single[slot] = tag_found_single[slot] & ~i_fence;
    assign tag_check_single[slot] = tag_found_check_single[slot] & ~i_fence;
    assign tag_double[slot] = tag_found_double[slot] & ~i_fence;

    assign tag_report[slot] = tag_single[slot] & ~tag_check_single[slot];
    assign valid_fixed[slot] = tag_fixed[slot][CSR_TAG_W-1];
  end

  // Encode the write data and tag in the write cycle
  pml_word_enc #(
      .WIDTH(XLEN)
  ) u_write_enc (
      .i_data (i_wr_data),
      .o_check(write_check)
  );

  pml_word_enc #(
      .WIDTH(CSR_TAG_W)
  ) u_write_tag_enc (
      .i_data ({1'b1, i_wr_addr}),
      .o_check(write_tag_check)
  );

  // Read entries by row and at the head
  for (genvar port = 0; port < SLOTS + 1; port++) begin : g_entry_addr
    if (port < SLOTS) begin : g_row
      assign entry_rd_addr[port] = SLOT_W'(port);
    end else begin : g_head
      assign entry_rd_addr[port] = head_r;
    end
  end

  // Store the data and its check bits with the push. A repair lands as the
  // decoder corrected it, and a push to the same row wins.
  pml_ram_ar #(
      .WIDTH (XLEN),
      .DEPTH (SLOTS),
      .READS (SLOTS + 1),
      .WRITES(2)
  ) u_data (
      .i_clk    (i_clk),
      .i_wr_en  ({push, repair_entry_en}),
      .i_wr_addr({tail_r & SLOT_MASK, repair_r.slot & SLOT_MASK}),
      .i_wr_data({i_wr_data, repair_word_r[XLEN-1:0]}),
      .i_rd_addr(entry_rd_addr),
      .o_rd_data(data_rd)
  );

  pml_ram_ar #(
      .WIDTH (CHECK_W),
      .DEPTH (SLOTS),
      .READS (SLOTS + 1),
      .WRITES(2)
  ) u_check (
      .i_clk    (i_clk),
      .i_wr_en  ({push, repair_entry_en}),
      .i_wr_addr({tail_r & SLOT_MASK, repair_r.slot & SLOT_MASK}),
      .i_wr_data({write_check, repair_word_r[WORD_W-1:XLEN]}),
      .i_rd_addr(entry_rd_addr),
      .o_rd_data(check_rd)
  );

  // Retire the head with its corrected tag
  assign retire_write = retire & valid_fixed[head_r&SLOT_MASK];
  assign retire_addr = tag_fixed[head_r&SLOT_MASK][CSR_ADDR_W-1:0];
  assign repair_bypass = repair_r.live & repair_r.entry & retire_write & (repair_r.slot == head_r);

  // Land the repair in its entry or file word
  assign repair_entry_en = i_rst_n & repair_r.live & repair_r.entry & ~entry_clear[repair_r.slot&SLOT_MASK];
  assign repair_file_en = i_rst_n & repair_r.live & ~repair_r.entry;

  // Hold retired words with their check bits in the control file. The retire
  // is the higher port, so it wins over a repair of the same word. A repair
  // that lands on the retiring head takes the repair port to the retire's
  // address instead, and the retire port stays idle, to avoid a word-wide mux
  // on the retire data.
  assign file_wr_en = {retire_write & ~repair_bypass, repair_file_en | repair_bypass};
  assign file_wr_addr = {retire_addr, repair_bypass ? retire_addr : repair_r.addr};
  assign file_wr_data = {{check_rd[SLOTS], data_rd[SLOTS]}, repair_word_r};
  assign file_rd_addr = {i_scrub_addr, i_rd_addr};

  // Keep the data and the check bits in two arrays, so that neither exceeds
  // 4,096 bits and maps to a macro
  logic [1:0][XLEN-1:0] file_rd_data;
  logic [1:0][CHECK_W-1:0] file_rd_check;
  logic [1:0][XLEN-1:0] file_wr_value;
  logic [1:0][CHECK_W-1:0] file_wr_check;

  for (genvar port = 0; port < 2; port++) begin : g_file_port
    assign {file_wr_check[port], file_wr_value[port]} = file_wr_data[port];
    assign file_rd[port] = {file_rd_check[port], file_rd_data[port]};
  end

  pml_ram_ar #(
      .WIDTH (XLEN),
      .DEPTH (CSR_COUNT),
      .READS (2),
      .WRITES(2)
  ) u_file (
      .i_clk    (i_clk),
      .i_wr_en  (file_wr_en),
      .i_wr_addr(file_wr_addr),
      .i_wr_data(file_wr_value),
      .i_rd_addr(file_rd_addr),
      .o_rd_data(file_rd_data)
  );

  pml_ram_ar #(
      .WIDTH (CHECK_W),
      .DEPTH (CSR_COUNT),
      .READS (2),
      .WRITES(2)
  ) u_file_check (
      .i_clk    (i_clk),
      .i_wr_en  (file_wr_en),
      .i_wr_addr(file_wr_addr),
      .i_wr_data(file_wr_check),
      .i_rd_addr(file_rd_addr),
      .o_rd_data(file_rd_check)
  );

  // Track written registers so that the file reads zero after reset. Decode
  // the retire address in halves, because that synthesizes smaller than an
  // indexed write.
  logic [ADDR_ROWS-1:0] retire_high;
  logic [ADDR_ROWS-1:0] retire_low;

  for (genvar row = 0; row < ADDR_ROWS; row++) begin : g_retire_decode
    assign retire_high[row] = retire_write & (retire_addr[CSR_ADDR_W-1:ADDR_HALF] == ADDR_HALF'(row));
    assign retire_low[row] = retire_addr[ADDR_HALF-1:0] == ADDR_HALF'(row);
  end

  for (genvar word = 0; word < CSR_COUNT; word++) begin : g_written
    assign written_nxt[word] = written_r[word] |
        (retire_high[word/ADDR_ROWS] & retire_low[word%ADDR_ROWS]);
  end

  // Shift the write monitor
  assign monitor_nxt = {monitor_r[WINDOW-2:0] & ~monitor_clear, push};

  // Update the tag codes. A push beats a clear, and a clear beats the
  // corrected codeword.
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_tag_next
    always_comb begin
      tag_code_nxt[slot] = tag_code[slot];
      if (tag_single[slot]) begin
        tag_code_nxt[slot] = {tag_check_fixed[slot], tag_fixed[slot]};
      end
      if (entry_clear[slot]) begin
        tag_code_nxt[slot] = '0;
      end
      if (push && tail_r == SLOT_W'(slot)) begin
        tag_code_nxt[slot] = '{check: write_tag_check, valid: 1'b1, tag: i_wr_addr};
      end
    end
  end

  always_comb begin
    head_nxt = head_r;
    if (retire) begin
      head_nxt = slot_back(head_r, SLOTS - 1);
    end
  end

  always_comb begin
    tail_nxt = tail_rollback;
    if (push) begin
      tail_nxt = slot_back(tail_r, SLOTS - 1);
    end
  end

  // Latch a buffer fault until reset. A count above SLOTS needs a corrupted
  // monitor, because the throttle never lets one build up.
  assign overflow_nxt = overflow_r | (accept & ~room) | invalidate_ge[SLOTS+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      monitor_r  <= '0;
      head_r     <= '0;
      tail_r     <= '0;
      overflow_r <= 1'b0;
      written_r  <= '0;
    end else begin
      monitor_r  <= monitor_nxt;
      head_r     <= head_nxt;
      tail_r     <= tail_nxt;
      overflow_r <= overflow_nxt;
      written_r  <= written_nxt;
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_tag_flops
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        tag_code_r[slot] <= '0;
      end else begin
        tag_code_r[slot] <= tag_code_nxt[slot];
      end
    end
  end

  assign o_overflow = overflow_r;

  // Match raw tags, pick the youngest hit and select with AND-OR
  logic [SLOTS-1:0] hit;
  logic [SLOTS-1:0] pick;
  logic file_pick;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_read
    logic [SLOTS-1:0] younger;
    for (genvar other = 0; other < SLOTS; other++) begin : g_pair
      assign younger[other] = entry_age[other] < entry_age[slot];
    end
    assign hit[slot]  = valid_raw[slot] & (tag_code[slot].tag == i_rd_addr);
    assign pick[slot] = hit[slot] & ~|(hit & younger);
  end

  assign file_pick = ~|hit & written_r[i_rd_addr];

  always_comb begin
    read_word   = {WORD_W{file_pick}} & file_rd[0];
    read_target = '{live: 1'b1, entry: 1'b0, slot: '0, addr: i_rd_addr};
    for (int slot = 0; slot < SLOTS; slot++) begin
      read_word |= {WORD_W{pick[slot]}} & {check_rd[slot], data_rd[slot]};
      if (pick[slot]) begin
        read_target.entry = 1'b1;
        read_target.slot  = SLOT_W'(slot);
      end
    end
  end

  assign o_rd_data = read_word[XLEN-1:0];

  // Check a written file word or an entry. A pick through an upset valid bit
  // or tag is left to the tag report, because the entry's data may never
  // have been written.
  assign read_checked = ~i_fence & (file_pick | |(pick & ~tag_report & ~tag_double));

  // Keep the read address in the target of an entry that retires now. The
  // entry of a checked read has a right tag, so it lands in that word.
  always_comb begin
    read_target_nxt      = follow(read_target, retire_write, head_r, retire_addr, entry_clear);
    read_target_nxt.addr = i_rd_addr;
  end

  assign scrub_target = '{live: 1'b1, entry: 1'b0, slot: '0, addr: i_scrub_addr};

  // Look up the scrubbed word's written flag with AND-OR on the decoded
  // address halves, because that synthesizes smaller than an index.
  logic [ADDR_ROWS-1:0] scrub_high;
  logic [ADDR_ROWS-1:0] scrub_low;
  logic [CSR_COUNT-1:0] scrub_flag;
  logic scrub_written;

  for (genvar row = 0; row < ADDR_ROWS; row++) begin : g_scrub_decode
    assign scrub_high[row] = i_scrub_addr[CSR_ADDR_W-1:ADDR_HALF] == ADDR_HALF'(row);
    assign scrub_low[row]  = i_scrub_addr[ADDR_HALF-1:0] == ADDR_HALF'(row);
  end

  for (genvar word = 0; word < CSR_COUNT; word++) begin : g_scrub_flag
    assign scrub_flag[word] = written_r[word] & scrub_high[word/ADDR_ROWS] & scrub_low[word%ADDR_ROWS];
  end

  assign scrub_written = |scrub_flag;

  // Register the read and scrub codewords for the check in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_checked_r  <= 1'b0;
      scrub_checked_r <= 1'b0;
    end else begin
      read_checked_r  <= read_checked;
      scrub_checked_r <= i_scrub_valid & scrub_written & ~i_fence;
    end
  end

  always_ff @(posedge i_clk) begin
    read_source_entry_r <= read_target.entry;
    read_word_r         <= read_word;
    read_target_r       <= read_target_nxt;
    scrub_word_r        <= file_rd[1];
    scrub_target_r      <= follow(scrub_target, retire_write, head_r, retire_addr, entry_clear);
  end

  // Check the registered codewords
  pml_word_dec #(
      .WIDTH(XLEN)
  ) u_read_dec (
      .i_data        (read_word_r[XLEN-1:0]),
      .i_check       (read_word_r[WORD_W-1:XLEN]),
      .o_data        (read_fixed[XLEN-1:0]),
      .o_check       (read_fixed[WORD_W-1:XLEN]),
      .o_single      (read_single),
      .o_check_single(read_check_single),
      .o_double      (read_double)
  );

  pml_word_dec #(
      .WIDTH(XLEN)
  ) u_scrub_dec (
      .i_data        (scrub_word_r[XLEN-1:0]),
      .i_check       (scrub_word_r[WORD_W-1:XLEN]),
      .o_data        (scrub_fixed[XLEN-1:0]),
      .o_check       (scrub_fixed[WORD_W-1:XLEN]),
      .o_single      (scrub_single),
      .o_check_single(scrub_check_single_unused),
      .o_double      (scrub_double)
  );

  // Pick one repair, the read before the scrub
  assign read_follow = follow(read_target_r, retire_write, head_r, retire_addr, entry_clear);
  assign scrub_follow = follow(scrub_target_r, retire_write, head_r, retire_addr, entry_clear);

  assign repair_from_read = read_checked_r & read_single & read_follow.live;

  always_comb begin
    repair_nxt = '0;
    if (repair_from_read) begin
      repair_nxt = read_follow;
    end else if (scrub_checked_r && scrub_single && scrub_follow.live) begin
      repair_nxt = scrub_follow;
    end
  end

  assign repair_word_nxt = repair_from_read ? read_fixed : scrub_fixed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      repair_r          <= '0;
      repair_reported_r <= 1'b0;
    end else begin
      repair_r          <= repair_nxt;
      repair_reported_r <= repair_from_read & ~read_check_single;
    end
  end

  always_ff @(posedge i_clk) begin
    repair_word_r <= repair_word_nxt;
  end

  // Report the results of this cycle
  // Report no single that names a check bit, because the word that was used
  // is right
  assign read_report = read_checked_r & read_single & ~read_check_single;

  always_comb begin
    o_tag_report = |tag_report;
    o_report = read_report | o_tag_report;
    o_corrected = (read_checked_r & read_single) | (scrub_checked_r & scrub_single) | (|tag_single);
    o_double = (read_checked_r & read_double) | (|tag_double) | (scrub_checked_r & scrub_double);
    o_double_where = STORE_SCRUB;
    if (read_checked_r && read_double) begin
      o_double_where = STORE_CSR_WORD;
    end else if (|tag_double) begin
      o_double_where = STORE_CSR_TAG;
    end
  end

  // Name the word of the checked read, an entry by its index
  logic [6:0] read_word_index;
  logic [6:0] tag_report_index;
  logic [6:0] tag_double_index;
  sig_store_e read_structure;

  assign read_structure  = read_source_entry_r ? SIG_CSR_DATA : SIG_CSR_WORD;
  assign read_word_index = read_source_entry_r ? 7'(read_target_r.slot) : 7'(read_target_r.addr);

  // Find the lowest entry with a tag report and with a tag double
  always_comb begin
    tag_report_index = '0;
    tag_double_index = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (tag_report[slot]) begin
        tag_report_index = 7'(slot);
      end
      if (tag_double[slot]) begin
        tag_double_index = 7'(slot);
      end
    end
  end

  // Locate the first report and the first double, the read before the tags
  always_comb begin
    o_report_structure = read_structure;
    o_report_word      = read_word_index;
    if (!read_report) begin
      o_report_structure = SIG_CSR_TAG;
      o_report_word      = tag_report_index;
    end
    o_double_structure = SIG_SCRUB;
    o_double_word      = 7'(scrub_target_r.addr);
    if (read_checked_r && read_double) begin
      o_double_structure = read_structure;
      o_double_word      = read_word_index;
    end else if (|tag_double) begin
      o_double_structure = SIG_CSR_TAG;
      o_double_word      = tag_double_index;
    end
  end

  // Flag the landing of a reported read's repair. A repair of a file word
  // loses to a retire of the same word in its landing cycle.
  assign o_repair_written = repair_reported_r & (repair_entry_en | repair_bypass |
      (repair_file_en & ~(retire_write & (retire_addr == repair_r.addr))));

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  if (WINDOW < 2 || SLOTS < 1 || SLOTS > WINDOW) begin : g_bad_size
    $error("unsupported window %0d or slot count %0d", WINDOW, SLOTS);
  end

  int   entry_count;
  int   monitor_count;
  int   recent_count;
  logic address_known;
  logic data_known;

  assign entry_count = $countones(valid_fixed);
  assign monitor_count = $countones(monitor_r);
  assign recent_count = $countones(monitor_r[WINDOW-2:0]);
  assign address_known = !$isunknown(i_rd_addr);
  assign data_known = !$isunknown(o_rd_data);

  // Stop the bookkeeping checks after a tag double, which escalates and leaves
  // the entry's valid bit unknown until reset
  logic tag_lost_r;
  logic books_off;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) tag_lost_r <= 1'b0;
    else if (|tag_found_double) tag_lost_r <= 1'b1;
  end

  assign books_off = tag_lost_r | (|tag_found_double);

  a_distance_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_rollback_valid |-> 32'(i_rollback_distance) <= WINDOW)
  else $error("rollback distance %0d beyond window %0d", i_rollback_distance, WINDOW);

  a_monitor_within_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) monitor_count <= SLOTS)
  else $error("write monitor holds %0d writes, above %0d", monitor_count, SLOTS);

  a_entries_match_monitor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || books_off)
    entry_count == monitor_count)
  else $error("buffer holds %0d entries but the monitor %0d", entry_count, monitor_count);

  a_ready_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !o_wr_ready |-> recent_count >= SLOTS)
  else $error("ready low below the write limit");

  a_ready_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || books_off)
    o_wr_ready |-> !valid_fixed[tail_r] || (monitor_r[WINDOW-1] && head_r == tail_r))
  else $error("ready high with no free entry");

  a_retire_live_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || books_off) retire |-> valid_fixed[head_r])
  else $error("retire of a cleared entry");

  a_head_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || books_off)
    |valid_fixed |-> valid_fixed[head_r])
  else $error("oldest entry pointer names a cleared entry");

  a_no_push_without_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) push |-> room)
  else $error("push into a full buffer");

  a_overflow_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) o_overflow |=> o_overflow)
  else $error("overflow flag fell before reset");

  a_one_pick :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(pick))
  else $error("read picked more than one entry");

  a_read_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) address_known |-> data_known)
  else $error("read returned unknown data");

  a_repair_not_fresh :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    repair_entry_en |-> !(push && repair_r.slot == tail_r))
  else $error("repair of entry %0d collides with a new write", repair_r.slot);

  a_repair_file_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    repair_file_en |-> written_r[repair_r.addr])
  else $error("repair of control file word %0d, which was never written", repair_r.addr);

  a_last_push_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on || books_off)
    monitor_r[0] |-> valid_fixed[entry_age[0]])
  else $error("the entry pushed in the last cycle is not valid");
`endif

endmodule
