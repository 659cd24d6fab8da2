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
    output logic [READ_PORTS-1:0][      XLEN-1:0] o_rd_data
);

  localparam int SLOT_W = (WINDOW > 1) ? $clog2(WINDOW) : 1;
  localparam int ENTRIES = WINDOW * ISSUE;
  localparam int ENTRY_W = REG_ADDR_W + XLEN;
  localparam int ROW_W = ISSUE * ENTRY_W;

  typedef struct packed {
    logic [REG_ADDR_W-1:0] tag;
    logic [XLEN-1:0]       data;
  } entry_t;

  logic [SLOT_W-1:0] slot_r;
  logic [SLOT_W-1:0] slot_nxt;
  logic [WINDOW-1:0][ISSUE-1:0] valid_r;
  logic [WINDOW-1:0][ISSUE-1:0] valid_nxt;
  logic [REG_COUNT-1:0] written_r;
  logic [REG_COUNT-1:0] written_nxt;

  logic [WINDOW-1:0][SLOT_W-1:0] slot_age;
  logic [WINDOW-1:0] slot_clear;
  logic [ISSUE-1:0] write_keep;
  logic [ISSUE-1:0][ENTRY_W-1:0] write_row;
  logic [WINDOW:0][ROW_W-1:0] ring_rd_data;
  logic [WINDOW:0][SLOT_W-1:0] ring_rd_addr;
  entry_t [ENTRIES-1:0] entry;
  logic [ENTRIES-1:0] entry_valid;
  logic [ISSUE-1:0][ENTRY_W-1:0] retire_row;
  logic retire_drop;
  logic [ISSUE-1:0] retire_en;
  logic [ISSUE-1:0][REG_ADDR_W-1:0] retire_addr;
  logic [ISSUE-1:0][XLEN-1:0] retire_data;
  logic [READ_PORTS-1:0][XLEN-1:0] file_rd_data;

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

  for (genvar port = 0; port < ISSUE; port++) begin : g_write_row
    assign write_row[port] = {i_wr_addr[port], i_wr_data[port]};
  end

  // Write one ring row a cycle, and read every row plus the oldest
  for (genvar slot = 0; slot <= WINDOW; slot++) begin : g_ring_addr
    if (slot < WINDOW) begin : g_row
      assign ring_rd_addr[slot] = SLOT_W'(slot);
    end else begin : g_oldest
      assign ring_rd_addr[slot] = slot_r;
    end
  end

  pml_ram_ar #(
      .WIDTH (ROW_W),
      .DEPTH (WINDOW),
      .READS (WINDOW + 1),
      .WRITES(1)
  ) u_ring (
      .i_clk    (i_clk),
      .i_wr_en  (|write_keep),
      .i_wr_addr(slot_r),
      .i_wr_data(write_row),
      .i_rd_addr(ring_rd_addr),
      .o_rd_data(ring_rd_data)
  );

  // Flatten the ring into entries, slot major
  for (genvar slot = 0; slot < WINDOW; slot++) begin : g_entry_slot
    for (genvar port = 0; port < ISSUE; port++) begin : g_entry_port
      assign entry[slot*ISSUE+port] = entry_t'(ring_rd_data[slot][port*ENTRY_W+:ENTRY_W]);
      assign entry_valid[slot*ISSUE+port] = valid_r[slot][port];
    end
  end

  // Retire the oldest slot unless a full-window rollback discards it. The
  // distance is decoded directly to keep the age compare off the write path.
  assign retire_row  = ring_rd_data[WINDOW];
  assign retire_drop = i_rollback_valid & (i_rollback_distance == DIST_W'(WINDOW));

  for (genvar port = 0; port < ISSUE; port++) begin : g_retire
    assign retire_en[port]   = valid_r[slot_r][port] & ~retire_drop;
    assign retire_addr[port] = retire_row[port][ENTRY_W-1-:REG_ADDR_W];
    assign retire_data[port] = retire_row[port][XLEN-1:0];
  end

  pml_ram_ar #(
      .WIDTH (XLEN),
      .DEPTH (REG_COUNT),
      .READS (READ_PORTS),
      .WRITES(ISSUE)
  ) u_file (
      .i_clk    (i_clk),
      .i_wr_en  (retire_en),
      .i_wr_addr(retire_addr),
      .i_wr_data(retire_data),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(file_rd_data)
  );

  // Track written registers so that the file reads zero after reset
  always_comb begin
    written_nxt = written_r;
    for (int port = 0; port < ISSUE; port++) begin
      if (retire_en[port]) begin
        written_nxt[retire_addr[port]] = 1'b1;
      end
    end
  end

  // Update slot valid bits
  always_comb begin
    valid_nxt = valid_r;
    for (int slot = 0; slot < WINDOW; slot++) begin
      if (slot_clear[slot]) begin
        valid_nxt[slot] = '0;
      end
    end
    valid_nxt[slot_r] = write_keep;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r    <= '0;
      valid_r   <= '0;
      written_r <= '0;
    end else begin
      slot_r    <= slot_nxt;
      valid_r   <= valid_nxt;
      written_r <= written_nxt;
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
      end else begin : g_port
        assign younger[older][other] = OTHER_PORT > OLDER_PORT;
      end
    end
  end

  // Match tags, pick the youngest hit and select with AND-OR
  for (genvar read = 0; read < READ_PORTS; read++) begin : g_read
    logic [ENTRIES-1:0] hit;
    logic [ENTRIES-1:0] pick;
    logic               file_pick;

    for (genvar index = 0; index < ENTRIES; index++) begin : g_entry
      assign hit[index]  = entry_valid[index] & (entry[index].tag == i_rd_addr[read]);
      assign pick[index] = hit[index] & ~|(hit & younger[index]);
    end

    assign file_pick = ~|hit & written_r[i_rd_addr[read]];

    always_comb begin
      o_rd_data[read] = {XLEN{file_pick}} & file_rd_data[read];
      for (int index = 0; index < ENTRIES; index++) begin
        o_rd_data[read] |= {XLEN{pick[index]}} & entry[index].data;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  logic reset_done_r;
  logic [SLOT_W-1:0] slot_last_r;
  logic [ISSUE-1:0] keep_last_r;

  always_ff @(posedge i_clk) begin
    reset_done_r <= i_rst_n;
    slot_last_r  <= slot_r;
    keep_last_r  <= write_keep;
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
    reset_done_r |-> valid_r[slot_last_r] == keep_last_r)
  else $error("the slot of the last cycle does not hold exactly its kept writes");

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

    a_read_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) address_known |-> data_known)
    else $error("read port %0d returned unknown data", read);
  end
`endif

endmodule
