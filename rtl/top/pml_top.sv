// Pumlumon-DCLS top level

module pml_top
  import pml_pkg::*;
#(
    parameter int XLEN = 64,
    parameter int ISSUE = 2,
    parameter int READ_PORTS = 4,
    parameter int WINDOW = 8,
    parameter int CSR_SLOTS = 2,
    parameter int STATE_W = 1024,
    parameter int AXI_DATA_W = 128,
    parameter int COP_PORTS = 2,
    parameter int COP_REACH = 4,
    parameter int CHANNELS = 3,
    parameter int RETRY_LIMIT = 2,
    parameter int SAFE_TIMEOUT = 1024,
    localparam int AXI_STRB_W = AXI_DATA_W / 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // Mode inputs, sampled in core reset
    input logic [CHANNELS_MAX-1:0] i_mode_run,
    input logic [             1:0] i_mode_lead,

    // Primary channel: register file
    input  logic [     ISSUE-1:0]                 i_pri_rf_wr_valid,
    input  logic [     ISSUE-1:0][REG_ADDR_W-1:0] i_pri_rf_wr_addr,
    input  logic [     ISSUE-1:0][      XLEN-1:0] i_pri_rf_wr_data,
    input  logic [READ_PORTS-1:0][REG_ADDR_W-1:0] i_pri_rf_rd_addr,
    output logic [READ_PORTS-1:0][      XLEN-1:0] o_pri_rf_rd_data,

    // Primary channel: control registers
    input  logic                  i_pri_csr_wr_valid,
    output logic                  o_pri_csr_wr_ready,
    input  logic [CSR_ADDR_W-1:0] i_pri_csr_wr_addr,
    input  logic [      XLEN-1:0] i_pri_csr_wr_data,
    input  logic [CSR_ADDR_W-1:0] i_pri_csr_rd_addr,
    output logic [      XLEN-1:0] o_pri_csr_rd_data,

    // Primary channel: state list and core control
    input  logic [STATE_W-1:0] i_pri_state,
    output logic               o_pri_restore_valid,
    output logic [STATE_W-1:0] o_pri_restore_state,
    output logic               o_pri_rollback_valid,
    output logic [ DIST_W-1:0] o_pri_rollback_distance,
    output logic               o_pri_stall,

    // Primary channel: raw AXI4 manager
    input  logic                   i_pri_axi_awvalid,
    output logic                   o_pri_axi_awready,
    input  logic [   AXI_ID_W-1:0] i_pri_axi_awid,
    input  logic [ AXI_ADDR_W-1:0] i_pri_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] i_pri_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] i_pri_axi_awsize,
    input  logic [AXI_BURST_W-1:0] i_pri_axi_awburst,
    input  logic                   i_pri_axi_awlock,
    input  logic [AXI_CACHE_W-1:0] i_pri_axi_awcache,
    input  logic [ AXI_PROT_W-1:0] i_pri_axi_awprot,
    input  logic [  AXI_QOS_W-1:0] i_pri_axi_awqos,
    input  logic                   i_pri_axi_wvalid,
    output logic                   o_pri_axi_wready,
    input  logic [ AXI_DATA_W-1:0] i_pri_axi_wdata,
    input  logic [ AXI_STRB_W-1:0] i_pri_axi_wstrb,
    input  logic                   i_pri_axi_wlast,
    output logic                   o_pri_axi_bvalid,
    input  logic                   i_pri_axi_bready,
    output logic [   AXI_ID_W-1:0] o_pri_axi_bid,
    output logic [ AXI_RESP_W-1:0] o_pri_axi_bresp,
    input  logic                   i_pri_axi_arvalid,
    output logic                   o_pri_axi_arready,
    input  logic [   AXI_ID_W-1:0] i_pri_axi_arid,
    input  logic [ AXI_ADDR_W-1:0] i_pri_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] i_pri_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] i_pri_axi_arsize,
    input  logic [AXI_BURST_W-1:0] i_pri_axi_arburst,
    input  logic                   i_pri_axi_arlock,
    input  logic [AXI_CACHE_W-1:0] i_pri_axi_arcache,
    input  logic [ AXI_PROT_W-1:0] i_pri_axi_arprot,
    input  logic [  AXI_QOS_W-1:0] i_pri_axi_arqos,
    output logic                   o_pri_axi_rvalid,
    input  logic                   i_pri_axi_rready,
    output logic [   AXI_ID_W-1:0] o_pri_axi_rid,
    output logic [ AXI_DATA_W-1:0] o_pri_axi_rdata,
    output logic [ AXI_RESP_W-1:0] o_pri_axi_rresp,
    output logic                   o_pri_axi_rlast,

    // Primary channel: TCM read, interrupt and coprocessor
    input  logic                                 i_pri_tcm_req,
    input  logic [TCM_ADDR_W-1:0]                i_pri_tcm_addr,
    output logic [TCM_DATA_W-1:0]                o_pri_tcm_data,
    output logic                                 o_pri_tcm_poison,
    output logic                                 o_pri_irq_valid,
    output logic [  IRQ_ID_W-1:0]                o_pri_irq_id,
    input  logic                                 i_pri_irq_ack,
    input  logic [ COP_PORTS-1:0]                i_pri_cop_req_valid,
    output logic [ COP_PORTS-1:0]                o_pri_cop_req_ready,
    input  logic [ COP_PORTS-1:0][COP_REQ_W-1:0] i_pri_cop_req_data,
    output logic [ COP_PORTS-1:0]                o_pri_cop_rsp_valid,
    input  logic [ COP_PORTS-1:0]                i_pri_cop_rsp_ready,
    output logic [ COP_PORTS-1:0][COP_RSP_W-1:0] o_pri_cop_rsp_data,

    // Checker channel: register file
    input  logic [     ISSUE-1:0]                 i_chk_rf_wr_valid,
    input  logic [     ISSUE-1:0][REG_ADDR_W-1:0] i_chk_rf_wr_addr,
    input  logic [     ISSUE-1:0][      XLEN-1:0] i_chk_rf_wr_data,
    input  logic [READ_PORTS-1:0][REG_ADDR_W-1:0] i_chk_rf_rd_addr,
    output logic [READ_PORTS-1:0][      XLEN-1:0] o_chk_rf_rd_data,

    // Checker channel: control registers
    input  logic                  i_chk_csr_wr_valid,
    output logic                  o_chk_csr_wr_ready,
    input  logic [CSR_ADDR_W-1:0] i_chk_csr_wr_addr,
    input  logic [      XLEN-1:0] i_chk_csr_wr_data,
    input  logic [CSR_ADDR_W-1:0] i_chk_csr_rd_addr,
    output logic [      XLEN-1:0] o_chk_csr_rd_data,

    // Checker channel: state list and core control
    input  logic [STATE_W-1:0] i_chk_state,
    output logic               o_chk_restore_valid,
    output logic [STATE_W-1:0] o_chk_restore_state,
    output logic               o_chk_rollback_valid,
    output logic [ DIST_W-1:0] o_chk_rollback_distance,
    output logic               o_chk_stall,

    // Checker channel: raw AXI4 manager
    input  logic                   i_chk_axi_awvalid,
    output logic                   o_chk_axi_awready,
    input  logic [   AXI_ID_W-1:0] i_chk_axi_awid,
    input  logic [ AXI_ADDR_W-1:0] i_chk_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] i_chk_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] i_chk_axi_awsize,
    input  logic [AXI_BURST_W-1:0] i_chk_axi_awburst,
    input  logic                   i_chk_axi_awlock,
    input  logic [AXI_CACHE_W-1:0] i_chk_axi_awcache,
    input  logic [ AXI_PROT_W-1:0] i_chk_axi_awprot,
    input  logic [  AXI_QOS_W-1:0] i_chk_axi_awqos,
    input  logic                   i_chk_axi_wvalid,
    output logic                   o_chk_axi_wready,
    input  logic [ AXI_DATA_W-1:0] i_chk_axi_wdata,
    input  logic [ AXI_STRB_W-1:0] i_chk_axi_wstrb,
    input  logic                   i_chk_axi_wlast,
    output logic                   o_chk_axi_bvalid,
    input  logic                   i_chk_axi_bready,
    output logic [   AXI_ID_W-1:0] o_chk_axi_bid,
    output logic [ AXI_RESP_W-1:0] o_chk_axi_bresp,
    input  logic                   i_chk_axi_arvalid,
    output logic                   o_chk_axi_arready,
    input  logic [   AXI_ID_W-1:0] i_chk_axi_arid,
    input  logic [ AXI_ADDR_W-1:0] i_chk_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] i_chk_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] i_chk_axi_arsize,
    input  logic [AXI_BURST_W-1:0] i_chk_axi_arburst,
    input  logic                   i_chk_axi_arlock,
    input  logic [AXI_CACHE_W-1:0] i_chk_axi_arcache,
    input  logic [ AXI_PROT_W-1:0] i_chk_axi_arprot,
    input  logic [  AXI_QOS_W-1:0] i_chk_axi_arqos,
    output logic                   o_chk_axi_rvalid,
    input  logic                   i_chk_axi_rready,
    output logic [   AXI_ID_W-1:0] o_chk_axi_rid,
    output logic [ AXI_DATA_W-1:0] o_chk_axi_rdata,
    output logic [ AXI_RESP_W-1:0] o_chk_axi_rresp,
    output logic                   o_chk_axi_rlast,

    // Checker channel: TCM read, interrupt and coprocessor
    input  logic                                 i_chk_tcm_req,
    input  logic [TCM_ADDR_W-1:0]                i_chk_tcm_addr,
    output logic [TCM_DATA_W-1:0]                o_chk_tcm_data,
    output logic                                 o_chk_tcm_poison,
    output logic                                 o_chk_irq_valid,
    output logic [  IRQ_ID_W-1:0]                o_chk_irq_id,
    input  logic                                 i_chk_irq_ack,
    input  logic [ COP_PORTS-1:0]                i_chk_cop_req_valid,
    output logic [ COP_PORTS-1:0]                o_chk_cop_req_ready,
    input  logic [ COP_PORTS-1:0][COP_REQ_W-1:0] i_chk_cop_req_data,
    output logic [ COP_PORTS-1:0]                o_chk_cop_rsp_valid,
    input  logic [ COP_PORTS-1:0]                i_chk_cop_rsp_ready,
    output logic [ COP_PORTS-1:0][COP_RSP_W-1:0] o_chk_cop_rsp_data,

    // Third channel: register file
    input  logic [     ISSUE-1:0]                 i_third_rf_wr_valid,
    input  logic [     ISSUE-1:0][REG_ADDR_W-1:0] i_third_rf_wr_addr,
    input  logic [     ISSUE-1:0][      XLEN-1:0] i_third_rf_wr_data,
    input  logic [READ_PORTS-1:0][REG_ADDR_W-1:0] i_third_rf_rd_addr,
    output logic [READ_PORTS-1:0][      XLEN-1:0] o_third_rf_rd_data,

    // Third channel: control registers
    input  logic                  i_third_csr_wr_valid,
    output logic                  o_third_csr_wr_ready,
    input  logic [CSR_ADDR_W-1:0] i_third_csr_wr_addr,
    input  logic [      XLEN-1:0] i_third_csr_wr_data,
    input  logic [CSR_ADDR_W-1:0] i_third_csr_rd_addr,
    output logic [      XLEN-1:0] o_third_csr_rd_data,

    // Third channel: state list and core control
    input  logic [STATE_W-1:0] i_third_state,
    output logic               o_third_restore_valid,
    output logic [STATE_W-1:0] o_third_restore_state,
    output logic               o_third_rollback_valid,
    output logic [ DIST_W-1:0] o_third_rollback_distance,
    output logic               o_third_stall,

    // Third channel: raw AXI4 manager
    input  logic                   i_third_axi_awvalid,
    output logic                   o_third_axi_awready,
    input  logic [   AXI_ID_W-1:0] i_third_axi_awid,
    input  logic [ AXI_ADDR_W-1:0] i_third_axi_awaddr,
    input  logic [  AXI_LEN_W-1:0] i_third_axi_awlen,
    input  logic [ AXI_SIZE_W-1:0] i_third_axi_awsize,
    input  logic [AXI_BURST_W-1:0] i_third_axi_awburst,
    input  logic                   i_third_axi_awlock,
    input  logic [AXI_CACHE_W-1:0] i_third_axi_awcache,
    input  logic [ AXI_PROT_W-1:0] i_third_axi_awprot,
    input  logic [  AXI_QOS_W-1:0] i_third_axi_awqos,
    input  logic                   i_third_axi_wvalid,
    output logic                   o_third_axi_wready,
    input  logic [ AXI_DATA_W-1:0] i_third_axi_wdata,
    input  logic [ AXI_STRB_W-1:0] i_third_axi_wstrb,
    input  logic                   i_third_axi_wlast,
    output logic                   o_third_axi_bvalid,
    input  logic                   i_third_axi_bready,
    output logic [   AXI_ID_W-1:0] o_third_axi_bid,
    output logic [ AXI_RESP_W-1:0] o_third_axi_bresp,
    input  logic                   i_third_axi_arvalid,
    output logic                   o_third_axi_arready,
    input  logic [   AXI_ID_W-1:0] i_third_axi_arid,
    input  logic [ AXI_ADDR_W-1:0] i_third_axi_araddr,
    input  logic [  AXI_LEN_W-1:0] i_third_axi_arlen,
    input  logic [ AXI_SIZE_W-1:0] i_third_axi_arsize,
    input  logic [AXI_BURST_W-1:0] i_third_axi_arburst,
    input  logic                   i_third_axi_arlock,
    input  logic [AXI_CACHE_W-1:0] i_third_axi_arcache,
    input  logic [ AXI_PROT_W-1:0] i_third_axi_arprot,
    input  logic [  AXI_QOS_W-1:0] i_third_axi_arqos,
    output logic                   o_third_axi_rvalid,
    input  logic                   i_third_axi_rready,
    output logic [   AXI_ID_W-1:0] o_third_axi_rid,
    output logic [ AXI_DATA_W-1:0] o_third_axi_rdata,
    output logic [ AXI_RESP_W-1:0] o_third_axi_rresp,
    output logic                   o_third_axi_rlast,

    // Third channel: TCM read, interrupt and coprocessor
    input  logic                                 i_third_tcm_req,
    input  logic [TCM_ADDR_W-1:0]                i_third_tcm_addr,
    output logic [TCM_DATA_W-1:0]                o_third_tcm_data,
    output logic                                 o_third_tcm_poison,
    output logic                                 o_third_irq_valid,
    output logic [  IRQ_ID_W-1:0]                o_third_irq_id,
    input  logic                                 i_third_irq_ack,
    input  logic [ COP_PORTS-1:0]                i_third_cop_req_valid,
    output logic [ COP_PORTS-1:0]                o_third_cop_req_ready,
    input  logic [ COP_PORTS-1:0][COP_REQ_W-1:0] i_third_cop_req_data,
    output logic [ COP_PORTS-1:0]                o_third_cop_rsp_valid,
    input  logic [ COP_PORTS-1:0]                i_third_cop_rsp_ready,
    output logic [ COP_PORTS-1:0][COP_RSP_W-1:0] o_third_cop_rsp_data,

    // AXI4 egress manager
    output logic                   o_m_axi_awvalid,
    input  logic                   i_m_axi_awready,
    output logic [   AXI_ID_W-1:0] o_m_axi_awid,
    output logic [ AXI_ADDR_W-1:0] o_m_axi_awaddr,
    output logic [  AXI_LEN_W-1:0] o_m_axi_awlen,
    output logic [ AXI_SIZE_W-1:0] o_m_axi_awsize,
    output logic [AXI_BURST_W-1:0] o_m_axi_awburst,
    output logic                   o_m_axi_awlock,
    output logic [AXI_CACHE_W-1:0] o_m_axi_awcache,
    output logic [ AXI_PROT_W-1:0] o_m_axi_awprot,
    output logic [  AXI_QOS_W-1:0] o_m_axi_awqos,
    output logic                   o_m_axi_wvalid,
    input  logic                   i_m_axi_wready,
    output logic [ AXI_DATA_W-1:0] o_m_axi_wdata,
    output logic [ AXI_STRB_W-1:0] o_m_axi_wstrb,
    output logic                   o_m_axi_wlast,
    input  logic                   i_m_axi_bvalid,
    output logic                   o_m_axi_bready,
    input  logic [   AXI_ID_W-1:0] i_m_axi_bid,
    input  logic [ AXI_RESP_W-1:0] i_m_axi_bresp,
    output logic                   o_m_axi_arvalid,
    input  logic                   i_m_axi_arready,
    output logic [   AXI_ID_W-1:0] o_m_axi_arid,
    output logic [ AXI_ADDR_W-1:0] o_m_axi_araddr,
    output logic [  AXI_LEN_W-1:0] o_m_axi_arlen,
    output logic [ AXI_SIZE_W-1:0] o_m_axi_arsize,
    output logic [AXI_BURST_W-1:0] o_m_axi_arburst,
    output logic                   o_m_axi_arlock,
    output logic [AXI_CACHE_W-1:0] o_m_axi_arcache,
    output logic [ AXI_PROT_W-1:0] o_m_axi_arprot,
    output logic [  AXI_QOS_W-1:0] o_m_axi_arqos,
    input  logic                   i_m_axi_rvalid,
    output logic                   o_m_axi_rready,
    input  logic [   AXI_ID_W-1:0] i_m_axi_rid,
    input  logic [ AXI_DATA_W-1:0] i_m_axi_rdata,
    input  logic [ AXI_RESP_W-1:0] i_m_axi_rresp,
    input  logic                   i_m_axi_rlast,

    // TCM
    output logic                  o_tcm_req,
    output logic [TCM_ADDR_W-1:0] o_tcm_addr,
    input  logic [TCM_CODE_W-1:0] i_tcm_rdata,

    // Interrupt ingress
    input  logic                i_irq_valid,
    output logic                o_irq_ready,
    input  logic [IRQ_ID_W-1:0] i_irq_id,

    // Coprocessor ports, each in its own clock domain
    input  logic [COP_PORTS-1:0]                i_cop_clk,
    input  logic [COP_PORTS-1:0]                i_cop_rst_n,
    output logic [COP_PORTS-1:0]                o_cop_req_valid,
    input  logic [COP_PORTS-1:0]                i_cop_req_ready,
    output logic [COP_PORTS-1:0][COP_REQ_W-1:0] o_cop_req_data,
    input  logic [COP_PORTS-1:0]                i_cop_rsp_valid,
    output logic [COP_PORTS-1:0]                o_cop_rsp_ready,
    input  logic [COP_PORTS-1:0][COP_RSP_W-1:0] i_cop_rsp_data,
    output logic [COP_PORTS-1:0]                o_cop_rollback_valid,
    output logic [COP_PORTS-1:0][   DIST_W-1:0] o_cop_rollback_distance,
    input  logic [COP_PORTS-1:0]                i_cop_rollback_valid,
    input  logic [COP_PORTS-1:0][   DIST_W-1:0] i_cop_rollback_distance,

    // APB4 completer
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_STRB_W-1:0] i_apb_pstrb,
    input  logic [           2:0] i_apb_pprot,
    output logic                  o_apb_pready,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pslverr,

    // Interrupt and escalation outputs
    output logic o_irq,
    output logic o_safe_state_req,

    // Escalation record
    output logic [      2:0] o_escalate_cause,
    output logic [SIG_W-1:0] o_escalate_signature,
    output logic [      2:0] o_escalate_suspect,
    output logic             o_escalate_permanent,

    // Degradation record
    output logic [      1:0] o_degrade_channel,
    output logic [      2:0] o_degrade_cause,
    output logic [SIG_W-1:0] o_degrade_signature
);

  localparam int SKEW_W = skew_w(AXI_DATA_W, COP_PORTS);
  localparam int R_WORD_W = r_word_w(AXI_DATA_W);
  localparam int RFW_W = rf_write_group_w(ISSUE, XLEN);
  localparam int CSRW_W = csr_write_group_w(XLEN);
  localparam int AXI_W = axi_group_w(AXI_DATA_W);
  localparam int COP_W = cop_group_w(COP_PORTS);
  localparam int RA_W = read_addr_group_w(READ_PORTS);

  // Physical channels
  localparam int PRI = 0;
  localparam int CHK = 1;
  localparam int THIRD = 2;

  if (CHANNELS < 2 || CHANNELS > CHANNELS_MAX) begin : g_channels_check
    $error("CHANNELS must be 2 or 3");
  end

  // Core reset
  logic rst_n;

  pml_reset_sync u_reset_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_n)
  );

  // Release the coordinator and the ports one cycle after the other units
  // Every registered ready has then settled before cycle 0, so an access in
  // the first unstalled cycle is accepted. The late reset is a register of the
  // synchronized one, never a second synchronizer of the pin, so both leave
  // reset at edges one cycle apart. It asserts with the synchronized reset.
  logic late_release_r;
  logic late_rst_n;

  always_ff @(posedge i_clk) begin
    if (!rst_n) late_release_r <= 1'b0;
    else late_release_r <= 1'b1;
  end

  assign late_rst_n = late_release_r & rst_n;

  // Coordinator command, fence and records
  logic                                                    rollback_valid;
  logic        [           DIST_W-1:0]                     rollback_distance;
  logic                                                    coord_lead_stall;
  logic                                                    lead_stall;
  logic                                                    lead_restrobe;
  logic                                                    safe_state;
  logic                                                    safe_request;
  logic                                                    fence_valid;
  chan_e                                                   fence_channel;
  chan_e                                                   fence_target;
  logic                                                    degrade_valid;
  chan_e                                                   degrade_channel;
  escalate_e                                               degrade_cause;
  signature_t                                              degrade_signature;
  logic                                                    degraded;

  // Roles
  roles_t                                                  roles;
  logic                                                    voting;
  logic        [         CHANNELS-1:0][   SKEW_CODE_W-1:0] skew;
  logic        [         CHANNELS-1:0]                     fence;

  // Reports
  logic                                                    cmp_state_valid;
  logic                                                    cmp_output_valid;
  logic        [      GROUP_COUNT-1:0]                     cmp_groups;
  logic                                                    odd_valid;
  chan_e                                                   odd_channel;
  logic                                                    parity_tap1;
  logic                                                    parity_tap2;
  logic        [  PARITY_OPERANDS-1:0]                     parity_state;
  logic        [  PARITY_OPERANDS-1:0]                     parity_output;
  logic        [  PARITY_OPERANDS-1:0][   GROUP_COUNT-1:0] parity_groups;
  logic                                                    tree_fault;
  logic                                                    tcm_report_valid;
  logic        [            AGE_W-1:0]                     tcm_report_age;
  logic                                                    tcm_report_double;
  logic        [       TCM_ADDR_W-1:0]                     tcm_report_addr;
  logic        [      TCM_CHECK_W-1:0]                     tcm_report_syndrome;
  logic                                                    egress_idle;
  logic                                                    commit_uncorrectable;
  logic                                                    replay_uncorrectable;
  logic                                                    commit_corrected;
  logic                                                    replay_corrected;

  // Error management and registers
  logic                                                    escalate_valid;
  escalate_e                                               escalate_cause;
  escalate_e                                               record_cause;
  signature_t                                              escalate_signature;
  suspect_e                                                escalate_suspect;
  logic                                                    escalate_permanent;
  record_reg_t                                             log_record;
  logic        [          RETRY_W-1:0]                     retry_count;
  logic        [          RETRY_W-1:0]                     retry_limit;
  logic                                                    degrade_enable;
  logic        [        TIMEOUT_W-1:0]                     safe_timeout;
  logic        [         PERIOD_W-1:0]                     selftest_period;
  logic        [         PERIOD_W-1:0]                     selftest_last;
  logic        [ SCRUB_INTERVAL_W-1:0]                     scrub_interval;
  logic                                                    cmp_selftest_valid;
  logic        [                  1:0]                     cmp_selftest_tree;
  group_e                                                  cmp_selftest_group;
  logic                                                    cmp_selftest_done;
  logic                                                    cmp_selftest_pass;
  logic                                                    tcm_selftest_valid;
  logic        [       TCM_CODE_W-1:0]                     tcm_selftest_flip;
  logic                                                    tcm_selftest_done;
  logic                                                    tcm_selftest_pass;
  logic        [COUNT_INDEX_COUNT-1:0][ ERROR_COUNT_W-1:0] error_count;
  logic        [      LOG_INDEX_W-1:0]                     log_index;
  log_entry_t                                              log_entry;
  logic        [        LOG_INDEX_W:0]                     log_fill;
  logic        [      LOG_INDEX_W-1:0]                     log_head;
  logic        [    COUNT_CLEAR_W-1:0]                     count_clear;
  logic                                                    log_read;
  logic        [        LOG_DEPTH-1:0]                     log_unread;
  logic        [    ERROR_COUNT_W-1:0]                     log_lost;
  logic                                                    event_rollback;
  logic                                                    event_escalate;
  logic                                                    event_latent;
  logic                                                    event_degrade;

  // Presentations to the lead before the role selects
  logic                                                    commit_awready;
  logic                                                    commit_wready;
  logic                                                    commit_arready;
  logic                                                    replay_bvalid;
  logic                                                    replay_rvalid;
  logic                                                    replay_irq_valid;
  logic        [         AXI_ID_W-1:0]                     replay_bid;
  logic        [       AXI_RESP_W-1:0]                     replay_bresp;
  logic        [         AXI_ID_W-1:0]                     replay_rid;
  logic        [       AXI_DATA_W-1:0]                     replay_rdata;
  logic        [       AXI_RESP_W-1:0]                     replay_rresp;
  logic                                                    replay_rlast;
  logic        [         IRQ_ID_W-1:0]                     replay_irq_id;
  logic        [         R_WORD_W-1:0]                     replay_r_word;
  logic        [         B_WORD_W-1:0]                     replay_b_word;
  logic        [       IRQ_WORD_W-1:0]                     replay_irq_word;
  logic        [       TCM_DATA_W-1:0]                     tcm_pri_data;
  logic                                                    tcm_pri_poison;
  logic        [       TCM_CODE_W-1:0]                     tcm_skew_code;
  logic                                                    tcm_skew_held;
  logic        [     TCM_POISON_W-1:0]                     tcm_skew_poison;
  logic                                                    tcm_held_corrected;
  logic                                                    tcm_held_fault;
  logic                                                    tcm_check_single;

  // Coprocessor presentations to the lead
  logic        [        COP_PORTS-1:0]                     link_valid;
  logic        [        COP_PORTS-1:0][         AGE_W-1:0] link_age;
  logic        [        COP_PORTS-1:0]                     link_req_ready;
  logic        [        COP_PORTS-1:0]                     link_rsp_valid;
  logic        [        COP_PORTS-1:0][     COP_RSP_W-1:0] link_rsp_data;
  logic        [        COP_PORTS-1:0][COP_RSP_CODE_W-1:0] link_rsp_word;
  logic        [        COP_PORTS-1:0]                     link_up_unused;
  logic        [        COP_PORTS-1:0]                     link_data_fault;
  logic        [        COP_PORTS-1:0]                     link_cut_wait;
  logic        [        COP_PORTS-1:0]                     link_rsp_corrected;

  // Skew line
  logic        [           SKEW_W-1:0]                     lead_inputs;
  logic        [           SKEW_W-1:0]                     tap1;
  logic        [           SKEW_W-1:0]                     tap2;

  // Hold every SoC-side valid and ready low until cycle 0
  // The units clear their registers one edge after the synchronized reset
  // falls, so the reset itself gates the ports in that first cycle, and the
  // late release covers the settling cycle before cycle 0.
  logic                                                    tcm_req;
  logic                                                    egress_awvalid;
  logic                                                    egress_wvalid;
  logic                                                    egress_arvalid;
  logic                                                    replay_m_rready;
  logic                                                    replay_m_bready;
  logic                                                    replay_irq_ready;
  logic                                                    regs_pready;
  logic                                                    regs_pslverr;

  assign o_tcm_req = tcm_req & late_rst_n;
  assign o_m_axi_awvalid = egress_awvalid & late_rst_n;
  assign o_m_axi_wvalid = egress_wvalid & late_rst_n;
  assign o_m_axi_arvalid = egress_arvalid & late_rst_n;
  assign o_m_axi_rready = replay_m_rready & late_rst_n;
  assign o_m_axi_bready = replay_m_bready & late_rst_n;
  assign o_irq_ready = replay_irq_ready & late_rst_n;
  assign o_apb_pready = regs_pready;
  assign o_apb_pslverr = regs_pslverr;

  // Requests and covered-state reports of each channel
  typedef struct packed {
    logic                                awvalid;
    logic [AXI_ID_W-1:0]                 awid;
    logic [AXI_ADDR_W-1:0]               awaddr;
    logic [AXI_LEN_W-1:0]                awlen;
    logic [AXI_SIZE_W-1:0]               awsize;
    logic [AXI_BURST_W-1:0]              awburst;
    logic                                awlock;
    logic [AXI_CACHE_W-1:0]              awcache;
    logic [AXI_PROT_W-1:0]               awprot;
    logic [AXI_QOS_W-1:0]                awqos;
    logic                                wvalid;
    logic [AXI_DATA_W-1:0]               wdata;
    logic [AXI_STRB_W-1:0]               wstrb;
    logic                                wlast;
    logic                                bready;
    logic                                arvalid;
    logic [AXI_ID_W-1:0]                 arid;
    logic [AXI_ADDR_W-1:0]               araddr;
    logic [AXI_LEN_W-1:0]                arlen;
    logic [AXI_SIZE_W-1:0]               arsize;
    logic [AXI_BURST_W-1:0]              arburst;
    logic                                arlock;
    logic [AXI_CACHE_W-1:0]              arcache;
    logic [AXI_PROT_W-1:0]               arprot;
    logic [AXI_QOS_W-1:0]                arqos;
    logic                                rready;
    logic                                tcm_req;
    logic [TCM_ADDR_W-1:0]               tcm_addr;
    logic                                irq_ack;
    logic [COP_PORTS-1:0]                cop_req_valid;
    logic [COP_PORTS-1:0][COP_REQ_W-1:0] cop_req_data;
    logic [COP_PORTS-1:0]                cop_rsp_ready;
  } request_t;

  typedef struct packed {
    logic                     csr_overflow;
    logic                     store_report;
    logic                     store_tag_report;
    logic                     store_corrected;
    logic                     store_double;
    store_e                   store_where;
    logic [SCRUB_INDEX_W-1:0] scrub_index;
    logic [SCRUB_SWEEP_W-1:0] scrub_sweeps;
    logic                     restore_fail;
    logic                     repair_written;
    signature_t               store_signature;
  } report_t;

  // Mark the request valids, which the lead raises only while unstalled
  localparam request_t REQUEST_VALIDS = '{
      awvalid: 1'b1,
      wvalid: 1'b1,
      arvalid: 1'b1,
      tcm_req: 1'b1,
      cop_req_valid: '1,
      default: '0
  };

  // Channel signals, by physical channel
  request_t   [CHANNELS-1:0]                                        request;
  request_t                                                         lead_request;
  report_t    [CHANNELS-1:0]                                        report;
  report_t    [CHANNELS-1:0]                                        report_live;
  report_t                                                          lead_report;
  logic       [CHANNELS-1:0]                                        restrobe;
  logic       [CHANNELS-1:0]                                        restrobe_live;
  logic       [CHANNELS-1:0][      STATE_W-1:0]                     state;
  logic       [CHANNELS-1:0]                                        chan_rollback_valid;
  logic       [CHANNELS-1:0][       DIST_W-1:0]                     chan_rollback_distance;
  logic       [CHANNELS-1:0]                                        stall;
  logic       [CHANNELS-1:0]                                        core_rollback_valid;
  logic       [CHANNELS-1:0]                                        chan_restore_valid;
  logic       [CHANNELS-1:0][      STATE_W-1:0]                     chan_restore_state;
  logic       [CHANNELS-1:0]                                        restore_valid;
  logic       [CHANNELS-1:0][      STATE_W-1:0]                     restore_state;
  logic       [CHANNELS-1:0]                                        chan_csr_wr_ready;

  // Covered-state checks of each channel
  logic       [CHANNELS-1:0]                                        csr_overflow;
  logic       [CHANNELS-1:0]                                        store_report;
  logic       [CHANNELS-1:0]                                        store_tag_report;
  logic       [CHANNELS-1:0]                                        store_corrected;
  logic       [CHANNELS-1:0]                                        store_double;
  store_e     [CHANNELS-1:0]                                        store_where;
  logic       [CHANNELS-1:0][SCRUB_INDEX_W-1:0]                     scrub_index;
  logic       [CHANNELS-1:0][SCRUB_SWEEP_W-1:0]                     scrub_sweeps;
  logic       [CHANNELS-1:0]                                        restore_fail;
  logic       [CHANNELS-1:0]                                        repair_written;
  signature_t [CHANNELS-1:0]                                        store_signature;

  // The same after the fence, by physical channel
  logic       [CHANNELS-1:0]                                        live_overflow;
  logic       [CHANNELS-1:0]                                        live_store_report;
  logic       [CHANNELS-1:0]                                        live_store_tag;
  logic       [CHANNELS-1:0]                                        live_store_corrected;
  logic       [CHANNELS-1:0]                                        live_store_double;
  store_e     [CHANNELS-1:0]                                        live_store_where;
  logic       [CHANNELS-1:0]                                        live_restore_fail;
  logic       [CHANNELS-1:0]                                        live_repair_written;
  signature_t [CHANNELS-1:0]                                        live_store_signature;

  // Presentations to each channel
  logic       [CHANNELS-1:0]                                        csr_wr_ready;
  logic       [CHANNELS-1:0]                                        axi_awready;
  logic       [CHANNELS-1:0]                                        axi_wready;
  logic       [CHANNELS-1:0]                                        axi_arready;
  logic       [CHANNELS-1:0]                                        axi_bvalid;
  logic       [CHANNELS-1:0][     AXI_ID_W-1:0]                     axi_bid;
  logic       [CHANNELS-1:0][   AXI_RESP_W-1:0]                     axi_bresp;
  logic       [CHANNELS-1:0]                                        axi_rvalid;
  logic       [CHANNELS-1:0][     AXI_ID_W-1:0]                     axi_rid;
  logic       [CHANNELS-1:0][   AXI_DATA_W-1:0]                     axi_rdata;
  logic       [CHANNELS-1:0][   AXI_RESP_W-1:0]                     axi_rresp;
  logic       [CHANNELS-1:0]                                        axi_rlast;
  logic       [CHANNELS-1:0][   TCM_DATA_W-1:0]                     tcm_data;
  logic       [CHANNELS-1:0]                                        tcm_poison;
  logic       [CHANNELS-1:0]                                        irq_valid;
  logic       [CHANNELS-1:0][     IRQ_ID_W-1:0]                     irq_id;
  logic       [CHANNELS-1:0][    COP_PORTS-1:0]                     cop_req_ready;
  logic       [CHANNELS-1:0][    COP_PORTS-1:0]                     cop_rsp_valid;
  logic       [CHANNELS-1:0][    COP_PORTS-1:0][     COP_RSP_W-1:0] cop_rsp_data;

  // Skew-line codewords for each channel's own decoders, and its decoded copies
  logic       [CHANNELS-1:0][     R_WORD_W-1:0]                     present_r_word;
  logic       [CHANNELS-1:0][     B_WORD_W-1:0]                     present_b_word;
  logic       [CHANNELS-1:0][   IRQ_WORD_W-1:0]                     present_irq_word;
  logic       [CHANNELS-1:0][    COP_PORTS-1:0][COP_RSP_CODE_W-1:0] present_cop_rsp_word;
  logic       [CHANNELS-1:0][   TCM_CODE_W-1:0]                     present_tcm_code;
  logic       [CHANNELS-1:0]                                        present_tcm_held;
  logic       [CHANNELS-1:0][ TCM_POISON_W-1:0]                     present_tcm_poison;
  logic       [CHANNELS-1:0][     AXI_ID_W-1:0]                     present_rid;
  logic       [CHANNELS-1:0][   AXI_DATA_W-1:0]                     present_rdata;
  logic       [CHANNELS-1:0][   AXI_RESP_W-1:0]                     present_rresp;
  logic       [CHANNELS-1:0]                                        present_rlast;
  logic       [CHANNELS-1:0][     AXI_ID_W-1:0]                     present_bid;
  logic       [CHANNELS-1:0][   AXI_RESP_W-1:0]                     present_bresp;
  logic       [CHANNELS-1:0][     IRQ_ID_W-1:0]                     present_irq_id;
  logic       [CHANNELS-1:0][   TCM_DATA_W-1:0]                     present_tcm_data;
  logic       [CHANNELS-1:0]                                        present_tcm_poison_flag;
  logic       [CHANNELS-1:0][    COP_PORTS-1:0][     COP_RSP_W-1:0] present_cop_rsp_data;

  // Comparator groups and their parity
  logic       [CHANNELS-1:0][        RFW_W-1:0]                     rf_write;
  logic       [CHANNELS-1:0][       CSRW_W-1:0]                     csr_write;
  logic       [CHANNELS-1:0][        AXI_W-1:0]                     axi;
  logic       [CHANNELS-1:0][  TCM_GROUP_W-1:0]                     tcm;
  logic       [CHANNELS-1:0][  IRQ_GROUP_W-1:0]                     irq;
  logic       [CHANNELS-1:0][        COP_W-1:0]                     cop;
  logic       [CHANNELS-1:0][         RA_W-1:0]                     read_addr;
  logic       [CHANNELS-1:0][  GROUP_COUNT-1:0]                     parity;

  // Gather the requests and reports of each channel
  for (genvar c = 0; c < CHANNELS; c++) begin : g_report
    assign report[c] = '{
            csr_overflow: csr_overflow[c],
            store_report: store_report[c],
            store_tag_report: store_tag_report[c],
            store_corrected: store_corrected[c],
            store_double: store_double[c],
            store_where: store_where[c],
            scrub_index: scrub_index[c],
            scrub_sweeps: scrub_sweeps[c],
            restore_fail: restore_fail[c],
            repair_written: repair_written[c],
            store_signature: store_signature[c]
        };

    assign live_overflow[c] = report_live[c].csr_overflow;
    assign live_store_report[c] = report_live[c].store_report;
    assign live_store_tag[c] = report_live[c].store_tag_report;
    assign live_store_corrected[c] = report_live[c].store_corrected;
    assign live_store_double[c] = report_live[c].store_double;
    assign live_store_where[c] = report_live[c].store_where;
    assign live_restore_fail[c] = report_live[c].restore_fail;
    assign live_repair_written[c] = report_live[c].repair_written;
    assign live_store_signature[c] = report_live[c].store_signature;
  end

  // Connect the primary's ports
  assign request[PRI] = '{
          awvalid: i_pri_axi_awvalid,
          awid: i_pri_axi_awid,
          awaddr: i_pri_axi_awaddr,
          awlen: i_pri_axi_awlen,
          awsize: i_pri_axi_awsize,
          awburst: i_pri_axi_awburst,
          awlock: i_pri_axi_awlock,
          awcache: i_pri_axi_awcache,
          awprot: i_pri_axi_awprot,
          awqos: i_pri_axi_awqos,
          wvalid: i_pri_axi_wvalid,
          wdata: i_pri_axi_wdata,
          wstrb: i_pri_axi_wstrb,
          wlast: i_pri_axi_wlast,
          bready: i_pri_axi_bready,
          arvalid: i_pri_axi_arvalid,
          arid: i_pri_axi_arid,
          araddr: i_pri_axi_araddr,
          arlen: i_pri_axi_arlen,
          arsize: i_pri_axi_arsize,
          arburst: i_pri_axi_arburst,
          arlock: i_pri_axi_arlock,
          arcache: i_pri_axi_arcache,
          arprot: i_pri_axi_arprot,
          arqos: i_pri_axi_arqos,
          rready: i_pri_axi_rready,
          tcm_req: i_pri_tcm_req,
          tcm_addr: i_pri_tcm_addr,
          irq_ack: i_pri_irq_ack,
          cop_req_valid: i_pri_cop_req_valid,
          cop_req_data: i_pri_cop_req_data,
          cop_rsp_ready: i_pri_cop_rsp_ready
      };
  assign state[PRI] = i_pri_state;

  assign o_pri_restore_valid = restore_valid[PRI];
  assign o_pri_restore_state = restore_state[PRI];
  assign o_pri_rollback_valid = core_rollback_valid[PRI];
  assign o_pri_rollback_distance = chan_rollback_distance[PRI];
  assign o_pri_stall = stall[PRI];
  assign o_pri_csr_wr_ready = csr_wr_ready[PRI];
  assign o_pri_axi_awready = axi_awready[PRI];
  assign o_pri_axi_wready = axi_wready[PRI];
  assign o_pri_axi_arready = axi_arready[PRI];
  assign o_pri_axi_bvalid = axi_bvalid[PRI];
  assign o_pri_axi_bid = axi_bid[PRI];
  assign o_pri_axi_bresp = axi_bresp[PRI];
  assign o_pri_axi_rvalid = axi_rvalid[PRI];
  assign o_pri_axi_rid = axi_rid[PRI];
  assign o_pri_axi_rdata = axi_rdata[PRI];
  assign o_pri_axi_rresp = axi_rresp[PRI];
  assign o_pri_axi_rlast = axi_rlast[PRI];
  assign o_pri_tcm_data = tcm_data[PRI];
  assign o_pri_tcm_poison = tcm_poison[PRI];
  assign o_pri_irq_valid = irq_valid[PRI];
  assign o_pri_irq_id = irq_id[PRI];
  assign o_pri_cop_req_ready = cop_req_ready[PRI];
  assign o_pri_cop_rsp_valid = cop_rsp_valid[PRI];
  assign o_pri_cop_rsp_data = cop_rsp_data[PRI];

  // Primary covered state
  pml_chan #(
      .XLEN      (XLEN),
      .ISSUE     (ISSUE),
      .READ_PORTS(READ_PORTS),
      .WINDOW    (WINDOW),
      .CSR_SLOTS (CSR_SLOTS),
      .STATE_W   (STATE_W),
      .CHANNEL   (PRI)
  ) u_pri_chan (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_fence            (fence[PRI]),
      .i_rollback_valid   (chan_rollback_valid[PRI]),
      .i_rollback_distance(chan_rollback_distance[PRI]),
      .i_hold             (stall[PRI]),
      .i_rf_wr_valid      (i_pri_rf_wr_valid),
      .i_rf_wr_addr       (i_pri_rf_wr_addr),
      .i_rf_wr_data       (i_pri_rf_wr_data),
      .i_rf_rd_addr       (i_pri_rf_rd_addr),
      .o_rf_rd_data       (o_pri_rf_rd_data),
      .i_csr_wr_valid     (i_pri_csr_wr_valid),
      .i_csr_wr_grant     (csr_wr_ready[PRI]),
      .o_csr_wr_ready     (chan_csr_wr_ready[PRI]),
      .i_csr_wr_addr      (i_pri_csr_wr_addr),
      .i_csr_wr_data      (i_pri_csr_wr_data),
      .i_csr_rd_addr      (i_pri_csr_rd_addr),
      .o_csr_rd_data      (o_pri_csr_rd_data),
      .i_state            (i_pri_state),
      .o_restore_valid    (chan_restore_valid[PRI]),
      .o_restore_state    (chan_restore_state[PRI]),
      .o_csr_overflow     (csr_overflow[PRI]),
      .i_scrub_interval   (scrub_interval),
      .o_scrub_index      (scrub_index[PRI]),
      .o_scrub_sweeps     (scrub_sweeps[PRI]),
      .o_store_report     (store_report[PRI]),
      .o_store_tag_report (store_tag_report[PRI]),
      .o_store_corrected  (store_corrected[PRI]),
      .o_store_double     (store_double[PRI]),
      .o_store_where      (store_where[PRI]),
      .o_restrobe         (restrobe[PRI]),
      .o_restore_fail     (restore_fail[PRI]),
      .o_repair_written   (repair_written[PRI]),
      .o_store_signature  (store_signature[PRI])
  );

  // Primary output bundle
  pml_bundle #(
      .STATE_W   (STATE_W),
      .XLEN      (XLEN),
      .ISSUE     (ISSUE),
      .READ_PORTS(READ_PORTS),
      .AXI_DATA_W(AXI_DATA_W),
      .COP_PORTS (COP_PORTS)
  ) u_pri_bundle (
      .i_state        (i_pri_state),
      .i_rf_wr_valid  (i_pri_rf_wr_valid),
      .i_rf_wr_addr   (i_pri_rf_wr_addr),
      .i_rf_wr_data   (i_pri_rf_wr_data),
      .i_rf_rd_addr   (i_pri_rf_rd_addr),
      .i_csr_wr_valid (i_pri_csr_wr_valid),
      .i_csr_wr_addr  (i_pri_csr_wr_addr),
      .i_csr_wr_data  (i_pri_csr_wr_data),
      .i_csr_rd_addr  (i_pri_csr_rd_addr),
      .i_axi_awvalid  (i_pri_axi_awvalid),
      .i_axi_awid     (i_pri_axi_awid),
      .i_axi_awaddr   (i_pri_axi_awaddr),
      .i_axi_awlen    (i_pri_axi_awlen),
      .i_axi_awsize   (i_pri_axi_awsize),
      .i_axi_awburst  (i_pri_axi_awburst),
      .i_axi_awlock   (i_pri_axi_awlock),
      .i_axi_awcache  (i_pri_axi_awcache),
      .i_axi_awprot   (i_pri_axi_awprot),
      .i_axi_awqos    (i_pri_axi_awqos),
      .i_axi_wvalid   (i_pri_axi_wvalid),
      .i_axi_wdata    (i_pri_axi_wdata),
      .i_axi_wstrb    (i_pri_axi_wstrb),
      .i_axi_wlast    (i_pri_axi_wlast),
      .i_axi_bready   (i_pri_axi_bready),
      .i_axi_arvalid  (i_pri_axi_arvalid),
      .i_axi_arid     (i_pri_axi_arid),
      .i_axi_araddr   (i_pri_axi_araddr),
      .i_axi_arlen    (i_pri_axi_arlen),
      .i_axi_arsize   (i_pri_axi_arsize),
      .i_axi_arburst  (i_pri_axi_arburst),
      .i_axi_arlock   (i_pri_axi_arlock),
      .i_axi_arcache  (i_pri_axi_arcache),
      .i_axi_arprot   (i_pri_axi_arprot),
      .i_axi_arqos    (i_pri_axi_arqos),
      .i_axi_rready   (i_pri_axi_rready),
      .i_tcm_req      (i_pri_tcm_req),
      .i_tcm_addr     (i_pri_tcm_addr),
      .i_irq_ack      (i_pri_irq_ack),
      .i_cop_req_valid(i_pri_cop_req_valid),
      .i_cop_req_data (i_pri_cop_req_data),
      .i_cop_rsp_ready(i_pri_cop_rsp_ready),
      .o_rf_write     (rf_write[PRI]),
      .o_csr_write    (csr_write[PRI]),
      .o_axi          (axi[PRI]),
      .o_tcm          (tcm[PRI]),
      .o_irq          (irq[PRI]),
      .o_cop          (cop[PRI]),
      .o_read_addr    (read_addr[PRI]),
      .o_parity       (parity[PRI])
  );

  // Primary decoders of its own skew-line copies
  pml_chk_present #(
      .AXI_DATA_W(AXI_DATA_W),
      .COP_PORTS (COP_PORTS)
  ) u_pri_present (
      .i_r_word      (present_r_word[PRI]),
      .i_b_word      (present_b_word[PRI]),
      .i_irq_word    (present_irq_word[PRI]),
      .i_cop_rsp_word(present_cop_rsp_word[PRI]),
      .i_tcm_code    (present_tcm_code[PRI]),
      .i_tcm_held    (present_tcm_held[PRI]),
      .i_tcm_poison  (present_tcm_poison[PRI]),
      .o_axi_rid     (present_rid[PRI]),
      .o_axi_rdata   (present_rdata[PRI]),
      .o_axi_rresp   (present_rresp[PRI]),
      .o_axi_rlast   (present_rlast[PRI]),
      .o_axi_bid     (present_bid[PRI]),
      .o_axi_bresp   (present_bresp[PRI]),
      .o_irq_id      (present_irq_id[PRI]),
      .o_tcm_data    (present_tcm_data[PRI]),
      .o_tcm_poison  (present_tcm_poison_flag[PRI]),
      .o_cop_rsp_data(present_cop_rsp_data[PRI])
  );

  // Connect the checker's ports
  assign request[CHK] = '{
          awvalid: i_chk_axi_awvalid,
          awid: i_chk_axi_awid,
          awaddr: i_chk_axi_awaddr,
          awlen: i_chk_axi_awlen,
          awsize: i_chk_axi_awsize,
          awburst: i_chk_axi_awburst,
          awlock: i_chk_axi_awlock,
          awcache: i_chk_axi_awcache,
          awprot: i_chk_axi_awprot,
          awqos: i_chk_axi_awqos,
          wvalid: i_chk_axi_wvalid,
          wdata: i_chk_axi_wdata,
          wstrb: i_chk_axi_wstrb,
          wlast: i_chk_axi_wlast,
          bready: i_chk_axi_bready,
          arvalid: i_chk_axi_arvalid,
          arid: i_chk_axi_arid,
          araddr: i_chk_axi_araddr,
          arlen: i_chk_axi_arlen,
          arsize: i_chk_axi_arsize,
          arburst: i_chk_axi_arburst,
          arlock: i_chk_axi_arlock,
          arcache: i_chk_axi_arcache,
          arprot: i_chk_axi_arprot,
          arqos: i_chk_axi_arqos,
          rready: i_chk_axi_rready,
          tcm_req: i_chk_tcm_req,
          tcm_addr: i_chk_tcm_addr,
          irq_ack: i_chk_irq_ack,
          cop_req_valid: i_chk_cop_req_valid,
          cop_req_data: i_chk_cop_req_data,
          cop_rsp_ready: i_chk_cop_rsp_ready
      };
  assign state[CHK] = i_chk_state;

  assign o_chk_restore_valid = restore_valid[CHK];
  assign o_chk_restore_state = restore_state[CHK];
  assign o_chk_rollback_valid = core_rollback_valid[CHK];
  assign o_chk_rollback_distance = chan_rollback_distance[CHK];
  assign o_chk_stall = stall[CHK];
  assign o_chk_csr_wr_ready = csr_wr_ready[CHK];
  assign o_chk_axi_awready = axi_awready[CHK];
  assign o_chk_axi_wready = axi_wready[CHK];
  assign o_chk_axi_arready = axi_arready[CHK];
  assign o_chk_axi_bvalid = axi_bvalid[CHK];
  assign o_chk_axi_bid = axi_bid[CHK];
  assign o_chk_axi_bresp = axi_bresp[CHK];
  assign o_chk_axi_rvalid = axi_rvalid[CHK];
  assign o_chk_axi_rid = axi_rid[CHK];
  assign o_chk_axi_rdata = axi_rdata[CHK];
  assign o_chk_axi_rresp = axi_rresp[CHK];
  assign o_chk_axi_rlast = axi_rlast[CHK];
  assign o_chk_tcm_data = tcm_data[CHK];
  assign o_chk_tcm_poison = tcm_poison[CHK];
  assign o_chk_irq_valid = irq_valid[CHK];
  assign o_chk_irq_id = irq_id[CHK];
  assign o_chk_cop_req_ready = cop_req_ready[CHK];
  assign o_chk_cop_rsp_valid = cop_rsp_valid[CHK];
  assign o_chk_cop_rsp_data = cop_rsp_data[CHK];

  // Checker covered state
  pml_chan #(
      .XLEN      (XLEN),
      .ISSUE     (ISSUE),
      .READ_PORTS(READ_PORTS),
      .WINDOW    (WINDOW),
      .CSR_SLOTS (CSR_SLOTS),
      .STATE_W   (STATE_W),
      .CHANNEL   (CHK)
  ) u_chk_chan (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_fence            (fence[CHK]),
      .i_rollback_valid   (chan_rollback_valid[CHK]),
      .i_rollback_distance(chan_rollback_distance[CHK]),
      .i_hold             (stall[CHK]),
      .i_rf_wr_valid      (i_chk_rf_wr_valid),
      .i_rf_wr_addr       (i_chk_rf_wr_addr),
      .i_rf_wr_data       (i_chk_rf_wr_data),
      .i_rf_rd_addr       (i_chk_rf_rd_addr),
      .o_rf_rd_data       (o_chk_rf_rd_data),
      .i_csr_wr_valid     (i_chk_csr_wr_valid),
      .i_csr_wr_grant     (csr_wr_ready[CHK]),
      .o_csr_wr_ready     (chan_csr_wr_ready[CHK]),
      .i_csr_wr_addr      (i_chk_csr_wr_addr),
      .i_csr_wr_data      (i_chk_csr_wr_data),
      .i_csr_rd_addr      (i_chk_csr_rd_addr),
      .o_csr_rd_data      (o_chk_csr_rd_data),
      .i_state            (i_chk_state),
      .o_restore_valid    (chan_restore_valid[CHK]),
      .o_restore_state    (chan_restore_state[CHK]),
      .o_csr_overflow     (csr_overflow[CHK]),
      .i_scrub_interval   (scrub_interval),
      .o_scrub_index      (scrub_index[CHK]),
      .o_scrub_sweeps     (scrub_sweeps[CHK]),
      .o_store_report     (store_report[CHK]),
      .o_store_tag_report (store_tag_report[CHK]),
      .o_store_corrected  (store_corrected[CHK]),
      .o_store_double     (store_double[CHK]),
      .o_store_where      (store_where[CHK]),
      .o_restrobe         (restrobe[CHK]),
      .o_restore_fail     (restore_fail[CHK]),
      .o_repair_written   (repair_written[CHK]),
      .o_store_signature  (store_signature[CHK])
  );

  // Checker output bundle
  pml_bundle #(
      .STATE_W   (STATE_W),
      .XLEN      (XLEN),
      .ISSUE     (ISSUE),
      .READ_PORTS(READ_PORTS),
      .AXI_DATA_W(AXI_DATA_W),
      .COP_PORTS (COP_PORTS)
  ) u_chk_bundle (
      .i_state        (i_chk_state),
      .i_rf_wr_valid  (i_chk_rf_wr_valid),
      .i_rf_wr_addr   (i_chk_rf_wr_addr),
      .i_rf_wr_data   (i_chk_rf_wr_data),
      .i_rf_rd_addr   (i_chk_rf_rd_addr),
      .i_csr_wr_valid (i_chk_csr_wr_valid),
      .i_csr_wr_addr  (i_chk_csr_wr_addr),
      .i_csr_wr_data  (i_chk_csr_wr_data),
      .i_csr_rd_addr  (i_chk_csr_rd_addr),
      .i_axi_awvalid  (i_chk_axi_awvalid),
      .i_axi_awid     (i_chk_axi_awid),
      .i_axi_awaddr   (i_chk_axi_awaddr),
      .i_axi_awlen    (i_chk_axi_awlen),
      .i_axi_awsize   (i_chk_axi_awsize),
      .i_axi_awburst  (i_chk_axi_awburst),
      .i_axi_awlock   (i_chk_axi_awlock),
      .i_axi_awcache  (i_chk_axi_awcache),
      .i_axi_awprot   (i_chk_axi_awprot),
      .i_axi_awqos    (i_chk_axi_awqos),
      .i_axi_wvalid   (i_chk_axi_wvalid),
      .i_axi_wdata    (i_chk_axi_wdata),
      .i_axi_wstrb    (i_chk_axi_wstrb),
      .i_axi_wlast    (i_chk_axi_wlast),
      .i_axi_bready   (i_chk_axi_bready),
      .i_axi_arvalid  (i_chk_axi_arvalid),
      .i_axi_arid     (i_chk_axi_arid),
      .i_axi_araddr   (i_chk_axi_araddr),
      .i_axi_arlen    (i_chk_axi_arlen),
      .i_axi_arsize   (i_chk_axi_arsize),
      .i_axi_arburst  (i_chk_axi_arburst),
      .i_axi_arlock   (i_chk_axi_arlock),
      .i_axi_arcache  (i_chk_axi_arcache),
      .i_axi_arprot   (i_chk_axi_arprot),
      .i_axi_arqos    (i_chk_axi_arqos),
      .i_axi_rready   (i_chk_axi_rready),
      .i_tcm_req      (i_chk_tcm_req),
      .i_tcm_addr     (i_chk_tcm_addr),
      .i_irq_ack      (i_chk_irq_ack),
      .i_cop_req_valid(i_chk_cop_req_valid),
      .i_cop_req_data (i_chk_cop_req_data),
      .i_cop_rsp_ready(i_chk_cop_rsp_ready),
      .o_rf_write     (rf_write[CHK]),
      .o_csr_write    (csr_write[CHK]),
      .o_axi          (axi[CHK]),
      .o_tcm          (tcm[CHK]),
      .o_irq          (irq[CHK]),
      .o_cop          (cop[CHK]),
      .o_read_addr    (read_addr[CHK]),
      .o_parity       (parity[CHK])
  );

  // Checker decoders of its own skew-line copies
  pml_chk_present #(
      .AXI_DATA_W(AXI_DATA_W),
      .COP_PORTS (COP_PORTS)
  ) u_chk_present (
      .i_r_word      (present_r_word[CHK]),
      .i_b_word      (present_b_word[CHK]),
      .i_irq_word    (present_irq_word[CHK]),
      .i_cop_rsp_word(present_cop_rsp_word[CHK]),
      .i_tcm_code    (present_tcm_code[CHK]),
      .i_tcm_held    (present_tcm_held[CHK]),
      .i_tcm_poison  (present_tcm_poison[CHK]),
      .o_axi_rid     (present_rid[CHK]),
      .o_axi_rdata   (present_rdata[CHK]),
      .o_axi_rresp   (present_rresp[CHK]),
      .o_axi_rlast   (present_rlast[CHK]),
      .o_axi_bid     (present_bid[CHK]),
      .o_axi_bresp   (present_bresp[CHK]),
      .o_irq_id      (present_irq_id[CHK]),
      .o_tcm_data    (present_tcm_data[CHK]),
      .o_tcm_poison  (present_tcm_poison_flag[CHK]),
      .o_cop_rsp_data(present_cop_rsp_data[CHK])
  );

  // Third channel, Large build only
  if (CHANNELS > 2) begin : g_third
    // Connect the third channel's ports
    assign request[THIRD] = '{
            awvalid: i_third_axi_awvalid,
            awid: i_third_axi_awid,
            awaddr: i_third_axi_awaddr,
            awlen: i_third_axi_awlen,
            awsize: i_third_axi_awsize,
            awburst: i_third_axi_awburst,
            awlock: i_third_axi_awlock,
            awcache: i_third_axi_awcache,
            awprot: i_third_axi_awprot,
            awqos: i_third_axi_awqos,
            wvalid: i_third_axi_wvalid,
            wdata: i_third_axi_wdata,
            wstrb: i_third_axi_wstrb,
            wlast: i_third_axi_wlast,
            bready: i_third_axi_bready,
            arvalid: i_third_axi_arvalid,
            arid: i_third_axi_arid,
            araddr: i_third_axi_araddr,
            arlen: i_third_axi_arlen,
            arsize: i_third_axi_arsize,
            arburst: i_third_axi_arburst,
            arlock: i_third_axi_arlock,
            arcache: i_third_axi_arcache,
            arprot: i_third_axi_arprot,
            arqos: i_third_axi_arqos,
            rready: i_third_axi_rready,
            tcm_req: i_third_tcm_req,
            tcm_addr: i_third_tcm_addr,
            irq_ack: i_third_irq_ack,
            cop_req_valid: i_third_cop_req_valid,
            cop_req_data: i_third_cop_req_data,
            cop_rsp_ready: i_third_cop_rsp_ready
        };
    assign state[THIRD] = i_third_state;

    assign o_third_restore_valid = restore_valid[THIRD];
    assign o_third_restore_state = restore_state[THIRD];
    assign o_third_rollback_valid = core_rollback_valid[THIRD];
    assign o_third_rollback_distance = chan_rollback_distance[THIRD];
    assign o_third_stall = stall[THIRD];
    assign o_third_csr_wr_ready = csr_wr_ready[THIRD];
    assign o_third_axi_awready = axi_awready[THIRD];
    assign o_third_axi_wready = axi_wready[THIRD];
    assign o_third_axi_arready = axi_arready[THIRD];
    assign o_third_axi_bvalid = axi_bvalid[THIRD];
    assign o_third_axi_bid = axi_bid[THIRD];
    assign o_third_axi_bresp = axi_bresp[THIRD];
    assign o_third_axi_rvalid = axi_rvalid[THIRD];
    assign o_third_axi_rid = axi_rid[THIRD];
    assign o_third_axi_rdata = axi_rdata[THIRD];
    assign o_third_axi_rresp = axi_rresp[THIRD];
    assign o_third_axi_rlast = axi_rlast[THIRD];
    assign o_third_tcm_data = tcm_data[THIRD];
    assign o_third_tcm_poison = tcm_poison[THIRD];
    assign o_third_irq_valid = irq_valid[THIRD];
    assign o_third_irq_id = irq_id[THIRD];
    assign o_third_cop_req_ready = cop_req_ready[THIRD];
    assign o_third_cop_rsp_valid = cop_rsp_valid[THIRD];
    assign o_third_cop_rsp_data = cop_rsp_data[THIRD];

    // Third channel covered state
    pml_chan #(
        .XLEN      (XLEN),
        .ISSUE     (ISSUE),
        .READ_PORTS(READ_PORTS),
        .WINDOW    (WINDOW),
        .CSR_SLOTS (CSR_SLOTS),
        .STATE_W   (STATE_W),
        .CHANNEL   (THIRD)
    ) u_third_chan (
        .i_clk              (i_clk),
        .i_rst_n            (rst_n),
        .i_fence            (fence[THIRD]),
        .i_rollback_valid   (chan_rollback_valid[THIRD]),
        .i_rollback_distance(chan_rollback_distance[THIRD]),
        .i_hold             (stall[THIRD]),
        .i_rf_wr_valid      (i_third_rf_wr_valid),
        .i_rf_wr_addr       (i_third_rf_wr_addr),
        .i_rf_wr_data       (i_third_rf_wr_data),
        .i_rf_rd_addr       (i_third_rf_rd_addr),
        .o_rf_rd_data       (o_third_rf_rd_data),
        .i_csr_wr_valid     (i_third_csr_wr_valid),
        .i_csr_wr_grant     (csr_wr_ready[THIRD]),
        .o_csr_wr_ready     (chan_csr_wr_ready[THIRD]),
        .i_csr_wr_addr      (i_third_csr_wr_addr),
        .i_csr_wr_data      (i_third_csr_wr_data),
        .i_csr_rd_addr      (i_third_csr_rd_addr),
        .o_csr_rd_data      (o_third_csr_rd_data),
        .i_state            (i_third_state),
        .o_restore_valid    (chan_restore_valid[THIRD]),
        .o_restore_state    (chan_restore_state[THIRD]),
        .o_csr_overflow     (csr_overflow[THIRD]),
        .i_scrub_interval   (scrub_interval),
        .o_scrub_index      (scrub_index[THIRD]),
        .o_scrub_sweeps     (scrub_sweeps[THIRD]),
        .o_store_report     (store_report[THIRD]),
        .o_store_tag_report (store_tag_report[THIRD]),
        .o_store_corrected  (store_corrected[THIRD]),
        .o_store_double     (store_double[THIRD]),
        .o_store_where      (store_where[THIRD]),
        .o_restrobe         (restrobe[THIRD]),
        .o_restore_fail     (restore_fail[THIRD]),
        .o_repair_written   (repair_written[THIRD]),
        .o_store_signature  (store_signature[THIRD])
    );

    // Third channel output bundle
    pml_bundle #(
        .STATE_W   (STATE_W),
        .XLEN      (XLEN),
        .ISSUE     (ISSUE),
        .READ_PORTS(READ_PORTS),
        .AXI_DATA_W(AXI_DATA_W),
        .COP_PORTS (COP_PORTS)
    ) u_third_bundle (
        .i_state        (i_third_state),
        .i_rf_wr_valid  (i_third_rf_wr_valid),
        .i_rf_wr_addr   (i_third_rf_wr_addr),
        .i_rf_wr_data   (i_third_rf_wr_data),
        .i_rf_rd_addr   (i_third_rf_rd_addr),
        .i_csr_wr_valid (i_third_csr_wr_valid),
        .i_csr_wr_addr  (i_third_csr_wr_addr),
        .i_csr_wr_data  (i_third_csr_wr_data),
        .i_csr_rd_addr  (i_third_csr_rd_addr),
        .i_axi_awvalid  (i_third_axi_awvalid),
        .i_axi_awid     (i_third_axi_awid),
        .i_axi_awaddr   (i_third_axi_awaddr),
        .i_axi_awlen    (i_third_axi_awlen),
        .i_axi_awsize   (i_third_axi_awsize),
        .i_axi_awburst  (i_third_axi_awburst),
        .i_axi_awlock   (i_third_axi_awlock),
        .i_axi_awcache  (i_third_axi_awcache),
        .i_axi_awprot   (i_third_axi_awprot),
        .i_axi_awqos    (i_third_axi_awqos),
        .i_axi_wvalid   (i_third_axi_wvalid),
        .i_axi_wdata    (i_third_axi_wdata),
        .i_axi_wstrb    (i_third_axi_wstrb),
        .i_axi_wlast    (i_third_axi_wlast),
        .i_axi_bready   (i_third_axi_bready),
        .i_axi_arvalid  (i_third_axi_arvalid),
        .i_axi_arid     (i_third_axi_arid),
        .i_axi_araddr   (i_third_axi_araddr),
        .i_axi_arlen    (i_third_axi_arlen),
        .i_axi_arsize   (i_third_axi_arsize),
        .i_axi_arburst  (i_third_axi_arburst),
        .i_axi_arlock   (i_third_axi_arlock),
        .i_axi_arcache  (i_third_axi_arcache),
        .i_axi_arprot   (i_third_axi_arprot),
        .i_axi_arqos    (i_third_axi_arqos),
        .i_axi_rready   (i_third_axi_rready),
        .i_tcm_req      (i_third_tcm_req),
        .i_tcm_addr     (i_third_tcm_addr),
        .i_irq_ack      (i_third_irq_ack),
        .i_cop_req_valid(i_third_cop_req_valid),
        .i_cop_req_data (i_third_cop_req_data),
        .i_cop_rsp_ready(i_third_cop_rsp_ready),
        .o_rf_write     (rf_write[THIRD]),
        .o_csr_write    (csr_write[THIRD]),
        .o_axi          (axi[THIRD]),
        .o_tcm          (tcm[THIRD]),
        .o_irq          (irq[THIRD]),
        .o_cop          (cop[THIRD]),
        .o_read_addr    (read_addr[THIRD]),
        .o_parity       (parity[THIRD])
    );

    // Third channel decoders of its own skew-line copies
    pml_chk_present #(
        .AXI_DATA_W(AXI_DATA_W),
        .COP_PORTS (COP_PORTS)
    ) u_third_present (
        .i_r_word      (present_r_word[THIRD]),
        .i_b_word      (present_b_word[THIRD]),
        .i_irq_word    (present_irq_word[THIRD]),
        .i_cop_rsp_word(present_cop_rsp_word[THIRD]),
        .i_tcm_code    (present_tcm_code[THIRD]),
        .i_tcm_held    (present_tcm_held[THIRD]),
        .i_tcm_poison  (present_tcm_poison[THIRD]),
        .o_axi_rid     (present_rid[THIRD]),
        .o_axi_rdata   (present_rdata[THIRD]),
        .o_axi_rresp   (present_rresp[THIRD]),
        .o_axi_rlast   (present_rlast[THIRD]),
        .o_axi_bid     (present_bid[THIRD]),
        .o_axi_bresp   (present_bresp[THIRD]),
        .o_irq_id      (present_irq_id[THIRD]),
        .o_tcm_data    (present_tcm_data[THIRD]),
        .o_tcm_poison  (present_tcm_poison_flag[THIRD]),
        .o_cop_rsp_data(present_cop_rsp_data[THIRD])
    );

  end else begin : g_no_third
    // Hold the third channel's outputs as a fenced channel's
    assign o_third_rf_rd_data = '0;
    assign o_third_csr_wr_ready = 1'b0;
    assign o_third_csr_rd_data = '0;
    assign o_third_restore_valid = 1'b0;
    assign o_third_restore_state = '0;
    assign o_third_rollback_valid = 1'b0;
    assign o_third_rollback_distance = '0;
    assign o_third_stall = 1'b1;
    assign o_third_axi_awready = 1'b0;
    assign o_third_axi_wready = 1'b0;
    assign o_third_axi_arready = 1'b0;
    assign o_third_axi_bvalid = 1'b0;
    assign o_third_axi_bid = '0;
    assign o_third_axi_bresp = '0;
    assign o_third_axi_rvalid = 1'b0;
    assign o_third_axi_rid = '0;
    assign o_third_axi_rdata = '0;
    assign o_third_axi_rresp = '0;
    assign o_third_axi_rlast = 1'b0;
    assign o_third_tcm_data = '0;
    assign o_third_tcm_poison = 1'b0;
    assign o_third_irq_valid = 1'b0;
    assign o_third_irq_id = '0;
    assign o_third_cop_req_ready = '0;
    assign o_third_cop_rsp_valid = '0;
    assign o_third_cop_rsp_data = '0;

    logic unused_third;
    assign unused_third = ^{
      i_third_rf_wr_valid,
      i_third_rf_wr_addr,
      i_third_rf_wr_data,
      i_third_rf_rd_addr,
      i_third_csr_wr_valid,
      i_third_csr_wr_addr,
      i_third_csr_wr_data,
      i_third_csr_rd_addr,
      i_third_state,
      i_third_axi_awvalid,
      i_third_axi_awid,
      i_third_axi_awaddr,
      i_third_axi_awlen,
      i_third_axi_awsize,
      i_third_axi_awburst,
      i_third_axi_awlock,
      i_third_axi_awcache,
      i_third_axi_awprot,
      i_third_axi_awqos,
      i_third_axi_wvalid,
      i_third_axi_wdata,
      i_third_axi_wstrb,
      i_third_axi_wlast,
      i_third_axi_bready,
      i_third_axi_arvalid,
      i_third_axi_arid,
      i_third_axi_araddr,
      i_third_axi_arlen,
      i_third_axi_arsize,
      i_third_axi_arburst,
      i_third_axi_arlock,
      i_third_axi_arcache,
      i_third_axi_arprot,
      i_third_axi_arqos,
      i_third_axi_rready,
      i_third_tcm_req,
      i_third_tcm_addr,
      i_third_irq_ack,
      i_third_cop_req_valid,
      i_third_cop_req_data,
      i_third_cop_rsp_ready
    };
  end

  // Mode register, roles, channel commands and presentations
  pml_roles #(
      .CHANNELS      (CHANNELS),
      .WINDOW        (WINDOW),
      .REQUEST_W     ($bits(request_t)),
      .REPORT_W      ($bits(report_t)),
      .STATE_W       (STATE_W),
      .AXI_DATA_W    (AXI_DATA_W),
      .COP_PORTS     (COP_PORTS),
      .REQUEST_VALIDS(REQUEST_VALIDS)
  ) u_roles (
      .i_clk                      (i_clk),
      .i_rst_n                    (rst_n),
      .i_late_rst_n               (late_rst_n),
      .i_mode_run                 (i_mode_run),
      .i_mode_lead                (i_mode_lead),
      .o_roles                    (roles),
      .o_voting                   (voting),
      .o_skew                     (skew),
      .o_fence                    (fence),
      .i_rollback_valid           (rollback_valid),
      .i_rollback_distance        (rollback_distance),
      .i_lead_stall               (coord_lead_stall),
      .i_safe_state               (safe_state),
      .i_fence_valid              (fence_valid),
      .i_fence_channel            (fence_target),
      .o_lead_stall               (lead_stall),
      .o_lead_restrobe            (lead_restrobe),
      .i_request                  (request),
      .o_lead_request             (lead_request),
      .i_report                   (report),
      .i_restrobe                 (restrobe),
      .o_report                   (report_live),
      .o_restrobe                 (restrobe_live),
      .o_lead_report              (lead_report),
      .o_rollback_valid           (chan_rollback_valid),
      .o_rollback_distance        (chan_rollback_distance),
      .o_stall                    (stall),
      .o_core_rollback_valid      (core_rollback_valid),
      .i_restore_valid            (chan_restore_valid),
      .i_restore_state            (chan_restore_state),
      .o_restore_valid            (restore_valid),
      .o_restore_state            (restore_state),
      .i_csr_wr_ready             (chan_csr_wr_ready),
      .i_axi_awready              (commit_awready),
      .i_axi_wready               (commit_wready),
      .i_axi_arready              (commit_arready),
      .i_axi_bvalid               (replay_bvalid),
      .i_axi_bid                  (replay_bid),
      .i_axi_bresp                (replay_bresp),
      .i_axi_b_word               (replay_b_word),
      .i_axi_rvalid               (replay_rvalid),
      .i_axi_rid                  (replay_rid),
      .i_axi_rdata                (replay_rdata),
      .i_axi_rresp                (replay_rresp),
      .i_axi_rlast                (replay_rlast),
      .i_axi_r_word               (replay_r_word),
      .i_tcm_data                 (tcm_pri_data),
      .i_tcm_poison               (tcm_pri_poison),
      .i_tcm_code                 (tcm_skew_code),
      .i_tcm_held                 (tcm_skew_held),
      .i_tcm_poison_copies        (tcm_skew_poison),
      .i_irq_valid                (replay_irq_valid),
      .i_irq_id                   (replay_irq_id),
      .i_irq_word                 (replay_irq_word),
      .i_cop_req_ready            (link_req_ready),
      .i_cop_rsp_valid            (link_rsp_valid),
      .i_cop_rsp_data             (link_rsp_data),
      .i_cop_rsp_word             (link_rsp_word),
      .o_skew_inputs              (lead_inputs),
      .i_tap1                     (tap1),
      .i_tap2                     (tap2),
      .o_present_r_word           (present_r_word),
      .o_present_b_word           (present_b_word),
      .o_present_irq_word         (present_irq_word),
      .o_present_cop_rsp_word     (present_cop_rsp_word),
      .o_present_tcm_code         (present_tcm_code),
      .o_present_tcm_held         (present_tcm_held),
      .o_present_tcm_poison_copies(present_tcm_poison),
      .i_present_axi_rid          (present_rid),
      .i_present_axi_rdata        (present_rdata),
      .i_present_axi_rresp        (present_rresp),
      .i_present_axi_rlast        (present_rlast),
      .i_present_axi_bid          (present_bid),
      .i_present_axi_bresp        (present_bresp),
      .i_present_irq_id           (present_irq_id),
      .i_present_tcm_data         (present_tcm_data),
      .i_present_tcm_poison       (present_tcm_poison_flag),
      .i_present_cop_rsp_data     (present_cop_rsp_data),
      .o_csr_wr_ready             (csr_wr_ready),
      .o_axi_awready              (axi_awready),
      .o_axi_wready               (axi_wready),
      .o_axi_arready              (axi_arready),
      .o_axi_bvalid               (axi_bvalid),
      .o_axi_bid                  (axi_bid),
      .o_axi_bresp                (axi_bresp),
      .o_axi_rvalid               (axi_rvalid),
      .o_axi_rid                  (axi_rid),
      .o_axi_rdata                (axi_rdata),
      .o_axi_rresp                (axi_rresp),
      .o_axi_rlast                (axi_rlast),
      .o_tcm_data                 (tcm_data),
      .o_tcm_poison               (tcm_poison),
      .o_irq_valid                (irq_valid),
      .o_irq_id                   (irq_id),
      .o_cop_req_ready            (cop_req_ready),
      .o_cop_rsp_valid            (cop_rsp_valid),
      .o_cop_rsp_data             (cop_rsp_data)
  );

  // Mark the codeword fields of the skew line
  // The fields follow the order in which u_roles packs them. Their check bits
  // and the comparator cover them end to end, so the skew line's own
  // assertion leaves them out and tests can upset them.
  localparam logic [SKEW_W-1:0] SKEW_CODEWORDS = {
    {5{1'b0}},
    {B_WORD_W{1'b1}},
    1'b0,
    {R_WORD_W{1'b1}},
    {(TCM_CODE_W + 1 + TCM_POISON_W) {1'b1}},
    1'b0,
    {IRQ_WORD_W{1'b1}},
    {(2 * COP_PORTS) {1'b0}},
    {(COP_PORTS * COP_RSP_CODE_W) {1'b1}}
  };

  // Skew line and voter
  pml_lockstep #(
      .CHANNELS      (CHANNELS),
      .STATE_W       (STATE_W),
      .AXI_DATA_W    (AXI_DATA_W),
      .COP_PORTS     (COP_PORTS),
      .SKEW_W        (SKEW_W),
      .SKEW_CODEWORDS(SKEW_CODEWORDS),
      .RFW_W         (RFW_W),
      .CSRW_W        (CSRW_W),
      .AXI_W         (AXI_W),
      .TCM_W         (TCM_GROUP_W),
      .IRQ_W         (IRQ_GROUP_W),
      .COP_W         (COP_W),
      .RA_W          (RA_W),
      .WINDOW        (WINDOW)
  ) u_lockstep (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_roles            (roles),
      .i_rollback_valid   (rollback_valid),
      .i_rollback_distance(rollback_distance),
      .i_valid            (~stall),
      .i_lead_inputs      (lead_inputs),
      .o_tap1             (tap1),
      .o_tap2             (tap2),
      .i_state            (state),
      .i_rf_write         (rf_write),
      .i_csr_write        (csr_write),
      .i_axi              (axi),
      .i_tcm              (tcm),
      .i_irq              (irq),
      .i_cop              (cop),
      .i_read_addr        (read_addr),
      .i_parity           (parity),
      .i_selftest_valid   (cmp_selftest_valid),
      .i_selftest_tree    (cmp_selftest_tree),
      .i_selftest_group   (cmp_selftest_group),
      .o_report_state     (cmp_state_valid),
      .o_report_output    (cmp_output_valid),
      .o_report_groups    (cmp_groups),
      .o_parity_tap1      (parity_tap1),
      .o_parity_tap2      (parity_tap2),
      .o_parity_state     (parity_state),
      .o_parity_output    (parity_output),
      .o_parity_groups    (parity_groups),
      .o_odd_valid        (odd_valid),
      .o_odd_channel      (odd_channel),
      .o_tree_fault       (tree_fault),
      .o_selftest_done    (cmp_selftest_done),
      .o_selftest_pass    (cmp_selftest_pass)
  );

  // TCM checker
  // The lead void after a lead fence is a lead cycle without work, which the
  // history skips as it skips a re-strobe.
  pml_tcm #(
      .WINDOW(WINDOW)
  ) u_tcm (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_rollback_valid   (rollback_valid),
      .i_rollback_distance(rollback_distance),
      .i_restrobe         (lead_restrobe),
      .i_pri_req          (lead_request.tcm_req),
      .i_pri_addr         (lead_request.tcm_addr),
      .o_tcm_req          (tcm_req),
      .o_tcm_addr         (o_tcm_addr),
      .i_tcm_rdata        (i_tcm_rdata),
      .o_pri_data         (tcm_pri_data),
      .o_pri_poison       (tcm_pri_poison),
      .o_skew_code        (tcm_skew_code),
      .o_skew_held        (tcm_skew_held),
      .o_skew_poison      (tcm_skew_poison),
      .o_held_corrected   (tcm_held_corrected),
      .o_held_fault       (tcm_held_fault),
      .o_check_single     (tcm_check_single),
      .o_report_valid     (tcm_report_valid),
      .o_report_age       (tcm_report_age),
      .o_report_double    (tcm_report_double),
      .o_report_addr      (tcm_report_addr),
      .o_report_syndrome  (tcm_report_syndrome),
      .i_selftest_valid   (tcm_selftest_valid),
      .i_selftest_flip    (tcm_selftest_flip),
      .o_selftest_done    (tcm_selftest_done),
      .o_selftest_pass    (tcm_selftest_pass)
  );

  // Operand parity of the output groups, in the cycle of the output report
  logic [PARITY_OPERANDS-1:0][GROUP_COUNT-1:1] parity_output_groups;

  for (genvar operand = 0; operand < PARITY_OPERANDS; operand++) begin : g_parity_output
    assign parity_output_groups[operand] = parity_groups[operand][GROUP_COUNT-1:1];
  end

  // Rollback coordinator
  pml_coord #(
      .CHANNELS    (CHANNELS),
      .WINDOW      (WINDOW),
      .LINK_PORTS  (COP_PORTS),
      .RETRY_LIMIT (RETRY_LIMIT),
      .SAFE_TIMEOUT(SAFE_TIMEOUT)
  ) u_coord (
      .i_clk(i_clk),
      .i_rst_n(late_rst_n),
      .i_cmp_state_valid(cmp_state_valid),
      .i_cmp_output_valid(cmp_output_valid),
      .i_cmp_groups(cmp_groups),
      .i_odd_valid(odd_valid),
      .i_odd_channel(odd_channel),
      .i_parity_tap1(parity_tap1),
      .i_parity_tap2(parity_tap2),
      .i_parity_state(parity_state),
      .i_parity_output(parity_output_groups),
      .i_tcm_valid(tcm_report_valid),
      .i_tcm_age(tcm_report_age),
      .i_tcm_addr(tcm_report_addr),
      .i_link_valid(link_valid),
      .i_link_age(link_age),
      .i_store_report(live_store_report),
      .i_store_tag(live_store_tag),
      .i_store_double(live_store_double),
      .i_store_where(live_store_where),
      .i_store_signature(live_store_signature),
      .i_repair_written(live_repair_written),
      .i_restore_fail(live_restore_fail),
      .i_restrobe(restrobe_live),
      .i_overflow(live_overflow),
      .i_data_fault        (commit_uncorrectable | replay_uncorrectable | tcm_held_fault | |link_data_fault),
      .i_skew(skew),
      .i_voting(voting),
      .i_lead_restrobe(lead_restrobe),
      .i_link_wait(|link_cut_wait),
      .i_retry_limit(retry_limit),
      .i_degrade_enable(degrade_enable),
      .i_safe_timeout(safe_timeout),
      .i_egress_idle(egress_idle),
      .o_rollback_valid(rollback_valid),
      .o_rollback_distance(rollback_distance),
      .o_lead_stall(coord_lead_stall),
      .o_fence_valid(fence_valid),
      .o_fence_channel(fence_channel),
      .o_fence_target(fence_target),
      .o_safe_state(safe_state),
      .o_safe_request(safe_request),
      .o_escalate_valid(escalate_valid),
      .o_escalate_cause(escalate_cause),
      .o_retry_count(retry_count),
      .o_record_cause(record_cause),
      .o_escalate_signature(escalate_signature),
      .o_escalate_suspect(escalate_suspect),
      .o_escalate_permanent(escalate_permanent),
      .o_degrade_valid(degrade_valid),
      .o_degrade_channel(degrade_channel),
      .o_degrade_cause(degrade_cause),
      .o_degrade_signature(degrade_signature),
      .o_degraded(degraded)
  );

  // Escalation and degradation records
  // The Small build never degrades, so its degradation record is tied to
  // zero and synthesis removes the coordinator's record registers.
  assign o_safe_state_req = safe_request;
  assign o_escalate_cause = record_cause;
  assign o_escalate_signature = escalate_signature;
  assign o_escalate_suspect = escalate_suspect;
  assign o_escalate_permanent = escalate_permanent;

  if (CHANNELS > 2) begin : g_degrade_record
    assign o_degrade_channel   = degrade_channel;
    assign o_degrade_cause     = degrade_cause;
    assign o_degrade_signature = degrade_signature;
  end else begin : g_no_degrade_record
    assign o_degrade_channel   = CHAN_NONE;
    assign o_degrade_cause     = ESC_NONE;
    assign o_degrade_signature = '0;
  end

  // Commit buffer and egress
  pml_commit #(
      .WINDOW    (WINDOW),
      .AXI_DATA_W(AXI_DATA_W)
  ) u_commit (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_rollback_valid   (rollback_valid),
      .i_rollback_distance(rollback_distance),
      .i_safe_state       (safe_state),
      .i_axi_awvalid      (lead_request.awvalid),
      .o_axi_awready      (commit_awready),
      .i_axi_awid         (lead_request.awid),
      .i_axi_awaddr       (lead_request.awaddr),
      .i_axi_awlen        (lead_request.awlen),
      .i_axi_awsize       (lead_request.awsize),
      .i_axi_awburst      (lead_request.awburst),
      .i_axi_awlock       (lead_request.awlock),
      .i_axi_awcache      (lead_request.awcache),
      .i_axi_awprot       (lead_request.awprot),
      .i_axi_awqos        (lead_request.awqos),
      .i_axi_wvalid       (lead_request.wvalid),
      .o_axi_wready       (commit_wready),
      .i_axi_wdata        (lead_request.wdata),
      .i_axi_wstrb        (lead_request.wstrb),
      .i_axi_wlast        (lead_request.wlast),
      .i_axi_arvalid      (lead_request.arvalid),
      .o_axi_arready      (commit_arready),
      .i_axi_arid         (lead_request.arid),
      .i_axi_araddr       (lead_request.araddr),
      .i_axi_arlen        (lead_request.arlen),
      .i_axi_arsize       (lead_request.arsize),
      .i_axi_arburst      (lead_request.arburst),
      .i_axi_arlock       (lead_request.arlock),
      .i_axi_arcache      (lead_request.arcache),
      .i_axi_arprot       (lead_request.arprot),
      .i_axi_arqos        (lead_request.arqos),
      .o_m_axi_awvalid    (egress_awvalid),
      .i_m_axi_awready    (i_m_axi_awready),
      .o_m_axi_awid       (o_m_axi_awid),
      .o_m_axi_awaddr     (o_m_axi_awaddr),
      .o_m_axi_awlen      (o_m_axi_awlen),
      .o_m_axi_awsize     (o_m_axi_awsize),
      .o_m_axi_awburst    (o_m_axi_awburst),
      .o_m_axi_awlock     (o_m_axi_awlock),
      .o_m_axi_awcache    (o_m_axi_awcache),
      .o_m_axi_awprot     (o_m_axi_awprot),
      .o_m_axi_awqos      (o_m_axi_awqos),
      .o_m_axi_wvalid     (egress_wvalid),
      .i_m_axi_wready     (i_m_axi_wready),
      .o_m_axi_wdata      (o_m_axi_wdata),
      .o_m_axi_wstrb      (o_m_axi_wstrb),
      .o_m_axi_wlast      (o_m_axi_wlast),
      .o_m_axi_arvalid    (egress_arvalid),
      .i_m_axi_arready    (i_m_axi_arready),
      .o_m_axi_arid       (o_m_axi_arid),
      .o_m_axi_araddr     (o_m_axi_araddr),
      .o_m_axi_arlen      (o_m_axi_arlen),
      .o_m_axi_arsize     (o_m_axi_arsize),
      .o_m_axi_arburst    (o_m_axi_arburst),
      .o_m_axi_arlock     (o_m_axi_arlock),
      .o_m_axi_arcache    (o_m_axi_arcache),
      .o_m_axi_arprot     (o_m_axi_arprot),
      .o_m_axi_arqos      (o_m_axi_arqos),
      .i_m_axi_bvalid     (i_m_axi_bvalid),
      .i_m_axi_bready     (o_m_axi_bready),
      .i_m_axi_rvalid     (i_m_axi_rvalid),
      .i_m_axi_rready     (o_m_axi_rready),
      .i_m_axi_rlast      (i_m_axi_rlast),
      .o_idle             (egress_idle),
      .o_uncorrectable    (commit_uncorrectable),
      .o_corrected        (commit_corrected)
  );

  // Replay buffer
  pml_replay #(
      .WINDOW    (WINDOW),
      .AXI_DATA_W(AXI_DATA_W)
  ) u_replay (
      .i_clk              (i_clk),
      .i_rst_n            (rst_n),
      .i_rollback_valid   (rollback_valid),
      .i_rollback_distance(rollback_distance),
      .i_hold             (lead_stall),
      .i_safe_state       (safe_state),
      .i_m_axi_rvalid     (i_m_axi_rvalid),
      .o_m_axi_rready     (replay_m_rready),
      .i_m_axi_rid        (i_m_axi_rid),
      .i_m_axi_rdata      (i_m_axi_rdata),
      .i_m_axi_rresp      (i_m_axi_rresp),
      .i_m_axi_rlast      (i_m_axi_rlast),
      .i_m_axi_bvalid     (i_m_axi_bvalid),
      .o_m_axi_bready     (replay_m_bready),
      .i_m_axi_bid        (i_m_axi_bid),
      .i_m_axi_bresp      (i_m_axi_bresp),
      .i_irq_valid        (i_irq_valid),
      .o_irq_ready        (replay_irq_ready),
      .i_irq_id           (i_irq_id),
      .o_axi_rvalid       (replay_rvalid),
      .i_axi_rready       (lead_request.rready),
      .o_axi_rid          (replay_rid),
      .o_axi_rdata        (replay_rdata),
      .o_axi_rresp        (replay_rresp),
      .o_axi_rlast        (replay_rlast),
      .o_axi_r_word       (replay_r_word),
      .o_axi_bvalid       (replay_bvalid),
      .i_axi_bready       (lead_request.bready),
      .o_axi_bid          (replay_bid),
      .o_axi_bresp        (replay_bresp),
      .o_axi_b_word       (replay_b_word),
      .o_irq_valid        (replay_irq_valid),
      .o_irq_id           (replay_irq_id),
      .o_irq_word         (replay_irq_word),
      .i_irq_ack          (lead_request.irq_ack),
      .o_uncorrectable    (replay_uncorrectable),
      .o_corrected        (replay_corrected)
  );

  // Coprocessor links
  for (genvar port = 0; port < COP_PORTS; port++) begin : g_link
    pml_xdom #(
        .WINDOW(WINDOW),
        .REACH (COP_REACH)
    ) u_xdom (
        .i_clk                  (i_clk),
        .i_rst_n                (rst_n),
        .i_rollback_valid       (rollback_valid),
        .i_rollback_distance    (rollback_distance),
        .i_hold                 (lead_stall),
        .i_safe_state           (safe_state),
        .i_req_valid            (lead_request.cop_req_valid[port]),
        .o_req_ready            (link_req_ready[port]),
        .i_req_data             (lead_request.cop_req_data[port]),
        .o_rsp_valid            (link_rsp_valid[port]),
        .i_rsp_ready            (lead_request.cop_rsp_ready[port]),
        .o_rsp_data             (link_rsp_data[port]),
        .o_rsp_word             (link_rsp_word[port]),
        .o_report_valid         (link_valid[port]),
        .o_report_age           (link_age[port]),
        .o_link_up              (link_up_unused[port]),
        .o_data_fault           (link_data_fault[port]),
        .o_cut_wait             (link_cut_wait[port]),
        .o_rsp_corrected        (link_rsp_corrected[port]),
        .i_port_clk             (i_cop_clk[port]),
        .i_port_rst_n           (i_cop_rst_n[port]),
        .o_cop_req_valid        (o_cop_req_valid[port]),
        .i_cop_req_ready        (i_cop_req_ready[port]),
        .o_cop_req_data         (o_cop_req_data[port]),
        .i_cop_rsp_valid        (i_cop_rsp_valid[port]),
        .o_cop_rsp_ready        (o_cop_rsp_ready[port]),
        .i_cop_rsp_data         (i_cop_rsp_data[port]),
        .o_cop_rollback_valid   (o_cop_rollback_valid[port]),
        .o_cop_rollback_distance(o_cop_rollback_distance[port]),
        .i_cop_rollback_valid   (i_cop_rollback_valid[port]),
        .i_cop_rollback_distance(i_cop_rollback_distance[port])
    );
  end


  // Error management unit
  // It counts covered-state reports by physical channel, so a fenced
  // channel's reports are dropped but the roles are not applied. A restore
  // check is a covered-state report of its channel.
  pml_emu #(
      .CHANNELS(CHANNELS)
  ) u_emu (
      .i_clk               (i_clk),
      .i_rst_n             (late_rst_n),
      .i_rollback_valid    (rollback_valid),
      .i_rollback_distance (rollback_distance),
      .i_escalate_valid    (escalate_valid),
      .i_escalate_cause    (escalate_cause),
      .i_escalate_signature(escalate_signature),
      .i_escalate_suspect  (escalate_suspect),
      .i_escalate_permanent(escalate_permanent),
      .i_safe_state        (safe_state),
      .i_degrade_valid     (degrade_valid),
      .i_degrade_channel   (degrade_channel),
      .i_degrade_cause     (degrade_cause),
      .i_degrade_signature (degrade_signature),
      .i_running           (roles.running[CHANNELS-1:0]),
      .i_cmp_state_valid   (cmp_state_valid),
      .i_cmp_output_valid  (cmp_output_valid),
      .i_cmp_groups        (cmp_groups),
      .i_tcm_valid         (tcm_report_valid),
      .i_tcm_double        (tcm_report_double),
      .i_tcm_addr          (tcm_report_addr),
      .i_tcm_syndrome      (tcm_report_syndrome),
      .i_tcm_check_single  (tcm_check_single),
      .i_link_valid        (|link_valid),
      .i_parity_valid      (parity_tap1 | parity_tap2 | |parity_state | |parity_output),
      .i_tree_fault        (tree_fault),
      .i_odd_valid         (odd_valid),
      .i_odd_channel       (odd_channel),
      .i_store_report      (live_store_report | live_restore_fail),
      .i_store_double      (live_store_double),
      .i_store_where       (live_store_where),
      .i_store_corrected   (live_store_corrected),
      .i_held_corrected    (commit_corrected | replay_corrected | tcm_held_corrected),
      .i_link_corrected    (|link_rsp_corrected),
      .i_selftest_period   (selftest_period),
      .i_selftest_last     (selftest_last),
      .o_cmp_selftest_valid(cmp_selftest_valid),
      .o_cmp_selftest_tree (cmp_selftest_tree),
      .o_cmp_selftest_group(cmp_selftest_group),
      .i_cmp_selftest_done (cmp_selftest_done),
      .i_cmp_selftest_pass (cmp_selftest_pass),
      .o_tcm_selftest_valid(tcm_selftest_valid),
      .o_tcm_selftest_flip (tcm_selftest_flip),
      .i_tcm_selftest_done (tcm_selftest_done),
      .i_tcm_selftest_pass (tcm_selftest_pass),
      .o_count             (error_count),
      .i_count_clear       (count_clear),
      .i_log_index         (log_index),
      .i_log_read          (log_read),
      .o_log_entry         (log_entry),
      .o_log_record        (log_record),
      .o_log_fill          (log_fill),
      .o_log_head          (log_head),
      .o_log_unread        (log_unread),
      .o_log_lost          (log_lost),
      .o_event_rollback    (event_rollback),
      .o_event_escalate    (event_escalate),
      .o_event_latent      (event_latent),
      .o_event_degrade     (event_degrade)
  );

  // APB4 register block
  pml_regs #(
      .XLEN        (XLEN),
      .ISSUE       (ISSUE),
      .READ_PORTS  (READ_PORTS),
      .WINDOW      (WINDOW),
      .CSR_SLOTS   (CSR_SLOTS),
      .COP_PORTS   (COP_PORTS),
      .RETRY_LIMIT (RETRY_LIMIT),
      .SAFE_TIMEOUT(SAFE_TIMEOUT),
      .CHANNELS    (CHANNELS)
  ) u_regs (
      .i_clk               (i_clk),
      .i_rst_n             (rst_n),
      .i_psel              (i_apb_psel),
      .i_penable           (i_apb_penable),
      .i_pwrite            (i_apb_pwrite),
      .i_paddr             (i_apb_paddr),
      .i_pwdata            (i_apb_pwdata),
      .i_pstrb             (i_apb_pstrb),
      .i_ready             (late_rst_n),
      .o_pready            (regs_pready),
      .o_prdata            (o_apb_prdata),
      .o_pslverr           (regs_pslverr),
      .o_retry_limit       (retry_limit),
      .o_safe_timeout      (safe_timeout),
      .o_selftest_period   (selftest_period),
      .o_selftest_last     (selftest_last),
      .o_scrub_interval    (scrub_interval),
      .o_degrade_enable    (degrade_enable),
      .i_safe_state        (safe_state),
      .i_safe_request      (safe_request),
      .i_retry_count       (retry_count),
      .i_escalate_valid    (escalate_valid),
      .i_escalate_cause    (escalate_cause),
      .i_escalate_signature(escalate_signature),
      .i_escalate_suspect  (escalate_suspect),
      .i_escalate_permanent(escalate_permanent),
      .i_degrade_valid     (degrade_valid),
      .i_degrade_channel   (degrade_channel),
      .i_degrade_cause     (degrade_cause),
      .i_degrade_signature (degrade_signature),
      .i_roles             (roles),
      .i_scrub_index       (lead_report.scrub_index),
      .i_scrub_sweeps      (lead_report.scrub_sweeps),
      .i_count             (error_count),
      .o_count_clear       (count_clear),
      .o_log_index         (log_index),
      .o_log_read          (log_read),
      .i_log_entry         (log_entry),
      .i_log_record        (log_record),
      .i_log_fill          (log_fill),
      .i_log_head          (log_head),
      .i_log_unread        (log_unread),
      .i_log_lost          (log_lost),
      .i_event_rollback    (event_rollback),
      .i_event_escalate    (event_escalate),
      .i_event_latent      (event_latent),
      .i_event_degrade     (event_degrade),
      .o_irq               (o_irq)
  );

  // Unused inputs and outputs
  logic unused_inputs;
  assign unused_inputs = ^{link_up_unused, i_apb_pprot, degraded, lead_report, report_live};


  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(late_rst_n),
      .o_on   (checks_on)
  );

  a_reset_quiet :
  assert property (@(posedge i_clk) disable iff (!checks_on) late_rst_n === 1'b0 |-> &stall
      && !o_m_axi_awvalid && !o_m_axi_wvalid && !o_m_axi_arvalid && axi_awready == '0
      && axi_wready == '0 && axi_arready == '0 && csr_wr_ready == '0 && !o_apb_pready
      && !o_m_axi_rready && !o_m_axi_bready && !o_irq_ready && core_rollback_valid == '0
      && restore_valid == '0)
  else $error("a channel or port is active in reset");

  a_no_broadcast_in_safe_state :
  assert property (@(posedge i_clk) disable iff (!rst_n || !checks_on)
      safe_state |-> !rollback_valid)
  else $error("broadcast in the safe state");

  a_fence_target :
  assert property (@(posedge i_clk) disable iff (!rst_n || !checks_on)
      fence_valid |-> fence_target == fence_channel)
  else $error("fence of a channel other than the one the roles select");
`endif

endmodule
