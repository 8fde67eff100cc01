`include "arx_defs.vh"

module arx_cdr_ted #(
    parameter integer LANES = 144
) (
    input  wire                                    clk,
    input  wire [            LANES*`ARX_SYM_W-1:0] s_dec,
    input  wire [            LANES*`ARX_ERR_W-1:0] s_err,
    output wire [`ARX_SLICES*`ARX_SLICE_TED_W-1:0] m_slice_ted,
    output wire [                  `ARX_TED_W-1:0] m_ted
);

  localparam integer SYM_W = `ARX_SYM_W;
  localparam integer ERR_W = `ARX_ERR_W;
  localparam integer TED_W = `ARX_TED_W;
  localparam integer SLICE_W = `ARX_SLICE_TED_W;
  localparam integer SLICES = `ARX_SLICES;
  localparam integer PER_SLICE = LANES / SLICES;
  localparam integer TERM_W = 2 * TED_W;

  // last lane waits for the first decision of the next word
  reg  [         ERR_W-1:0] last_err_reg;
  reg  [         SYM_W-1:0] last_dec_reg;
  reg  [         SYM_W-1:0] before_last_dec_reg;

  reg  [SLICES*SLICE_W-1:0] slice_ted_reg;
  reg  [         TED_W-1:0] ted_reg;

  wire [  LANES*TERM_W-1:0] lane_terms;
  wire [         LANES-1:0] lane_twos;
  wire [2*SLICES*TED_W-1:0] slice_partials;
  wire [SLICES*SLICE_W-1:0] slice_ted_next;
  wire [         TED_W-1:0] word_sum;
  wire [         TED_W-1:0] word_carry;

  always @(posedge clk) begin
    last_err_reg        <= s_err[(LANES-1)*ERR_W+:ERR_W];
    last_dec_reg        <= s_dec[(LANES-1)*SYM_W+:SYM_W];
    before_last_dec_reg <= s_dec[(LANES-2)*SYM_W+:SYM_W];
  end

  genvar lane;
  genvar slice;
  genvar member;

  // per-lane products as two partial terms
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : product
      wire [ERR_W-1:0] error;
      wire [SYM_W-1:0] dec_before;
      wire [SYM_W-1:0] dec_after;

      if (lane == LANES - 1) begin : carried
        assign error      = last_err_reg;
        assign dec_before = before_last_dec_reg;
        assign dec_after  = s_dec[SYM_W-1:0];
      end else if (lane == 0) begin : first
        assign error      = s_err[ERR_W-1:0];
        assign dec_before = last_dec_reg;
        assign dec_after  = s_dec[2*SYM_W-1:SYM_W];
      end else begin : inner
        assign error      = s_err[lane*ERR_W+:ERR_W];
        assign dec_before = s_dec[(lane-1)*SYM_W+:SYM_W];
        assign dec_after  = s_dec[(lane+1)*SYM_W+:SYM_W];
      end

      wire negative = dec_before < dec_after;
      wire [SYM_W-1:0] magnitude = negative ? dec_after - dec_before : dec_before - dec_after;

      // A negative term is taken as the inverted error, -e - 1, to keep the carry of the negation
      // off the error path. The missing one goes into the free low bit of the doubled term, and the
      // missing two of the doubled term into the slice's count of twos.
      wire [ERR_W:0] error_wide = {error[ERR_W-1], error};
      wire [ERR_W:0] error_signed = error_wide ^ {(ERR_W + 1) {negative}};
      wire [TED_W-1:0] single = {{(TED_W - ERR_W - 1) {error_signed[ERR_W]}}, error_signed};

      assign lane_terms[lane*TERM_W+:TED_W] = magnitude[0] ? single : {TED_W{1'b0}};
      assign lane_terms[lane*TERM_W+TED_W+:TED_W] = {
        magnitude[1] ? single[TED_W-2:0] : {(TED_W - 1) {1'b0}}, negative & magnitude[0]
      };
      assign lane_twos[lane] = negative & magnitude[1];
    end
  endgenerate

  // per-slice trees, lane n belongs to slice (n - 4) mod 36
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : slice_sum
      wire    [PER_SLICE*TERM_W+TED_W-1:0] operands;
      wire    [                 TED_W-1:0] sum;
      wire    [                 TED_W-1:0] carry;
      wire    [             PER_SLICE-1:0] twos;
      reg     [                 TED_W-1:0] twos_count;
      integer                              index;

      for (member = 0; member < PER_SLICE; member = member + 1) begin : gather
        assign operands[member*TERM_W+:TERM_W] =
            lane_terms[(((slice + 4) % SLICES) + member * SLICES)*TERM_W+:TERM_W];
        assign twos[member] = lane_twos[((slice+4)%SLICES)+member*SLICES];
      end

      always @* begin
        twos_count = {TED_W{1'b0}};
        for (index = 0; index < PER_SLICE; index = index + 1) begin
          twos_count = twos_count + {{(TED_W - 1) {1'b0}}, twos[index]};
        end
      end

      assign operands[PER_SLICE*TERM_W+:TED_W] = {twos_count[TED_W-2:0], 1'b0};

      arx_cdr_adder_tree #(
          .OPERANDS(2 * PER_SLICE + 1),
          .WIDTH   (TED_W)
      ) u_tree (
          .operands(operands),
          .sum     (sum),
          .carry   (carry)
      );

      assign slice_partials[(2*slice)*TED_W+:TED_W]   = sum;
      assign slice_partials[(2*slice+1)*TED_W+:TED_W] = carry;
      assign slice_ted_next[slice*SLICE_W+:SLICE_W]   = sum[SLICE_W-1:0] + carry[SLICE_W-1:0];
    end
  endgenerate

  // word total from the slice partials
  arx_cdr_adder_tree #(
      .OPERANDS(2 * SLICES),
      .WIDTH   (TED_W)
  ) u_word_tree (
      .operands(slice_partials),
      .sum     (word_sum),
      .carry   (word_carry)
  );

  always @(posedge clk) begin
    slice_ted_reg <= slice_ted_next;
    ted_reg       <= word_sum + word_carry;
  end

  assign m_slice_ted = slice_ted_reg;
  assign m_ted = ted_reg;

endmodule
