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
  localparam integer RETIME_GAIN_SCALED = (133 * 144 + LANES / 2) / LANES;
  localparam integer RETIME_GAIN_MAX = (1 << `ARX_RETIME_GAIN_W) - 1;
  localparam integer RETIME_GAIN_RST =
      (RETIME_GAIN_SCALED > RETIME_GAIN_MAX) ? RETIME_GAIN_MAX : RETIME_GAIN_SCALED;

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

  // settings at their reset values until the register file exists
  wire [`ARX_SLICES*`ARX_OFFSET_W-1:0] ingress_offset;
  wire [`ARX_SLICES*`ARX_GAIN_W-1:0] ingress_gain;
  wire [`ARX_TAPS*`ARX_COEF_W-1:0] adapt_coef;
  wire adapt_request;
  wire [`ARX_LEVELS*`ARX_LEVEL_W-1:0] adapt_level;
  wire [`ARX_RHO_W-1:0] adapt_rho;
  wire cfg_precode;
  wire cfg_bit_swap;
  wire cfg_retime_enable;
  wire [`ARX_RETIME_GAIN_W-1:0] cfg_retime_gain;
  wire [`ARX_SHIFT_W-1:0] cfg_retime_shift;
  wire cfg_det_enable;
  wire [3*`ARX_MARGIN_W-1:0] cfg_rel_thr;
  wire [3*`ARX_MARGIN_W-1:0] cfg_slicer_rel_thr;

  assign cfg_precode = 1'b0;
  assign cfg_bit_swap = 1'b0;
  assign cfg_retime_enable = 1'b1;
  assign cfg_retime_gain = RETIME_GAIN_RST[`ARX_RETIME_GAIN_W-1:0];
  assign cfg_retime_shift = `ARX_RETIME_SHIFT_RST;
  assign cfg_det_enable = 1'b1;
  assign cfg_rel_thr = {`ARX_REL_THR2_RST, `ARX_REL_THR1_RST, `ARX_REL_THR0_RST};
  assign cfg_slicer_rel_thr = {`ARX_SREL_THR2_RST, `ARX_SREL_THR1_RST, `ARX_SREL_THR0_RST};

  // sequencer
  wire [`ARX_STATE_W-1:0] seq_state;
  wire seq_en_cal;
  wire seq_en_cdr;
  wire seq_cdr_track;
  wire seq_en_adapt;
  wire seq_en_det;
  wire seq_hold;
  wire seq_restart;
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
  wire [`ARX_ERRSUM_W-1:0] slicer_err_sum;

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
      .err_sum          (slicer_err_sum),
      .cfg_sigdet_min   (`ARX_SEQ_SIGDET_MIN_RST),
      .cfg_cal_min      (`ARX_SEQ_CAL_MIN_RST),
      .cfg_adapt_min    (`ARX_SEQ_ADAPT_MIN_RST),
      .cfg_det_min      (`ARX_SEQ_DET_MIN_RST),
      .cfg_timeout_cal  (`ARX_SEQ_TIMEOUT_CAL_RST),
      .cfg_timeout_facq (`ARX_SEQ_TIMEOUT_FACQ_RST),
      .cfg_timeout_plock(`ARX_SEQ_TIMEOUT_PLOCK_RST),
      .cfg_timeout_adapt(`ARX_SEQ_TIMEOUT_ADAPT_RST),
      .cfg_timeout_det  (`ARX_SEQ_TIMEOUT_DET_RST),
      .cfg_lock_win     (`ARX_SEQ_LOCK_WIN_RST),
      .cfg_lock_thr     (`ARX_SEQ_LOCK_THR_RST),
      .cfg_unlock_thr   (`ARX_SEQ_UNLOCK_THR_RST),
      .cfg_ted_thr      (`ARX_SEQ_TED_THR_RST),
      .m_state          (seq_state),
      .en_cal           (seq_en_cal),
      .en_cdr           (seq_en_cdr),
      .cdr_track        (seq_cdr_track),
      .en_adapt         (seq_en_adapt),
      .en_det           (seq_en_det),
      .hold             (seq_hold),
      .restart          (seq_restart),
      .link_up          (seq_link_up),
      .lock_loss        (seq_lock_loss),
      .timeout_count    (seq_timeout_count),
      .relock_count     (seq_relock_count),
      .en_skew          (seq_en_skew),
      .adapt_track      (seq_adapt_track)
  );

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
      .m_data     (ingress_data),
      .m_valid    (ingress_valid),
      .m_sat      (ingress_sat),
      .m_sat_count(ingress_sat_count)
  );

  // shared table stage
  //
  // A commit reaches the equalizer and the table stage only while the table is ready, so that
  // neither takes a commit the other refuses.
  wire adapt_commit;
  wire table_version;
  wire table_ready;
  wire [`ARX_BANKS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] table_level;
  wire [`ARX_BANKS*`ARX_LEVELS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] table_expected;
  wire [`ARX_BANKS*`ARX_LEVELS*(`ARX_LEVELS-1)*`ARX_THRESH_W-1:0] table_threshold;

  assign adapt_commit = adapt_request & table_ready;

  arx_table u_table (
      .clk        (rx_clk),
      .rst_n      (rx_rst_sync_n),
      .level      (adapt_level),
      .rho        (adapt_rho),
      .commit     (adapt_commit),
      .m_version  (table_version),
      .m_ready    (table_ready),
      .m_level    (table_level),
      .m_expected (table_expected),
      .m_threshold(table_threshold)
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
  wire slicer_version;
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

  // adaptation, settings at their reset values until the register file exists
  //
  // Adaptation runs before data valid, when the pipeline valid flag is still low, so every word is
  // offered to it and the sequencer's en_adapt decides which are taken.
  wire [`ARX_TAPS*`ARX_COEF_W-1:0] adapt_force_coef;
  wire [`ARX_LEVELS*`ARX_LEVEL_W-1:0] adapt_force_level;
  wire adapt_frozen;
  wire adapt_blind;
  wire [`ARX_EVENT_W-1:0] adapt_discard_count;

  assign adapt_force_coef = {
    {(`ARX_TAPS - `ARX_MAIN_TAP - 1) * `ARX_COEF_W{1'b0}},
    `ARX_COEF_MAIN_RST,
    {`ARX_MAIN_TAP * `ARX_COEF_W{1'b0}}
  };
  assign adapt_force_level = {`ARX_LEVEL3_RST, `ARX_LEVEL2_RST, `ARX_LEVEL1_RST, `ARX_LEVEL0_RST};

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
      .cfg_main           (`ARX_COEF_MAIN_RST),
      .cfg_pre_min        (`ARX_PRE_MIN_RST),
      .cfg_pre_max        (`ARX_PRE_MAX_RST),
      .cfg_post_min       (`ARX_POST_MIN_RST),
      .cfg_post_max       (`ARX_POST_MAX_RST),
      .cfg_rho_max        (`ARX_RHO_MAX_RST),
      .cfg_tap_shift_acq  (`ARX_TAP_SHIFT_ACQ_RST),
      .cfg_tap_shift_trk  (`ARX_TAP_SHIFT_TRK_RST),
      .cfg_level_shift_acq(`ARX_LEVEL_SHIFT_ACQ_RST),
      .cfg_level_shift_trk(`ARX_LEVEL_SHIFT_TRK_RST),
      .cfg_rho_shift_acq  (`ARX_RHO_SHIFT_ACQ_RST),
      .cfg_rho_shift_trk  (`ARX_RHO_SHIFT_TRK_RST),
      .cfg_blind_shift    (`ARX_BLIND_SHIFT_RST),
      .cfg_blind_windows  (`ARX_BLIND_WINDOWS_RST),
      .cfg_window         (`ARX_ADAPT_WINDOW_RST),
      .cfg_level_min      (`ARX_ADAPT_LEVEL_MIN_RST),
      .cfg_sat_max        (`ARX_ADAPT_SAT_MAX_RST),
      .cfg_freeze         (3'b000),
      .cfg_force          (3'b000),
      .cfg_force_coef     (adapt_force_coef),
      .cfg_force_level    (adapt_force_level),
      .cfg_force_rho      (`ARX_RHO_RST),
      .m_coef             (adapt_coef),
      .m_level            (adapt_level),
      .m_rho              (adapt_rho),
      .m_commit           (adapt_request),
      .m_frozen           (adapt_frozen),
      .m_blind            (adapt_blind),
      .m_discard_count    (adapt_discard_count)
  );

  // clock recovery
  wire [`ARX_SLICES*`ARX_SLICE_TED_W-1:0] cdr_slice_ted;
  wire [`ARX_FREQ_W-1:0] cdr_freq;

  arx_cdr #(
      .LANES(LANES)
  ) u_cdr (
      .clk          (rx_clk),
      .rst_n        (rx_rst_sync_n),
      .s_dec        (slicer_dec),
      .s_err        (slicer_err),
      .s_trans      (slicer_trans),
      .s_err_sum    (slicer_err_sum),
      .enable       (seq_en_cdr & ~seq_hold),
      .track        (seq_cdr_track),
      .restart      (seq_restart),
      .cfg_kp_acq   (`ARX_CDR_KP_ACQ_RST),
      .cfg_ki_acq   (`ARX_CDR_KI_ACQ_RST),
      .cfg_kp_trk   (`ARX_CDR_KP_TRK_RST),
      .cfg_ki_trk   (`ARX_CDR_KI_TRK_RST),
      .cfg_kf_acq   (`ARX_CDR_KF_ACQ_RST),
      .cfg_min_trans(`ARX_CDR_MIN_TRANS_RST),
      .cfg_flock_win(`ARX_CDR_FLOCK_WIN_RST),
      .cfg_flock_thr(`ARX_CDR_FLOCK_THR_RST),
      .m_pi_code    (m_pi_code),
      .m_slice_ted  (cdr_slice_ted),
      .m_ted        (cdr_ted),
      .m_freq       (cdr_freq),
      .m_freq_lock  (cdr_freq_lock),
      .m_ted_update (cdr_ted_update)
  );

  // timing correction and final decisions
  wire [Y_BITS-1:0] retime_y;
  wire retime_valid;
  wire retime_version;
  wire [SYM_BITS-1:0] final_dec;
  wire [ERR_BITS-1:0] final_err;
  wire final_valid;
  wire final_version;
  wire [`ARX_COUNT_W-1:0] final_trans;
  wire [`ARX_ERRSUM_W-1:0] final_err_sum;

  arx_retime #(
      .LANES(LANES)
  ) u_retime (
      .clk      (rx_clk),
      .rst_n    (rx_rst_sync_n),
      .s_data   (ffe_y),
      .s_valid  (ffe_valid),
      .s_version(ffe_version),
      .s_dec    (slicer_dec),
      .s_ted    (cdr_ted),
      .level    (table_level),
      .enable   (cfg_retime_enable),
      .cfg_gain (cfg_retime_gain),
      .cfg_shift(cfg_retime_shift),
      .m_data   (retime_y),
      .m_valid  (retime_valid),
      .m_version(retime_version)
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
      .clk              (rx_clk),
      .rst_n            (rx_rst_sync_n),
      .s_data           (ingress_data),
      .s_sat_count      (ingress_sat_count),
      .s_slice_ted      (cdr_slice_ted),
      .enable           (seq_en_cal),
      .skew_enable      (seq_en_skew),
      .hold             (seq_hold),
      .restart          (seq_restart),
      .cfg_window       (`ARX_TICAL_WINDOW_RST),
      .cfg_level_min    (`ARX_TICAL_LEVEL_MIN_RST),
      .cfg_sat_max      (`ARX_TICAL_SAT_MAX_RST),
      .cfg_target_mag   (`ARX_TICAL_TARGET_MAG_RST),
      .cfg_offset_shift (`ARX_TICAL_OFFSET_SHIFT_RST),
      .cfg_gain_shift   (`ARX_TICAL_GAIN_SHIFT_RST),
      .cfg_settle_step  (`ARX_TICAL_SETTLE_STEP_RST),
      .cfg_skew_interval(`ARX_TICAL_SKEW_INTERVAL_RST),
      .cfg_skew_shift   (`ARX_TICAL_SKEW_SHIFT_RST),
      .cfg_freeze       (2'b00),
      .m_offset         (ingress_offset),
      .m_gain           (ingress_gain),
      .m_skew_trim      (m_skew_trim),
      .m_cal_done       (tical_cal_done),
      .m_discard_count  (tical_discard_count)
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
      .s_version         (retime_version),
      .s_valid           (retime_valid),
      .s_dec             (final_dec),
      .s_err             (final_err),
      .expected          (table_expected),
      .enable            (seq_en_det & cfg_det_enable),
      .cfg_rel_thr       (cfg_rel_thr),
      .cfg_slicer_rel_thr(cfg_slicer_rel_thr),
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

  // outputs of units not built yet
  assign irq = 1'b0;

  // every access is refused until the register file exists, and none is taken during reset
  assign s_apb_pready = p_rst_sync_n;
  assign s_apb_pslverr = 1'b1;
  assign s_apb_prdata = 32'd0;

  // nets kept for the units that will consume them
  wire unused_ok;

  assign unused_ok = &{1'b0,
                       s_apb_psel,
                       s_apb_penable,
                       s_apb_pwrite,
                       s_apb_paddr,
                       s_apb_pwdata,
                       s_apb_pstrb,
                       s_apb_pprot,
                       seq_lock_loss,
                       tical_discard_count,
                       adapt_frozen,
                       adapt_blind,
                       adapt_discard_count,
                       seq_timeout_count,
                       seq_relock_count,
                       ingress_sat,
                       coef_active,
                       table_version,
                       slicer_version,
                       cdr_ted,
                       cdr_freq,
                       slicer_valid,
                       final_version,
                       final_valid,
                       mlse_disagree,
                       final_trans,
                       final_err_sum,
                       seq_state};

endmodule
