`include "arx_defs.vh"

module arx_retime #(
    parameter integer LANES       = 144,
    parameter integer SAT_LATENCY = 2,
    parameter integer SLOPE_REACH = 1
) (
    input  wire                                           clk,
    input  wire                                           rst_n,
    input  wire [                     LANES*`ARX_Y_W-1:0] s_data,
    input  wire                                           s_valid,
    input  wire                                           s_version,
    input  wire [                              LANES-1:0] s_sat,
    input  wire [                              LANES-1:0] s_sat_sign,
    input  wire [                   LANES*`ARX_SYM_W-1:0] s_dec,
    input  wire [                         `ARX_TED_W-1:0] s_ted,
    input  wire [`ARX_BANKS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] level,
    input  wire [            `ARX_BANKS*`ARX_RECIP_W-1:0] recip,
    input  wire                                           enable,
    input  wire [                 `ARX_RETIME_GAIN_W-1:0] cfg_gain,
    input  wire [                       `ARX_SHIFT_W-1:0] cfg_shift,
    input  wire [`ARX_SLOPE_WEIGHTS*`ARX_SLOPE_WEIGHT_W-1:0] cfg_weight,
    output wire [                     LANES*`ARX_Y_W-1:0] m_data,
    output wire                                           m_valid,
    output wire                                           m_version,
    output wire [                              LANES-1:0] m_sat_high,
    output wire [                              LANES-1:0] m_sat_low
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
  localparam integer TABLE_W = LEVELS * LEVELS * CORR_W;
  localparam integer SELECT_W = 2 * SYM_W;
  localparam integer WORD_W = LANES * Y_W;
  localparam integer DEC_WORD_W = LANES * SYM_W;
  localparam integer Y_DEPTH = 7;
  localparam integer DEC_DEPTH = 5;
  localparam integer VALID_DEPTH = 8;
  localparam integer ENABLE_DEPTH = 3;
  localparam integer SETTING_AGE = 4;
  localparam integer LAST = LANES - 1;
  localparam integer MAIN = `ARX_MAIN_TAP;
  localparam integer SAT_DEPTH = Y_DEPTH + SAT_LATENCY;

  // delay lines
  reg [Y_DEPTH*WORD_W-1:0] y_delay_reg;
  reg [DEC_DEPTH*DEC_WORD_W-1:0] dec_delay_reg;
  reg [SYM_W-1:0] dec_last_reg;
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
  reg [SLOPES*SLOPE_W-1:0] slope_reg;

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
  wire [SLOPES*SLOPE_W-1:0] slope_next;
  wire [TABLE_W-1:0] correction_next;
  wire [WORD_W-1:0] y_word;
  wire [DEC_WORD_W-1:0] dec_word;
  wire [SET_W-1:0] level_word;
  wire [SYM_W-1:0] dec_first_following;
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
    slope_reg    <= slope_next;
  end

  // slopes and correction table, c[i][j] at element 4i + j
  genvar i;
  genvar j;

  generate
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
  endgenerate

  always @(posedge clk) begin
    correction_reg <= correction_next;
  end

  // per-lane select and saturating add
  assign y_word = y_delay_reg[(Y_DEPTH-1)*WORD_W+:WORD_W];
  assign dec_word = dec_delay_reg[(DEC_DEPTH-1)*DEC_WORD_W+:DEC_WORD_W];
  assign dec_first_following = dec_delay_reg[(DEC_DEPTH-2)*DEC_WORD_W+:SYM_W];

  // flag of the main-tap sample of every lane, from the word before for the first MAIN lanes
  assign sat_word = sat_delay_reg[(SAT_DEPTH-1)*LANES+:LANES];
  assign sat_main = {sat_word[LANES-MAIN-1:0], sat_last_reg};
  assign sign_word = sign_delay_reg[(SAT_DEPTH-1)*LANES+:LANES];
  assign sign_main = {sign_word[LANES-MAIN-1:0], sign_last_reg};

  genvar lane;

  generate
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
        assign following = dec_first_following;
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
  endgenerate

  // data registers load in every cycle, in reset too
  always @(posedge clk) begin
    y_delay_reg    <= {y_delay_reg[(Y_DEPTH-1)*WORD_W-1:0], s_data};
    dec_delay_reg  <= {dec_delay_reg[(DEC_DEPTH-1)*DEC_WORD_W-1:0], s_dec};
    dec_last_reg   <= dec_word[LAST*SYM_W+:SYM_W];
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
