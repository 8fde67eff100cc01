`include "arx_defs.vh"

module arx_tical_slice #(
    parameter integer PER_SLICE = 4,
    parameter integer PER_LOG   = 2,
    parameter integer TAIL      = 0
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire [PER_SLICE*`ARX_SAMPLE_W-1:0] s_data,
    input  wire                               first,
    input  wire                               estimate,
    input  wire                               apply,
    input  wire                               reload,
    input  wire                               rescale,
    input  wire [           `ARX_TIMER_W-1:0] cfg_level_min,
    input  wire [             `ARX_MAG_W-1:0] level_edge,
    input  wire [                        6:0] offset_exponent,
    input  wire [                        6:0] gain_exponent,
    input  wire [                        7:0] offset_settle,
    input  wire [                        7:0] gain_settle,
    input  wire [ `ARX_SAMPLE_W+PER_LOG+26:0] s_total,
    input  wire [            `ARX_GAIN_W-1:0] common_gain,
    input  wire [                        1:0] recentre,
    input  wire                               lead,
    input  wire [            `ARX_GAIN_W-1:0] lead_common,
    output wire                               m_sparse,
    output wire                               m_quiet,
    output wire [  `ARX_SAMPLE_W+PER_LOG+1:0] m_word_abs,
    output wire [          `ARX_SAMPLE_W-1:0] m_word_peak,
    output wire [            `ARX_GAIN_W-2:0] m_match,
    output wire [          `ARX_OFFSET_W-1:0] m_offset,
    output wire [            `ARX_GAIN_W-1:0] m_gain,
    output wire [            `ARX_GAIN_W-1:0] m_gain_tail
);

  localparam integer SAMPLE_W = `ARX_SAMPLE_W;
  localparam integer LEVELS = `ARX_LEVELS;
  localparam integer TIMER_W = `ARX_TIMER_W;
  localparam integer OFFSET_W = `ARX_OFFSET_W;
  localparam integer GAIN_W = `ARX_GAIN_W;
  localparam integer MATCH_W = GAIN_W - 1;
  localparam integer MAG_W = `ARX_MAG_W;
  localparam integer DELTA_W = `ARX_TICAL_DELTA_W;
  localparam integer WORD_W = SAMPLE_W + PER_LOG + 2;
  localparam integer COUNT_W = PER_LOG + 1;
  localparam integer MAX_WINDOW_LOG = 19;
  localparam integer SUM_W = WORD_W + MAX_WINDOW_LOG;
  localparam integer TARGET_W = SUM_W + 1;
  localparam integer TOTAL_W = SUM_W + 6;
  localparam integer ERROR_W = TOTAL_W + 1;
  localparam [GAIN_W-1:0] GAIN_MAX = {GAIN_W{1'b1}};
  localparam signed [TARGET_W-1:0] ROUND_ONE = 1;
  localparam signed [ERROR_W-1:0] ERROR_ONE = 1;
  localparam signed [DELTA_W-1:0] STEP_UP = `ARX_TICAL_STEP_MAX;
  localparam signed [DELTA_W-1:0] STEP_DOWN = -STEP_UP;

  // word statistics
  reg signed [        WORD_W-1:0] word_sum_reg;
  reg        [        WORD_W-1:0] word_abs_reg;
  reg        [      SAMPLE_W-1:0] word_peak_reg;
  reg        [LEVELS*COUNT_W-1:0] word_count_reg;

  reg signed [        WORD_W-1:0] word_sum_next;
  reg        [        WORD_W-1:0] word_abs_next;
  reg        [      SAMPLE_W-1:0] word_peak_next;
  reg        [LEVELS*COUNT_W-1:0] word_count_next;

  always @(*) begin : word_stats
    integer                   lane;
    integer                   level;
    reg signed [SAMPLE_W-1:0] sample;
    reg signed [  SAMPLE_W:0] wide;
    reg signed [  SAMPLE_W:0] boundary;
    reg        [  SAMPLE_W:0] magnitude;
    reg        [ COUNT_W-1:0] counts    [0:LEVELS-1];

    word_sum_next = {WORD_W{1'b0}};
    word_abs_next = {WORD_W{1'b0}};
    word_peak_next = {SAMPLE_W{1'b0}};
    boundary = $signed({{(SAMPLE_W + 1 - MAG_W) {1'b0}}, level_edge});
    for (level = 0; level < LEVELS; level = level + 1) begin
      counts[level] = {COUNT_W{1'b0}};
    end
    for (lane = 0; lane < PER_SLICE; lane = lane + 1) begin
      sample = s_data[lane*SAMPLE_W+:SAMPLE_W];
      wide = {sample[SAMPLE_W-1], sample};
      magnitude = sample[SAMPLE_W-1] ? -wide : wide;
      word_sum_next = word_sum_next + {{(WORD_W - SAMPLE_W) {sample[SAMPLE_W-1]}}, sample};
      word_abs_next = word_abs_next + {{(WORD_W - SAMPLE_W - 1) {1'b0}}, magnitude};
      // the magnitude of -128 is 128, which still fits the unsigned sample width
      if (magnitude[SAMPLE_W-1:0] > word_peak_next) begin
        word_peak_next = magnitude[SAMPLE_W-1:0];
      end
      if (wide < -boundary) begin
        counts[0] = counts[0] + 1'b1;
      end else if (wide < 0) begin
        counts[1] = counts[1] + 1'b1;
      end else if (wide < boundary) begin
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
    word_peak_reg  <= word_peak_next;
    word_count_reg <= word_count_next;
  end

  // window sums, captured in the first cycle of the next window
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
    if (first) begin
      snap_sum_reg <= sum_reg;
      snap_abs_reg <= abs_reg;
    end
  end

  // distance from the common mean, 36 times the window sum of the slice against the sum of all
  reg signed [ERROR_W-1:0] magnitude_error_reg;

  wire [TOTAL_W-1:0] abs_total_w = {{(TOTAL_W - SUM_W) {1'b0}}, snap_abs_reg};
  wire [TOTAL_W-1:0] abs_times_slices = (abs_total_w << 5) + (abs_total_w << 2);

  always @(posedge clk) begin
    magnitude_error_reg <= $signed({1'b0, s_total}) - $signed({1'b0, abs_times_slices});
  end

  // estimates in correction codes, round half up
  reg signed [DELTA_W-1:0] offset_delta_reg;
  reg signed [DELTA_W-1:0] gain_delta_reg;
  reg quiet_reg;

  wire signed [TARGET_W-1:0] offset_half = $signed(
      {snap_sum_reg[SUM_W-1], snap_sum_reg}
  ) >>> offset_exponent;
  wire signed [ERROR_W-1:0] gain_half = magnitude_error_reg >>> gain_exponent;
  // a correction step is at most four times the sample range, so the upper bits only copy the sign
  // verilator lint_off UNUSEDSIGNAL
  wire signed [TARGET_W-1:0] offset_rounded = (offset_half + ROUND_ONE) >>> 1;
  wire signed [ERROR_W-1:0] gain_rounded = (gain_half + ERROR_ONE) >>> 1;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [DELTA_W-1:0] offset_delta = offset_rounded[DELTA_W-1:0];
  wire signed [DELTA_W-1:0] gain_delta = gain_rounded[DELTA_W-1:0];

  wire [DELTA_W-1:0] offset_magnitude = offset_delta[DELTA_W-1] ? -offset_delta : offset_delta;
  wire [DELTA_W-1:0] gain_magnitude = gain_delta[DELTA_W-1] ? -gain_delta : gain_delta;
  wire [DELTA_W-1:0] offset_limit = {{(DELTA_W - 8) {1'b0}}, offset_settle};
  wire [DELTA_W-1:0] gain_limit = {{(DELTA_W - 8) {1'b0}}, gain_settle};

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
      quiet_reg        <= offset_magnitude <= offset_limit && gain_magnitude <= gain_limit;
    end
  end

  // corrections, saturated to their formats, the gain being the common gain plus this slice's match
  reg [OFFSET_W-1:0] offset_reg;
  reg [MATCH_W-1:0] match_reg;
  reg [GAIN_W-1:0] gain_reg;

  wire signed [DELTA_W:0] offset_sum = $signed(
      {{(DELTA_W - OFFSET_W + 1) {offset_reg[OFFSET_W-1]}}, offset_reg}
  ) + $signed(
      {offset_delta_reg[DELTA_W-1], offset_delta_reg}
  );
  wire signed [DELTA_W:0] match_sum = $signed(
      {{(DELTA_W - MATCH_W + 1) {match_reg[MATCH_W-1]}}, match_reg}
  ) + $signed(
      {gain_delta_reg[DELTA_W-1], gain_delta_reg}
  ) + $signed(
      {{(DELTA_W - 1) {recentre[1]}}, recentre}
  );
  wire offset_fits = (&offset_sum[DELTA_W:OFFSET_W-1]) | ~(|offset_sum[DELTA_W:OFFSET_W-1]);
  wire match_fits = (&match_sum[DELTA_W:MATCH_W-1]) | ~(|match_sum[DELTA_W:MATCH_W-1]);
  wire [OFFSET_W-1:0] offset_limited =
      offset_fits ? offset_sum[OFFSET_W-1:0]
                  : {offset_sum[DELTA_W], {(OFFSET_W - 1) {~offset_sum[DELTA_W]}}};
  wire [MATCH_W-1:0] match_limited =
      match_fits ? match_sum[MATCH_W-1:0]
                 : {match_sum[DELTA_W], {(MATCH_W - 1) {~match_sum[DELTA_W]}}};
  wire [MATCH_W-1:0] match_used = apply ? match_limited : match_reg;
  wire signed [GAIN_W+1:0] gain_sum = $signed(
      {2'b00, common_gain}
  ) + $signed(
      {{3{match_used[MATCH_W-1]}}, match_used}
  );
  wire [GAIN_W-1:0] gain_limited =
      gain_sum[GAIN_W+1] ? {GAIN_W{1'b0}} : (gain_sum[GAIN_W] ? GAIN_MAX : gain_sum[GAIN_W-1:0]);

  always @(posedge clk) begin
    if (!rst_n || reload) begin
      offset_reg <= {OFFSET_W{1'b0}};
      match_reg  <= {MATCH_W{1'b0}};
      gain_reg   <= `ARX_GAIN_RST;
    end else if (apply) begin
      offset_reg <= offset_limited;
      match_reg  <= match_limited;
      gain_reg   <= gain_limited;
    end else if (rescale) begin
      gain_reg <= gain_limited;
    end
  end

  // Tail gain of a slice whose lane in the last ingress lanes is the main tap of an equalized lane of
  // the next word. It is the slice gain, but at the strobe of a gain write, one edge before the
  // slice gain takes the new common gain, it takes that gain with the match the slice holds after the
  // same edge, so the first word with the scaled targets has every main tap corrected with it.
  generate
    if (TAIL != 0) begin : g_tail
      reg [GAIN_W-1:0] tail_reg;

      wire signed [GAIN_W+1:0] lead_sum = $signed(
          {2'b00, lead_common}
      ) + $signed(
          {{3{match_used[MATCH_W-1]}}, match_used}
      );
      wire [GAIN_W-1:0] lead_limited =
          lead_sum[GAIN_W+1] ? {GAIN_W{1'b0}} : (lead_sum[GAIN_W] ? GAIN_MAX : lead_sum[GAIN_W-1:0]);

      always @(posedge clk) begin
        if (!rst_n || reload) begin
          tail_reg <= `ARX_GAIN_RST;
        end else if (lead) begin
          tail_reg <= lead_limited;
        end else if (apply || rescale) begin
          tail_reg <= gain_limited;
        end
      end

      assign m_gain_tail = tail_reg;
    end else begin : g_no_tail
      // the lead strobe and its common gain reach only the tail slices
      wire unused_ok;

      assign unused_ok = &{1'b0, lead, lead_common};

      assign m_gain_tail = gain_reg;
    end
  endgenerate

  assign m_sparse    = sparse_next;
  assign m_quiet     = quiet_reg;
  assign m_word_abs  = word_abs_reg;
  assign m_word_peak = word_peak_reg;
  assign m_match     = match_reg;
  assign m_offset    = offset_reg;
  assign m_gain      = gain_reg;

endmodule
