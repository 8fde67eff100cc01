`include "arx_defs.vh"

module arx_cdr_sva #(
    parameter integer LANES = 144,
    parameter integer BLOCK_COUNT_W = 14,
    parameter integer SLEW_LIMIT = 4,
    parameter integer STEP_W = 4,
    parameter integer DEMAND_W = 10
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             enable,
    input logic                             restart,
    input logic                             track,
    input logic                             update,
    input logic [                     18:0] flock_timer,
    input logic [               STEP_W-1:0] flock_step,
    input logic [             DEMAND_W-1:0] demand,
    input logic [          `ARX_CODE_W-1:0] code,
    input logic [          `ARX_FREQ_W-1:0] freq,
    input logic                             freq_lock,
    input logic [`ARX_CDR_HOLD_SHIFT_W-1:0] cfg_hold_shift,
    input logic                             rate_restart,
    input logic                             block_taken,
    input logic [`ARX_CDR_HOLD_SHIFT_W-1:0] block_log,
    input logic [        BLOCK_COUNT_W-1:0] block_count,
    input logic [          `ARX_FREQ_W-1:0] rate,
    input logic                             rate_valid,
    input logic [          `ARX_FREQ_W-1:0] fit,
    input logic                             fit_known,
    input logic                             rate_gap_jump,
    input logic                             hold_ready,
    input logic                             rate_jump,
    input logic                             rate_new_valid,
    input logic                             rate_new_full,
    input logic [`ARX_CDR_HOLD_SHIFT_W-1:0] rate_new_log,
    input logic [         `ARX_SHIFT_W-1:0] cfg_kp_acq,
    input logic [         `ARX_SHIFT_W-1:0] cfg_ki_acq,
    input logic [         `ARX_SHIFT_W-1:0] cfg_kp_trk,
    input logic [         `ARX_SHIFT_W-1:0] cfg_ki_trk,
    input logic [                      5:0] recip_base,
    input logic [                      5:0] recip_offset,
    input logic [                  8*6-1:0] gain_shifts
);

  // history kept by the checker so that the formal forms need no $past
  // the two flags start cleared at time zero because they describe the checker, not the design
  /* verilator lint_off PROCASSINIT */
  logic                             started_reg = 1'b0;
  logic                             reset_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                             prev_rst_n_reg;
  logic                             prev_enable_reg;
  logic                             prev_restart_reg;
  logic                             prev_track_reg;
  logic                             prev_update_reg;
  logic [          `ARX_CODE_W-1:0] prev_code_reg;
  logic [          `ARX_FREQ_W-1:0] prev_freq_reg;
  logic [                     18:0] prev_flock_timer_reg;
  logic [`ARX_CDR_HOLD_SHIFT_W-1:0] prev_cfg_hold_shift_reg;
  logic                             prev_rate_restart_reg;
  logic                             prev_block_taken_reg;
  logic [`ARX_CDR_HOLD_SHIFT_W-1:0] prev_block_log_reg;
  logic [          `ARX_FREQ_W-1:0] prev_rate_reg;
  logic [             DEMAND_W-1:0] prev_demand_reg;
  logic [          `ARX_FREQ_W-1:0] prev_fit_reg;
  logic                             prev_fit_known_reg;
  logic                             prev_rate_valid_reg;
  logic                             prev_rate_gap_jump_reg;
  logic                             prev_hold_ready_reg;
  logic                             prev_rate_jump_reg;
  logic                             prev_rate_new_valid_reg;
  logic                             prev_rate_new_full_reg;
  logic [`ARX_CDR_HOLD_SHIFT_W-1:0] prev_rate_new_log_reg;

  always_ff @(posedge clk) begin
    started_reg             <= 1'b1;
    prev_rst_n_reg          <= rst_n;
    prev_enable_reg         <= enable;
    prev_restart_reg        <= restart;
    prev_track_reg          <= track;
    prev_update_reg         <= update;
    prev_code_reg           <= code;
    prev_freq_reg           <= freq;
    prev_flock_timer_reg    <= flock_timer;
    prev_cfg_hold_shift_reg <= cfg_hold_shift;
    prev_rate_restart_reg   <= rate_restart;
    prev_block_taken_reg    <= block_taken;
    prev_block_log_reg      <= block_log;
    prev_rate_reg           <= rate;
    prev_demand_reg         <= demand;
    prev_fit_reg            <= fit;
    prev_fit_known_reg      <= fit_known;
    prev_rate_valid_reg     <= rate_valid;
    prev_rate_gap_jump_reg  <= rate_gap_jump;
    prev_hold_ready_reg     <= hold_ready;
    prev_rate_jump_reg      <= rate_jump;
    prev_rate_new_valid_reg <= rate_new_valid;
    prev_rate_new_full_reg  <= rate_new_full;
    prev_rate_new_log_reg   <= rate_new_log;
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
  end

  // signed step of the wrapping code
  localparam logic [`ARX_CODE_W-1:0] STEP_UP = `ARX_CODE_W'(SLEW_LIMIT);
  localparam logic [`ARX_CODE_W-1:0] STEP_DOWN = `ARX_CODE_W'(-SLEW_LIMIT);
  localparam logic signed [DEMAND_W-1:0] DEMAND_UP = DEMAND_W'(SLEW_LIMIT);

  logic [`ARX_CODE_W-1:0] step;
  logic                   step_ok;
  logic                   moved;
  logic                   demand_high;
  logic                   demand_low;
  logic                   step_at_limit;
  logic                   checked;
  logic                   idle_tracking;
  logic                   flock_still;
  logic                   flock_follows;

  assign step = code - prev_code_reg;
  assign step_ok = step <= STEP_UP || step >= STEP_DOWN;
  assign checked = reset_seen_reg && prev_rst_n_reg;

  // a demand at or beyond the limit moves the code by exactly the limit, in the demand's direction
  assign moved = prev_enable_reg && !prev_restart_reg;
  assign demand_high = $signed(prev_demand_reg) >= DEMAND_UP;
  assign demand_low = $signed(prev_demand_reg) <= -DEMAND_UP;
  assign step_at_limit = !moved || ((!demand_high || step == STEP_UP) &&
      (!demand_low || step == STEP_DOWN));
  assign idle_tracking = prev_enable_reg && !prev_restart_reg && prev_track_reg && !prev_update_reg;

  // rate estimate, cleared at a restart and changed only in the cycle after a block end
  logic rate_cleared;
  logic rate_dropped;
  logic rate_still;
  logic rate_new_timed;
  logic block_log_ok;
  logic block_count_ok;
  logic block_log_steps;

  assign rate_cleared = !prev_rst_n_reg || prev_restart_reg || prev_rate_restart_reg ||
      prev_rate_jump_reg;
  assign rate_dropped = !prev_rst_n_reg || prev_restart_reg || prev_rate_restart_reg ||
      prev_rate_gap_jump_reg;
  assign rate_still = rate_cleared || prev_rate_new_valid_reg || rate == prev_rate_reg;
  assign rate_new_timed = !rate_new_valid || prev_block_taken_reg;
  assign block_log_ok = block_log >= 4'd4 && block_log <= 4'd14 &&
      (!rate_cleared || (block_log == 4'd4 && block_count == '0 && !fit_known)) &&
      (!rate_dropped || (!rate_valid && rate == '0));
  assign block_count_ok = block_log == 4'd14 || block_count < (BLOCK_COUNT_W'(1'b1) << block_log);
  assign block_log_steps = rate_cleared || block_log == prev_block_log_reg ||
      (prev_block_taken_reg && block_log == prev_block_log_reg + 1'b1 &&
      5'(block_log) < 5'(prev_cfg_hold_shift_reg));

  // tracking checks of the held rate
  localparam integer RATE_DIFF_W = `ARX_FREQ_W + 1;
  localparam logic [RATE_DIFF_W-1:0] STEP_BASE =
      RATE_DIFF_W'(1) << (`ARX_CDR_RATE_STEP_LOG + `ARX_LOOP_FRAC);
  localparam logic [RATE_DIFF_W-1:0] RATE_GAP =
      RATE_DIFF_W'((LANES << (`ARX_LOOP_FRAC - `ARX_CDR_RATE_GAP_LOG)) / 72);
  localparam logic [`ARX_CDR_HOLD_SHIFT_W-1:0] CHECK_LOG =
      `ARX_CDR_HOLD_SHIFT_W'(`ARX_CDR_RATE_CHECK_LOG);

  logic signed [RATE_DIFF_W-1:0] fit_moved;
  logic        [RATE_DIFF_W-1:0] fit_moved_size;
  logic                          prev_settled;
  logic signed [RATE_DIFF_W-1:0] gap;
  logic        [RATE_DIFF_W-1:0] gap_size;
  logic                          far_reg;
  logic                          far_due_reg;
  logic                          step_compared;
  logic                          rate_step_ok;
  logic                          gap_ok;
  logic                          jump_ok;
  logic                          young_ok;
  logic                          young_after_jump;
  logic                          ready_rise_ok;
  logic                          ready_fall_ok;

  assign fit_moved = RATE_DIFF_W'($signed(fit)) - RATE_DIFF_W'($signed(prev_fit_reg));
  assign fit_moved_size = fit_moved[RATE_DIFF_W-1] ? -fit_moved : fit_moved;
  assign prev_settled = prev_rate_new_log_reg >= CHECK_LOG || prev_rate_new_full_reg;
  assign gap = RATE_DIFF_W'($signed(freq)) - RATE_DIFF_W'($signed(rate));
  assign gap_size = gap[RATE_DIFF_W-1] ? -gap : gap;

  // the gap of cycle k and whether the estimate went on past edge k, judged at edge k + 2
  always_ff @(posedge clk) begin
    far_reg     <= track && rate_valid && gap_size >= RATE_GAP;
    far_due_reg <= far_reg && !rate_cleared;
  end

  // a new fit compared in tracking takes effect only within the step limit of its block size
  assign step_compared = prev_track_reg && prev_rate_new_valid_reg && prev_fit_known_reg &&
      prev_settled;
  assign rate_step_ok = !step_compared || rate_cleared ||
      fit_moved_size < (STEP_BASE >> prev_rate_new_log_reg);

  // a usable rate at least the gap from F restarts the estimate one cycle later
  assign gap_ok = !far_due_reg || !prev_track_reg || prev_rate_jump_reg;

  assign jump_ok = !prev_rate_jump_reg || prev_track_reg;
  // a young estimate moves H only with a settled fit, a step keeps H and a gap drops it
  assign young_ok = prev_hold_ready_reg || rate_dropped || rate == prev_rate_reg ||
      (prev_rate_new_valid_reg && prev_settled);
  assign young_after_jump = !prev_rate_jump_reg || !prev_rst_n_reg || prev_restart_reg ||
      (!hold_ready && !fit_known && (prev_rate_gap_jump_reg ? !rate_valid :
      rate == prev_rate_reg && rate_valid == prev_rate_valid_reg));

  // the estimate leaves its young state only with a fit over 2^CHECK_LOG words or the full span
  assign ready_rise_ok = !hold_ready || prev_hold_ready_reg || !prev_rst_n_reg ||
      prev_restart_reg || prev_rate_restart_reg || (prev_rate_new_valid_reg && prev_settled);
  assign ready_fall_ok = hold_ready || !prev_hold_ready_reg || prev_rate_jump_reg;

  // a word without a detector update leaves the frequency-lock window where it was
  assign flock_still = (prev_enable_reg && prev_update_reg) || prev_restart_reg ||
      flock_timer == prev_flock_timer_reg;

  // the step held for the lock window is the step the code took
  assign flock_follows = !prev_enable_reg || prev_restart_reg ||
      step == {{(`ARX_CODE_W - STEP_W) {flock_step[STEP_W-1]}}, flock_step};

`ifdef FORMAL
  // one-expression forms for the proof tools
  assert property (@(posedge clk) !checked || step_ok);
  assert property (@(posedge clk) !checked || step_at_limit);
  assert property (@(posedge clk) !checked || prev_enable_reg || code == prev_code_reg);
  assert property (@(posedge clk)
      !checked || prev_enable_reg || prev_restart_reg || freq == prev_freq_reg);
  assert property (@(posedge clk)
      !checked || !prev_restart_reg || (freq == '0 && !freq_lock && code == prev_code_reg &&
      !rate_valid));
  assert property (@(posedge clk)
      !started_reg || prev_rst_n_reg || (code == '0 && freq == '0 && !freq_lock && !rate_valid));
  assert property (@(posedge clk) !checked || !idle_tracking || freq == prev_freq_reg);
  assert property (@(posedge clk) !checked || flock_still);
  assert property (@(posedge clk) !checked || flock_follows);
  assert property (@(posedge clk) !checked || rate_still);
  assert property (@(posedge clk) !checked || rate_new_timed);
  assert property (@(posedge clk) !started_reg || !reset_seen_reg || block_log_ok);
  assert property (@(posedge clk) !checked || block_count_ok);
  assert property (@(posedge clk) !checked || block_log_steps);
  assert property (@(posedge clk) !checked || rate_step_ok);
  assert property (@(posedge clk) !checked || gap_ok);
  assert property (@(posedge clk) !checked || jump_ok);
  assert property (@(posedge clk) !checked || young_ok);
  assert property (@(posedge clk) !checked || young_after_jump);
  assert property (@(posedge clk) !checked || ready_rise_ok);
  assert property (@(posedge clk) !checked || ready_fall_ok);
`else
  // concurrent forms
  slew_limit :
  assert property (@(posedge clk) checked |-> step_ok);

  slew_at_limit :
  assert property (@(posedge clk) checked |-> step_at_limit);

  hold_code :
  assert property (@(posedge clk) checked && !prev_enable_reg |-> code == prev_code_reg);

  hold_freq :
  assert property (@(posedge clk)
      checked && !prev_enable_reg && !prev_restart_reg |-> freq == prev_freq_reg);

  restart_clears :
  assert property (@(posedge clk)
      checked && prev_restart_reg |-> freq == '0 && !freq_lock && code == prev_code_reg &&
      !rate_valid);

  reset_values :
  assert property (@(posedge clk)
      started_reg && !prev_rst_n_reg |-> code == '0 && freq == '0 && !freq_lock && !rate_valid);

  // the frequency detector must stay out of tracking
  tracking_freq_quiet :
  assert property (@(posedge clk) checked && idle_tracking |-> freq == prev_freq_reg);

  flock_counts_updates :
  assert property (@(posedge clk) checked |-> flock_still);

  flock_advance_steps :
  assert property (@(posedge clk) checked |-> flock_follows);

  rate_at_block_end :
  assert property (@(posedge clk) checked |-> rate_still);

  rate_new_at_block_end :
  assert property (@(posedge clk) checked |-> rate_new_timed);

  rate_blocks_in_range :
  assert property (@(posedge clk) started_reg && reset_seen_reg |-> block_log_ok);

  rate_block_count :
  assert property (@(posedge clk) checked |-> block_count_ok);

  // the blocks grow by one step at a block end, and only while they span less than the setting
  rate_block_growth :
  assert property (@(posedge clk) checked |-> block_log_steps);

  rate_step_limit :
  assert property (@(posedge clk) checked |-> rate_step_ok);

  rate_gap_limit :
  assert property (@(posedge clk) checked |-> gap_ok);

  rate_jump_tracking :
  assert property (@(posedge clk) checked |-> jump_ok);

  rate_young_hold :
  assert property (@(posedge clk) checked |-> young_ok);

  rate_young_after_jump :
  assert property (@(posedge clk) checked |-> young_after_jump);

  hold_ready_rise :
  assert property (@(posedge clk) checked |-> ready_rise_ok);

  hold_ready_fall :
  assert property (@(posedge clk) checked |-> ready_fall_ok);

  code_known :
  assert property (@(posedge clk) reset_seen_reg |-> !$isunknown(code) && !$isunknown(freq_lock));
`endif

  // The gain inputs carry the setting in force after the edge, so every folded shift changes at
  // the edge that commits its gain. The fold uses the reciprocal of the cycle before.
  /* verilator lint_off PROCASSINIT */
  logic           gains_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [8*6-1:0] gain_shifts_expected_reg;

  always_ff @(posedge clk) begin
    gains_seen_reg <= reset_seen_reg;
    gain_shifts_expected_reg <= {
      6'(cfg_ki_trk) + recip_base + recip_offset,
      6'(cfg_ki_trk) + recip_base,
      6'(cfg_ki_acq) + recip_base + recip_offset,
      6'(cfg_ki_acq) + recip_base,
      6'(cfg_kp_trk) + recip_base + recip_offset,
      6'(cfg_kp_trk) + recip_base,
      6'(cfg_kp_acq) + recip_base + recip_offset,
      6'(cfg_kp_acq) + recip_base
    };
  end

  gains_apply_with_set :
  assert property (@(posedge clk) gains_seen_reg |-> gain_shifts == gain_shifts_expected_reg);

endmodule

bind arx_cdr arx_cdr_sva #(
    .LANES     (LANES),
    .SLEW_LIMIT(SLEW_LIMIT),
    .STEP_W    (STEP_W),
    .DEMAND_W  (ACC_INT_W),
    .BLOCK_COUNT_W(BLOCK_COUNT_W)
) u_arx_cdr_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .restart       (restart),
    .track         (track),
    .update        (update),
    .flock_timer   (flock_timer_reg),
    .flock_step    (flock_step_reg),
    .demand        (acc_int),
    .code          (code_reg),
    .freq          (freq_reg),
    .freq_lock     (flock_lock_reg),
    .cfg_hold_shift(cfg_hold_shift),
    .rate_restart  (rate_restart),
    .block_taken   (increment_valid_reg && block_end),
    .block_log     (block_log_reg),
    .block_count   (block_count_reg),
    .rate          (rate_reg),
    .rate_valid    (rate_valid_reg),
    .fit           (fit_reg),
    .fit_known     (fit_known_reg),
    .rate_gap_jump (rate_gap_jump),
    .hold_ready    (m_hold_ready),
    .rate_jump     (rate_jump),
    .rate_new_valid(rate_new_valid_reg),
    .rate_new_full (rate_new_full_reg),
    .rate_new_log  (rate_new_log_reg),
    .cfg_kp_acq    (cfg_kp_acq),
    .cfg_ki_acq    (cfg_ki_acq),
    .cfg_kp_trk    (cfg_kp_trk),
    .cfg_ki_trk    (cfg_ki_trk),
    .recip_base    (recip_base),
    .recip_offset  (recip_offset),
    .gain_shifts   ({
      integral_trk_shift_reg[1],
      integral_trk_shift_reg[0],
      integral_acq_shift_reg[1],
      integral_acq_shift_reg[0],
      prop_trk_shift_reg[1],
      prop_trk_shift_reg[0],
      prop_acq_shift_reg[1],
      prop_acq_shift_reg[0]
    })
);
