`include "arx_defs.vh"

module arx_tical_common #(
    parameter integer LANES   = 144,
    parameter integer PER_LOG = 2
) (
    input  wire                                                    clk,
    input  wire                                                    rst_n,
    input  wire [                                `ARX_COUNT_W-1:0] s_sat_count,
    input  wire [                                 `ARX_SLICES-1:0] s_sparse,
    input  wire [                                 `ARX_SLICES-1:0] s_quiet,
    input  wire [       `ARX_SLICES*(`ARX_SAMPLE_W+PER_LOG+2)-1:0] s_word_abs,
    input  wire [                   `ARX_SLICES*`ARX_SAMPLE_W-1:0] s_word_peak,
    input  wire [                 `ARX_SLICES*(`ARX_GAIN_W-1)-1:0] s_match,
    input  wire                                                    enable,
    input  wire                                                    skew_enable,
    input  wire                                                    hold,
    input  wire                                                    restart,
    input  wire                                                    gain_hold,
    input  wire                                                    gain_apply,
    input  wire [                                 `ARX_GAIN_W-1:0] gain_common,
    input  wire [                                             3:0] cfg_window,
    input  wire [                                             3:0] cfg_window_next,
    input  wire [                                `ARX_TIMER_W-1:0] cfg_level_min_next,
    input  wire [                                `ARX_TIMER_W-1:0] cfg_sat_max,
    input  wire [                                             7:0] cfg_peak_target,
    input  wire [                                `ARX_SHIFT_W-1:0] cfg_offset_shift_next,
    input  wire [                                `ARX_SHIFT_W-1:0] cfg_gain_shift_next,
    input  wire [                                             7:0] cfg_settle_step,
    input  wire [                                             7:0] cfg_settle_step_next,
    input  wire                                                    freeze,
    output wire [                           `ARX_TICAL_GROUPS-1:0] first_copy,
    output wire [                           `ARX_TICAL_GROUPS-1:0] estimate_copy,
    output wire [                           `ARX_TICAL_GROUPS-1:0] apply_copy,
    output wire [                           `ARX_TICAL_GROUPS-1:0] reload_copy,
    output wire [                           `ARX_TICAL_GROUPS-1:0] rescale_copy,
    output wire [              `ARX_TICAL_GROUPS*`ARX_TIMER_W-1:0] level_min_copy,
    output wire [                `ARX_TICAL_GROUPS*`ARX_MAG_W-1:0] level_edge_copy,
    output wire [                         `ARX_TICAL_GROUPS*7-1:0] offset_exponent_copy,
    output wire [                         `ARX_TICAL_GROUPS*7-1:0] gain_exponent_copy,
    output wire [                         `ARX_TICAL_GROUPS*8-1:0] offset_settle_copy,
    output wire [                         `ARX_TICAL_GROUPS*8-1:0] gain_settle_copy,
    output wire [`ARX_TICAL_GROUPS*(`ARX_SAMPLE_W+PER_LOG+27)-1:0] total_copy,
    output wire [               `ARX_TICAL_GROUPS*`ARX_GAIN_W-1:0] common_copy,
    output wire [                         `ARX_TICAL_GROUPS*2-1:0] recentre_copy,
    output wire                                                    first,
    output wire                                                    window_end,
    output wire                                                    window_valid,
    output wire                                                    window_qualified,
    output wire                                                    skew_run,
    output wire                                                    m_cal_done,
    output wire [                                  `ARX_MAG_W-1:0] m_mag,
    output wire [                                 `ARX_GAIN_W-1:0] m_common,
    output wire [                                `ARX_EVENT_W-1:0] m_discard_count,
    output wire                                                    m_step_peak_valid,
    output wire [                               `ARX_SAMPLE_W-1:0] m_step_peak
);

  localparam integer SLICES = `ARX_SLICES;
  localparam integer SAMPLE_W = `ARX_SAMPLE_W;
  localparam integer TIMER_W = `ARX_TIMER_W;
  localparam integer EVENT_W = `ARX_EVENT_W;
  localparam integer COUNT_W = `ARX_COUNT_W;
  localparam integer GAIN_W = `ARX_GAIN_W;
  localparam integer MATCH_W = GAIN_W - 1;
  localparam integer MAG_W = `ARX_MAG_W;
  localparam integer BASE = `ARX_TICAL_WINDOW_BASE;
  localparam integer WINDOW_W = 15 + BASE;
  localparam integer SETTLE = `ARX_TICAL_SETTLE_WINDOWS;
  localparam integer SETTLE_W = 3;
  localparam integer GROUPS = `ARX_TICAL_GROUPS;
  localparam integer GROUP_SIZE = SLICES / GROUPS;
  localparam integer WORD_W = SAMPLE_W + PER_LOG + 2;
  localparam integer SUM_W = WORD_W + 19;
  localparam integer TOTAL_W = SUM_W + 6;
  localparam integer GROUP_SUM_W = WORD_W + 3;
  localparam integer ALL_SUM_W = WORD_W + 6;
  localparam integer GROUP_MATCH_W = MATCH_W + 3;
  localparam integer ALL_MATCH_W = MATCH_W + 6;
  localparam integer PRODUCT_W = GAIN_W + 10;
  localparam integer PEAK_SHIFT = `ARX_TICAL_PEAK_SHIFT;
  localparam integer COMMON_STEP_W = PRODUCT_W - PEAK_SHIFT;
  localparam integer MAG_SCALED_W = 16;
  localparam integer RECIP_W = 13;
  localparam integer MAG_PRODUCT_W = MAG_SCALED_W + RECIP_W;
  localparam integer MAG_DROP = `ARX_TICAL_RECIP_SHIFT + `ARX_TICAL_MAG_FRAC;
  localparam [RECIP_W-1:0] RECIP_SLICES = `ARX_TICAL_RECIP_SLICES;
  localparam [GAIN_W-1:0] GAIN_MAX = {GAIN_W{1'b1}};
  localparam signed [ALL_MATCH_W-1:0] MATCH_BOUND = SLICES[ALL_MATCH_W-1:0];
  localparam signed [PRODUCT_W-1:0] COMMON_HALF = 1 << (PEAK_SHIFT - 1);
  localparam [MAG_PRODUCT_W-1:0] MAG_HALF = 1 << (MAG_DROP - 1);

  // window timing, a window in progress is dropped when the unit stops
  reg [WINDOW_W-1:0] timer_reg;
  reg first_reg;
  reg [TIMER_W-1:0] sat_left_reg;
  reg sat_over_reg;
  reg cal_done_reg;

  wire run = enable && !hold;
  wire [5:0] window_exponent = {2'b0, cfg_window} + BASE[5:0];
  wire [5:0] window_log = window_exponent + PER_LOG[5:0];
  wire [WINDOW_W-1:0] window_mask =
      ({{(WINDOW_W - 1) {1'b0}}, 1'b1} << window_exponent) - {{(WINDOW_W - 1) {1'b0}}, 1'b1};
  assign window_end = run && (timer_reg & window_mask) == window_mask;
  assign first = first_reg;

  // gentler loop gains once offset and gain have settled
  //
  // The group copies below are built from the settings after the coming edge, so that a commit
  // changes them at its own edge, together with the settings that this unit reads in place.
  wire [5:0] window_log_next = {2'b0, cfg_window_next} + BASE[5:0] + PER_LOG[5:0];
  wire [`ARX_SHIFT_W-1:0] track_shift = cal_done_reg ? `ARX_TICAL_TRACK_SHIFT : {`ARX_SHIFT_W{1'b0}};
  wire [`ARX_SHIFT_W:0] offset_shift = {1'b0, cfg_offset_shift_next} + {1'b0, track_shift};
  wire [`ARX_SHIFT_W:0] gain_shift = {1'b0, cfg_gain_shift_next} + {1'b0, track_shift};
  wire [6:0] offset_exponent = {1'b0, window_log_next} + {1'b0, offset_shift} - 7'd3;
  wire [6:0] gain_exponent = {1'b0, window_log_next} + {1'b0, gain_shift} + 7'd2;

  // saturated samples still allowed in the window
  wire [TIMER_W-1:0] sat_count = {{(TIMER_W - COUNT_W) {1'b0}}, s_sat_count};
  wire [TIMER_W-1:0] sat_base = first ? cfg_sat_max : sat_left_reg;
  wire sat_over_next = (!first && sat_over_reg) || sat_count > sat_base;
  wire [TIMER_W-1:0] sat_left_next = sat_count > sat_base ? {TIMER_W{1'b0}} : sat_base - sat_count;

  always @(posedge clk) begin
    if (!rst_n || restart || !run) begin
      timer_reg    <= {WINDOW_W{1'b0}};
      first_reg    <= 1'b1;
      sat_left_reg <= {TIMER_W{1'b0}};
      sat_over_reg <= 1'b0;
    end else begin
      timer_reg    <= window_end ? {WINDOW_W{1'b0}} : timer_reg + 1'b1;
      first_reg    <= window_end;
      sat_left_reg <= sat_left_next;
      sat_over_reg <= sat_over_next;
    end
  end

  // a gain write reaches the tail gains one edge after its strobe, so the word whose last lanes they
  // correct holds both gains and enters the window sums two edges later again, and the window in
  // progress then holds both gains; the next word is corrected with the new gain alone
  reg [2:0] rescale_pipe_reg;
  reg mixed_reg;

  wire mixed_now = rescale_pipe_reg[2];
  wire mixed = mixed_reg || mixed_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      rescale_pipe_reg <= 3'd0;
    end else begin
      rescale_pipe_reg <= {rescale_pipe_reg[1:0], gain_apply};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart || !run || window_end) begin
      mixed_reg <= 1'b0;
    end else if (mixed_now) begin
      mixed_reg <= 1'b1;
    end
  end

  // window verdict, then the update pipeline, applied five cycles after the window
  reg                 window_valid_reg;
  reg                 qualified_reg;
  reg                 sat_ok_reg;
  reg                 mixed_window_reg;
  reg  [         3:0] valid_pipe_reg;
  reg  [         3:0] qualified_pipe_reg;
  reg  [         3:0] sat_ok_pipe_reg;
  reg                 counted_reg;
  reg                 apply_reg;
  reg  [SETTLE_W-1:0] settle_count_reg;
  reg  [ EVENT_W-1:0] discard_count_reg;

  reg                 common_quiet_reg;

  wire                settled = settle_count_reg == SETTLE[SETTLE_W-1:0];
  wire                estimate_stage = valid_pipe_reg[2];
  wire                apply_stage = valid_pipe_reg[3];

  always @(posedge clk) begin
    if (!rst_n || restart || !run) begin
      window_valid_reg <= 1'b0;
      valid_pipe_reg   <= 4'd0;
      counted_reg      <= 1'b0;
      apply_reg        <= 1'b0;
    end else begin
      window_valid_reg <= window_end;
      valid_pipe_reg   <= {valid_pipe_reg[2:0], window_valid_reg};
      counted_reg      <= estimate_stage && qualified_pipe_reg[2];
      apply_reg        <= estimate_stage && qualified_pipe_reg[2] && !freeze;
    end
  end

  always @(posedge clk) begin
    if (window_end) begin
      qualified_reg    <= !(|s_sparse) && !sat_over_next && !mixed;
      sat_ok_reg       <= !sat_over_next;
      mixed_window_reg <= mixed;
    end
    qualified_pipe_reg <= {qualified_pipe_reg[2:0], qualified_reg};
    sat_ok_pipe_reg    <= {sat_ok_pipe_reg[2:0], sat_ok_reg};
  end

  always @(posedge clk) begin
    if (!rst_n || restart || !enable) begin
      settle_count_reg <= {SETTLE_W{1'b0}};
      cal_done_reg     <= 1'b0;
    end else begin
      if (counted_reg && !settled) begin
        settle_count_reg <= &s_quiet && common_quiet_reg ? settle_count_reg + 1'b1 : {SETTLE_W{1'b0}};
      end
      cal_done_reg <= settled || freeze;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      discard_count_reg <= {EVENT_W{1'b0}};
    end else if (window_valid_reg && !qualified_reg && !(&discard_count_reg)) begin
      discard_count_reg <= discard_count_reg + 1'b1;
    end
  end

  // window boundaries of the sums across slices, two cycles behind the slices
  reg [1:0] first_pipe_reg;
  reg [1:0] end_pipe_reg;
  reg [1:0] fresh_pipe_reg;

  // the first words of a window were corrected before the update of the last window landed
  wire fresh = timer_reg >= `ARX_TICAL_PEAK_SKIP;

  always @(posedge clk) begin
    if (!rst_n) begin
      first_pipe_reg <= 2'b11;
      end_pipe_reg   <= 2'b00;
    end else begin
      first_pipe_reg <= {first_pipe_reg[0], first_reg};
      end_pipe_reg   <= {end_pipe_reg[0], window_end};
    end
    fresh_pipe_reg <= {fresh_pipe_reg[0], fresh};
  end

  // settings and strobes, one registered copy per group of slices
  (* keep *) reg [GROUPS-1:0] first_group_reg;
  (* keep *) reg [GROUPS-1:0] estimate_group_reg;
  (* keep *) reg [GROUPS-1:0] apply_group_reg;
  (* keep *) reg [GROUPS-1:0] reload_group_reg;
  (* keep *) reg [GROUPS-1:0] rescale_group_reg;
  (* keep *) reg [GROUPS*TIMER_W-1:0] level_min_group_reg;
  (* keep *) reg [GROUPS*MAG_W-1:0] level_edge_group_reg;
  (* keep *) reg [GROUPS*7-1:0] offset_exponent_group_reg;
  (* keep *) reg [GROUPS*7-1:0] gain_exponent_group_reg;
  (* keep *) reg [GROUPS*8-1:0] offset_settle_group_reg;
  (* keep *) reg [GROUPS*8-1:0] gain_settle_group_reg;
  (* keep *) reg [GROUPS*TOTAL_W-1:0] total_group_reg;
  (* keep *) reg [GROUPS*GAIN_W-1:0] common_group_reg;
  (* keep *) reg [GROUPS*2-1:0] recentre_group_reg;

  wire [7:0] offset_settle_limit;
  wire [7:0] gain_settle_limit;
  reg [MAG_W-1:0] level_edge_reg;
  reg [TOTAL_W-1:0] total_reg;
  reg [TOTAL_W-1:0] total_acc_reg;
  wire [ALL_SUM_W-1:0] all_abs;
  reg [SAMPLE_W-1:0] peak_acc_reg;
  reg [SAMPLE_W-1:0] peak_reg;
  wire [SAMPLE_W-1:0] all_peak;
  wire [ALL_MATCH_W-1:0] all_match;
  reg [GAIN_W-1:0] common_reg;
  reg [GAIN_W-1:0] common_next_reg;
  reg [1:0] recentre;
  wire [GROUPS*GROUP_SUM_W-1:0] group_abs;
  wire [GROUPS*SAMPLE_W-1:0] group_peak;
  wire [GROUPS*GROUP_MATCH_W-1:0] group_match;

  wire [TOTAL_W-1:0] all_abs_wide = {{(TOTAL_W - ALL_SUM_W) {1'b0}}, all_abs};
  wire [TOTAL_W-1:0] total_next = first_pipe_reg[1] ? all_abs_wide : total_acc_reg + all_abs_wide;
  wire [SAMPLE_W-1:0] fresh_peak = fresh_pipe_reg[1] ? all_peak : {SAMPLE_W{1'b0}};
  wire [            SAMPLE_W-1:0] peak_next =
      first_pipe_reg[1] || fresh_peak > peak_acc_reg ? fresh_peak : peak_acc_reg;
  wire [GAIN_W-1:0] common_update;

  always @(posedge clk) begin
    if (!rst_n || restart || !run) begin
      first_group_reg    <= {GROUPS{1'b1}};
      estimate_group_reg <= {GROUPS{1'b0}};
      apply_group_reg    <= {GROUPS{1'b0}};
    end else begin
      first_group_reg    <= {GROUPS{window_end}};
      estimate_group_reg <= {GROUPS{valid_pipe_reg[1]}};
      apply_group_reg    <= {GROUPS{estimate_stage && qualified_pipe_reg[2] && !freeze}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reload_group_reg  <= {GROUPS{1'b0}};
      rescale_group_reg <= {GROUPS{1'b0}};
    end else begin
      reload_group_reg  <= {GROUPS{restart}};
      rescale_group_reg <= {GROUPS{gain_apply}};
    end
  end

  always @(posedge clk) begin
    level_min_group_reg       <= {GROUPS{cfg_level_min_next}};
    level_edge_group_reg      <= {GROUPS{level_edge_reg}};
    offset_exponent_group_reg <= {GROUPS{offset_exponent}};
    gain_exponent_group_reg   <= {GROUPS{gain_exponent}};
    offset_settle_group_reg   <= {GROUPS{offset_settle_limit}};
    gain_settle_group_reg     <= {GROUPS{gain_settle_limit}};
    if (end_pipe_reg[1]) begin
      total_group_reg <= {GROUPS{total_next}};
      total_reg       <= total_next;
      peak_reg        <= peak_next;
    end
    // a written gain wins over the estimate of a window, whose apply then carries it
    if (gain_apply) begin
      common_group_reg <= {GROUPS{gain_common}};
      common_next_reg  <= gain_common;
    end else if (estimate_stage) begin
      common_group_reg <= {GROUPS{common_update}};
      common_next_reg  <= common_update;
    end
    if (estimate_stage) begin
      recentre_group_reg <= {GROUPS{recentre}};
    end
  end

  // window sum of magnitudes and window peak over every slice
  arx_tical_reduce #(
      .ITEMS      (GROUPS),
      .ABS_W      (GROUP_SUM_W),
      .ABS_SUM_W  (ALL_SUM_W),
      .MATCH_W    (GROUP_MATCH_W),
      .MATCH_SUM_W(ALL_MATCH_W)
  ) u_reduce_groups (
      .clk    (clk),
      .s_abs  (group_abs),
      .s_peak (group_peak),
      .s_match(group_match),
      .m_abs  (all_abs),
      .m_peak (all_peak),
      .m_match(all_match)
  );

  always @(posedge clk) begin
    total_acc_reg <= total_next;
    peak_acc_reg  <= peak_next;
  end

  // The step peak leaves out every word with more than half of its samples saturated, so that a
  // saturation burst at the ADC does not read as a rise of the amplitude.
  localparam integer BURST_COUNT = LANES / 2;

  reg [1:0] burst_pipe_reg;
  reg [SAMPLE_W-1:0] step_peak_acc_reg;
  reg [SAMPLE_W-1:0] step_peak_reg;
  reg step_peak_valid_reg;

  wire [SAMPLE_W-1:0] step_fresh = burst_pipe_reg[1] ? {SAMPLE_W{1'b0}} : fresh_peak;
  wire [SAMPLE_W-1:0] step_peak_next =
      first_pipe_reg[1] || step_fresh > step_peak_acc_reg ? step_fresh : step_peak_acc_reg;

  always @(posedge clk) begin
    burst_pipe_reg    <= {burst_pipe_reg[0], s_sat_count > BURST_COUNT[COUNT_W-1:0]};
    step_peak_acc_reg <= step_peak_next;
    if (end_pipe_reg[1]) begin
      step_peak_reg <= step_peak_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart || !run) begin
      step_peak_valid_reg <= 1'b0;
    end else begin
      step_peak_valid_reg <= end_pipe_reg[1] && !mixed_window_reg;
    end
  end

  // the settling limits of the slices scale with the common gain, because their steps are taken at
  // the ingress output, where the pattern noise of a window grows with the gain, and by sqrt(2)
  // (181/128) for each halving of a slice's samples in a window below 2^SETTLE_LOG, because that
  // noise grows as the square root of the samples falls. A loop shift below SETTLE_SHIFT doubles
  // the noise of its step for each code, so it doubles that step's limit too.
  localparam integer SETTLE_LOG = `ARX_TICAL_SETTLE_LOG;
  localparam integer SETTLE_SHIFT = `ARX_TICAL_SETTLE_SHIFT;
  localparam [7:0] ROOT_TWO = `ARX_TICAL_ROOT_TWO;
  localparam [30:0] SETTLE_HALF = 31'h8000;

  // the window log is at least WINDOW_BASE + PER_LOG, so the gap below the reference is at most 6
  // verilator lint_off UNUSEDSIGNAL
  wire [5:0] settle_gap_full =
      window_log_next < SETTLE_LOG[5:0] ? SETTLE_LOG[5:0] - window_log_next : 6'd0;
  // verilator lint_on UNUSEDSIGNAL
  wire [2:0] settle_gap = settle_gap_full[2:0];
  wire offset_widen = offset_shift < SETTLE_SHIFT[`ARX_SHIFT_W:0];
  wire gain_widen = gain_shift < SETTLE_SHIFT[`ARX_SHIFT_W:0];
  wire [17:0] settle_base = {10'd0, cfg_settle_step_next} * {8'd0, common_reg};
  wire [25:0] settle_root =
      settle_gap[0] ? {8'd0, settle_base} * {18'd0, ROOT_TWO} : {1'b0, settle_base, 7'd0};
  wire [30:0] offset_settle_wide =
      {5'd0, settle_root} << ({1'b0, settle_gap[2:1]} + {2'd0, offset_widen});
  wire [30:0] gain_settle_wide =
      {5'd0, settle_root} << ({1'b0, settle_gap[2:1]} + {2'd0, gain_widen});
  // the fraction bits of the scaled limits only carry into their rounding
  // verilator lint_off UNUSEDSIGNAL
  wire [30:0] offset_settle_rounded = offset_settle_wide + SETTLE_HALF;
  wire [30:0] gain_settle_rounded = gain_settle_wide + SETTLE_HALF;
  // verilator lint_on UNUSEDSIGNAL

  assign offset_settle_limit = |offset_settle_rounded[30:24] ? 8'hff : offset_settle_rounded[23:16];
  assign gain_settle_limit = |gain_settle_rounded[30:24] ? 8'hff : gain_settle_rounded[23:16];

  // common gain from the window peak against the peak target, in ADC calibration only
  reg signed [PRODUCT_W-1:0] common_product_reg;

  wire signed [8:0] peak_error = $signed({1'b0, cfg_peak_target}) - $signed({1'b0, peak_reg});
  wire signed [PRODUCT_W-1:0] common_product_next = $signed({1'b0, common_reg}) * peak_error;
  // the product of a 10-bit gain and a 9-bit error leaves the top bits as copies of the sign
  // verilator lint_off UNUSEDSIGNAL
  wire signed [PRODUCT_W-1:0] common_rounded = (common_product_reg + COMMON_HALF) >>> PEAK_SHIFT;
  // verilator lint_on UNUSEDSIGNAL
  wire signed [COMMON_STEP_W-1:0] common_step = common_rounded[COMMON_STEP_W-1:0];
  wire signed [COMMON_STEP_W:0] common_sum = $signed(
      {{(COMMON_STEP_W - GAIN_W + 1) {1'b0}}, common_reg}
  ) + $signed(
      {common_step[COMMON_STEP_W-1], common_step}
  );
  wire [GAIN_W-1:0] common_limited =
      common_sum[COMMON_STEP_W] ? {GAIN_W{1'b0}} :
      (|common_sum[COMMON_STEP_W-1:GAIN_W] ? GAIN_MAX : common_sum[GAIN_W-1:0]);
  // the common gain counts as settled while the window peak is within settle_step/2 of the target,
  // which is wider than the slices' limit because the peak of a window jitters by several LSB, and a
  // gain held at its limit counts as settled too, so a weak signal still ends the stage
  wire [8:0] peak_distance = peak_error[8] ? -peak_error : peak_error;
  wire common_still = common_limited == common_reg;
  wire common_small = {peak_distance, 1'b0} <= {2'b00, cfg_settle_step};

  // C changes at the edge where the slices take it, one edge after the strobe, and the strobe has
  // just loaded C' into common_next_reg
  wire rescale = rescale_pipe_reg[0];
  wire [GAIN_W-1:0] common_held = rescale ? common_next_reg : common_reg;

  assign common_update = gain_hold ? common_held : common_limited;

  always @(posedge clk) begin
    common_product_reg <= common_product_next;
  end

  always @(posedge clk) begin
    if (estimate_stage) begin
      common_quiet_reg <= gain_hold || common_still || common_small;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      common_reg <= `ARX_GAIN_RST;
    end else if (rescale) begin
      common_reg <= common_next_reg;
    end else if (apply_reg) begin
      common_reg <= common_next_reg;
    end
  end

  // the matches are kept centred on zero, so that the common gain alone sets the mean gain
  always @(*) begin
    if ($signed(all_match) >= MATCH_BOUND) begin
      recentre = 2'b11;
    end else if ($signed(all_match) <= -MATCH_BOUND) begin
      recentre = 2'b01;
    end else begin
      recentre = 2'b00;
    end
  end

  // common mean magnitude per sample, the division by 36 taken as a multiply
  reg [MAG_SCALED_W-1:0] mag_scaled_reg;
  reg [MAG_PRODUCT_W-1:0] mag_product_reg;
  reg [MAG_W-1:0] mag_reg;

  wire [TOTAL_W+`ARX_TICAL_MAG_FRAC-1:0] total_fraction = {total_reg, {`ARX_TICAL_MAG_FRAC{1'b0}}};
  // the window total of magnitudes is at most 36 x 128 times the window length
  // verilator lint_off UNUSEDSIGNAL
  wire [TOTAL_W+`ARX_TICAL_MAG_FRAC-1:0] total_per_sample = total_fraction >> window_log;
  wire [MAG_PRODUCT_W-1:0] mag_rounded = (mag_product_reg + MAG_HALF) >> MAG_DROP;
  // verilator lint_on UNUSEDSIGNAL
  wire mag_over = |mag_rounded[MAG_PRODUCT_W-1:MAG_W];
  wire [MAG_W-1:0] mag_mean = mag_over ? {MAG_W{1'b1}} : mag_rounded[MAG_W-1:0];

  always @(posedge clk) begin
    mag_scaled_reg  <= total_per_sample[MAG_SCALED_W-1:0];
    mag_product_reg <= mag_scaled_reg * RECIP_SLICES;
  end

  always @(posedge clk) begin
    if (!rst_n || restart) begin
      mag_reg        <= `ARX_TICAL_MAG_RST;
      level_edge_reg <= `ARX_TICAL_MAG_RST;
    end else if (apply_stage) begin
      if (qualified_pipe_reg[3]) begin
        mag_reg <= mag_mean;
      end
      // a single-level run still moves the bin edge, so the window after it is judged fairly
      if (sat_ok_pipe_reg[3]) begin
        level_edge_reg <= mag_mean;
      end
    end
  end

  // group sums and peak, one cycle behind the slices
  genvar group;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam integer FIRST_SLICE = group * GROUP_SIZE;

      arx_tical_reduce #(
          .ITEMS      (GROUP_SIZE),
          .ABS_W      (WORD_W),
          .ABS_SUM_W  (GROUP_SUM_W),
          .MATCH_W    (MATCH_W),
          .MATCH_SUM_W(GROUP_MATCH_W)
      ) u_reduce_slices (
          .clk    (clk),
          .s_abs  (s_word_abs[FIRST_SLICE*WORD_W+:GROUP_SIZE*WORD_W]),
          .s_peak (s_word_peak[FIRST_SLICE*SAMPLE_W+:GROUP_SIZE*SAMPLE_W]),
          .s_match(s_match[FIRST_SLICE*MATCH_W+:GROUP_SIZE*MATCH_W]),
          .m_abs  (group_abs[group*GROUP_SUM_W+:GROUP_SUM_W]),
          .m_peak (group_peak[group*SAMPLE_W+:SAMPLE_W]),
          .m_match(group_match[group*GROUP_MATCH_W+:GROUP_MATCH_W])
      );
    end
  endgenerate

  assign first_copy = first_group_reg;
  assign estimate_copy = estimate_group_reg;
  assign apply_copy = apply_group_reg;
  assign reload_copy = reload_group_reg;
  assign rescale_copy = rescale_group_reg;
  assign level_min_copy = level_min_group_reg;
  assign level_edge_copy = level_edge_group_reg;
  assign offset_exponent_copy = offset_exponent_group_reg;
  assign gain_exponent_copy = gain_exponent_group_reg;
  assign offset_settle_copy = offset_settle_group_reg;
  assign gain_settle_copy = gain_settle_group_reg;
  assign total_copy = total_group_reg;
  assign common_copy = common_group_reg;
  assign recentre_copy = recentre_group_reg;

  assign window_valid = window_valid_reg;
  assign window_qualified = qualified_reg;
  assign skew_run = run && skew_enable;

  assign m_cal_done = cal_done_reg;
  assign m_mag = mag_reg;
  assign m_common = common_reg;
  assign m_discard_count = discard_count_reg;
  assign m_step_peak_valid = step_peak_valid_reg;
  assign m_step_peak = step_peak_reg;

endmodule
