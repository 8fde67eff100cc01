`include "arx_defs.vh"

module arx_ffe_word #(
    parameter integer LANES       = 144,
    parameter integer GROUP_LANES = 9,
    parameter integer DIGITS      = 5,
    parameter integer DIGIT_W     = 3,
    parameter integer ACC_W       = 22
) (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire [(`ARX_TAPS-1)*`ARX_SAMPLE_W-1:0] s_tail,
    input  wire                                   s_valid,
    input  wire [      `ARX_TAPS*`ARX_COEF_W-1:0] coef_shadow,
    input  wire                                   coef_commit,
    output wire [      `ARX_TAPS*`ARX_COEF_W-1:0] coef_active,
    output wire [   `ARX_TAPS*DIGITS*DIGIT_W-1:0] digits,
    output wire [  (LANES/GROUP_LANES)*ACC_W-1:0] correction,
    output wire [(`ARX_TAPS-1)*`ARX_SAMPLE_W-1:0] history,
    output wire                                   m_valid,
    output wire                                   m_version
);

  localparam integer GROUPS = LANES / GROUP_LANES;
  localparam integer HISTORY = `ARX_TAPS - 1;
  localparam integer ROW_W = `ARX_SAMPLE_W + 1;
  localparam integer COUNT_W = 32;
  localparam integer SET_W = `ARX_TAPS * `ARX_COEF_W;
  localparam integer DIGIT_SET_W = `ARX_TAPS * DIGITS * DIGIT_W;

  // radix-4 booth digit as {negate, double, single}
  function automatic [DIGITS*DIGIT_W-1:0] booth_digits;
    input [`ARX_COEF_W-1:0] coef;
    reg [`ARX_COEF_W:0] extended;
    reg [2:0] triple;
    integer digit;
    begin
      booth_digits = {(DIGITS * DIGIT_W) {1'b0}};
      extended = {coef, 1'b0};
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin
        triple = extended[2*digit+:3];
        booth_digits[digit*DIGIT_W+2] = triple[2];
        booth_digits[digit*DIGIT_W+1] = (triple == 3'b100) || (triple == 3'b011);
        booth_digits[digit*DIGIT_W+0] = triple[1] ^ triple[0];
      end
    end
  endfunction

  function automatic [DIGIT_SET_W-1:0] booth_set;
    input [SET_W-1:0] set;
    integer index;
    begin
      booth_set = {DIGIT_SET_W{1'b0}};
      for (index = 0; index < `ARX_TAPS; index = index + 1) begin
        booth_set[index*DIGITS*DIGIT_W+:DIGITS*DIGIT_W] =
            booth_digits(set[index*`ARX_COEF_W+:`ARX_COEF_W]);
      end
    end
  endfunction

  // coverage is off here, because these functions only compute parameters during elaboration
  /* verilator coverage_off */
  // rounding half minus the bias of every inverted row sign bit
  function automatic [ACC_W-1:0] correction_base;
    input integer taps;
    integer digit;
    integer total;
    begin
      total = 1 << (`ARX_COEF_FRAC - 1);
      for (digit = 0; digit < DIGITS; digit = digit + 1) begin
        total = total - taps * (1 << (ROW_W - 1 + 2 * digit));
      end
      correction_base = total[ACC_W-1:0];
    end
  endfunction

  function automatic [ACC_W-1:0] correction_of;
    input [DIGIT_SET_W-1:0] digit_set;
    integer index;
    integer digit;
    begin
      correction_of = correction_base(`ARX_TAPS);
      for (index = 0; index < `ARX_TAPS; index = index + 1) begin
        for (digit = 0; digit < DIGITS; digit = digit + 1) begin
          if (digit_set[(index*DIGITS+digit)*DIGIT_W+2]) begin
            correction_of = correction_of + (1 << (2 * digit));
          end
        end
      end
    end
  endfunction

  // the negate flags of every tap in the even columns
  function automatic [ACC_W*COUNT_W-1:0] negate_heights;
    input integer taps;
    integer column;
    begin
      negate_heights = {(ACC_W * COUNT_W) {1'b0}};
      for (column = 0; column < 2 * DIGITS; column = column + 2) begin
        negate_heights[column*COUNT_W+:COUNT_W] = $unsigned(taps);
      end
    end
  endfunction

  function automatic [SET_W-1:0] reset_set;
    input integer main_tap;
    begin
      reset_set = {SET_W{1'b0}};
      reset_set[main_tap*`ARX_COEF_W+:`ARX_COEF_W] = `ARX_COEF_MAIN_RST;
    end
  endfunction
  /* verilator coverage_on */

  localparam [SET_W-1:0] COEF_RESET = reset_set(`ARX_MAIN_TAP);
  localparam [DIGIT_SET_W-1:0] DIGIT_RESET = booth_set(COEF_RESET);
  localparam [ACC_W-1:0] CORRECTION_RESET = correction_of(DIGIT_RESET);
  localparam [ACC_W-1:0] CORRECTION_BASE = correction_base(`ARX_TAPS);
  localparam [ACC_W*COUNT_W-1:0] NEGATE_HEIGHTS = negate_heights(`ARX_TAPS);

  reg  [                SET_W-1:0] coef_active_reg;
  reg  [          DIGIT_SET_W-1:0] digit_reg;
  (* keep *) reg [GROUPS*ACC_W-1:0] correction_reg;
  reg  [HISTORY*`ARX_SAMPLE_W-1:0] history_reg;
  reg                              valid_stage_reg;
  reg                              valid_reg;
  reg                              version_reg;
  reg                              version_stage_reg;
  reg                              version_out_reg;

  wire [          DIGIT_SET_W-1:0] digit_shadow;
  wire [     `ARX_TAPS*DIGITS-1:0] negate_flags;
  wire [              2*ACC_W-1:0] negate_sum;
  wire [                ACC_W-1:0] correction_shadow;

  wire [                SET_W-1:0] coef_next;
  wire [          DIGIT_SET_W-1:0] digit_next;
  wire [         GROUPS*ACC_W-1:0] correction_next;

  genvar tap;
  genvar position;

  // shadow recoding
  assign digit_shadow = booth_set(coef_shadow);

  // negate flags of digit i of every tap go to column 2i
  generate
    for (tap = 0; tap < `ARX_TAPS; tap = tap + 1) begin : g_negate
      for (position = 0; position < DIGITS; position = position + 1) begin : g_digit
        assign negate_flags[position*`ARX_TAPS+tap] = digit_shadow[(tap*DIGITS+position)*DIGIT_W+2];
      end
    end
  endgenerate

  arx_ffe_csa_tree #(
      .COLUMNS   (ACC_W),
      .WIDTH     (1),
      .BITS      (`ARX_TAPS * DIGITS),
      .COUNT_W   (COUNT_W),
      .HEIGHTS   (NEGATE_HEIGHTS),
      .SPLIT_ROWS(0)
  ) u_negate_tree (
      .clk     (clk),
      .in_bits (negate_flags),
      .out_rows(negate_sum)
  );

  assign correction_shadow = CORRECTION_BASE + negate_sum[ACC_W-1:0] + negate_sum[2*ACC_W-1:ACC_W];

  // active set
  assign coef_next = coef_commit ? coef_shadow : coef_active_reg;
  assign digit_next = coef_commit ? digit_shadow : digit_reg;
  assign correction_next = coef_commit ? {GROUPS{correction_shadow}} : correction_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      coef_active_reg <= COEF_RESET;
      digit_reg <= DIGIT_RESET;
      correction_reg <= {GROUPS{CORRECTION_RESET}};
    end else begin
      coef_active_reg <= coef_next;
      digit_reg <= digit_next;
      correction_reg <= correction_next;
    end
  end

  assign coef_active = coef_active_reg;
  assign digits = digit_reg;
  assign correction = correction_reg;

  // previous word tail
  always @(posedge clk) begin
    history_reg <= s_tail;
  end

  assign history = history_reg;

  // valid flag and table version
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_stage_reg <= 1'b0;
      valid_reg <= 1'b0;
      version_reg <= 1'b0;
    end else begin
      valid_stage_reg <= s_valid;
      valid_reg <= valid_stage_reg;
      version_reg <= version_reg ^ coef_commit;
    end
  end

  // the version of a word travels with it like its data
  always @(posedge clk) begin
    version_stage_reg <= version_reg;
    version_out_reg   <= version_stage_reg;
  end

  assign m_valid   = valid_reg;
  assign m_version = version_out_reg;

endmodule
