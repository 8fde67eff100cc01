`include "arx_defs.vh"

module arx_table_sva (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic [                            `ARX_LEVELS*`ARX_LEVEL_W-1:0] level,
    input logic [                                          `ARX_RHO_W-1:0] rho,
    input logic                                                            commit,
    input logic                                                            m_version,
    input logic                                                            m_ready,
    input logic                                                            m_ready_early,
    input logic [                 `ARX_BANKS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] m_level,
    input logic [     `ARX_BANKS*`ARX_LEVELS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] m_expected,
    input logic [`ARX_BANKS*`ARX_LEVELS*(`ARX_LEVELS-1)*`ARX_THRESH_W-1:0] m_threshold,
    input logic [                               `ARX_BANKS*`ARX_RHO_W-1:0] rho_reg,
    input logic [                              `ARX_BANKS*`ARX_OUTER_W-1:0] m_outer,
    input logic [                              `ARX_BANKS*`ARX_RECIP_W-1:0] m_recip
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

  localparam int BANKS = `ARX_BANKS;
  localparam int LEVELS = `ARX_LEVELS;
  localparam int BOUNDS = `ARX_LEVELS - 1;
  localparam int LEVEL_W = `ARX_LEVEL_W;
  localparam int OUTER_W = `ARX_OUTER_W;
  localparam int RECIP_W = `ARX_RECIP_W;
  localparam int RECIP_ONE = `ARX_OUTER_REF << `ARX_RECIP_FRAC;
  localparam int RHO_W = `ARX_RHO_W;
  localparam int THRESH_W = `ARX_THRESH_W;
  localparam int SET_W = LEVELS * LEVEL_W;
  localparam int TABLE_W = LEVELS * LEVELS * LEVEL_W;
  localparam int THRESH_TABLE_W = LEVELS * BOUNDS * THRESH_W;
  localparam int DRAIN = `ARX_TABLE_DRAIN;
  localparam logic [7:0] DRAIN_COUNT = 8'(DRAIN);
  localparam logic [SET_W-1:0] LEVEL_RESET = {
    `ARX_LEVEL3_RST, `ARX_LEVEL2_RST, `ARX_LEVEL1_RST, `ARX_LEVEL0_RST
  };

  function automatic int clamp(input int value, input int low, input int high);
    clamp = value < low ? low : (value > high ? high : value);
  endfunction

  function automatic int target(input logic [SET_W-1:0] levels, input int j);
    target = int'($signed(levels[j*LEVEL_W+:LEVEL_W]));
  endfunction

  function automatic int shift_of(input logic [SET_W-1:0] levels, input logic [RHO_W-1:0] gain,
                                  input int i);
    shift_of = (int'($signed(gain)) * target(levels, i) + 64) >>> 7;
  endfunction

  function automatic logic [TABLE_W-1:0] expected_table(input logic [SET_W-1:0] levels,
                                                        input logic [RHO_W-1:0] gain);
    for (int i = 0; i < LEVELS; i++) begin
      for (int j = 0; j < LEVELS; j++) begin
        expected_table[(i*LEVELS+j)*LEVEL_W+:LEVEL_W] =
            LEVEL_W'(clamp(target(levels, j) + shift_of(levels, gain, i), -512, 511));
      end
    end
  endfunction

  function automatic logic [THRESH_TABLE_W-1:0] threshold_table(input logic [SET_W-1:0] levels,
                                                                input logic [RHO_W-1:0] gain);
    for (int i = 0; i < LEVELS; i++) begin
      for (int k = 0; k < BOUNDS; k++) begin
        threshold_table[(i*BOUNDS+k)*THRESH_W+:THRESH_W] = THRESH_W
            '(((target(levels, k) + target(levels, k + 1)) >>> 1) + shift_of(levels, gain, i));
      end
    end
  endfunction

  // reference drain counter, 0 when ready
  logic accept;
  logic [7:0] drain_count_reg;
  logic [BANKS*SET_W-1:0] level_past_reg;
  logic [BANKS*RHO_W-1:0] rho_past_reg;
  logic [SET_W-1:0] level_in_past_reg;
  logic [RHO_W-1:0] rho_in_past_reg;
  logic version_past_reg;
  logic accept_past_reg;
  logic rst_past_reg;

  assign accept = rst_n & commit & m_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_count_reg <= 8'd0;
    end else if (accept) begin
      drain_count_reg <= 8'd1;
    end else if (drain_count_reg == DRAIN_COUNT) begin
      drain_count_reg <= 8'd0;
    end else if (drain_count_reg != 8'd0) begin
      drain_count_reg <= drain_count_reg + 8'd1;
    end
    level_past_reg <= m_level;
    rho_past_reg <= rho_reg;
    level_in_past_reg <= level;
    rho_in_past_reg <= rho;
    version_past_reg <= m_version;
    accept_past_reg <= accept;
    rst_past_reg <= rst_n;
  end

  // a commit loads the spare bank and keeps the current one
  logic load_ok;
  logic hold_ok;

  always_comb begin
    int spare;
    int current;

    spare = int'(!version_past_reg);
    current = int'(version_past_reg);
    load_ok = m_version == !version_past_reg &&
        m_level[spare*SET_W+:SET_W] == level_in_past_reg &&
        rho_reg[spare*RHO_W+:RHO_W] == rho_in_past_reg &&
        m_level[current*SET_W+:SET_W] == level_past_reg[current*SET_W+:SET_W] &&
        rho_reg[current*RHO_W+:RHO_W] == rho_past_reg[current*RHO_W+:RHO_W];
    hold_ok = m_version == version_past_reg && m_level == level_past_reg && rho_reg == rho_past_reg;
  end

  function automatic int outer_of(input logic [SET_W-1:0] levels);
    int span;
    span = target(levels, LEVELS - 1) - target(levels, 0);
    outer_of = span < 32 ? 16 : span >>> 1;
  endfunction

  // the reciprocal within 4 percent of RECIP_ONE / outer, plus half a code of rounding
  function automatic logic recip_ok(input int outer, input int recip);
    int product;
    int error;
    product = outer * recip;
    error = product > RECIP_ONE ? product - RECIP_ONE : RECIP_ONE - product;
    if (recip == (1 << RECIP_W) - 1) recip_ok = product * 25 <= RECIP_ONE * 26 + 25 * outer;
    else recip_ok = error * 25 <= RECIP_ONE + 25 * ((outer + 1) / 2);
  endfunction

  // derived tables follow their bank one edge later
  logic tables_ok;

  always_comb begin
    tables_ok = 1'b1;
    for (int b = 0; b < BANKS; b++) begin
      if (m_expected[b*TABLE_W+:TABLE_W] != expected_table(
              level_past_reg[b*SET_W+:SET_W], rho_past_reg[b*RHO_W+:RHO_W]
          ))
        tables_ok = 1'b0;
      if (m_threshold[b*THRESH_TABLE_W+:THRESH_TABLE_W] != threshold_table(
              level_past_reg[b*SET_W+:SET_W], rho_past_reg[b*RHO_W+:RHO_W]
          ))
        tables_ok = 1'b0;
      if (int'(m_outer[b*OUTER_W+:OUTER_W]) != outer_of(level_past_reg[b*SET_W+:SET_W]))
        tables_ok = 1'b0;
      if (!recip_ok(int'(m_outer[b*OUTER_W+:OUTER_W]), int'(m_recip[b*RECIP_W+:RECIP_W])))
        tables_ok = 1'b0;
    end
  end

  initial a_drain_width : assert (DRAIN > 1 && DRAIN < 256);

  a_reset :
  assert property (@(posedge clk) !rst_n |=> m_ready && !m_version &&
      m_level == {BANKS{LEVEL_RESET}} && rho_reg == {BANKS{`ARX_RHO_RST}});

  a_ready :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) m_ready == (drain_count_reg == 8'd0));

  // a gain write places its strobe two cycles ahead of the ready flag
  a_ready_early :
  assert property (@(posedge clk) disable iff (!reset_seen_reg)
      m_ready_early == (drain_count_reg == 8'd0 || drain_count_reg >= DRAIN_COUNT - 8'd1));

  a_refused :
  assert property (@(posedge clk) disable iff (!reset_seen_reg)
      !(rst_past_reg && !accept_past_reg) || hold_ok);

  a_load :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) !accept_past_reg || load_ok);

  a_tables :
  assert property (@(posedge clk) disable iff (!reset_seen_reg) tables_ok);

endmodule

bind arx_table arx_table_sva u_arx_table_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .level        (level),
    .rho          (rho),
    .commit       (commit),
    .m_version    (m_version),
    .m_ready      (m_ready),
    .m_ready_early(m_ready_early),
    .m_level      (m_level),
    .m_expected   (m_expected),
    .m_threshold  (m_threshold),
    .rho_reg      (rho_reg),
    .m_outer      (m_outer),
    .m_recip      (m_recip)
);
