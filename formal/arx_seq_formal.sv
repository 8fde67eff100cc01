`include "arx_defs.vh"

module arx_seq_formal (
    input wire                               clk,
    input wire                               rst_n,
    input wire                               sig_det,
    input wire                               cal_done,
    input wire                               freq_lock,
    input wire [          `ARX_ERRSUM_W-1:0] err_sum,
    input wire [             `ARX_TED_W-1:0] ted,
    input wire                               ted_update,
    input wire                               adapt_blind,
    input wire                               hold_ready,
    input wire [`ARX_BANKS*`ARX_OUTER_W-1:0] outer,
    input wire                               version_next,
    input wire [           `ARX_TIMER_W-1:0] cfg_sigdet_min,
    input wire [           `ARX_TIMER_W-1:0] cfg_cal_min,
    input wire [           `ARX_TIMER_W-1:0] cfg_adapt_min,
    input wire [           `ARX_TIMER_W-1:0] cfg_det_min,
    input wire [           `ARX_TIMER_W-1:0] cfg_timeout_cal,
    input wire [           `ARX_TIMER_W-1:0] cfg_timeout_facq,
    input wire [           `ARX_TIMER_W-1:0] cfg_timeout_plock,
    input wire [           `ARX_TIMER_W-1:0] cfg_timeout_adapt,
    input wire [           `ARX_TIMER_W-1:0] cfg_timeout_det,
    input wire [                        3:0] cfg_lock_win,
    input wire [          `ARX_ERRSUM_W-1:0] cfg_lock_thr,
    input wire [          `ARX_ERRSUM_W-1:0] cfg_unlock_thr,
    input wire [          `ARX_ERRSUM_W-1:0] cfg_ted_thr
);

  wire [`ARX_STATE_W-1:0] m_state;
  wire                    en_cal;
  wire                    en_cdr;
  wire                    cdr_track;
  wire                    en_skew;
  wire                    en_adapt;
  wire                    adapt_track;
  wire                    en_det;
  wire                    hold;
  wire                    restart;
  wire                    link_up;
  wire                    lock_loss;
  wire [`ARX_EVENT_W-1:0] timeout_count;
  wire [`ARX_EVENT_W-1:0] relock_count;

  // short limits keep the stage timers within reach of induction
`ifdef SHORT_LIMITS
  localparam [`ARX_TIMER_W-1:0] LIMIT_MAX = 30;

  always @* begin
    assume (cfg_sigdet_min <= LIMIT_MAX);
    assume (cfg_timeout_cal <= LIMIT_MAX);
    assume (cfg_timeout_facq <= LIMIT_MAX);
    assume (cfg_timeout_plock <= LIMIT_MAX);
    assume (cfg_timeout_adapt <= LIMIT_MAX);
    assume (cfg_timeout_det <= LIMIT_MAX);
  end
`endif

  arx_seq #(
      .LANES(72)
  ) u_seq (
      .clk              (clk),
      .rst_n            (rst_n),
      .sig_det          (sig_det),
      .cal_done         (cal_done),
      .freq_lock        (freq_lock),
      .err_sum          (err_sum),
      .ted              (ted),
      .ted_update       (ted_update),
      .adapt_blind      (adapt_blind),
      .hold_ready       (hold_ready),
      .outer            (outer),
      .version_next     (version_next),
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
      .cfg_lock_thr     (cfg_lock_thr),
      .cfg_unlock_thr   (cfg_unlock_thr),
      .cfg_ted_thr      (cfg_ted_thr),
      .m_state          (m_state),
      .en_cal           (en_cal),
      .en_cdr           (en_cdr),
      .cdr_track        (cdr_track),
      .en_skew          (en_skew),
      .en_adapt         (en_adapt),
      .adapt_track      (adapt_track),
      .en_det           (en_det),
      .hold             (hold),
      .restart          (restart),
      .link_up          (link_up),
      .lock_loss        (lock_loss),
      .timeout_count    (timeout_count),
      .relock_count     (relock_count)
  );

  // stages reached from reset
`ifdef REACH
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @* begin
    assume (rst_n == started_reg);
  end

  always @(posedge clk) begin
    if (started_reg) begin
      cover (en_adapt);
      cover (link_up);
      cover (restart);
      cover (lock_loss);
    end
  end
`endif

endmodule
