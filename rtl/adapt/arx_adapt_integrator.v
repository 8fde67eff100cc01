module arx_adapt_integrator #(
    parameter integer VALUE_W = 10,
    parameter integer FRAC = 12,
    parameter [VALUE_W-1:0] RESET_VALUE = {VALUE_W{1'b0}}
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               update,
    input  wire               up,
    input  wire [     FRAC:0] step,
    input  wire               keep,
    input  wire               restore,
    input  wire               load,
    input  wire [VALUE_W-1:0] load_value,
    input  wire [VALUE_W-1:0] lower,
    input  wire [VALUE_W-1:0] upper,
    output wire [VALUE_W-1:0] m_value
);

  localparam integer WIDTH = VALUE_W + FRAC;
  localparam integer WIDE_W = WIDTH + 1;

  reg [WIDTH-1:0] work_reg;
  reg [WIDTH-1:0] kept_reg;

  // bounds and sources, one bit wider so that a step past a rail is still ordered
  wire [WIDE_W-1:0] lower_wide = {lower[VALUE_W-1], lower, {FRAC{1'b0}}};
  wire [WIDE_W-1:0] upper_wide = {upper[VALUE_W-1], upper, {FRAC{1'b0}}};
  wire [WIDE_W-1:0] work_wide = {work_reg[WIDTH-1], work_reg};
  wire [WIDE_W-1:0] kept_wide = {kept_reg[WIDTH-1], kept_reg};
  wire [WIDE_W-1:0] load_wide = {load_value[VALUE_W-1], load_value, {FRAC{1'b0}}};
  wire [WIDE_W-1:0] step_wide = {{(WIDE_W - FRAC - 1) {1'b0}}, step};

  wire [WIDE_W-1:0] moved =
      !update ? work_wide : (up ? work_wide + step_wide : work_wide - step_wide);

  wire [WIDE_W-1:0] work_source = load ? load_wide : (restore ? kept_wide : moved);
  wire [WIDE_W-1:0] kept_source = load ? load_wide : (keep ? moved : kept_wide);

  function [WIDTH-1:0] clamp;
    input [WIDE_W-1:0] value;
    input [WIDE_W-1:0] low;
    input [WIDE_W-1:0] high;
    begin
      if ($signed(value) > $signed(high)) begin
        clamp = high[WIDTH-1:0];
      end else if ($signed(value) < $signed(low)) begin
        clamp = low[WIDTH-1:0];
      end else begin
        clamp = value[WIDTH-1:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      work_reg <= {RESET_VALUE, {FRAC{1'b0}}};
      kept_reg <= {RESET_VALUE, {FRAC{1'b0}}};
    end else begin
      work_reg <= clamp(work_source, lower_wide, upper_wide);
      kept_reg <= clamp(kept_source, lower_wide, upper_wide);
    end
  end

  assign m_value = kept_reg[WIDTH-1:FRAC];

endmodule
