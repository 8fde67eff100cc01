`include "arx_defs.vh"

module arx_tical_sva #(
    parameter int PER_LOG = 2
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   restart,
    input logic                                   apply,
    input logic                                   reload,
    input logic                                   rescale,
    input logic [                `ARX_GAIN_W-1:0] rescale_common,
    input logic                                   gain_hold,
    input logic                                   window_valid,
    input logic                                   qualified,
    input logic                                   skew_step,
    input logic                                   skew_recenter,
    input logic                                   skew_run,
    input logic                                   skew_start,
    input logic                                   skew_captured,
    input logic                                   skew_walk,
    input logic                                   skew_judge,
    input logic [                            5:0] skew_index,
    input logic                                   skew_decided,
    input logic                                   settled,
    input logic                                   freeze_offset_gain,
    input logic                                   cal_done,
    input logic [  `ARX_SLICES*`ARX_OFFSET_W-1:0] offset,
    input logic [    `ARX_SLICES*`ARX_GAIN_W-1:0] gain,
    input logic [`ARX_SLICES*(`ARX_GAIN_W-1)-1:0] match,
    input logic                                   lead,
    input logic [                `ARX_GAIN_W-1:0] lead_common,
    input logic [`ARX_TAIL_LANES*`ARX_GAIN_W-1:0] gain_tail,
    input logic [                `ARX_GAIN_W-1:0] common,
    input logic [    `ARX_SLICES*`ARX_TRIM_W-1:0] trim,
    input logic [                            3:0] cfg_window,
    input logic [                            3:0] cfg_window_next,
    input logic [                            7:0] cfg_settle_step,
    input logic [                            7:0] cfg_settle_step_next,
    input logic [               `ARX_TIMER_W-1:0] cfg_level_min_next,
    input logic [               `ARX_SHIFT_W-1:0] cfg_offset_shift_next,
    input logic [               `ARX_SHIFT_W-1:0] cfg_gain_shift_next,
    input logic [`ARX_TICAL_GROUPS*`ARX_TIMER_W-1:0] level_min_copy,
    input logic [           `ARX_TICAL_GROUPS*7-1:0] offset_exponent_copy,
    input logic [           `ARX_TICAL_GROUPS*7-1:0] gain_exponent_copy,
    input logic [           `ARX_TICAL_GROUPS*8-1:0] offset_settle_copy,
    input logic [           `ARX_TICAL_GROUPS*8-1:0] gain_settle_copy
);

  localparam int SLICES = `ARX_SLICES;
  localparam int OFFSET_W = `ARX_OFFSET_W;
  localparam int TRIM_W = `ARX_TRIM_W;
  localparam int GAIN_W = `ARX_GAIN_W;
  localparam int MATCH_W = GAIN_W - 1;
  localparam logic signed [OFFSET_W:0] STEP_MAX = `ARX_TICAL_STEP_MAX;
  localparam logic signed [GAIN_W+1:0] GAIN_MAX = (1 << GAIN_W) - 1;
  localparam logic signed [MATCH_W:0] MATCH_STEP_MAX = `ARX_TICAL_STEP_MAX + 1;
  localparam logic signed [TRIM_W-1:0] TRIM_MAX = `ARX_TRIM_MAX;
  localparam logic signed [TRIM_W-1:0] TRIM_MIN = `ARX_TRIM_MIN;
  localparam int GROUPS = `ARX_TICAL_GROUPS;
  localparam int TIMER_W = `ARX_TIMER_W;
  localparam int SHIFT_W = `ARX_SHIFT_W;
  localparam logic [5:0] LAST_SLICE = 6'(SLICES - 1);
  localparam int TAIL = `ARX_TAIL_LANES;
  localparam int TAIL_FIRST = SLICES - TAIL;

  // history kept by the checker so that the formal forms need no $past
  // the two flags start cleared at time zero because they describe the checker, not the design
  /* verilator lint_off PROCASSINIT */
  logic                                   started_reg = 1'b0;
  logic                                   reset_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                                   prev_rst_n_reg;
  logic                                   prev_restart_reg;
  logic                                   prev_apply_reg;
  logic                                   prev_reload_reg;
  logic                                   prev_rescale_reg;
  logic                                   prev_lead_reg;
  logic [                `ARX_GAIN_W-1:0] prev_lead_common_reg;
  logic [                `ARX_GAIN_W-1:0] prev_rescale_common_reg;
  logic                                   prev_hold_reg;
  logic                                   prev2_hold_reg;
  logic [                `ARX_GAIN_W-1:0] prev_common_reg;
  logic [`ARX_SLICES*(`ARX_GAIN_W-1)-1:0] prev_match_reg;
  logic                                   prev_step_reg;
  logic                                   prev_settled_reg;
  logic                                   prev_freeze_reg;
  logic [  `ARX_SLICES*`ARX_OFFSET_W-1:0] prev_offset_reg;
  logic [    `ARX_SLICES*`ARX_GAIN_W-1:0] prev_gain_reg;
  logic [    `ARX_SLICES*`ARX_TRIM_W-1:0] prev_trim_reg;
  logic                                   prev_cal_done_reg;
  logic [                            3:0] prev_window_next_reg;
  logic [                            7:0] prev_settle_next_reg;
  logic [                     TIMER_W-1:0] prev_level_min_next_reg;
  logic [                     SHIFT_W-1:0] prev_offset_shift_next_reg;
  logic [                     SHIFT_W-1:0] prev_gain_shift_next_reg;
  logic                                   prev_skew_run_reg;
  logic                                   prev_walk_reg;
  logic                                   prev_judge_reg;
  logic [                            5:0] prev_index_reg;
  logic                                   prev_decided_reg;
  logic [                      SLICES-1:0] added_reg;
  logic [                      SLICES-1:0] judged_reg;

  always_ff @(posedge clk) begin
    started_reg       <= 1'b1;
    prev_rst_n_reg    <= rst_n;
    prev_restart_reg  <= restart;
    prev_apply_reg    <= apply;
    prev_reload_reg   <= reload;
    prev_rescale_reg  <= rescale;
    prev_lead_reg     <= lead;
    prev_lead_common_reg <= lead_common;
    prev_rescale_common_reg <= rescale_common;
    prev_hold_reg     <= gain_hold;
    prev2_hold_reg    <= prev_hold_reg;
    prev_common_reg   <= common;
    prev_match_reg    <= match;
    prev_step_reg     <= skew_step;
    prev_settled_reg  <= settled;
    prev_freeze_reg   <= freeze_offset_gain;
    prev_offset_reg   <= offset;
    prev_gain_reg     <= gain;
    prev_trim_reg     <= trim;
    prev_cal_done_reg <= cal_done;
    prev_window_next_reg <= cfg_window_next;
    prev_settle_next_reg <= cfg_settle_step_next;
    prev_level_min_next_reg <= cfg_level_min_next;
    prev_offset_shift_next_reg <= cfg_offset_shift_next;
    prev_gain_shift_next_reg <= cfg_gain_shift_next;
    prev_skew_run_reg <= skew_run;
    prev_walk_reg     <= skew_walk;
    prev_judge_reg    <= skew_judge;
    prev_index_reg    <= skew_index;
    prev_decided_reg  <= skew_decided;
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
  end

  logic checked;
  logic corrections_held;
  logic trims_held;
  logic trims_one_code;
  logic trims_off_rails;
  logic steps_bounded;
  logic done_ok;
  logic gains_formed;
  logic tails_formed;
  logic common_held;

  assign checked = reset_seen_reg && prev_rst_n_reg && !prev_restart_reg && !prev_reload_reg;

  // corrections move only when a qualifying window is applied, so a discarded window moves nothing,
  // and a gain write moves the common gain and with it the slice gains alone
  assign corrections_held = prev_apply_reg || (offset == prev_offset_reg && match == prev_match_reg
      && (prev_rescale_reg || (gain == prev_gain_reg && common == prev_common_reg)));

  // the step of a window was decided with the gain hold of the cycle before it was applied
  assign common_held = !(prev_hold_reg && prev2_hold_reg) || common == prev_common_reg ||
      (prev_rescale_reg && common == prev_rescale_common_reg);
  // the step and re-centring flags are registered, so they are high in the cycle after the trims move
  assign trims_held = skew_step || skew_recenter || trim == prev_trim_reg;

  always_comb begin
    trims_one_code  = 1'b1;
    trims_off_rails = 1'b1;
    steps_bounded   = 1'b1;
    gains_formed    = 1'b1;
    for (int s = 0; s < SLICES; s++) begin
      automatic logic signed [TRIM_W-1:0] trim_now = trim[s*TRIM_W+:TRIM_W];
      automatic logic signed [TRIM_W-1:0] trim_was = prev_trim_reg[s*TRIM_W+:TRIM_W];
      automatic logic signed [OFFSET_W-1:0] offset_now = offset[s*OFFSET_W+:OFFSET_W];
      automatic logic signed [OFFSET_W-1:0] offset_was = prev_offset_reg[s*OFFSET_W+:OFFSET_W];
      automatic logic [GAIN_W-1:0] gain_now = gain[s*GAIN_W+:GAIN_W];
      automatic logic signed [MATCH_W-1:0] match_now = match[s*MATCH_W+:MATCH_W];
      automatic logic signed [MATCH_W-1:0] match_was = prev_match_reg[s*MATCH_W+:MATCH_W];
      automatic
      logic signed [TRIM_W:0]
      trim_move = (TRIM_W + 1)'(trim_now) - (TRIM_W + 1)'(trim_was);
      automatic
      logic signed [OFFSET_W:0]
      offset_move = (OFFSET_W + 1)'(offset_now) - (OFFSET_W + 1)'(offset_was);
      automatic
      logic signed [MATCH_W:0]
      match_move = (MATCH_W + 1)'(match_now) - (MATCH_W + 1)'(match_was);
      automatic
      logic signed [GAIN_W+1:0]
      gain_formed = $signed(
          {2'b00, common}
      ) + (GAIN_W + 2)'(match_now);
      automatic
      logic signed [GAIN_W+1:0]
      gain_expected = gain_formed < 0 ? '0 : (gain_formed > GAIN_MAX ? GAIN_MAX : gain_formed);
      if (trim_move > 1 || trim_move < -1) trims_one_code = 1'b0;
      if (trim_now > TRIM_MAX || trim_now < TRIM_MIN) trims_off_rails = 1'b0;
      if (offset_move > STEP_MAX || offset_move < -STEP_MAX) steps_bounded = 1'b0;
      if (match_move > MATCH_STEP_MAX || match_move < -MATCH_STEP_MAX) steps_bounded = 1'b0;
      if ($signed({2'b00, gain_now}) != gain_expected) gains_formed = 1'b0;
    end
  end

  // the gains of the last ingress lanes are the gains of their slices, but in the cycle after the
  // strobe of a gain write, where they carry its common gain with the match of that cycle
  always_comb begin
    tails_formed = 1'b1;
    for (int i = 0; i < TAIL; i++) begin
      automatic int s = TAIL_FIRST + i;
      automatic logic [GAIN_W-1:0] tail_now = gain_tail[i*GAIN_W+:GAIN_W];
      automatic logic [GAIN_W-1:0] gain_now = gain[s*GAIN_W+:GAIN_W];
      automatic logic signed [MATCH_W-1:0] match_now = match[s*MATCH_W+:MATCH_W];
      automatic
      logic signed [GAIN_W+1:0]
      lead_formed = $signed(
          {2'b00, prev_lead_common_reg}
      ) + (GAIN_W + 2)'(match_now);
      automatic
      logic signed [GAIN_W+1:0]
      lead_expected = lead_formed < 0 ? '0 : (lead_formed > GAIN_MAX ? GAIN_MAX : lead_formed);
      if (prev_lead_reg ? $signed({2'b00, tail_now}) != lead_expected : tail_now != gain_now)
        tails_formed = 1'b0;
    end
  end

  assign done_ok = !cal_done || prev_settled_reg || prev_freeze_reg;

  // every group copy of a calibration setting, and the setting read in place, change at one edge
  logic settings_in_step;
  logic copies_in_step;

  assign settings_in_step = cfg_window == prev_window_next_reg &&
      cfg_settle_step == prev_settle_next_reg;

  // a limit doubled for each code of its loop shift below the reference, rounded and saturated
  function automatic logic [7:0] settle_limit(longint wide, int shift);
    automatic int widen = shift < `ARX_TICAL_SETTLE_SHIFT ? `ARX_TICAL_SETTLE_SHIFT - shift : 0;
    automatic longint rounded = ((wide << widen) + 32768) / 65536;
    return rounded > 255 ? 8'hff : 8'(rounded);
  endfunction

  always_comb begin
    automatic logic [SHIFT_W-1:0] track = prev_cal_done_reg ? `ARX_TICAL_TRACK_SHIFT : '0;
    automatic logic [6:0] window_log = 7'(prev_window_next_reg) + 7'(`ARX_TICAL_WINDOW_BASE) +
        7'(PER_LOG);
    automatic logic [6:0] offset_exponent = window_log + 7'(prev_offset_shift_next_reg) +
        7'(track) - 7'd3;
    automatic logic [6:0] gain_exponent = window_log + 7'(prev_gain_shift_next_reg) + 7'(track) +
        7'd2;
    automatic int settle_gap = `ARX_TICAL_SETTLE_LOG - int'(window_log);
    automatic longint settle_wide;
    automatic logic [7:0] offset_limit;
    automatic logic [7:0] gain_limit;
    if (settle_gap < 0) settle_gap = 0;
    // the limit grows by the root of two, 181/128, for each halving of the window below the
    // reference, and doubles for each code of a loop shift below the reference shift
    settle_wide = longint'(prev_settle_next_reg) * longint'(prev_common_reg) *
        (settle_gap % 2 == 1 ? longint'(`ARX_TICAL_ROOT_TWO) : 128) *
        (longint'(1) << (settle_gap / 2));
    offset_limit = settle_limit(settle_wide, int'(prev_offset_shift_next_reg) + int'(track));
    gain_limit = settle_limit(settle_wide, int'(prev_gain_shift_next_reg) + int'(track));
    copies_in_step = 1'b1;
    for (int g = 0; g < GROUPS; g++) begin
      if (level_min_copy[g*TIMER_W+:TIMER_W] != prev_level_min_next_reg) copies_in_step = 1'b0;
      if (offset_exponent_copy[g*7+:7] != offset_exponent) copies_in_step = 1'b0;
      if (gain_exponent_copy[g*7+:7] != gain_exponent) copies_in_step = 1'b0;
      if (offset_settle_copy[g*8+:8] != offset_limit) copies_in_step = 1'b0;
      if (gain_settle_copy[g*8+:8] != gain_limit) copies_in_step = 1'b0;
    end
  end

  // the skew walk visits every slice once per add walk and once per judging walk
  logic skew_adding;
  logic skew_judging;
  logic skew_walk_last;
  logic walk_index_ok;
  logic walk_in_order;
  logic add_once;
  logic adds_complete;
  logic judge_once;
  logic judged_complete;
  logic step_after_judging;

  assign skew_adding = skew_walk && !skew_judge;
  assign skew_judging = skew_walk && skew_judge;
  assign skew_walk_last = skew_walk && skew_index == LAST_SLICE;
  assign walk_index_ok = skew_walk ? skew_index <= LAST_SLICE : skew_index == '0;
  assign walk_in_order = !(prev_skew_run_reg && prev_walk_reg && prev_index_reg != LAST_SLICE) ||
      (skew_walk && skew_judge == prev_judge_reg && skew_index == prev_index_reg + 6'd1);
  assign add_once = !skew_adding || !added_reg[skew_index];
  assign adds_complete = !(skew_adding && skew_walk_last) || &added_reg[SLICES-2:0];
  assign judge_once = !skew_judging || !judged_reg[skew_index];
  assign judged_complete = !skew_decided || &judged_reg;
  assign step_after_judging = !skew_step || prev_decided_reg;

  always_ff @(posedge clk) begin
    if (skew_start) begin
      added_reg <= '0;
    end else if (skew_adding) begin
      added_reg[skew_index] <= 1'b1;
    end
    if (skew_adding) begin
      judged_reg <= '0;
    end else if (skew_judging) begin
      judged_reg[skew_index] <= 1'b1;
    end
  end

`ifdef FORMAL
  // one-expression forms for the proof tools
  assert property (@(posedge clk) !checked || corrections_held);
  assert property (@(posedge clk) !checked || trims_held);
  assert property (@(posedge clk) !checked || trims_one_code);
  assert property (@(posedge clk) !reset_seen_reg || trims_off_rails);
  assert property (@(posedge clk) !checked || steps_bounded);
  assert property (@(posedge clk) !checked || !(skew_step && skew_recenter));
  assert property (@(posedge clk) !checked || done_ok);
  assert property (@(posedge clk) !checked || gains_formed);
  assert property (@(posedge clk) !checked || tails_formed);
  assert property (@(posedge clk) !checked || common_held);
  assert property (@(posedge clk) !reset_seen_reg || settings_in_step);
  assert property (@(posedge clk) !reset_seen_reg || copies_in_step);
  assert property (@(posedge clk) !reset_seen_reg || walk_index_ok);
  assert property (@(posedge clk) !checked || walk_in_order);
  assert property (@(posedge clk) !checked || add_once);
  assert property (@(posedge clk) !checked || adds_complete);
  assert property (@(posedge clk) !checked || judge_once);
  assert property (@(posedge clk) !checked || judged_complete);
  assert property (@(posedge clk) !checked || !skew_captured || !skew_walk);
  assert property (@(posedge clk) !checked || !skew_start || !skew_walk);
  assert property (@(posedge clk) !checked || step_after_judging);
  assert property (@(posedge clk)
      !started_reg || prev_rst_n_reg || (trim == '0 && !cal_done && gain == {SLICES{`ARX_GAIN_RST}} &&
      gain_tail == {TAIL{`ARX_GAIN_RST}}));
`else
  // concurrent forms
  discarded_windows_hold :
  assert property (@(posedge clk) checked |-> corrections_held);

  trims_move_on_steps :
  assert property (@(posedge clk) checked |-> trims_held);

  trim_step_one_code :
  assert property (@(posedge clk) checked |-> trims_one_code);

  trims_inside_rails :
  assert property (@(posedge clk) reset_seen_reg |-> trims_off_rails);

  // a window moves an offset or a gain match by at most the step limit, re-centring included
  correction_steps_bounded :
  assert property (@(posedge clk) checked |-> steps_bounded);

  // every slice gain is its match on top of the common gain, saturated to the ingress format
  gain_is_common_plus_match :
  assert property (@(posedge clk) checked |-> gains_formed);

  // the tail gains take a written common gain one edge before the slice gains
  tail_gain_leads_by_one_edge :
  assert property (@(posedge clk) checked |-> tails_formed);

  common_gain_held :
  assert property (@(posedge clk) checked |-> common_held);

  // a commit of the calibration set reaches the settings read in place and every group copy at
  // the edge that takes it, and a copy of a relative limit uses the common gain of the cycle before
  settings_apply_together :
  assert property (@(posedge clk) reset_seen_reg |-> settings_in_step);

  group_copies_apply_together :
  assert property (@(posedge clk) reset_seen_reg |-> copies_in_step);

  step_or_recenter :
  assert property (@(posedge clk) checked |-> !(skew_step && skew_recenter));

  steps_apart :
  assert property (@(posedge clk) checked && prev_step_reg |-> !skew_step);

  skew_walk_index_in_range :
  assert property (@(posedge clk) reset_seen_reg |-> walk_index_ok);

  // a walk goes through the slices in order and ends only on the last slice, reload and stop aside
  skew_walk_in_order :
  assert property (@(posedge clk) checked |-> walk_in_order);

  skew_one_add_per_slice :
  assert property (@(posedge clk) checked |-> add_once && adds_complete);

  skew_one_deviation_per_slice :
  assert property (@(posedge clk) checked |-> judge_once && judged_complete);

  // a window is captured only when the walk will be idle after it, so its add walk starts at once
  // and no snapshot is overwritten while a walk still reads it
  skew_capture_when_idle :
  assert property (@(posedge clk) checked && skew_captured |-> !skew_walk);

  skew_start_when_idle :
  assert property (@(posedge clk) checked && skew_start |-> !skew_walk);

  skew_step_after_judging :
  assert property (@(posedge clk) checked |-> step_after_judging);

  done_when_settled :
  assert property (@(posedge clk) checked |-> done_ok);

  // the verdict of a window is four cycles old when it is applied
  apply_after_verdict :
  assert property (@(posedge clk) checked && apply |-> $past(
      qualified, 4
  ) && $past(
      window_valid, 4
  ));

  reset_values :
  assert property (@(posedge clk) started_reg && !prev_rst_n_reg |->
      trim == '0 && !cal_done && offset == '0 && gain == {SLICES{`ARX_GAIN_RST}} &&
      gain_tail == {TAIL{`ARX_GAIN_RST}} && match == '0 && common == `ARX_GAIN_RST);

  corrections_known :
  assert property (@(posedge clk) reset_seen_reg |-> !$isunknown(
      trim
  ) && !$isunknown(
      offset
  ) && !$isunknown(
      gain
  ) && !$isunknown(
      gain_tail
  ) && !$isunknown(
      cal_done
  ) && !$isunknown(
      common
  ));
`endif

endmodule

bind arx_tical arx_tical_sva #(
    .PER_LOG(PER_LOG)
) u_arx_tical_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .restart           (restart),
    .apply             (u_common.apply_reg),
    .reload            (reload_copy[0]),
    .rescale           (u_common.rescale_pipe_reg[0]),
    .rescale_common    (u_common.common_next_reg),
    .gain_hold         (gain_hold),
    .window_valid      (window_valid),
    .qualified         (window_qualified),
    .skew_step         (skew_step),
    .skew_recenter     (skew_recenter),
    .skew_run          (u_skew.run),
    .skew_start        (u_skew.start),
    .skew_captured     (u_skew.captured_reg),
    .skew_walk         (u_skew.walk_reg),
    .skew_judge        (u_skew.judge_reg),
    .skew_index        (u_skew.index_reg),
    .skew_decided      (u_skew.decided_reg),
    .settled           (u_common.settled),
    .freeze_offset_gain(cfg_freeze[0]),
    .cal_done          (m_cal_done),
    .offset            (m_offset),
    .gain              (m_gain),
    .match             (match),
    .lead              (gain_apply),
    .lead_common       (gain_common),
    .gain_tail         (m_gain_tail),
    .common            (m_common),
    .trim              (m_skew_trim),
    .cfg_window        (cfg_window),
    .cfg_window_next   (cfg_window_next),
    .cfg_settle_step   (cfg_settle_step),
    .cfg_settle_step_next(cfg_settle_step_next),
    .cfg_level_min_next(cfg_level_min_next),
    .cfg_offset_shift_next(cfg_offset_shift_next),
    .cfg_gain_shift_next(cfg_gain_shift_next),
    .level_min_copy    (level_min_copy),
    .offset_exponent_copy(offset_exponent_copy),
    .gain_exponent_copy(gain_exponent_copy),
    .offset_settle_copy(offset_settle_copy),
    .gain_settle_copy  (gain_settle_copy)
);
