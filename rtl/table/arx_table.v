`include "arx_defs.vh"

module arx_table (
    input  wire                                                            clk,
    input  wire                                                            rst_n,
    input  wire [                            `ARX_LEVELS*`ARX_LEVEL_W-1:0] level,
    input  wire [                                          `ARX_RHO_W-1:0] rho,
    input  wire                                                            commit,
    output wire                                                            m_version,
    output wire                                                            m_ready,
    output wire                                                            m_ready_early,
    output wire [                 `ARX_BANKS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] m_level,
    output wire [     `ARX_BANKS*`ARX_LEVELS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] m_expected,
    output wire [`ARX_BANKS*`ARX_LEVELS*(`ARX_LEVELS-1)*`ARX_THRESH_W-1:0] m_threshold,
    output wire [                              `ARX_BANKS*`ARX_OUTER_W-1:0] m_outer,
    output wire [                              `ARX_BANKS*`ARX_RECIP_W-1:0] m_recip
);

  localparam integer BANKS = `ARX_BANKS;
  localparam integer LEVELS = `ARX_LEVELS;
  localparam integer BOUNDS = `ARX_LEVELS - 1;
  localparam integer LEVEL_W = `ARX_LEVEL_W;
  localparam integer RHO_W = `ARX_RHO_W;
  localparam integer SHIFT_W = `ARX_LEVEL_W + 1;
  localparam integer THRESH_W = `ARX_THRESH_W;
  localparam integer PRODUCT_W = `ARX_LEVEL_W + `ARX_RHO_W;
  localparam integer RHO_FRAC = `ARX_RHO_FRAC;
  localparam integer SET_W = LEVELS * LEVEL_W;
  localparam integer TABLE_W = LEVELS * LEVELS * LEVEL_W;
  localparam integer THRESH_TABLE_W = LEVELS * BOUNDS * THRESH_W;
  localparam integer DRAIN = `ARX_TABLE_DRAIN;
  localparam integer DRAIN_W = $clog2(DRAIN);
  localparam signed [PRODUCT_W-1:0] ROUND = 1 << (RHO_FRAC - 1);
  localparam [SET_W-1:0] LEVEL_RESET = {
    `ARX_LEVEL3_RST, `ARX_LEVEL2_RST, `ARX_LEVEL1_RST, `ARX_LEVEL0_RST
  };
  localparam integer DRAIN_LAST = DRAIN - 1;
  localparam integer OUTER_W = `ARX_OUTER_W;
  localparam integer RECIP_W = `ARX_RECIP_W;
  localparam integer SEED_W = 13;
  localparam [OUTER_W-1:0] OUTER_MIN = `ARX_OUTER_MIN;

  // 2^(RECIP_FRAC+4) OUTER_REF / (16.5 + m), the reciprocal at the middle of each mantissa step
  function automatic [SEED_W-1:0] recip_seed;
    input [3:0] index;
    begin
      case (index)
        4'd0: recip_seed = 13'd5958;
        4'd1: recip_seed = 13'd5617;
        4'd2: recip_seed = 13'd5314;
        4'd3: recip_seed = 13'd5041;
        4'd4: recip_seed = 13'd4795;
        4'd5: recip_seed = 13'd4572;
        4'd6: recip_seed = 13'd4369;
        4'd7: recip_seed = 13'd4183;
        4'd8: recip_seed = 13'd4012;
        4'd9: recip_seed = 13'd3855;
        4'd10: recip_seed = 13'd3710;
        4'd11: recip_seed = 13'd3575;
        4'd12: recip_seed = 13'd3449;
        4'd13: recip_seed = 13'd3332;
        4'd14: recip_seed = 13'd3223;
        default: recip_seed = 13'd3121;
      endcase
    end
  endfunction

  reg  [BANKS*SET_W-1:0] level_reg;
  reg  [BANKS*RHO_W-1:0] rho_reg;
  reg                    version_reg;
  reg                    ready_reg;
  reg  [    DRAIN_W-1:0] drain_reg;
  wire                   accept;
  wire                   spare;

  // bank load and drain
  assign accept = commit & ready_reg;
  assign spare  = ~version_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg   <= {BANKS{LEVEL_RESET}};
      rho_reg     <= {BANKS{`ARX_RHO_RST}};
      version_reg <= 1'b0;
      ready_reg   <= 1'b1;
      drain_reg   <= {DRAIN_W{1'b0}};
    end else if (accept) begin
      level_reg[spare*SET_W+:SET_W] <= level;
      rho_reg[spare*RHO_W+:RHO_W]   <= rho;
      version_reg                   <= spare;
      ready_reg                     <= 1'b0;
      drain_reg                     <= DRAIN_LAST[DRAIN_W-1:0];
    end else if (!ready_reg) begin
      ready_reg <= drain_reg == {DRAIN_W{1'b0}};
      drain_reg <= drain_reg - 1'b1;
    end
  end

  // derived tables of both banks
  genvar bank;
  genvar i;
  genvar j;
  genvar k;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire [         SET_W-1:0] targets = level_reg[bank*SET_W+:SET_W];
      wire [         RHO_W-1:0] gain = rho_reg[bank*RHO_W+:RHO_W];
      wire [       TABLE_W-1:0] expected_next;
      wire [THRESH_TABLE_W-1:0] threshold_next;
      reg  [       TABLE_W-1:0] expected_reg;
      reg  [THRESH_TABLE_W-1:0] threshold_reg;
      reg  [       OUTER_W-1:0] outer_reg;
      reg  [       RECIP_W-1:0] recip_reg;

      // threshold midpoints
      for (k = 0; k < BOUNDS; k = k + 1) begin : g_bound
        // the dropped bit is the arithmetic shift
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [  LEVEL_W:0] pair;
        /* verilator lint_on UNUSEDSIGNAL */
        wire signed [LEVEL_W-1:0] lower;
        wire signed [LEVEL_W-1:0] upper;
        wire signed [LEVEL_W-1:0] theta;

        assign lower = targets[k*LEVEL_W+:LEVEL_W];
        assign upper = targets[(k+1)*LEVEL_W+:LEVEL_W];
        assign pair  = lower + upper;
        assign theta = pair[LEVEL_W:1];
      end

      for (i = 0; i < LEVELS; i = i + 1) begin : g_row
        wire signed [PRODUCT_W-1:0] product;
        // the dropped bits are the arithmetic shift
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [PRODUCT_W-1:0] rounded;
        /* verilator lint_on UNUSEDSIGNAL */
        wire signed [  SHIFT_W-1:0] shift;

        // postcursor shift of row i
        assign product = $signed(gain) * $signed(targets[i*LEVEL_W+:LEVEL_W]);
        assign rounded = product + ROUND;
        assign shift   = rounded[PRODUCT_W-1:RHO_FRAC];

        // expected values, saturated
        for (j = 0; j < LEVELS; j = j + 1) begin : g_column
          wire signed [SHIFT_W-1:0] sum;

          assign sum = $signed(targets[j*LEVEL_W+:LEVEL_W]) + shift;
          assign expected_next[(i*LEVELS+j)*LEVEL_W+:LEVEL_W] =
              (sum[SHIFT_W-1] == sum[SHIFT_W-2]) ? sum[LEVEL_W-1:0] :
              {sum[SHIFT_W-1], {(LEVEL_W - 1) {~sum[SHIFT_W-1]}}};
        end

        // shifted thresholds, full width
        for (k = 0; k < BOUNDS; k = k + 1) begin : g_threshold
          assign threshold_next[(i*BOUNDS+k)*THRESH_W+:THRESH_W] = g_bound[k].theta + shift;
        end
      end

      // signal scale and its reciprocal
      wire signed [LEVEL_W:0] span = $signed(targets[(LEVELS-1)*LEVEL_W+:LEVEL_W]) -
          $signed(targets[0+:LEVEL_W]);
      wire [OUTER_W-1:0] half_span = span[OUTER_W:1];
      wire [OUTER_W-1:0] outer_next =
          (span[LEVEL_W] || half_span < OUTER_MIN) ? OUTER_MIN : half_span;
      wire [2:0] lead;
      wire [3:0] mantissa = outer_next[{1'b0, lead}+:4];
      reg [SEED_W-1:0] seed;
      reg [SEED_W-1:0] quotient;
      reg [RECIP_W-1:0] recip_next;

      // the mantissa is the four bits below the leading one, the low four while bits 8 to 5 are clear
      arx_lead_one #(
          .WIDTH  (5),
          .INDEX_W(3)
      ) u_lead (
          .s_value(outer_next[8:4]),
          .m_index(lead)
      );

      always @(*) begin
        seed = recip_seed(mantissa);
        quotient = (seed + (13'd8 << lead)) >> ({1'b0, lead} + 4'd4);
        recip_next = |quotient[SEED_W-1:RECIP_W] ? {RECIP_W{1'b1}} : quotient[RECIP_W-1:0];
      end

      always @(posedge clk) begin
        expected_reg  <= expected_next;
        threshold_reg <= threshold_next;
        outer_reg     <= outer_next;
        recip_reg     <= recip_next;
      end

      assign m_expected[bank*TABLE_W+:TABLE_W] = expected_reg;
      assign m_threshold[bank*THRESH_TABLE_W+:THRESH_TABLE_W] = threshold_reg;
      assign m_outer[bank*OUTER_W+:OUTER_W] = outer_reg;
      assign m_recip[bank*RECIP_W+:RECIP_W] = recip_reg;
    end
  endgenerate

  assign m_version = version_reg;
  assign m_ready   = ready_reg;
  assign m_ready_early = ready_reg || drain_reg < 2;
  assign m_level   = level_reg;

endmodule
