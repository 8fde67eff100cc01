`include "arx_defs.vh"

module arx_tical_slice #(
    parameter integer PER_SLICE = 4,
    parameter integer PER_LOG   = 2
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [PER_SLICE*`ARX_SAMPLE_W-1:0] s_data,
    input  wire                               first,
    input  wire                               window_end,
    input  wire                               estimate,
    input  wire                               apply,
    input  wire                               reload,
    input  wire [                        5:0] window_log,
    input  wire [           `ARX_TIMER_W-1:0] cfg_level_min,
    input  wire [                        7:0] cfg_target_mag,
    input  wire [             `ARX_SHIFT_W:0] offset_shift,
    input  wire [             `ARX_SHIFT_W:0] gain_shift,
    input  wire [                        7:0] cfg_settle_step,
    output wire                               m_sparse,
    output wire                               m_quiet,
    output wire [          `ARX_OFFSET_W-1:0] m_offset,
    output wire [            `ARX_GAIN_W-1:0] m_gain
);

  localparam integer SAMPLE_W = `ARX_SAMPLE_W;
  localparam integer LEVELS = `ARX_LEVELS;
  localparam integer TIMER_W = `ARX_TIMER_W;
  localparam integer OFFSET_W = `ARX_OFFSET_W;
  localparam integer GAIN_W = `ARX_GAIN_W;
  localparam integer DELTA_W = `ARX_TICAL_DELTA_W;
  localparam integer WORD_W = SAMPLE_W + PER_LOG + 2;
  localparam integer COUNT_W = PER_LOG + 1;
  localparam integer MAX_WINDOW_LOG = 19;
  localparam integer SUM_W = WORD_W + MAX_WINDOW_LOG;
  localparam integer TARGET_W = SUM_W + 1;
  localparam [GAIN_W-1:0] GAIN_MAX = {GAIN_W{1'b1}};
  localparam signed [TARGET_W-1:0] ROUND_ONE = 1;
  localparam signed [DELTA_W-1:0] STEP_UP = `ARX_TICAL_STEP_MAX;
  localparam signed [DELTA_W-1:0] STEP_DOWN = -STEP_UP;

  // word statistics
  reg signed [        WORD_W-1:0] word_sum_reg;
  reg        [        WORD_W-1:0] word_abs_reg;
  reg        [LEVELS*COUNT_W-1:0] word_count_reg;

  reg signed [        WORD_W-1:0] word_sum_next;
  reg        [        WORD_W-1:0] word_abs_next;
  reg        [LEVELS*COUNT_W-1:0] word_count_next;

  always @(*) begin : word_stats
    integer                   lane;
    integer                   level;
    reg signed [SAMPLE_W-1:0] sample;
    reg signed [  SAMPLE_W:0] wide;
    reg signed [  SAMPLE_W:0] target;
    reg        [ COUNT_W-1:0] counts [0:LEVELS-1];

    word_sum_next = {WORD_W{1'b0}};
    word_abs_next = {WORD_W{1'b0}};
    target = $signed({1'b0, cfg_target_mag});
    for (level = 0; level < LEVELS; level = level + 1) begin
      counts[level] = {COUNT_W{1'b0}};
    end
    for (lane = 0; lane < PER_SLICE; lane = lane + 1) begin
      sample = s_data[lane*SAMPLE_W+:SAMPLE_W];
      wide = {sample[SAMPLE_W-1], sample};
      word_sum_next = word_sum_next + {{(WORD_W - SAMPLE_W) {sample[SAMPLE_W-1]}}, sample};
      word_abs_next = word_abs_next + {{(WORD_W - SAMPLE_W - 1) {1'b0}},
                                       (sample[SAMPLE_W-1] ? -wide : wide)};
      if (wide < -target) begin
        counts[0] = counts[0] + 1'b1;
      end else if (wide < 0) begin
        counts[1] = counts[1] + 1'b1;
      end else if (wide < target) begin
        counts[2] = counts[2] + 1'b1;
      end else begin
        counts[3] = counts[3] + 1'b1;
      end
    end
    for (level = 0; level < LEVELS; level = level + 1) begin
      word_count_next[level*COUNT_W+:COUNT_W] = counts[level];
    end
  end

  always @(posedge clk) begin
    word_sum_reg   <= word_sum_next;
    word_abs_reg   <= word_abs_next;
    word_count_reg <= word_count_next;
  end

  // window sums
  reg signed [SUM_W-1:0] sum_reg;
  reg [SUM_W-1:0] abs_reg;
  reg [LEVELS*TIMER_W-1:0] left_reg;
  reg signed [SUM_W-1:0] snap_sum_reg;
  reg [SUM_W-1:0] snap_abs_reg;

  wire signed [SUM_W-1:0] word_sum_wide = {
    {(SUM_W - WORD_W) {word_sum_reg[WORD_W-1]}}, word_sum_reg
  };
  wire [SUM_W-1:0] word_abs_wide = {{(SUM_W - WORD_W) {1'b0}}, word_abs_reg};
  wire signed [SUM_W-1:0] sum_next = first ? word_sum_wide : sum_reg + word_sum_wide;
  wire [SUM_W-1:0] abs_next = first ? word_abs_wide : abs_reg + word_abs_wide;

  // samples still missing from each level, counted down to zero
  reg [LEVELS*TIMER_W-1:0] left_next;
  reg sparse_next;

  always @(*) begin : level_left
    integer level;
    reg [TIMER_W-1:0] base;
    reg [TIMER_W-1:0] count;

    sparse_next = 1'b0;
    for (level = 0; level < LEVELS; level = level + 1) begin
      base = first ? cfg_level_min : left_reg[level*TIMER_W+:TIMER_W];
      count = {{(TIMER_W - COUNT_W) {1'b0}}, word_count_reg[level*COUNT_W+:COUNT_W]};
      left_next[level*TIMER_W+:TIMER_W] = base > count ? base - count : {TIMER_W{1'b0}};
      sparse_next = sparse_next || base > count;
    end
  end

  always @(posedge clk) begin
    sum_reg  <= sum_next;
    abs_reg  <= abs_next;
    left_reg <= left_next;
    if (window_end) begin
      snap_sum_reg <= sum_next;
      snap_abs_reg <= abs_next;
    end
  end

  // distance of the mean magnitude from the target, both scaled by the window length
  reg signed [TARGET_W-1:0] magnitude_error_reg;

  wire [TARGET_W-1:0] target_scaled = {{(TARGET_W - 8) {1'b0}}, cfg_target_mag} << window_log;

  always @(posedge clk) begin
    magnitude_error_reg <= $signed(target_scaled) - $signed({1'b0, snap_abs_reg});
  end

  // estimates in correction codes, round half up
  reg signed [DELTA_W-1:0] offset_delta_reg;
  reg signed [DELTA_W-1:0] gain_delta_reg;
  reg quiet_reg;

  wire [6:0] offset_exponent = {1'b0, window_log} + {1'b0, offset_shift} - 7'd3;
  wire [6:0] gain_exponent = {1'b0, window_log} + {1'b0, gain_shift} - 7'd3;
  wire signed [TARGET_W-1:0] offset_half = $signed(
      {snap_sum_reg[SUM_W-1], snap_sum_reg}
  ) >>> offset_exponent;
  wire signed [TARGET_W-1:0] gain_half = magnitude_error_reg >>> gain_exponent;
  // a correction step is at most four times the sample range, so the upper bits only copy the sign
  // verilator lint_off UNUSEDSIGNAL
  wire signed [TARGET_W-1:0] offset_rounded = (offset_half + ROUND_ONE) >>> 1;
  wire signed [TARGET_W-1:0] gain_rounded = (gain_half + ROUND_ONE) >>> 1;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [DELTA_W-1:0] offset_delta = offset_rounded[DELTA_W-1:0];
  wire signed [DELTA_W-1:0] gain_delta = gain_rounded[DELTA_W-1:0];

  wire [DELTA_W-1:0] offset_magnitude = offset_delta[DELTA_W-1] ? -offset_delta : offset_delta;
  wire [DELTA_W-1:0] gain_magnitude = gain_delta[DELTA_W-1] ? -gain_delta : gain_delta;
  wire [DELTA_W-1:0] settle_limit = {{(DELTA_W - 8) {1'b0}}, cfg_settle_step};

  // one window moves a correction by a limited step, so a window that mixes a long single-level
  // run with traffic and still qualifies cannot throw the levels out of their coarse bins
  wire signed [DELTA_W-1:0] offset_step =
      offset_delta > STEP_UP ? STEP_UP : (offset_delta < STEP_DOWN ? STEP_DOWN : offset_delta);
  wire signed [DELTA_W-1:0] gain_step =
      gain_delta > STEP_UP ? STEP_UP : (gain_delta < STEP_DOWN ? STEP_DOWN : gain_delta);

  always @(posedge clk) begin
    if (estimate) begin
      offset_delta_reg <= offset_step;
      gain_delta_reg   <= gain_step;
      quiet_reg        <= offset_magnitude <= settle_limit && gain_magnitude <= settle_limit;
    end
  end

  // corrections, saturated to their formats
  reg [OFFSET_W-1:0] offset_reg;
  reg [GAIN_W-1:0] gain_reg;

  wire signed [DELTA_W:0] offset_sum = $signed(
      {{(DELTA_W - OFFSET_W + 1) {offset_reg[OFFSET_W-1]}}, offset_reg}
  ) + $signed(
      {offset_delta_reg[DELTA_W-1], offset_delta_reg}
  );
  wire signed [DELTA_W:0] gain_sum = $signed(
      {{(DELTA_W - GAIN_W + 1) {1'b0}}, gain_reg}
  ) + $signed(
      {gain_delta_reg[DELTA_W-1], gain_delta_reg}
  );
  wire offset_fits = (&offset_sum[DELTA_W:OFFSET_W-1]) | ~(|offset_sum[DELTA_W:OFFSET_W-1]);
  wire [OFFSET_W-1:0] offset_limited =
      offset_fits ? offset_sum[OFFSET_W-1:0]
                  : {offset_sum[DELTA_W], {(OFFSET_W - 1) {~offset_sum[DELTA_W]}}};
  wire [GAIN_W-1:0] gain_limited =
      gain_sum[DELTA_W] ? {GAIN_W{1'b0}} : (|gain_sum[DELTA_W-1:GAIN_W] ? GAIN_MAX : gain_sum[GAIN_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n || reload) begin
      offset_reg <= {OFFSET_W{1'b0}};
      gain_reg   <= `ARX_GAIN_RST;
    end else if (apply) begin
      offset_reg <= offset_limited;
      gain_reg   <= gain_limited;
    end
  end

  assign m_sparse = sparse_next;
  assign m_quiet  = quiet_reg;
  assign m_offset = offset_reg;
  assign m_gain   = gain_reg;

endmodule
