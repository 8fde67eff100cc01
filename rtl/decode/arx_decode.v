`include "arx_defs.vh"

module arx_decode #(
    parameter integer LANES = 144
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [LANES*`ARX_SYM_W-1:0] s_dec,
    input  wire [LANES*`ARX_REL_W-1:0] s_rel,
    input  wire                        s_valid,
    input  wire                        link_up,
    input  wire                        cfg_precode,
    input  wire                        cfg_bit_swap,
    output wire [LANES*`ARX_SYM_W-1:0] m_data,
    output wire [LANES*`ARX_REL_W-1:0] m_rel,
    output wire                        m_valid
);

  localparam integer SYM_W = `ARX_SYM_W;
  localparam integer WORD_W = LANES * `ARX_SYM_W;
  localparam integer REL_WORD_W = LANES * `ARX_REL_W;
  localparam [WORD_W-1:0] LOW_MASK = {LANES{2'b01}};
  localparam [WORD_W-1:0] HIGH_MASK = {LANES{2'b10}};

  reg  [     SYM_W-1:0] last_reg;
  reg  [    WORD_W-1:0] data_reg;
  reg  [REL_WORD_W-1:0] rel_reg;
  reg                   valid_reg;
  wire [    WORD_W-1:0] previous;
  wire [    WORD_W-1:0] sum;
  wire [    WORD_W-1:0] index;
  wire [    WORD_W-1:0] gray;
  wire [    WORD_W-1:0] swapped;
  wire [    WORD_W-1:0] data_next;

  // precoder inverse, lane-wise sum mod 4
  assign previous = {s_dec[WORD_W-SYM_W-1:0], last_reg};
  assign sum = s_dec ^ previous ^ ((s_dec & previous & LOW_MASK) << 1);
  assign index = cfg_precode ? sum : s_dec;

  // gray code and bit order
  assign gray = index ^ ((index & HIGH_MASK) >> 1);
  assign swapped = ((gray & LOW_MASK) << 1) | ((gray & HIGH_MASK) >> 1);
  assign data_next = cfg_bit_swap ? swapped : gray;

  always @(posedge clk) begin
    last_reg <= s_dec[WORD_W-1-:SYM_W];
    data_reg <= data_next;
    rel_reg  <= s_rel;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= s_valid & link_up;
    end
  end

  assign m_data  = data_reg;
  assign m_rel   = rel_reg;
  assign m_valid = valid_reg;

endmodule
