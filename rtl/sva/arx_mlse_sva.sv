`include "arx_defs.vh"

module arx_mlse_sva #(
    parameter int LANES = 144,
    parameter int DECODERS = LANES / `ARX_BLOCK,
    parameter int BLOCK = `ARX_BLOCK,
    parameter int ACQ = `ARX_ACQ,
    parameter int TRUNC = `ARX_TRUNC,
    parameter int MAX_TAP = 20
) (
    input logic                                                       clk,
    input logic                                                       rst_n,
    input logic                                                       s_version,
    input logic                                                       s_valid,
    input logic [                               LANES*`ARX_SYM_W-1:0] s_dec,
    input logic [                               LANES*`ARX_ERR_W-1:0] s_err,
    input logic [`ARX_BANKS*`ARX_LEVELS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] expected,
    input logic [                        `ARX_BANKS*`ARX_OUTER_W-1:0] outer,
    input logic                                                       enable,
    input logic [                              3*`ARX_MARGIN_W-1:0] cfg_slicer_rel_thr,
    input logic [                               LANES*`ARX_SYM_W-1:0] m_dec,
    input logic [                               LANES*`ARX_REL_W-1:0] m_rel,
    input logic                                                       m_valid,
    input logic [                                   `ARX_COUNT_W-1:0] m_disagree,
    input logic [     (MAX_TAP+1)*`ARX_LEVELS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] table_taps,
    input logic [                               LANES*`ARX_SYM_W-1:0] aligned_dec,
    input logic [                               LANES*`ARX_REL_W-1:0] aligned_rel,
    input logic [                              3*`ARX_MARGIN_W-1:0] cfg_rel_thr,
    input logic [               `ARX_BANKS*3*(`ARX_MARGIN_W+1)-1:0] margin_limit,
    input logic [                   `ARX_BANKS*3*`ARX_MARGIN_W-1:0] slicer_limit,
    input logic                                                       enable_copy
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
  localparam int REL_W = `ARX_REL_W;
  localparam int ERR_W = `ARX_ERR_W;
  localparam int MARGIN_W = `ARX_MARGIN_W;
  localparam int TABLE_W = `ARX_LEVELS * `ARX_LEVELS * `ARX_LEVEL_W;
  localparam int LATENCY = `ARX_MLSE_LATENCY;
  localparam int SLICER_AGE = LATENCY - 2;
  localparam int WINDOW = ACQ + BLOCK + TRUNC;
  localparam int OUTER_W = `ARX_OUTER_W;
  localparam int RELATIVE_FRAC = `ARX_RELATIVE_FRAC;

  // tap of step t of decoder k, the word in the input register being tap 0
  function automatic int step_tap(input int k, input int t);
    int n;
    n = BLOCK * k - ACQ + t;
    step_tap = t / 2 + (n < 0 ? 1 : 0) - (n >= LANES ? 1 : 0);
  endfunction

  // the branch metrics of a lane are formed at the first tap that reads it
  function automatic logic tap_read(input int tap);
    int n;
    int lane;
    int first[LANES];
    for (lane = 0; lane < LANES; lane++) first[lane] = WINDOW;
    for (int k = 0; k < DECODERS; k++) begin
      for (int t = 0; t < WINDOW; t++) begin
        n = BLOCK * k - ACQ + t;
        lane = n < 0 ? n + LANES : (n >= LANES ? n - LANES : n);
        if (step_tap(k, t) < first[lane]) first[lane] = step_tap(k, t);
      end
    end
    tap_read = 1'b0;
    for (lane = 0; lane < LANES; lane++) begin
      if (first[lane] == tap) tap_read = 1'b1;
    end
  endfunction

  // history, element i holds the value sampled i edges before the last edge
  logic [LATENCY:0] rst_history_reg;
  logic [LATENCY:0] valid_history_reg;
  logic [LATENCY:0] enable_history_reg;
  logic [MAX_TAP:0] version_history_reg;
  logic [2*TABLE_W-1:0] expected_past_reg;
  logic [LANES*SYM_W-1:0] dec_history_reg[SLICER_AGE+2];
  logic [LANES*ERR_W-1:0] err_history_reg[SLICER_AGE+1];
  logic [3*MARGIN_W-1:0] slicer_thr_history_reg[LATENCY+1];
  logic [OUTER_W-1:0] word_outer_history_reg[LATENCY];
  logic [`ARX_BANKS*OUTER_W-1:0] outer_history_reg[2];
  logic [LANES*SYM_W-1:0] aligned_dec_history_reg[2];
  logic [LANES*REL_W-1:0] aligned_rel_past_reg;

  // signal scale of the bank named by the word of the last edge, as it was at that edge
  logic [OUTER_W-1:0] word_outer;

  assign word_outer = outer_history_reg[0][version_history_reg[0]*OUTER_W+:OUTER_W];

  always_ff @(posedge clk) begin
    rst_history_reg <= {rst_history_reg[LATENCY-1:0], rst_n};
    valid_history_reg <= {valid_history_reg[LATENCY-1:0], s_valid};
    enable_history_reg <= {enable_history_reg[LATENCY-1:0], enable};
    version_history_reg <= {version_history_reg[MAX_TAP-1:0], s_version};
    expected_past_reg <= expected;
    dec_history_reg <= {s_dec, dec_history_reg[0:SLICER_AGE]};
    err_history_reg <= {s_err, err_history_reg[0:SLICER_AGE-1]};
    slicer_thr_history_reg <= {cfg_slicer_rel_thr, slicer_thr_history_reg[0:LATENCY-1]};
    word_outer_history_reg <= {word_outer, word_outer_history_reg[0:LATENCY-2]};
    outer_history_reg <= {outer, outer_history_reg[0]};
    aligned_dec_history_reg <= {aligned_dec, aligned_dec_history_reg[0]};
    aligned_rel_past_reg <= aligned_rel;
  end

  logic armed;
  logic valid_expected;

  assign armed = rst_n & reset_seen_reg & (&rst_history_reg);
  assign valid_expected = (&rst_history_reg) & valid_history_reg[LATENCY];

  // The margin limits take a bank's scale from the edge before a word enters and the slicer limits
  // from the edge it enters, so the scale of the bank that the word names must not change between.
  logic outer_ok;

  assign outer_ok = word_outer == outer_history_reg[1][version_history_reg[0]*OUTER_W+:OUTER_W];

  // every tap holds the bank named by the version of its own word
  logic bank_ok;

  always_comb begin
    logic [TABLE_W-1:0] bank;
    bank_ok = 1'b1;
    for (int tap = 0; tap <= MAX_TAP; tap++) begin
      bank = version_history_reg[tap] ? expected_past_reg[TABLE_W+:TABLE_W] :
          expected_past_reg[0+:TABLE_W];
      if (tap_read(tap) && table_taps[tap*TABLE_W+:TABLE_W] != bank) bank_ok = 1'b0;
    end
  end

  // delivered word against either source
  logic detector_ok;
  logic slicer_ok;
  logic disagree_ok;

  always_comb begin
    int magnitude;
    int count;
    int expected_rel;
    int limit[3];

    detector_ok = m_dec == aligned_dec_history_reg[0] && m_rel == aligned_rel_past_reg;

    slicer_ok = m_dec == dec_history_reg[SLICER_AGE];
    // the slicer's thresholds apply at (R * outer) >> 7 of the word's bank
    for (int i = 0; i < 3; i++) begin
      limit[i] = (int'(slicer_thr_history_reg[LATENCY][i*MARGIN_W+:MARGIN_W]) *
                  int'(word_outer_history_reg[LATENCY-1])) >>> RELATIVE_FRAC;
    end
    for (int n = 0; n < LANES; n++) begin
      magnitude = int'($signed(err_history_reg[SLICER_AGE][n*ERR_W+:ERR_W]));
      magnitude = magnitude < 0 ? -magnitude : magnitude;
      expected_rel = 3;
      for (int i = 0; i < 3; i++) begin
        if (magnitude >= limit[i]) expected_rel--;
      end
      if (int'(m_rel[n*REL_W+:REL_W]) != expected_rel) slicer_ok = 1'b0;
    end

    count = 0;
    for (int n = 0; n < LANES; n++) begin
      if (aligned_dec_history_reg[1][n*SYM_W+:SYM_W] != dec_history_reg[SLICER_AGE+1][n*SYM_W+:SYM_W]) begin
        count++;
      end
    end
    disagree_ok = int'(m_disagree) == count;
  end

`ifdef FORMAL
  logic [LATENCY+1:0] formal_age_reg;
  logic settled;

  initial formal_age_reg = '0;

  always @(posedge clk) begin
    formal_age_reg <= {formal_age_reg[LATENCY:0], 1'b1};
  end

  assign settled = formal_age_reg[LATENCY+1];

  f_valid_latency :
  assert property (@(posedge clk) !settled || !rst_n || (m_valid == valid_expected));
  f_valid_reset :
  assert property (@(posedge clk) !formal_age_reg[0] || rst_history_reg[0] || !m_valid);
  f_bank :
  assert property (@(posedge clk) !settled || bank_ok);
  f_outer :
  assert property (@(posedge clk) !settled || outer_ok);
  f_detector :
  assert property (@(posedge clk) !settled || !enable_history_reg[LATENCY] || detector_ok);
  f_slicer :
  assert property (@(posedge clk) !settled || enable_history_reg[LATENCY] || slicer_ok);
  f_disagree :
  assert property (@(posedge clk) !settled || disagree_ok);
`else
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_reg) m_valid == valid_expected);

  a_valid_reset :
  assert property (@(posedge clk) !rst_n |=> !m_valid);

  a_bank :
  assert property (@(posedge clk) disable iff (!armed) bank_ok);

  a_outer :
  assert property (@(posedge clk) disable iff (!armed) outer_ok);

  a_detector :
  assert property (@(posedge clk) disable iff (!armed) enable_history_reg[LATENCY] |-> detector_ok);

  a_slicer :
  assert property (@(posedge clk) disable iff (!armed) !enable_history_reg[LATENCY] |-> slicer_ok);

  a_disagree :
  assert property (@(posedge clk) disable iff (!armed) disagree_ok);
`endif

  // The threshold and enable inputs carry the setting in force after the edge, so the limits of
  // both banks and the enable copy change at the edge that commits them. The slicer limit uses the
  // signal scale of the cycle before that edge, and the margin limit squares the one before it.
  localparam int BANKS = `ARX_BANKS;
  localparam int LIMIT_W = MARGIN_W + 1;
  localparam int SQUARE_FRAC = 2 * RELATIVE_FRAC - 1;

  /* verilator lint_off PROCASSINIT */
  logic                        limits_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [   BANKS*OUTER_W-1:0] outer_older_reg;
  logic [ BANKS*3*LIMIT_W-1:0] margin_expected_reg;
  logic [BANKS*3*MARGIN_W-1:0] slicer_expected_reg;
  logic                        enable_expected_reg;
  logic [ BANKS*3*LIMIT_W-1:0] margin_expected;
  logic [BANKS*3*MARGIN_W-1:0] slicer_expected;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int level = 0; level < 3; level++) begin
        automatic longint older = longint'(outer_older_reg[bank*OUTER_W+:OUTER_W]);
        automatic longint newer = longint'(outer[bank*OUTER_W+:OUTER_W]);
        automatic longint margin = (longint'(cfg_rel_thr[level*MARGIN_W+:MARGIN_W]) * older *
            older) >>> SQUARE_FRAC;
        automatic longint slicer = (longint'(cfg_slicer_rel_thr[level*MARGIN_W+:MARGIN_W]) *
            newer) >>> RELATIVE_FRAC;
        margin_expected[(bank*3+level)*LIMIT_W+:LIMIT_W] =
            margin >= (64'sd1 <<< LIMIT_W) ? '1 : LIMIT_W'(margin);
        slicer_expected[(bank*3+level)*MARGIN_W+:MARGIN_W] =
            slicer >= (64'sd1 <<< MARGIN_W) ? '1 : MARGIN_W'(slicer);
      end
    end
  end

  always_ff @(posedge clk) begin
    limits_seen_reg <= reset_seen_reg;
    outer_older_reg <= outer;
    enable_expected_reg <= enable;
    margin_expected_reg <= margin_expected;
    slicer_expected_reg <= slicer_expected;
  end

  limits_apply_with_set :
  assert property (@(posedge clk) limits_seen_reg |->
      margin_limit == margin_expected_reg && slicer_limit == slicer_expected_reg &&
      enable_copy == enable_expected_reg);

endmodule

bind arx_mlse arx_mlse_sva #(
    .LANES   (LANES),
    .DECODERS(DECODERS),
    .BLOCK   (BLOCK),
    .ACQ     (ACQ),
    .TRUNC   (TRUNC),
    .MAX_TAP (MAX_TAP)
) u_arx_mlse_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .s_version         (s_version),
    .s_valid           (s_valid),
    .s_dec             (s_dec),
    .s_err             (s_err),
    .expected          (expected),
    .outer             (outer),
    .enable            (enable),
    .cfg_slicer_rel_thr(cfg_slicer_rel_thr),
    .m_dec             (m_dec),
    .m_rel             (m_rel),
    .m_valid           (m_valid),
    .m_disagree        (m_disagree),
    .table_taps        (table_taps),
    .aligned_dec       (aligned_dec),
    .aligned_rel       (aligned_rel),
    .cfg_rel_thr       (cfg_rel_thr),
    .margin_limit      (margin_limit_reg),
    .slicer_limit      (slicer_limit_reg),
    .enable_copy       (enable_reg[0])
);
