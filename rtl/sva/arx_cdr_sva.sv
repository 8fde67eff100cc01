`include "arx_defs.vh"

module arx_cdr_sva #(
    parameter integer HOLD_W = `ARX_FREQ_W + (1 << `ARX_CDR_HOLD_SHIFT_W) - 1,
    parameter integer SLEW_LIMIT = 4,
    parameter integer STEP_W = 4,
    parameter integer DEMAND_W = 10
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             enable,
    input logic                             restart,
    input logic                             track,
    input logic                             settled,
    input logic                             settled_seen,
    input logic                             update,
    input logic [                     18:0] flock_timer,
    input logic [               STEP_W-1:0] flock_step,
    input logic [             DEMAND_W-1:0] demand,
    input logic [          `ARX_CODE_W-1:0] code,
    input logic [          `ARX_FREQ_W-1:0] freq,
    input logic                             freq_lock,
    input logic [`ARX_CDR_HOLD_SHIFT_W-1:0] cfg_hold_shift,
    input logic [`ARX_CDR_HOLD_SHIFT_W-1:0] hold_shift,
    input logic [               HOLD_W-1:0] hold_acc,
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
  logic                             prev_settled_reg;
  logic                             prev_settled_seen_reg;
  logic                             prev_update_reg;
  logic [          `ARX_CODE_W-1:0] prev_code_reg;
  logic [          `ARX_FREQ_W-1:0] prev_freq_reg;
  logic [                     18:0] prev_flock_timer_reg;
  logic [`ARX_CDR_HOLD_SHIFT_W-1:0] prev_cfg_hold_shift_reg;
  logic [`ARX_CDR_HOLD_SHIFT_W-1:0] prev_hold_shift_reg;
  logic [               HOLD_W-1:0] prev_hold_acc_reg;
  logic [             DEMAND_W-1:0] prev_demand_reg;

  always_ff @(posedge clk) begin
    started_reg             <= 1'b1;
    prev_rst_n_reg          <= rst_n;
    prev_enable_reg         <= enable;
    prev_restart_reg        <= restart;
    prev_track_reg          <= track;
    prev_settled_reg        <= settled;
    prev_settled_seen_reg   <= settled_seen;
    prev_update_reg         <= update;
    prev_code_reg           <= code;
    prev_freq_reg           <= freq;
    prev_flock_timer_reg    <= flock_timer;
    prev_cfg_hold_shift_reg <= cfg_hold_shift;
    prev_hold_shift_reg     <= hold_shift;
    prev_hold_acc_reg       <= hold_acc;
    prev_demand_reg         <= demand;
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
  logic                   mean_restart;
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
  assign mean_restart = prev_enable_reg && !prev_restart_reg &&
      (!prev_track_reg || (prev_settled_reg && !prev_settled_seen_reg));
  assign idle_tracking = prev_enable_reg && !prev_restart_reg && prev_track_reg && !prev_update_reg &&
      !mean_restart;

  // hold accumulator, loaded from F at a restart of the mean, its shift growing from 0 to the setting
  logic signed [HOLD_W-1:0] prev_freq_wide;
  logic signed [HOLD_W-1:0] hold_mean;
  logic                     hold_loaded;
  logic                     hold_grown;
  logic                     hold_shift_still;
  logic                     hold_fits;

  assign prev_freq_wide = HOLD_W'($signed(prev_freq_reg));
  assign hold_mean = $signed(hold_acc) >>> hold_shift;
  assign hold_loaded = $signed(hold_acc) == prev_freq_wide && hold_shift == '0;
  assign hold_grown = prev_enable_reg && prev_update_reg && prev_hold_shift_reg < prev_cfg_hold_shift_reg &&
      hold_shift == prev_hold_shift_reg + 1'b1;
  assign hold_shift_still = prev_restart_reg || mean_restart || hold_grown ||
      hold_shift == prev_hold_shift_reg;
  assign hold_fits = hold_mean == HOLD_W'($signed(hold_mean[`ARX_FREQ_W-1:0]));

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
      hold_acc == '0));
  assert property (@(posedge clk)
      !started_reg || prev_rst_n_reg || (code == '0 && freq == '0 && !freq_lock && hold_acc == '0));
  assert property (@(posedge clk) !checked || !idle_tracking || freq == prev_freq_reg);
  assert property (@(posedge clk) !checked || flock_still);
  assert property (@(posedge clk) !checked || flock_follows);
  assert property (@(posedge clk) !checked || !mean_restart || hold_loaded);
  assert property (@(posedge clk) !checked || !idle_tracking || hold_acc == prev_hold_acc_reg);
  assert property (@(posedge clk) !checked || hold_shift_still);
  assert property (@(posedge clk) !checked || hold_fits);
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
      hold_acc == '0);

  reset_values :
  assert property (@(posedge clk)
      started_reg && !prev_rst_n_reg |-> code == '0 && freq == '0 && !freq_lock && hold_acc == '0);

  // the frequency detector must stay out of tracking
  tracking_freq_quiet :
  assert property (@(posedge clk) checked && idle_tracking |-> freq == prev_freq_reg);

  flock_counts_updates :
  assert property (@(posedge clk) checked |-> flock_still);

  flock_advance_steps :
  assert property (@(posedge clk) checked |-> flock_follows);

  // while acquiring and when adaptation settles, the mean starts again from F
  hold_load :
  assert property (@(posedge clk) checked && mean_restart |-> hold_loaded);

  hold_idle_still :
  assert property (@(posedge clk) checked && idle_tracking |-> hold_acc == prev_hold_acc_reg);

  hold_shift_held :
  assert property (@(posedge clk) checked |-> hold_shift_still);

  // the mean must fit F, which holds only while the accumulator is scaled by the shift in use
  hold_mean_fits :
  assert property (@(posedge clk) checked |-> hold_fits);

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
    .SLEW_LIMIT(SLEW_LIMIT),
    .STEP_W    (STEP_W),
    .DEMAND_W  (ACC_INT_W)
) u_arx_cdr_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .enable        (enable),
    .restart       (restart),
    .track         (track),
    .settled       (settled),
    .settled_seen  (settled_reg),
    .update        (update),
    .flock_timer   (flock_timer_reg),
    .flock_step    (flock_step_reg),
    .demand        (acc_int),
    .code          (code_reg),
    .freq          (freq_reg),
    .freq_lock     (flock_lock_reg),
    .cfg_hold_shift(cfg_hold_shift),
    .hold_shift    (hold_shift_reg),
    .hold_acc      (hold_acc_reg),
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
