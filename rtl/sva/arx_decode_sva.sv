`include "arx_defs.vh"

module arx_decode_sva #(
    parameter int LANES = 144
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [LANES*`ARX_SYM_W-1:0] s_dec,
    input logic [LANES*`ARX_REL_W-1:0] s_rel,
    input logic                        s_valid,
    input logic                        link_up,
    input logic                        cfg_precode,
    input logic                        cfg_bit_swap,
    input logic [LANES*`ARX_SYM_W-1:0] m_data,
    input logic [LANES*`ARX_REL_W-1:0] m_rel,
    input logic                        m_valid
);

  // checks start at the first reset, because the state before it is arbitrary
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
  end

  localparam int SYM_W = `ARX_SYM_W;
  localparam int LAST = LANES - 1;

  // history
  logic [                 1:0] rst_history_reg;
  logic [     LANES*SYM_W-1:0] dec_past_reg;
  logic [LANES*`ARX_REL_W-1:0] rel_past_reg;
  logic [           SYM_W-1:0] last_past_reg;
  logic                        precode_past_reg;
  logic                        bit_swap_past_reg;

  always_ff @(posedge clk) begin
    rst_history_reg <= {rst_history_reg[0], rst_n};
    dec_past_reg <= s_dec;
    rel_past_reg <= s_rel;
    last_past_reg <= dec_past_reg[LAST*SYM_W+:SYM_W];
    precode_past_reg <= cfg_precode;
    bit_swap_past_reg <= cfg_bit_swap;
  end

  // reference decode
  logic armed;
  logic accept;
  logic data_ok;
  logic rel_ok;

  assign armed  = rst_n & reset_seen_reg & (&rst_history_reg);
  assign accept = rst_n & s_valid & link_up;

  always_comb begin
    logic [SYM_W-1:0] previous;
    logic [SYM_W-1:0] decision;
    logic [SYM_W-1:0] index;
    logic [SYM_W-1:0] bits;

    data_ok  = 1'b1;
    previous = last_past_reg;
    for (int n = 0; n < LANES; n++) begin
      decision = dec_past_reg[n*SYM_W+:SYM_W];
      index = precode_past_reg ? decision + previous : decision;
      case (index)
        2'd0: bits = 2'b00;
        2'd1: bits = 2'b01;
        2'd2: bits = 2'b11;
        default: bits = 2'b10;
      endcase
      if (bit_swap_past_reg) bits = {bits[0], bits[1]};
      if (m_data[n*SYM_W+:SYM_W] != bits) data_ok = 1'b0;
      previous = decision;
    end
    rel_ok = m_rel == rel_past_reg;
  end

  a_valid_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_reg) m_valid |-> $past(s_valid && link_up));

  a_valid_follow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_reg) $past(accept) |-> m_valid);

  a_valid_reset :
  assert property (@(posedge clk) !rst_n |=> !m_valid);

  a_data :
  assert property (@(posedge clk) disable iff (!armed) data_ok);

  a_rel :
  assert property (@(posedge clk) disable iff (!armed) rel_ok);

`ifdef FORMAL
  logic accept_past_reg;

  always_ff @(posedge clk) begin
    accept_past_reg <= accept;
  end

  f_valid :
  assert property (@(posedge clk) !rst_n || (m_valid == accept_past_reg));
  f_data :
  assert property (@(posedge clk) !armed || data_ok);
  f_rel :
  assert property (@(posedge clk) !armed || rel_ok);
`endif

endmodule

bind arx_decode arx_decode_sva #(
    .LANES(LANES)
) u_arx_decode_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_dec       (s_dec),
    .s_rel       (s_rel),
    .s_valid     (s_valid),
    .link_up     (link_up),
    .cfg_precode (cfg_precode),
    .cfg_bit_swap(cfg_bit_swap),
    .m_data      (m_data),
    .m_rel       (m_rel),
    .m_valid     (m_valid)
);
