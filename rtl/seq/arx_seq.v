`include "arx_defs.vh"

module arx_seq #(
    parameter integer LANES = 144
) (
    input  wire                               clk,
    input  wire                               rst_n,
    input  wire                               sig_det,
    input  wire                               cal_done,
    input  wire                               freq_lock,
    input  wire [          `ARX_ERRSUM_W-1:0] err_sum,
    input  wire [             `ARX_TED_W-1:0] ted,
    input  wire                               ted_update,
    input  wire                               adapt_blind,
    input  wire                               hold_ready,
    input  wire [`ARX_BANKS*`ARX_OUTER_W-1:0] outer,
    input  wire                               version_next,
    input  wire [           `ARX_TIMER_W-1:0] cfg_sigdet_min,
    input  wire [           `ARX_TIMER_W-1:0] cfg_cal_min,
    input  wire [           `ARX_TIMER_W-1:0] cfg_adapt_min,
    input  wire [           `ARX_TIMER_W-1:0] cfg_det_min,
    input  wire [           `ARX_TIMER_W-1:0] cfg_timeout_cal,
    input  wire [           `ARX_TIMER_W-1:0] cfg_timeout_facq,
    input  wire [           `ARX_TIMER_W-1:0] cfg_timeout_plock,
    input  wire [           `ARX_TIMER_W-1:0] cfg_timeout_adapt,
    input  wire [           `ARX_TIMER_W-1:0] cfg_timeout_det,
    input  wire [                        3:0] cfg_lock_win,
    input  wire [          `ARX_ERRSUM_W-1:0] cfg_lock_thr,
    input  wire [          `ARX_ERRSUM_W-1:0] cfg_unlock_thr,
    input  wire [          `ARX_ERRSUM_W-1:0] cfg_ted_thr,
    output wire [           `ARX_STATE_W-1:0] m_state,
    output wire                               en_cal,
    output wire                               en_cdr,
    output wire                               cdr_track,
    output wire                               en_skew,
    output wire                               en_adapt,
    output wire                               adapt_track,
    output wire                               en_det,
    output wire                               hold,
    output wire                               restart,
    output wire                               restart_next,
    output wire                               link_up,
    output wire                               lock_loss,
    output wire [           `ARX_EVENT_W-1:0] timeout_count,
    output wire [           `ARX_EVENT_W-1:0] relock_count
);

  localparam integer STATE_W = `ARX_STATE_W;
  localparam integer TIMER_W = `ARX_TIMER_W;
  localparam integer EVENT_W = `ARX_EVENT_W;
  localparam integer ERRSUM_W = `ARX_ERRSUM_W;
  localparam integer TED_W = `ARX_TED_W;
  localparam integer WINDOW_W = 15;
  localparam integer WINDOW_SUM_W = ERRSUM_W + WINDOW_W;
  localparam integer MEAN_FRAC = 4;
  localparam integer SCALED_W = WINDOW_SUM_W + MEAN_FRAC;
  localparam integer LANES_W = 10;
  localparam integer TED_SUM_W = TED_W + WINDOW_W;
  localparam integer TED_SCALED_W = TED_SUM_W + MEAN_FRAC;
  localparam integer OUTER_W = `ARX_OUTER_W;
  localparam integer RELATIVE_FRAC = `ARX_RELATIVE_FRAC;
  localparam integer PRODUCT_W = ERRSUM_W + OUTER_W;
  localparam integer THR_W = PRODUCT_W - RELATIVE_FRAC;
  localparam integer THR_SUM_W = THR_W + WINDOW_W;
  localparam integer LIMIT_W = THR_SUM_W + LANES_W;
  localparam integer TED_LIMIT_W = LIMIT_W + 1;

  reg  [     STATE_W-1:0] state_reg;
  reg  [     STATE_W-1:0] state_next;
  reg  [     TIMER_W-1:0] timer_reg;
  reg  [     TIMER_W-1:0] timer_next;
  reg                     hold_reg;
  reg                     restart_reg;
  reg                     lock_loss_reg;
  reg  [     EVENT_W-1:0] timeout_count_reg;
  reg  [     EVENT_W-1:0] relock_count_reg;

  reg  [    WINDOW_W-1:0] window_timer_reg;
  reg  [WINDOW_SUM_W-1:0] window_acc_reg;
  reg  [WINDOW_SUM_W-1:0] window_sum_reg;
  reg  [   THR_SUM_W-1:0] lock_thr_acc_reg;
  reg  [   THR_SUM_W-1:0] lock_thr_sum_reg;
  reg  [   THR_SUM_W-1:0] unlock_thr_acc_reg;
  reg  [   THR_SUM_W-1:0] unlock_thr_sum_reg;
  reg  [   THR_SUM_W-1:0] ted_thr_acc_reg;
  reg  [   THR_SUM_W-1:0] ted_thr_sum_reg;
  reg                     window_ready_reg;
  reg                     result_ready_reg;
  reg                     below_lock_reg;
  reg                     above_unlock_reg;
  reg  [   TED_SUM_W-1:0] ted_acc_reg;
  reg  [   TED_SUM_W-1:0] ted_sum_reg;
  reg                     ted_all_update_reg;
  reg                     ted_window_update_reg;
  reg                     ted_steady_reg;
  reg                     window_updated_reg;

  reg                     done;
  reg                     timed;
  reg  [     TIMER_W-1:0] timeout_limit;

  // stage timer, counting the current cycle
  wire [       TIMER_W:0] elapsed = {1'b0, timer_reg} + 1'b1;

  wire                    phase_found = result_ready_reg && ted_steady_reg;
  wire                    lock_lost = result_ready_reg && above_unlock_reg && window_updated_reg;

  always @(*) begin
    done = 1'b0;
    timed = 1'b1;
    timeout_limit = cfg_timeout_cal;
    case (state_reg)
      `ARX_ST_SIGDET: begin
        done  = sig_det && elapsed >= {1'b0, cfg_sigdet_min};
        timed = 1'b0;
      end
      `ARX_ST_CAL: begin
        // In the restart cycle cal_done still holds the result of the calibration before, which
        // the restart clears only at the edge that ends this cycle. The restart clears freq_lock
        // at the same edge, and this gate keeps frequency acquisition, which reads it, from
        // starting before the second cycle after the restart.
        done = cal_done && !restart_reg && elapsed >= {1'b0, cfg_cal_min};
        timeout_limit = cfg_timeout_cal;
      end
      `ARX_ST_FACQ: begin
        done = freq_lock;
        timeout_limit = cfg_timeout_facq;
      end
      `ARX_ST_PLOCK: begin
        done = phase_found;
        timeout_limit = cfg_timeout_plock;
      end
      `ARX_ST_ADAPT: begin
        done = elapsed >= {1'b0, cfg_adapt_min};
        timeout_limit = cfg_timeout_adapt;
        // The eye is judged by the latest window of the stage. While adaptation is still blind, a
        // single-level run in a mixed window pulls rho, so data valid waits for the end of that
        // phase whatever cfg_adapt_min says. It also waits while the clock loop's held rate is
        // young after a frequency change, because a hold would then advance the phase at a stale
        // rate.
        if (!below_lock_reg || adapt_blind || !hold_ready) begin
          done = 1'b0;
        end
      end
      `ARX_ST_DET: begin
        done = elapsed >= {1'b0, cfg_det_min};
        timeout_limit = cfg_timeout_det;
      end
      default: begin
        timed = 1'b0;
      end
    endcase
  end

  // stage events, signal loss first
  wire signal_loss = !sig_det && state_reg != `ARX_ST_SIGDET;
  wire expired = timed && !done && elapsed >= {1'b0, timeout_limit};
  wire unlock = state_reg == `ARX_ST_VALID && lock_lost;
  wire timeout_event = !signal_loss && expired;
  wire unlock_event = !signal_loss && unlock;
  wire stage_change = signal_loss || done || expired || unlock;
  wire state_known = state_reg <= `ARX_ST_VALID;

  always @(*) begin
    state_next = state_reg;
    if (!state_known || signal_loss) begin
      state_next = `ARX_ST_SIGDET;
    end else if (done) begin
      state_next = state_reg + 1'b1;
    end else if (expired) begin
      state_next = `ARX_ST_CAL;
    end else if (unlock) begin
      state_next = `ARX_ST_FACQ;
    end

    if (stage_change || (state_reg == `ARX_ST_SIGDET && !sig_det)) begin
      timer_next = {TIMER_W{1'b0}};
    end else if (&timer_reg) begin
      timer_next = timer_reg;
    end else begin
      timer_next = elapsed[TIMER_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg         <= `ARX_ST_SIGDET;
      timer_reg         <= {TIMER_W{1'b0}};
      hold_reg          <= 1'b1;
      restart_reg       <= 1'b0;
      lock_loss_reg     <= 1'b0;
      timeout_count_reg <= {EVENT_W{1'b0}};
      relock_count_reg  <= {EVENT_W{1'b0}};
    end else begin
      state_reg     <= state_next;
      timer_reg     <= timer_next;
      hold_reg      <= !sig_det;
      restart_reg   <= timeout_event;
      lock_loss_reg <= unlock_event;
      if (timeout_event && !(&timeout_count_reg)) begin
        timeout_count_reg <= timeout_count_reg + 1'b1;
      end
      if (unlock_event && !(&relock_count_reg)) begin
        relock_count_reg <= relock_count_reg + 1'b1;
      end
    end
  end

  // lock monitor windows, restarted on every stage change
  wire [WINDOW_W-1:0] window_mask =
      ({{(WINDOW_W - 1) {1'b0}}, 1'b1} << cfg_lock_win) - {{(WINDOW_W - 1) {1'b0}}, 1'b1};
  wire window_end = (window_timer_reg & window_mask) == window_mask;
  wire [WINDOW_SUM_W-1:0] window_total =
      window_acc_reg + {{(WINDOW_SUM_W - ERRSUM_W) {1'b0}}, err_sum};

  // applied thresholds, one word ahead
  //
  // version_next names the bank of the word on err_sum and ted in the next cycle, so every word
  // enters the window with thresholds at the scale of its own bank. The threshold inputs carry the
  // setting in force after the coming edge, so that a commit reaches these products at its own
  // edge, with the rest of its set.
  wire [OUTER_W-1:0] word_outer = version_next ? outer[OUTER_W+:OUTER_W] : outer[0+:OUTER_W];

  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] lock_product =
      {{OUTER_W{1'b0}}, cfg_lock_thr} * {{ERRSUM_W{1'b0}}, word_outer};
  wire [PRODUCT_W-1:0] unlock_product =
      {{OUTER_W{1'b0}}, cfg_unlock_thr} * {{ERRSUM_W{1'b0}}, word_outer};
  wire [PRODUCT_W-1:0] ted_product =
      {{OUTER_W{1'b0}}, cfg_ted_thr} * {{ERRSUM_W{1'b0}}, word_outer};
  /* verilator lint_on UNUSEDSIGNAL */
  reg [THR_W-1:0] lock_thr_reg;
  reg [THR_W-1:0] unlock_thr_reg;
  reg [THR_W-1:0] ted_thr_reg;

  always @(posedge clk) begin
    lock_thr_reg   <= lock_product[PRODUCT_W-1:RELATIVE_FRAC];
    unlock_thr_reg <= unlock_product[PRODUCT_W-1:RELATIVE_FRAC];
    ted_thr_reg    <= ted_product[PRODUCT_W-1:RELATIVE_FRAC];
  end

  // threshold sums over the window
  wire [THR_SUM_W-1:0] lock_thr_total =
      lock_thr_acc_reg + {{(THR_SUM_W - THR_W) {1'b0}}, lock_thr_reg};
  wire [THR_SUM_W-1:0] unlock_thr_total =
      unlock_thr_acc_reg + {{(THR_SUM_W - THR_W) {1'b0}}, unlock_thr_reg};
  wire [THR_SUM_W-1:0] ted_thr_total =
      ted_thr_acc_reg + {{(THR_SUM_W - THR_W) {1'b0}}, ted_thr_reg};

  // window sum in 1/16 LSB against the threshold sums, without a divide
  wire [LIMIT_W-1:0] lanes_constant = {{(LIMIT_W - LANES_W) {1'b0}}, LANES[LANES_W-1:0]};
  wire [LIMIT_W-1:0] window_scaled = {
    {(LIMIT_W - SCALED_W) {1'b0}}, window_sum_reg, {MEAN_FRAC{1'b0}}
  };
  wire [LIMIT_W-1:0] lock_limit =
      {{(LIMIT_W - THR_SUM_W) {1'b0}}, lock_thr_sum_reg} * lanes_constant;
  wire [LIMIT_W-1:0] unlock_limit =
      {{(LIMIT_W - THR_SUM_W) {1'b0}}, unlock_thr_sum_reg} * lanes_constant;

  // timing detector sum in 1/16 of its unit, signed
  //
  // The lower bound lies one window length above the negated limit, where a window mean rounded
  // down would put it.
  wire [TED_SUM_W-1:0] ted_wide = {{(TED_SUM_W - TED_W) {ted[TED_W-1]}}, ted};
  wire [TED_SUM_W-1:0] ted_total = ted_acc_reg + ted_wide;
  wire signed [TED_LIMIT_W-1:0] ted_scaled = {
    {(TED_LIMIT_W - TED_SCALED_W) {ted_sum_reg[TED_SUM_W-1]}}, ted_sum_reg, {MEAN_FRAC{1'b0}}
  };
  wire signed [TED_LIMIT_W-1:0] ted_limit = {
    1'b0, {{(LIMIT_W - THR_SUM_W) {1'b0}}, ted_thr_sum_reg} * lanes_constant
  };
  wire signed [TED_LIMIT_W-1:0] window_length = {{(TED_LIMIT_W - 1) {1'b0}}, 1'b1} << cfg_lock_win;
  wire signed [TED_LIMIT_W-1:0] ted_margin = ted_scaled + ted_limit;
  wire ted_inside = ted_scaled < ted_limit && ted_margin >= window_length;

  always @(posedge clk) begin
    if (window_end) begin
      window_sum_reg     <= window_total;
      lock_thr_sum_reg   <= lock_thr_total;
      unlock_thr_sum_reg <= unlock_thr_total;
      ted_thr_sum_reg    <= ted_thr_total;
      ted_sum_reg        <= ted_total;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || stage_change) begin
      window_timer_reg   <= {WINDOW_W{1'b0}};
      window_acc_reg     <= {WINDOW_SUM_W{1'b0}};
      lock_thr_acc_reg   <= {THR_SUM_W{1'b0}};
      unlock_thr_acc_reg <= {THR_SUM_W{1'b0}};
      ted_thr_acc_reg    <= {THR_SUM_W{1'b0}};
      window_ready_reg   <= 1'b0;
      result_ready_reg   <= 1'b0;
      below_lock_reg     <= 1'b0;
      above_unlock_reg   <= 1'b0;
    end else begin
      window_timer_reg   <= window_end ? {WINDOW_W{1'b0}} : window_timer_reg + 1'b1;
      window_acc_reg     <= window_end ? {WINDOW_SUM_W{1'b0}} : window_total;
      lock_thr_acc_reg   <= window_end ? {THR_SUM_W{1'b0}} : lock_thr_total;
      unlock_thr_acc_reg <= window_end ? {THR_SUM_W{1'b0}} : unlock_thr_total;
      ted_thr_acc_reg    <= window_end ? {THR_SUM_W{1'b0}} : ted_thr_total;
      window_ready_reg   <= window_end;
      result_ready_reg   <= window_ready_reg;
      if (window_ready_reg) begin
        below_lock_reg   <= window_scaled < lock_limit;
        above_unlock_reg <= window_scaled >= unlock_limit;
      end
    end
  end

  // timing detector windows, a word without a detector update spoils its window
  //
  // A spoiled window cannot lose the lock either. A single-level run or a saturation burst gives
  // no detector update, and its error sum measures the rails against the targets, not the lock.
  always @(posedge clk) begin
    if (!rst_n || stage_change) begin
      ted_acc_reg           <= {TED_SUM_W{1'b0}};
      ted_all_update_reg    <= 1'b1;
      ted_window_update_reg <= 1'b0;
      ted_steady_reg        <= 1'b0;
      window_updated_reg    <= 1'b0;
    end else begin
      ted_acc_reg        <= window_end ? {TED_SUM_W{1'b0}} : ted_total;
      ted_all_update_reg <= window_end ? 1'b1 : ted_all_update_reg && ted_update;
      if (window_end) begin
        ted_window_update_reg <= ted_all_update_reg && ted_update;
      end
      if (window_ready_reg) begin
        ted_steady_reg     <= ted_window_update_reg && ted_inside;
        window_updated_reg <= ted_window_update_reg;
      end
    end
  end

  assign m_state = state_reg;
  assign en_cal = state_reg >= `ARX_ST_CAL;
  assign en_cdr = state_reg >= `ARX_ST_FACQ;
  assign cdr_track = state_reg >= `ARX_ST_PLOCK;
  assign en_skew = state_reg >= `ARX_ST_PLOCK;
  assign en_adapt = state_reg >= `ARX_ST_ADAPT;
  assign adapt_track = state_reg >= `ARX_ST_DET;
  assign en_det = state_reg >= `ARX_ST_DET;
  assign hold = hold_reg;
  assign restart = restart_reg;
  assign restart_next = rst_n && timeout_event;
  assign link_up = state_reg == `ARX_ST_VALID;
  assign lock_loss = lock_loss_reg;
  assign timeout_count = timeout_count_reg;
  assign relock_count = relock_count_reg;

endmodule
