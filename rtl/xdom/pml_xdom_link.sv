// Link state of one side

module pml_xdom_link (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_enable,
    input logic i_quiet,

    input  logic i_peer_ready,
    output logic o_ready,

    output logic o_up,
    output logic o_clear_n
);

  typedef enum logic [1:0] {
    LINK_DOWN = 2'd0,
    LINK_WAIT = 2'd1,
    LINK_UP   = 2'd2
  } link_e;

  link_e state_r;
  link_e state_nxt;
  logic  ready_r;
  logic  peer_ready;
  logic  peer_low_r;
  logic  peer_low_nxt;
  logic  clear_r;
  logic  clear_q;

  pml_sync #(
      .WIDTH(1)
  ) u_peer_ready (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_peer_ready),
      .o_sync (peer_ready)
  );

  // Go down with the peer, come up once both sides are clear and waiting
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      LINK_DOWN: begin
        if (i_enable && i_quiet && peer_low_r && clear_q) state_nxt = LINK_WAIT;
      end
      LINK_WAIT: begin
        if (!i_enable) state_nxt = LINK_DOWN;
        else if (peer_ready) state_nxt = LINK_UP;
      end
      LINK_UP: begin
        if (!i_enable || !peer_ready) state_nxt = LINK_DOWN;
      end
      default: state_nxt = LINK_DOWN;
    endcase
  end

  // Remember that the peer has dropped its ready since this side went down
  assign peer_low_nxt = (state_r == LINK_DOWN) & (peer_low_r | !peer_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= LINK_DOWN;
      ready_r    <= 1'b0;
      peer_low_r <= 1'b0;
      clear_r    <= 1'b1;
    end else begin
      state_r    <= state_nxt;
      ready_r    <= state_nxt != LINK_DOWN;
      peer_low_r <= peer_low_nxt;
      clear_r    <= state_nxt == LINK_DOWN;
    end
  end

  // Delay the pointer clear by one more cycle
  // The clear lags the ready by two cycles even from a domain reset, so the
  // peer sees the ready fall before it can see a pointer jump. It is a plain
  // delay of a reset-driven flop and needs no reset of its own.
  always_ff @(posedge i_clk) begin
    clear_q <= clear_r;
  end

  assign o_ready   = ready_r;
  assign o_up      = (state_r == LINK_UP) & peer_ready;
  assign o_clear_n = !clear_q;

  // Assertions
`ifndef SYNTHESIS
  logic checks_on;

  pml_checks_on u_checks_on (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_on   (checks_on)
  );

  a_up_needs_peer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on)
      state_r == LINK_WAIT && state_nxt == LINK_UP |-> peer_ready)
  else $error("link up without the peer ready");

  a_up_after_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checks_on) state_r == LINK_UP |-> !clear_q)
  else $error("link up with the pointers held clear");
`endif

endmodule
