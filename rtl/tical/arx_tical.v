`include "arx_defs.vh"

module arx_tical #(
    parameter integer LANES = 144
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire [         LANES*`ARX_SAMPLE_W-1:0] s_data,
    input  wire [                `ARX_COUNT_W-1:0] s_sat_count,
    input  wire [`ARX_SLICES*`ARX_SLICE_TED_W-1:0] s_slice_ted,
    input  wire                                    enable,
    input  wire                                    skew_enable,
    input  wire                                    hold,
    input  wire                                    restart,
    input  wire                                    gain_hold,
    input  wire                                    gain_apply,
    input  wire [                 `ARX_GAIN_W-1:0] gain_common,
    input  wire [                             3:0] cfg_window,
    input  wire [                             3:0] cfg_window_next,
    input  wire [                `ARX_TIMER_W-1:0] cfg_level_min_next,
    input  wire [                `ARX_TIMER_W-1:0] cfg_sat_max,
    input  wire [                             7:0] cfg_peak_target,
    input  wire [                `ARX_SHIFT_W-1:0] cfg_offset_shift_next,
    input  wire [                `ARX_SHIFT_W-1:0] cfg_gain_shift_next,
    input  wire [                             7:0] cfg_settle_step,
    input  wire [                             7:0] cfg_settle_step_next,
    input  wire [                `ARX_TIMER_W-1:0] cfg_skew_interval,
    input  wire [                `ARX_SHIFT_W-1:0] cfg_skew_shift,
    input  wire [                             1:0] cfg_freeze,
    output wire [   `ARX_SLICES*`ARX_OFFSET_W-1:0] m_offset,
    output wire [     `ARX_SLICES*`ARX_GAIN_W-1:0] m_gain,
    output wire [ `ARX_TAIL_LANES*`ARX_GAIN_W-1:0] m_gain_tail,
    output wire [     `ARX_SLICES*`ARX_TRIM_W-1:0] m_skew_trim,
    output wire                                    m_cal_done,
    output wire [                  `ARX_MAG_W-1:0] m_mag,
    output wire [                 `ARX_GAIN_W-1:0] m_common,
    output wire [                `ARX_EVENT_W-1:0] m_discard_count,
    output wire                                    m_step_peak_valid,
    output wire [               `ARX_SAMPLE_W-1:0] m_step_peak
);

  localparam integer SLICES = `ARX_SLICES;
  localparam integer SAMPLE_W = `ARX_SAMPLE_W;
  localparam integer TIMER_W = `ARX_TIMER_W;
  localparam integer GAIN_W = `ARX_GAIN_W;
  localparam integer MATCH_W = GAIN_W - 1;
  localparam integer MAG_W = `ARX_MAG_W;
  localparam integer PER_SLICE = LANES / SLICES;
  localparam integer PER_LOG = PER_SLICE >= 8 ? 3 : PER_SLICE >= 4 ? 2 : PER_SLICE >= 2 ? 1 : 0;
  localparam integer GROUPS = `ARX_TICAL_GROUPS;
  localparam integer GROUP_SIZE = SLICES / GROUPS;
  localparam integer WORD_W = SAMPLE_W + PER_LOG + 2;
  localparam integer TOTAL_W = WORD_W + 25;
  localparam integer TAIL = `ARX_TAIL_LANES;
  localparam integer TAIL_FIRST = SLICES - TAIL;

  wire [SLICES*GAIN_W-1:0] gain_tail;

  wire [SLICES-1:0] sparse;
  wire [SLICES-1:0] quiet;
  wire [SLICES*WORD_W-1:0] word_abs;
  wire [SLICES*SAMPLE_W-1:0] word_peak;
  wire [SLICES*MATCH_W-1:0] match;

  wire [GROUPS-1:0] first_copy;
  wire [GROUPS-1:0] estimate_copy;
  wire [GROUPS-1:0] apply_copy;
  wire [GROUPS-1:0] reload_copy;
  wire [GROUPS-1:0] rescale_copy;
  wire [GROUPS*TIMER_W-1:0] level_min_copy;
  wire [GROUPS*MAG_W-1:0] level_edge_copy;
  wire [GROUPS*7-1:0] offset_exponent_copy;
  wire [GROUPS*7-1:0] gain_exponent_copy;
  wire [GROUPS*8-1:0] offset_settle_copy;
  wire [GROUPS*8-1:0] gain_settle_copy;
  wire [GROUPS*TOTAL_W-1:0] total_copy;
  wire [GROUPS*GAIN_W-1:0] common_copy;
  wire [GROUPS*2-1:0] recentre_copy;

  wire first;
  wire window_end;
  wire window_valid;
  wire window_qualified;
  wire skew_run;

  // windows, settling, common gain, mean magnitude and the sums across slices
  arx_tical_common #(
      .LANES  (LANES),
      .PER_LOG(PER_LOG)
  ) u_common (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_sat_count          (s_sat_count),
      .s_sparse             (sparse),
      .s_quiet              (quiet),
      .s_word_abs           (word_abs),
      .s_word_peak          (word_peak),
      .s_match              (match),
      .enable               (enable),
      .skew_enable          (skew_enable),
      .hold                 (hold),
      .restart              (restart),
      .gain_hold            (gain_hold),
      .gain_apply           (gain_apply),
      .gain_common          (gain_common),
      .cfg_window           (cfg_window),
      .cfg_window_next      (cfg_window_next),
      .cfg_level_min_next   (cfg_level_min_next),
      .cfg_sat_max          (cfg_sat_max),
      .cfg_peak_target      (cfg_peak_target),
      .cfg_offset_shift_next(cfg_offset_shift_next),
      .cfg_gain_shift_next  (cfg_gain_shift_next),
      .cfg_settle_step      (cfg_settle_step),
      .cfg_settle_step_next (cfg_settle_step_next),
      .freeze               (cfg_freeze[0]),
      .first_copy           (first_copy),
      .estimate_copy        (estimate_copy),
      .apply_copy           (apply_copy),
      .reload_copy          (reload_copy),
      .rescale_copy         (rescale_copy),
      .level_min_copy       (level_min_copy),
      .level_edge_copy      (level_edge_copy),
      .offset_exponent_copy (offset_exponent_copy),
      .gain_exponent_copy   (gain_exponent_copy),
      .offset_settle_copy   (offset_settle_copy),
      .gain_settle_copy     (gain_settle_copy),
      .total_copy           (total_copy),
      .common_copy          (common_copy),
      .recentre_copy        (recentre_copy),
      .first                (first),
      .window_end           (window_end),
      .window_valid         (window_valid),
      .window_qualified     (window_qualified),
      .skew_run             (skew_run),
      .m_cal_done           (m_cal_done),
      .m_mag                (m_mag),
      .m_common             (m_common),
      .m_discard_count      (m_discard_count),
      .m_step_peak_valid    (m_step_peak_valid),
      .m_step_peak          (m_step_peak)
  );

  // offset and gain of every slice, in groups that share their copies of the settings
  genvar group;
  genvar slice;
  genvar member;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      for (slice = 0; slice < GROUP_SIZE; slice = slice + 1) begin : g_slice
        localparam integer INDEX = group * GROUP_SIZE + slice;
        localparam integer IS_TAIL = INDEX >= TAIL_FIRST ? 1 : 0;

        wire [PER_SLICE*SAMPLE_W-1:0] samples;

        for (member = 0; member < PER_SLICE; member = member + 1) begin : g_member
          localparam integer LANE = INDEX + member * SLICES;

          assign samples[member*SAMPLE_W+:SAMPLE_W] = s_data[LANE*SAMPLE_W+:SAMPLE_W];
        end

        arx_tical_slice #(
            .PER_SLICE(PER_SLICE),
            .PER_LOG  (PER_LOG),
            .TAIL     (IS_TAIL)
        ) u_slice (
            .clk            (clk),
            .rst_n          (rst_n),
            .s_data         (samples),
            .first          (first_copy[group]),
            .estimate       (estimate_copy[group]),
            .apply          (apply_copy[group]),
            .reload         (reload_copy[group]),
            .rescale        (rescale_copy[group]),
            .cfg_level_min  (level_min_copy[group*TIMER_W+:TIMER_W]),
            .level_edge     (level_edge_copy[group*MAG_W+:MAG_W]),
            .offset_exponent(offset_exponent_copy[group*7+:7]),
            .gain_exponent  (gain_exponent_copy[group*7+:7]),
            .offset_settle  (offset_settle_copy[group*8+:8]),
            .gain_settle    (gain_settle_copy[group*8+:8]),
            .s_total        (total_copy[group*TOTAL_W+:TOTAL_W]),
            .common_gain    (common_copy[group*GAIN_W+:GAIN_W]),
            .recentre       (recentre_copy[group*2+:2]),
            .lead           (IS_TAIL != 0 && gain_apply),
            .lead_common    (IS_TAIL != 0 ? gain_common : {GAIN_W{1'b0}}),
            .m_sparse       (sparse[INDEX]),
            .m_quiet        (quiet[INDEX]),
            .m_word_abs     (word_abs[INDEX*WORD_W+:WORD_W]),
            .m_word_peak    (word_peak[INDEX*SAMPLE_W+:SAMPLE_W]),
            .m_match        (match[INDEX*MATCH_W+:MATCH_W]),
            .m_offset       (m_offset[INDEX*`ARX_OFFSET_W+:`ARX_OFFSET_W]),
            .m_gain         (m_gain[INDEX*`ARX_GAIN_W+:`ARX_GAIN_W]),
            .m_gain_tail    (gain_tail[INDEX*GAIN_W+:GAIN_W])
        );
      end
    end
  endgenerate

  // gains of the last ingress lanes, slices TAIL_FIRST to SLICES - 1; the other slices' tail outputs
  // are their gains and stay unused
  wire unused_ok;

  assign m_gain_tail = gain_tail[TAIL_FIRST*GAIN_W+:TAIL*GAIN_W];
  assign unused_ok = &{1'b0, gain_tail[TAIL_FIRST*GAIN_W-1:0]};

  // skew trims
  wire skew_step;
  wire skew_recenter;

  arx_tical_skew u_skew (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_slice_ted      (s_slice_ted),
      .first            (first),
      .window_end       (window_end),
      .window_valid     (window_valid),
      .window_qualified (window_qualified),
      .run              (skew_run),
      .freeze           (cfg_freeze[1]),
      .reload           (restart),
      .cfg_skew_interval(cfg_skew_interval),
      .cfg_skew_shift   (cfg_skew_shift),
      .m_skew_trim      (m_skew_trim),
      .m_step           (skew_step),
      .m_recenter       (skew_recenter)
  );

endmodule
