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

    output logic o_overflow
);

  localparam int SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int ENTRY_W = CSR_ADDR_W + XLEN;

  typedef struct packed {
    logic [CSR_ADDR_W-1:0] tag;
    logic [XLEN-1:0]       data;
  } entry_t;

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

  logic [WINDOW-1:0] monitor_r;
  logic [WINDOW-1:0] monitor_nxt;
  logic [SLOTS-1:0] valid_r;
  logic [SLOTS-1:0] valid_nxt;
  logic [SLOT_W-1:0] head_r;
  logic [SLOT_W-1:0] head_nxt;
  logic [SLOT_W-1:0] tail_r;
  logic [SLOT_W-1:0] tail_nxt;
  logic overflow_r;
  logic overflow_nxt;
  logic [CSR_COUNT-1:0] written_r;
  logic [CSR_COUNT-1:0] written_nxt;

  logic room;
  logic accept;
  logic push;
  logic retire;
  logic [WINDOW:0] distance_hit;
  logic [WINDOW-2:0] monitor_clear;
  logic [SLOTS+1:1] invalidate_ge;
  logic [SLOTS:0] remove_count;
  logic [SLOTS-1:0][SLOT_W-1:0] entry_age;
  logic [SLOTS-1:0] entry_drop;
  logic [SLOT_W-1:0] tail_rollback;
  logic [SLOTS:0][SLOT_W-1:0] fifo_rd_addr;
  entry_t [SLOTS:0] fifo_rd_data;
  entry_t [SLOTS-1:0] entry;
  entry_t head_entry;
  logic [XLEN-1:0] file_rd_data;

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

  // Store buffer entries
  for (genvar slot = 0; slot <= SLOTS; slot++) begin : g_fifo_addr
    if (slot < SLOTS) begin : g_row
      assign fifo_rd_addr[slot] = SLOT_W'(slot);
    end else begin : g_head
      assign fifo_rd_addr[slot] = head_r;
    end
  end

  pml_ram_ar #(
      .WIDTH (ENTRY_W),
      .DEPTH (SLOTS),
      .READS (SLOTS + 1),
      .WRITES(1)
  ) u_fifo (
      .i_clk    (i_clk),
      .i_wr_en  (push),
      .i_wr_addr(tail_r),
      .i_wr_data({i_wr_addr, i_wr_data}),
      .i_rd_addr(fifo_rd_addr),
      .o_rd_data(fifo_rd_data)
  );

  assign entry = fifo_rd_data[SLOTS-1:0];
  assign head_entry = fifo_rd_data[SLOTS];

  // Hold retired values in the control file
  pml_ram_ar #(
      .WIDTH (XLEN),
      .DEPTH (CSR_COUNT),
      .READS (1),
      .WRITES(1)
  ) u_file (
      .i_clk    (i_clk),
      .i_wr_en  (retire),
      .i_wr_addr(head_entry.tag),
      .i_wr_data(head_entry.data),
      .i_rd_addr(i_rd_addr),
      .o_rd_data(file_rd_data)
  );

  // Track written registers so that the file reads zero after reset
  always_comb begin
    written_nxt = written_r;
    if (retire) begin
      written_nxt[head_entry.tag] = 1'b1;
    end
  end

  // Shift the write monitor
  assign monitor_nxt = {monitor_r[WINDOW-2:0] & ~monitor_clear, push};

  // Update entry valid bits and pointers
  always_comb begin
    valid_nxt = valid_r & ~entry_drop;
    if (retire) begin
      valid_nxt[head_r] = 1'b0;
    end
    if (push) begin
      valid_nxt[tail_r] = 1'b1;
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
      valid_r    <= '0;
      head_r     <= '0;
      tail_r     <= '0;
      overflow_r <= 1'b0;
      written_r  <= '0;
    end else begin
      monitor_r  <= monitor_nxt;
      valid_r    <= valid_nxt;
      head_r     <= head_nxt;
      tail_r     <= tail_nxt;
      overflow_r <= overflow_nxt;
      written_r  <= written_nxt;
    end
  end

  assign o_overflow = overflow_r;

  // Match tags, pick the youngest hit and select with AND-OR
  logic [SLOTS-1:0] hit;
  logic [SLOTS-1:0] pick;
  logic file_pick;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_read
    logic [SLOTS-1:0] younger;
    for (genvar other = 0; other < SLOTS; other++) begin : g_pair
      assign younger[other] = entry_age[other] < entry_age[slot];
    end
    assign hit[slot]  = valid_r[slot] & (entry[slot].tag == i_rd_addr);
    assign pick[slot] = hit[slot] & ~|(hit & younger);
  end

  assign file_pick = ~|hit & written_r[i_rd_addr];

  always_comb begin
    o_rd_data = {XLEN{file_pick}} & file_rd_data;
    for (int slot = 0; slot < SLOTS; slot++) begin
      o_rd_data |= {XLEN{pick[slot]}} & entry[slot].data;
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

  if (WINDOW < 2 || SLOTS < 1 || SLOTS > WINDOW) begin : g_bad_size
    $error("unsupported window %0d or slot count %0d", WINDOW, SLOTS);
  end

  int   entry_count;
  int   monitor_count;
  int   recent_count;
  logic address_known;
  logic data_known;

  assign entry_count = $countones(valid_r);
  assign monitor_count = $countones(monitor_r);
  assign recent_count = $countones(monitor_r[WINDOW-2:0]);
  assign address_known = !$isunknown(i_rd_addr);
  assign data_known = !$isunknown(o_rd_data);

  a_distance_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    i_rollback_valid |-> 32'(i_rollback_distance) <= WINDOW)
  else $error("rollback distance %0d beyond window %0d", i_rollback_distance, WINDOW);

  a_monitor_within_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) monitor_count <= SLOTS)
  else $error("write monitor holds %0d writes, above %0d", monitor_count, SLOTS);

  a_entries_match_monitor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) entry_count == monitor_count)
  else $error("buffer holds %0d entries but the monitor %0d", entry_count, monitor_count);

  a_ready_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) !o_wr_ready |-> recent_count >= SLOTS)
  else $error("ready low below the write limit");

  a_ready_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
    o_wr_ready |-> !valid_r[tail_r] || (monitor_r[WINDOW-1] && head_r == tail_r))
  else $error("ready high with no free entry");

  a_retire_live_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) retire |-> valid_r[head_r])
  else $error("retire of a cleared entry");

  a_head_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) |valid_r |-> valid_r[head_r])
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
`endif

endmodule
