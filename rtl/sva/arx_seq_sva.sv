`include "arx_defs.vh"

module arx_seq_sva #(
    parameter int LANES    = 144,
    parameter int WINDOW_W = 15
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    sig_det,
    input logic [`ARX_STATE_W-1:0] state,
    input logic                    en_cal,
    input logic                    en_cdr,
    input logic                    cdr_track,
    input logic                    en_skew,
    input logic                    en_adapt,
    input logic                    adapt_track,
    input logic                    en_det,
    input logic                    hold,
    input logic                    restart,
    input logic                    link_up,
    input logic                    lock_loss,
    input logic                    phase_found,
    input logic                    error_low,
    input logic                    adapt_blind,
    input logic                    hold_ready,
    input logic [`ARX_TIMER_W-1:0] cfg_sigdet_min,
    input logic [`ARX_TIMER_W-1:0] cfg_timeout_cal,
    input logic [`ARX_TIMER_W-1:0] cfg_timeout_facq,
    input logic [`ARX_TIMER_W-1:0] cfg_timeout_plock,
    input logic [`ARX_TIMER_W-1:0] cfg_timeout_adapt,
    input logic [`ARX_TIMER_W-1:0] cfg_timeout_det,
    input logic [`ARX_EVENT_W-1:0] timeout_count,
    input logic [`ARX_EVENT_W-1:0] relock_count,
    input logic [`ARX_BANKS*`ARX_OUTER_W-1:0] outer,
    input logic version_next,
    input logic [`ARX_ERRSUM_W-1:0] err_sum,
    input logic [`ARX_TED_W-1:0] ted,
    input logic [3:0] cfg_lock_win,
    input logic [`ARX_ERRSUM_W-1:0] cfg_lock_thr,
    input logic [`ARX_ERRSUM_W-1:0] cfg_unlock_thr,
    input logic [`ARX_ERRSUM_W-1:0] cfg_ted_thr,
    input logic [`ARX_ERRSUM_W+`ARX_OUTER_W-`ARX_RELATIVE_FRAC-1:0] lock_thr,
    input logic [`ARX_ERRSUM_W+`ARX_OUTER_W-`ARX_RELATIVE_FRAC-1:0] unlock_thr,
    input logic [`ARX_ERRSUM_W+`ARX_OUTER_W-`ARX_RELATIVE_FRAC-1:0] ted_thr,
    input logic window_end,
    input logic stage_change,
    input logic window_ready,
    input logic result_ready,
    input logic error_high,
    input logic ted_steady,
    input logic window_updated,
    input logic [`ARX_ERRSUM_W+`ARX_OUTER_W-`ARX_RELATIVE_FRAC+WINDOW_W-1:0] lock_thr_sum,
    input logic [`ARX_ERRSUM_W+`ARX_OUTER_W-`ARX_RELATIVE_FRAC+WINDOW_W-1:0] unlock_thr_sum,
    input logic [`ARX_ERRSUM_W+`ARX_OUTER_W-`ARX_RELATIVE_FRAC+WINDOW_W-1:0] ted_thr_sum
);

  localparam int TIMER_W = `ARX_TIMER_W;

  // history kept by the checker so that the formal forms need no $past
  // the two flags start cleared at time zero because they describe the checker, not the design
  /* verilator lint_off PROCASSINIT */
  logic                    started_reg = 1'b0;
  logic                    reset_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                    prev_rst_n_reg;
  logic                    prev_sig_det_reg;
  logic [`ARX_STATE_W-1:0] prev_state_reg;
  logic [`ARX_EVENT_W-1:0] prev_timeout_count_reg;
  logic [`ARX_EVENT_W-1:0] prev_relock_count_reg;
  logic                    prev_phase_found_reg;
  logic                    prev_error_low_reg;
  logic                    prev_adapt_blind_reg;
  logic                    prev_hold_ready_reg;
  logic                    prev_en_adapt_reg;
  logic                    prev_restart_reg;
  logic [   6*TIMER_W-1:0] prev_limits_reg;
  logic [       TIMER_W:0] stay_reg;
  logic                    changed_reg;
  logic                    gap_reg;

  logic [   6*TIMER_W-1:0] limits;
  logic                    checked;
  logic                    entry;
  logic [       TIMER_W:0] stay;
  logic                    changed;
  logic                    gap;
  logic                    timed;
  logic [     TIMER_W-1:0] timeout;
  logic [       TIMER_W:0] bound;

  assign limits = {
    cfg_sigdet_min,
    cfg_timeout_det,
    cfg_timeout_adapt,
    cfg_timeout_plock,
    cfg_timeout_facq,
    cfg_timeout_cal
  };
  assign checked = reset_seen_reg && prev_rst_n_reg;

  // cycles since the current stage was entered, a timeout re-entering calibration included
  assign entry = state != prev_state_reg || restart || !prev_rst_n_reg;
  assign stay = entry ? '0 : (&stay_reg ? stay_reg : stay_reg + 1'b1);
  assign changed = !entry && (changed_reg || limits != prev_limits_reg);

  // sig_det low in an earlier cycle of the stage
  assign gap = !entry && (gap_reg || !prev_sig_det_reg);

  always_comb begin
    timed   = 1'b1;
    timeout = cfg_timeout_cal;
    case (state)
      `ARX_ST_SIGDET: begin
        timed   = !gap;
        timeout = cfg_sigdet_min;
      end
      `ARX_ST_CAL:   timeout = cfg_timeout_cal;
      `ARX_ST_FACQ:  timeout = cfg_timeout_facq;
      `ARX_ST_PLOCK: timeout = cfg_timeout_plock;
      `ARX_ST_ADAPT: timeout = cfg_timeout_adapt;
      `ARX_ST_DET:   timeout = cfg_timeout_det;
      default:       timed = 1'b0;
    endcase
  end

  // a limit of 0 still gives the stage its first cycle
  assign bound = timeout == '0 ? (TIMER_W + 1)'(1) : {1'b0, timeout};

  always_ff @(posedge clk) begin
    started_reg            <= 1'b1;
    prev_rst_n_reg         <= rst_n;
    prev_sig_det_reg       <= sig_det;
    prev_state_reg         <= state;
    prev_timeout_count_reg <= timeout_count;
    prev_relock_count_reg  <= relock_count;
    prev_phase_found_reg   <= phase_found;
    prev_error_low_reg     <= error_low;
    prev_adapt_blind_reg   <= adapt_blind;
    prev_hold_ready_reg    <= hold_ready;
    prev_en_adapt_reg      <= en_adapt;
    prev_restart_reg       <= restart;
    prev_limits_reg        <= limits;
    stay_reg               <= stay;
    changed_reg            <= changed;
    gap_reg                <= gap;
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
  end

  // legal stage moves
  logic forward;
  logic back_to_cal;
  logic back_to_facq;
  logic back_to_sigdet;
  logic move_ok;
  logic enables_ok;
  logic progress_ok;
  logic timeout_counted;
  logic relock_counted;
  logic plock_exit_ok;
  logic adapt_exit_ok;
  logic adapt_entry_ok;
  logic restart_kept;

  assign forward = prev_state_reg < `ARX_ST_VALID && state == prev_state_reg + 1'b1;
  assign back_to_cal = restart && state == `ARX_ST_CAL && prev_state_reg >= `ARX_ST_CAL &&
      prev_state_reg <= `ARX_ST_DET;
  assign back_to_facq = lock_loss && state == `ARX_ST_FACQ && prev_state_reg == `ARX_ST_VALID;
  assign back_to_sigdet = !prev_sig_det_reg && state == `ARX_ST_SIGDET;
  assign move_ok = state <= `ARX_ST_VALID && (((state == prev_state_reg) && !restart) ||
      forward || back_to_cal || back_to_facq || back_to_sigdet);

  assign enables_ok = en_cal == (state >= `ARX_ST_CAL) && en_cdr == (state >= `ARX_ST_FACQ) &&
      cdr_track == (state >= `ARX_ST_PLOCK) && en_adapt == (state >= `ARX_ST_ADAPT) &&
      en_det == (state >= `ARX_ST_DET) && link_up == (state == `ARX_ST_VALID) &&
      en_skew == (state >= `ARX_ST_PLOCK) && adapt_track == (state >= `ARX_ST_DET);

  // phase lock is left forward only on a steady detector window, adaptation only on a low error
  // with the blind phase over and the clock loop's held rate ready
  assign plock_exit_ok = !(prev_state_reg == `ARX_ST_PLOCK && state == `ARX_ST_ADAPT) ||
      prev_phase_found_reg;
  assign adapt_exit_ok = !(prev_state_reg == `ARX_ST_ADAPT && state == `ARX_ST_DET) ||
      (prev_error_low_reg && !prev_adapt_blind_reg && prev_hold_ready_reg);

  // adaptation starts only where a steady window leaves phase lock
  assign adapt_entry_ok = !en_adapt || prev_en_adapt_reg ||
      (prev_state_reg == `ARX_ST_PLOCK && prev_phase_found_reg);

  // The cycle of a restart moves no stage forward, because cal_done still holds the calibration
  // before and is cleared only at the edge that ends it. Frequency acquisition therefore starts two
  // cycles after the restart or later, when the restart has cleared freq_lock too.
  assign restart_kept = !prev_restart_reg || !forward;

  assign progress_ok = !timed || changed || stay < bound;

  assign timeout_counted = !restart || timeout_count == prev_timeout_count_reg + 1'b1 ||
      &timeout_count;
  assign relock_counted = !lock_loss || relock_count == prev_relock_count_reg + 1'b1 ||
      &relock_count;

`ifdef FORMAL
  // one-expression forms for the proof tools
  stage_order :
  assert property (@(posedge clk) !checked || move_ok);

  stage_enables :
  assert property (@(posedge clk) !reset_seen_reg || enables_ok);

  adapt_late :
  assert property (@(posedge clk) !en_adapt || state >= `ARX_ST_ADAPT);

  link_only_valid :
  assert property (@(posedge clk) !link_up || state == `ARX_ST_VALID);

  signal_loss_drops :
  assert property (@(posedge clk) !checked || prev_sig_det_reg || (hold && !link_up && !en_cal));

  hold_follows :
  assert property (@(posedge clk) !checked || !prev_sig_det_reg || !hold);

  stage_progress :
  assert property (@(posedge clk) !checked || progress_ok);

  timeouts_counted :
  assert property (@(posedge clk) !checked || timeout_counted);

  relocks_counted :
  assert property (@(posedge clk) !checked || relock_counted);

  phase_lock_exit :
  assert property (@(posedge clk) !checked || plock_exit_ok);

  adapt_exit :
  assert property (@(posedge clk) !checked || adapt_exit_ok);

  adapt_entry :
  assert property (@(posedge clk) !checked || adapt_entry_ok);

  restart_stage_kept :
  assert property (@(posedge clk) !checked || restart_kept);

  reset_state :
  assert property (@(posedge clk)
      !started_reg || prev_rst_n_reg || (state == `ARX_ST_SIGDET && timeout_count == '0));
`else
  // concurrent forms
  stage_order :
  assert property (@(posedge clk) checked |-> move_ok);

  stage_enables :
  assert property (@(posedge clk) reset_seen_reg |-> enables_ok);

  adapt_late :
  assert property (@(posedge clk) en_adapt |-> state >= `ARX_ST_ADAPT);

  link_only_valid :
  assert property (@(posedge clk) link_up |-> state == `ARX_ST_VALID);

  signal_loss_drops :
  assert property (@(posedge clk) checked && !prev_sig_det_reg |-> hold && !link_up && !en_cal);

  hold_follows :
  assert property (@(posedge clk) checked && prev_sig_det_reg |-> !hold);

  phase_lock_exit :
  assert property (@(posedge clk) checked |-> plock_exit_ok);

  adapt_exit :
  assert property (@(posedge clk) checked |-> adapt_exit_ok);

  adapt_entry :
  assert property (@(posedge clk) checked |-> adapt_entry_ok);

  restart_stage_kept :
  assert property (@(posedge clk) checked |-> restart_kept);

  stage_progress :
  assert property (@(posedge clk) checked |-> progress_ok);

  timeouts_counted :
  assert property (@(posedge clk) checked && restart |-> timeout_counted);

  relocks_counted :
  assert property (@(posedge clk) checked && lock_loss |-> relock_counted && !$past(lock_loss));

  reset_state :
  assert property (@(posedge clk) started_reg && !prev_rst_n_reg |->
      state == `ARX_ST_SIGDET && hold && !restart && !lock_loss && timeout_count == '0 &&
      relock_count == '0);

  state_known :
  assert property (@(posedge clk) reset_seen_reg |-> !$isunknown(state) && !$isunknown(link_up));

  // The threshold inputs carry the setting in force after the edge, and version_next names the
  // bank of the word on err_sum and ted in the next cycle. Each product therefore changes at the
  // edge that commits its field and belongs to the word that enters the window after that edge.
  localparam int OUTER_W = `ARX_OUTER_W;
  localparam int PRODUCT_W = `ARX_ERRSUM_W + OUTER_W;

  /* verilator lint_off PROCASSINIT */
  logic                         thr_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  // the fraction bits of the products are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        PRODUCT_W-1:0] lock_product_reg;
  logic [        PRODUCT_W-1:0] unlock_product_reg;
  logic [        PRODUCT_W-1:0] ted_product_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [          OUTER_W-1:0] word_outer;

  assign word_outer = outer[version_next*OUTER_W+:OUTER_W];

  always_ff @(posedge clk) begin
    thr_seen_reg       <= started_reg;
    lock_product_reg   <= PRODUCT_W'(cfg_lock_thr) * PRODUCT_W'(word_outer);
    unlock_product_reg <= PRODUCT_W'(cfg_unlock_thr) * PRODUCT_W'(word_outer);
    ted_product_reg    <= PRODUCT_W'(cfg_ted_thr) * PRODUCT_W'(word_outer);
  end

  // window sums of the words and of their own thresholds, on the design's window bounds
  localparam int THR_W = PRODUCT_W - `ARX_RELATIVE_FRAC;
  localparam int ERROR_SUM_W = `ARX_ERRSUM_W + WINDOW_W;
  localparam int TED_SUM_W = `ARX_TED_W + WINDOW_W;
  localparam int THR_SUM_W = THR_W + WINDOW_W;
  localparam int MEAN_FRAC = 4;

  logic        [ERROR_SUM_W-1:0] error_acc_reg;
  logic signed [  TED_SUM_W-1:0] ted_acc_reg;
  logic        [  THR_SUM_W-1:0] lock_acc_reg;
  logic        [  THR_SUM_W-1:0] unlock_acc_reg;
  logic        [  THR_SUM_W-1:0] ted_thr_acc_reg;
  logic        [ERROR_SUM_W-1:0] error_done_reg;
  logic signed [  TED_SUM_W-1:0] ted_done_reg;
  logic        [  THR_SUM_W-1:0] lock_done_reg;
  logic        [  THR_SUM_W-1:0] unlock_done_reg;
  logic        [  THR_SUM_W-1:0] ted_thr_done_reg;
  logic                          low_expected_reg;
  logic                          high_expected_reg;
  logic                          inside_expected_reg;

  logic        [ERROR_SUM_W-1:0] error_total;
  logic signed [  TED_SUM_W-1:0] ted_total;
  logic        [  THR_SUM_W-1:0] lock_total;
  logic        [  THR_SUM_W-1:0] unlock_total;
  logic        [  THR_SUM_W-1:0] ted_thr_total;

  assign error_total = error_acc_reg + ERROR_SUM_W'(err_sum);
  assign ted_total = ted_acc_reg + TED_SUM_W'($signed(ted));
  assign lock_total = lock_acc_reg + THR_SUM_W'(lock_product_reg[PRODUCT_W-1:`ARX_RELATIVE_FRAC]);
  assign unlock_total =
      unlock_acc_reg + THR_SUM_W'(unlock_product_reg[PRODUCT_W-1:`ARX_RELATIVE_FRAC]);
  assign ted_thr_total =
      ted_thr_acc_reg + THR_SUM_W'(ted_product_reg[PRODUCT_W-1:`ARX_RELATIVE_FRAC]);

  always_ff @(posedge clk) begin
    if (!rst_n || stage_change || window_end) begin
      error_acc_reg   <= '0;
      ted_acc_reg     <= '0;
      lock_acc_reg    <= '0;
      unlock_acc_reg  <= '0;
      ted_thr_acc_reg <= '0;
    end else begin
      error_acc_reg   <= error_total;
      ted_acc_reg     <= ted_total;
      lock_acc_reg    <= lock_total;
      unlock_acc_reg  <= unlock_total;
      ted_thr_acc_reg <= ted_thr_total;
    end
    if (window_end) begin
      error_done_reg   <= error_total;
      ted_done_reg     <= ted_total;
      lock_done_reg    <= lock_total;
      unlock_done_reg  <= unlock_total;
      ted_thr_done_reg <= ted_thr_total;
    end
  end

  // The sums are compared without a divide. The detector's lower bound lies one window length
  // above the negated limit, as for a window mean rounded down.
  longint error_scaled;
  longint ted_scaled;
  longint ted_limit;

  assign error_scaled = longint'(error_done_reg) <<< MEAN_FRAC;
  assign ted_scaled = longint'(ted_done_reg) <<< MEAN_FRAC;
  assign ted_limit = longint'(LANES) * longint'(ted_thr_done_reg);

  always_ff @(posedge clk) begin
    low_expected_reg    <= error_scaled < longint'(LANES) * longint'(lock_done_reg);
    high_expected_reg   <= error_scaled >= longint'(LANES) * longint'(unlock_done_reg);
    inside_expected_reg <= ted_scaled < ted_limit &&
        ted_scaled >= (longint'(1) << cfg_lock_win) - ted_limit;
  end

  logic thresholds_ok;
  logic limits_ok;
  logic results_ok;

  assign thresholds_ok = lock_thr == lock_product_reg[PRODUCT_W-1:`ARX_RELATIVE_FRAC] &&
      unlock_thr == unlock_product_reg[PRODUCT_W-1:`ARX_RELATIVE_FRAC] &&
      ted_thr == ted_product_reg[PRODUCT_W-1:`ARX_RELATIVE_FRAC];
  assign limits_ok = lock_thr_sum == lock_done_reg && unlock_thr_sum == unlock_done_reg &&
      ted_thr_sum == ted_thr_done_reg;
  assign results_ok = error_low == low_expected_reg && error_high == high_expected_reg &&
      ted_steady == (window_updated && inside_expected_reg);

  thresholds_apply_with_set :
  assert property (@(posedge clk) thr_seen_reg |-> thresholds_ok);

  window_limits :
  assert property (@(posedge clk) reset_seen_reg && window_ready |-> limits_ok);

  window_results :
  assert property (@(posedge clk) reset_seen_reg && result_ready |-> results_ok);
`endif

endmodule

bind arx_seq arx_seq_sva #(
    .LANES   (LANES),
    .WINDOW_W(WINDOW_W)
) u_arx_seq_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .sig_det          (sig_det),
    .state            (state_reg),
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
    .phase_found      (phase_found),
    .error_low        (below_lock_reg),
    .adapt_blind      (adapt_blind),
    .hold_ready       (hold_ready),
    .cfg_sigdet_min   (cfg_sigdet_min),
    .cfg_timeout_cal  (cfg_timeout_cal),
    .cfg_timeout_facq (cfg_timeout_facq),
    .cfg_timeout_plock(cfg_timeout_plock),
    .cfg_timeout_adapt(cfg_timeout_adapt),
    .cfg_timeout_det  (cfg_timeout_det),
    .timeout_count    (timeout_count),
    .relock_count     (relock_count),
    .outer            (outer),
    .version_next     (version_next),
    .err_sum          (err_sum),
    .ted              (ted),
    .cfg_lock_win     (cfg_lock_win),
    .cfg_lock_thr     (cfg_lock_thr),
    .cfg_unlock_thr   (cfg_unlock_thr),
    .cfg_ted_thr      (cfg_ted_thr),
    .lock_thr         (lock_thr_reg),
    .unlock_thr       (unlock_thr_reg),
    .ted_thr          (ted_thr_reg),
    .window_end       (window_end),
    .stage_change     (stage_change),
    .window_ready     (window_ready_reg),
    .result_ready     (result_ready_reg),
    .error_high       (above_unlock_reg),
    .ted_steady       (ted_steady_reg),
    .window_updated   (window_updated_reg),
    .lock_thr_sum     (lock_thr_sum_reg),
    .unlock_thr_sum   (unlock_thr_sum_reg),
    .ted_thr_sum      (ted_thr_sum_reg)
);
