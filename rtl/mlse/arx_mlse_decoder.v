`include "arx_defs.vh"

module arx_mlse_decoder #(
    parameter integer ACQ = `ARX_ACQ,
    parameter integer BLOCK = `ARX_BLOCK,
    parameter integer TRUNC = `ARX_TRUNC,
    parameter integer WINDOW = ACQ + BLOCK + TRUNC,
    parameter integer STAGES = (WINDOW + 1) / 2
) (
    input  wire                                                  clk,
    input  wire [    WINDOW*`ARX_LEVELS*`ARX_LEVELS*`ARX_BM_W-1:0] s_bm,
    input  wire [                  STAGES*3*(`ARX_MARGIN_W+1)-1:0] s_rel_thr,
    output wire [                            BLOCK*`ARX_SYM_W-1:0] m_dec,
    output wire [                            BLOCK*`ARX_REL_W-1:0] m_rel
);

  localparam integer STATES = `ARX_LEVELS;
  localparam integer PM_W = `ARX_PM_W;
  localparam integer BM_W = `ARX_BM_W;
  localparam integer SYM_W = `ARX_SYM_W;
  localparam integer REL_W = `ARX_REL_W;
  localparam integer THR_W = 3 * (`ARX_MARGIN_W + 1);
  localparam integer BM_SET_W = STATES * STATES * BM_W;
  localparam integer PM_SET_W = STATES * PM_W;
  localparam integer SYM_SET_W = STATES * SYM_W;
  localparam integer REL_SET_W = STATES * REL_W;
  localparam integer FIRST_KEPT = ACQ + 1;
  localparam integer LAST_KEPT = ACQ + BLOCK;
  localparam integer POINTER_A = ACQ + BLOCK;
  localparam integer POINTER_B = ACQ + BLOCK / 2;

  // stage chain, element 0 is the start of the window
  wire [(STAGES+1)*PM_SET_W-1:0] pm_chain;
  wire [(STAGES+1)*PM_SET_W-1:0] second_chain;
  wire [(STAGES+1)*SYM_SET_W-1:0] pointer_a_chain;
  wire [(STAGES+1)*SYM_SET_W-1:0] pointer_b_chain;
  wire [STAGES*2*SYM_SET_W-1:0] stage_pred;
  wire [STAGES*2*REL_SET_W-1:0] stage_rel;

  assign pm_chain[0+:PM_SET_W] = {PM_SET_W{1'b0}};
  assign second_chain[0+:PM_SET_W] = {PM_SET_W{1'b0}};
  assign pointer_a_chain[0+:SYM_SET_W] = {SYM_SET_W{1'b0}};
  assign pointer_b_chain[0+:SYM_SET_W] = {SYM_SET_W{1'b0}};

  genvar s;

  generate
    for (s = 0; s < STAGES; s = s + 1) begin : stage
      localparam integer STEP = 2 * s;
      localparam integer STEPS = STEP + 1 < WINDOW ? 2 : 1;

      wire [STEPS*SYM_SET_W-1:0] pred;

      arx_mlse_stage #(
          .STEP (STEP),
          .STEPS(STEPS),
          .ACQ  (ACQ),
          .BLOCK(BLOCK)
      ) u_stage (
          .clk        (clk),
          .s_bm       (s_bm[STEP*BM_SET_W+:STEPS*BM_SET_W]),
          .s_rel_thr  (s_rel_thr[s*THR_W+:THR_W]),
          .s_pm       (pm_chain[s*PM_SET_W+:PM_SET_W]),
          .s_second   (second_chain[s*PM_SET_W+:PM_SET_W]),
          .s_pointer_a(pointer_a_chain[s*SYM_SET_W+:SYM_SET_W]),
          .s_pointer_b(pointer_b_chain[s*SYM_SET_W+:SYM_SET_W]),
          .m_pm       (pm_chain[(s+1)*PM_SET_W+:PM_SET_W]),
          .m_second   (second_chain[(s+1)*PM_SET_W+:PM_SET_W]),
          .m_pred     (pred),
          .m_rel      (stage_rel[s*2*REL_SET_W+:2*REL_SET_W]),
          .m_pointer_a(pointer_a_chain[(s+1)*SYM_SET_W+:SYM_SET_W]),
          .m_pointer_b(pointer_b_chain[(s+1)*SYM_SET_W+:SYM_SET_W])
      );

      if (STEPS == 2) begin : pair
        assign stage_pred[s*2*SYM_SET_W+:2*SYM_SET_W] = pred;
      end else begin : single
        assign stage_pred[s*2*SYM_SET_W+:2*SYM_SET_W] = {{SYM_SET_W{1'b0}}, pred};
      end
    end
  endgenerate

  // survivor store, every kept step delayed to the end of the window
  wire [BLOCK*SYM_SET_W-1:0] store_pred;
  wire [BLOCK*REL_SET_W-1:0] store_rel;

  genvar t;

  generate
    for (t = FIRST_KEPT; t <= LAST_KEPT; t = t + 1) begin : kept
      localparam integer SLOT = t - FIRST_KEPT;
      localparam integer PRED_STAGE = t / 2;
      localparam integer PRED_DELAY = STAGES - 1 - PRED_STAGE;

      // the margin of an odd step is formed in the stage after its own
      localparam integer REL_STAGE = (t + 1) / 2;
      localparam integer REL_ELEMENT = 1 - t % 2;
      localparam integer REL_DELAY = STAGES - 1 - REL_STAGE;

      wire [SYM_SET_W-1:0] pred_source;
      wire [REL_SET_W-1:0] rel_source;

      assign pred_source = stage_pred[(PRED_STAGE*2+t%2)*SYM_SET_W+:SYM_SET_W];
      assign rel_source = stage_rel[(REL_STAGE*2+REL_ELEMENT)*REL_SET_W+:REL_SET_W];

      if (PRED_DELAY == 0) begin : pred_direct
        assign store_pred[SLOT*SYM_SET_W+:SYM_SET_W] = pred_source;
      end else begin : pred_delayed
        arx_mlse_delay #(
            .WIDTH(SYM_SET_W),
            .DEPTH(PRED_DELAY)
        ) u_delay (
            .clk(clk),
            .d  (pred_source),
            .q  (store_pred[SLOT*SYM_SET_W+:SYM_SET_W])
        );
      end

      if (REL_DELAY == 0) begin : rel_direct
        assign store_rel[SLOT*REL_SET_W+:REL_SET_W] = rel_source;
      end else begin : rel_delayed
        arx_mlse_delay #(
            .WIDTH(REL_SET_W),
            .DEPTH(REL_DELAY)
        ) u_delay (
            .clk(clk),
            .d  (rel_source),
            .q  (store_rel[SLOT*REL_SET_W+:REL_SET_W])
        );
      end
    end
  endgenerate

  // Best final state, the lowest index on a tie. The path metrics are ranked by the compares of an
  // add-compare-select step with zero branch metrics, written out here so that no adder or
  // runner-up select of a kept step module is built for them.
  function [SYM_W-1:0] best_state;
    input [PM_SET_W-1:0] pm;
    integer a;
    integer b;
    reg [PM_W-1:0] diff;
    reg [STATES*STATES-1:0] beaten;
    begin
      beaten = {(STATES * STATES) {1'b0}};
      for (a = 0; a < STATES - 1; a = a + 1) begin
        for (b = a + 1; b < STATES; b = b + 1) begin
          diff = pm[b*PM_W+:PM_W] - pm[a*PM_W+:PM_W];
          beaten[a*STATES+b] = diff[PM_W-1];
          beaten[b*STATES+a] = ~diff[PM_W-1];
        end
      end
      best_state = {SYM_W{1'b0}};
      for (a = 0; a < STATES; a = a + 1) begin
        if (~|beaten[a*STATES+:STATES]) begin
          best_state = best_state | a[SYM_W-1:0];
        end
      end
    end
  endfunction

  wire [SYM_W-1:0] best;

  assign best = best_state(pm_chain[STAGES*PM_SET_W+:PM_SET_W]);

  // traceback in two halves, each from its own survivor pointer
  wire [SYM_SET_W-1:0] pointer_a;
  wire [SYM_SET_W-1:0] pointer_b;

  assign pointer_a = pointer_a_chain[STAGES*SYM_SET_W+:SYM_SET_W];
  assign pointer_b = pointer_b_chain[STAGES*SYM_SET_W+:SYM_SET_W];

  reg [BLOCK*SYM_W-1:0] dec_next;
  reg [BLOCK*REL_W-1:0] rel_next;
  integer state;
  integer step;

  always @* begin
    dec_next = {(BLOCK * SYM_W) {1'b0}};
    rel_next = {(BLOCK * REL_W) {1'b0}};

    state = {30'd0, pointer_a[best*SYM_W+:SYM_W]};
    for (step = POINTER_A; step > POINTER_B; step = step - 1) begin
      rel_next[(step-FIRST_KEPT)*REL_W+:REL_W] =
          store_rel[((step-FIRST_KEPT)*STATES+state)*REL_W+:REL_W];
      dec_next[(step-FIRST_KEPT)*SYM_W+:SYM_W] =
          store_pred[((step-FIRST_KEPT)*STATES+state)*SYM_W+:SYM_W];
      state = {30'd0, dec_next[(step-FIRST_KEPT)*SYM_W+:SYM_W]};
    end

    state = {30'd0, pointer_b[best*SYM_W+:SYM_W]};
    for (step = POINTER_B; step > ACQ; step = step - 1) begin
      rel_next[(step-FIRST_KEPT)*REL_W+:REL_W] =
          store_rel[((step-FIRST_KEPT)*STATES+state)*REL_W+:REL_W];
      dec_next[(step-FIRST_KEPT)*SYM_W+:SYM_W] =
          store_pred[((step-FIRST_KEPT)*STATES+state)*SYM_W+:SYM_W];
      state = {30'd0, dec_next[(step-FIRST_KEPT)*SYM_W+:SYM_W]};
    end
  end

  reg [BLOCK*SYM_W-1:0] dec_reg;
  reg [BLOCK*REL_W-1:0] rel_reg;

  always @(posedge clk) begin
    dec_reg <= dec_next;
    rel_reg <= rel_next;
  end

  assign m_dec = dec_reg;
  assign m_rel = rel_reg;

  // the truncation steps carry no survivors and the last pairs of the chain are never read
  wire unused_ok;

  assign unused_ok = &{1'b0, second_chain, stage_pred, stage_rel, pm_chain, pointer_a_chain,
                       pointer_b_chain};

endmodule
