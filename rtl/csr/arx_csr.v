`include "arx_defs.vh"
`include "arx_regs.vh"

module arx_csr #(
    parameter integer LANES = 144
) (
    input  wire                                 pclk,
    input  wire                                 p_rst_n,
    input  wire                                 rx_clk,
    input  wire                                 rx_rst_n,
    input  wire                                 s_apb_psel,
    input  wire                                 s_apb_penable,
    input  wire                                 s_apb_pwrite,
    input  wire                          [11:0] s_apb_paddr,
    input  wire                          [31:0] s_apb_pwdata,
    input  wire                           [3:0] s_apb_pstrb,
    input  wire                           [2:0] s_apb_pprot,
    output wire                          [31:0] s_apb_prdata,
    output wire                                 s_apb_pready,
    output wire                                 s_apb_pslverr,
    output wire                                 irq,
    output wire                                 cfg_precode,
    output wire                                 cfg_bit_swap,
    output wire                                 cfg_det_enable,
    output wire                                 cfg_retime_enable,
    output wire        [`ARX_RETIME_GAIN_W-1:0] cfg_retime_gain,
    output wire              [`ARX_SHIFT_W-1:0] cfg_retime_shift,
    output wire [`ARX_SLOPE_WEIGHTS*`ARX_SLOPE_WEIGHT_W-1:0] cfg_retime_weight,
    output wire           [3*`ARX_MARGIN_W-1:0] cfg_rel_thr,
    output wire           [3*`ARX_MARGIN_W-1:0] cfg_slicer_rel_thr,
    output wire                                 cfg_det_enable_next,
    output wire                                 cfg_retime_enable_next,
    output wire        [`ARX_RETIME_GAIN_W-1:0] cfg_retime_gain_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_retime_shift_next,
    output wire [`ARX_SLOPE_WEIGHTS*`ARX_SLOPE_WEIGHT_W-1:0] cfg_retime_weight_next,
    output wire           [3*`ARX_MARGIN_W-1:0] cfg_rel_thr_next,
    output wire           [3*`ARX_MARGIN_W-1:0] cfg_slicer_rel_thr_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_kp_acq,
    output wire              [`ARX_SHIFT_W-1:0] cfg_ki_acq,
    output wire              [`ARX_SHIFT_W-1:0] cfg_kp_trk,
    output wire              [`ARX_SHIFT_W-1:0] cfg_ki_trk,
    output wire              [`ARX_SHIFT_W-1:0] cfg_kp_acq_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_ki_acq_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_kp_trk_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_ki_trk_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_kf_acq,
    output wire                           [3:0] cfg_flock_win,
    output wire              [`ARX_TIMER_W-1:0] cfg_flock_thr,
    output wire              [`ARX_COUNT_W-1:0] cfg_min_trans,
    output wire     [`ARX_CDR_HOLD_SHIFT_W-1:0] cfg_hold_shift,
    output wire              [`ARX_TIMER_W-1:0] cfg_sigdet_min,
    output wire              [`ARX_TIMER_W-1:0] cfg_cal_min,
    output wire              [`ARX_TIMER_W-1:0] cfg_adapt_min,
    output wire              [`ARX_TIMER_W-1:0] cfg_det_min,
    output wire              [`ARX_TIMER_W-1:0] cfg_timeout_cal,
    output wire              [`ARX_TIMER_W-1:0] cfg_timeout_facq,
    output wire              [`ARX_TIMER_W-1:0] cfg_timeout_plock,
    output wire              [`ARX_TIMER_W-1:0] cfg_timeout_adapt,
    output wire              [`ARX_TIMER_W-1:0] cfg_timeout_det,
    output wire                           [3:0] cfg_lock_win,
    output wire             [`ARX_ERRSUM_W-1:0] cfg_lock_thr,
    output wire             [`ARX_ERRSUM_W-1:0] cfg_unlock_thr,
    output wire             [`ARX_ERRSUM_W-1:0] cfg_ted_thr,
    output wire             [`ARX_ERRSUM_W-1:0] cfg_lock_thr_next,
    output wire             [`ARX_ERRSUM_W-1:0] cfg_unlock_thr_next,
    output wire             [`ARX_ERRSUM_W-1:0] cfg_ted_thr_next,
    output wire                           [2:0] cfg_adapt_freeze,
    output wire                           [2:0] cfg_adapt_force,
    output wire                           [2:0] cfg_adapt_freeze_next,
    output wire                           [2:0] cfg_adapt_force_next,
    output wire               [`ARX_COEF_W-1:0] cfg_main,
    output wire               [`ARX_COEF_W-1:0] cfg_pre_min,
    output wire               [`ARX_COEF_W-1:0] cfg_pre_max,
    output wire               [`ARX_COEF_W-1:0] cfg_post_min,
    output wire               [`ARX_COEF_W-1:0] cfg_post_max,
    output wire                [`ARX_RHO_W-1:0] cfg_rho_max,
    output wire              [`ARX_SHIFT_W-1:0] cfg_tap_shift_acq,
    output wire              [`ARX_SHIFT_W-1:0] cfg_tap_shift_trk,
    output wire              [`ARX_SHIFT_W-1:0] cfg_level_shift_acq,
    output wire              [`ARX_SHIFT_W-1:0] cfg_level_shift_trk,
    output wire              [`ARX_SHIFT_W-1:0] cfg_rho_shift_acq,
    output wire              [`ARX_SHIFT_W-1:0] cfg_rho_shift_trk,
    output wire               [`ARX_COEF_W-1:0] cfg_main_next,
    output wire               [`ARX_COEF_W-1:0] cfg_pre_min_next,
    output wire               [`ARX_COEF_W-1:0] cfg_pre_max_next,
    output wire               [`ARX_COEF_W-1:0] cfg_post_min_next,
    output wire               [`ARX_COEF_W-1:0] cfg_post_max_next,
    output wire                [`ARX_RHO_W-1:0] cfg_rho_max_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_tap_shift_acq_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_tap_shift_trk_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_level_shift_acq_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_level_shift_trk_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_rho_shift_acq_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_rho_shift_trk_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_blind_shift,
    output wire              [`ARX_BLIND_W-1:0] cfg_blind_windows,
    output wire              [`ARX_TIMER_W-1:0] cfg_adapt_window,
    output wire              [`ARX_TIMER_W-1:0] cfg_adapt_level_min,
    output wire              [`ARX_TIMER_W-1:0] cfg_adapt_sat_max,
    output wire     [`ARX_TAPS*`ARX_COEF_W-1:0] cfg_force_coef,
    output wire  [`ARX_LEVELS*`ARX_LEVEL_W-1:0] cfg_force_level,
    output wire                [`ARX_RHO_W-1:0] cfg_force_rho,
    output wire                           [1:0] cfg_cal_freeze,
    output wire                           [3:0] cfg_cal_window,
    output wire              [`ARX_TIMER_W-1:0] cfg_cal_level_min,
    output wire              [`ARX_TIMER_W-1:0] cfg_cal_sat_max,
    output wire                           [7:0] cfg_peak_target,
    output wire              [`ARX_SHIFT_W-1:0] cfg_offset_shift,
    output wire              [`ARX_SHIFT_W-1:0] cfg_gain_shift,
    output wire                           [7:0] cfg_settle_step,
    output wire              [`ARX_TIMER_W-1:0] cfg_skew_interval,
    output wire              [`ARX_SHIFT_W-1:0] cfg_skew_shift,
    output wire                           [3:0] cfg_cal_window_next,
    output wire              [`ARX_TIMER_W-1:0] cfg_cal_level_min_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_offset_shift_next,
    output wire              [`ARX_SHIFT_W-1:0] cfg_gain_shift_next,
    output wire                           [7:0] cfg_settle_step_next,
    output wire                           [1:0] cfg_prbs_sel,
    output wire                                 cfg_hist_freeze,
    output wire                           [4:0] cfg_snr_window,
    output wire                           [7:0] cfg_pe_thr,
    output wire              [`ARX_COUNT_W-1:0] cfg_sat_thr,
    output wire                                 cmd_clear_counters,
    output wire                                 cmd_clear_hist,
    output wire                                 cmd_gain_write,
    output wire               [`ARX_GAIN_W-1:0] cfg_gain_scale,
    output wire                                 cfg_step_enable,
    output wire                           [3:0] cfg_step_windows,
    output wire                           [7:0] cfg_step_limit,
    output wire                           [3:0] cfg_step_hysteresis,
    output wire                           [3:0] cfg_step_interval,
    input  wire              [`ARX_STATE_W-1:0] st_state,
    input  wire                                 st_link_up,
    input  wire                                 st_freq_lock,
    input  wire                                 st_cal_done,
    input  wire                                 st_adapt_frozen,
    input  wire                                 st_adapt_blind,
    input  wire                                 st_prbs_lock,
    input  wire                                 st_gain_refused,
    input  wire               [`ARX_CODE_W-1:0] st_pi_code,
    input  wire               [`ARX_FREQ_W-1:0] st_freq,
    input  wire                [`ARX_RHO_W-1:0] st_rho,
    input  wire               [`ARX_GAIN_W-1:0] st_gain_common,
    input  wire              [`ARX_EVENT_W-1:0] st_gain_steps,
    input  wire  [`ARX_LEVELS*`ARX_LEVEL_W-1:0] st_level,
    input  wire     [`ARX_TAPS*`ARX_COEF_W-1:0] st_coef,
    input  wire              [`ARX_EVENT_W-1:0] st_timeout_count,
    input  wire              [`ARX_EVENT_W-1:0] st_relock_count,
    input  wire              [`ARX_EVENT_W-1:0] st_adapt_discard,
    input  wire              [`ARX_EVENT_W-1:0] st_cal_discard,
    input  wire                          [31:0] st_word_count,
    input  wire                          [31:0] st_prbs_err_count,
    input  wire                          [31:0] st_sat_count,
    input  wire                          [31:0] st_disagree_count,
    input  wire                          [31:0] st_pe_count,
    input  wire                          [31:0] st_snr_sum,
    input  wire [`ARX_SLICES*`ARX_OFFSET_W-1:0] st_offset,
    input  wire   [`ARX_SLICES*`ARX_GAIN_W-1:0] st_gain,
    input  wire   [`ARX_SLICES*`ARX_TRIM_W-1:0] st_trim,
    input  wire                                 ev_lock_loss,
    input  wire                                 ev_saturation,
    input  wire                                 sig_det,
    output wire                                 hist_rd_req,
    output wire                           [1:0] hist_rd_level,
    output wire                           [7:0] hist_rd_bin,
    input  wire                                 hist_rd_valid,
    input  wire                          [31:0] hist_rd_data
);

  // shadow register table
  `include "arx_csr_shadow.vh"

  localparam integer PAYLOAD_W = `ARX_SETS + 4;

  // coverage is off here, because these functions only compute parameters during elaboration
  /* verilator coverage_off */
  // snapshot words, one bit for every address that holds a status register
  function integer status_word;
    input [11:0] address;
    reg [11:0] offset;
    begin
      offset = (address - `ARX_REG_ST_LINK) >> 2;
      status_word = {20'd0, offset};
    end
  endfunction

  localparam integer STATUS_WORDS = status_word(`ARX_REG_SNR_SUM) + 1;

  function [STATUS_WORDS-1:0] status_present;
    input integer words;
    integer index;
    begin
      status_present = {STATUS_WORDS{1'b0}};
      for (index = 0; index < words; index = index + 1) begin
        status_present[index] = 1'b1;
      end
      for (index = status_word(`ARX_REG_ST_DISCARDS) + 1; index < status_word(`ARX_REG_CNT_WORDS);
           index = index + 1) begin
        status_present[index] = 1'b0;
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam [STATUS_WORDS-1:0] STATUS_PRESENT = status_present(STATUS_WORDS);
  localparam integer ST_LINK = status_word(`ARX_REG_ST_LINK);
  localparam integer ST_FREQ = status_word(`ARX_REG_ST_FREQ);
  localparam integer ST_RHO = status_word(`ARX_REG_ST_RHO);
  localparam integer ST_GAIN = status_word(`ARX_REG_ST_GAIN);
  localparam integer ST_LEVEL = status_word(`ARX_REG_ST_LEVEL);
  localparam integer ST_TAP = status_word(`ARX_REG_ST_TAP);
  localparam integer ST_EVENTS = status_word(`ARX_REG_ST_EVENTS);
  localparam integer ST_DISCARDS = status_word(`ARX_REG_ST_DISCARDS);
  localparam integer CNT_WORDS = status_word(`ARX_REG_CNT_WORDS);
  localparam integer CNT_PRBS_ERR = status_word(`ARX_REG_CNT_PRBS_ERR);
  localparam integer CNT_SAT = status_word(`ARX_REG_CNT_SAT);
  localparam integer CNT_DISAGREE = status_word(`ARX_REG_CNT_DISAGREE);
  localparam integer CNT_PSEUDO_ERR = status_word(`ARX_REG_CNT_PSEUDO_ERR);
  localparam integer SNR_SUM = status_word(`ARX_REG_SNR_SUM);

  // status words as read
  reg [31:0] status_reg_word[0:STATUS_WORDS-1];
  wire [STATUS_WORDS*32-1:0] status_image;

  integer level;
  integer tap;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < STATUS_WORDS; slot = slot + 1) begin
      status_reg_word[slot] = 32'd0;
    end

    status_reg_word[ST_LINK][`ARX_F_ST_LINK_STATE_LSB+:`ARX_F_ST_LINK_STATE_W] = st_state;
    status_reg_word[ST_LINK][`ARX_F_ST_LINK_LINK_UP_LSB] = st_link_up;
    status_reg_word[ST_LINK][`ARX_F_ST_LINK_FREQ_LOCK_LSB] = st_freq_lock;
    status_reg_word[ST_LINK][`ARX_F_ST_LINK_CAL_DONE_LSB] = st_cal_done;
    status_reg_word[ST_LINK][`ARX_F_ST_LINK_ADAPT_FROZEN_LSB] = st_adapt_frozen;
    status_reg_word[ST_LINK][`ARX_F_ST_LINK_ADAPT_BLIND_LSB] = st_adapt_blind;
    status_reg_word[ST_LINK][`ARX_F_ST_LINK_PRBS_LOCK_LSB] = st_prbs_lock;
    status_reg_word[ST_LINK][`ARX_F_ST_LINK_GAIN_REFUSED_LSB] = st_gain_refused;
    status_reg_word[ST_LINK][`ARX_F_ST_LINK_PI_CODE_LSB+:`ARX_F_ST_LINK_PI_CODE_W] = st_pi_code;
    status_reg_word[ST_FREQ][`ARX_F_ST_FREQ_FREQ_LSB+:`ARX_F_ST_FREQ_FREQ_W] = st_freq;
    status_reg_word[ST_RHO][`ARX_F_ST_RHO_RHO_LSB+:`ARX_F_ST_RHO_RHO_W] = st_rho;
    status_reg_word[ST_GAIN][`ARX_F_ST_GAIN_COMMON_LSB+:`ARX_F_ST_GAIN_COMMON_W] = st_gain_common;
    status_reg_word[ST_GAIN][`ARX_F_ST_GAIN_STEPS_LSB+:`ARX_F_ST_GAIN_STEPS_W] = st_gain_steps;

    for (level = 0; level < `ARX_LEVELS; level = level + 1) begin
      status_reg_word[ST_LEVEL+level][`ARX_F_ST_LEVEL_VALUE_LSB+:`ARX_F_ST_LEVEL_VALUE_W] =
          st_level[level*`ARX_LEVEL_W+:`ARX_LEVEL_W];
    end
    for (tap = 0; tap < `ARX_TAPS; tap = tap + 1) begin
      status_reg_word[ST_TAP+tap][`ARX_F_ST_TAP_VALUE_LSB+:`ARX_F_ST_TAP_VALUE_W] =
          st_coef[tap*`ARX_COEF_W+:`ARX_COEF_W];
    end

    status_reg_word[ST_EVENTS][`ARX_F_ST_EVENTS_TIMEOUTS_LSB+:`ARX_F_ST_EVENTS_TIMEOUTS_W] =
        st_timeout_count;
    status_reg_word[ST_EVENTS][`ARX_F_ST_EVENTS_RELOCKS_LSB+:`ARX_F_ST_EVENTS_RELOCKS_W] =
        st_relock_count;
    status_reg_word[ST_DISCARDS][`ARX_F_ST_DISCARDS_ADAPT_LSB+:`ARX_F_ST_DISCARDS_ADAPT_W] =
        st_adapt_discard;
    status_reg_word[ST_DISCARDS][`ARX_F_ST_DISCARDS_CAL_LSB+:`ARX_F_ST_DISCARDS_CAL_W] =
        st_cal_discard;
    status_reg_word[CNT_WORDS] = st_word_count;
    status_reg_word[CNT_PRBS_ERR] = st_prbs_err_count;
    status_reg_word[CNT_SAT] = st_sat_count;
    status_reg_word[CNT_DISAGREE] = st_disagree_count;
    status_reg_word[CNT_PSEUDO_ERR] = st_pe_count;
    status_reg_word[SNR_SUM] = st_snr_sum;
  end

  genvar word;
  generate
    for (word = 0; word < STATUS_WORDS; word = word + 1) begin : status_words
      assign status_image[word*32+:32] = status_reg_word[word];
    end
  endgenerate

  // crossing nets
  wire                       link_down;
  wire                       link_down_ack;
  wire                       rx_ready;
  wire [     SHADOWS*32-1:0] shadow;
  wire [     SHADOWS*32-1:0] active;
  wire [     SHADOWS*32-1:0] active_next;
  wire                       cmd_req_toggle;
  wire [      PAYLOAD_W-1:0] cmd_payload;
  wire                       cmd_ack_toggle;
  wire                       cmd_ack_ok;
  wire [STATUS_WORDS*32-1:0] snapshot;
  wire                       ind_req_toggle;
  wire [               11:0] ind_address;
  wire                       ind_ack_toggle;
  wire                       ind_ack_ok;
  wire [               31:0] ind_data;
  wire                       ev_req_toggle;
  wire                       ev_ack_toggle;
  wire                       ev_ack_ok;
  wire [                4:0] ev_data;

  arx_csr_apb #(
      .LANES         (LANES),
      .SHADOWS       (SHADOWS),
      .STATUS_WORDS  (STATUS_WORDS),
      .SHADOW_ADDRESS(SHADOW_ADDRESS),
      .SHADOW_MASK   (SHADOW_MASK),
      .SHADOW_RESET  (SHADOW_RESET),
      .STATUS_PRESENT(STATUS_PRESENT),
      .PAYLOAD_W     (PAYLOAD_W)
  ) u_apb (
      .clk           (pclk),
      .rst_n         (p_rst_n),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (s_apb_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .irq           (irq),
      .link_down     (link_down),
      .link_down_ack (link_down_ack),
      .rx_ready      (rx_ready),
      .shadow        (shadow),
      .cmd_req_toggle(cmd_req_toggle),
      .cmd_payload   (cmd_payload),
      .cmd_ack_toggle(cmd_ack_toggle),
      .cmd_ack_ok    (cmd_ack_ok),
      .snapshot      (snapshot),
      .ind_req_toggle(ind_req_toggle),
      .ind_address   (ind_address),
      .ind_ack_toggle(ind_ack_toggle),
      .ind_ack_ok    (ind_ack_ok),
      .ind_data      (ind_data),
      .ev_req_toggle (ev_req_toggle),
      .ev_ack_toggle (ev_ack_toggle),
      .ev_ack_ok     (ev_ack_ok),
      .ev_data       (ev_data)
  );

  arx_csr_rx #(
      .SHADOWS     (SHADOWS),
      .STATUS_WORDS(STATUS_WORDS),
      .SHADOW_SET  (SHADOW_SET),
      .SHADOW_MASK (SHADOW_MASK),
      .SHADOW_RESET(SHADOW_RESET),
      .PAYLOAD_W   (PAYLOAD_W)
  ) u_rx (
      .clk               (rx_clk),
      .rst_n             (rx_rst_n),
      .link_down         (link_down),
      .link_down_ack     (link_down_ack),
      .rx_ready          (rx_ready),
      .shadow            (shadow),
      .active            (active),
      .active_next       (active_next),
      .cmd_req_toggle    (cmd_req_toggle),
      .cmd_payload       (cmd_payload),
      .cmd_ack_toggle    (cmd_ack_toggle),
      .cmd_ack_ok        (cmd_ack_ok),
      .cmd_clear_counters(cmd_clear_counters),
      .cmd_clear_hist    (cmd_clear_hist),
      .cmd_gain_write    (cmd_gain_write),
      .status            (status_image),
      .snapshot          (snapshot),
      .ind_req_toggle    (ind_req_toggle),
      .ind_address       (ind_address),
      .ind_ack_toggle    (ind_ack_toggle),
      .ind_ack_ok        (ind_ack_ok),
      .ind_data          (ind_data),
      .st_offset         (st_offset),
      .st_gain           (st_gain),
      .st_trim           (st_trim),
      .hist_rd_req       (hist_rd_req),
      .hist_rd_level     (hist_rd_level),
      .hist_rd_bin       (hist_rd_bin),
      .hist_rd_valid     (hist_rd_valid),
      .hist_rd_data      (hist_rd_data),
      .ev_req_toggle     (ev_req_toggle),
      .ev_ack_toggle     (ev_ack_toggle),
      .ev_ack_ok         (ev_ack_ok),
      .ev_data           (ev_data),
      .ev_lock_loss      (ev_lock_loss),
      .ev_saturation     (ev_saturation),
      .sig_det           (sig_det),
      .st_timeout_count  (st_timeout_count)
  );

  // settings in force by field, and their values after the coming edge
  wire [31:0] setting[0:SHADOWS-1];
  wire [31:0] setting_next[0:SHADOWS-1];

  genvar entry;
  generate
    for (entry = 0; entry < SHADOWS; entry = entry + 1) begin : settings
      assign setting[entry] = active[entry*32+:32];
      assign setting_next[entry] = active_next[entry*32+:32];
    end
    for (entry = 0; entry < `ARX_TAPS; entry = entry + 1) begin : force_taps
      assign cfg_force_coef[entry*`ARX_COEF_W+:`ARX_COEF_W] =
          setting[FORCE_TAP+entry][`ARX_F_FORCE_TAP_VALUE_LSB+:`ARX_F_FORCE_TAP_VALUE_W];
    end
    for (entry = 0; entry < `ARX_LEVELS; entry = entry + 1) begin : force_levels
      assign cfg_force_level[entry*`ARX_LEVEL_W+:`ARX_LEVEL_W] =
          setting[FORCE_LEVEL+entry][`ARX_F_FORCE_LEVEL_VALUE_LSB+:`ARX_F_FORCE_LEVEL_VALUE_W];
    end
  endgenerate

  assign cfg_precode = setting[CTRL][`ARX_F_CTRL_PRECODE_LSB];
  assign cfg_bit_swap = setting[CTRL][`ARX_F_CTRL_BIT_SWAP_LSB];
  assign cfg_det_enable = setting[CTRL][`ARX_F_CTRL_DET_ENABLE_LSB];
  assign cfg_retime_enable = setting[CTRL][`ARX_F_CTRL_RETIME_ENABLE_LSB];
  assign cfg_retime_gain = setting[RETIME][`ARX_F_RETIME_GAIN_LSB+:`ARX_F_RETIME_GAIN_W];
  assign cfg_retime_shift = setting[RETIME][`ARX_F_RETIME_SHIFT_LSB+:`ARX_F_RETIME_SHIFT_W];
  assign cfg_rel_thr = {
    setting[REL_THR][`ARX_F_REL_THR_THR2_LSB+:`ARX_F_REL_THR_THR2_W],
    setting[REL_THR][`ARX_F_REL_THR_THR1_LSB+:`ARX_F_REL_THR_THR1_W],
    setting[REL_THR][`ARX_F_REL_THR_THR0_LSB+:`ARX_F_REL_THR_THR0_W]
  };
  assign cfg_slicer_rel_thr = {
    setting[SREL_THR][`ARX_F_SREL_THR_THR2_LSB+:`ARX_F_SREL_THR_THR2_W],
    setting[SREL_THR][`ARX_F_SREL_THR_THR1_LSB+:`ARX_F_SREL_THR_THR1_W],
    setting[SREL_THR][`ARX_F_SREL_THR_THR0_LSB+:`ARX_F_SREL_THR_THR0_W]
  };

  // next values for the detector and timing-correction copies
  assign cfg_det_enable_next = setting_next[CTRL][`ARX_F_CTRL_DET_ENABLE_LSB];
  assign cfg_retime_enable_next = setting_next[CTRL][`ARX_F_CTRL_RETIME_ENABLE_LSB];
  assign cfg_retime_gain_next =
      setting_next[RETIME][`ARX_F_RETIME_GAIN_LSB+:`ARX_F_RETIME_GAIN_W];
  assign cfg_retime_shift_next =
      setting_next[RETIME][`ARX_F_RETIME_SHIFT_LSB+:`ARX_F_RETIME_SHIFT_W];

  // slope weights, w[-3] in the low byte
  generate
    if (SLOPE_SHADOWS > 0) begin : slope_weights
      assign cfg_retime_weight_next = {
        setting_next[RETIME_SLOPE1][`ARX_F_RETIME_SLOPE1_W_P3_LSB+:`ARX_F_RETIME_SLOPE1_W_P3_W],
        setting_next[RETIME_SLOPE1][`ARX_F_RETIME_SLOPE1_W_P2_LSB+:`ARX_F_RETIME_SLOPE1_W_P2_W],
        setting_next[RETIME_SLOPE1][`ARX_F_RETIME_SLOPE1_W_P1_LSB+:`ARX_F_RETIME_SLOPE1_W_P1_W],
        setting_next[RETIME_SLOPE0][`ARX_F_RETIME_SLOPE0_W_0_LSB+:`ARX_F_RETIME_SLOPE0_W_0_W],
        setting_next[RETIME_SLOPE0][`ARX_F_RETIME_SLOPE0_W_M1_LSB+:`ARX_F_RETIME_SLOPE0_W_M1_W],
        setting_next[RETIME_SLOPE0][`ARX_F_RETIME_SLOPE0_W_M2_LSB+:`ARX_F_RETIME_SLOPE0_W_M2_W],
        setting_next[RETIME_SLOPE0][`ARX_F_RETIME_SLOPE0_W_M3_LSB+:`ARX_F_RETIME_SLOPE0_W_M3_W]
      };
      assign cfg_retime_weight = {
        setting[RETIME_SLOPE1][`ARX_F_RETIME_SLOPE1_W_P3_LSB+:`ARX_F_RETIME_SLOPE1_W_P3_W],
        setting[RETIME_SLOPE1][`ARX_F_RETIME_SLOPE1_W_P2_LSB+:`ARX_F_RETIME_SLOPE1_W_P2_W],
        setting[RETIME_SLOPE1][`ARX_F_RETIME_SLOPE1_W_P1_LSB+:`ARX_F_RETIME_SLOPE1_W_P1_W],
        setting[RETIME_SLOPE0][`ARX_F_RETIME_SLOPE0_W_0_LSB+:`ARX_F_RETIME_SLOPE0_W_0_W],
        setting[RETIME_SLOPE0][`ARX_F_RETIME_SLOPE0_W_M1_LSB+:`ARX_F_RETIME_SLOPE0_W_M1_W],
        setting[RETIME_SLOPE0][`ARX_F_RETIME_SLOPE0_W_M2_LSB+:`ARX_F_RETIME_SLOPE0_W_M2_W],
        setting[RETIME_SLOPE0][`ARX_F_RETIME_SLOPE0_W_M3_LSB+:`ARX_F_RETIME_SLOPE0_W_M3_W]
      };
    end else begin : no_slope_weights
      assign cfg_retime_weight_next = {`ARX_SLOPE_WEIGHTS * `ARX_SLOPE_WEIGHT_W{1'b0}};
      assign cfg_retime_weight = {`ARX_SLOPE_WEIGHTS * `ARX_SLOPE_WEIGHT_W{1'b0}};
    end
  endgenerate

  assign cfg_rel_thr_next = {
    setting_next[REL_THR][`ARX_F_REL_THR_THR2_LSB+:`ARX_F_REL_THR_THR2_W],
    setting_next[REL_THR][`ARX_F_REL_THR_THR1_LSB+:`ARX_F_REL_THR_THR1_W],
    setting_next[REL_THR][`ARX_F_REL_THR_THR0_LSB+:`ARX_F_REL_THR_THR0_W]
  };
  assign cfg_slicer_rel_thr_next = {
    setting_next[SREL_THR][`ARX_F_SREL_THR_THR2_LSB+:`ARX_F_SREL_THR_THR2_W],
    setting_next[SREL_THR][`ARX_F_SREL_THR_THR1_LSB+:`ARX_F_SREL_THR_THR1_W],
    setting_next[SREL_THR][`ARX_F_SREL_THR_THR0_LSB+:`ARX_F_SREL_THR_THR0_W]
  };

  assign cfg_kp_acq = setting[CDR_GAIN][`ARX_F_CDR_GAIN_KP_ACQ_LSB+:`ARX_F_CDR_GAIN_KP_ACQ_W];
  assign cfg_ki_acq = setting[CDR_GAIN][`ARX_F_CDR_GAIN_KI_ACQ_LSB+:`ARX_F_CDR_GAIN_KI_ACQ_W];
  assign cfg_kp_trk = setting[CDR_GAIN][`ARX_F_CDR_GAIN_KP_TRK_LSB+:`ARX_F_CDR_GAIN_KP_TRK_W];
  assign cfg_ki_trk = setting[CDR_GAIN][`ARX_F_CDR_GAIN_KI_TRK_LSB+:`ARX_F_CDR_GAIN_KI_TRK_W];
  assign cfg_kf_acq = setting[CDR_FREQ][`ARX_F_CDR_FREQ_KF_ACQ_LSB+:`ARX_F_CDR_FREQ_KF_ACQ_W];
  assign cfg_flock_win =
      setting[CDR_FREQ][`ARX_F_CDR_FREQ_FLOCK_WIN_LSB+:`ARX_F_CDR_FREQ_FLOCK_WIN_W];
  assign cfg_flock_thr =
      setting[CDR_FREQ][`ARX_F_CDR_FREQ_FLOCK_THR_LSB+:`ARX_F_CDR_FREQ_FLOCK_THR_W];
  assign cfg_min_trans =
      setting[CDR_TRANS][`ARX_F_CDR_TRANS_MIN_TRANS_LSB+:`ARX_F_CDR_TRANS_MIN_TRANS_W];
  assign cfg_hold_shift =
      setting[CDR_TRANS][`ARX_F_CDR_TRANS_HOLD_SHIFT_LSB+:`ARX_F_CDR_TRANS_HOLD_SHIFT_W];

  // next values for the folded loop gains
  assign cfg_kp_acq_next =
      setting_next[CDR_GAIN][`ARX_F_CDR_GAIN_KP_ACQ_LSB+:`ARX_F_CDR_GAIN_KP_ACQ_W];
  assign cfg_ki_acq_next =
      setting_next[CDR_GAIN][`ARX_F_CDR_GAIN_KI_ACQ_LSB+:`ARX_F_CDR_GAIN_KI_ACQ_W];
  assign cfg_kp_trk_next =
      setting_next[CDR_GAIN][`ARX_F_CDR_GAIN_KP_TRK_LSB+:`ARX_F_CDR_GAIN_KP_TRK_W];
  assign cfg_ki_trk_next =
      setting_next[CDR_GAIN][`ARX_F_CDR_GAIN_KI_TRK_LSB+:`ARX_F_CDR_GAIN_KI_TRK_W];

  assign cfg_sigdet_min =
      setting[SEQ_MIN0][`ARX_F_SEQ_MIN0_SIGDET_MIN_LSB+:`ARX_F_SEQ_MIN0_SIGDET_MIN_W];
  assign cfg_cal_min = setting[SEQ_MIN0][`ARX_F_SEQ_MIN0_CAL_MIN_LSB+:`ARX_F_SEQ_MIN0_CAL_MIN_W];
  assign cfg_adapt_min =
      setting[SEQ_MIN1][`ARX_F_SEQ_MIN1_ADAPT_MIN_LSB+:`ARX_F_SEQ_MIN1_ADAPT_MIN_W];
  assign cfg_det_min = setting[SEQ_MIN1][`ARX_F_SEQ_MIN1_DET_MIN_LSB+:`ARX_F_SEQ_MIN1_DET_MIN_W];
  assign cfg_timeout_cal =
      setting[SEQ_TIMEOUT0][`ARX_F_SEQ_TIMEOUT0_CAL_LSB+:`ARX_F_SEQ_TIMEOUT0_CAL_W];
  assign cfg_timeout_facq =
      setting[SEQ_TIMEOUT0][`ARX_F_SEQ_TIMEOUT0_FACQ_LSB+:`ARX_F_SEQ_TIMEOUT0_FACQ_W];
  assign cfg_timeout_plock =
      setting[SEQ_TIMEOUT1][`ARX_F_SEQ_TIMEOUT1_PLOCK_LSB+:`ARX_F_SEQ_TIMEOUT1_PLOCK_W];
  assign cfg_timeout_adapt =
      setting[SEQ_TIMEOUT1][`ARX_F_SEQ_TIMEOUT1_ADAPT_LSB+:`ARX_F_SEQ_TIMEOUT1_ADAPT_W];
  assign cfg_timeout_det =
      setting[SEQ_TIMEOUT2][`ARX_F_SEQ_TIMEOUT2_DET_LSB+:`ARX_F_SEQ_TIMEOUT2_DET_W];
  assign cfg_lock_win = setting[SEQ_LOCK][`ARX_F_SEQ_LOCK_LOCK_WIN_LSB+:`ARX_F_SEQ_LOCK_LOCK_WIN_W];
  assign cfg_ted_thr = setting[SEQ_LOCK][`ARX_F_SEQ_LOCK_TED_THR_LSB+:`ARX_F_SEQ_LOCK_TED_THR_W];
  assign cfg_lock_thr = setting[SEQ_THR][`ARX_F_SEQ_THR_LOCK_THR_LSB+:`ARX_F_SEQ_THR_LOCK_THR_W];
  assign cfg_unlock_thr =
      setting[SEQ_THR][`ARX_F_SEQ_THR_UNLOCK_THR_LSB+:`ARX_F_SEQ_THR_UNLOCK_THR_W];

  // next values for the threshold products
  assign cfg_ted_thr_next =
      setting_next[SEQ_LOCK][`ARX_F_SEQ_LOCK_TED_THR_LSB+:`ARX_F_SEQ_LOCK_TED_THR_W];
  assign cfg_lock_thr_next =
      setting_next[SEQ_THR][`ARX_F_SEQ_THR_LOCK_THR_LSB+:`ARX_F_SEQ_THR_LOCK_THR_W];
  assign cfg_unlock_thr_next =
      setting_next[SEQ_THR][`ARX_F_SEQ_THR_UNLOCK_THR_LSB+:`ARX_F_SEQ_THR_UNLOCK_THR_W];

  assign cfg_adapt_freeze =
      setting[ADAPT_CTRL][`ARX_F_ADAPT_CTRL_FREEZE_LSB+:`ARX_F_ADAPT_CTRL_FREEZE_W];
  assign cfg_adapt_force =
      setting[ADAPT_CTRL][`ARX_F_ADAPT_CTRL_FORCE_LSB+:`ARX_F_ADAPT_CTRL_FORCE_W];
  // next values for the load copies of the adaptation
  assign cfg_adapt_freeze_next =
      setting_next[ADAPT_CTRL][`ARX_F_ADAPT_CTRL_FREEZE_LSB+:`ARX_F_ADAPT_CTRL_FREEZE_W];
  assign cfg_adapt_force_next =
      setting_next[ADAPT_CTRL][`ARX_F_ADAPT_CTRL_FORCE_LSB+:`ARX_F_ADAPT_CTRL_FORCE_W];
  assign cfg_main = setting[ADAPT_MAIN][`ARX_F_ADAPT_MAIN_MAIN_LSB+:`ARX_F_ADAPT_MAIN_MAIN_W];
  assign cfg_pre_min = setting[ADAPT_PRE][`ARX_F_ADAPT_PRE_MIN_LSB+:`ARX_F_ADAPT_PRE_MIN_W];
  assign cfg_pre_max = setting[ADAPT_PRE][`ARX_F_ADAPT_PRE_MAX_LSB+:`ARX_F_ADAPT_PRE_MAX_W];
  assign cfg_post_min = setting[ADAPT_POST][`ARX_F_ADAPT_POST_MIN_LSB+:`ARX_F_ADAPT_POST_MIN_W];
  assign cfg_post_max = setting[ADAPT_POST][`ARX_F_ADAPT_POST_MAX_LSB+:`ARX_F_ADAPT_POST_MAX_W];
  assign cfg_rho_max = setting[ADAPT_RHO][`ARX_F_ADAPT_RHO_MAX_LSB+:`ARX_F_ADAPT_RHO_MAX_W];
  assign cfg_tap_shift_acq =
      setting[ADAPT_SHIFT0][`ARX_F_ADAPT_SHIFT0_TAP_ACQ_LSB+:`ARX_F_ADAPT_SHIFT0_TAP_ACQ_W];
  assign cfg_tap_shift_trk =
      setting[ADAPT_SHIFT0][`ARX_F_ADAPT_SHIFT0_TAP_TRK_LSB+:`ARX_F_ADAPT_SHIFT0_TAP_TRK_W];
  assign cfg_level_shift_acq =
      setting[ADAPT_SHIFT0][`ARX_F_ADAPT_SHIFT0_LEVEL_ACQ_LSB+:`ARX_F_ADAPT_SHIFT0_LEVEL_ACQ_W];
  assign cfg_level_shift_trk =
      setting[ADAPT_SHIFT0][`ARX_F_ADAPT_SHIFT0_LEVEL_TRK_LSB+:`ARX_F_ADAPT_SHIFT0_LEVEL_TRK_W];
  assign cfg_rho_shift_acq =
      setting[ADAPT_SHIFT1][`ARX_F_ADAPT_SHIFT1_RHO_ACQ_LSB+:`ARX_F_ADAPT_SHIFT1_RHO_ACQ_W];
  assign cfg_rho_shift_trk =
      setting[ADAPT_SHIFT1][`ARX_F_ADAPT_SHIFT1_RHO_TRK_LSB+:`ARX_F_ADAPT_SHIFT1_RHO_TRK_W];
  assign cfg_blind_shift =
      setting[ADAPT_SHIFT1][`ARX_F_ADAPT_SHIFT1_BLIND_SHIFT_LSB+:`ARX_F_ADAPT_SHIFT1_BLIND_SHIFT_W];
  assign cfg_blind_windows = setting[ADAPT_SHIFT1][
      `ARX_F_ADAPT_SHIFT1_BLIND_WINDOWS_LSB+:`ARX_F_ADAPT_SHIFT1_BLIND_WINDOWS_W];
  assign cfg_adapt_window =
      setting[ADAPT_WINDOW][`ARX_F_ADAPT_WINDOW_WINDOW_LSB+:`ARX_F_ADAPT_WINDOW_WINDOW_W];
  assign cfg_adapt_level_min =
      setting[ADAPT_WINDOW][`ARX_F_ADAPT_WINDOW_LEVEL_MIN_LSB+:`ARX_F_ADAPT_WINDOW_LEVEL_MIN_W];
  assign cfg_adapt_sat_max =
      setting[ADAPT_SAT][`ARX_F_ADAPT_SAT_SAT_MAX_LSB+:`ARX_F_ADAPT_SAT_SAT_MAX_W];
  assign cfg_force_rho = setting[FORCE_RHO][`ARX_F_FORCE_RHO_VALUE_LSB+:`ARX_F_FORCE_RHO_VALUE_W];

  // next values for the adaptation bounds and steps
  assign cfg_main_next =
      setting_next[ADAPT_MAIN][`ARX_F_ADAPT_MAIN_MAIN_LSB+:`ARX_F_ADAPT_MAIN_MAIN_W];
  assign cfg_pre_min_next =
      setting_next[ADAPT_PRE][`ARX_F_ADAPT_PRE_MIN_LSB+:`ARX_F_ADAPT_PRE_MIN_W];
  assign cfg_pre_max_next =
      setting_next[ADAPT_PRE][`ARX_F_ADAPT_PRE_MAX_LSB+:`ARX_F_ADAPT_PRE_MAX_W];
  assign cfg_post_min_next =
      setting_next[ADAPT_POST][`ARX_F_ADAPT_POST_MIN_LSB+:`ARX_F_ADAPT_POST_MIN_W];
  assign cfg_post_max_next =
      setting_next[ADAPT_POST][`ARX_F_ADAPT_POST_MAX_LSB+:`ARX_F_ADAPT_POST_MAX_W];
  assign cfg_rho_max_next =
      setting_next[ADAPT_RHO][`ARX_F_ADAPT_RHO_MAX_LSB+:`ARX_F_ADAPT_RHO_MAX_W];
  assign cfg_tap_shift_acq_next =
      setting_next[ADAPT_SHIFT0][`ARX_F_ADAPT_SHIFT0_TAP_ACQ_LSB+:`ARX_F_ADAPT_SHIFT0_TAP_ACQ_W];
  assign cfg_tap_shift_trk_next =
      setting_next[ADAPT_SHIFT0][`ARX_F_ADAPT_SHIFT0_TAP_TRK_LSB+:`ARX_F_ADAPT_SHIFT0_TAP_TRK_W];
  assign cfg_level_shift_acq_next = setting_next[ADAPT_SHIFT0][
      `ARX_F_ADAPT_SHIFT0_LEVEL_ACQ_LSB+:`ARX_F_ADAPT_SHIFT0_LEVEL_ACQ_W];
  assign cfg_level_shift_trk_next = setting_next[ADAPT_SHIFT0][
      `ARX_F_ADAPT_SHIFT0_LEVEL_TRK_LSB+:`ARX_F_ADAPT_SHIFT0_LEVEL_TRK_W];
  assign cfg_rho_shift_acq_next =
      setting_next[ADAPT_SHIFT1][`ARX_F_ADAPT_SHIFT1_RHO_ACQ_LSB+:`ARX_F_ADAPT_SHIFT1_RHO_ACQ_W];
  assign cfg_rho_shift_trk_next =
      setting_next[ADAPT_SHIFT1][`ARX_F_ADAPT_SHIFT1_RHO_TRK_LSB+:`ARX_F_ADAPT_SHIFT1_RHO_TRK_W];

  assign cfg_cal_freeze = setting[CAL_CTRL][`ARX_F_CAL_CTRL_FREEZE_LSB+:`ARX_F_CAL_CTRL_FREEZE_W];
  assign cfg_cal_window = setting[CAL_CTRL][`ARX_F_CAL_CTRL_WINDOW_LSB+:`ARX_F_CAL_CTRL_WINDOW_W];
  assign cfg_cal_level_min =
      setting[CAL_LEVEL][`ARX_F_CAL_LEVEL_LEVEL_MIN_LSB+:`ARX_F_CAL_LEVEL_LEVEL_MIN_W];
  assign cfg_cal_sat_max =
      setting[CAL_LEVEL][`ARX_F_CAL_LEVEL_SAT_MAX_LSB+:`ARX_F_CAL_LEVEL_SAT_MAX_W];
  assign cfg_peak_target =
      setting[CAL_GAIN][`ARX_F_CAL_GAIN_PEAK_TARGET_LSB+:`ARX_F_CAL_GAIN_PEAK_TARGET_W];
  assign cfg_offset_shift =
      setting[CAL_GAIN][`ARX_F_CAL_GAIN_OFFSET_SHIFT_LSB+:`ARX_F_CAL_GAIN_OFFSET_SHIFT_W];
  assign cfg_gain_shift =
      setting[CAL_GAIN][`ARX_F_CAL_GAIN_GAIN_SHIFT_LSB+:`ARX_F_CAL_GAIN_GAIN_SHIFT_W];
  assign cfg_settle_step =
      setting[CAL_GAIN][`ARX_F_CAL_GAIN_SETTLE_STEP_LSB+:`ARX_F_CAL_GAIN_SETTLE_STEP_W];
  assign cfg_skew_interval =
      setting[CAL_SKEW][`ARX_F_CAL_SKEW_INTERVAL_LSB+:`ARX_F_CAL_SKEW_INTERVAL_W];
  assign cfg_skew_shift = setting[CAL_SKEW][`ARX_F_CAL_SKEW_SHIFT_LSB+:`ARX_F_CAL_SKEW_SHIFT_W];
  assign cfg_gain_scale =
      setting[CAL_SCALE][`ARX_F_CAL_SCALE_FACTOR_LSB+:`ARX_F_CAL_SCALE_FACTOR_W];
  assign cfg_step_enable = setting[CAL_SCALE][`ARX_F_CAL_SCALE_STEP_ENABLE_LSB];
  assign cfg_step_windows =
      setting[CAL_SCALE][`ARX_F_CAL_SCALE_STEP_WINDOWS_LSB+:`ARX_F_CAL_SCALE_STEP_WINDOWS_W];
  assign cfg_step_limit =
      setting[CAL_SCALE][`ARX_F_CAL_SCALE_STEP_LIMIT_LSB+:`ARX_F_CAL_SCALE_STEP_LIMIT_W];
  assign cfg_step_hysteresis =
      setting[CAL_SCALE][`ARX_F_CAL_SCALE_STEP_HYSTERESIS_LSB+:`ARX_F_CAL_SCALE_STEP_HYSTERESIS_W];
  assign cfg_step_interval =
      setting[CAL_SCALE][`ARX_F_CAL_SCALE_STEP_INTERVAL_LSB+:`ARX_F_CAL_SCALE_STEP_INTERVAL_W];

  // next values for the group copies of the calibration
  assign cfg_cal_window_next =
      setting_next[CAL_CTRL][`ARX_F_CAL_CTRL_WINDOW_LSB+:`ARX_F_CAL_CTRL_WINDOW_W];
  assign cfg_cal_level_min_next =
      setting_next[CAL_LEVEL][`ARX_F_CAL_LEVEL_LEVEL_MIN_LSB+:`ARX_F_CAL_LEVEL_LEVEL_MIN_W];
  assign cfg_offset_shift_next =
      setting_next[CAL_GAIN][`ARX_F_CAL_GAIN_OFFSET_SHIFT_LSB+:`ARX_F_CAL_GAIN_OFFSET_SHIFT_W];
  assign cfg_gain_shift_next =
      setting_next[CAL_GAIN][`ARX_F_CAL_GAIN_GAIN_SHIFT_LSB+:`ARX_F_CAL_GAIN_GAIN_SHIFT_W];
  assign cfg_settle_step_next =
      setting_next[CAL_GAIN][`ARX_F_CAL_GAIN_SETTLE_STEP_LSB+:`ARX_F_CAL_GAIN_SETTLE_STEP_W];

  assign cfg_prbs_sel = setting[MON_CTRL][`ARX_F_MON_CTRL_PRBS_SEL_LSB+:`ARX_F_MON_CTRL_PRBS_SEL_W];
  assign cfg_hist_freeze = setting[MON_CTRL][`ARX_F_MON_CTRL_HIST_FREEZE_LSB];
  assign cfg_snr_window =
      setting[MON_CTRL][`ARX_F_MON_CTRL_SNR_WINDOW_LSB+:`ARX_F_MON_CTRL_SNR_WINDOW_W];
  assign cfg_pe_thr = setting[MON_THR][`ARX_F_MON_THR_PE_THR_LSB+:`ARX_F_MON_THR_PE_THR_W];
  assign cfg_sat_thr = setting[MON_THR][`ARX_F_MON_THR_SAT_THR_LSB+:`ARX_F_MON_THR_SAT_THR_W];

  // protection type is not checked
  wire unused_ok;

  assign unused_ok = &{1'b0, s_apb_pprot};

endmodule
