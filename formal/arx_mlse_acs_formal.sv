`include "arx_defs.vh"

module arx_mlse_acs_formal #(
    parameter integer STATES = 2
) (
    input wire                               clk,
    input wire [       STATES*`ARX_PM_W-1:0] pm_free,
    input wire [STATES*STATES*`ARX_BM_W-1:0] bm
);

  localparam integer PM_W = `ARX_PM_W;
  localparam integer BM_W = `ARX_BM_W;
  localparam integer SYM_W = `ARX_SYM_W;
  localparam integer EXACT_W = PM_W + 3;
  localparam integer BM_MAX = 248;
  localparam integer SPREAD_MAX = 248;

  wire [STATES*PM_W-1:0] pm;
  wire [STATES*PM_W-1:0] pm_next;
  wire [STATES*SYM_W-1:0] pred;
  wire [STATES*PM_W-1:0] second;

  arx_mlse_acs #(
      .STATES(STATES)
  ) u_acs (
      .pm     (pm),
      .bm     (bm),
      .pm_next(pm_next),
      .pred   (pred),
      .second (second)
  );

  // the chain task runs the step on its own metrics from the all-zero start of a window
`ifdef CHAIN
  reg [STATES*PM_W-1:0] pm_reg = {(STATES * PM_W) {1'b0}};

  always @(posedge clk) begin
    pm_reg <= pm_next;
  end

  assign pm = pm_reg;
`else
  assign pm = pm_free;
`endif

  // lowest index among the least exact candidates
  function [SYM_W-1:0] lowest_index;
    input [STATES*EXACT_W-1:0] candidate;
    integer i;
    reg signed [EXACT_W-1:0] least;
    begin
      lowest_index = {SYM_W{1'b0}};
      least = candidate[0+:EXACT_W];
      for (i = 1; i < STATES; i = i + 1) begin
        if ($signed(candidate[i*EXACT_W+:EXACT_W]) < least) begin
          least = candidate[i*EXACT_W+:EXACT_W];
          lowest_index = i;
        end
      end
    end
  endfunction

  // least candidate other than the winner
  function signed [EXACT_W-1:0] runner_up;
    input [STATES*EXACT_W-1:0] candidate;
    input [SYM_W-1:0] winner;
    integer i;
    begin
      runner_up = {1'b0, {(EXACT_W - 1) {1'b1}}};
      for (i = 0; i < STATES; i = i + 1) begin
        if (i != winner && $signed(candidate[i*EXACT_W+:EXACT_W]) < runner_up) begin
          runner_up = candidate[i*EXACT_W+:EXACT_W];
        end
      end
    end
  endfunction

  // exact metrics relative to state 0, valid while the spread is below half the modulo range
  wire [STATES*STATES-1:0] pair_in;
  wire [STATES*STATES-1:0] pair_out;
  wire [STATES*STATES-1:0] bm_in_range;
  wire [STATES*EXACT_W-1:0] base;

  genvar i;
  genvar j;

  generate
    for (i = 0; i < STATES; i = i + 1) begin : row
      wire [PM_W-1:0] offset;

      assign offset = pm[i*PM_W+:PM_W] - pm[0+:PM_W];
      assign base[i*EXACT_W+:EXACT_W] = {{(EXACT_W - PM_W) {offset[PM_W-1]}}, offset};

      for (j = 0; j < STATES; j = j + 1) begin : column
        wire [PM_W-1:0] diff_in;
        wire [PM_W-1:0] diff_out;

        assign diff_in = pm[i*PM_W+:PM_W] - pm[j*PM_W+:PM_W];
        assign diff_out = pm_next[i*PM_W+:PM_W] - pm_next[j*PM_W+:PM_W];
        assign pair_in[i*STATES+j] = $signed(diff_in) <= SPREAD_MAX &&
            $signed(diff_in) >= -SPREAD_MAX;
        assign pair_out[i*STATES+j] = $signed(diff_out) <= SPREAD_MAX &&
            $signed(diff_out) >= -SPREAD_MAX;
        assign bm_in_range[i*STATES+j] = bm[(i*STATES+j)*BM_W+:BM_W] <= BM_MAX;
      end
    end

    for (j = 0; j < STATES; j = j + 1) begin : target
      wire [STATES*EXACT_W-1:0] candidate;
      wire [SYM_W-1:0] winner;
      wire signed [EXACT_W-1:0] lowest;
      wire signed [EXACT_W-1:0] distance;
      wire [PM_W-1:0] expected_pm;
      wire [PM_W-1:0] margin;

      for (i = 0; i < STATES; i = i + 1) begin : source
        assign candidate[i*EXACT_W+:EXACT_W] = base[i*EXACT_W+:EXACT_W] +
            {{(EXACT_W - BM_W) {1'b0}}, bm[(i*STATES+j)*BM_W+:BM_W]};
      end

      assign winner = lowest_index(candidate);
      assign lowest = candidate[winner*EXACT_W+:EXACT_W];
      assign distance = runner_up(candidate, winner) - lowest;
      assign expected_pm = pm[0+:PM_W] + lowest[PM_W-1:0];
      assign margin = second[j*PM_W+:PM_W] - pm_next[j*PM_W+:PM_W];

      // modulo compare against exact order, and the runner-up distance behind the margin
      always @* begin
        assert (pred[j*SYM_W+:SYM_W] == winner);
        assert (pm_next[j*PM_W+:PM_W] == expected_pm);
        assert (margin == distance[PM_W-1:0]);
      end
    end
  endgenerate

  always @* begin
    assume (&bm_in_range);
`ifndef CHAIN
    assume (&pair_in);
`endif
    assert (&pair_in);
    assert (&pair_out);
  end

endmodule
