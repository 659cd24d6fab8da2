// Integer register file with delayed-write buffer

module pml_irf
  import pml_pkg::*;
#(
    parameter int XLEN       = 64,
    parameter int ISSUE      = 2,
    parameter int READ_PORTS = 4,
    parameter int WINDOW     = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_rollback_valid,
    input logic [DIST_W-1:0] i_rollback_distance,
    input logic              i_hold,

    input logic [ISSUE-1:0]                 i_wr_valid,
    input logic [ISSUE-1:0][REG_ADDR_W-1:0] i_wr_addr,
    input logic [ISSUE-1:0][      XLEN-1:0] i_wr_data,

    input  logic [READ_PORTS-1:0][REG_ADDR_W-1:0] i_rd_addr,
    output logic [READ_PORTS-1:0][      XLEN-1:0] o_rd_data,

    input logic                  i_scrub_valid,
    input logic [REG_ADDR_W-1:0] i_scrub_addr,

    input logic i_fence,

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

  localparam int SLOT_W = (WINDOW > 1) ? $clog2(WINDOW) : 1;
  localparam int ENTRIES = WINDOW * ISSUE;
  localparam int CHECK_W = word_check_w(XLEN);
  localparam int CODE_W = CHECK_W + XLEN;
  localparam int TAG_CHECK_W = RF_TAG_CODE_W - RF_TAG_W;
  localparam int GROUP_W = 3;
  localparam int GROUPS = 1 << GROUP_W;
  localparam int GROUP_ROWS = REG_COUNT / GROUPS;
  localparam int ROW_W = REG_ADDR_W - GROUP_W;

  // Repair or read target: one buffer entry, or a file word
  typedef struct packed {
    logic [ENTRIES-1:0]    entry;
    logic                  file;
    logic [REG_ADDR_W-1:0] addr;
  } target_t;

  logic [SLOT_W-1:0] slot_r;
  logic [SLOT_W-1:0] slot_nxt;
  logic [WINDOW-1:0][ISSUE-1:0][RF_TAG_CODE_W-1:0] tag_code_r;
  logic [WINDOW-1:0][ISSUE-1:0][RF_TAG_CODE_W-1:0] tag_code_nxt;
  logic [REG_COUNT-1:0] written_r;
  logic [REG_COUNT-1:0] written_nxt;

  logic [ISSUE-1:0][CHECK_W-1:0] write_check;
  logic [ISSUE-1:0][TAG_CHECK_W-1:0] write_tag_check;

  logic [WINDOW-1:0][SLOT_W-1:0] slot_age;
  logic [WINDOW-1:0] slot_clear;
  logic [ISSUE-1:0] write_keep;
  logic [ISSUE-1:0][WINDOW:0][XLEN-1:0] ring_data;
  logic [ISSUE-1:0][WINDOW:0][CHECK_W-1:0] ring_check;
  logic [WINDOW:0][SLOT_W-1:0] ring_rd_addr;

  logic [ENTRIES-1:0][REG_ADDR_W-1:0] entry_tag;
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0][XLEN-1:0] entry_data;
  logic [ENTRIES-1:0][CHECK_W-1:0] entry_check;
  logic [ENTRIES-1:0] entry_tag_bad;
  logic [ENTRIES-1:0] entry_kept;
  logic [ENTRIES-1:0] entry_stays;
  logic [ISSUE-1:0][ENTRIES-1:0] entry_retiring;

  logic [WINDOW-1:0][ISSUE-1:0][RF_TAG_W-1:0] tag_fixed;
  logic [WINDOW-1:0][ISSUE-1:0][TAG_CHECK_W-1:0] tag_fixed_check;
  logic [WINDOW-1:0][ISSUE-1:0] tag_found_single;
  logic [WINDOW-1:0][ISSUE-1:0] tag_found_check_single;
  logic [WINDOW-1:0][ISSUE-1:0] tag_found_double;
  logic [WINDOW-1:0][ISSUE-1:0] tag_single;
  logic [WINDOW-1:0][ISSUE-1:0] tag_check_single;
  logic [WINDOW-1:0][ISSUE-1:0] tag_double;

  logic retire_drop;
  logic [ISSUE-1:0] retire_en;
  logic [ISSUE-1:0] retire_last;
  logic [ISSUE-1:0][REG_ADDR_W-1:0] retire_addr;
  logic [ISSUE-1:0][CODE_W-1:0] retire_word;
  logic [ISSUE-1:0] retire_repair;

  logic [READ_PORTS+REG_COUNT:0][REG_ADDR_W-1:0] file_rd_addr;
  logic [READ_PORTS+REG_COUNT:0][CODE_W-1:0] file_rd_word;
  logic [REG_COUNT-1:0][CHECK_W-1:0] file_row_check;
  logic [ISSUE:0] file_wr_en;
  logic [ISSUE:0][REG_ADDR_W-1:0] file_wr_addr;
  logic [ISSUE:0][CODE_W-1:0] file_wr_word;

  logic [READ_PORTS-1:0][ENTRIES-1:0] read_pick;
  logic [READ_PORTS-1:0] read_file_pick;
  logic [READ_PORTS-1:0][XLEN-1:0] read_data_r;
  logic [READ_PORTS-1:0][ENTRIES-1:0] read_pick_r;
  logic [READ_PORTS-1:0][CHECK_W-1:0] read_check;
  logic [READ_PORTS-1:0][GROUPS-1:0] read_group_r;
  logic [READ_PORTS-1:0][GROUPS-1:0] read_group_nxt;
  logic [READ_PORTS-1:0] read_checked_r;
  logic [READ_PORTS-1:0] read_checked_nxt;
  target_t [READ_PORTS-1:0] read_target_r;
  target_t [READ_PORTS-1:0] read_target_nxt;
  logic [READ_PORTS-1:0][XLEN-1:0] read_fixed;
  logic [READ_PORTS-1:0][CHECK_W-1:0] read_fixed_check;
  logic [READ_PORTS-1:0] read_found_single;
  logic [READ_PORTS-1:0] read_check_single;
  logic [READ_PORTS-1:0] read_found_double;
  logic [READ_PORTS-1:0] read_single;
  logic [READ_PORTS-1:0] read_double;

  logic [CODE_W-1:0] scrub_code_r;
  logic scrub_checked_r;
  target_t scrub_target_r;
  target_t scrub_target_nxt;
  logic [XLEN-1:0] scrub_fixed;
  logic [CHECK_W-1:0] scrub_fixed_check;
  logic scrub_found_single;
  logic scrub_check_single;
  logic scrub_found_double;
  logic scrub_single;
  logic scrub_double;

  logic repair_found;
  logic repair_reported;
  logic repair_reported_r;
  target_t repair_source;
  target_t repair_target_r;
  target_t repair_target_nxt;
  logic [CODE_W-1:0] repair_word_r;
  logic [CODE_W-1:0] repair_word_nxt;
  logic repair_file_en;
  logic [ENTRIES-1:0] repair_entry_en;
  logic [ISSUE-1:0] repair_port_en;
  logic [ISSUE-1:0][SLOT_W-1:0] repair_port_slot;

  // Advance the slot pointer every cycle
  always_comb begin
    slot_nxt = slot_r + 1'b1;
    if (slot_r == SLOT_W'(WINDOW - 1)) begin
      slot_nxt = '0;
    end
  end

  // Count slot ages back from the pointer, 0 for the last cycle
  for (genvar slot = 0; slot < WINDOW; slot++) begin : g_age
    logic [SLOT_W:0] offset;
    always_comb begin
      offset = {1'b0, slot_r} + (SLOT_W + 1)'(WINDOW - 1 - slot);
      if (offset >= (SLOT_W + 1)'(WINDOW)) begin
        offset = offset - (SLOT_W + 1)'(WINDOW);
      end
      slot_age[slot] = offset[SLOT_W-1:0];
    end
  end

  // Clear the slots of the discarded cycles
  for (genvar slot = 0; slot < WINDOW; slot++) begin : g_clear
    assign slot_clear[slot] = i_rollback_valid & (DIST_W'(slot_age[slot]) < i_rollback_distance);
  end

  // Keep this cycle's writes unless stalled or rolled back
  assign write_keep = i_wr_valid & {ISSUE{~i_hold & ~i_rollback_valid}};

  // Read every row, then the oldest row for the retire
  for (genvar slot = 0; slot <= WINDOW; slot++) begin : g_ring_addr
    if (slot < WINDOW) begin : g_row
      assign ring_rd_addr[slot] = SLOT_W'(slot);
    end else begin : g_oldest
      assign ring_rd_addr[slot] = slot_r;
    end
  end

  // Store ring data with its check bits, encoded from the write port in the
  // write cycle. The encoders sit in front of the check flops only.
  for (genvar port = 0; port < ISSUE; port++) begin : g_port
    pml_word_enc #(
        .WIDTH(XLEN)
    ) u_write_enc (
        .i_data (i_wr_data[port]),
        .o_check(write_check[port])
    );

    pml_word_enc #(
        .WIDTH(RF_TAG_W)
    ) u_write_tag_enc (
        .i_data ({1'b1, i_wr_addr[port]}),
        .o_check(write_tag_check[port])
    );

    pml_ram_ar #(
        .WIDTH (XLEN),
        .DEPTH (WINDOW),
        .READS (WINDOW + 1),
        .WRITES(2)
    ) u_data (
        .i_clk    (i_clk),
        .i_wr_en  ({write_keep[port], repair_port_en[port]}),
        .i_wr_addr({slot_r, repair_port_slot[port]}),
        .i_wr_data({i_wr_data[port], repair_word_r[XLEN-1:0]}),
        .i_rd_addr(ring_rd_addr),
        .o_rd_data(ring_data[port])
    );

    pml_ram_ar #(
        .WIDTH (CHECK_W),
        .DEPTH (WINDOW),
        .READS (WINDOW + 1),
        .WRITES(2)
    ) u_check (
        .i_clk    (i_clk),
        .i_wr_en  ({write_keep[port], repair_port_en[port]}),
        .i_wr_addr({slot_r, repair_port_slot[port]}),
        .i_wr_data({write_check[port], repair_word_r[CODE_W-1:XLEN]}),
        .i_rd_addr(ring_rd_addr),
        .o_rd_data(ring_check[port])
    );
  end

  // Flatten the ring into entries, slot major
  for (genvar slot = 0; slot < WINDOW; slot++) begin : g_entry_slot
    for (genvar port = 0; port < ISSUE; port++) begin : g_entry_port
      localparam int INDEX = slot * ISSUE + port;
      assign entry_tag[INDEX] = tag_code_r[slot][port][REG_ADDR_W-1:0];
      assign entry_valid[INDEX] = tag_code_r[slot][port][REG_ADDR_W];
      assign entry_data[INDEX] = ring_data[port][slot];
      assign entry_check[INDEX] = ring_check[port][slot];
      assign entry_tag_bad[INDEX] = (tag_single[slot][port] & ~tag_check_single[slot][port]) |
          tag_double[slot][port];
      assign entry_stays[INDEX] = ~slot_clear[slot] & (SLOT_W'(slot) != slot_r);
      assign entry_kept[INDEX] = ~write_keep[port] | (SLOT_W'(slot) != slot_r);
      for (genvar retire = 0; retire < ISSUE; retire++) begin : g_retiring
        if (retire == port) begin : g_own
          assign entry_retiring[retire][INDEX] = SLOT_W'(slot) == slot_r;
        end else begin : g_other
          assign entry_retiring[retire][INDEX] = 1'b0;
        end
      end
    end
  end

  // Decode every valid and tag
  for (genvar slot = 0; slot < WINDOW; slot++) begin : g_tag_slot
    for (genvar port = 0; port < ISSUE; port++) begin : g_tag_port
      pml_word_dec #(
          .WIDTH(RF_TAG_W)
      ) u_dec (
          .i_data        (tag_code_r[slot][port][RF_TAG_W-1:0]),
          .i_check       (tag_code_r[slot][port][RF_TAG_CODE_W-1-:TAG_CHECK_W]),
          .o_data        (tag_fixed[slot][port]),
          .o_check       (tag_fixed_check[slot][port]),
          .o_single      (tag_found_single[slot][port]),
          .o_check_single(tag_found_check_single[slot][port]),
          .o_double      (tag_found_double[slot][port])
      );

      // Silence the tag check of a fenced channel, corrections included
      assign tag_single[slot][port] = tag_found_single[slot][port] & ~i_fence;
      assign tag_check_single[slot][port] = tag_found_check_single[slot][port] & ~i_fence;
      assign tag_double[slot][port] = tag_found_double[slot][port] & ~i_fence;
    end
  end

  // Update valid, tag and check bits. A clear or a new write wins over
  // a correction.
  always_comb begin
    tag_code_nxt = tag_code_r;
    for (int slot = 0; slot < WINDOW; slot++) begin
      for (int port = 0; port < ISSUE; port++) begin
        if (tag_single[slot][port]) begin
          tag_code_nxt[slot][port] = {tag_fixed_check[slot][port], tag_fixed[slot][port]};
        end
      end
    end
    for (int slot = 0; slot < WINDOW; slot++) begin
      if (slot_clear[slot]) begin
        tag_code_nxt[slot] = '0;
      end
    end
    for (int port = 0; port < ISSUE; port++) begin
      tag_code_nxt[slot_r][port] = write_keep[port] ?
          {write_tag_check[port], 1'b1, i_wr_addr[port]} : '0;
    end
  end

  // Retire the oldest slot with its corrected tags unless a full-window
  // rollback discards it. The distance is decoded directly to keep the age
  // compare off the write path.
  assign retire_drop = i_rollback_valid & (i_rollback_distance == DIST_W'(WINDOW));

  for (genvar port = 0; port < ISSUE; port++) begin : g_retire
    assign retire_en[port] = tag_fixed[slot_r][port][REG_ADDR_W] & ~retire_drop;
    assign retire_addr[port] = tag_fixed[slot_r][port][REG_ADDR_W-1:0];
    assign retire_repair[port] = |(repair_target_r.entry & entry_retiring[port]) & retire_en[port];
    assign retire_word[port] = retire_repair[port] ? repair_word_r :
        {ring_check[port][WINDOW], ring_data[port][WINDOW]};
  end

  // Mark retires that no higher port overwrites in the same cycle
  always_comb begin
    for (int port = 0; port < ISSUE; port++) begin
      retire_last[port] = retire_en[port];
      for (int higher = port + 1; higher < ISSUE; higher++) begin
        if (retire_en[higher] && retire_addr[higher] == retire_addr[port]) begin
          retire_last[port] = 1'b0;
        end
      end
    end
  end

  // Move a target past this cycle's clears and retires. An entry that
  // retires becomes its file word, and a file word that a retire writes is
  // dropped.
  function automatic target_t follow(input target_t target, input logic [ENTRIES-1:0] stays,
                                     input logic [ISSUE-1:0][ENTRIES-1:0] retiring,
                                     input logic [ISSUE-1:0] last, input logic [ISSUE-1:0] en,
                                     input logic [ISSUE-1:0][REG_ADDR_W-1:0] addr);
    target_t moved;
    moved = target;
    moved.entry = target.entry & stays;
    for (int port = 0; port < ISSUE; port++) begin
      if (en[port] && addr[port] == target.addr) begin
        moved.file = 1'b0;
      end
    end
    for (int port = 0; port < ISSUE; port++) begin
      if (|(target.entry & retiring[port]) && last[port]) begin
        moved.file = 1'b1;
        moved.addr = addr[port];
      end
    end
    return moved;
  endfunction

  // Write the file from the retires, with the repair as the lowest port
  assign file_wr_en   = {retire_en, repair_file_en};
  assign file_wr_addr = {retire_addr, repair_target_r.addr};
  assign file_wr_word = {retire_word, repair_word_r};

  // Read the words of the read ports and the scrubber, then every row
  always_comb begin
    for (int row = 0; row < REG_COUNT; row++) begin
      file_rd_addr[READ_PORTS+1+row] = REG_ADDR_W'(row);
    end
    file_rd_addr[READ_PORTS] = i_scrub_addr;
    file_rd_addr[READ_PORTS-1:0] = i_rd_addr;
  end

  pml_ram_ar #(
      .WIDTH (CODE_W),
      .DEPTH (REG_COUNT),
      .READS (READ_PORTS + REG_COUNT + 1),
      .WRITES(ISSUE + 1)
  ) u_file (
      .i_clk    (i_clk),
      .i_wr_en  (file_wr_en),
      .i_wr_addr(file_wr_addr),
      .i_wr_data(file_wr_word),
      .i_rd_addr(file_rd_addr),
      .o_rd_data(file_rd_word)
  );

  // Keep the check bits of every row for the read checks
  logic unused_rows;
  always_comb begin
    unused_rows = 1'b0;
    for (int row = 0; row < REG_COUNT; row++) begin
      file_row_check[row] = file_rd_word[READ_PORTS+1+row][CODE_W-1:XLEN];
      unused_rows ^= ^file_rd_word[READ_PORTS+1+row][XLEN-1:0];
    end
  end

  // Track written registers so that the file reads zero after reset
  always_comb begin
    written_nxt = written_r;
    for (int port = 0; port < ISSUE; port++) begin
      if (retire_en[port]) begin
        written_nxt[retire_addr[port]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r     <= '0;
      tag_code_r <= '0;
      written_r  <= '0;
    end else begin
      slot_r     <= slot_nxt;
      tag_code_r <= tag_code_nxt;
      written_r  <= written_nxt;
    end
  end

  // Order entries by age from the slot pointer alone
  logic [ENTRIES-1:0][ENTRIES-1:0] younger;

  for (genvar older = 0; older < ENTRIES; older++) begin : g_order
    for (genvar other = 0; other < ENTRIES; other++) begin : g_pair
      localparam int OLDER_SLOT = older / ISSUE;
      localparam int OLDER_PORT = older % ISSUE;
      localparam int OTHER_SLOT = other / ISSUE;
      localparam int OTHER_PORT = other % ISSUE;
      if (OLDER_SLOT != OTHER_SLOT) begin : g_slot
        assign younger[older][other] = slot_age[OTHER_SLOT] < slot_age[OLDER_SLOT];
      end else begin : g_same_slot
        assign younger[older][other] = OTHER_PORT > OLDER_PORT;
      end
    end
  end

  // Mark each valid entry that a younger valid entry of the same tag hides.
  // A read that hits an entry also hits every younger entry of its tag, so
  // the youngest hit is the hit that no younger entry hides. This depends on
  // the flops alone and keeps the age order off the read address path.
  logic [ENTRIES-1:0] entry_front;

  for (genvar index = 0; index < ENTRIES; index++) begin : g_front
    logic [ENTRIES-1:0] hides;
    for (genvar other = 0; other < ENTRIES; other++) begin : g_other
      if (other == index) begin : g_self
        assign hides[other] = 1'b0;
      end else begin : g_pair
        assign hides[other] = younger[index][other] & entry_valid[other] &
            (entry_tag[other] == entry_tag[index]);
      end
    end
    assign entry_front[index] = entry_valid[index] & ~|hides;
  end

  // Match tags against the front entries and select with AND-OR
  for (genvar read = 0; read < READ_PORTS; read++) begin : g_read
    logic [ENTRIES-1:0] hit;
    logic [ENTRIES-1:0] pick;
    logic               file_pick;

    for (genvar index = 0; index < ENTRIES; index++) begin : g_entry
      assign hit[index]  = entry_valid[index] & (entry_tag[index] == i_rd_addr[read]);
      assign pick[index] = entry_front[index] & (entry_tag[index] == i_rd_addr[read]);
    end

    assign file_pick = ~|hit & written_r[i_rd_addr[read]];
    assign read_pick[read] = pick;
    assign read_file_pick[read] = file_pick;

    always_comb begin
      o_rd_data[read] = {XLEN{file_pick}} & file_rd_word[read][XLEN-1:0];
      for (int index = 0; index < ENTRIES; index++) begin
        o_rd_data[read] |= {XLEN{pick[index]}} & entry_data[index];
      end
    end

    // Record where the word came from. A pick through an upset valid bit or
    // tag is left to the tag report, because the entry's data may never have
    // been written, and a file word that a retire replaces at the end of the
    // cycle can no longer be checked.
    assign read_target_nxt[read] = follow(
        '{entry: read_pick[read], file: read_file_pick[read], addr: i_rd_addr[read]},
        entry_stays,
        entry_retiring,
        retire_last,
        retire_en,
        retire_addr
    );
    assign read_checked_nxt[read] = ~i_fence & ~|(read_pick[read] & entry_tag_bad) &
        (read_target_nxt[read].file | |(read_pick[read] & entry_kept));

    // Fetch the check bits a cycle later, off the read path, from where the
    // word is then. An entry that retired under a new write of its slot is
    // fetched from its file word, because the write replaced its check bits.
    // Otherwise only a repair of the same word can have changed them.
    // The top address bits of a file word are also registered one-hot, zero
    // unless the word is in the file, so that their decode stays off the
    // check. A full one-hot row makes the register-file proof too slow.
    assign read_group_nxt[read] = {GROUPS{read_target_nxt[read].file}} &
        (GROUPS'(1) << read_target_nxt[read].addr[REG_ADDR_W-1-:GROUP_W]);

    always_comb begin
      read_check[read] = '0;
      for (int group = 0; group < GROUPS; group++) begin
        read_check[read] |= {CHECK_W{read_group_r[read][group]}} &
            file_row_check[group*GROUP_ROWS+int'(read_target_r[read].addr[ROW_W-1:0])];
      end
      for (int index = 0; index < ENTRIES; index++) begin
        read_check[read] |= {CHECK_W{read_pick_r[read][index] & ~read_target_r[read].file}} &
            entry_check[index];
      end
    end

    // Only the data of the read is used
    logic unused_halves;
    assign unused_halves = ^file_rd_word[read][CODE_W-1:XLEN];

    // Check the codeword a cycle later
    pml_word_dec #(
        .WIDTH(XLEN)
    ) u_dec (
        .i_data        (read_data_r[read]),
        .i_check       (read_check[read]),
        .o_data        (read_fixed[read]),
        .o_check       (read_fixed_check[read]),
        .o_single      (read_found_single[read]),
        .o_check_single(read_check_single[read]),
        .o_double      (read_found_double[read])
    );
  end

  assign read_single = read_found_single & read_checked_r;
  assign read_double = read_found_double & read_checked_r;

  // Scrub a file word through its own read port
  assign scrub_target_nxt = follow(
      '{entry: '0, file: i_scrub_valid, addr: i_scrub_addr},
      entry_stays,
      entry_retiring,
      retire_last,
      retire_en,
      retire_addr
  );

  pml_word_dec #(
      .WIDTH(XLEN)
  ) u_scrub_dec (
      .i_data        (scrub_code_r[XLEN-1:0]),
      .i_check       (scrub_code_r[CODE_W-1:XLEN]),
      .o_data        (scrub_fixed),
      .o_check       (scrub_fixed_check),
      .o_single      (scrub_found_single),
      .o_check_single(scrub_check_single),
      .o_double      (scrub_found_double)
  );

  // A scrub single raises no report, whichever bit it names
  logic unused_scrub;
  assign unused_scrub = scrub_check_single;

  assign scrub_single = scrub_found_single & scrub_checked_r;
  assign scrub_double = scrub_found_double & scrub_checked_r;

  always_ff @(posedge i_clk) begin
    read_data_r  <= o_rd_data;
    read_pick_r  <= read_pick;
    scrub_code_r <= file_rd_word[READ_PORTS];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_checked_r  <= '0;
      read_target_r   <= '0;
      read_group_r    <= '0;
      scrub_checked_r <= 1'b0;
      scrub_target_r  <= '0;
    end else begin
      read_checked_r  <= read_checked_nxt;
      read_target_r   <= read_target_nxt;
      read_group_r    <= read_group_nxt;
      scrub_checked_r <= i_scrub_valid & written_r[i_scrub_addr] & ~i_fence;
      scrub_target_r  <= scrub_target_nxt;
    end
  end

  // Take the first single, read ports in order and then the scrubber
  // The word is loaded in every cycle, without the found flag as an enable,
  // because every use of it is gated by the repair target, which is empty
  // after a cycle without a single. That keeps the flag off its wide fanout.
  always_comb begin
    repair_found    = 1'b0;
    repair_reported = 1'b0;
    repair_source   = '0;
    repair_word_nxt = {scrub_fixed_check, scrub_fixed};
    for (int read = 0; read < READ_PORTS; read++) begin
      if (read_single[read] && !repair_found) begin
        repair_found    = 1'b1;
        repair_reported = ~read_check_single[read];
        repair_source   = read_target_r[read];
        repair_word_nxt = {read_fixed_check[read], read_fixed[read]};
      end
    end
    if (scrub_single && !repair_found) begin
      repair_found  = 1'b1;
      repair_source = scrub_target_r;
    end
  end

  assign repair_target_nxt = follow(
      repair_source, entry_stays, entry_retiring, retire_last, retire_en, retire_addr
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      repair_target_r   <= '0;
      repair_reported_r <= 1'b0;
      repair_word_r     <= '0;
    end else begin
      repair_target_r   <= repair_target_nxt;
      repair_reported_r <= repair_reported;
      repair_word_r     <= repair_word_nxt;
    end
  end

  // Land the corrected codeword as decoded. An entry that retires in this
  // cycle takes it into the file instead.
  assign repair_entry_en = repair_target_r.entry & entry_stays;

  always_comb begin
    repair_file_en = repair_target_r.file;
    for (int port = 0; port < ISSUE; port++) begin
      if (retire_en[port] && retire_addr[port] == repair_target_r.addr) begin
        repair_file_en = 1'b0;
      end
    end
  end

  always_comb begin
    for (int port = 0; port < ISSUE; port++) begin
      repair_port_en[port]   = 1'b0;
      repair_port_slot[port] = '0;
      for (int slot = 0; slot < WINDOW; slot++) begin
        if (repair_entry_en[slot*ISSUE+port]) begin
          repair_port_en[port]   = 1'b1;
          repair_port_slot[port] = SLOT_W'(slot);
        end
      end
    end
  end

  // Report the checks of this cycle. A single that names a check bit is
  // counted and repaired, but the word that was used was right.
  assign o_tag_report = |(tag_single & ~tag_check_single);
  assign o_report = (|(read_single & ~read_check_single)) | o_tag_report;
  assign o_corrected = (|read_single) | (|tag_single) | scrub_single;
  assign o_double = (|read_double) | (|tag_double) | scrub_double;

  always_comb begin
    o_double_where = STORE_RF_WORD;
    if (!(|read_double)) begin
      if (|tag_double) begin
        o_double_where = STORE_RF_TAG;
      end else if (scrub_double) begin
        o_double_where = STORE_SCRUB;
      end
    end
  end

  // Name the word of each checked read, an entry by slot and port
  logic [READ_PORTS-1:0][6:0] read_word;
  logic [READ_PORTS-1:0] read_from_entry;

  for (genvar read = 0; read < READ_PORTS; read++) begin : g_read_word
    always_comb begin
      read_from_entry[read] = |read_pick_r[read];
      read_word[read] = 7'(read_target_r[read].addr);
      if (read_from_entry[read]) begin
        read_word[read] = '0;
        for (int index = 0; index < ENTRIES; index++) begin
          read_word[read] |= {7{read_pick_r[read][index]}} & 7'(index);
        end
      end
    end
  end

  // Locate the first report: read ports in order, then the lowest tag entry
  always_comb begin
    logic found;
    found = 1'b0;
    o_report_structure = SIG_RF_WORD;
    o_report_word = '0;
    for (int read = 0; read < READ_PORTS; read++) begin
      if (read_single[read] && !read_check_single[read] && !found) begin
        found = 1'b1;
        o_report_structure = read_from_entry[read] ? SIG_RF_DATA : SIG_RF_WORD;
        o_report_word = read_word[read];
      end
    end
    for (int index = 0; index < ENTRIES; index++) begin
      if (tag_single[index/ISSUE][index%ISSUE] && !tag_check_single[index/ISSUE][index%ISSUE] &&
          !found) begin
        found = 1'b1;
        o_report_structure = SIG_RF_TAG;
        o_report_word = 7'(index);
      end
    end
  end

  // Locate the first double in the same order, the scrubber last
  always_comb begin
    logic found;
    found = 1'b0;
    o_double_structure = SIG_SCRUB;
    o_double_word = 7'(scrub_target_r.addr);
    for (int read = 0; read < READ_PORTS; read++) begin
      if (read_double[read] && !found) begin
        found = 1'b1;
        o_double_structure = read_from_entry[read] ? SIG_RF_DATA : SIG_RF_WORD;
        o_double_word = read_word[read];
      end
    end
    for (int index = 0; index < ENTRIES; index++) begin
      if (tag_double[index/ISSUE][index%ISSUE] && !found) begin
        found = 1'b1;
        o_double_structure = SIG_RF_TAG;
        o_double_word = 7'(index);
      end
    end
  end

  // Flag the landing of a reported read's repair. A retire that takes the
  // repaired word into the file lands it too, unless a higher port's retire
  // of the same register wins.
  assign o_repair_written = repair_reported_r &
      (repair_file_en | (|repair_entry_en) | (|(retire_repair & retire_last)));

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  logic [SLOT_W-1:0] slot_prev;
  logic reset_done_r;
  logic [ISSUE-1:0] keep_last_r;
  logic [ISSUE-1:0] stored_valid;
  logic [ISSUE-1:0] stored_upset;
  logic [ENTRIES-1:0] fixed_valid;
  logic [ENTRIES-1:0] entry_recent;

  always_comb begin
    slot_prev = slot_r - 1'b1;
    if (slot_r == '0) begin
      slot_prev = SLOT_W'(WINDOW - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    reset_done_r <= i_rst_n;
    keep_last_r  <= write_keep;
  end

  for (genvar port = 0; port < ISSUE; port++) begin : g_stored
    assign stored_valid[port] = tag_code_r[slot_prev][port][REG_ADDR_W];
    assign stored_upset[port] = tag_found_single[slot_prev][port] | tag_found_double[slot_prev][port];
  end

  for (genvar index = 0; index < ENTRIES; index++) begin : g_fixed
    assign fixed_valid[index]  = tag_fixed[index/ISSUE][index%ISSUE][REG_ADDR_W];
    assign entry_recent[index] = SLOT_W'(index / ISSUE) == slot_prev;
  end

  a_distance_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_rollback_valid |-> 32'(i_rollback_distance) <= WINDOW)
  else $error("rollback distance %0d beyond window %0d", i_rollback_distance, WINDOW);

  a_slot_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) 32'(slot_r) < WINDOW)
  else $error("slot pointer %0d out of range", slot_r);

  a_slot_keeps_own_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    reset_done_r && stored_valid != keep_last_r |-> |stored_upset)
  else $error("the slot of the last cycle lost its kept writes with no tag error");

  a_hold_drops_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) i_hold |-> write_keep == '0)
  else $error("a write was kept in a stalled cycle");

  a_retire_drop_matches_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) retire_drop == slot_clear[slot_r])
  else $error("retire drop disagrees with the slot clear");

  a_full_rollback_retires_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (i_rollback_valid && 32'(i_rollback_distance) == WINDOW) |-> retire_en == '0)
  else $error("a full-window rollback retired a discarded slot");

  a_repair_one_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(
      {repair_target_r.entry, repair_target_r.file}
  ))
  else $error("the repair names more than one target");

  a_repair_entry_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (repair_entry_en & ~fixed_valid) == '0)
  else $error("a repair landed on an invalid entry");

  a_repair_entry_not_rewritten :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    (repair_entry_en & entry_recent) == '0)
  else $error("a repair landed on the slot of the last cycle");

  for (genvar port = 0; port < ISSUE; port++) begin : g_retire_check
    a_repair_file_not_retired :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      repair_file_en && retire_en[port] |-> retire_addr[port] != repair_target_r.addr)
    else
      $error(
          "a repair landed on file word %0d as port %0d retired into it", repair_target_r.addr, port
      );
  end

  for (genvar read = 0; read < READ_PORTS; read++) begin : g_read_check
    a_one_pick :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) $onehot0(
        g_read[read].pick
    ))
    else $error("read port %0d picked more than one entry", read);

    logic address_known;
    logic data_known;
    assign address_known = !$isunknown(i_rd_addr[read]);
    assign data_known = !$isunknown(o_rd_data[read]);

    a_group_matches_target :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      read_group_r[read] == ({GROUPS{read_target_r[read].file}} &
          (GROUPS'(1) << read_target_r[read].addr[REG_ADDR_W-1-:GROUP_W])))
    else $error("read port %0d holds a check-bit group that is not its target's", read);

    a_read_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) address_known |-> data_known)
    else $error("read port %0d returned unknown data", read);
  end
`endif

endmodule
