`include "arx_defs.vh"

module arx_adapt_sva #(
    parameter int LOAD_COPIES = 5
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                enable,
    input logic                                commit_ready,
    input logic [             `ARX_COEF_W-1:0] cfg_main,
    input logic [             `ARX_COEF_W-1:0] cfg_pre_min,
    input logic [             `ARX_COEF_W-1:0] cfg_pre_max,
    input logic [             `ARX_COEF_W-1:0] cfg_post_min,
    input logic [             `ARX_COEF_W-1:0] cfg_post_max,
    input logic [              `ARX_RHO_W-1:0] cfg_rho_max,
    input logic [                         2:0] cfg_force,
    input logic                                start_load,
    input logic [`ARX_LEVELS*`ARX_LEVEL_W-1:0] start_level,
    input logic [            `ARX_BLIND_W-1:0] cfg_blind_windows,
    input logic [   `ARX_TAPS*`ARX_COEF_W-1:0] m_coef,
    input logic [`ARX_LEVELS*`ARX_LEVEL_W-1:0] m_level,
    input logic [              `ARX_RHO_W-1:0] m_rho,
    input logic                                m_commit,
    input logic                                m_frozen,
    input logic                                m_blind,
    input logic [            `ARX_EVENT_W-1:0] m_discard_count,
    input logic                                window_end,
    input logic                                qualified,
    input logic [            `ARX_SHIFT_W-1:0] cfg_tap_shift_acq,
    input logic [            `ARX_SHIFT_W-1:0] cfg_tap_shift_trk,
    input logic [            `ARX_SHIFT_W-1:0] cfg_level_shift_acq,
    input logic [            `ARX_SHIFT_W-1:0] cfg_level_shift_trk,
    input logic [            `ARX_SHIFT_W-1:0] cfg_rho_shift_acq,
    input logic [            `ARX_SHIFT_W-1:0] cfg_rho_shift_trk,
    input logic [            `ARX_OUTER_W-1:0] s_outer,
    input logic [             `ARX_COEF_W-1:0] main_copy,
    input logic [           4*`ARX_COEF_W-1:0] bounds_copy,
    input logic [              `ARX_RHO_W-1:0] rho_cap_copy,
    input logic [           `ARX_ADAPT_FRAC:0] tap_step_acq_copy,
    input logic [           `ARX_ADAPT_FRAC:0] tap_step_trk_copy,
    input logic [           `ARX_ADAPT_FRAC:0] level_step_acq_copy,
    input logic [           `ARX_ADAPT_FRAC:0] level_step_trk_copy,
    input logic [           `ARX_ADAPT_FRAC:0] rho_step_acq_copy,
    input logic [           `ARX_ADAPT_FRAC:0] rho_step_trk_copy,
    input logic                                load_taps,
    input logic [               LOAD_COPIES-1:0] load_copy
);

  localparam int COEF_W = `ARX_COEF_W;
  localparam int RHO_W = `ARX_RHO_W;
  localparam int TAPS = `ARX_TAPS;
  localparam int MAIN = `ARX_MAIN_TAP;
  localparam int PRE = `ARX_MAIN_TAP - 1;
  localparam int POST = `ARX_MAIN_TAP + 1;

  // checks start at the first reset, because the state before it is arbitrary
  /* verilator lint_off PROCASSINIT */
  logic                                reset_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // history
  logic                                prev_rst_n_reg;
  logic                                prev_enable_reg;
  logic                                prev_force_reg;
  logic                                prev_start_only_reg;
  logic [`ARX_LEVELS*`ARX_LEVEL_W-1:0] prev_start_level_reg;
  logic                                prev_window_end_reg;
  logic                                prev_qualified_reg;
  logic                                force_open_reg;
  logic [                  COEF_W-1:0] prev_main_reg;
  logic [                4*COEF_W-1:0] bounds_past_reg;
  logic [                4*COEF_W-1:0] bounds_older_reg;
  logic [                   RHO_W-1:0] cap_past_reg;
  logic [                   RHO_W-1:0] cap_older_reg;
  logic [             TAPS*COEF_W-1:0] prev_coef_reg;
  logic [`ARX_LEVELS*`ARX_LEVEL_W-1:0] prev_level_reg;
  logic [                   RHO_W-1:0] prev_rho_reg;
  logic [            `ARX_EVENT_W-1:0] prev_discard_count_reg;
  logic [            `ARX_BLIND_W-1:0] blind_count_reg;
  logic                                decided_in_window_reg;
  logic                                prev_blind_only_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
    prev_rst_n_reg <= rst_n;
    prev_enable_reg <= enable;
    // the start load moves the targets and requests a commit like a force
    prev_force_reg <= |cfg_force || start_load;
    prev_start_only_reg <= start_load && !cfg_force[1];
    prev_start_level_reg <= start_level;
    prev_window_end_reg <= window_end;
    prev_qualified_reg <= qualified;
    force_open_reg <= rst_n && ((|cfg_force) || start_load || (force_open_reg && !m_commit));
    prev_main_reg <= cfg_main;
    bounds_past_reg <= {cfg_post_max, cfg_post_min, cfg_pre_max, cfg_pre_min};
    bounds_older_reg <= bounds_past_reg;
    cap_past_reg <= cfg_rho_max;
    cap_older_reg <= cap_past_reg;
    prev_coef_reg <= m_coef;
    prev_level_reg <= m_level;
    prev_rho_reg <= m_rho;
    prev_discard_count_reg <= m_discard_count;
    prev_blind_only_reg <= m_blind && !decided_in_window_reg;
    if (!rst_n || !enable) begin
      blind_count_reg <= '0;
    end else if (m_blind && window_end && qualified) begin
      blind_count_reg <= blind_count_reg + 1'b1;
    end
    if (!rst_n || !enable || window_end) begin
      decided_in_window_reg <= 1'b0;
    end else if (!m_blind) begin
      decided_in_window_reg <= 1'b1;
    end
  end

  // limits in force, from the settings two edges back
  logic signed [COEF_W-1:0] pre_low;
  logic signed [COEF_W-1:0] pre_high;
  logic signed [COEF_W-1:0] post_low;
  logic signed [COEF_W-1:0] post_high;
  logic signed [COEF_W-1:0] pre_tap;
  logic signed [COEF_W-1:0] post_tap;
  logic        [ RHO_W-1:0] rho_cap;

  always_comb begin
    logic signed [COEF_W-1:0] pre_min;
    logic signed [COEF_W-1:0] post_min;
    pre_min   = bounds_older_reg[0+:COEF_W];
    pre_high  = bounds_older_reg[COEF_W+:COEF_W];
    post_min  = bounds_older_reg[2*COEF_W+:COEF_W];
    post_high = bounds_older_reg[3*COEF_W+:COEF_W];
    pre_low   = pre_min > pre_high ? pre_high : pre_min;
    post_low  = post_min > post_high ? post_high : post_min;
    rho_cap   = cap_older_reg[RHO_W-1] ? {1'b0, {(RHO_W - 1) {1'b1}}} : cap_older_reg;
    pre_tap   = m_coef[PRE*COEF_W+:COEF_W];
    post_tap  = m_coef[POST*COEF_W+:COEF_W];
  end

  logic checked;
  logic main_ok;
  logic windows_ok;
  logic cap_ok;
  logic still;
  logic still_taps_levels;
  logic blind_ok;
  logic settled;
  logic discard_counted;

  assign checked = reset_seen_reg && rst_n && prev_rst_n_reg;
  assign main_ok = m_coef[MAIN*COEF_W+:COEF_W] == prev_main_reg;
  assign windows_ok = pre_tap >= pre_low && pre_tap <= pre_high && post_tap >= post_low &&
      post_tap <= post_high;
  assign cap_ok = !m_rho[RHO_W-1] && m_rho <= rho_cap;

  // published values unchanged, apart from a pull onto a moved limit
  always_comb begin
    still_taps_levels = m_level == prev_level_reg;
    for (int i = 0; i < TAPS; i++) begin
      if (i != MAIN && i != PRE && i != POST &&
          m_coef[i*COEF_W+:COEF_W] != prev_coef_reg[i*COEF_W+:COEF_W]) begin
        still_taps_levels = 1'b0;
      end
    end
    if (pre_tap != $signed(
            prev_coef_reg[PRE*COEF_W+:COEF_W]
        ) && pre_tap != pre_low && pre_tap != pre_high) begin
      still_taps_levels = 1'b0;
    end
    if (post_tap != $signed(
            prev_coef_reg[POST*COEF_W+:COEF_W]
        ) && post_tap != post_low && post_tap != post_high) begin
      still_taps_levels = 1'b0;
    end
    still = still_taps_levels;
    if (m_rho != prev_rho_reg && m_rho != '0 && m_rho != rho_cap) begin
      still = 1'b0;
    end
  end

  // blind phase, from enable rising until the set number of kept windows
  assign blind_ok = m_blind == (enable && blind_count_reg < cfg_blind_windows);

  // only a kept window or a force moves the published values
  assign settled = !prev_force_reg && !(prev_window_end_reg && prev_qualified_reg);

  assign discard_counted = prev_window_end_reg && !prev_qualified_reg ?
      (m_discard_count == prev_discard_count_reg + 1'b1 || &prev_discard_count_reg) :
      m_discard_count == prev_discard_count_reg;

`ifdef FORMAL
  // one-expression forms for the proof tools
  assert property (@(posedge clk) !reset_seen_reg || !rst_n || !m_commit || commit_ready);
  assert property (@(posedge clk) !checked || enable || !m_commit || force_open_reg);
  assert property (@(posedge clk) !checked || main_ok);
  assert property (@(posedge clk) !checked || windows_ok);
  assert property (@(posedge clk) !checked || cap_ok);
  assert property (@(posedge clk) !checked || prev_enable_reg || prev_force_reg || still);
  assert property (@(posedge clk) !checked || !settled || still);
  assert property (@(posedge clk) !checked || discard_counted);
  assert property (@(posedge clk) !checked || !prev_window_end_reg || m_frozen == !prev_qualified_reg);
  assert property (@(posedge clk) !checked || blind_ok);
  assert property (@(posedge clk) !checked || !prev_blind_only_reg || prev_force_reg || still_taps_levels);
  assert property (@(posedge clk) !checked || !prev_start_only_reg || m_level == prev_start_level_reg);
`else
  // concurrent forms
  commit_when_ready :
  assert property (@(posedge clk) reset_seen_reg && rst_n && m_commit |-> commit_ready);

  commit_only_forced_while_disabled :
  assert property (@(posedge clk) checked && m_commit && !enable |-> force_open_reg);

  main_pinned :
  assert property (@(posedge clk) checked |-> main_ok);

  tap_windows :
  assert property (@(posedge clk) checked |-> windows_ok);

  rho_capped :
  assert property (@(posedge clk) checked |-> cap_ok);

  hold_while_disabled :
  assert property (@(posedge clk) checked && !prev_enable_reg && !prev_force_reg |-> still);

  discard_holds :
  assert property (@(posedge clk)
      checked && prev_window_end_reg && !prev_qualified_reg && !prev_force_reg |-> still);

  change_source :
  assert property (@(posedge clk) checked && settled |-> still);

  discards_counted :
  assert property (@(posedge clk) checked |-> discard_counted);

  frozen_flag :
  assert property (@(posedge clk) checked && prev_window_end_reg |-> m_frozen == !prev_qualified_reg);

  blind_phase :
  assert property (@(posedge clk) checked |-> blind_ok);

  start_targets_loaded :
  assert property (@(posedge clk) checked && prev_start_only_reg |-> m_level == prev_start_level_reg);

  blind_holds_taps_and_targets :
  assert property (@(posedge clk) checked && prev_blind_only_reg && !prev_force_reg |-> still_taps_levels);

  outputs_known :
  assert property (@(posedge clk) checked |-> !$isunknown(
      m_commit
  ) && !$isunknown(
      m_coef
  ) && !$isunknown(
      m_level
  ) && !$isunknown(
      m_rho
  ));
`endif

  // The bound and step inputs carry the setting in force after the edge, so every copy changes at
  // the edge that commits its field. A target step uses the signal scale of the cycle before. The
  // main tap input carries the setting in force, so the main tap enters the tap set one edge after
  // its commit, with the forced values.
  localparam int FRAC = `ARX_ADAPT_FRAC;
  localparam int SHIFT_W = `ARX_SHIFT_W;
  localparam int OUTER_LEAD_REF = 6;

  function automatic logic [FRAC:0] step_size(input logic [SHIFT_W-1:0] shift);
    return {1'b1, {FRAC{1'b0}}} >> shift;
  endfunction

  function automatic logic [SHIFT_W-1:0] target_shift(input logic [SHIFT_W-1:0] shift,
                                                      input logic [`ARX_OUTER_W-1:0] outer);
    int lead;
    int sum;
    lead = 0;
    for (int b = 0; b < `ARX_OUTER_W; b++) if (outer[b]) lead = b;
    sum = int'(shift) + OUTER_LEAD_REF - lead;
    if (sum < 0) return '0;
    if (sum >= (1 << SHIFT_W)) return '1;
    return SHIFT_W'(sum);
  endfunction

  /* verilator lint_off PROCASSINIT */
  logic                  copies_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [    COEF_W-1:0] main_expected_reg;
  logic [  4*COEF_W-1:0] bounds_expected_reg;
  logic [     RHO_W-1:0] rho_cap_expected_reg;
  logic [6*(FRAC+1)-1:0] steps_expected_reg;

  always_ff @(posedge clk) begin
    copies_seen_reg <= reset_seen_reg;
    main_expected_reg <= cfg_main;
    bounds_expected_reg <= {
      cfg_post_max,
      $signed(cfg_post_min) > $signed(cfg_post_max) ? cfg_post_max : cfg_post_min,
      cfg_pre_max,
      $signed(cfg_pre_min) > $signed(cfg_pre_max) ? cfg_pre_max : cfg_pre_min
    };
    rho_cap_expected_reg <= cfg_rho_max[RHO_W-1] ? {1'b0, {(RHO_W - 1) {1'b1}}} : cfg_rho_max;
    steps_expected_reg <= {
      step_size(cfg_rho_shift_trk),
      step_size(cfg_rho_shift_acq),
      step_size(target_shift(cfg_level_shift_trk, s_outer)),
      step_size(target_shift(cfg_level_shift_acq, s_outer)),
      step_size(cfg_tap_shift_trk),
      step_size(cfg_tap_shift_acq)
    };
  end

  logic copies_in_step;

  assign copies_in_step = main_copy == main_expected_reg && bounds_copy == bounds_expected_reg &&
      rho_cap_copy == rho_cap_expected_reg && steps_expected_reg == {
    rho_step_trk_copy,
    rho_step_acq_copy,
    level_step_trk_copy,
    level_step_acq_copy,
    tap_step_trk_copy,
    tap_step_acq_copy
  };

  bounds_and_steps_apply_with_set :
  assert property (@(posedge clk) copies_seen_reg |-> copies_in_step);

  // the registered tap loads match the load they stand in for from the first reset on
  tap_load_copies_equal :
  assert property (@(posedge clk) reset_seen_reg |-> load_copy == {LOAD_COPIES{load_taps}});

endmodule

bind arx_adapt arx_adapt_sva #(
    .LOAD_COPIES(TAP_GROUPS)
) u_arx_adapt_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .enable             (enable),
    .commit_ready       (commit_ready),
    .cfg_main           (cfg_main),
    .cfg_pre_min        (cfg_pre_min),
    .cfg_pre_max        (cfg_pre_max),
    .cfg_post_min       (cfg_post_min),
    .cfg_post_max       (cfg_post_max),
    .cfg_rho_max        (cfg_rho_max),
    .cfg_force          ({load_group[2], level_forced || gain_load, load_group[0]}),
    .start_load         (start_load),
    .start_level        (start_level),
    .cfg_blind_windows  (cfg_blind_windows),
    .m_coef             (m_coef),
    .m_level            (m_level),
    .m_rho              (m_rho),
    .m_commit           (m_commit),
    .m_frozen           (m_frozen),
    .m_blind            (m_blind),
    .m_discard_count    (m_discard_count),
    .window_end         (window_end),
    .qualified          (qualified),
    .cfg_tap_shift_acq  (cfg_tap_shift_acq),
    .cfg_tap_shift_trk  (cfg_tap_shift_trk),
    .cfg_level_shift_acq(cfg_level_shift_acq),
    .cfg_level_shift_trk(cfg_level_shift_trk),
    .cfg_rho_shift_acq  (cfg_rho_shift_acq),
    .cfg_rho_shift_trk  (cfg_rho_shift_trk),
    .s_outer            (s_outer),
    .main_copy          (main_reg),
    .bounds_copy        ({post_upper_reg, post_lower_reg, pre_upper_reg, pre_lower_reg}),
    .rho_cap_copy       (rho_upper_reg),
    .tap_step_acq_copy  (tap_step_acq_reg[0+:`ARX_ADAPT_FRAC+1]),
    .tap_step_trk_copy  (tap_step_trk_reg[0+:`ARX_ADAPT_FRAC+1]),
    .level_step_acq_copy(level_step_acq_reg),
    .level_step_trk_copy(level_step_trk_reg),
    .rho_step_acq_copy  (rho_step_acq_reg),
    .rho_step_trk_copy  (rho_step_trk_reg),
    .load_taps          (load_group[0]),
    .load_copy          (load_copy_reg)
);
