`include "arx_defs.vh"

module arx_slicer_sva #(
    parameter int LANES = 144
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic                                                            s_valid,
    input logic                                                            s_version,
    input logic [     `ARX_BANKS*`ARX_LEVELS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] expected,
    input logic [`ARX_BANKS*`ARX_LEVELS*(`ARX_LEVELS-1)*`ARX_THRESH_W-1:0] threshold,
    input logic [                                    LANES*`ARX_SYM_W-1:0] m_dec,
    input logic [                                    LANES*`ARX_ERR_W-1:0] m_err,
    input logic                                                            m_valid,
    input logic                                                            m_version,
    input logic [                                        `ARX_COUNT_W-1:0] m_trans,
    input logic [                                       `ARX_ERRSUM_W-1:0] m_err_sum,
    input logic [                        LANES*`ARX_LEVELS*`ARX_SYM_W-1:0] map_reg,
    input logic [                                      LANES*`ARX_Y_W-1:0] y_reg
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

  localparam int LEVELS = `ARX_LEVELS;
  localparam int BOUNDS = `ARX_LEVELS - 1;
  localparam int LEVEL_W = `ARX_LEVEL_W;
  localparam int THRESH_W = `ARX_THRESH_W;
  localparam int Y_W = `ARX_Y_W;
  localparam int SYM_W = `ARX_SYM_W;
  localparam int ERR_W = `ARX_ERR_W;
  localparam int MAP_W = `ARX_LEVELS * `ARX_SYM_W;
  localparam int TABLE_W = LEVELS * LEVELS * LEVEL_W;
  localparam int THRESH_TABLE_W = LEVELS * BOUNDS * THRESH_W;
  localparam int LAST = LANES - 1;

  function automatic int clamp(input int value, input int low, input int high);
    clamp = value < low ? low : (value > high ? high : value);
  endfunction

  // history
  logic [               2:0] rst_history_reg;
  logic [               1:0] version_history_reg;
  logic [   LANES*MAP_W-1:0] map_past_reg;
  logic [     LANES*Y_W-1:0] y_past_reg;
  logic [       TABLE_W-1:0] expected_past_reg;
  logic [THRESH_TABLE_W-1:0] threshold_past_reg  [2];
  logic [   LANES*SYM_W-1:0] dec_past_reg;
  logic [   LANES*ERR_W-1:0] err_past_reg;
  logic [         SYM_W-1:0] seed_past_reg;

  // each word is checked against the bank named by its own version
  always_ff @(posedge clk) begin
    rst_history_reg <= {rst_history_reg[1:0], rst_n};
    version_history_reg <= {version_history_reg[0], s_version};
    map_past_reg <= map_reg;
    y_past_reg <= y_reg;
    expected_past_reg <= expected[version_history_reg[0]*TABLE_W+:TABLE_W];
    threshold_past_reg[0] <= threshold[s_version*THRESH_TABLE_W+:THRESH_TABLE_W];
    threshold_past_reg[1] <= threshold_past_reg[0];
    dec_past_reg <= m_dec;
    err_past_reg <= m_err;
    seed_past_reg <= dec_past_reg[LAST*SYM_W+:SYM_W];
  end

  // history is complete three cycles after reset
  logic armed;

  assign armed = rst_n & reset_seen_reg & (&rst_history_reg);

  // lane checks
  logic seed_ok;
  logic chain_ok;
  logic interval_ok;
  logic error_ok;
  logic trans_ok;
  logic err_sum_ok;

  always_comb begin
    int previous;
    int decision;
    int y;
    int err;
    int reference;
    int transitions;
    int total;
    int bound[BOUNDS];
    logic monotonic;

    seed_ok = m_dec[SYM_W-1:0] == map_past_reg[int'(dec_past_reg[LAST*SYM_W+:SYM_W])*SYM_W+:SYM_W];
    chain_ok = 1'b1;
    interval_ok = 1'b1;
    error_ok = 1'b1;
    previous = int'(dec_past_reg[LAST*SYM_W+:SYM_W]);
    for (int n = 0; n < LANES; n++) begin
      decision = int'(m_dec[n*SYM_W+:SYM_W]);
      y = int'($signed(y_past_reg[n*Y_W+:Y_W]));
      err = int'($signed(m_err[n*ERR_W+:ERR_W]));

      if (decision != int'(map_past_reg[n*MAP_W+previous*SYM_W+:SYM_W])) chain_ok = 1'b0;

      for (int k = 0; k < BOUNDS; k++) begin
        bound[k] = int'($signed(threshold_past_reg[1][(previous*BOUNDS+k)*THRESH_W+:THRESH_W]));
      end
      monotonic = (bound[0] <= bound[1]) && (bound[1] <= bound[2]);
      if (monotonic) begin
        if (decision > 0 && y <= bound[decision-1]) interval_ok = 1'b0;
        if (decision < BOUNDS && y > bound[decision]) interval_ok = 1'b0;
      end

      reference =
          clamp(y - int'($signed(expected_past_reg[(previous*LEVELS+decision)*LEVEL_W+:LEVEL_W])),
                -128, 127);
      if (err != reference) error_ok = 1'b0;

      previous = decision;
    end

    transitions = 0;
    total = 0;
    previous = int'(seed_past_reg);
    for (int n = 0; n < LANES; n++) begin
      decision = int'(dec_past_reg[n*SYM_W+:SYM_W]);
      err = int'($signed(err_past_reg[n*ERR_W+:ERR_W]));
      if (decision != previous) transitions++;
      total += err < 0 ? -err : err;
      previous = decision;
    end
    trans_ok   = int'(m_trans) == transitions;
    err_sum_ok = int'(m_err_sum) == total;
  end

  a_valid_latency :
  assert property (@(posedge clk) reset_seen_reg && rst_n && $past(
      rst_n
  ) |=> m_valid == $past(
      s_valid, 2
  ));

  a_valid_reset :
  assert property (@(posedge clk) !rst_n |=> !m_valid ##1 !m_valid);

  a_seed :
  assert property (@(posedge clk) disable iff (!armed) seed_ok);

  a_chain :
  assert property (@(posedge clk) disable iff (!armed) chain_ok);

  a_interval :
  assert property (@(posedge clk) disable iff (!armed) interval_ok);

  a_error :
  assert property (@(posedge clk) disable iff (!armed) error_ok);

  a_version_latency :
  assert property (@(posedge clk) disable iff (!armed) m_version == version_history_reg[1]);


  a_trans :
  assert property (@(posedge clk) disable iff (!armed) trans_ok);

  a_err_sum :
  assert property (@(posedge clk) disable iff (!armed) err_sum_ok);

`ifdef FORMAL
  logic [1:0] valid_history_reg;
  logic valid_expected;

  always_ff @(posedge clk) begin
    valid_history_reg <= {valid_history_reg[0], s_valid};
  end

  assign valid_expected = rst_history_reg[0] & rst_history_reg[1] & valid_history_reg[1];

  f_valid_latency :
  assert property (@(posedge clk) !rst_n || (m_valid == valid_expected));
  f_seed :
  assert property (@(posedge clk) !armed || seed_ok);
  f_chain :
  assert property (@(posedge clk) !armed || chain_ok);
  f_version_latency :
  assert property (@(posedge clk) !armed || m_version == version_history_reg[1]);
  f_trans :
  assert property (@(posedge clk) !armed || trans_ok);
  f_err_sum :
  assert property (@(posedge clk) !armed || err_sum_ok);
`endif

endmodule

bind arx_slicer arx_slicer_sva #(
    .LANES(LANES)
) u_arx_slicer_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .s_valid  (s_valid),
    .s_version(s_version),
    .expected (expected),
    .threshold(threshold),
    .m_dec    (m_dec),
    .m_err    (m_err),
    .m_valid  (m_valid),
    .m_version(m_version),
    .m_trans  (m_trans),
    .m_err_sum(m_err_sum),
    .map_reg  (map_reg),
    .y_reg    (y_reg)
);
