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
    input  wire [   `ARX_TAPS*`ARX_COEF_W-1:0] cfg_force_coef,
    input  wire [`ARX_LEVELS*`ARX_LEVEL_W-1:0] cfg_force_level,
    input  wire [              `ARX_RHO_W-1:0] cfg_force_rho,
    output wire [   `ARX_TAPS*`ARX_COEF_W-1:0] m_coef,
    output wire [`ARX_LEVELS*`ARX_LEVEL_W-1:0] m_level,
    output wire [              `ARX_RHO_W-1:0] m_rho,
    output wire                                m_commit,
    output wire                                m_frozen,
    output wire                                m_blind,
    output wire [            `ARX_EVENT_W-1:0] m_discard_count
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

  localparam [COEF_W-1:0] COEF_LOW = {1'b1, {(COEF_W - 1) {1'b0}}};
  localparam [COEF_W-1:0] COEF_HIGH = {1'b0, {(COEF_W - 1) {1'b1}}};
  localparam [LEVEL_W-1:0] LEVEL_LOW = {1'b1, {(LEVEL_W - 1) {1'b0}}};
  localparam [LEVEL_W-1:0] LEVEL_HIGH = {1'b0, {(LEVEL_W - 1) {1'b1}}};
  localparam [RHO_W-1:0] RHO_HIGH = {1'b0, {(RHO_W - 1) {1'b1}}};
  localparam [LEVELS*LEVEL_W-1:0] LEVEL_RESET = {
    `ARX_LEVEL3_RST, `ARX_LEVEL2_RST, `ARX_LEVEL1_RST, `ARX_LEVEL0_RST
  };

  // sampled lane
  wire             sample_valid;
  wire             err_negative;
  wire             err_nonzero;
  wire [SYM_W-1:0] sample_dec;
  wire [SYM_W-1:0] sample_prev;
  wire [ TAPS-1:0] sample_sign;
  wire             blind_up;
  wire [   FRAC:0] blind_step;

  arx_adapt_sample #(
      .LANES      (LANES),
      .ERR_LATENCY(ERR_LATENCY)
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
      .m_err_negative(err_negative),
      .m_err_nonzero (err_nonzero),
      .m_dec         (sample_dec),
      .m_prev        (sample_prev),
      .m_sign        (sample_sign),
      .m_blind_up    (blind_up),
      .m_blind_step  (blind_step)
  );

  // bounds, the max winning over a larger min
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

  wire [FRAC:0] tap_step = step_of(track ? cfg_tap_shift_trk : cfg_tap_shift_acq);
  wire [FRAC:0] level_step = step_of(track ? cfg_level_shift_trk : cfg_level_shift_acq);
  wire [FRAC:0] rho_step = step_of(track ? cfg_rho_shift_trk : cfg_rho_shift_acq);

  // window state
  reg [TIMER_W-1:0] sample_count_reg;
  reg [TIMER_W-1:0] level_count_reg[0:LEVELS-1];
  reg [SAT_W-1:0] sat_sum_reg;
  reg frozen_reg;
  reg [EVENT_W-1:0] discard_count_reg;
  reg window_request_reg;
  reg force_request_reg;
  reg [BLIND_W-1:0] blind_count_reg;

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

  wire       qualified = (&level_used) && sat_sum_next <= {1'b0, cfg_sat_max};
  wire [2:0] keep = {3{window_end && qualified}} & ~cfg_freeze;
  wire [2:0] restore = {3{!enable || window_end}} & ~keep;

  always @(posedge clk) begin : p_window
    integer j;
    if (!rst_n || !enable || window_end) begin
      sample_count_reg <= {TIMER_W{1'b0}};
      sat_sum_reg <= {SAT_W{1'b0}};
      for (j = 0; j < LEVELS; j = j + 1) begin
        level_count_reg[j] <= {TIMER_W{1'b0}};
      end
    end else begin
      sample_count_reg <= sample_count_next[TIMER_W-1:0];
      sat_sum_reg <= sat_sum_next;
      for (j = 0; j < LEVELS; j = j + 1) begin
        level_count_reg[j] <= level_count_next[j];
      end
    end
  end

  // discards and commits
  wire window_request = window_end && qualified && !(&cfg_freeze);
  wire force_request = |cfg_force;

  assign m_commit = commit_ready && (force_request_reg || (window_request_reg && enable));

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
        wire [COEF_W-1:0] lower;
        wire [COEF_W-1:0] upper;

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
            .update    (moving && !blind && !cfg_freeze[GROUP_TAPS]),
            .up        (err_negative != sample_sign[TAPS-1-element]),
            .step      (tap_step),
            .keep      (keep[GROUP_TAPS]),
            .restore   (restore[GROUP_TAPS]),
            .load      (cfg_force[GROUP_TAPS]),
            .load_value(cfg_force_coef[element*COEF_W+:COEF_W]),
            .lower     (lower),
            .upper     (upper),
            .m_value   (m_coef[element*COEF_W+:COEF_W])
        );
      end
    end
  endgenerate

  // the main tap is pinned, so its sign and forced value go unused
  wire unused_ok;

  assign unused_ok = &{1'b0, sample_sign[TAPS-1-MAIN], cfg_force_coef[MAIN*COEF_W+:COEF_W]};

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
          .load      (cfg_force[GROUP_LEVELS]),
          .load_value(cfg_force_level[level*LEVEL_W+:LEVEL_W]),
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
      .load      (cfg_force[GROUP_RHO]),
      .load_value(cfg_force_rho),
      .lower     ({RHO_W{1'b0}}),
      .upper     (rho_upper_reg),
      .m_value   (m_rho)
  );

  assign m_frozen = frozen_reg;
  assign m_blind = blind;
  assign m_discard_count = discard_count_reg;

endmodule
