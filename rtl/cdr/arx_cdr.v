`include "arx_defs.vh"

module arx_cdr #(
    parameter integer LANES = 144,
    parameter integer SAT_LATENCY = 4,
    parameter integer SLEW_LIMIT = LANES > 144 ? 8 : 4
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire [            LANES*`ARX_SYM_W-1:0] s_dec,
    input  wire [            LANES*`ARX_ERR_W-1:0] s_err,
    input  wire [                `ARX_COUNT_W-1:0] s_trans,
    input  wire [               `ARX_ERRSUM_W-1:0] s_err_sum,
    input  wire [                `ARX_COUNT_W-1:0] s_sat_count,
    input  wire                                    enable,
    input  wire                                    track,
    input  wire                                    restart,
    input  wire [                `ARX_RECIP_W-1:0] s_recip,
    input  wire [                `ARX_SHIFT_W-1:0] cfg_kp_acq,
    input  wire [                `ARX_SHIFT_W-1:0] cfg_ki_acq,
    input  wire [                `ARX_SHIFT_W-1:0] cfg_kp_trk,
    input  wire [                `ARX_SHIFT_W-1:0] cfg_ki_trk,
    input  wire [                `ARX_SHIFT_W-1:0] cfg_kf_acq,
    input  wire [                `ARX_COUNT_W-1:0] cfg_min_trans,
    input  wire [                             3:0] cfg_flock_win,
    input  wire [                `ARX_TIMER_W-1:0] cfg_flock_thr,
    input  wire [       `ARX_CDR_HOLD_SHIFT_W-1:0] cfg_hold_shift,
    output wire [                 `ARX_CODE_W-1:0] m_pi_code,
    output wire [`ARX_SLICES*`ARX_SLICE_TED_W-1:0] m_slice_ted,
    output wire [                  `ARX_TED_W-1:0] m_ted,
    output wire                                    m_ted_update,
    output wire [                 `ARX_FREQ_W-1:0] m_freq,
    output wire                                    m_freq_lock,
    output wire                                    m_hold_ready
);

  localparam integer TED_W = `ARX_TED_W;
  localparam integer CODE_W = `ARX_CODE_W;
  localparam integer FREQ_W = `ARX_FREQ_W;
  localparam integer FRAC = `ARX_LOOP_FRAC;
  localparam integer TIMER_W = `ARX_TIMER_W;
  localparam integer PHASE_INT_W = 8;
  localparam integer PHASE_W = FRAC + PHASE_INT_W;
  localparam integer RECIP_W = `ARX_RECIP_W;
  localparam integer SQUARE_W = 2 * RECIP_W;
  localparam integer GAIN_HEAD = 2;
  localparam integer FD_HEAD = 4;
  localparam integer TERM_SHIFT_W = 6;
  localparam integer TERMS_W = 5;
  localparam integer SHIFTED_W = TED_W + FRAC + GAIN_HEAD;
  localparam integer ACC_W = PHASE_W + 2;
  localparam integer ACC_INT_W = ACC_W - FRAC;
  localparam integer STEP_W = $clog2(SLEW_LIMIT + 1) + 1;
  localparam signed [ACC_INT_W-1:0] STEP_UP = SLEW_LIMIT[ACC_INT_W-1:0];
  localparam signed [ACC_INT_W-1:0] STEP_DOWN = -STEP_UP;
  localparam integer FLOCK_BASE = 4;
  localparam integer FLOCK_TIMER_W = 15 + FLOCK_BASE;
  localparam integer FLOCK_UNIT = 21;
  localparam integer FLOCK_SUM_W = STEP_W + FLOCK_TIMER_W;
  localparam integer DELTA_W = FLOCK_SUM_W + 1;
  localparam integer LIMIT_W = TIMER_W + 2 * FLOCK_TIMER_W;
  localparam integer SCALED_DELTA_W = DELTA_W + FLOCK_UNIT;
  localparam integer ERRSUM_W = `ARX_ERRSUM_W;
  localparam integer PRODUCT_W = TED_W + ERRSUM_W + 1;
  localparam integer FD_W = PRODUCT_W + 1;
  localparam integer FD_SCALED_W = FD_W + FD_HEAD;
  localparam integer SUM_W = SHIFTED_W + 2;
  localparam integer HOLD_SHIFT_W = `ARX_CDR_HOLD_SHIFT_W;
  localparam integer BLOCK_BASE = 4;
  localparam integer BLOCK_TOP = (1 << HOLD_SHIFT_W) - 2;
  localparam integer BLOCK_COUNT_W = BLOCK_TOP;
  localparam integer RISE_W = ACC_W + BLOCK_TOP;
  localparam integer LEVEL_DROP = 2 * BLOCK_BASE;
  localparam integer LEVEL_W = RISE_W - LEVEL_DROP + BLOCK_TOP;
  localparam integer RATE_SUM_W = LEVEL_W + 1;
  localparam integer RATE_DIFF_W = FREQ_W + 1;
  localparam integer CHECK_LOG = `ARX_CDR_RATE_CHECK_LOG;
  localparam integer STEP_VALUE = 1 << (`ARX_CDR_RATE_STEP_LOG + FRAC);
  localparam integer GAP_VALUE = (LANES << (FRAC - `ARX_CDR_RATE_GAP_LOG)) / 72;
  localparam [RATE_DIFF_W-1:0] STEP_BASE = STEP_VALUE[RATE_DIFF_W-1:0];
  localparam [RATE_DIFF_W-1:0] RATE_GAP = GAP_VALUE[RATE_DIFF_W-1:0];
  localparam integer COUNT_W = `ARX_COUNT_W;
  localparam integer OVERLOAD_DEPTH = SAT_LATENCY + 1;
  localparam integer SAT_LIMIT = LANES / 2;

  wire signed [        TED_W-1:0] ted;

  reg         [       CODE_W-1:0] code_reg;
  reg         [       CODE_W-1:0] code_next;
  reg signed  [      PHASE_W-1:0] residual_reg;
  reg signed  [      PHASE_W-1:0] residual_next;
  reg signed  [       FREQ_W-1:0] freq_reg;
  reg signed  [       FREQ_W-1:0] freq_next;

  reg signed  [        ACC_W-1:0] increment_reg;
  reg                             increment_valid_reg;
  reg signed  [       RISE_W-1:0] rise_reg;
  reg signed  [      LEVEL_W-1:0] level_reg;
  reg signed  [       RISE_W-1:0] rise_last_reg;
  reg signed  [      LEVEL_W-1:0] level_last_reg;
  reg         [BLOCK_COUNT_W-1:0] block_count_reg;
  reg         [ HOLD_SHIFT_W-1:0] block_log_reg;
  reg                             block_last_valid_reg;
  reg signed  [       FREQ_W-1:0] rate_reg;
  reg                             rate_valid_reg;
  reg signed  [       FREQ_W-1:0] fit_reg;
  reg                             fit_known_reg;
  reg                             rate_young_reg;
  reg                             rate_far_reg;
  reg signed  [       FREQ_W-1:0] rate_new_reg;
  reg                             rate_new_valid_reg;
  reg                             rate_new_full_reg;
  reg         [ HOLD_SHIFT_W-1:0] rate_new_log_reg;

  reg         [FLOCK_TIMER_W-1:0] flock_timer_reg;
  reg signed  [  FLOCK_SUM_W-1:0] flock_acc_reg;
  reg signed  [       STEP_W-1:0] flock_step_reg;
  reg signed  [  FLOCK_SUM_W-1:0] flock_previous_reg;
  reg signed  [      DELTA_W-1:0] flock_delta_reg;
  reg         [      LIMIT_W-1:0] flock_limit_reg;
  reg                             flock_counted_reg;
  reg                             flock_closed_reg;
  reg                             flock_delta_ready_reg;
  reg                             flock_quiet_reg;
  reg                             flock_lock_reg;

  reg signed  [        TED_W-1:0] fd_ted_reg;
  reg         [     ERRSUM_W-1:0] fd_err_sum_reg;
  reg signed  [    PRODUCT_W-1:0] fd_lead_reg;
  reg signed  [    PRODUCT_W-1:0] fd_lag_reg;
  reg signed  [         FD_W-1:0] fd_reg;
  reg signed  [  FD_SCALED_W-1:0] fd_scaled_reg;
  reg                             fd_update_reg;
  reg                             fd_product_valid_reg;
  reg                             fd_difference_valid_reg;
  reg                             fd_valid_reg;

  // gains folded with the signal scale, two shifted terms each
  reg         [ TERM_SHIFT_W-1:0] prop_acq_shift_reg[0:1];
  reg         [ TERM_SHIFT_W-1:0] prop_trk_shift_reg[0:1];
  reg         [ TERM_SHIFT_W-1:0] integral_acq_shift_reg[0:1];
  reg         [ TERM_SHIFT_W-1:0] integral_trk_shift_reg[0:1];
  reg         [ TERM_SHIFT_W-1:0] fd_shift_reg[0:1];
  reg                             gain_second_reg;
  reg                             gain_subtract_reg;
  reg                             fd_second_reg;
  reg                             fd_subtract_reg;
  reg         [     SQUARE_W-1:0] recip_square_reg;

  // detector
  arx_cdr_ted #(
      .LANES(LANES)
  ) u_ted (
      .clk        (clk),
      .s_dec      (s_dec),
      .s_err      (s_err),
      .m_slice_ted(m_slice_ted),
      .m_ted      (m_ted)
  );

  assign ted = m_ted;

  // overloaded words, counted from the word after the detector's word to the word before it
  reg [OVERLOAD_DEPTH-1:0] overload_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      overload_reg <= {OVERLOAD_DEPTH{1'b0}};
    end else begin
      overload_reg <= {overload_reg[OVERLOAD_DEPTH-2:0], s_sat_count > SAT_LIMIT[COUNT_W-1:0]};
    end
  end

  // a word next to a saturation burst carries a detector sum of rail samples, which would kick the
  // phase and F far off, so it is treated like a word without transitions
  wire overload = |overload_reg[OVERLOAD_DEPTH-1:OVERLOAD_DEPTH-3];

  // signal scale as 2^u (1 + s 2^-k), m the value shifted to a leading one at bit 7
  function [TERMS_W-1:0] scale_terms;
    input [7:0] m;
    begin
      if (m < 8'd132) begin
        scale_terms = {1'b0, 3'd0, 1'b0};
      end else if (m < 8'd140) begin
        scale_terms = {1'b0, 3'd4, 1'b0};
      end else if (m < 8'd152) begin
        scale_terms = {1'b0, 3'd3, 1'b0};
      end else if (m < 8'd176) begin
        scale_terms = {1'b0, 3'd2, 1'b0};
      end else if (m < 8'd208) begin
        scale_terms = {1'b0, 3'd1, 1'b0};
      end else if (m < 8'd232) begin
        scale_terms = {1'b1, 3'd3, 1'b1};
      end else if (m < 8'd244) begin
        scale_terms = {1'b1, 3'd4, 1'b1};
      end else if (m < 8'd252) begin
        scale_terms = {1'b1, 3'd5, 1'b1};
      end else begin
        scale_terms = {1'b1, 3'd0, 1'b0};
      end
    end
  endfunction

  // leading one of the reciprocal and of its square
  wire [3:0] recip_lead;
  wire [4:0] square_lead;

  arx_lead_one #(
      .WIDTH  (RECIP_W),
      .INDEX_W(4)
  ) u_recip_lead (
      .s_value(s_recip),
      .m_index(recip_lead)
  );

  arx_lead_one #(
      .WIDTH  (SQUARE_W),
      .INDEX_W(5)
  ) u_square_lead (
      .s_value(recip_square_reg),
      .m_index(square_lead)
  );

  wire [RECIP_W-1:0] recip_mantissa = s_recip << (4'd7 - recip_lead);
  // only the top byte of the normalized square selects its terms
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SQUARE_W-1:0] square_normal = recip_square_reg << (5'd15 - square_lead);
  /* verilator lint_on UNUSEDSIGNAL */

  wire [TERMS_W-1:0] recip_terms = scale_terms(recip_mantissa);
  wire [TERMS_W-1:0] square_terms = scale_terms(square_normal[SQUARE_W-1-:8]);
  wire [TERM_SHIFT_W-1:0] recip_base = 6'd8 - {2'b0, recip_lead} - {5'b0, recip_terms[4]};
  wire [TERM_SHIFT_W-1:0] recip_offset = {3'b0, recip_terms[3:1]};
  wire [TERM_SHIFT_W-1:0] square_base = 6'd16 - {1'b0, square_lead} - {5'b0, square_terms[4]};
  wire [TERM_SHIFT_W-1:0] square_offset = {3'b0, square_terms[3:1]};

  // settings change rarely, so the folded shifts are registered off the loop
  always @(posedge clk) begin
    recip_square_reg <= s_recip * s_recip;
    prop_acq_shift_reg[0] <= {1'b0, cfg_kp_acq} + recip_base;
    prop_acq_shift_reg[1] <= {1'b0, cfg_kp_acq} + recip_base + recip_offset;
    prop_trk_shift_reg[0] <= {1'b0, cfg_kp_trk} + recip_base;
    prop_trk_shift_reg[1] <= {1'b0, cfg_kp_trk} + recip_base + recip_offset;
    integral_acq_shift_reg[0] <= {1'b0, cfg_ki_acq} + recip_base;
    integral_acq_shift_reg[1] <= {1'b0, cfg_ki_acq} + recip_base + recip_offset;
    integral_trk_shift_reg[0] <= {1'b0, cfg_ki_trk} + recip_base;
    integral_trk_shift_reg[1] <= {1'b0, cfg_ki_trk} + recip_base + recip_offset;
    fd_shift_reg[0] <= square_base;
    fd_shift_reg[1] <= square_base + square_offset;
    gain_second_reg <= |recip_terms[3:1];
    gain_subtract_reg <= recip_terms[0];
    fd_second_reg <= |square_terms[3:1];
    fd_subtract_reg <= square_terms[0];
  end

  // update qualifier and gains of the gear in use
  wire update = s_trans >= cfg_min_trans && !overload;
  wire [TERM_SHIFT_W-1:0] prop_shift_a = track ? prop_trk_shift_reg[0] : prop_acq_shift_reg[0];
  wire [TERM_SHIFT_W-1:0] prop_shift_b = track ? prop_trk_shift_reg[1] : prop_acq_shift_reg[1];
  wire [TERM_SHIFT_W-1:0] integral_shift_a =
      track ? integral_trk_shift_reg[0] : integral_acq_shift_reg[0];
  wire [TERM_SHIFT_W-1:0] integral_shift_b =
      track ? integral_trk_shift_reg[1] : integral_acq_shift_reg[1];

  // the second term is subtracted as its complement plus one carry
  wire signed [SHIFTED_W-1:0] ted_scaled = {ted, {(FRAC + GAIN_HEAD) {1'b0}}};
  wire signed [SHIFTED_W-1:0] ted_flipped = gain_subtract_reg ? ~ted_scaled : ted_scaled;
  wire signed [SHIFTED_W-1:0] prop_shifted_a = ted_scaled >>> prop_shift_a;
  wire signed [SHIFTED_W-1:0] prop_shifted_b = ted_flipped >>> prop_shift_b;
  wire signed [SHIFTED_W-1:0] integral_shifted_a = ted_scaled >>> integral_shift_a;
  wire signed [SHIFTED_W-1:0] integral_shifted_b = ted_flipped >>> integral_shift_b;
  wire second = update && gain_second_reg;
  wire carry = second && gain_subtract_reg;

  // rotational frequency detector
  wire signed [PRODUCT_W-1:0] ted_wide = {{(PRODUCT_W - TED_W) {ted[TED_W-1]}}, ted};
  wire signed [PRODUCT_W-1:0] ted_before_wide = {
    {(PRODUCT_W - TED_W) {fd_ted_reg[TED_W-1]}}, fd_ted_reg
  };
  wire signed [PRODUCT_W-1:0] err_sum_wide = {{(PRODUCT_W - ERRSUM_W) {1'b0}}, s_err_sum};
  wire signed [PRODUCT_W-1:0] err_sum_before_wide = {
    {(PRODUCT_W - ERRSUM_W) {1'b0}}, fd_err_sum_reg
  };
  wire signed [FD_W-1:0] fd_difference = $signed(
      {fd_lead_reg[PRODUCT_W-1], fd_lead_reg}
  ) - $signed(
      {fd_lag_reg[PRODUCT_W-1], fd_lag_reg}
  );

  // D is scaled by the square of the reciprocal, because both TED and Q follow the amplitude
  wire signed [FD_SCALED_W-1:0] fd_wide = {fd_reg, {FD_HEAD{1'b0}}};
  wire signed [FD_SCALED_W-1:0] fd_flipped = fd_subtract_reg ? ~fd_wide : fd_wide;
  wire signed [FD_SCALED_W-1:0] fd_scaled_a = fd_wide >>> fd_shift_reg[0];
  wire signed [FD_SCALED_W-1:0] fd_shifted_b = fd_flipped >>> fd_shift_reg[1];
  wire signed [FD_SCALED_W-1:0] fd_scaled_b = fd_second_reg ? fd_shifted_b : {FD_SCALED_W{1'b0}};
  wire signed [FD_SCALED_W-1:0] fd_carry = {
    {(FD_SCALED_W - 1) {1'b0}}, fd_second_reg && fd_subtract_reg
  };

  always @(posedge clk) begin
    fd_ted_reg     <= ted;
    fd_err_sum_reg <= s_err_sum;
    fd_lead_reg    <= ted_before_wide * err_sum_wide;
    fd_lag_reg     <= ted_wide * err_sum_before_wide;
    fd_reg         <= fd_difference >>> cfg_kf_acq;
    fd_scaled_reg  <= fd_scaled_a + fd_scaled_b + fd_carry;
  end

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      fd_update_reg           <= 1'b0;
      fd_product_valid_reg    <= 1'b0;
      fd_difference_valid_reg <= 1'b0;
      fd_valid_reg            <= 1'b0;
    end else begin
      fd_update_reg           <= update;
      fd_product_valid_reg    <= update && fd_update_reg;
      fd_difference_valid_reg <= fd_product_valid_reg;
      fd_valid_reg            <= fd_difference_valid_reg;
    end
  end

  wire fd_active = fd_valid_reg && !track;
  wire signed [FD_SCALED_W-1:0] fd_term = fd_active ? fd_scaled_reg : {FD_SCALED_W{1'b0}};

  // proportional terms, each limited to the accumulator range
  function [PHASE_W-1:0] limit_phase;
    input [SHIFTED_W-1:0] value;
    begin
      if ((&value[SHIFTED_W-1:PHASE_W-1]) | ~(|value[SHIFTED_W-1:PHASE_W-1])) begin
        limit_phase = value[PHASE_W-1:0];
      end else begin
        limit_phase = {value[SHIFTED_W-1], {(PHASE_W - 1) {~value[SHIFTED_W-1]}}};
      end
    end
  endfunction

  wire signed [PHASE_W-1:0] prop_a = update ? limit_phase(prop_shifted_a) : {PHASE_W{1'b0}};
  wire signed [PHASE_W-1:0] prop_b = second ? limit_phase(prop_shifted_b) : {PHASE_W{1'b0}};

  // frequency accumulator, saturating
  wire signed [SHIFTED_W-1:0] integral_a = update ? integral_shifted_a : {SHIFTED_W{1'b0}};
  wire signed [SHIFTED_W-1:0] integral_b = second ? integral_shifted_b : {SHIFTED_W{1'b0}};
  wire signed [SUM_W-1:0] freq_sum = $signed(
      {{(SUM_W - FREQ_W) {freq_reg[FREQ_W-1]}}, freq_reg}
  ) + $signed(
      {{(SUM_W - SHIFTED_W) {integral_a[SHIFTED_W-1]}}, integral_a}
  ) + $signed(
      {{(SUM_W - SHIFTED_W) {integral_b[SHIFTED_W-1]}}, integral_b}
  ) + $signed(
      {{(SUM_W - FD_SCALED_W) {fd_term[FD_SCALED_W-1]}}, fd_term}
  ) + $signed(
      {{(SUM_W - 1) {1'b0}}, carry}
  );
  wire freq_fits = (&freq_sum[SUM_W-1:FREQ_W-1]) | ~(|freq_sum[SUM_W-1:FREQ_W-1]);
  wire signed [        FREQ_W-1:0] freq_limited =
      freq_fits ? freq_sum[FREQ_W-1:0]
                : {freq_sum[SUM_W-1], {(FREQ_W - 1) {~freq_sum[SUM_W-1]}}};

  // words without an update take the rate measured over the last two blocks, because F carries the
  // wander of the integral path and, after a short adaptation, its distance from the line rate
  wire signed [FREQ_W-1:0] advance = (update || !track || !rate_valid_reg) ? freq_reg : rate_reg;

  // phase accumulator and slew clamp
  wire signed [ACC_W-1:0] acc = $signed(
      {{2{residual_reg[PHASE_W-1]}}, residual_reg}
  ) + $signed(
      {{2{prop_a[PHASE_W-1]}}, prop_a}
  ) + $signed(
      {{2{prop_b[PHASE_W-1]}}, prop_b}
  ) + $signed(
      {{(ACC_W - FREQ_W) {advance[FREQ_W-1]}}, advance}
  ) + $signed(
      {{(ACC_W - 1) {1'b0}}, carry}
  );
  wire signed [ACC_INT_W-1:0] acc_int = acc[ACC_W-1:FRAC];
  wire above = acc_int > STEP_UP;
  wire below = acc_int < STEP_DOWN;
  wire signed [        STEP_W-1:0] step =
      above ? STEP_UP[STEP_W-1:0] : (below ? STEP_DOWN[STEP_W-1:0] : acc_int[STEP_W-1:0]);
  wire signed [ACC_INT_W-1:0] left = acc_int - $signed(
      {{(ACC_INT_W - STEP_W) {step[STEP_W-1]}}, step}
  );
  wire left_fits = (&left[ACC_INT_W-1:PHASE_INT_W-1]) | ~(|left[ACC_INT_W-1:PHASE_INT_W-1]);

  // Phase increment of the word, taken by the rate estimate one cycle later. It repeats the terms of
  // acc rather than subtracting R from it, so that it adds no depth after the loop's own sum.
  wire signed [ACC_W-1:0] increment = $signed(
      {{2{prop_a[PHASE_W-1]}}, prop_a}
  ) + $signed(
      {{2{prop_b[PHASE_W-1]}}, prop_b}
  ) + $signed(
      {{(ACC_W - FREQ_W) {advance[FREQ_W-1]}}, advance}
  ) + $signed(
      {{(ACC_W - 1) {1'b0}}, carry}
  );

  always @(*) begin
    if (left_fits) begin
      residual_next = {left[PHASE_INT_W-1:0], acc[FRAC-1:0]};
    end else begin
      residual_next = {left[ACC_INT_W-1], {(PHASE_W - 1) {~left[ACC_INT_W-1]}}};
    end
    code_next = code_reg + {{(CODE_W - STEP_W) {step[STEP_W-1]}}, step};
    freq_next = freq_limited;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      code_reg       <= {CODE_W{1'b0}};
      residual_reg   <= {PHASE_W{1'b0}};
      freq_reg       <= {FREQ_W{1'b0}};
    end else if (restart) begin
      residual_reg   <= {PHASE_W{1'b0}};
      freq_reg       <= {FREQ_W{1'b0}};
    end else if (enable) begin
      code_reg       <= code_next;
      residual_reg   <= residual_next;
      freq_reg       <= freq_next;
    end
  end

  always @(posedge clk) begin
    if (enable) begin
      increment_reg <= increment;
    end
  end

  // frequency lock on the code advance of each window, over words that update the loop
  wire flock_count = enable && update;
  wire [5:0] flock_exponent = {2'b0, cfg_flock_win} + FLOCK_BASE[5:0];
  wire [5:0] flock_square_exponent = {flock_exponent[4:0], 1'b0};
  wire [FLOCK_TIMER_W-1:0] flock_mask =
      ({{(FLOCK_TIMER_W - 1) {1'b0}}, 1'b1} << flock_exponent) -
      {{(FLOCK_TIMER_W - 1) {1'b0}}, 1'b1};
  wire flock_end = (flock_timer_reg & flock_mask) == flock_mask;
  // the step is registered first, because it ends the phase path of the loop
  wire signed [FLOCK_SUM_W-1:0] flock_sum =
      flock_acc_reg + {{(FLOCK_SUM_W - STEP_W) {flock_step_reg[STEP_W-1]}}, flock_step_reg};
  wire [DELTA_W-1:0] flock_magnitude =
      flock_delta_reg[DELTA_W-1] ? -flock_delta_reg : flock_delta_reg;
  wire [SCALED_DELTA_W-1:0] flock_scaled = {flock_magnitude, {FLOCK_UNIT{1'b0}}};
  wire flock_quiet = {{(LIMIT_W - SCALED_DELTA_W) {1'b0}}, flock_scaled} < flock_limit_reg;

  // a drift r of the code rate moves the advance by r W^2 from one window to the next, so the
  // threshold is scaled by the square of the window to stay a limit on r
  always @(posedge clk) begin
    flock_limit_reg <= {{(2 * FLOCK_TIMER_W) {1'b0}}, cfg_flock_thr} << flock_square_exponent;
    flock_step_reg  <= step;
    if (flock_closed_reg) begin
      flock_delta_reg <= $signed({flock_sum[FLOCK_SUM_W-1], flock_sum}) -
          $signed({flock_previous_reg[FLOCK_SUM_W-1], flock_previous_reg});
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      flock_timer_reg       <= {FLOCK_TIMER_W{1'b0}};
      flock_acc_reg         <= {FLOCK_SUM_W{1'b0}};
      flock_previous_reg    <= {FLOCK_SUM_W{1'b0}};
      flock_counted_reg     <= 1'b0;
      flock_closed_reg      <= 1'b0;
      flock_delta_ready_reg <= 1'b0;
      flock_quiet_reg       <= 1'b0;
      flock_lock_reg        <= 1'b0;
    end else begin
      flock_counted_reg     <= flock_count;
      flock_closed_reg      <= flock_count && flock_end;
      flock_delta_ready_reg <= flock_closed_reg;
      if (flock_count) begin
        flock_timer_reg <= flock_end ? {FLOCK_TIMER_W{1'b0}} : flock_timer_reg + 1'b1;
      end
      if (flock_counted_reg) begin
        flock_acc_reg <= flock_closed_reg ? {FLOCK_SUM_W{1'b0}} : flock_sum;
      end
      if (flock_closed_reg) begin
        flock_previous_reg <= flock_sum;
      end
      if (flock_delta_ready_reg) begin
        flock_quiet_reg <= flock_quiet;
        flock_lock_reg  <= flock_quiet && flock_quiet_reg;
      end
    end
  end

  // rate of the recovered clock
  // Blocks of 2^b enabled words each keep the phase rise over the block and the sum of the phase
  // at its words, 2^-16 code. The rise of the older block and the difference of the two phase sums
  // give the slope of a fit over both blocks, in which the noise of the end phases has no weight.
  // b grows from BLOCK_BASE after a restart, so the fit always spans every word since then, until
  // the two blocks span 2^cfg_hold_shift words.
  wire block_end = block_count_reg == ({{(BLOCK_COUNT_W - 1) {1'b0}}, 1'b1} << block_log_reg) -
      {{(BLOCK_COUNT_W - 1) {1'b0}}, 1'b1};
  wire signed [RISE_W-1:0] increment_wide = {
    {(RISE_W - ACC_W) {increment_reg[ACC_W-1]}}, increment_reg
  };
  wire signed [RISE_W-1:0] rise_sum = rise_reg + increment_wide;
  wire signed [LEVEL_W-1:0] rise_level = {
    {(LEVEL_W - RISE_W + LEVEL_DROP) {rise_reg[RISE_W-1]}}, rise_reg[RISE_W-1:LEVEL_DROP]
  };
  wire signed [LEVEL_W-1:0] level_sum = level_reg + rise_level;
  wire signed [LEVEL_W-1:0] last_rise_level = {
    {(LEVEL_W - RISE_W + LEVEL_DROP) {rise_last_reg[RISE_W-1]}}, rise_last_reg[RISE_W-1:LEVEL_DROP]
  };
  wire signed [LEVEL_W-1:0] level_merged = level_last_reg + level_sum +
      (last_rise_level <<< block_log_reg);
  wire block_grow = block_last_valid_reg &&
      {1'b0, block_log_reg} + 1'b1 < {1'b0, cfg_hold_shift};

  wire [HOLD_SHIFT_W:0] level_shift = {block_log_reg, 1'b0} - LEVEL_DROP[HOLD_SHIFT_W:0];
  wire signed [RATE_SUM_W-1:0] rate_mean = {
    {(RATE_SUM_W - RISE_W) {rise_last_reg[RISE_W-1]}}, rise_last_reg >>> block_log_reg
  };
  wire signed [RATE_SUM_W-1:0] rate_slope = $signed(
      {level_sum[LEVEL_W-1], level_sum}
  ) - $signed(
      {level_last_reg[LEVEL_W-1], level_last_reg}
  );
  wire signed [RATE_SUM_W-1:0] rate_sum = rate_mean + (rate_slope >>> level_shift);
  wire rate_fits = (&rate_sum[RATE_SUM_W-1:FREQ_W-1]) | ~(|rate_sum[RATE_SUM_W-1:FREQ_W-1]);
  wire signed [FREQ_W-1:0] rate_limited =
      rate_fits ? rate_sum[FREQ_W-1:0]
                : {rate_sum[RATE_SUM_W-1], {(FREQ_W - 1) {~rate_sum[RATE_SUM_W-1]}}};

  // while acquiring, a lock window that is not quiet starts the estimate again, so the pull-in
  // never reaches the held rate
  wire rate_restart = !track && flock_delta_ready_reg && !flock_quiet;

  // tracking checks on a new fit against the last one and on the held rate against F
  wire signed [RATE_DIFF_W-1:0] rate_step = $signed(
      {rate_new_reg[FREQ_W-1], rate_new_reg}
  ) - $signed(
      {fit_reg[FREQ_W-1], fit_reg}
  );
  wire [RATE_DIFF_W-1:0] rate_step_size = rate_step[RATE_DIFF_W-1] ? -rate_step : rate_step;
  wire [RATE_DIFF_W-1:0] rate_step_limit = STEP_BASE >> rate_new_log_reg;
  wire rate_settled = rate_new_log_reg >= CHECK_LOG[HOLD_SHIFT_W-1:0] || rate_new_full_reg;
  wire rate_checked = rate_new_valid_reg && fit_known_reg && rate_settled;
  wire rate_stepped = rate_checked && rate_step_size >= rate_step_limit;

  // A held rate RATE_GAP or more from F is the rate from before a frequency pull-in. The gap
  // restarts the estimate at once, where the step check would see the pull-in only at the next
  // block end.
  wire signed [RATE_DIFF_W-1:0] rate_gap = $signed(
      {freq_reg[FREQ_W-1], freq_reg}
  ) - $signed(
      {rate_reg[FREQ_W-1], rate_reg}
  );
  wire [RATE_DIFF_W-1:0] rate_gap_size = rate_gap[RATE_DIFF_W-1] ? -rate_gap : rate_gap;

  // A step restarts the fits but keeps H for the held words, because the step comes from a phase
  // move inside the new fit. A gap drops H as well.
  wire rate_gap_jump = track && rate_far_reg;
  wire rate_jump = track && (rate_stepped || rate_far_reg);
  wire rate_drop = !rst_n || restart || rate_restart || rate_gap_jump;

  always @(posedge clk) begin
    if (increment_valid_reg && block_end) begin
      rate_new_reg      <= rate_limited;
      rate_new_full_reg <= !block_grow;
      rate_new_log_reg  <= block_log_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart || rate_restart || rate_jump) begin
      increment_valid_reg  <= 1'b0;
      rise_reg             <= {RISE_W{1'b0}};
      level_reg            <= {LEVEL_W{1'b0}};
      rise_last_reg        <= {RISE_W{1'b0}};
      level_last_reg       <= {LEVEL_W{1'b0}};
      block_count_reg      <= {BLOCK_COUNT_W{1'b0}};
      block_log_reg        <= BLOCK_BASE[HOLD_SHIFT_W-1:0];
      block_last_valid_reg <= 1'b0;
      fit_reg              <= {FREQ_W{1'b0}};
      fit_known_reg        <= 1'b0;
      rate_young_reg       <= rst_n && !restart && rate_jump;
      rate_far_reg         <= 1'b0;
      rate_new_valid_reg   <= 1'b0;
      if (rate_drop) begin
        rate_reg       <= {FREQ_W{1'b0}};
        rate_valid_reg <= 1'b0;
      end
    end else begin
      increment_valid_reg <= enable;
      rate_far_reg <= track && rate_valid_reg && rate_gap_size >= RATE_GAP;

      // a new fit is taken one cycle after its block end, once it has passed the step check, and
      // a young estimate moves H only with a settled fit
      if (rate_new_valid_reg) begin
        fit_reg            <= rate_new_reg;
        fit_known_reg      <= 1'b1;
        rate_new_valid_reg <= 1'b0;
        if (!rate_young_reg || rate_settled) begin
          rate_reg       <= rate_new_reg;
          rate_valid_reg <= 1'b1;
          rate_young_reg <= 1'b0;
        end
      end

      if (increment_valid_reg && block_end) begin
        rise_reg             <= {RISE_W{1'b0}};
        level_reg            <= {LEVEL_W{1'b0}};
        block_count_reg      <= {BLOCK_COUNT_W{1'b0}};
        block_last_valid_reg <= 1'b1;
        rate_new_valid_reg   <= block_last_valid_reg;
        if (block_grow) begin
          rise_last_reg  <= rise_last_reg + rise_sum;
          level_last_reg <= level_merged;
          block_log_reg  <= block_log_reg + 1'b1;
        end else begin
          rise_last_reg  <= rise_sum;
          level_last_reg <= level_sum;
        end
      end else if (increment_valid_reg) begin
        rise_reg        <= rise_sum;
        level_reg       <= level_sum;
        block_count_reg <= block_count_reg + 1'b1;
      end
    end
  end

  assign m_pi_code = code_reg;
  assign m_freq = freq_reg;
  assign m_freq_lock = flock_lock_reg;
  assign m_hold_ready = !rate_young_reg;
  assign m_ted_update = update;

endmodule
