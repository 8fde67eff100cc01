`include "arx_defs.vh"

module arx_adapt #(
    parameter integer LANES = 144,
    parameter integer ERR_LATENCY = 4
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire [     LANES*`ARX_SAMPLE_W-1:0] s_data,
    input  wire                                s_valid,
    input  wire [        LANES*`ARX_SYM_W-1:0] s_dec,
    input  wire [        LANES*`ARX_ERR_W-1:0] s_err,
    input  wire [          LANES*`ARX_Y_W-1:0] s_y,
    input  wire [            `ARX_COUNT_W-1:0] s_sat_count,
    input  wire                                enable,
    input  wire                                track,
    input  wire                                commit_ready,
    input  wire                                commit_ready_early,
    input  wire                                restart,
    input  wire                                restart_next,
    input  wire                                start,
    input  wire [              `ARX_MAG_W-1:0] s_mag,
    input  wire [            `ARX_OUTER_W-1:0] s_outer,
    input  wire                                gain_write,
    input  wire                                gain_blocked,
    input  wire [             `ARX_GAIN_W-1:0] s_common,
    input  wire [             `ARX_GAIN_W-1:0] cfg_gain_scale,
    input  wire                                step_peak_valid,
    input  wire [           `ARX_SAMPLE_W-1:0] s_step_peak,
    input  wire                                cfg_step_enable,
    input  wire [                         3:0] cfg_step_windows,
    input  wire [                         7:0] cfg_step_limit,
    input  wire [                         3:0] cfg_step_hysteresis,
    input  wire [                         3:0] cfg_step_interval,
    input  wire [             `ARX_COEF_W-1:0] cfg_main,
    input  wire [             `ARX_COEF_W-1:0] cfg_pre_min,
    input  wire [             `ARX_COEF_W-1:0] cfg_pre_max,
    input  wire [             `ARX_COEF_W-1:0] cfg_post_min,
    input  wire [             `ARX_COEF_W-1:0] cfg_post_max,
    input  wire [              `ARX_RHO_W-1:0] cfg_rho_max,
    input  wire [            `ARX_SHIFT_W-1:0] cfg_tap_shift_acq,
    input  wire [            `ARX_SHIFT_W-1:0] cfg_tap_shift_trk,
    input  wire [            `ARX_SHIFT_W-1:0] cfg_level_shift_acq,
    input  wire [            `ARX_SHIFT_W-1:0] cfg_level_shift_trk,
    input  wire [            `ARX_SHIFT_W-1:0] cfg_rho_shift_acq,
    input  wire [            `ARX_SHIFT_W-1:0] cfg_rho_shift_trk,
    input  wire [            `ARX_SHIFT_W-1:0] cfg_blind_shift,
    input  wire [            `ARX_BLIND_W-1:0] cfg_blind_windows,
    input  wire [            `ARX_TIMER_W-1:0] cfg_window,
    input  wire [            `ARX_TIMER_W-1:0] cfg_level_min,
    input  wire [            `ARX_TIMER_W-1:0] cfg_sat_max,
    input  wire [                         2:0] cfg_freeze,
    input  wire [                         2:0] cfg_force,
    input  wire [                         2:0] cfg_freeze_next,
    input  wire [                         2:0] cfg_force_next,
    input  wire [   `ARX_TAPS*`ARX_COEF_W-1:0] cfg_force_coef,
    input  wire [`ARX_LEVELS*`ARX_LEVEL_W-1:0] cfg_force_level,
    input  wire [              `ARX_RHO_W-1:0] cfg_force_rho,
    output wire [   `ARX_TAPS*`ARX_COEF_W-1:0] m_coef,
    output wire [`ARX_LEVELS*`ARX_LEVEL_W-1:0] m_level,
    output wire [              `ARX_RHO_W-1:0] m_rho,
    output wire                                m_commit,
    output wire                                m_frozen,
    output wire                                m_blind,
    output wire [            `ARX_EVENT_W-1:0] m_discard_count,
    output wire                                m_gain_apply,
    output wire [             `ARX_GAIN_W-1:0] m_gain_common,
    output wire                                m_gain_refused,
    output wire [            `ARX_EVENT_W-1:0] m_gain_steps
);

  localparam integer TAPS = `ARX_TAPS;
  localparam integer MAIN = `ARX_MAIN_TAP;
  localparam integer PRE = `ARX_MAIN_TAP - 1;
  localparam integer POST = `ARX_MAIN_TAP + 1;
  localparam integer LEVELS = `ARX_LEVELS;
  localparam integer COEF_W = `ARX_COEF_W;
  localparam integer LEVEL_W = `ARX_LEVEL_W;
  localparam integer RHO_W = `ARX_RHO_W;
  localparam integer SYM_W = `ARX_SYM_W;
  localparam integer SHIFT_W = `ARX_SHIFT_W;
  localparam integer TIMER_W = `ARX_TIMER_W;
  localparam integer EVENT_W = `ARX_EVENT_W;
  localparam integer COUNT_W = `ARX_COUNT_W;
  localparam integer FRAC = `ARX_ADAPT_FRAC;
  localparam integer SAT_W = `ARX_TIMER_W + 1;
  localparam integer BLIND_W = `ARX_BLIND_W;
  localparam integer GROUP_TAPS = 0;
  localparam integer GROUP_LEVELS = 1;
  localparam integer GROUP_RHO = 2;
  localparam integer FREE_TAPS = TAPS - 1;
  localparam integer TAP_GROUPS = 5;
  localparam integer GROUP_SIZE = FREE_TAPS / TAP_GROUPS;
  localparam integer STEP_W = FRAC + 1;
  localparam integer MAG_W = `ARX_MAG_W;
  localparam integer OUTER_W = `ARX_OUTER_W;
  localparam integer OUTER_LEAD_REF = 6;

  localparam [COEF_W-1:0] COEF_LOW = {1'b1, {(COEF_W - 1) {1'b0}}};
  localparam [COEF_W-1:0] COEF_HIGH = {1'b0, {(COEF_W - 1) {1'b1}}};
  localparam [LEVEL_W-1:0] LEVEL_LOW = {1'b1, {(LEVEL_W - 1) {1'b0}}};
  localparam [LEVEL_W-1:0] LEVEL_HIGH = {1'b0, {(LEVEL_W - 1) {1'b1}}};
  localparam [RHO_W-1:0] RHO_HIGH = {1'b0, {(RHO_W - 1) {1'b1}}};
  localparam [LEVELS*LEVEL_W-1:0] LEVEL_RESET = {
    `ARX_LEVEL3_RST, `ARX_LEVEL2_RST, `ARX_LEVEL1_RST, `ARX_LEVEL0_RST
  };

  // sampled lane
  wire                  sample_valid;
  wire [TAP_GROUPS-1:0] valid_copy;
  wire [TAP_GROUPS-1:0] moving_copy;
  wire             err_negative;
  wire             err_nonzero;
  wire [SYM_W-1:0] sample_dec;
  wire [SYM_W-1:0] sample_prev;
  wire [ TAPS-1:0] sample_sign;
  wire             blind_up;
  wire [   FRAC:0] blind_step;

  arx_adapt_sample #(
      .LANES      (LANES),
      .ERR_LATENCY(ERR_LATENCY),
      .COPIES     (TAP_GROUPS)
  ) u_sample (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_data        (s_data),
      .s_valid       (s_valid),
      .s_dec         (s_dec),
      .s_err         (s_err),
      .s_y           (s_y),
      .rho           (m_rho),
      .blind_shift   (cfg_blind_shift),
      .m_valid       (sample_valid),
      .m_valid_copy  (valid_copy),
      .m_moving_copy (moving_copy),
      .m_err_negative(err_negative),
      .m_err_nonzero (err_nonzero),
      .m_dec         (sample_dec),
      .m_prev        (sample_prev),
      .m_sign        (sample_sign),
      .m_blind_up    (blind_up),
      .m_blind_step  (blind_step)
  );

  // main tap of the tap set, and bounds, the max winning over a larger min
  //
  // The top connects the main tap to the setting in force and the bounds to the settings after the
  // coming edge. The main tap therefore enters the tap set at the edge after a commit, with the
  // forced values loaded from the force set in force, and the bounds clamp that edge's loads and
  // updates already.
  reg [COEF_W-1:0] main_reg;
  reg [COEF_W-1:0] pre_lower_reg;
  reg [COEF_W-1:0] pre_upper_reg;
  reg [COEF_W-1:0] post_lower_reg;
  reg [COEF_W-1:0] post_upper_reg;
  reg [ RHO_W-1:0] rho_upper_reg;

  always @(posedge clk) begin
    main_reg <= cfg_main;
    pre_lower_reg <= $signed(cfg_pre_min) > $signed(cfg_pre_max) ? cfg_pre_max : cfg_pre_min;
    pre_upper_reg <= cfg_pre_max;
    post_lower_reg <= $signed(cfg_post_min) > $signed(cfg_post_max) ? cfg_post_max : cfg_post_min;
    post_upper_reg <= cfg_post_max;
    rho_upper_reg <= cfg_rho_max[RHO_W-1] ? RHO_HIGH : cfg_rho_max;
  end

  // step sizes
  function [FRAC:0] step_of;
    input [SHIFT_W-1:0] shift;
    begin
      step_of = {1'b1, {FRAC{1'b0}}} >> shift;
    end
  endfunction

  // the target step follows the signal scale, one octave of the outer target per step of the shift
  wire [3:0] outer_lead;

  arx_lead_one #(
      .WIDTH  (OUTER_W),
      .INDEX_W(4)
  ) u_outer_lead (
      .s_value(s_outer),
      .m_index(outer_lead)
  );

  function [SHIFT_W-1:0] scaled_shift;
    input [SHIFT_W-1:0] shift;
    input [3:0] lead;
    reg [SHIFT_W+1:0] sum;
    begin
      sum = {2'b0, shift} + OUTER_LEAD_REF[SHIFT_W+1:0] - {{(SHIFT_W - 2) {1'b0}}, lead};
      if (sum[SHIFT_W+1]) begin
        scaled_shift = {SHIFT_W{1'b0}};
      end else if (sum[SHIFT_W]) begin
        scaled_shift = {SHIFT_W{1'b1}};
      end else begin
        scaled_shift = sum[SHIFT_W-1:0];
      end
    end
  endfunction

  // step settings registered per gear, and the tap steps once per integrator
  (* keep *) reg [FREE_TAPS*STEP_W-1:0] tap_step_acq_reg;
  (* keep *) reg [FREE_TAPS*STEP_W-1:0] tap_step_trk_reg;
  reg [FRAC:0] level_step_acq_reg;
  reg [FRAC:0] level_step_trk_reg;
  reg [FRAC:0] rho_step_acq_reg;
  reg [FRAC:0] rho_step_trk_reg;

  always @(posedge clk) begin
    tap_step_acq_reg   <= {FREE_TAPS{step_of(cfg_tap_shift_acq)}};
    tap_step_trk_reg   <= {FREE_TAPS{step_of(cfg_tap_shift_trk)}};
    level_step_acq_reg <= step_of(scaled_shift(cfg_level_shift_acq, outer_lead));
    level_step_trk_reg <= step_of(scaled_shift(cfg_level_shift_trk, outer_lead));
    rho_step_acq_reg   <= step_of(cfg_rho_shift_acq);
    rho_step_trk_reg   <= step_of(cfg_rho_shift_trk);
  end

  wire [FRAC:0] level_step = track ? level_step_trk_reg : level_step_acq_reg;
  wire [FRAC:0] rho_step = track ? rho_step_trk_reg : rho_step_acq_reg;

  // gain write
  wire gain_load;
  wire [LEVELS*LEVEL_W-1:0] gain_level;
  wire gain_request;
  wire gain_hold;
  wire gain_lock;
  wire gain_mark;

  arx_adapt_gain #(
      .ERR_LATENCY(ERR_LATENCY)
  ) u_gain (
      .clk                (clk),
      .rst_n              (rst_n),
      .command            (gain_write),
      .blocked            (gain_blocked),
      .restart            (restart),
      .targets_held       (cfg_freeze[GROUP_LEVELS] || cfg_force[GROUP_LEVELS]),
      .cfg_scale          (cfg_gain_scale),
      .s_common           (s_common),
      .s_level            (m_level),
      .ready_early        (commit_ready_early),
      .step_peak_valid    (step_peak_valid),
      .s_step_peak        (s_step_peak),
      .cfg_step_enable    (cfg_step_enable),
      .cfg_step_windows   (cfg_step_windows),
      .cfg_step_limit     (cfg_step_limit),
      .cfg_step_hysteresis(cfg_step_hysteresis),
      .cfg_step_interval  (cfg_step_interval),
      .m_apply            (m_gain_apply),
      .m_common           (m_gain_common),
      .m_load             (gain_load),
      .m_level            (gain_level),
      .m_request          (gain_request),
      .m_hold             (gain_hold),
      .m_lock             (gain_lock),
      .m_mark             (gain_mark),
      .m_refused          (m_gain_refused),
      .m_step_count       (m_gain_steps)
  );

  // window state
  reg [TIMER_W-1:0] sample_count_reg;
  reg [TIMER_W-1:0] level_count_reg[0:LEVELS-1];
  reg [SAT_W-1:0] sat_sum_reg;
  reg frozen_reg;
  reg [EVENT_W-1:0] discard_count_reg;
  reg window_request_reg;
  reg force_request_reg;
  reg [BLIND_W-1:0] blind_count_reg;
  reg mixed_reg;

  wire taken = enable && sample_valid;
  wire moving = taken && err_nonzero;
  wire blind = enable && blind_count_reg < cfg_blind_windows;
  wire [TIMER_W:0] sample_count_next = {1'b0, sample_count_reg} + 1'b1;
  wire window_end = taken && sample_count_next >= {1'b0, cfg_window};

  wire [    SAT_W-1:0] sat_sum_next =
      sat_sum_reg[SAT_W-1] ? sat_sum_reg :
      sat_sum_reg + {{(SAT_W - COUNT_W) {1'b0}}, s_sat_count};

  reg [LEVELS-1:0] level_used;
  reg [TIMER_W-1:0] level_count_next[0:LEVELS-1];

  always @* begin : p_level_count
    integer j;
    for (j = 0; j < LEVELS; j = j + 1) begin
      level_count_next[j] = level_count_reg[j] +
          {{(TIMER_W - 1) {1'b0}}, taken && sample_dec == j[SYM_W-1:0]};
      level_used[j] = level_count_next[j] >= cfg_level_min;
    end
  end

  // a window that holds samples of words from before and after a gain write is discarded
  wire mixed_now = gain_mark && sample_count_reg != {TIMER_W{1'b0}};
  wire mixed = mixed_reg || mixed_now;

  always @(posedge clk) begin
    if (!rst_n || !enable || window_end) begin
      mixed_reg <= 1'b0;
    end else if (mixed_now) begin
      mixed_reg <= 1'b1;
    end
  end

  // while a gain write waits for its products, a kept window leaves the targets to the working set,
  // which carries the update on to the next window end
  wire       qualified = (&level_used) && sat_sum_next <= {1'b0, cfg_sat_max} && !mixed;
  wire [GROUP_RHO:GROUP_LEVELS] kept = {2{window_end && qualified}} & ~cfg_freeze[2:1];
  wire [GROUP_RHO:GROUP_LEVELS] keep = kept & {1'b1, !gain_lock};
  wire [GROUP_RHO:GROUP_LEVELS] restore = {2{!enable || window_end}} & ~kept;

  // window end, keep and restore of each group of taps, from the group's own strobes
  wire window_full = sample_count_next >= {1'b0, cfg_window};
  wire [TAP_GROUPS-1:0] group_end = {TAP_GROUPS{enable && window_full}} & valid_copy;
  wire [TAP_GROUPS-1:0] group_keep = group_end & {TAP_GROUPS{qualified && !cfg_freeze[GROUP_TAPS]}};
  wire [TAP_GROUPS-1:0] group_restore = ({TAP_GROUPS{!enable}} | group_end) & ~group_keep;
  wire [TAP_GROUPS-1:0] group_update =
      moving_copy & {TAP_GROUPS{enable && !blind && !cfg_freeze[GROUP_TAPS]}};

  always @(posedge clk) begin : p_window
    integer j;
    if (!rst_n || !enable || window_end) begin
      sample_count_reg <= {TIMER_W{1'b0}};
      sat_sum_reg <= {SAT_W{1'b0}};
      for (j = 0; j < LEVELS; j = j + 1) begin
        level_count_reg[j] <= {TIMER_W{1'b0}};
      end
    end else begin
      if (taken) begin
        sample_count_reg <= sample_count_next[TIMER_W-1:0];
      end
      sat_sum_reg <= sat_sum_next;
      for (j = 0; j < LEVELS; j = j + 1) begin
        level_count_reg[j] <= level_count_next[j];
      end
    end
  end

  // a timeout restart reloads every group that is not frozen from its force value, the preset,
  // because a restart must not keep taps that a cut adaptation stage left behind
  wire [2:0] load_group = cfg_force | ({3{restart}} & ~cfg_freeze);

  // The tap load drives every free tap, so each group of taps has a registered copy. The copies
  // register the next values of the force, the freeze and the restart, which include the resets of
  // the register file and the sequencer, so every copy equals load_group[0] in every cycle.
  (* keep *) reg [TAP_GROUPS-1:0] load_copy_reg;

  always @(posedge clk) begin
    load_copy_reg <= {TAP_GROUPS{cfg_force_next[GROUP_TAPS] ||
        (restart_next && !cfg_freeze_next[GROUP_TAPS])}};
  end

  // starting targets at -1.5, -0.5, 0.5 and 1.5 times the calibrated mean magnitude, loaded when
  // calibration hands over to frequency acquisition, unless no magnitude was measured or the
  // targets are frozen
  wire [MAG_W-1:0] mag_half = {1'b0, s_mag[MAG_W-1:1]} + {{(MAG_W - 1) {1'b0}}, s_mag[0]};
  wire [LEVEL_W-1:0] start_inner = {{(LEVEL_W - MAG_W) {1'b0}}, mag_half};
  wire [LEVEL_W-1:0] start_outer =
      {{(LEVEL_W - MAG_W) {1'b0}}, s_mag} + {{(LEVEL_W - MAG_W) {1'b0}}, mag_half};
  wire [LEVELS*LEVEL_W-1:0] start_level = {start_outer, start_inner, -start_inner, -start_outer};
  wire start_load = start && |s_mag && !cfg_freeze[GROUP_LEVELS];

  // a restart wins over a gain write, and a force of the targets waits until the write is done
  wire level_forced =
      (cfg_force[GROUP_LEVELS] && !gain_lock) || (restart && !cfg_freeze[GROUP_LEVELS]);
  wire level_load = level_forced || gain_load || start_load;
  wire [LEVELS*LEVEL_W-1:0] level_load_value =
      level_forced ? cfg_force_level : (gain_load ? gain_level : start_level);

  // discards and commits
  wire window_request = window_end && qualified && !(&cfg_freeze);
  wire force_request = |load_group || start_load;

  // other requests wait while a gain write empties the table stage for its own commit
  assign m_commit = commit_ready &&
      (gain_request || (!gain_hold && (force_request_reg || (window_request_reg && enable))));

  always @(posedge clk) begin
    if (!rst_n) begin
      frozen_reg <= 1'b0;
      discard_count_reg <= {EVENT_W{1'b0}};
      window_request_reg <= 1'b0;
      force_request_reg <= 1'b0;
    end else begin
      if (window_end) begin
        frozen_reg <= !qualified;
      end
      if (window_end && !qualified && !(&discard_count_reg)) begin
        discard_count_reg <= discard_count_reg + 1'b1;
      end
      window_request_reg <= window_request || (window_request_reg && !m_commit);
      force_request_reg  <= force_request || (force_request_reg && !m_commit);
    end
  end

  // blind phase, counted in kept windows since enable rose
  always @(posedge clk) begin
    if (!rst_n || !enable) begin
      blind_count_reg <= {BLIND_W{1'b0}};
    end else if (blind && window_end && qualified) begin
      blind_count_reg <= blind_count_reg + 1'b1;
    end
  end

  // taps
  genvar element;
  generate
    for (element = 0; element < TAPS; element = element + 1) begin : g_tap
      if (element == MAIN) begin : g_main
        assign m_coef[element*COEF_W+:COEF_W] = main_reg;
      end else begin : g_free
        localparam integer FREE = element < MAIN ? element : element - 1;
        localparam integer GROUP = FREE / GROUP_SIZE;

        wire [COEF_W-1:0] lower;
        wire [COEF_W-1:0] upper;
        wire [  FRAC:0] tap_step =
            track ? tap_step_trk_reg[FREE*STEP_W+:STEP_W] : tap_step_acq_reg[FREE*STEP_W+:STEP_W];

        if (element == PRE) begin : g_pre
          assign lower = pre_lower_reg;
          assign upper = pre_upper_reg;
        end else if (element == POST) begin : g_post
          assign lower = post_lower_reg;
          assign upper = post_upper_reg;
        end else begin : g_rail
          assign lower = COEF_LOW;
          assign upper = COEF_HIGH;
        end

        arx_adapt_integrator #(
            .VALUE_W    (COEF_W),
            .FRAC       (FRAC),
            .RESET_VALUE({COEF_W{1'b0}})
        ) u_tap (
            .clk       (clk),
            .rst_n     (rst_n),
            .update    (group_update[GROUP]),
            .up        (err_negative != sample_sign[TAPS-1-element]),
            .step      (tap_step),
            .keep      (group_keep[GROUP]),
            .restore   (group_restore[GROUP]),
            .load      (load_copy_reg[GROUP]),
            .load_value(cfg_force_coef[element*COEF_W+:COEF_W]),
            .lower     (lower),
            .upper     (upper),
            .m_value   (m_coef[element*COEF_W+:COEF_W])
        );
      end
    end
  endgenerate

  // the main tap is pinned, so its sign and forced value go unused, and only the taps have load
  // copies
  wire unused_ok;

  assign unused_ok = &{
    1'b0,
    sample_sign[TAPS-1-MAIN],
    cfg_force_coef[MAIN*COEF_W+:COEF_W],
    cfg_force_next[GROUP_RHO:GROUP_LEVELS],
    cfg_freeze_next[GROUP_RHO:GROUP_LEVELS]
  };

  // level targets
  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      arx_adapt_integrator #(
          .VALUE_W    (LEVEL_W),
          .FRAC       (FRAC),
          .RESET_VALUE(LEVEL_RESET[level*LEVEL_W+:LEVEL_W])
      ) u_level (
          .clk       (clk),
          .rst_n     (rst_n),
          .update    (moving && !blind && !cfg_freeze[GROUP_LEVELS] && sample_dec == level),
          .up        (!err_negative),
          .step      (level_step),
          .keep      (keep[GROUP_LEVELS]),
          .restore   (restore[GROUP_LEVELS]),
          .load      (level_load),
          .load_value(level_load_value[level*LEVEL_W+:LEVEL_W]),
          .lower     (LEVEL_LOW),
          .upper     (LEVEL_HIGH),
          .m_value   (m_level[level*LEVEL_W+:LEVEL_W])
      );
    end
  endgenerate

  // rho
  wire [LEVELS-1:0] level_negative;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level_sign
      assign level_negative[level] = m_level[level*LEVEL_W+LEVEL_W-1];
    end
  endgenerate

  wire rho_update = blind ? taken : moving;
  wire rho_up = blind ? blind_up : err_negative == level_negative[sample_prev];
  wire [FRAC:0] rho_step_used = blind ? blind_step : rho_step;

  arx_adapt_integrator #(
      .VALUE_W    (RHO_W),
      .FRAC       (FRAC),
      .RESET_VALUE(`ARX_RHO_RST)
  ) u_rho (
      .clk       (clk),
      .rst_n     (rst_n),
      .update    (rho_update && !cfg_freeze[GROUP_RHO]),
      .up        (rho_up),
      .step      (rho_step_used),
      .keep      (keep[GROUP_RHO]),
      .restore   (restore[GROUP_RHO]),
      .load      (load_group[GROUP_RHO]),
      .load_value(cfg_force_rho),
      .lower     ({RHO_W{1'b0}}),
      .upper     (rho_upper_reg),
      .m_value   (m_rho)
  );

  assign m_frozen = frozen_reg;
  assign m_blind = blind;
  assign m_discard_count = discard_count_reg;

endmodule
