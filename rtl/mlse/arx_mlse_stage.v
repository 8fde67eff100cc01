`include "arx_defs.vh"

module arx_mlse_stage #(
    parameter integer STEP = 0,
    parameter integer STEPS = 2,
    parameter integer ACQ = `ARX_ACQ,
    parameter integer BLOCK = `ARX_BLOCK
) (
    input  wire                                                clk,
    input  wire [  STEPS*`ARX_LEVELS*`ARX_LEVELS*`ARX_BM_W-1:0] s_bm,
    input  wire [                     3*(`ARX_MARGIN_W+1)-1:0] s_rel_thr,
    input  wire [                   `ARX_LEVELS*`ARX_PM_W-1:0] s_pm,
    input  wire [                   `ARX_LEVELS*`ARX_PM_W-1:0] s_second,
    input  wire [                  `ARX_LEVELS*`ARX_SYM_W-1:0] s_pointer_a,
    input  wire [                  `ARX_LEVELS*`ARX_SYM_W-1:0] s_pointer_b,
    output wire [                   `ARX_LEVELS*`ARX_PM_W-1:0] m_pm,
    output wire [                   `ARX_LEVELS*`ARX_PM_W-1:0] m_second,
    output wire [            STEPS*`ARX_LEVELS*`ARX_SYM_W-1:0] m_pred,
    output wire [                2*`ARX_LEVELS*`ARX_REL_W-1:0] m_rel,
    output wire [                  `ARX_LEVELS*`ARX_SYM_W-1:0] m_pointer_a,
    output wire [                  `ARX_LEVELS*`ARX_SYM_W-1:0] m_pointer_b
);

  localparam integer STATES = `ARX_LEVELS;
  localparam integer PM_W = `ARX_PM_W;
  localparam integer BM_W = `ARX_BM_W;
  localparam integer SYM_W = `ARX_SYM_W;
  localparam integer REL_W = `ARX_REL_W;
  localparam integer MARGIN_W = `ARX_MARGIN_W;
  localparam integer LIMIT_W = MARGIN_W + 1;
  localparam integer BM_SET_W = STATES * STATES * BM_W;
  localparam integer PM_SET_W = STATES * PM_W;
  localparam integer SYM_SET_W = STATES * SYM_W;
  localparam integer REL_SET_W = STATES * REL_W;
  localparam integer FIRST_KEPT = ACQ + 1;
  localparam integer LAST_KEPT = ACQ + BLOCK;
  localparam integer POINTER_A = ACQ + BLOCK;
  localparam integer POINTER_B = ACQ + BLOCK / 2;
  localparam [SYM_SET_W-1:0] IDENTITY = {2'd3, 2'd2, 2'd1, 2'd0};

  // reliability of the survivor into each state from its margin
  function [REL_SET_W-1:0] reliability;
    input [PM_SET_W-1:0] second;
    input [PM_SET_W-1:0] pm;
    input [3*LIMIT_W-1:0] threshold;
    integer j;
    integer k;
    reg [PM_W-1:0] diff;
    reg [MARGIN_W-1:0] margin;
    reg [REL_W-1:0] count;
    begin
      reliability = {REL_SET_W{1'b0}};
      for (j = 0; j < STATES; j = j + 1) begin
        diff = second[j*PM_W+:PM_W] - pm[j*PM_W+:PM_W];
        margin = |diff[PM_W-1:MARGIN_W] ? {MARGIN_W{1'b1}} : diff[MARGIN_W-1:0];
        count = {REL_W{1'b0}};
        for (k = 0; k < 3; k = k + 1) begin
          if ({1'b0, margin} >= threshold[k*LIMIT_W+:LIMIT_W]) begin
            count = count + 1'b1;
          end
        end
        reliability[j*REL_W+:REL_W] = count;
      end
    end
  endfunction

  // survivor origin pointer after a step
  function [SYM_SET_W-1:0] follow;
    input integer index;
    input integer start;
    input [SYM_SET_W-1:0] pointer;
    input [SYM_SET_W-1:0] pred;
    integer j;
    begin
      follow = {SYM_SET_W{1'b0}};
      if (index == start) begin
        follow = IDENTITY;
      end else if (index > start) begin
        for (j = 0; j < STATES; j = j + 1) begin
          follow[j*SYM_W+:SYM_W] = pointer[pred[j*SYM_W+:SYM_W]*SYM_W+:SYM_W];
        end
      end
    end
  endfunction

  // two add-compare-select steps
  wire [PM_SET_W-1:0] pm_first;
  wire [SYM_SET_W-1:0] pred_first;
  wire [PM_SET_W-1:0] second_first;
  wire [PM_SET_W-1:0] pm_last;
  wire [SYM_SET_W-1:0] pred_last;
  wire [PM_SET_W-1:0] second_last;

  localparam integer FIRST_RANKED = STEP >= FIRST_KEPT && STEP <= LAST_KEPT ? 1 : 0;
  localparam integer LAST_RANKED = STEP + 1 >= FIRST_KEPT && STEP + 1 <= LAST_KEPT ? 1 : 0;

  arx_mlse_acs #(
      .RUNNER_UP(FIRST_RANKED)
  ) u_acs_first (
      .pm     (s_pm),
      .bm     (s_bm[0+:BM_SET_W]),
      .pm_next(pm_first),
      .pred   (pred_first),
      .second (second_first)
  );

  generate
    if (STEPS == 2) begin : pair
      arx_mlse_acs #(
          .RUNNER_UP(LAST_RANKED)
      ) u_acs_last (
          .pm     (pm_first),
          .bm     (s_bm[BM_SET_W+:BM_SET_W]),
          .pm_next(pm_last),
          .pred   (pred_last),
          .second (second_last)
      );
    end else begin : single
      assign pm_last = pm_first;
      assign pred_last = pred_first;
      assign second_last = second_first;
    end
  endgenerate

  // survivor pointers
  wire [SYM_SET_W-1:0] pointer_a_first;
  wire [SYM_SET_W-1:0] pointer_b_first;
  wire [SYM_SET_W-1:0] pointer_a_next;
  wire [SYM_SET_W-1:0] pointer_b_next;

  assign pointer_a_first = follow(STEP, POINTER_A, s_pointer_a, pred_first);
  assign pointer_b_first = follow(STEP, POINTER_B, s_pointer_b, pred_first);

  generate
    if (STEPS == 2) begin : pair_pointer
      assign pointer_a_next = follow(STEP + 1, POINTER_A, pointer_a_first, pred_last);
      assign pointer_b_next = follow(STEP + 1, POINTER_B, pointer_b_first, pred_last);
    end else begin : single_pointer
      assign pointer_a_next = pointer_a_first;
      assign pointer_b_next = pointer_b_first;
    end
  endgenerate

  // margins of the last step of the previous stage and of the first step here
  wire [REL_SET_W-1:0] rel_previous;
  wire [REL_SET_W-1:0] rel_first;
  wire [PM_SET_W-1:0] second_next;
  wire [STEPS*SYM_SET_W-1:0] pred_next;

  generate
    if (STEP - 1 >= FIRST_KEPT && STEP - 1 <= LAST_KEPT) begin : previous_kept
      assign rel_previous = reliability(s_second, s_pm, s_rel_thr);
    end else begin : previous_dropped
      assign rel_previous = {REL_SET_W{1'b0}};
    end

    if (STEP >= FIRST_KEPT && STEP <= LAST_KEPT) begin : first_kept
      assign rel_first = reliability(second_first, pm_first, s_rel_thr);
      assign pred_next[0+:SYM_SET_W] = pred_first;
    end else begin : first_dropped
      assign rel_first = {REL_SET_W{1'b0}};
      assign pred_next[0+:SYM_SET_W] = {SYM_SET_W{1'b0}};
    end

    if (STEPS == 2 && STEP + 1 >= FIRST_KEPT && STEP + 1 <= LAST_KEPT) begin : last_kept
      assign second_next = second_last;
      assign pred_next[SYM_SET_W+:SYM_SET_W] = pred_last;
    end else if (STEPS == 2) begin : last_dropped
      assign second_next = {PM_SET_W{1'b0}};
      assign pred_next[SYM_SET_W+:SYM_SET_W] = {SYM_SET_W{1'b0}};
    end else begin : last_absent
      assign second_next = {PM_SET_W{1'b0}};
    end
  endgenerate

  // stage registers
  reg [PM_SET_W-1:0] pm_reg;
  reg [PM_SET_W-1:0] second_reg;
  reg [STEPS*SYM_SET_W-1:0] pred_reg;
  reg [2*REL_SET_W-1:0] rel_reg;
  reg [SYM_SET_W-1:0] pointer_a_reg;
  reg [SYM_SET_W-1:0] pointer_b_reg;

  always @(posedge clk) begin
    pm_reg        <= pm_last;
    second_reg    <= second_next;
    pred_reg      <= pred_next;
    rel_reg       <= {rel_first, rel_previous};
    pointer_a_reg <= pointer_a_next;
    pointer_b_reg <= pointer_b_next;
  end

  assign m_pm = pm_reg;
  assign m_second = second_reg;
  assign m_pred = pred_reg;
  assign m_rel = rel_reg;
  assign m_pointer_a = pointer_a_reg;
  assign m_pointer_b = pointer_b_reg;

  // inputs and results that some steps of the window leave unused
  wire unused_ok;

  assign unused_ok = &{1'b0, s_second, s_rel_thr, s_pointer_a, s_pointer_b, second_first,
                       second_last, pred_last};

endmodule
