`include "arx_defs.vh"

module arx_ingress_sva #(
    parameter integer LANES = 144
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    s_valid,
    input wire                    m_valid,
    input wire [       LANES-1:0] m_sat,
    input wire [`ARX_COUNT_W-1:0] m_sat_count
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

`ifndef FORMAL

  // valid latency
  // the valid input can come from registers of the same clock, so it is compared through
  // registered history to avoid sampling it on the wrong side of the edge
  logic [1:0] valid_history_reg;
  logic [1:0] rst_history_reg;

  always_ff @(posedge clk) begin
    valid_history_reg <= {valid_history_reg[0], s_valid};
    rst_history_reg <= {rst_history_reg[0], rst_n};
  end

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!reset_seen_reg)
      !(rst_n && (&rst_history_reg)) || m_valid == valid_history_reg[1]);

  a_valid_reset :
  assert property (@(posedge clk) !rst_n |=> !m_valid);

  // saturation count of the previous word
  a_count :
  assert property (@(posedge clk) reset_seen_reg && rst_n |=> int'(m_sat_count) == $countones($past(m_sat)));

  a_count_reset :
  assert property (@(posedge clk) !rst_n |=> m_sat_count == '0);

`else

  // cycles of history behind $past, starting from the initial state
  reg [1:0] depth_reg;

  initial depth_reg = 2'd0;

  always @(posedge clk) begin
    if (depth_reg != 2'd2) depth_reg <= depth_reg + 2'd1;
  end

  wire past_one = depth_reg != 2'd0;
  wire past_two = depth_reg == 2'd2;

  f_valid_latency :
  assert property (@(posedge clk) !past_two || !($past(
      rst_n
  ) && $past(
      rst_n, 2
  )) || m_valid == $past(
      s_valid, 2
  ));

  f_valid_reset :
  assert property (@(posedge clk) !past_one || $past(rst_n) || !m_valid);

  f_count :
  assert property (@(posedge clk) !past_one || !$past(
      rst_n
  ) || int'(m_sat_count) == $countones(
      $past(m_sat)
  ));

  f_count_reset :
  assert property (@(posedge clk) !past_one || $past(rst_n) || m_sat_count == '0);

`endif

endmodule

bind arx_ingress arx_ingress_sva #(
    .LANES(LANES)
) u_ingress_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .m_valid    (m_valid),
    .m_sat      (m_sat),
    .m_sat_count(m_sat_count)
);
