`include "arx_defs.vh"

module arx_gain_sva (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                command,
    input logic                                accept,
    input logic                                busy,
    input logic                                refused,
    input logic                                apply,
    input logic [             `ARX_GAIN_W-1:0] apply_common,
    input logic [`ARX_LEVELS*`ARX_LEVEL_W-1:0] apply_level,
    input logic                                request,
    input logic                                restart,
    input logic                                commit,
    input logic [             `ARX_GAIN_W-1:0] common,
    input logic [`ARX_LEVELS*`ARX_LEVEL_W-1:0] level,
    input logic                                step_run,
    input logic                                step_enable,
    input logic                                blocked,
    input logic                                targets_held,
    input logic                                step_peak_valid,
    input logic [           `ARX_SAMPLE_W-1:0] step_peak,
    input logic [                         7:0] step_limit,
    input logic [                         3:0] step_interval,
    input logic [             `ARX_GAIN_W-1:0] scale,
    input logic [            `ARX_EVENT_W-1:0] step_count
);

  // checks start at the first reset, because the state before it is arbitrary
  /* verilator lint_off PROCASSINIT */
  logic reset_seen_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic prev_rst_n_reg;
  logic [7:0] elapsed_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_reg <= 1'b1;
    end
    prev_rst_n_reg <= rst_n;
    if (!rst_n || (!busy && !accept)) begin
      elapsed_reg <= '0;
    end else if (accept) begin
      elapsed_reg <= 8'd1;
    end else if (!(&elapsed_reg)) begin
      elapsed_reg <= elapsed_reg + 1'b1;
    end
  end

  logic checked;

  assign checked = reset_seen_reg && rst_n && prev_rst_n_reg;

  // The slice gains take C' two edges after the strobe, so the ingress output of the next edge is the
  // first word corrected with it, and the equalizer takes that word with the commit's new version.
  apply_to_commit :
  assert property (@(posedge clk) disable iff (!checked) apply |-> ##2 commit);

  no_commit_before_apply :
  assert property (@(posedge clk) disable iff (!checked) apply |-> ##1 !commit);

  common_with_commit :
  assert property (@(posedge clk) disable iff (!checked)
      apply ##1 !restart ##1 !restart |-> common == $past(apply_common, 2));

  targets_with_commit :
  assert property (@(posedge clk) disable iff (!checked)
      apply ##1 !restart ##1 !restart |-> level == $past(apply_level, 2));

  // the commit of a write is the first one after its command, within 64 cycles of it
  write_in_time :
  assert property (@(posedge clk) disable iff (!checked) request |-> elapsed_reg <= 8'd64);

  single_write :
  assert property (@(posedge clk) disable iff (!checked) command && busy |-> !accept ##1 refused);

  // windows since the last accepted write or step, counted here without the unit's resets, and the
  // window that starts a step is one of them
  logic [15:0] windows_reg;
  logic step_start;

  assign step_start = accept && !command;

  always_ff @(posedge clk) begin
    if (!rst_n || accept) begin
      windows_reg <= '0;
    end else if (step_peak_valid && !(&windows_reg)) begin
      windows_reg <= windows_reg + 1'b1;
    end
  end

  step_when_allowed :
  assert property (@(posedge clk) disable iff (!checked)
      step_start |-> step_enable && !blocked && !targets_held && step_peak_valid &&
      step_peak >= step_limit);

  step_rate_limited :
  assert property (@(posedge clk) disable iff (!checked)
      step_start |-> {1'b0, windows_reg} + 17'd1 >= (17'd1 << step_interval));

  step_factor :
  assert property (@(posedge clk) disable iff (!checked)
      step_start |=> scale == `ARX_GAIN_STEP_FACTOR);

  step_counted :
  assert property (@(posedge clk) disable iff (!checked)
      apply && step_run && !(&step_count) |=> step_count == $past(step_count) + 1'b1);

  count_only_on_step :
  assert property (@(posedge clk) disable iff (!checked)
      !(apply && step_run) |=> step_count == $past(step_count));

  // a step never touches the refusal flag of the register writes
  step_leaves_refused :
  assert property (@(posedge clk) disable iff (!checked)
      step_start |=> refused == $past(refused));

endmodule

bind arx_top arx_gain_sva u_arx_gain_sva (
    .clk            (rx_clk),
    .rst_n          (rx_rst_sync_n),
    .command        (cmd_gain_write),
    .accept         (u_adapt.u_gain.accept),
    .busy           (!u_adapt.u_gain.idle),
    .refused        (gain_refused),
    .apply          (gain_apply),
    .apply_common   (gain_common),
    .apply_level    (u_adapt.gain_level),
    .request        (u_adapt.gain_request),
    .restart        (seq_restart),
    .commit         (adapt_commit),
    .common         (tical_common),
    .level          (adapt_level),
    .step_run       (u_adapt.u_gain.step_run_reg),
    .step_enable    (cfg_step_enable),
    .blocked        (gain_blocked),
    .targets_held   (cfg_adapt_freeze[1] || cfg_adapt_force[1]),
    .step_peak_valid(step_peak_valid),
    .step_peak      (step_peak),
    .step_limit     (cfg_step_limit),
    .step_interval  (cfg_step_interval),
    .scale          (u_adapt.u_gain.scale_reg),
    .step_count     (gain_steps)
);
