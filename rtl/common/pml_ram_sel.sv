// Flop RAM whose reads take one-hot row selects

module pml_ram_sel #(
    parameter  int WIDTH  = 8,
    parameter  int DEPTH  = 8,
    parameter  int READS  = 1,
    parameter  int WRITES = 1,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic i_clk,

    input logic [WRITES-1:0]             i_wr_en,
    input logic [WRITES-1:0][ADDR_W-1:0] i_wr_addr,
    input logic [WRITES-1:0][ WIDTH-1:0] i_wr_data,

    input  logic [READS-1:0][DEPTH-1:0] i_rd_sel,
    output logic [READS-1:0][WIDTH-1:0] o_rd_data
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // Write rows, the highest port last so that it wins
  always_ff @(posedge i_clk) begin
    for (int port = 0; port < WRITES; port++) begin
      if (i_wr_en[port]) mem_r[i_wr_addr[port]] <= i_wr_data[port];
    end
  end

  // Read each port with AND-OR over its select, zero where none is set. The
  // user keeps each select one-hot or zero.
  for (genvar port = 0; port < READS; port++) begin : g_read
    always_comb begin
      o_rd_data[port] = '0;
      for (int row = 0; row < DEPTH; row++) begin
        o_rd_data[port] |= {WIDTH{i_rd_sel[port][row]}} & mem_r[row];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar port = 0; port < WRITES; port++) begin : g_write_check
    a_write_in_range :
    assert property (@(posedge i_clk) i_wr_en[port] |-> 32'(i_wr_addr[port]) < DEPTH)
    else $error("write address %0d beyond depth %0d", i_wr_addr[port], DEPTH);
  end
`endif

endmodule
