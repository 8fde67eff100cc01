`include "arx_defs.vh"

module arx_adapt_sample #(
    parameter integer LANES = 144,
    parameter integer ERR_LATENCY = 4,
    parameter integer COPIES = 1
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [LANES*`ARX_SAMPLE_W-1:0] s_data,
    input  wire                           s_valid,
    input  wire [   LANES*`ARX_SYM_W-1:0] s_dec,
    input  wire [   LANES*`ARX_ERR_W-1:0] s_err,
    input  wire [     LANES*`ARX_Y_W-1:0] s_y,
    input  wire [         `ARX_RHO_W-1:0] rho,
    input  wire [       `ARX_SHIFT_W-1:0] blind_shift,
    output wire                           m_valid,
    output wire [             COPIES-1:0] m_valid_copy,
    output wire [             COPIES-1:0] m_moving_copy,
    output wire                           m_err_negative,
    output wire                           m_err_nonzero,
    output wire [         `ARX_SYM_W-1:0] m_dec,
    output wire [         `ARX_SYM_W-1:0] m_prev,
    output wire [          `ARX_TAPS-1:0] m_sign,
    output wire                           m_blind_up,
    output wire [      `ARX_ADAPT_FRAC:0] m_blind_step
);

  localparam integer SAMPLE_W = `ARX_SAMPLE_W;
  localparam integer SYM_W = `ARX_SYM_W;
  localparam integer ERR_W = `ARX_ERR_W;
  localparam integer TAPS = `ARX_TAPS;
  localparam integer HISTORY = `ARX_TAPS - 1;
  localparam integer LFSR_W = 31;
  localparam integer DRAW_W = 16;
  localparam integer LANE_W = $clog2(LANES);
  localparam integer PRODUCT_W = DRAW_W + LANE_W;
  localparam integer DELAY = ERR_LATENCY - 1;
  localparam integer Y_W = `ARX_Y_W;
  localparam integer RHO_W = `ARX_RHO_W;
  localparam integer RHO_FRAC = `ARX_RHO_FRAC;
  localparam integer FRAC = `ARX_ADAPT_FRAC;
  localparam integer RHO_PRODUCT_W = Y_W + RHO_W + 1;
  localparam integer Z_W = RHO_PRODUCT_W + 1;

  // lane draw, 16 fresh bits per cycle from x^31 + x^28 + 1
  reg [LFSR_W-1:0] lfsr_reg;
  reg [LANE_W-1:0] lane_reg;
  reg [LFSR_W-1:0] lfsr_next;

  always @* begin : p_lfsr
    integer shift;
    lfsr_next = lfsr_reg;
    for (shift = 0; shift < DRAW_W; shift = shift + 1) begin
      lfsr_next = {lfsr_next[LFSR_W-2:0], lfsr_next[30] ^ lfsr_next[27]};
    end
  end

  wire [PRODUCT_W-1:0] lane_product =
      {{(PRODUCT_W - DRAW_W) {1'b0}}, lfsr_reg[DRAW_W-1:0]} * LANES[PRODUCT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      lfsr_reg <= `ARX_ADAPT_SEED;
      lane_reg <= {LANE_W{1'b0}};
    end else begin
      lfsr_reg <= lfsr_next;
      lane_reg <= lane_product[DRAW_W+:LANE_W];
    end
  end

  // the fraction of the draw is dropped
  wire unused_ok;

  assign unused_ok = &{1'b0, lane_product[DRAW_W-1:0]};

  // input signs of the drawn lane
  reg [HISTORY-1:0] sign_history_reg;
  reg [   TAPS-1:0] window_reg;
  reg [ LANE_W-1:0] window_lane_reg;
  reg               window_valid_reg;
  reg [  LANES-1:0] sign_word;

  always @* begin : p_sign
    integer lane;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sign_word[lane] = s_data[lane*SAMPLE_W+SAMPLE_W-1];
    end
  end

  wire [LANES+HISTORY-1:0] sign_extended = {sign_word, sign_history_reg};

  always @(posedge clk) begin
    sign_history_reg <= sign_word[LANES-1-:HISTORY];
    window_reg <= sign_extended[lane_reg+:TAPS];
    window_lane_reg <= lane_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      window_valid_reg <= 1'b0;
    end else begin
      window_valid_reg <= s_valid;
    end
  end

  // wait for the slicer
  reg [  DELAY*TAPS-1:0] delay_sign_reg;
  reg [DELAY*LANE_W-1:0] delay_lane_reg;
  reg [       DELAY-1:0] delay_valid_reg;

  generate
    if (DELAY > 1) begin : g_delay
      always @(posedge clk) begin
        delay_sign_reg <= {delay_sign_reg[(DELAY-1)*TAPS-1:0], window_reg};
        delay_lane_reg <= {delay_lane_reg[(DELAY-1)*LANE_W-1:0], window_lane_reg};
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          delay_valid_reg <= {DELAY{1'b0}};
        end else begin
          delay_valid_reg <= {delay_valid_reg[DELAY-2:0], window_valid_reg};
        end
      end
    end else begin : g_single
      always @(posedge clk) begin
        delay_sign_reg <= window_reg;
        delay_lane_reg <= window_lane_reg;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          delay_valid_reg <= 1'b0;
        end else begin
          delay_valid_reg <= window_valid_reg;
        end
      end
    end
  endgenerate

  wire [           TAPS-1:0] aligned_sign = delay_sign_reg[(DELAY-1)*TAPS+:TAPS];
  wire [         LANE_W-1:0] aligned_lane = delay_lane_reg[(DELAY-1)*LANE_W+:LANE_W];
  wire                       aligned_valid = delay_valid_reg[DELAY-1];

  // decision, previous decision and error of the lane
  reg  [          SYM_W-1:0] last_dec_reg;
  reg                        err_negative_reg;
  reg                        err_nonzero_reg;
  reg  [          SYM_W-1:0] dec_reg;
  reg  [          SYM_W-1:0] prev_reg;
  reg  [           TAPS-1:0] sign_reg;
  reg                        valid_reg;

  wire [(LANES+1)*SYM_W-1:0] dec_extended = {s_dec, last_dec_reg};
  wire [          ERR_W-1:0] err_lane = s_err[aligned_lane*ERR_W+:ERR_W];

  always @(posedge clk) begin
    last_dec_reg <= s_dec[LANES*SYM_W-1-:SYM_W];
    err_negative_reg <= err_lane[ERR_W-1];
    err_nonzero_reg <= |err_lane;
    dec_reg <= dec_extended[aligned_lane*SYM_W+SYM_W+:SYM_W];
    prev_reg <= dec_extended[aligned_lane*SYM_W+:SYM_W];
    sign_reg <= aligned_sign;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= aligned_valid;
    end
  end

  // copies of the sample strobes, one per group of integrators, so that no strobe drives them all
  (* keep *) reg [COPIES-1:0] valid_copy_reg;
  (* keep *) reg [COPIES-1:0] moving_copy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_copy_reg  <= {COPIES{1'b0}};
      moving_copy_reg <= {COPIES{1'b0}};
    end else begin
      valid_copy_reg  <= {COPIES{aligned_valid}};
      moving_copy_reg <= {COPIES{aligned_valid && |err_lane}};
    end
  end

  // equalizer output of the lane and of the lane before it, two edges ahead of the decisions
  wire [LANE_W-1:0] y_lane;

  generate
    if (ERR_LATENCY > 3) begin : g_y_delayed
      assign y_lane = delay_lane_reg[(ERR_LATENCY-4)*LANE_W+:LANE_W];
    end else if (ERR_LATENCY == 3) begin : g_y_window
      assign y_lane = window_lane_reg;
    end else begin : g_y_draw
      assign y_lane = lane_reg;
    end
  endgenerate

  reg  [          Y_W-1:0] last_y_reg;
  reg  [          Y_W-1:0] y_now_reg;
  reg  [          Y_W-1:0] y_prev_reg;

  wire [(LANES+1)*Y_W-1:0] y_extended = {s_y, last_y_reg};

  always @(posedge clk) begin
    last_y_reg <= s_y[LANES*Y_W-1-:Y_W];
    y_now_reg  <= y_extended[y_lane*Y_W+Y_W+:Y_W];
    y_prev_reg <= y_extended[y_lane*Y_W+:Y_W];
  end

  // rho y[n-1]
  reg signed [RHO_PRODUCT_W-1:0] rho_product_reg;
  reg        [          Y_W-1:0] y_now_delay_reg;
  reg                            y_prev_negative_reg;

  always @(posedge clk) begin
    rho_product_reg <= $signed({1'b0, rho}) * $signed(y_prev_reg);
    y_now_delay_reg <= y_now_reg;
    y_prev_negative_reg <= y_prev_reg[Y_W-1];
  end

  // z is formed in both signs, so its magnitude needs no second carry chain
  wire signed [Z_W-1:0] scaled_now = {
    {(Z_W - Y_W - RHO_FRAC) {y_now_delay_reg[Y_W-1]}}, y_now_delay_reg, {RHO_FRAC{1'b0}}
  };
  wire signed [Z_W-1:0] product_wide = {rho_product_reg[RHO_PRODUCT_W-1], rho_product_reg};
  wire signed [Z_W-1:0] z_plus = scaled_now - product_wide;
  wire signed [Z_W-1:0] z_minus = product_wide - scaled_now;
  wire [Z_W-1:0] z_magnitude = z_plus[Z_W-1] ? z_minus : z_plus;
  wire [Z_W-1:0] z_shifted = z_magnitude >> blind_shift;
  wire step_limited = |z_shifted[Z_W-1:FRAC];

  reg blind_up_reg;
  reg [FRAC:0] blind_step_reg;

  always @(posedge clk) begin
    blind_up_reg   <= z_plus[Z_W-1] == y_prev_negative_reg;
    blind_step_reg <= step_limited ? {1'b1, {FRAC{1'b0}}} : z_shifted[FRAC:0];
  end

  assign m_valid = valid_reg;
  assign m_valid_copy = valid_copy_reg;
  assign m_moving_copy = moving_copy_reg;
  assign m_err_negative = err_negative_reg;
  assign m_err_nonzero = err_nonzero_reg;
  assign m_dec = dec_reg;
  assign m_prev = prev_reg;
  assign m_sign = sign_reg;
  assign m_blind_up = blind_up_reg;
  assign m_blind_step = blind_step_reg;

endmodule
