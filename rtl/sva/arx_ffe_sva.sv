`include "arx_defs.vh"

module arx_ffe_sva #(
    parameter integer LANES   = 144,
    parameter integer DIGITS  = 5,
    parameter integer DIGIT_W = 3,
    parameter integer ACC_W   = 22,
    parameter integer COPIES  = 1
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire                                s_valid,
    input wire [   `ARX_TAPS*`ARX_COEF_W-1:0] coef_shadow,
    input wire                                coef_commit,
    input wire [   `ARX_TAPS*`ARX_COEF_W-1:0] coef_active,
    input wire                                m_valid,
    input wire                                m_version,
    input wire [`ARX_TAPS*DIGITS*DIGIT_W-1:0] digits,
    input wire [            COPIES*ACC_W-1:0] correction,
    input wire                                version_reg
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

  localparam integer SET_W = `ARX_TAPS * `ARX_COEF_W;
  localparam integer ROW_W = `ARX_SAMPLE_W + 1;

  function automatic logic [SET_W-1:0] reset_set();
    logic [SET_W-1:0] set = '0;
    set[`ARX_MAIN_TAP*`ARX_COEF_W+:`ARX_COEF_W] = `ARX_COEF_MAIN_RST;
    return set;
  endfunction

  // the active digits must rebuild the active coefficients
  function automatic logic digits_match(logic [SET_W-1:0] set,
                                        logic [`ARX_TAPS*DIGITS*DIGIT_W-1:0] code);
    logic match = 1'b1;
    for (int tap = 0; tap < `ARX_TAPS; tap++) begin
      int value = 0;
      for (int digit = 0; digit < DIGITS; digit++) begin
        logic [DIGIT_W-1:0] field = code[(tap*DIGITS+digit)*DIGIT_W+:DIGIT_W];
        int magnitude = field[1] ? 2 : field[0] ? 1 : 0;
        value += (field[2] ? -magnitude : magnitude) * (4 ** digit);
        if (field[1] && field[0]) match = 1'b0;
      end
      if (value != int'($signed(set[tap*`ARX_COEF_W+:`ARX_COEF_W]))) match = 1'b0;
    end
    return match;
  endfunction

  // rounding half, inverted sign bias and negate ones of every digit
  function automatic logic [ACC_W-1:0] expected_correction(
      logic [`ARX_TAPS*DIGITS*DIGIT_W-1:0] code);
    longint total = 1 << (`ARX_COEF_FRAC - 1);
    for (int tap = 0; tap < `ARX_TAPS; tap++) begin
      for (int digit = 0; digit < DIGITS; digit++) begin
        total -= longint'(1) << (ROW_W - 1 + 2 * digit);
        if (code[(tap*DIGITS+digit)*DIGIT_W+2]) total += longint'(1) << (2 * digit);
      end
    end
    return total[ACC_W-1:0];
  endfunction

  // the history of the previous word comes from a single word
  initial a_lanes : assert (LANES >= `ARX_TAPS - 1);

  // every lane group's copy of the correction word
  wire recoded_ok = digits_match(coef_active, digits) &&
      correction == {COPIES{expected_correction(digits)}};

`ifndef FORMAL

  // commit atomicity
  a_commit_load :
  assert property (@(posedge clk) rst_n && coef_commit |=> coef_active == $past(coef_shadow));

  a_commit_hold :
  assert property (@(posedge clk) rst_n && !coef_commit |=> $stable(coef_active));

  a_reset_set :
  assert property (@(posedge clk) !rst_n |=> coef_active == reset_set());

  a_recoded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_reg) recoded_ok);

  // valid latency
  // the valid input can come from registers of the same clock, so it is compared through
  // registered history to avoid sampling it on the wrong side of the edge
  logic [1:0] valid_history_reg;
  logic [1:0] version_history_reg;
  logic [1:0] rst_history_reg;

  always_ff @(posedge clk) begin
    valid_history_reg <= {valid_history_reg[0], s_valid};
    version_history_reg <= {version_history_reg[0], version_reg};
    rst_history_reg <= {rst_history_reg[0], rst_n};
  end

  a_valid_latency :
  assert property (@(posedge clk) disable iff (!reset_seen_reg)
      !(rst_n && (&rst_history_reg)) || m_valid == valid_history_reg[1]);

  a_valid_reset :
  assert property (@(posedge clk) !rst_n |=> !m_valid);

  // the version flips at exactly the edges that load a new active set
  a_version_commit :
  assert property (@(posedge clk) rst_n |=> version_reg == ($past(
      version_reg
  ) ^ $past(
      coef_commit
  )));

  a_version_reset :
  assert property (@(posedge clk) !rst_n |=> !version_reg);

  a_version_latency :
  assert property (@(posedge clk) disable iff (!reset_seen_reg)
      !(rst_n && (&rst_history_reg)) || m_version == version_history_reg[1]);

`else

  // cycles of history behind $past, starting from the initial state
  reg [1:0] depth_reg;

  initial depth_reg = 2'd0;

  always @(posedge clk) begin
    if (depth_reg != 2'd2) depth_reg <= depth_reg + 2'd1;
  end

  wire past_one = depth_reg != 2'd0;
  wire past_two = depth_reg == 2'd2;

  f_commit_load :
  assert property (@(posedge clk) !past_one || !($past(
      rst_n
  ) && $past(
      coef_commit
  )) || coef_active == $past(
      coef_shadow
  ));

  f_commit_hold :
  assert property (@(posedge clk) !past_one || !($past(
      rst_n
  ) && !$past(
      coef_commit
  )) || coef_active == $past(
      coef_active
  ));

  f_reset_set :
  assert property (@(posedge clk) !past_one || $past(rst_n) || coef_active == reset_set());

  f_recoded :
  assert property (@(posedge clk) !past_one || recoded_ok);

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

  f_version_commit :
  assert property (@(posedge clk) !past_one || !$past(
      rst_n
  ) || version_reg == ($past(
      version_reg
  ) ^ $past(
      coef_commit
  )));

  f_version_latency :
  assert property (@(posedge clk) !past_two || m_version == $past(version_reg, 2));

`endif

endmodule

bind arx_ffe_word arx_ffe_sva #(
    .LANES  (LANES),
    .DIGITS (DIGITS),
    .DIGIT_W(DIGIT_W),
    .ACC_W  (ACC_W),
    .COPIES (GROUPS)
) u_ffe_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_valid    (s_valid),
    .coef_shadow(coef_shadow),
    .coef_commit(coef_commit),
    .coef_active(coef_active),
    .m_valid    (m_valid),
    .m_version  (m_version),
    .digits     (digit_reg),
    .correction (correction_reg),
    .version_reg(version_reg)
);
