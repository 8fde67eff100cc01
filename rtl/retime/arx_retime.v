`include "arx_defs.vh"

module arx_retime #(
    parameter integer LANES       = 144,
    parameter integer SAT_LATENCY = 2,
    parameter integer SLOPE_REACH = 1
) (
    input  wire                                              clk,
    input  wire                                              rst_n,
    input  wire [                        LANES*`ARX_Y_W-1:0] s_data,
    input  wire                                              s_valid,
    input  wire                                              s_version,
    input  wire [                                 LANES-1:0] s_sat,
    input  wire [                                 LANES-1:0] s_sat_sign,
    input  wire [                      LANES*`ARX_SYM_W-1:0] s_dec,
    input  wire [                            `ARX_TED_W-1:0] s_ted,
    input  wire [   `ARX_BANKS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] level,
    input  wire [               `ARX_BANKS*`ARX_RECIP_W-1:0] recip,
    input  wire                                              enable,
    input  wire [                    `ARX_RETIME_GAIN_W-1:0] cfg_gain,
    input  wire [                          `ARX_SHIFT_W-1:0] cfg_shift,
    input  wire [`ARX_SLOPE_WEIGHTS*`ARX_SLOPE_WEIGHT_W-1:0] cfg_weight,
    output wire [                        LANES*`ARX_Y_W-1:0] m_data,
    output wire                                              m_valid,
    output wire                                              m_version,
    output wire [                                 LANES-1:0] m_sat_high,
    output wire [                                 LANES-1:0] m_sat_low
);

  localparam integer Y_W = `ARX_Y_W;
  localparam integer SYM_W = `ARX_SYM_W;
  localparam integer TED_W = `ARX_TED_W;
  localparam integer LEVELS = `ARX_LEVELS;
  localparam integer LEVEL_W = `ARX_LEVEL_W;
  localparam integer SET_W = LEVELS * LEVEL_W;
  localparam integer GAIN_W = `ARX_RETIME_GAIN_W;
  localparam integer SHIFT_W = `ARX_SHIFT_W;
  localparam integer RECIP_W = `ARX_RECIP_W;
  localparam integer RECIP_FRAC = `ARX_RECIP_FRAC;
  localparam integer SCALED_GAIN_W = GAIN_W + RECIP_W - RECIP_FRAC;
  localparam integer PAIR_W = TED_W + 1;
  localparam integer SUM_W = TED_W + 2;
  localparam integer PAIR_PRODUCT_W = PAIR_W + SCALED_GAIN_W;
  localparam integer TED_PRODUCT_W = TED_W + SCALED_GAIN_W;
  localparam integer PRODUCT_W = SUM_W + SCALED_GAIN_W;
  localparam integer ESTIMATE_W = 16;
  localparam integer SLOPE_W = LEVEL_W + 1;
  localparam integer SLOPES = LEVELS * (LEVELS - 1);
  localparam integer SCALE_W = ESTIMATE_W + SLOPE_W;
  localparam integer SCALE_SHIFT = 8;
  localparam integer CORR_W = 8;
  localparam integer WEIGHTS = 2 * SLOPE_REACH + 1;
  localparam integer WEIGHT_W = `ARX_SLOPE_WEIGHT_W;
  localparam integer WEIGHT_BUS_W = `ARX_SLOPE_WEIGHTS * WEIGHT_W;
  localparam integer ENTRY_W = `ARX_SLOPE_ENTRY_W;
  localparam integer TABLE_W =
      SLOPE_REACH > 1 ? WEIGHTS * LEVELS * ENTRY_W : LEVELS * LEVELS * CORR_W;
  localparam integer EDGE_W = SLOPE_REACH * SYM_W;
  localparam integer TOTAL_W = Y_W + `ARX_SLOPE_ENTRY_FRAC + 2;
  localparam integer SELECT_W = 2 * SYM_W;
  localparam integer WORD_W = LANES * Y_W;
  localparam integer DEC_WORD_W = LANES * SYM_W;
  localparam integer WIDE = SLOPE_REACH > 1 ? 1 : 0;
  localparam integer Y_DEPTH = 7 + WIDE;
  localparam integer DEC_DEPTH = 5 + WIDE;
  localparam integer VALID_DEPTH = 8 + WIDE;
  localparam integer ENABLE_DEPTH = 3 + WIDE;
  localparam integer SETTING_AGE = 4;
  localparam integer LAST = LANES - 1;
  localparam integer MAIN = `ARX_MAIN_TAP;
  localparam integer SAT_DEPTH = Y_DEPTH + SAT_LATENCY;

  // delay lines
  reg [Y_DEPTH*WORD_W-1:0] y_delay_reg;
  reg [DEC_DEPTH*DEC_WORD_W-1:0] dec_delay_reg;
  reg [EDGE_W-1:0] dec_last_reg;
  reg [VALID_DEPTH-1:0] valid_reg;
  reg [VALID_DEPTH-1:0] version_reg;
  reg [SAT_DEPTH*LANES-1:0] sat_delay_reg;
  reg [MAIN-1:0] sat_last_reg;
  reg [SAT_DEPTH*LANES-1:0] sign_delay_reg;
  reg [MAIN-1:0] sign_last_reg;

  // word timing sum and estimate
  reg [TED_W-1:0] ted_reg;
  reg [PAIR_W-1:0] pair_reg;
  reg [PAIR_PRODUCT_W-1:0] pair_product_reg;
  reg [TED_PRODUCT_W-1:0] ted_product_reg;
  reg [ESTIMATE_W-1:0] estimate_reg;

  // gain of each bank, scaled by its reciprocal
  reg [SCALED_GAIN_W-1:0] scaled_gain_reg[0:`ARX_BANKS-1];

  // settings of the word
  reg [SHIFT_W-1:0] shift_reg;
  reg [SET_W-1:0] level_reg;
  reg [ENABLE_DEPTH-1:0] enable_reg;

  // correction table and output
  reg [TABLE_W-1:0] correction_reg;
  reg [WORD_W-1:0] data_reg;
  reg [LANES-1:0] sat_high_reg;
  reg [LANES-1:0] sat_low_reg;

  wire [PAIR_W-1:0] pair_next;
  wire [PAIR_PRODUCT_W-1:0] pair_product_next;
  wire [TED_PRODUCT_W-1:0] ted_product_next;
  wire [PRODUCT_W-1:0] pair_product_wide;
  wire [PRODUCT_W-1:0] ted_product_wide;
  wire [PRODUCT_W-1:0] product_sum;
  wire [PRODUCT_W-1:0] product_shifted;
  wire estimate_fits;
  wire [ESTIMATE_W-1:0] estimate_next;
  wire [TABLE_W-1:0] correction_next;
  wire [WORD_W-1:0] y_word;
  wire [DEC_WORD_W-1:0] dec_word;
  wire [SET_W-1:0] level_word;
  wire [EDGE_W-1:0] dec_following;
  wire [LANES-1:0] sat_word;
  wire [LANES-1:0] sat_main;
  wire [LANES-1:0] sign_word;
  wire [LANES-1:0] sign_main;
  wire [WORD_W-1:0] data_next;

  // targets of the bank named by the word's own version
  assign level_word = version_reg[SETTING_AGE-1] ? level[SET_W+:SET_W] : level[0+:SET_W];

  // the products of the gain with both reciprocals change only with a setting or a commit, so
  // they are registered ahead of the word and picked by its version like the targets
  genvar bank;

  generate
    for (bank = 0; bank < `ARX_BANKS; bank = bank + 1) begin : g_bank
      // the dropped bits are the fraction of the reciprocal
      /* verilator lint_off UNUSEDSIGNAL */
      wire [GAIN_W+RECIP_W-1:0] product = cfg_gain * recip[bank*RECIP_W+:RECIP_W];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        scaled_gain_reg[bank] <= product[GAIN_W+RECIP_W-1:RECIP_FRAC];
      end
    end
  endgenerate

  wire [SCALED_GAIN_W-1:0] scaled_gain =
      version_reg[SETTING_AGE-1] ? scaled_gain_reg[1] : scaled_gain_reg[0];

  // neighbour timing sums
  assign pair_next = $signed(s_ted) + $signed(ted_reg);

  // S g is formed as two products because TED(w+1) arrives at the product edge
  assign pair_product_next = $signed(pair_reg) * $signed({1'b0, scaled_gain});
  assign ted_product_next = $signed(s_ted) * $signed({1'b0, scaled_gain});

  always @(posedge clk) begin
    ted_reg          <= s_ted;
    pair_reg         <= pair_next;
    pair_product_reg <= pair_product_next;
    ted_product_reg  <= ted_product_next;
    shift_reg        <= cfg_shift;
    level_reg        <= level_word;
    enable_reg       <= {enable_reg[ENABLE_DEPTH-2:0], enable};
  end

  // timing estimate t
  assign pair_product_wide = {
    {(PRODUCT_W - PAIR_PRODUCT_W) {pair_product_reg[PAIR_PRODUCT_W-1]}}, pair_product_reg
  };
  assign ted_product_wide = {
    {(PRODUCT_W - TED_PRODUCT_W) {ted_product_reg[TED_PRODUCT_W-1]}}, ted_product_reg
  };
  assign product_sum = pair_product_wide + ted_product_wide;
  assign product_shifted = $signed(product_sum) >>> shift_reg;

  assign estimate_fits = &product_shifted[PRODUCT_W-1:ESTIMATE_W-1] |
      ~|product_shifted[PRODUCT_W-1:ESTIMATE_W-1];

  assign estimate_next = estimate_fits ? product_shifted[ESTIMATE_W-1:0] :
      {product_shifted[PRODUCT_W-1], {(ESTIMATE_W - 1) {~product_shifted[PRODUCT_W-1]}}};

  always @(posedge clk) begin
    estimate_reg <= estimate_next;
  end

  // the decisions and the flags of the word in the output stage
  assign y_word = y_delay_reg[(Y_DEPTH-1)*WORD_W+:WORD_W];
  assign dec_word = dec_delay_reg[(DEC_DEPTH-1)*DEC_WORD_W+:DEC_WORD_W];
  assign dec_following = dec_delay_reg[(DEC_DEPTH-2)*DEC_WORD_W+:EDGE_W];

  // flag of the main-tap sample of every lane, from the word before for the first MAIN lanes
  assign sat_word = sat_delay_reg[(SAT_DEPTH-1)*LANES+:LANES];
  assign sat_main = {sat_word[LANES-MAIN-1:0], sat_last_reg};
  assign sign_word = sign_delay_reg[(SAT_DEPTH-1)*LANES+:LANES];
  assign sign_main = {sign_word[LANES-MAIN-1:0], sign_last_reg};

  // full-adder row, carries above sums
  //
  // The carry out of the top bit is dropped, because every sum of the lane fits in TOTAL_W bits.
  /* verilator lint_off UNUSEDSIGNAL */
  function [2*TOTAL_W-1:0] compress;
    input [TOTAL_W-1:0] first;
    input [TOTAL_W-1:0] second;
    input [TOTAL_W-1:0] third;
    reg [TOTAL_W-1:0] carry;
    begin
      carry = (first & second) | (first & third) | (second & third);
      compress = {carry[TOTAL_W-2:0], 1'b0, first ^ second ^ third};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  genvar i;
  genvar j;
  genvar lane;

  generate
    if (SLOPE_REACH == 1) begin : g_pair
      // the two-neighbour form has fixed weights
      wire unused_ok;

      reg [SLOPES*SLOPE_W-1:0] slope_reg;
      wire [SLOPES*SLOPE_W-1:0] slope_next;

      assign unused_ok = &{1'b0, cfg_weight};

      always @(posedge clk) begin
        slope_reg <= slope_next;
      end

      // slopes and correction table, c[i][j] at element 4i + j
      for (i = 0; i < LEVELS; i = i + 1) begin : row
        for (j = 0; j < LEVELS; j = j + 1) begin : column
          if (i == j) begin : diagonal
            assign correction_next[(i*LEVELS+j)*CORR_W+:CORR_W] = {CORR_W{1'b0}};
          end else begin : entry
            localparam integer SLOT = i * (LEVELS - 1) + (j < i ? j : j - 1);

            wire signed [LEVEL_W-1:0] target_from;
            wire signed [LEVEL_W-1:0] target_to;
            wire signed [SLOPE_W-1:0] slope;
            wire signed [SCALE_W-1:0] scaled;
            wire fits;

            assign target_from = level_reg[i*LEVEL_W+:LEVEL_W];
            assign target_to = level_reg[j*LEVEL_W+:LEVEL_W];
            assign slope_next[SLOT*SLOPE_W+:SLOPE_W] = target_to - target_from;

            assign slope = slope_reg[SLOT*SLOPE_W+:SLOPE_W];
            assign scaled = $signed(estimate_reg) * slope;
            assign fits = &scaled[SCALE_W-1:SCALE_SHIFT+CORR_W-1] |
                ~|scaled[SCALE_W-1:SCALE_SHIFT+CORR_W-1];

            assign correction_next[(i*LEVELS+j)*CORR_W+:CORR_W] =
                fits ? scaled[SCALE_SHIFT+:CORR_W] :
                {scaled[SCALE_W-1], {(CORR_W - 1) {~scaled[SCALE_W-1]}}};
          end
        end
      end

      // per-lane select and saturating add
      for (lane = 0; lane < LANES; lane = lane + 1) begin : correct
        wire [SYM_W-1:0] previous;
        wire [SYM_W-1:0] following;
        wire [SELECT_W-1:0] select;
        wire [CORR_W-1:0] correction;
        wire [Y_W-1:0] y;
        wire [Y_W:0] sum;
        wire overflow;
        wire [Y_W-1:0] corrected;
        wire clipped;

        if (lane == 0) begin : first
          assign previous = dec_last_reg;
        end else begin : inner_previous
          assign previous = dec_word[(lane-1)*SYM_W+:SYM_W];
        end

        if (lane == LAST) begin : last
          assign following = dec_following;
        end else begin : inner_following
          assign following = dec_word[(lane+1)*SYM_W+:SYM_W];
        end

        assign select = {previous, following};
        assign correction = correction_reg[select*CORR_W+:CORR_W];
        assign y = y_word[lane*Y_W+:Y_W];
        assign sum = {y[Y_W-1], y} + {{(Y_W + 1 - CORR_W) {correction[CORR_W-1]}}, correction};
        assign overflow = sum[Y_W] ^ sum[Y_W-1];
        assign corrected = overflow ? {sum[Y_W], {(Y_W - 1) {~sum[Y_W]}}} : sum[Y_W-1:0];

        // a sample clipped at the ingress does not move with the sampling instant, so the lane of
        // its main tap is left as it is
        assign clipped = sat_main[lane];

        assign data_next[lane*Y_W+:Y_W] = enable_reg[ENABLE_DEPTH-1] && !clipped ? corrected : y;
      end
    end else if (SLOPE_REACH == `ARX_SLOPE_REACH_WIDE) begin : g_slope
      localparam integer WEIGHT_PRODUCT_W = ESTIMATE_W + WEIGHT_W;
      localparam integer ENTRY_PRODUCT_W = WEIGHT_PRODUCT_W + LEVEL_W;
      localparam integer ENTRY_SHIFT = `ARX_SLOPE_WEIGHT_FRAC + SCALE_SHIFT - `ARX_SLOPE_ENTRY_FRAC;
      localparam signed [ENTRY_PRODUCT_W-1:0] ENTRY_ROUND = 1 << (ENTRY_SHIFT - 1);
      localparam integer ROW_W = LEVELS * ENTRY_W;
      localparam integer WINDOW_W = DEC_WORD_W + 2 * EDGE_W;

      // settings of the word, held until the stage that uses them
      reg [WEIGHT_BUS_W-1:0] weight_reg;
      reg [WEIGHT_BUS_W-1:0] weight_delay_reg;
      reg [2*SET_W-1:0] level_delay_reg;

      reg [WEIGHTS*WEIGHT_PRODUCT_W-1:0] product_reg;
      wire [WEIGHTS*WEIGHT_PRODUCT_W-1:0] product_next;
      wire [SET_W-1:0] level_entry;
      wire [WINDOW_W-1:0] dec_window;

      always @(posedge clk) begin
        weight_reg       <= cfg_weight;
        weight_delay_reg <= weight_reg;
        level_delay_reg  <= {level_delay_reg[SET_W-1:0], level_reg};
        product_reg      <= product_next;
      end

      assign level_entry = level_delay_reg[SET_W+:SET_W];

      // weight products p[k] and entries e[k][j] at element 4 (k + 3) + j
      for (i = 0; i < WEIGHTS; i = i + 1) begin : tap
        wire signed [WEIGHT_W-1:0] weight;
        wire signed [WEIGHT_PRODUCT_W-1:0] product;

        assign weight = weight_delay_reg[i*WEIGHT_W+:WEIGHT_W];
        assign product_next[i*WEIGHT_PRODUCT_W+:WEIGHT_PRODUCT_W] = $signed(estimate_reg) * weight;
        assign product = product_reg[i*WEIGHT_PRODUCT_W+:WEIGHT_PRODUCT_W];

        for (j = 0; j < LEVELS; j = j + 1) begin : entry
          wire signed [LEVEL_W-1:0] target;
          // the bits below the rounding point are dropped
          /* verilator lint_off UNUSEDSIGNAL */
          wire signed [ENTRY_PRODUCT_W-1:0] scaled;
          /* verilator lint_on UNUSEDSIGNAL */
          wire fits;

          assign target = level_entry[j*LEVEL_W+:LEVEL_W];
          assign scaled = product * target + ENTRY_ROUND;
          assign fits = &scaled[ENTRY_PRODUCT_W-1:ENTRY_SHIFT+ENTRY_W-1] |
              ~|scaled[ENTRY_PRODUCT_W-1:ENTRY_SHIFT+ENTRY_W-1];

          assign correction_next[(i*LEVELS+j)*ENTRY_W+:ENTRY_W] =
              fits ? scaled[ENTRY_SHIFT+:ENTRY_W] :
              {scaled[ENTRY_PRODUCT_W-1], {(ENTRY_W - 1) {~scaled[ENTRY_PRODUCT_W-1]}}};
        end
      end

      // decisions of lanes -REACH to LANES + REACH - 1 around the word
      assign dec_window = {dec_following, dec_word, dec_last_reg};

      // per-lane selects, carry-save sum and saturating add
      for (lane = 0; lane < LANES; lane = lane + 1) begin : correct
        wire [WEIGHTS*TOTAL_W-1:0] term;
        wire [Y_W-1:0] y;
        wire [TOTAL_W-1:0] base;
        wire [2*TOTAL_W-1:0] level1_first;
        wire [2*TOTAL_W-1:0] level1_second;
        wire [2*TOTAL_W-1:0] level2_first;
        wire [2*TOTAL_W-1:0] level2_second;
        wire [2*TOTAL_W-1:0] level3;
        wire [2*TOTAL_W-1:0] level4;
        // the two bits below the output LSB are dropped
        /* verilator lint_off UNUSEDSIGNAL */
        wire [TOTAL_W-1:0] total;
        /* verilator lint_on UNUSEDSIGNAL */
        wire fits;
        wire [Y_W-1:0] corrected;
        wire clipped;

        for (j = 0; j < WEIGHTS; j = j + 1) begin : select
          wire [  SYM_W-1:0] symbol;
          wire [  ROW_W-1:0] row;
          wire [ENTRY_W-1:0] entry;

          assign symbol = dec_window[(lane+j)*SYM_W+:SYM_W];
          assign row = correction_reg[j*ROW_W+:ROW_W];
          assign entry = row[symbol*ENTRY_W+:ENTRY_W];
          assign term[j*TOTAL_W+:TOTAL_W] = {{(TOTAL_W - ENTRY_W) {entry[ENTRY_W-1]}}, entry};
        end

        // 4 y + 2, the rounding constant fills the two bits below y
        assign y = y_word[lane*Y_W+:Y_W];
        assign base = {{(TOTAL_W - Y_W - 2) {y[Y_W-1]}}, y, 2'b10};

        // eight rows to two in four full-adder levels
        assign level1_first = compress(base, term[0+:TOTAL_W], term[TOTAL_W+:TOTAL_W]);
        assign level1_second = compress(
            term[2*TOTAL_W+:TOTAL_W], term[3*TOTAL_W+:TOTAL_W], term[4*TOTAL_W+:TOTAL_W]
        );
        assign level2_first = compress(
            level1_first[0+:TOTAL_W], level1_first[TOTAL_W+:TOTAL_W], level1_second[0+:TOTAL_W]
        );
        assign level2_second = compress(
            level1_second[TOTAL_W+:TOTAL_W], term[5*TOTAL_W+:TOTAL_W], term[6*TOTAL_W+:TOTAL_W]
        );
        assign level3 = compress(
            level2_first[0+:TOTAL_W], level2_first[TOTAL_W+:TOTAL_W], level2_second[0+:TOTAL_W]
        );
        assign level4 = compress(
            level3[0+:TOTAL_W], level3[TOTAL_W+:TOTAL_W], level2_second[TOTAL_W+:TOTAL_W]
        );

        assign total = level4[0+:TOTAL_W] + level4[TOTAL_W+:TOTAL_W];
        assign fits = &total[TOTAL_W-1:Y_W+1] | ~|total[TOTAL_W-1:Y_W+1];
        assign corrected =
            fits ? total[2+:Y_W] : {total[TOTAL_W-1], {(Y_W - 1) {~total[TOTAL_W-1]}}};

        assign clipped = sat_main[lane];

        assign data_next[lane*Y_W+:Y_W] = enable_reg[ENABLE_DEPTH-1] && !clipped ? corrected : y;
      end
    end else begin : g_no_reach
      $error("arx_retime: no slope of this reach");
    end
  endgenerate

  always @(posedge clk) begin
    correction_reg <= correction_next;
  end

  // data registers load in every cycle, in reset too
  always @(posedge clk) begin
    y_delay_reg    <= {y_delay_reg[(Y_DEPTH-1)*WORD_W-1:0], s_data};
    dec_delay_reg  <= {dec_delay_reg[(DEC_DEPTH-1)*DEC_WORD_W-1:0], s_dec};
    dec_last_reg   <= dec_word[DEC_WORD_W-1-:EDGE_W];
    version_reg    <= {version_reg[VALID_DEPTH-2:0], s_version};
    sat_delay_reg  <= {sat_delay_reg[(SAT_DEPTH-1)*LANES-1:0], s_sat};
    sat_last_reg   <= sat_word[LANES-1-:MAIN];
    sign_delay_reg <= {sign_delay_reg[(SAT_DEPTH-1)*LANES-1:0], s_sat_sign};
    sign_last_reg  <= sign_word[LANES-1-:MAIN];
    data_reg       <= data_next;
    sat_high_reg   <= sat_main & ~sign_main;
    sat_low_reg    <= sat_main & sign_main;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {VALID_DEPTH{1'b0}};
    end else begin
      valid_reg <= {valid_reg[VALID_DEPTH-2:0], s_valid};
    end
  end

  assign m_data     = data_reg;
  assign m_valid    = valid_reg[VALID_DEPTH-1];
  assign m_version  = version_reg[VALID_DEPTH-1];
  assign m_sat_high = sat_high_reg;
  assign m_sat_low  = sat_low_reg;

endmodule
