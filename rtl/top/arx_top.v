`include "arx_defs.vh"

module arx_top #(
    parameter integer LANES = 144
) (
    input  wire                               rx_clk,
    input  wire                               rx_rst_n,
    input  wire                               pclk,
    input  wire                               presetn,
    input  wire [    LANES*`ARX_SAMPLE_W-1:0] s_adc_data,
    input  wire                               sig_det,
    input  wire                               s_apb_psel,
    input  wire                               s_apb_penable,
    input  wire                               s_apb_pwrite,
    input  wire [                       11:0] s_apb_paddr,
    input  wire [                       31:0] s_apb_pwdata,
    input  wire [                        3:0] s_apb_pstrb,
    input  wire [                        2:0] s_apb_pprot,
    output wire [                       31:0] s_apb_prdata,
    output wire                               s_apb_pready,
    output wire                               s_apb_pslverr,
    output wire [            `ARX_CODE_W-1:0] m_pi_code,
    output wire [`ARX_SLICES*`ARX_TRIM_W-1:0] m_skew_trim,
    output wire [       LANES*`ARX_SYM_W-1:0] m_rx_data,
    output wire [       LANES*`ARX_REL_W-1:0] m_rx_rel,
    output wire                               m_rx_valid,
    output wire                               irq
);

  localparam integer SAMPLE_BITS = LANES * `ARX_SAMPLE_W;
  localparam integer Y_BITS = LANES * `ARX_Y_W;
  localparam integer SYM_BITS = LANES * `ARX_SYM_W;
  localparam integer ERR_BITS = LANES * `ARX_ERR_W;

  // resets and synchronizers
  wire rx_rst_sync_n;
  wire p_rst_sync_n;
  wire sig_det_sync;

  arx_reset_sync u_rx_reset_sync (
      .clk      (rx_clk),
      .rst_in_n (rx_rst_n),
      .rst_out_n(rx_rst_sync_n)
  );

  arx_reset_sync u_p_reset_sync (
      .clk      (pclk),
      .rst_in_n (presetn),
      .rst_out_n(p_rst_sync_n)
  );

  arx_sync #(
      .WIDTH(1)
  ) u_sig_det_sync (
      .clk(rx_clk),
      .d  (sig_det),
      .q  (sig_det_sync)
  );

  // settings in force, from the register file
  wire cfg_precode;
  wire cfg_bit_swap;
  wire cfg_det_enable;
  wire cfg_retime_enable;
  wire [`ARX_RETIME_GAIN_W-1:0] cfg_retime_gain;
  wire [`ARX_SHIFT_W-1:0] cfg_retime_shift;
  wire [`ARX_SLOPE_WEIGHTS*`ARX_SLOPE_WEIGHT_W-1:0] cfg_retime_weight;
  wire [3*`ARX_MARGIN_W-1:0] cfg_rel_thr;
  wire [3*`ARX_MARGIN_W-1:0] cfg_slicer_rel_thr;
  wire cfg_det_enable_next;
  wire cfg_retime_enable_next;
  wire [`ARX_RETIME_GAIN_W-1:0] cfg_retime_gain_next;
  wire [`ARX_SHIFT_W-1:0] cfg_retime_shift_next;
  wire [`ARX_SLOPE_WEIGHTS*`ARX_SLOPE_WEIGHT_W-1:0] cfg_retime_weight_next;
  wire [3*`ARX_MARGIN_W-1:0] cfg_rel_thr_next;
  wire [3*`ARX_MARGIN_W-1:0] cfg_slicer_rel_thr_next;
  wire [`ARX_SHIFT_W-1:0] cfg_kp_acq;
  wire [`ARX_SHIFT_W-1:0] cfg_ki_acq;
  wire [`ARX_SHIFT_W-1:0] cfg_kp_trk;
  wire [`ARX_SHIFT_W-1:0] cfg_ki_trk;
  wire [`ARX_SHIFT_W-1:0] cfg_kp_acq_next;
  wire [`ARX_SHIFT_W-1:0] cfg_ki_acq_next;
  wire [`ARX_SHIFT_W-1:0] cfg_kp_trk_next;
  wire [`ARX_SHIFT_W-1:0] cfg_ki_trk_next;
  wire [`ARX_SHIFT_W-1:0] cfg_kf_acq;
  wire [3:0] cfg_flock_win;
  wire [`ARX_TIMER_W-1:0] cfg_flock_thr;
  wire [`ARX_COUNT_W-1:0] cfg_min_trans;
  wire [`ARX_CDR_HOLD_SHIFT_W-1:0] cfg_hold_shift;
  wire [`ARX_TIMER_W-1:0] cfg_sigdet_min;
  wire [`ARX_TIMER_W-1:0] cfg_cal_min;
  wire [`ARX_TIMER_W-1:0] cfg_adapt_min;
  wire [`ARX_TIMER_W-1:0] cfg_det_min;
  wire [`ARX_TIMER_W-1:0] cfg_timeout_cal;
  wire [`ARX_TIMER_W-1:0] cfg_timeout_facq;
  wire [`ARX_TIMER_W-1:0] cfg_timeout_plock;
  wire [`ARX_TIMER_W-1:0] cfg_timeout_adapt;
  wire [`ARX_TIMER_W-1:0] cfg_timeout_det;
  wire [3:0] cfg_lock_win;
  wire [`ARX_ERRSUM_W-1:0] cfg_lock_thr;
  wire [`ARX_ERRSUM_W-1:0] cfg_unlock_thr;
  wire [`ARX_ERRSUM_W-1:0] cfg_ted_thr;
  wire [`ARX_ERRSUM_W-1:0] cfg_lock_thr_next;
  wire [`ARX_ERRSUM_W-1:0] cfg_unlock_thr_next;
  wire [`ARX_ERRSUM_W-1:0] cfg_ted_thr_next;
  wire [2:0] cfg_adapt_freeze;
  wire [2:0] cfg_adapt_force;
  wire [2:0] cfg_adapt_freeze_next;
  wire [2:0] cfg_adapt_force_next;
  wire [`ARX_COEF_W-1:0] cfg_main;
  wire [`ARX_COEF_W-1:0] cfg_pre_min;
  wire [`ARX_COEF_W-1:0] cfg_pre_max;
  wire [`ARX_COEF_W-1:0] cfg_post_min;
  wire [`ARX_COEF_W-1:0] cfg_post_max;
  wire [`ARX_RHO_W-1:0] cfg_rho_max;
  wire [`ARX_SHIFT_W-1:0] cfg_tap_shift_acq;
  wire [`ARX_SHIFT_W-1:0] cfg_tap_shift_trk;
  wire [`ARX_SHIFT_W-1:0] cfg_level_shift_acq;
  wire [`ARX_SHIFT_W-1:0] cfg_level_shift_trk;
  wire [`ARX_SHIFT_W-1:0] cfg_rho_shift_acq;
  wire [`ARX_SHIFT_W-1:0] cfg_rho_shift_trk;
  wire [`ARX_COEF_W-1:0] cfg_main_next;
  wire [`ARX_COEF_W-1:0] cfg_pre_min_next;
  wire [`ARX_COEF_W-1:0] cfg_pre_max_next;
  wire [`ARX_COEF_W-1:0] cfg_post_min_next;
  wire [`ARX_COEF_W-1:0] cfg_post_max_next;
  wire [`ARX_RHO_W-1:0] cfg_rho_max_next;
  wire [`ARX_SHIFT_W-1:0] cfg_tap_shift_acq_next;
  wire [`ARX_SHIFT_W-1:0] cfg_tap_shift_trk_next;
  wire [`ARX_SHIFT_W-1:0] cfg_level_shift_acq_next;
  wire [`ARX_SHIFT_W-1:0] cfg_level_shift_trk_next;
  wire [`ARX_SHIFT_W-1:0] cfg_rho_shift_acq_next;
  wire [`ARX_SHIFT_W-1:0] cfg_rho_shift_trk_next;
  wire [`ARX_SHIFT_W-1:0] cfg_blind_shift;
  wire [`ARX_BLIND_W-1:0] cfg_blind_windows;
  wire [`ARX_TIMER_W-1:0] cfg_adapt_window;
  wire [`ARX_TIMER_W-1:0] cfg_adapt_level_min;
  wire [`ARX_TIMER_W-1:0] cfg_adapt_sat_max;
  wire [`ARX_TAPS*`ARX_COEF_W-1:0] cfg_force_coef;
  wire [`ARX_LEVELS*`ARX_LEVEL_W-1:0] cfg_force_level;
  wire [`ARX_RHO_W-1:0] cfg_force_rho;
  wire [1:0] cfg_cal_freeze;
  wire [3:0] cfg_cal_window;
  wire [`ARX_TIMER_W-1:0] cfg_cal_level_min;
  wire [`ARX_TIMER_W-1:0] cfg_cal_sat_max;
  wire [7:0] cfg_peak_target;
  wire [`ARX_SHIFT_W-1:0] cfg_offset_shift;
  wire [`ARX_SHIFT_W-1:0] cfg_gain_shift;
  wire [7:0] cfg_settle_step;
  wire [`ARX_TIMER_W-1:0] cfg_skew_interval;
  wire [`ARX_SHIFT_W-1:0] cfg_skew_shift;
  wire [3:0] cfg_cal_window_next;
  wire [`ARX_TIMER_W-1:0] cfg_cal_level_min_next;
  wire [`ARX_SHIFT_W-1:0] cfg_offset_shift_next;
  wire [`ARX_SHIFT_W-1:0] cfg_gain_shift_next;
  wire [7:0] cfg_settle_step_next;
  wire [1:0] cfg_prbs_sel;
  wire cfg_hist_freeze;
  wire [4:0] cfg_snr_window;
  wire [7:0] cfg_pe_thr;
  wire [`ARX_COUNT_W-1:0] cfg_sat_thr;
  wire cmd_clear_counters;
  wire cmd_clear_hist;
  wire cmd_gain_write;
  wire [`ARX_GAIN_W-1:0] cfg_gain_scale;
  wire cfg_step_enable;
  wire [3:0] cfg_step_windows;
  wire [7:0] cfg_step_limit;
  wire [3:0] cfg_step_hysteresis;
  wire [3:0] cfg_step_interval;

  // calibration outputs
  wire [`ARX_SLICES*`ARX_OFFSET_W-1:0] ingress_offset;
  wire [`ARX_SLICES*`ARX_GAIN_W-1:0] ingress_gain;
  // gains of the last ingress lanes, which take a written common gain one word before the others
  wire [`ARX_TAIL_LANES*`ARX_GAIN_W-1:0] ingress_gain_tail;

  // adaptation outputs
  wire [`ARX_TAPS*`ARX_COEF_W-1:0] adapt_coef;
  wire adapt_request;
  wire [`ARX_LEVELS*`ARX_LEVEL_W-1:0] adapt_level;
  wire [`ARX_RHO_W-1:0] adapt_rho;

  // sequencer
  wire [`ARX_STATE_W-1:0] seq_state;
  wire seq_en_cal;
  wire seq_en_cdr;
  wire seq_cdr_track;
  wire seq_en_adapt;
  wire seq_en_det;
  wire seq_hold;
  wire seq_restart;
  wire seq_restart_next;
  wire seq_link_up;
  wire seq_lock_loss;
  wire [`ARX_EVENT_W-1:0] seq_timeout_count;
  wire [`ARX_EVENT_W-1:0] seq_relock_count;
  wire cdr_freq_lock;
  wire tical_cal_done;
  wire [`ARX_TED_W-1:0] cdr_ted;
  wire cdr_ted_update;
  wire seq_en_skew;
  wire seq_adapt_track;
  wire adapt_blind;
  wire cdr_hold_ready;
  wire [`ARX_ERRSUM_W-1:0] slicer_err_sum;
  wire slicer_version;

  // signal scale from the table stage
  wire [`ARX_BANKS*`ARX_OUTER_W-1:0] table_outer;
  wire [`ARX_BANKS*`ARX_RECIP_W-1:0] table_recip;
  wire [`ARX_OUTER_W-1:0] scale_outer;
  wire [`ARX_RECIP_W-1:0] scale_recip;

  // the slicer's version leads its err_sum and the detector sum of the same word by one edge
  arx_seq #(
      .LANES(LANES)
  ) u_seq (
      .clk              (rx_clk),
      .rst_n            (rx_rst_sync_n),
      .sig_det          (sig_det_sync),
      .cal_done         (tical_cal_done),
      .freq_lock        (cdr_freq_lock),
      .ted              (cdr_ted),
      .ted_update       (cdr_ted_update),
      .adapt_blind      (adapt_blind),
      .hold_ready       (cdr_hold_ready),
      .outer            (table_outer),
      .version_next     (slicer_version),
      .err_sum          (slicer_err_sum),
      .cfg_sigdet_min   (cfg_sigdet_min),
      .cfg_cal_min      (cfg_cal_min),
      .cfg_adapt_min    (cfg_adapt_min),
      .cfg_det_min      (cfg_det_min),
      .cfg_timeout_cal  (cfg_timeout_cal),
      .cfg_timeout_facq (cfg_timeout_facq),
      .cfg_timeout_plock(cfg_timeout_plock),
      .cfg_timeout_adapt(cfg_timeout_adapt),
      .cfg_timeout_det  (cfg_timeout_det),
      .cfg_lock_win     (cfg_lock_win),
      .cfg_lock_thr     (cfg_lock_thr_next),
      .cfg_unlock_thr   (cfg_unlock_thr_next),
      .cfg_ted_thr      (cfg_ted_thr_next),
      .m_state          (seq_state),
      .en_cal           (seq_en_cal),
      .en_cdr           (seq_en_cdr),
      .cdr_track        (seq_cdr_track),
      .en_adapt         (seq_en_adapt),
      .en_det           (seq_en_det),
      .hold             (seq_hold),
      .restart          (seq_restart),
      .restart_next     (seq_restart_next),
      .link_up          (seq_link_up),
      .lock_loss        (seq_lock_loss),
      .timeout_count    (seq_timeout_count),
      .relock_count     (seq_relock_count),
      .en_skew          (seq_en_skew),
      .adapt_track      (seq_adapt_track)
  );

  // end of ADC calibration, and the common gain held from then on
  reg cal_stage_reg;
  wire cal_end;
  wire cal_gain_hold;
  wire [`ARX_MAG_W-1:0] tical_mag;

  always @(posedge rx_clk) begin
    if (!rx_rst_sync_n) begin
      cal_stage_reg <= 1'b0;
    end else begin
      cal_stage_reg <= seq_state == `ARX_ST_CAL;
    end
  end

  assign cal_end = cal_stage_reg && seq_state == `ARX_ST_FACQ;
  assign cal_gain_hold = seq_state != `ARX_ST_CAL;

  // gain write, refused where the peak target sets the common gain
  wire gain_blocked;
  wire gain_apply;
  wire [`ARX_GAIN_W-1:0] gain_common;
  wire gain_refused;
  wire [`ARX_GAIN_W-1:0] tical_common;
  wire step_peak_valid;
  wire [`ARX_SAMPLE_W-1:0] step_peak;
  wire [`ARX_EVENT_W-1:0] gain_steps;

  assign gain_blocked = seq_state == `ARX_ST_SIGDET || seq_state == `ARX_ST_CAL;

  // the first valid word needs a valid predecessor, because its first lanes reach back into it
  reg  link_up_d1_reg;
  wire pipe_valid;

  always @(posedge rx_clk) begin
    if (!rx_rst_sync_n) begin
      link_up_d1_reg <= 1'b0;
    end else begin
      link_up_d1_reg <= seq_link_up;
    end
  end

  assign pipe_valid = seq_link_up & link_up_d1_reg;

  // ingress
  wire [SAMPLE_BITS-1:0] ingress_data;
  wire ingress_valid;
  wire [LANES-1:0] ingress_sat;
  wire [`ARX_COUNT_W-1:0] ingress_sat_count;

  arx_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .clk        (rx_clk),
      .rst_n      (rx_rst_sync_n),
      .s_data     (s_adc_data),
      .s_valid    (pipe_valid),
      .offset     (ingress_offset),
      .gain       (ingress_gain),
      .gain_tail  (ingress_gain_tail),
      .m_data     (ingress_data),
      .m_valid    (ingress_valid),
      .m_sat      (ingress_sat),
      .m_sat_count(ingress_sat_count)
  );

  // sign of every ingress sample, the rail side of a saturated one
  wire [LANES-1:0] ingress_sign;

  genvar sign_lane;

  generate
    for (sign_lane = 0; sign_lane < LANES; sign_lane = sign_lane + 1) begin : g_sign
      assign ingress_sign[sign_lane] = ingress_data[(sign_lane+1)*`ARX_SAMPLE_W-1];
    end
  endgenerate

  // shared table stage
  //
  // A commit reaches the equalizer and the table stage only while the table is ready, so that
  // neither takes a commit the other refuses.
  wire adapt_commit;
  wire table_version;
  wire table_ready;
  wire table_ready_early;
  wire [`ARX_BANKS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] table_level;
  wire [`ARX_BANKS*`ARX_LEVELS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] table_expected;
  wire [`ARX_BANKS*`ARX_LEVELS*(`ARX_LEVELS-1)*`ARX_THRESH_W-1:0] table_threshold;

  assign adapt_commit = adapt_request & table_ready;

  // signal scale of the newest bank, for the loops that do not follow a word's version
  //
  // The scale of a bank is registered one edge after the bank loads, so the select follows the
  // version one edge late and never shows the spare bank's old scale.
  reg scale_version_reg;

  always @(posedge rx_clk) begin
    if (!rx_rst_sync_n) begin
      scale_version_reg <= 1'b0;
    end else begin
      scale_version_reg <= table_version;
    end
  end

  assign scale_outer = table_outer[scale_version_reg*`ARX_OUTER_W+:`ARX_OUTER_W];
  assign scale_recip = table_recip[scale_version_reg*`ARX_RECIP_W+:`ARX_RECIP_W];

  arx_table u_table (
      .clk          (rx_clk),
      .rst_n        (rx_rst_sync_n),
      .level        (adapt_level),
      .rho          (adapt_rho),
      .commit       (adapt_commit),
      .m_version    (table_version),
      .m_ready      (table_ready),
      .m_ready_early(table_ready_early),
      .m_level      (table_level),
      .m_expected   (table_expected),
      .m_threshold  (table_threshold),
      .m_outer      (table_outer),
      .m_recip      (table_recip)
  );

  // equalizer
  wire [Y_BITS-1:0] ffe_y;
  wire ffe_valid;
  wire ffe_version;
  wire [`ARX_TAPS*`ARX_COEF_W-1:0] coef_active;

  arx_ffe #(
      .LANES(LANES)
  ) u_ffe (
      .clk        (rx_clk),
      .rst_n      (rx_rst_sync_n),
      .s_data     (ingress_data),
      .s_valid    (ingress_valid),
      .coef_shadow(adapt_coef),
      .coef_commit(adapt_commit),
      .coef_active(coef_active),
      .m_data     (ffe_y),
      .m_valid    (ffe_valid),
      .m_version  (ffe_version)
  );

  // slicer
  wire [SYM_BITS-1:0] slicer_dec;
  wire [ERR_BITS-1:0] slicer_err;
  wire slicer_valid;
  wire [`ARX_COUNT_W-1:0] slicer_trans;

  arx_slicer #(
      .LANES(LANES)
  ) u_slicer (
      .clk      (rx_clk),
      .rst_n    (rx_rst_sync_n),
      .s_data   (ffe_y),
      .s_valid  (ffe_valid),
      .s_version(ffe_version),
      .expected (table_expected),
      .threshold(table_threshold),
      .m_dec    (slicer_dec),
      .m_err    (slicer_err),
      .m_valid  (slicer_valid),
      .m_version(slicer_version),
      .m_trans  (slicer_trans),
      .m_err_sum(slicer_err_sum)
  );

  // adaptation
  //
  // Adaptation runs before data valid, when the pipeline valid flag is still low, so every word is
  // offered to it and the sequencer's en_adapt decides which are taken.
  //
  // The main tap enters the tap set from the setting in force, as the forced taps, targets and rho
  // are loaded from the force set in force, so the values of one commit reach the tap set at one
  // edge and every table commit carries either all of them or none. The bounds and steps come from
  // the next values: their registers change at the commit edge and act on the tap set from the edge
  // after, with the loads.
  wire adapt_frozen;
  wire [`ARX_EVENT_W-1:0] adapt_discard_count;

  arx_adapt #(
      .LANES      (LANES),
      .ERR_LATENCY(4)
  ) u_adapt (
      .clk                (rx_clk),
      .rst_n              (rx_rst_sync_n),
      .s_data             (ingress_data),
      .s_valid            (1'b1),
      .s_dec              (slicer_dec),
      .s_err              (slicer_err),
      .s_y                (ffe_y),
      .s_sat_count        (ingress_sat_count),
      .enable             (seq_en_adapt),
      .track              (seq_adapt_track),
      .commit_ready       (table_ready),
      .commit_ready_early (table_ready_early),
      .restart            (seq_restart),
      .restart_next       (seq_restart_next),
      .start              (cal_end),
      .s_mag              (tical_mag),
      .s_outer            (scale_outer),
      .gain_write         (cmd_gain_write),
      .gain_blocked       (gain_blocked),
      .s_common           (tical_common),
      .cfg_gain_scale     (cfg_gain_scale),
      .step_peak_valid    (step_peak_valid),
      .s_step_peak        (step_peak),
      .cfg_step_enable    (cfg_step_enable),
      .cfg_step_windows   (cfg_step_windows),
      .cfg_step_limit     (cfg_step_limit),
      .cfg_step_hysteresis(cfg_step_hysteresis),
      .cfg_step_interval  (cfg_step_interval),
      .cfg_main           (cfg_main),
      .cfg_pre_min        (cfg_pre_min_next),
      .cfg_pre_max        (cfg_pre_max_next),
      .cfg_post_min       (cfg_post_min_next),
      .cfg_post_max       (cfg_post_max_next),
      .cfg_rho_max        (cfg_rho_max_next),
      .cfg_tap_shift_acq  (cfg_tap_shift_acq_next),
      .cfg_tap_shift_trk  (cfg_tap_shift_trk_next),
      .cfg_level_shift_acq(cfg_level_shift_acq_next),
      .cfg_level_shift_trk(cfg_level_shift_trk_next),
      .cfg_rho_shift_acq  (cfg_rho_shift_acq_next),
      .cfg_rho_shift_trk  (cfg_rho_shift_trk_next),
      .cfg_blind_shift    (cfg_blind_shift),
      .cfg_blind_windows  (cfg_blind_windows),
      .cfg_window         (cfg_adapt_window),
      .cfg_level_min      (cfg_adapt_level_min),
      .cfg_sat_max        (cfg_adapt_sat_max),
      .cfg_freeze         (cfg_adapt_freeze),
      .cfg_force          (cfg_adapt_force),
      .cfg_freeze_next    (cfg_adapt_freeze_next),
      .cfg_force_next     (cfg_adapt_force_next),
      .cfg_force_coef     (cfg_force_coef),
      .cfg_force_level    (cfg_force_level),
      .cfg_force_rho      (cfg_force_rho),
      .m_coef             (adapt_coef),
      .m_level            (adapt_level),
      .m_rho              (adapt_rho),
      .m_commit           (adapt_request),
      .m_frozen           (adapt_frozen),
      .m_blind            (adapt_blind),
      .m_discard_count    (adapt_discard_count),
      .m_gain_apply       (gain_apply),
      .m_gain_common      (gain_common),
      .m_gain_refused     (gain_refused),
      .m_gain_steps       (gain_steps)
  );

  // clock recovery
  wire [`ARX_SLICES*`ARX_SLICE_TED_W-1:0] cdr_slice_ted;
  wire [`ARX_FREQ_W-1:0] cdr_freq;

  localparam integer CDR_SLEW_LIMIT = LANES > 144 ? 8 : 4;
  localparam integer SLOPE_REACH = LANES >= `ARX_SLOPE_WIDE_LANES ? `ARX_SLOPE_REACH_WIDE : 1;

  // the saturation count of a word leads its detector sum by the equalizer and the slicer
  arx_cdr #(
      .LANES      (LANES),
      .SAT_LATENCY(4),
      .SLEW_LIMIT (CDR_SLEW_LIMIT)
  ) u_cdr (
      .clk           (rx_clk),
      .rst_n         (rx_rst_sync_n),
      .s_dec         (slicer_dec),
      .s_err         (slicer_err),
      .s_trans       (slicer_trans),
      .s_err_sum     (slicer_err_sum),
      .s_sat_count   (ingress_sat_count),
      .enable        (seq_en_cdr & ~seq_hold),
      .track         (seq_cdr_track),
      .restart       (seq_restart),
      .s_recip       (scale_recip),
      .cfg_kp_acq    (cfg_kp_acq_next),
      .cfg_ki_acq    (cfg_ki_acq_next),
      .cfg_kp_trk    (cfg_kp_trk_next),
      .cfg_ki_trk    (cfg_ki_trk_next),
      .cfg_kf_acq    (cfg_kf_acq),
      .cfg_min_trans (cfg_min_trans),
      .cfg_flock_win (cfg_flock_win),
      .cfg_flock_thr (cfg_flock_thr),
      .cfg_hold_shift(cfg_hold_shift),
      .m_pi_code     (m_pi_code),
      .m_slice_ted   (cdr_slice_ted),
      .m_ted         (cdr_ted),
      .m_freq        (cdr_freq),
      .m_freq_lock   (cdr_freq_lock),
      .m_hold_ready  (cdr_hold_ready),
      .m_ted_update  (cdr_ted_update)
  );

  // timing correction and final decisions
  wire [Y_BITS-1:0] retime_y;
  wire retime_valid;
  wire retime_version;
  wire [LANES-1:0] retime_sat_high;
  wire [LANES-1:0] retime_sat_low;
  wire [SYM_BITS-1:0] final_dec;
  wire [ERR_BITS-1:0] final_err;
  wire final_valid;
  wire final_version;
  wire [`ARX_COUNT_W-1:0] final_trans;
  wire [`ARX_ERRSUM_W-1:0] final_err_sum;

  // the ingress flags of a word lead its equalized samples by the equalizer
  arx_retime #(
      .LANES      (LANES),
      .SAT_LATENCY(`ARX_FFE_LATENCY),
      .SLOPE_REACH(SLOPE_REACH)
  ) u_retime (
      .clk       (rx_clk),
      .rst_n     (rx_rst_sync_n),
      .s_data    (ffe_y),
      .s_valid   (ffe_valid),
      .s_version (ffe_version),
      .s_sat     (ingress_sat),
      .s_sat_sign(ingress_sign),
      .s_dec     (slicer_dec),
      .s_ted     (cdr_ted),
      .level     (table_level),
      .recip     (table_recip),
      .enable    (cfg_retime_enable_next),
      .cfg_gain  (cfg_retime_gain_next),
      .cfg_shift (cfg_retime_shift_next),
      .cfg_weight(cfg_retime_weight_next),
      .m_data    (retime_y),
      .m_valid   (retime_valid),
      .m_version (retime_version),
      .m_sat_high(retime_sat_high),
      .m_sat_low (retime_sat_low)
  );

  arx_slicer #(
      .LANES(LANES)
  ) u_slicer_final (
      .clk      (rx_clk),
      .rst_n    (rx_rst_sync_n),
      .s_data   (retime_y),
      .s_valid  (retime_valid),
      .s_version(retime_version),
      .expected (table_expected),
      .threshold(table_threshold),
      .m_dec    (final_dec),
      .m_err    (final_err),
      .m_valid  (final_valid),
      .m_version(final_version),
      .m_trans  (final_trans),
      .m_err_sum(final_err_sum)
  );

  // interleave calibration
  wire [`ARX_EVENT_W-1:0] tical_discard_count;

  arx_tical #(
      .LANES(LANES)
  ) u_tical (
      .clk                  (rx_clk),
      .rst_n                (rx_rst_sync_n),
      .s_data               (ingress_data),
      .s_sat_count          (ingress_sat_count),
      .s_slice_ted          (cdr_slice_ted),
      .enable               (seq_en_cal),
      .skew_enable          (seq_en_skew),
      .hold                 (seq_hold),
      .restart              (seq_restart),
      .gain_hold            (cal_gain_hold),
      .gain_apply           (gain_apply),
      .gain_common          (gain_common),
      .cfg_window           (cfg_cal_window),
      .cfg_window_next      (cfg_cal_window_next),
      .cfg_level_min_next   (cfg_cal_level_min_next),
      .cfg_sat_max          (cfg_cal_sat_max),
      .cfg_peak_target      (cfg_peak_target),
      .cfg_offset_shift_next(cfg_offset_shift_next),
      .cfg_gain_shift_next  (cfg_gain_shift_next),
      .cfg_settle_step      (cfg_settle_step),
      .cfg_settle_step_next (cfg_settle_step_next),
      .cfg_skew_interval    (cfg_skew_interval),
      .cfg_skew_shift       (cfg_skew_shift),
      .cfg_freeze           (cfg_cal_freeze),
      .m_offset             (ingress_offset),
      .m_gain               (ingress_gain),
      .m_gain_tail          (ingress_gain_tail),
      .m_skew_trim          (m_skew_trim),
      .m_cal_done           (tical_cal_done),
      .m_mag                (tical_mag),
      .m_common             (tical_common),
      .m_discard_count      (tical_discard_count),
      .m_step_peak_valid    (step_peak_valid),
      .m_step_peak          (step_peak)
  );

  // sequence detector
  wire [SYM_BITS-1:0] mlse_dec;
  wire [SYM_BITS-1:0] mlse_rel;
  wire mlse_valid;
  wire [`ARX_COUNT_W-1:0] mlse_disagree;

  arx_mlse #(
      .LANES(LANES)
  ) u_mlse (
      .clk               (rx_clk),
      .rst_n             (rx_rst_sync_n),
      .s_data            (retime_y),
      .s_sat_high        (retime_sat_high),
      .s_sat_low         (retime_sat_low),
      .s_version         (retime_version),
      .s_valid           (retime_valid),
      .s_dec             (final_dec),
      .s_err             (final_err),
      .expected          (table_expected),
      .outer             (table_outer),
      .enable            (seq_en_det & cfg_det_enable_next),
      .cfg_rel_thr       (cfg_rel_thr_next),
      .cfg_slicer_rel_thr(cfg_slicer_rel_thr_next),
      .m_dec             (mlse_dec),
      .m_rel             (mlse_rel),
      .m_valid           (mlse_valid),
      .m_disagree        (mlse_disagree)
  );

  // decoder
  arx_decode #(
      .LANES(LANES)
  ) u_decode (
      .clk         (rx_clk),
      .rst_n       (rx_rst_sync_n),
      .s_dec       (mlse_dec),
      .s_rel       (mlse_rel),
      .s_valid     (mlse_valid),
      .link_up     (seq_link_up),
      .cfg_precode (cfg_precode),
      .cfg_bit_swap(cfg_bit_swap),
      .m_data      (m_rx_data),
      .m_rel       (m_rx_rel),
      .m_valid     (m_rx_valid)
  );

  // targets and rho of the last commit, for status
  reg [`ARX_LEVELS*`ARX_LEVEL_W-1:0] committed_level_reg;
  reg [`ARX_RHO_W-1:0] committed_rho_reg;

  always @(posedge rx_clk) begin
    if (!rx_rst_sync_n) begin
      committed_level_reg <= {`ARX_LEVEL3_RST, `ARX_LEVEL2_RST, `ARX_LEVEL1_RST, `ARX_LEVEL0_RST};
      committed_rho_reg   <= `ARX_RHO_RST;
    end else if (adapt_commit) begin
      committed_level_reg <= adapt_level;
      committed_rho_reg   <= adapt_rho;
    end
  end

  // monitors
  wire hist_rd_req;
  wire [1:0] hist_rd_level;
  wire [7:0] hist_rd_bin;
  wire hist_rd_valid;
  wire [31:0] hist_rd_data;
  wire mon_prbs_lock;
  wire [31:0] mon_word_count;
  wire [31:0] mon_prbs_err_count;
  wire [31:0] mon_sat_count;
  wire [31:0] mon_disagree_count;
  wire [31:0] mon_pe_count;
  wire [31:0] mon_snr_sum;
  wire mon_sat_event;
  wire mon_hist_busy;

  // The timing correction holds a word one edge longer in the 200G build, so the saturation count
  // takes one more register there to meet its word on m_rx_data.
  wire [`ARX_COUNT_W-1:0] aligned_sat_count;

  generate
    if (SLOPE_REACH > 1) begin : g_mon_sat_delay
      reg [`ARX_COUNT_W-1:0] sat_count_reg;

      always @(posedge rx_clk) begin
        sat_count_reg <= ingress_sat_count;
      end

      assign aligned_sat_count = sat_count_reg;
    end else begin : g_mon_sat_direct
      assign aligned_sat_count = ingress_sat_count;
    end
  endgenerate

  arx_mon #(
      .LANES(LANES)
  ) u_mon (
      .clk             (rx_clk),
      .rst_n           (rx_rst_sync_n),
      .s_data          (m_rx_data),
      .s_valid         (m_rx_valid),
      .s_y             (retime_y),
      .s_y_valid       (retime_valid),
      .s_dec           (final_dec),
      .s_err           (final_err),
      .s_dec_valid     (final_valid),
      .s_sat_count     (aligned_sat_count),
      .s_disagree      (mlse_disagree),
      .s_outer         (scale_outer),
      .cfg_bit_swap    (cfg_bit_swap),
      .cfg_prbs_sel    (cfg_prbs_sel),
      .cfg_hist_freeze (cfg_hist_freeze),
      .cfg_snr_window  (cfg_snr_window),
      .cfg_pe_thr      (cfg_pe_thr),
      .cfg_sat_thr     (cfg_sat_thr),
      .clear_counters  (cmd_clear_counters),
      .clear_hist      (cmd_clear_hist),
      .hist_rd_req     (hist_rd_req),
      .hist_rd_level   (hist_rd_level),
      .hist_rd_bin     (hist_rd_bin),
      .hist_rd_valid   (hist_rd_valid),
      .hist_rd_data    (hist_rd_data),
      .m_prbs_lock     (mon_prbs_lock),
      .m_word_count    (mon_word_count),
      .m_prbs_err_count(mon_prbs_err_count),
      .m_sat_count     (mon_sat_count),
      .m_disagree_count(mon_disagree_count),
      .m_pe_count      (mon_pe_count),
      .m_snr_sum       (mon_snr_sum),
      .m_sat_event     (mon_sat_event),
      .m_hist_busy     (mon_hist_busy)
  );

  // register file
  arx_csr #(
      .LANES(LANES)
  ) u_csr (
      .pclk                    (pclk),
      .p_rst_n                 (p_rst_sync_n),
      .rx_clk                  (rx_clk),
      .rx_rst_n                (rx_rst_sync_n),
      .s_apb_psel              (s_apb_psel),
      .s_apb_penable           (s_apb_penable),
      .s_apb_pwrite            (s_apb_pwrite),
      .s_apb_paddr             (s_apb_paddr),
      .s_apb_pwdata            (s_apb_pwdata),
      .s_apb_pstrb             (s_apb_pstrb),
      .s_apb_pprot             (s_apb_pprot),
      .s_apb_prdata            (s_apb_prdata),
      .s_apb_pready            (s_apb_pready),
      .s_apb_pslverr           (s_apb_pslverr),
      .irq                     (irq),
      .cfg_precode             (cfg_precode),
      .cfg_bit_swap            (cfg_bit_swap),
      .cfg_det_enable          (cfg_det_enable),
      .cfg_retime_enable       (cfg_retime_enable),
      .cfg_retime_gain         (cfg_retime_gain),
      .cfg_retime_shift        (cfg_retime_shift),
      .cfg_retime_weight       (cfg_retime_weight),
      .cfg_rel_thr             (cfg_rel_thr),
      .cfg_slicer_rel_thr      (cfg_slicer_rel_thr),
      .cfg_det_enable_next     (cfg_det_enable_next),
      .cfg_retime_enable_next  (cfg_retime_enable_next),
      .cfg_retime_gain_next    (cfg_retime_gain_next),
      .cfg_retime_shift_next   (cfg_retime_shift_next),
      .cfg_retime_weight_next  (cfg_retime_weight_next),
      .cfg_rel_thr_next        (cfg_rel_thr_next),
      .cfg_slicer_rel_thr_next (cfg_slicer_rel_thr_next),
      .cfg_kp_acq              (cfg_kp_acq),
      .cfg_ki_acq              (cfg_ki_acq),
      .cfg_kp_trk              (cfg_kp_trk),
      .cfg_ki_trk              (cfg_ki_trk),
      .cfg_kp_acq_next         (cfg_kp_acq_next),
      .cfg_ki_acq_next         (cfg_ki_acq_next),
      .cfg_kp_trk_next         (cfg_kp_trk_next),
      .cfg_ki_trk_next         (cfg_ki_trk_next),
      .cfg_kf_acq              (cfg_kf_acq),
      .cfg_flock_win           (cfg_flock_win),
      .cfg_flock_thr           (cfg_flock_thr),
      .cfg_min_trans           (cfg_min_trans),
      .cfg_hold_shift          (cfg_hold_shift),
      .cfg_sigdet_min          (cfg_sigdet_min),
      .cfg_cal_min             (cfg_cal_min),
      .cfg_adapt_min           (cfg_adapt_min),
      .cfg_det_min             (cfg_det_min),
      .cfg_timeout_cal         (cfg_timeout_cal),
      .cfg_timeout_facq        (cfg_timeout_facq),
      .cfg_timeout_plock       (cfg_timeout_plock),
      .cfg_timeout_adapt       (cfg_timeout_adapt),
      .cfg_timeout_det         (cfg_timeout_det),
      .cfg_lock_win            (cfg_lock_win),
      .cfg_lock_thr            (cfg_lock_thr),
      .cfg_unlock_thr          (cfg_unlock_thr),
      .cfg_ted_thr             (cfg_ted_thr),
      .cfg_lock_thr_next       (cfg_lock_thr_next),
      .cfg_unlock_thr_next     (cfg_unlock_thr_next),
      .cfg_ted_thr_next        (cfg_ted_thr_next),
      .cfg_adapt_freeze        (cfg_adapt_freeze),
      .cfg_adapt_force         (cfg_adapt_force),
      .cfg_adapt_freeze_next   (cfg_adapt_freeze_next),
      .cfg_adapt_force_next    (cfg_adapt_force_next),
      .cfg_main                (cfg_main),
      .cfg_pre_min             (cfg_pre_min),
      .cfg_pre_max             (cfg_pre_max),
      .cfg_post_min            (cfg_post_min),
      .cfg_post_max            (cfg_post_max),
      .cfg_rho_max             (cfg_rho_max),
      .cfg_tap_shift_acq       (cfg_tap_shift_acq),
      .cfg_tap_shift_trk       (cfg_tap_shift_trk),
      .cfg_level_shift_acq     (cfg_level_shift_acq),
      .cfg_level_shift_trk     (cfg_level_shift_trk),
      .cfg_rho_shift_acq       (cfg_rho_shift_acq),
      .cfg_rho_shift_trk       (cfg_rho_shift_trk),
      .cfg_main_next           (cfg_main_next),
      .cfg_pre_min_next        (cfg_pre_min_next),
      .cfg_pre_max_next        (cfg_pre_max_next),
      .cfg_post_min_next       (cfg_post_min_next),
      .cfg_post_max_next       (cfg_post_max_next),
      .cfg_rho_max_next        (cfg_rho_max_next),
      .cfg_tap_shift_acq_next  (cfg_tap_shift_acq_next),
      .cfg_tap_shift_trk_next  (cfg_tap_shift_trk_next),
      .cfg_level_shift_acq_next(cfg_level_shift_acq_next),
      .cfg_level_shift_trk_next(cfg_level_shift_trk_next),
      .cfg_rho_shift_acq_next  (cfg_rho_shift_acq_next),
      .cfg_rho_shift_trk_next  (cfg_rho_shift_trk_next),
      .cfg_blind_shift         (cfg_blind_shift),
      .cfg_blind_windows       (cfg_blind_windows),
      .cfg_adapt_window        (cfg_adapt_window),
      .cfg_adapt_level_min     (cfg_adapt_level_min),
      .cfg_adapt_sat_max       (cfg_adapt_sat_max),
      .cfg_force_coef          (cfg_force_coef),
      .cfg_force_level         (cfg_force_level),
      .cfg_force_rho           (cfg_force_rho),
      .cfg_cal_freeze          (cfg_cal_freeze),
      .cfg_cal_window          (cfg_cal_window),
      .cfg_cal_level_min       (cfg_cal_level_min),
      .cfg_cal_sat_max         (cfg_cal_sat_max),
      .cfg_peak_target         (cfg_peak_target),
      .cfg_offset_shift        (cfg_offset_shift),
      .cfg_gain_shift          (cfg_gain_shift),
      .cfg_settle_step         (cfg_settle_step),
      .cfg_skew_interval       (cfg_skew_interval),
      .cfg_skew_shift          (cfg_skew_shift),
      .cfg_cal_window_next     (cfg_cal_window_next),
      .cfg_cal_level_min_next  (cfg_cal_level_min_next),
      .cfg_offset_shift_next   (cfg_offset_shift_next),
      .cfg_gain_shift_next     (cfg_gain_shift_next),
      .cfg_settle_step_next    (cfg_settle_step_next),
      .cfg_prbs_sel            (cfg_prbs_sel),
      .cfg_hist_freeze         (cfg_hist_freeze),
      .cfg_snr_window          (cfg_snr_window),
      .cfg_pe_thr              (cfg_pe_thr),
      .cfg_sat_thr             (cfg_sat_thr),
      .cmd_clear_counters      (cmd_clear_counters),
      .cmd_clear_hist          (cmd_clear_hist),
      .cmd_gain_write          (cmd_gain_write),
      .cfg_gain_scale          (cfg_gain_scale),
      .st_state                (seq_state),
      .st_link_up              (seq_link_up),
      .st_freq_lock            (cdr_freq_lock),
      .st_cal_done             (tical_cal_done),
      .st_adapt_frozen         (adapt_frozen),
      .st_adapt_blind          (adapt_blind),
      .st_prbs_lock            (mon_prbs_lock),
      .st_gain_refused         (gain_refused),
      .st_pi_code              (m_pi_code),
      .st_freq                 (cdr_freq),
      .st_rho                  (committed_rho_reg),
      .st_gain_common          (tical_common),
      .st_level                (committed_level_reg),
      .st_coef                 (coef_active),
      .st_timeout_count        (seq_timeout_count),
      .st_relock_count         (seq_relock_count),
      .st_adapt_discard        (adapt_discard_count),
      .st_cal_discard          (tical_discard_count),
      .st_word_count           (mon_word_count),
      .st_prbs_err_count       (mon_prbs_err_count),
      .st_sat_count            (mon_sat_count),
      .st_disagree_count       (mon_disagree_count),
      .st_pe_count             (mon_pe_count),
      .st_snr_sum              (mon_snr_sum),
      .st_offset               (ingress_offset),
      .st_gain                 (ingress_gain),
      .st_trim                 (m_skew_trim),
      .ev_lock_loss            (seq_lock_loss),
      .ev_saturation           (mon_sat_event),
      .sig_det                 (sig_det_sync),
      .hist_rd_req             (hist_rd_req),
      .hist_rd_level           (hist_rd_level),
      .hist_rd_bin             (hist_rd_bin),
      .hist_rd_valid           (hist_rd_valid),
      .hist_rd_data            (hist_rd_data),
      .cfg_step_enable         (cfg_step_enable),
      .cfg_step_windows        (cfg_step_windows),
      .cfg_step_limit          (cfg_step_limit),
      .cfg_step_hysteresis     (cfg_step_hysteresis),
      .cfg_step_interval       (cfg_step_interval),
      .st_gain_steps           (gain_steps)
  );

  // nets with no consumer
  wire unused_ok;

  assign unused_ok = &{1'b0,
                       table_version,
                       final_version,
                       final_trans,
                       final_err_sum,
                       slicer_valid,
                       mon_hist_busy,
                       cfg_lock_thr,
                       cfg_unlock_thr,
                       cfg_ted_thr,
                       cfg_cal_level_min,
                       cfg_offset_shift,
                       cfg_gain_shift,
                       cfg_det_enable,
                       cfg_retime_enable,
                       cfg_retime_gain,
                       cfg_retime_shift,
                       cfg_retime_weight,
                       cfg_rel_thr,
                       cfg_slicer_rel_thr,
                       cfg_kp_acq,
                       cfg_ki_acq,
                       cfg_kp_trk,
                       cfg_ki_trk,
                       cfg_main_next,
                       cfg_pre_min,
                       cfg_pre_max,
                       cfg_post_min,
                       cfg_post_max,
                       cfg_rho_max,
                       cfg_tap_shift_acq,
                       cfg_tap_shift_trk,
                       cfg_level_shift_acq,
                       cfg_level_shift_trk,
                       cfg_rho_shift_acq,
                       cfg_rho_shift_trk};

endmodule
