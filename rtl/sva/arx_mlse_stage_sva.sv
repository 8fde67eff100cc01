`include "arx_defs.vh"

module arx_mlse_stage_sva #(
    parameter int STEP  = 0,
    parameter int STEPS = 2
) (
    input logic                                            clk,
    input logic [               `ARX_LEVELS*`ARX_PM_W-1:0] s_pm,
    input logic [STEPS*`ARX_LEVELS*`ARX_LEVELS*`ARX_BM_W-1:0] s_bm,
    input logic [               `ARX_LEVELS*`ARX_PM_W-1:0] pm_first,
    input logic [              `ARX_LEVELS*`ARX_SYM_W-1:0] pred_first,
    input logic [               `ARX_LEVELS*`ARX_PM_W-1:0] pm_last,
    input logic [              `ARX_LEVELS*`ARX_SYM_W-1:0] pred_last,
    input logic [               `ARX_LEVELS*`ARX_PM_W-1:0] pm_reg
);

  localparam int STATES = `ARX_LEVELS;
  localparam int PM_W = `ARX_PM_W;
  localparam int BM_W = `ARX_BM_W;
  localparam int SYM_W = `ARX_SYM_W;
  localparam int BM_SET_W = STATES * STATES * BM_W;
  localparam int BM_MAX = 248;
  localparam int SPREAD_MAX = 248;
  localparam int COMPARE_MAX = 496;
  localparam int HALF_RANGE = 1 << (PM_W - 1);

  // The stage has no reset. Its registers depend only on inputs of the last STEP / 2 + 2 edges,
  // because the window starts from zero metrics, so checks start once the pipeline has refilled.
  // The metric lines that feed the stage are loaded within the same edges.
  localparam int FILL = STEP / 2 + 2;

  /* verilator lint_off PROCASSINIT */
  logic [7:0] age_reg = 8'd0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (age_reg != 8'hff) begin
      age_reg <= age_reg + 8'd1;
    end
  end

  logic filled;

  assign filled = int'(age_reg) >= FILL;

  // modulo difference of two path metrics as a signed number
  function automatic int wrap(input logic [PM_W-1:0] a, input logic [PM_W-1:0] b);
    logic [PM_W-1:0] diff;
    diff = a - b;
    wrap = int'($signed(diff));
  endfunction

  function automatic int metric(input logic [STEPS*BM_SET_W-1:0] set, input int index, input int i,
                                input int j);
    metric = int'(set[index*BM_SET_W+(i*STATES+j)*BM_W+:BM_W]);
  endfunction

  function automatic logic spread_ok(input logic [STATES*PM_W-1:0] pm);
    spread_ok = 1'b1;
    for (int a = 0; a < STATES; a++) begin
      for (int b = 0; b < STATES; b++) begin
        if (wrap(pm[a*PM_W+:PM_W], pm[b*PM_W+:PM_W]) > SPREAD_MAX ||
            wrap(pm[a*PM_W+:PM_W], pm[b*PM_W+:PM_W]) < -SPREAD_MAX) begin
          spread_ok = 1'b0;
        end
      end
    end
  endfunction

  // every candidate difference of a step stays within the compare range, and the step keeps the
  // lowest candidate with the lowest index, ranked by exact sums relative to state 0
  function automatic logic step_ok(input logic [STATES*PM_W-1:0] pm, input int index,
                                   input logic [STATES*PM_W-1:0] pm_next,
                                   input logic [STATES*SYM_W-1:0] pred, output logic in_range);
    int base[STATES];
    int candidate[STATES];
    int lowest;
    logic [PM_W-1:0] reference_pm;
    step_ok  = 1'b1;
    in_range = 1'b1;
    for (int i = 0; i < STATES; i++) begin
      base[i] = wrap(pm[i*PM_W+:PM_W], pm[0+:PM_W]);
    end
    for (int j = 0; j < STATES; j++) begin
      lowest = 0;
      for (int i = 0; i < STATES; i++) begin
        candidate[i] = base[i] + metric(s_bm, index, i, j);
        if (candidate[i] < candidate[lowest]) lowest = i;
      end
      for (int a = 0; a < STATES; a++) begin
        for (int b = 0; b < STATES; b++) begin
          logic [PM_W-1:0] ca;
          logic [PM_W-1:0] cb;
          ca = pm[a*PM_W+:PM_W] + PM_W'(metric(s_bm, index, a, j));
          cb = pm[b*PM_W+:PM_W] + PM_W'(metric(s_bm, index, b, j));
          if (wrap(ca, cb) > COMPARE_MAX || wrap(ca, cb) < -COMPARE_MAX) in_range = 1'b0;
        end
      end
      reference_pm = pm[0+:PM_W] + PM_W'(candidate[lowest]);
      if (int'(pred[j*SYM_W+:SYM_W]) != lowest || pm_next[j*PM_W+:PM_W] != reference_pm) begin
        step_ok = 1'b0;
      end
    end
  endfunction

  logic bm_ok;
  logic input_spread_ok;
  logic output_spread_ok;
  logic first_ok;
  logic first_in_range;
  logic last_ok;
  logic last_in_range;

  always_comb begin
    bm_ok = 1'b1;
    for (int u = 0; u < STEPS; u++) begin
      for (int branch = 0; branch < STATES * STATES; branch++) begin
        if (int'(s_bm[u*BM_SET_W+branch*BM_W+:BM_W]) > BM_MAX) bm_ok = 1'b0;
      end
    end
    input_spread_ok = spread_ok(s_pm);
    output_spread_ok = spread_ok(pm_reg);
    first_ok = step_ok(s_pm, 0, pm_first, pred_first, first_in_range);
    if (STEPS == 2) begin
      last_ok = step_ok(pm_first, 1, pm_last, pred_last, last_in_range);
    end else begin
      last_ok = 1'b1;
      last_in_range = 1'b1;
    end
  end

`ifdef FORMAL
  f_bm_range :
  assert property (@(posedge clk) !filled || bm_ok);
  f_spread_in :
  assert property (@(posedge clk) !filled || input_spread_ok);
  f_spread_out :
  assert property (@(posedge clk) !filled || output_spread_ok);
  f_compare_range :
  assert property (@(posedge clk) !filled || (first_in_range && last_in_range));
  f_select :
  assert property (@(posedge clk) !filled || (first_ok && last_ok));
`else
  // the bounds themselves must stay below half the modulo range
  initial begin
    assert (SPREAD_MAX < HALF_RANGE && COMPARE_MAX < HALF_RANGE && 2 * BM_MAX <= COMPARE_MAX);
  end

  a_bm_range :
  assert property (@(posedge clk) disable iff (!filled) bm_ok);

  a_spread_in :
  assert property (@(posedge clk) disable iff (!filled) input_spread_ok);

  a_spread_out :
  assert property (@(posedge clk) disable iff (!filled) output_spread_ok);

  a_compare_range :
  assert property (@(posedge clk) disable iff (!filled) first_in_range && last_in_range);

  a_select :
  assert property (@(posedge clk) disable iff (!filled) first_ok && last_ok);
`endif

endmodule

bind arx_mlse_stage arx_mlse_stage_sva #(
    .STEP (STEP),
    .STEPS(STEPS)
) u_arx_mlse_stage_sva (
    .clk       (clk),
    .s_pm      (s_pm),
    .s_bm      (s_bm),
    .pm_first  (pm_first),
    .pred_first(pred_first),
    .pm_last   (pm_last),
    .pred_last (pred_last),
    .pm_reg    (pm_reg)
);
