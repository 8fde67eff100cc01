`include "arx_defs.vh"

module arx_mon_stats #(
    parameter integer LANES = 144
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire [    `ARX_COUNT_W-1:0] s_sat_count,
    input  wire [    `ARX_COUNT_W-1:0] s_disagree,
    input  wire [LANES*`ARX_ERR_W-1:0] s_err,
    input  wire                        s_word_enable,
    input  wire [      `ARX_ERR_W-1:0] s_snr_err,
    input  wire                        s_snr_valid,
    input  wire [                 4:0] cfg_snr_window,
    input  wire [    `ARX_OUTER_W-1:0] s_outer,
    input  wire [                 7:0] cfg_pe_thr,
    input  wire [    `ARX_COUNT_W-1:0] cfg_sat_thr,
    input  wire                        clear,
    output wire [                31:0] m_sat_count,
    output wire                        m_sat_event,
    output wire [                31:0] m_disagree_count,
    output wire [                31:0] m_pe_count,
    output wire [                31:0] m_snr_sum
);

  localparam integer COUNT_W = `ARX_COUNT_W;
  localparam integer ERR_W = `ARX_ERR_W;
  localparam integer SQUARE_W = 2 * ERR_W;
  localparam integer SUM_W = 32;
  localparam integer WINDOW_W = 5;
  localparam integer SAMPLE_COUNT_W = 24;
  localparam [WINDOW_W-1:0] WINDOW_MIN = 5'd8;
  localparam [WINDOW_W-1:0] WINDOW_MAX = 5'd24;
  localparam [SUM_W-1:0] SUM_MAX = {SUM_W{1'b1}};
  localparam [SAMPLE_COUNT_W-1:0] LAST_SAMPLE_RST = ~({SAMPLE_COUNT_W{1'b1}} << WINDOW_MIN);
  localparam integer OUTER_W = `ARX_OUTER_W;
  localparam integer RELATIVE_FRAC = `ARX_RELATIVE_FRAC;
  localparam integer PE_PRODUCT_W = ERR_W + OUTER_W;
  localparam integer PE_SCALED_W = PE_PRODUCT_W - RELATIVE_FRAC;
  localparam integer WORD_LAG = 2;
  localparam integer PE_FLAG_STAGES = 1;
  localparam integer SAT_DEPTH = `ARX_INGRESS_TO_DATA + WORD_LAG;
  localparam integer DISAGREE_DEPTH = WORD_LAG;
  localparam integer PE_DEPTH = `ARX_FINAL_TO_DATA + WORD_LAG - PE_FLAG_STAGES;

  // Each count waits in a line until the word counter takes the delivered word it belongs to, so a
  // snapshot of the five counters covers the same words.

  // saturation
  reg [SAT_DEPTH*COUNT_W-1:0] sat_line_reg;
  reg                         sat_event_reg;

  always @(posedge clk) begin
    sat_line_reg <= {sat_line_reg[(SAT_DEPTH-1)*COUNT_W-1:0], s_sat_count};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      sat_event_reg <= 1'b0;
    end else begin
      sat_event_reg <= s_sat_count > cfg_sat_thr;
    end
  end

  arx_mon_counter #(
      .STEP_W(COUNT_W)
  ) u_sat_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .add  (s_word_enable),
      .step (sat_line_reg[SAT_DEPTH*COUNT_W-1-:COUNT_W]),
      .count(m_sat_count)
  );

  // disagreements
  reg [DISAGREE_DEPTH*COUNT_W-1:0] disagree_line_reg;

  always @(posedge clk) begin
    disagree_line_reg <= {disagree_line_reg[(DISAGREE_DEPTH-1)*COUNT_W-1:0], s_disagree};
  end

  arx_mon_counter #(
      .STEP_W(COUNT_W)
  ) u_disagree_count (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .add  (s_word_enable),
      .step (disagree_line_reg[DISAGREE_DEPTH*COUNT_W-1-:COUNT_W]),
      .count(m_disagree_count)
  );

  // pseudo-error threshold at the newest signal scale, saturated above the largest magnitude
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PE_PRODUCT_W-1:0] pe_product = {{OUTER_W{1'b0}}, cfg_pe_thr} * {{ERR_W{1'b0}}, s_outer};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ PE_SCALED_W-1:0] pe_scaled = pe_product[PE_PRODUCT_W-1:RELATIVE_FRAC];
  reg  [       ERR_W-1:0] pe_limit_reg;

  always @(posedge clk) begin
    pe_limit_reg <= |pe_scaled[PE_SCALED_W-1:ERR_W] ? {ERR_W{1'b1}} : pe_scaled[ERR_W-1:0];
  end

  // pseudo-errors
  reg  [           LANES-1:0] pe_flag_reg;
  reg  [PE_DEPTH*COUNT_W-1:0] pe_line_reg;
  wire [           LANES-1:0] pe_flag_next;
  wire [         COUNT_W-1:0] pe_count_next;

  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ERR_W-1:0] err = s_err[lane*ERR_W+:ERR_W];
      // -128 negates to 128, which the unsigned magnitude holds
      wire [ERR_W-1:0] magnitude = err[ERR_W-1] ? ~err + 1'b1 : err;

      assign pe_flag_next[lane] = magnitude >= pe_limit_reg;
    end
  endgenerate

  arx_count #(
      .WIDTH  (LANES),
      .COUNT_W(COUNT_W)
  ) u_pe_count (
      .flags(pe_flag_reg),
      .count(pe_count_next)
  );

  always @(posedge clk) begin
    pe_flag_reg <= pe_flag_next;
    pe_line_reg <= {pe_line_reg[(PE_DEPTH-1)*COUNT_W-1:0], pe_count_next};
  end

  arx_mon_counter #(
      .STEP_W(COUNT_W)
  ) u_pe_count_total (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .add  (s_word_enable),
      .step (pe_line_reg[PE_DEPTH*COUNT_W-1-:COUNT_W]),
      .count(m_pe_count)
  );

  // snr window
  reg         [      WINDOW_W-1:0] window_reg;
  reg         [SAMPLE_COUNT_W-1:0] last_sample_reg;
  reg         [      SQUARE_W-1:0] square_reg;
  reg                              square_valid_reg;
  reg         [SAMPLE_COUNT_W-1:0] sample_count_reg;
  reg         [         SUM_W-1:0] accumulator_reg;
  reg         [         SUM_W-1:0] snr_sum_reg;
  wire        [      WINDOW_W-1:0] window_next;
  wire signed [      SQUARE_W-1:0] square_full;
  wire        [           SUM_W:0] accumulated;
  wire        [         SUM_W-1:0] accumulated_sat;

  assign window_next = cfg_snr_window < WINDOW_MIN ? WINDOW_MIN :
      cfg_snr_window > WINDOW_MAX ? WINDOW_MAX : cfg_snr_window;
  assign square_full = $signed(s_snr_err) * $signed(s_snr_err);
  assign accumulated = {1'b0, accumulator_reg} + {{(SUM_W + 1 - SQUARE_W) {1'b0}}, square_reg};
  assign accumulated_sat = accumulated[SUM_W] ? SUM_MAX : accumulated[SUM_W-1:0];

  always @(posedge clk) begin
    square_reg <= square_full;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      window_reg       <= WINDOW_MIN;
      last_sample_reg  <= LAST_SAMPLE_RST;
      square_valid_reg <= 1'b0;
    end else begin
      window_reg       <= window_next;
      last_sample_reg  <= ~({SAMPLE_COUNT_W{1'b1}} << window_reg);
      square_valid_reg <= s_snr_valid;
    end
  end

  // A change of window length restarts the window, so every result covers one length.
  always @(posedge clk) begin
    if (!rst_n || window_reg != window_next) begin
      sample_count_reg <= {SAMPLE_COUNT_W{1'b0}};
      accumulator_reg  <= {SUM_W{1'b0}};
    end else if (square_valid_reg) begin
      if (sample_count_reg == last_sample_reg) begin
        sample_count_reg <= {SAMPLE_COUNT_W{1'b0}};
        accumulator_reg  <= {SUM_W{1'b0}};
      end else begin
        sample_count_reg <= sample_count_reg + 1'b1;
        accumulator_reg  <= accumulated_sat;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      snr_sum_reg <= {SUM_W{1'b0}};
    end else if (square_valid_reg && sample_count_reg == last_sample_reg &&
                 window_reg == window_next) begin
      snr_sum_reg <= accumulated_sat;
    end
  end

  assign m_sat_event = sat_event_reg;
  assign m_snr_sum   = snr_sum_reg;

endmodule
