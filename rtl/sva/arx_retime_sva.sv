`include "arx_defs.vh"

module arx_retime_sva #(
    parameter int LANES = 144,
    parameter int SAT_LATENCY = 2,
    parameter int SLOPE_REACH = 1,
    parameter int ESTIMATE_W = 16,
    parameter int CORR_W = 8,
    parameter int TABLE_W = `ARX_LEVELS * `ARX_LEVELS * CORR_W,
    parameter int SCALED_GAIN_W = `ARX_RETIME_GAIN_W + `ARX_RECIP_W - `ARX_RECIP_FRAC
) (
    input logic                                              clk,
    input logic                                              rst_n,
    input logic [                        LANES*`ARX_Y_W-1:0] s_data,
    input logic                                              s_valid,
    input logic                                              s_version,
    input logic [                                 LANES-1:0] s_sat,
    input logic [                                 LANES-1:0] s_sat_sign,
    input logic [                      LANES*`ARX_SYM_W-1:0] s_dec,
    input logic [                            `ARX_TED_W-1:0] s_ted,
    input logic [   `ARX_BANKS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] level,
    input logic [               `ARX_BANKS*`ARX_RECIP_W-1:0] recip,
    input logic                                              enable,
    input logic [                    `ARX_RETIME_GAIN_W-1:0] cfg_gain,
    input logic [                          `ARX_SHIFT_W-1:0] cfg_shift,
    input logic [`ARX_SLOPE_WEIGHTS*`ARX_SLOPE_WEIGHT_W-1:0] cfg_weight,
    input logic [                        LANES*`ARX_Y_W-1:0] m_data,
    input logic                                              m_valid,
    input logic                                              m_version,
    input logic [                                 LANES-1:0] m_sat_high,
    input logic [                                 LANES-1:0] m_sat_low,
    input logic [                            ESTIMATE_W-1:0] estimate_reg,
    input logic [                               TABLE_W-1:0] correction_reg,
    input logic [              `ARX_BANKS*SCALED_GAIN_W-1:0] scaled_gain_copy,
    input logic [                          `ARX_SHIFT_W-1:0] shift_copy,
    input logic                                              enable_copy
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

  localparam int Y_W = `ARX_Y_W;
  localparam int SYM_W = `ARX_SYM_W;
  localparam int TED_W = `ARX_TED_W;
  localparam int LEVELS = `ARX_LEVELS;
  localparam int LEVEL_W = `ARX_LEVEL_W;
  localparam int SET_W = LEVELS * LEVEL_W;
  localparam int BANKS = `ARX_BANKS;
  localparam int WORD_W = LANES * Y_W;
  localparam int DEC_WORD_W = LANES * SYM_W;
  localparam int WIDE = SLOPE_REACH > 1 ? 1 : 0;
  localparam int LATENCY = 8 + WIDE;
  localparam int SETTING_AGE = 4;
  localparam int ENABLE_AGE = SETTING_AGE + WIDE;
  localparam int TABLE_AGE = LATENCY - 1;
  localparam int WEIGHTS = `ARX_SLOPE_WEIGHTS;
  localparam int WEIGHT_W = `ARX_SLOPE_WEIGHT_W;
  localparam int ENTRY_W = `ARX_SLOPE_ENTRY_W;
  localparam int ENTRY_SHIFT = `ARX_SLOPE_WEIGHT_FRAC + 8 - `ARX_SLOPE_ENTRY_FRAC;
  localparam longint ENTRY_ROUND = 64'sd1 <<< (ENTRY_SHIFT - 1);
  localparam int MAIN = `ARX_MAIN_TAP;
  localparam int SAT_AGE = LATENCY + SAT_LATENCY;

  function automatic longint clamp(input longint value, input int width);
    longint high;
    high  = (64'sd1 <<< (width - 1)) - 1;
    clamp = value > high ? high : (value < -high - 1 ? -high - 1 : value);
  endfunction

  function automatic int target(input logic [LEVELS*LEVEL_W-1:0] levels, input int index);
    target = int'($signed(levels[index*LEVEL_W+:LEVEL_W]));
  endfunction

  // history, element k holds the value sampled k + 1 edges ago
  logic [LATENCY-1:0] rst_history_reg;
  logic [LATENCY-1:0] valid_history_reg;
  logic [LATENCY-1:0] version_history_reg;
  logic [ENABLE_AGE-1:0] enable_history_reg;
  logic [WORD_W-1:0] data_history_reg[LATENCY];
  logic [DEC_WORD_W-1:0] dec_history_reg[LATENCY-1];
  logic [LANES-1:0] sat_history_reg[SAT_AGE+1];
  logic [LANES-1:0] sign_history_reg[SAT_AGE+1];
  logic [TED_W-1:0] ted_history_reg[SETTING_AGE];
  logic [`ARX_RETIME_GAIN_W-1:0] gain_history_reg[3];
  logic [`ARX_BANKS*`ARX_RECIP_W-1:0] recip_history_reg[3];
  logic [`ARX_SHIFT_W-1:0] shift_history_reg[2];
  logic [BANKS*SET_W-1:0] level_history_reg[TABLE_AGE-4];
  logic [WEIGHTS*WEIGHT_W-1:0] weight_history_reg[TABLE_AGE-4];
  logic [ESTIMATE_W-1:0] estimate_history_reg[TABLE_AGE-6];
  logic [TABLE_W-1:0] correction_past_reg;

  always_ff @(posedge clk) begin
    rst_history_reg <= {rst_history_reg[LATENCY-2:0], rst_n};
    valid_history_reg <= {valid_history_reg[LATENCY-2:0], s_valid};
    version_history_reg <= {version_history_reg[LATENCY-2:0], s_version};
    enable_history_reg <= {enable_history_reg[ENABLE_AGE-2:0], enable};
    data_history_reg <= {s_data, data_history_reg[0:LATENCY-2]};
    dec_history_reg <= {s_dec, dec_history_reg[0:LATENCY-3]};
    sat_history_reg <= {s_sat, sat_history_reg[0:SAT_AGE-1]};
    sign_history_reg <= {s_sat_sign, sign_history_reg[0:SAT_AGE-1]};
    ted_history_reg <= {s_ted, ted_history_reg[0:SETTING_AGE-2]};
    gain_history_reg <= {cfg_gain, gain_history_reg[0:1]};
    recip_history_reg <= {recip, recip_history_reg[0:1]};
    shift_history_reg <= {cfg_shift, shift_history_reg[0]};
    level_history_reg <= {level, level_history_reg[0:TABLE_AGE-6]};
    weight_history_reg <= {cfg_weight, weight_history_reg[0:TABLE_AGE-6]};
    estimate_history_reg[0] <= estimate_reg;
    for (int age = 1; age < TABLE_AGE - 6; age++) begin
      estimate_history_reg[age] <= estimate_history_reg[age-1];
    end
    correction_past_reg <= correction_reg;
  end

  // the flags of a word and of the word before it are older than its data, so their history is
  // counted from time zero
  /* verilator lint_off PROCASSINIT */
  logic [SAT_AGE:0] sat_filled_reg = '0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk) begin
    sat_filled_reg <= {sat_filled_reg[SAT_AGE-1:0], 1'b1};
  end

  // every history is filled once reset has been high for a whole latency
  logic armed;
  logic valid_expected;

  assign armed = rst_n & reset_seen_reg & (&rst_history_reg) & sat_filled_reg[SAT_AGE];
  assign valid_expected = (&rst_history_reg) & valid_history_reg[LATENCY-1];

  // stage checks against the port timing, word w sampled at edge f
  logic estimate_ok;
  logic table_ok;
  logic data_ok;
  logic flags_ok;
  logic [SET_W-1:0] level_word;

  // word w takes the targets of the bank named by its own version
  assign level_word = level_history_reg[TABLE_AGE-5][version_history_reg[TABLE_AGE-1]*SET_W+:SET_W];

  // decision of lane n of word w at the output edge, lanes outside the word from its neighbours
  function automatic int decision(input int n);
    if (n < 0) decision = int'(dec_history_reg[LATENCY-2][(LANES+n)*SYM_W+:SYM_W]);
    else if (n >= LANES) decision = int'(dec_history_reg[LATENCY-4][(n-LANES)*SYM_W+:SYM_W]);
    else decision = int'(dec_history_reg[LATENCY-3][n*SYM_W+:SYM_W]);
  endfunction

  always_comb begin
    longint sum;
    longint gain;
    longint estimate;
    longint scaled;
    longint weight;
    int correction;
    int select;
    int y;
    int total;
    int corrected;
    int expected;
    logic clipped;
    logic low;

    // t(w) at edge f + 6, from TED at f + 2 .. f + 4, the shift at f + 4, and the gain and the
    // reciprocal of the word's bank at f + 3
    sum = longint'($signed(ted_history_reg[3])) + longint'($signed(ted_history_reg[2])) +
        longint'($signed(ted_history_reg[1]));
    gain = (longint'(gain_history_reg[2]) *
            longint'(recip_history_reg[2][version_history_reg[5]*`ARX_RECIP_W+:`ARX_RECIP_W])) >>>
        `ARX_RECIP_FRAC;
    estimate = clamp((sum * gain) >>> shift_history_reg[1], ESTIMATE_W);
    estimate_ok = longint'($signed(estimate_reg)) == estimate;

    // table of word w at edge f + 7, or entries at f + 8 in the wide form, from t(w) of edge f + 6
    // and the targets and weights sampled at f + 4
    table_ok = 1'b1;
    if (WIDE == 0) begin
      for (int i = 0; i < LEVELS; i++) begin
        for (int j = 0; j < LEVELS; j++) begin
          scaled = longint'($signed(estimate_history_reg[TABLE_AGE-7])) *
              (longint'(target(level_word, j)) - longint'(target(level_word, i)));
          correction = int'($signed(correction_reg[(i*LEVELS+j)*CORR_W+:CORR_W]));
          if (longint'(correction) != clamp(scaled >>> 8, CORR_W)) table_ok = 1'b0;
        end
      end
    end else begin
      for (int k = 0; k < WEIGHTS; k++) begin
        weight = longint'($signed(weight_history_reg[TABLE_AGE-5][k*WEIGHT_W+:WEIGHT_W]));
        for (int j = 0; j < LEVELS; j++) begin
          scaled = longint'($signed(estimate_history_reg[TABLE_AGE-7])) * weight *
              longint'(target(level_word, j));
          correction = int'($signed(correction_reg[(k*LEVELS+j)*ENTRY_W+:ENTRY_W]));
          if (longint'(correction) != clamp((scaled + ENTRY_ROUND) >>> ENTRY_SHIFT, ENTRY_W))
            table_ok = 1'b0;
        end
      end
    end

    // output word w at edge f + 8, f + 9 in the wide form
    data_ok  = 1'b1;
    flags_ok = 1'b1;
    for (int n = 0; n < LANES; n++) begin
      y = int'($signed(data_history_reg[LATENCY-1][n*Y_W+:Y_W]));
      if (WIDE == 0) begin
        select = decision(n - 1) * LEVELS + decision(n + 1);
        correction = int'($signed(correction_past_reg[select*CORR_W+:CORR_W]));
        corrected = int'(clamp(longint'(y) + longint'(correction), Y_W));
      end else begin
        total = 4 * y + 2;
        for (int k = -SLOPE_REACH; k <= SLOPE_REACH; k++) begin
          select = (k + SLOPE_REACH) * LEVELS + decision(n + k);
          total += int'($signed(correction_past_reg[select*ENTRY_W+:ENTRY_W]));
        end
        corrected = int'(clamp(longint'(total) >>> 2, Y_W));
      end

      // the lane of a sample saturated at the ingress keeps y, its main-tap sample is n - MAIN
      clipped = n >= MAIN ? sat_history_reg[SAT_AGE-1][n-MAIN] :
          sat_history_reg[SAT_AGE][LANES-MAIN+n];
      expected = enable_history_reg[ENABLE_AGE-1] && !clipped ? corrected : y;
      if (int'($signed(m_data[n*Y_W+:Y_W])) != expected) data_ok = 1'b0;

      // clip side of the same main-tap sample for the detector
      low = n >= MAIN ? sign_history_reg[SAT_AGE-1][n-MAIN] :
          sign_history_reg[SAT_AGE][LANES-MAIN+n];
      if (m_sat_high[n] != (clipped & ~low) || m_sat_low[n] != (clipped & low)) flags_ok = 1'b0;
    end
  end

  // an all-zero table passes every lane unchanged
  logic zero_table_ok;

  assign zero_table_ok = |correction_past_reg || m_data == data_history_reg[LATENCY-1];

`ifdef FORMAL
  // the solver starts from arbitrary state, so every check waits for a full history
  logic [LATENCY-1:0] formal_age_reg;
  logic settled;
  logic bypass_ok;

  initial formal_age_reg = '0;

  always @(posedge clk) begin
    formal_age_reg <= {formal_age_reg[LATENCY-2:0], 1'b1};
  end

  assign settled   = formal_age_reg[LATENCY-1];
  assign bypass_ok = enable_history_reg[ENABLE_AGE-1] || m_data == data_history_reg[LATENCY-1];

  f_valid_latency :
  assert property (@(posedge clk) !settled || !rst_n || (m_valid == valid_expected));
  f_valid_reset :
  assert property (@(posedge clk) !formal_age_reg[0] || rst_history_reg[0] || !m_valid);
  f_bypass :
  assert property (@(posedge clk) !settled || !armed || bypass_ok);
  f_version_latency :
  assert property (@(posedge clk) !settled || !armed || m_version == version_history_reg[LATENCY-1]);
  f_estimate :
  assert property (@(posedge clk) !settled || !armed || estimate_ok);
  f_table :
  assert property (@(posedge clk) !settled || !armed || table_ok);
  f_data :
  assert property (@(posedge clk) !settled || !armed || data_ok);
  f_flags :
  assert property (@(posedge clk) !settled || !armed || flags_ok);
  f_zero_table :
  assert property (@(posedge clk) !settled || !armed || zero_table_ok);
`else
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_reg) m_valid == valid_expected);

  a_valid_reset :
  assert property (@(posedge clk) !rst_n |=> !m_valid);

  a_bypass :
  assert property (@(posedge clk) disable iff (!armed) !$past(
      enable, ENABLE_AGE
  ) |-> m_data == $past(
      s_data, LATENCY
  ));

  a_version_latency :
  assert property (@(posedge clk) disable iff (!armed) m_version == version_history_reg[LATENCY-1]);

  a_estimate :
  assert property (@(posedge clk) disable iff (!armed) estimate_ok);

  a_table :
  assert property (@(posedge clk) disable iff (!armed) table_ok);

  a_data :
  assert property (@(posedge clk) disable iff (!armed) data_ok);

  a_flags :
  assert property (@(posedge clk) disable iff (!armed) flags_ok);

  a_zero_table :
  assert property (@(posedge clk) disable iff (!armed) zero_table_ok);
`endif

  // The gain, shift and enable inputs carry the setting in force after the edge, so each copy
  // changes at the edge that commits it. A gain product uses the reciprocal of the cycle before.
  localparam int RECIP_W = `ARX_RECIP_W;

  /* verilator lint_off PROCASSINIT */
  logic                           copies_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [BANKS*SCALED_GAIN_W-1:0] scaled_gain_expected_reg;
  logic [       `ARX_SHIFT_W-1:0] shift_expected_reg;
  logic                           enable_expected_reg;

  always_ff @(posedge clk) begin
    copies_seen_reg <= reset_seen_reg;
    shift_expected_reg <= cfg_shift;
    enable_expected_reg <= enable;
    for (int bank = 0; bank < BANKS; bank++) begin
      scaled_gain_expected_reg[bank*SCALED_GAIN_W+:SCALED_GAIN_W] <= SCALED_GAIN_W'(
          (64'(cfg_gain) * 64'(recip[bank*RECIP_W+:RECIP_W])) >> `ARX_RECIP_FRAC);
    end
  end

  settings_apply_with_set :
  assert property (@(posedge clk) copies_seen_reg |->
      scaled_gain_copy == scaled_gain_expected_reg && shift_copy == shift_expected_reg &&
      enable_copy == enable_expected_reg);

endmodule

bind arx_retime arx_retime_sva #(
    .LANES        (LANES),
    .SAT_LATENCY  (SAT_LATENCY),
    .SLOPE_REACH  (SLOPE_REACH),
    .ESTIMATE_W   (ESTIMATE_W),
    .CORR_W       (CORR_W),
    .TABLE_W      (TABLE_W),
    .SCALED_GAIN_W(SCALED_GAIN_W)
) u_arx_retime_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_data          (s_data),
    .s_valid         (s_valid),
    .s_version       (s_version),
    .s_sat           (s_sat),
    .s_sat_sign      (s_sat_sign),
    .s_dec           (s_dec),
    .s_ted           (s_ted),
    .level           (level),
    .recip           (recip),
    .enable          (enable),
    .cfg_gain        (cfg_gain),
    .cfg_shift       (cfg_shift),
    .cfg_weight      (cfg_weight),
    .m_data          (m_data),
    .m_valid         (m_valid),
    .m_version       (m_version),
    .m_sat_high      (m_sat_high),
    .m_sat_low       (m_sat_low),
    .estimate_reg    (estimate_reg),
    .correction_reg  (correction_reg),
    .scaled_gain_copy({scaled_gain_reg[1], scaled_gain_reg[0]}),
    .shift_copy      (shift_reg),
    .enable_copy     (enable_reg[0])
);
