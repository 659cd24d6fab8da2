// Channel output bundle

module pml_bundle
  import pml_pkg::*;
#(
    parameter int STATE_W = 1024,
    parameter int XLEN = 64,
    parameter int ISSUE = 2,
    parameter int READ_PORTS = 4,
    parameter int AXI_DATA_W = 128,
    parameter int COP_PORTS = 2,
    localparam int AXI_STRB_W = AXI_DATA_W / 8,
    localparam int RFW_W = rf_write_group_w(ISSUE, XLEN),
    localparam int CSRW_W = csr_write_group_w(XLEN),
    localparam int AXI_W = axi_group_w(AXI_DATA_W),
    localparam int COP_W = cop_group_w(COP_PORTS),
    localparam int RA_W = read_addr_group_w(READ_PORTS)
) (
    // State list
    input logic [STATE_W-1:0] i_state,

    // Register and control files
    input logic [     ISSUE-1:0]                 i_rf_wr_valid,
    input logic [     ISSUE-1:0][REG_ADDR_W-1:0] i_rf_wr_addr,
    input logic [     ISSUE-1:0][      XLEN-1:0] i_rf_wr_data,
    input logic [READ_PORTS-1:0][REG_ADDR_W-1:0] i_rf_rd_addr,
    input logic                                  i_csr_wr_valid,
    input logic [CSR_ADDR_W-1:0]                 i_csr_wr_addr,
    input logic [      XLEN-1:0]                 i_csr_wr_data,
    input logic [CSR_ADDR_W-1:0]                 i_csr_rd_addr,

    // AXI4 manager outputs
    input logic                   i_axi_awvalid,
    input logic [   AXI_ID_W-1:0] i_axi_awid,
    input logic [ AXI_ADDR_W-1:0] i_axi_awaddr,
    input logic [  AXI_LEN_W-1:0] i_axi_awlen,
    input logic [ AXI_SIZE_W-1:0] i_axi_awsize,
    input logic [AXI_BURST_W-1:0] i_axi_awburst,
    input logic                   i_axi_awlock,
    input logic [AXI_CACHE_W-1:0] i_axi_awcache,
    input logic [ AXI_PROT_W-1:0] i_axi_awprot,
    input logic [  AXI_QOS_W-1:0] i_axi_awqos,
    input logic                   i_axi_wvalid,
    input logic [ AXI_DATA_W-1:0] i_axi_wdata,
    input logic [ AXI_STRB_W-1:0] i_axi_wstrb,
    input logic                   i_axi_wlast,
    input logic                   i_axi_bready,
    input logic                   i_axi_arvalid,
    input logic [   AXI_ID_W-1:0] i_axi_arid,
    input logic [ AXI_ADDR_W-1:0] i_axi_araddr,
    input logic [  AXI_LEN_W-1:0] i_axi_arlen,
    input logic [ AXI_SIZE_W-1:0] i_axi_arsize,
    input logic [AXI_BURST_W-1:0] i_axi_arburst,
    input logic                   i_axi_arlock,
    input logic [AXI_CACHE_W-1:0] i_axi_arcache,
    input logic [ AXI_PROT_W-1:0] i_axi_arprot,
    input logic [  AXI_QOS_W-1:0] i_axi_arqos,
    input logic                   i_axi_rready,

    // TCM, interrupt and coprocessor
    input logic                                 i_tcm_req,
    input logic [TCM_ADDR_W-1:0]                i_tcm_addr,
    input logic                                 i_irq_ack,
    input logic [ COP_PORTS-1:0]                i_cop_req_valid,
    input logic [ COP_PORTS-1:0][COP_REQ_W-1:0] i_cop_req_data,
    input logic [ COP_PORTS-1:0]                i_cop_rsp_ready,

    // Comparator groups
    output logic [      RFW_W-1:0] o_rf_write,
    output logic [     CSRW_W-1:0] o_csr_write,
    output logic [      AXI_W-1:0] o_axi,
    output logic [TCM_GROUP_W-1:0] o_tcm,
    output logic [IRQ_GROUP_W-1:0] o_irq,
    output logic [      COP_W-1:0] o_cop,
    output logic [       RA_W-1:0] o_read_addr,

    // Even parity of each group, bit i for group i
    output logic [GROUP_COUNT-1:0] o_parity
);

  localparam int RF_SLOT_W = 1 + REG_ADDR_W + XLEN;
  localparam int COP_SLOT_W = 1 + COP_REQ_W + 1;
  localparam int W_CH_W = 1 + AXI_DATA_W + AXI_STRB_W + 1;

  // Layout checks against the shared width functions
  if (AXI_ID_W + AXI_ADDR_W + AXI_LEN_W + AXI_SIZE_W + AXI_BURST_W + 1 + AXI_CACHE_W + AXI_PROT_W
      + AXI_QOS_W != AXI_ADDR_CH_W || 2 * (1 + AXI_ADDR_CH_W) + W_CH_W + 2 != AXI_W)
  begin : g_axi_check
    $error("AXI group layout does not match axi_group_w");
  end
  if (ISSUE * RF_SLOT_W != RFW_W || COP_PORTS * COP_SLOT_W != COP_W) begin : g_slot_check
    $error("slot layout does not match the group width");
  end

  typedef struct packed {
    logic [AXI_ID_W-1:0]    id;
    logic [AXI_ADDR_W-1:0]  addr;
    logic [AXI_LEN_W-1:0]   len;
    logic [AXI_SIZE_W-1:0]  size;
    logic [AXI_BURST_W-1:0] burst;
    logic                   lock;
    logic [AXI_CACHE_W-1:0] cache;
    logic [AXI_PROT_W-1:0]  prot;
    logic [AXI_QOS_W-1:0]   qos;
  } addr_channel_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } write_channel_t;

  addr_channel_t  aw_payload;
  addr_channel_t  ar_payload;
  write_channel_t w_payload;

  // Register writes, one slot a port
  for (genvar p = 0; p < ISSUE; p++) begin : g_rf_slot
    assign o_rf_write[p*RF_SLOT_W+:RF_SLOT_W] = {
      i_rf_wr_valid[p], i_rf_wr_valid[p] ? {i_rf_wr_addr[p], i_rf_wr_data[p]} : '0
    };
  end

  // Control register write
  assign o_csr_write = {i_csr_wr_valid, i_csr_wr_valid ? {i_csr_wr_addr, i_csr_wr_data} : '0};

  // AXI requests and readies
  assign aw_payload = '{
          id: i_axi_awid,
          addr: i_axi_awaddr,
          len: i_axi_awlen,
          size: i_axi_awsize,
          burst: i_axi_awburst,
          lock: i_axi_awlock,
          cache: i_axi_awcache,
          prot: i_axi_awprot,
          qos: i_axi_awqos
      };

  assign ar_payload = '{
          id: i_axi_arid,
          addr: i_axi_araddr,
          len: i_axi_arlen,
          size: i_axi_arsize,
          burst: i_axi_arburst,
          lock: i_axi_arlock,
          cache: i_axi_arcache,
          prot: i_axi_arprot,
          qos: i_axi_arqos
      };

  assign w_payload = '{data: i_axi_wdata, strb: i_axi_wstrb, last: i_axi_wlast};

  assign o_axi = {
    i_axi_awvalid,
    i_axi_awvalid ? aw_payload : '0,
    i_axi_wvalid,
    i_axi_wvalid ? w_payload : '0,
    i_axi_arvalid,
    i_axi_arvalid ? ar_payload : '0,
    i_axi_bready,
    i_axi_rready
  };

  // TCM request and interrupt acknowledge
  assign o_tcm = {i_tcm_req, i_tcm_req ? i_tcm_addr : '0};
  assign o_irq = i_irq_ack;

  // Coprocessor requests and response readies
  for (genvar p = 0; p < COP_PORTS; p++) begin : g_cop_slot
    assign o_cop[p*COP_SLOT_W+:COP_SLOT_W] = {
      i_cop_req_valid[p], i_cop_req_valid[p] ? i_cop_req_data[p] : '0, i_cop_rsp_ready[p]
    };
  end

  // Read addresses, compared raw
  assign o_read_addr = {i_rf_rd_addr, i_csr_rd_addr};

  // Take the parity of each group as it leaves the channel
  assign o_parity[GRP_STATE] = ^i_state;
  assign o_parity[GRP_RF_WRITE] = ^o_rf_write;
  assign o_parity[GRP_CSR_WRITE] = ^o_csr_write;
  assign o_parity[GRP_AXI] = ^o_axi;
  assign o_parity[GRP_TCM] = ^o_tcm;
  assign o_parity[GRP_IRQ] = ^o_irq;
  assign o_parity[GRP_COP] = ^o_cop;
  assign o_parity[GRP_READ_ADDR] = ^o_read_addr;

`ifndef SYNTHESIS
  // Assertions
  always_comb begin
    if (!$isunknown({i_tcm_req, i_csr_wr_valid})) begin
      assert final (o_tcm[TCM_GROUP_W-1] || o_tcm[TCM_GROUP_W-2:0] == '0)
      else $error("TCM address leaks past a low request");
      assert final (o_csr_write[CSRW_W-1] || o_csr_write[CSRW_W-2:0] == '0)
      else $error("control write payload leaks past a low valid");
    end
  end
`endif

endmodule
