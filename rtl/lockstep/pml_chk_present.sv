// Checker presentation decoders

module pml_chk_present
  import pml_pkg::*;
#(
    parameter  int AXI_DATA_W = 128,
    parameter  int COP_PORTS  = 2,
    localparam int R_WORD_W   = r_word_w(AXI_DATA_W)
) (
    // Codewords from the end of the skew line
    input logic [    R_WORD_W-1:0]                     i_r_word,
    input logic [    B_WORD_W-1:0]                     i_b_word,
    input logic [  IRQ_WORD_W-1:0]                     i_irq_word,
    input logic [   COP_PORTS-1:0][COP_RSP_CODE_W-1:0] i_cop_rsp_word,
    input logic [  TCM_CODE_W-1:0]                     i_tcm_code,
    input logic                                        i_tcm_held,
    input logic [TCM_POISON_W-1:0]                     i_tcm_poison,

    // Checker presentations
    output logic [  AXI_ID_W-1:0]                o_axi_rid,
    output logic [AXI_DATA_W-1:0]                o_axi_rdata,
    output logic [AXI_RESP_W-1:0]                o_axi_rresp,
    output logic                                 o_axi_rlast,
    output logic [  AXI_ID_W-1:0]                o_axi_bid,
    output logic [AXI_RESP_W-1:0]                o_axi_bresp,
    output logic [  IRQ_ID_W-1:0]                o_irq_id,
    output logic [TCM_DATA_W-1:0]                o_tcm_data,
    output logic                                 o_tcm_poison,
    output logic [ COP_PORTS-1:0][COP_RSP_W-1:0] o_cop_rsp_data
);

  localparam int LANES = AXI_DATA_W / TCM_DATA_W;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_RESP_W-1:0] resp;
    logic                  last;
    logic [AXI_DATA_W-1:0] data;
  } r_entry_t;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_RESP_W-1:0] resp;
  } b_entry_t;

  r_entry_t                   r_out;
  b_entry_t                   b_out;
  logic                       r_single;
  logic                       r_lane_bad;
  logic                       r_field_bad;
  logic                       b_single;
  logic                       b_lane_bad;
  logic                       b_field_bad;
  logic                       irq_single;
  logic                       irq_lane_bad;
  logic                       irq_field_bad;
  logic     [TCM_CHECK_W-1:0] tcm_syndrome;
  logic                       tcm_single;
  logic                       tcm_double;
  logic     [ TCM_DATA_W-1:0] tcm_decoded;
  logic                       tcm_vote;

  // Decode the R beat
  // An uncorrectable word is presented as read. Only an upset in the skew line
  // can make one, and the comparator then sees the channels differ.
  pml_held_dec #(
      .LANES   (LANES),
      .FIELDS_W(R_FIELDS_W)
  ) u_r_dec (
      .i_word     (i_r_word),
      .o_data     (r_out),
      .o_single   (r_single),
      .o_lane_bad (r_lane_bad),
      .o_field_bad(r_field_bad)
  );

  assign o_axi_rid   = r_out.id;
  assign o_axi_rdata = r_out.data;
  assign o_axi_rresp = r_out.resp;
  assign o_axi_rlast = r_out.last;

  // Decode the B response
  pml_held_dec #(
      .LANES   (0),
      .FIELDS_W(B_FIELDS_W)
  ) u_b_dec (
      .i_word     (i_b_word),
      .o_data     (b_out),
      .o_single   (b_single),
      .o_lane_bad (b_lane_bad),
      .o_field_bad(b_field_bad)
  );

  assign o_axi_bid   = b_out.id;
  assign o_axi_bresp = b_out.resp;

  // Decode the interrupt identifier
  pml_held_dec #(
      .LANES   (0),
      .FIELDS_W(IRQ_ID_W)
  ) u_irq_dec (
      .i_word     (i_irq_word),
      .o_data     (o_irq_id),
      .o_single   (irq_single),
      .o_lane_bad (irq_lane_bad),
      .o_field_bad(irq_field_bad)
  );

  // Decode a held TCM word and vote its poison copies
  // A live word carries no poison and is taken raw, as the primary took it.
  pml_secded_dec u_tcm_dec (
      .i_code    (i_tcm_code),
      .o_syndrome(tcm_syndrome),
      .o_single  (tcm_single),
      .o_double  (tcm_double),
      .o_data    (tcm_decoded)
  );

  assign tcm_vote = (i_tcm_poison[0] & i_tcm_poison[1]) | (i_tcm_poison[0] & i_tcm_poison[2])
      | (i_tcm_poison[1] & i_tcm_poison[2]);
  assign o_tcm_data = i_tcm_held ? tcm_decoded : i_tcm_code[TCM_DATA_W-1:0];
  assign o_tcm_poison = tcm_vote | (i_tcm_held & tcm_double);

  // Decode each coprocessor response
  for (genvar port = 0; port < COP_PORTS; port++) begin : g_cop
    logic single;
    logic double;

    pml_ecc_dec #(
        .WIDTH(COP_RSP_W)
    ) u_dec (
        .i_data  (i_cop_rsp_word[port][COP_RSP_W-1:0]),
        .i_check (i_cop_rsp_word[port][COP_RSP_CODE_W-1:COP_RSP_W]),
        .o_data  (o_cop_rsp_data[port]),
        .o_single(single),
        .o_double(double)
    );

    logic unused_flags;
    assign unused_flags = single ^ double;
  end

  logic unused_bad;
  assign unused_bad = ^{r_lane_bad, r_field_bad, b_lane_bad, b_field_bad, irq_lane_bad, irq_field_bad,
                        r_single, b_single, irq_single, tcm_single, tcm_syndrome};

  // Assertions
`ifndef SYNTHESIS
  if ($bits(r_entry_t) != AXI_DATA_W + R_FIELDS_W) begin : g_r_fields_check
    $error("R entry fields are %0d bits, not %0d", $bits(r_entry_t) - AXI_DATA_W, R_FIELDS_W);
  end
`endif

endmodule
