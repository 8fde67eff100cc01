`include "arx_defs.vh"

module arx_mlse_acs #(
    parameter integer STATES = `ARX_LEVELS,
    parameter integer RUNNER_UP = 1
) (
    input  wire [       STATES*`ARX_PM_W-1:0] pm,
    input  wire [STATES*STATES*`ARX_BM_W-1:0] bm,
    output wire [       STATES*`ARX_PM_W-1:0] pm_next,
    output wire [      STATES*`ARX_SYM_W-1:0] pred,
    output wire [       STATES*`ARX_PM_W-1:0] second
);

  localparam integer PM_W = `ARX_PM_W;
  localparam integer BM_W = `ARX_BM_W;
  localparam integer SYM_W = `ARX_SYM_W;

  genvar state;
  genvar a;
  genvar b;

  generate
    for (state = 0; state < STATES; state = state + 1) begin : target
      wire [STATES*PM_W-1:0] candidate;

      // beaten[STATES*i + k] is set when candidate k wins over candidate i
      wire [STATES*STATES-1:0] beaten;
      wire [STATES-1:0] winner;
      wire [STATES-1:0] runner_up;

      reg [PM_W-1:0] best;
      reg [PM_W-1:0] next_best;
      reg [SYM_W-1:0] index;

      for (a = 0; a < STATES; a = a + 1) begin : source
        wire [BM_W-1:0] metric;

        assign metric = bm[(a*STATES+state)*BM_W+:BM_W];
        assign candidate[a*PM_W+:PM_W] = pm[a*PM_W+:PM_W] + {{(PM_W - BM_W) {1'b0}}, metric};
        assign beaten[a*STATES+a] = 1'b0;
      end

      // compare pairs by the sign of (PM_b + BM_b) - (PM_a + BM_a) modulo 2^PM_W
      for (a = 0; a < STATES - 1; a = a + 1) begin : lower
        for (b = a + 1; b < STATES; b = b + 1) begin : upper
          wire [PM_W-1:0] diff;

          assign diff = candidate[b*PM_W+:PM_W] - candidate[a*PM_W+:PM_W];

          // ties go to the lower index
          assign beaten[a*STATES+b] = diff[PM_W-1];
          assign beaten[b*STATES+a] = ~diff[PM_W-1];
        end
      end

      // A step whose margin is never read builds no runner-up select. The hierarchical flow keeps
      // this module whole, so an unread select would otherwise stay in every step.
      for (a = 0; a < STATES; a = a + 1) begin : rank
        wire [STATES-1:0] row;

        assign row = beaten[a*STATES+:STATES];
        assign winner[a] = ~|row;

        if (RUNNER_UP != 0) begin : ranked
          assign runner_up[a] = (|row) & ~|(row & (row - 1'b1));
        end else begin : unranked
          assign runner_up[a] = 1'b0;
        end
      end

      integer i;

      always @* begin
        best = {PM_W{1'b0}};
        next_best = {PM_W{1'b0}};
        index = {SYM_W{1'b0}};
        for (i = 0; i < STATES; i = i + 1) begin
          best = best | ({PM_W{winner[i]}} & candidate[i*PM_W+:PM_W]);
          next_best = next_best | ({PM_W{runner_up[i]}} & candidate[i*PM_W+:PM_W]);
          index = index | ({SYM_W{winner[i]}} & i[SYM_W-1:0]);
        end
      end

      assign pm_next[state*PM_W+:PM_W] = best;
      assign second[state*PM_W+:PM_W] = next_best;
      assign pred[state*SYM_W+:SYM_W] = index;
    end
  endgenerate

endmodule
