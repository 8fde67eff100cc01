`include "arx_defs.vh"

module arx_mlse #(
    parameter integer LANES = 144,
    parameter integer DECODERS = LANES / `ARX_BLOCK,
    parameter integer BLOCK = `ARX_BLOCK,
    parameter integer ACQ = `ARX_ACQ,
    parameter integer TRUNC = `ARX_TRUNC
) (
    input  wire                                                        clk,
    input  wire                                                        rst_n,
    input  wire [                                  LANES*`ARX_Y_W-1:0] s_data,
    input  wire [                                           LANES-1:0] s_sat_high,
    input  wire [                                           LANES-1:0] s_sat_low,
    input  wire                                                        s_version,
    input  wire                                                        s_valid,
    input  wire [                                LANES*`ARX_SYM_W-1:0] s_dec,
    input  wire [                                LANES*`ARX_ERR_W-1:0] s_err,
    input  wire [`ARX_BANKS*`ARX_LEVELS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] expected,
    input  wire [                         `ARX_BANKS*`ARX_OUTER_W-1:0] outer,
    input  wire                                                        enable,
    input  wire [                               3*`ARX_MARGIN_W-1:0] cfg_rel_thr,
    input  wire [                               3*`ARX_MARGIN_W-1:0] cfg_slicer_rel_thr,
    output wire [                                LANES*`ARX_SYM_W-1:0] m_dec,
    output wire [                                LANES*`ARX_REL_W-1:0] m_rel,
    output wire                                                        m_valid,
    output wire [                                    `ARX_COUNT_W-1:0] m_disagree
);

  localparam integer STATES = `ARX_LEVELS;
  localparam integer Y_W = `ARX_Y_W;
  localparam integer ELEMENT_W = Y_W + 2;
  localparam integer SYM_W = `ARX_SYM_W;
  localparam integer REL_W = `ARX_REL_W;
  localparam integer ERR_W = `ARX_ERR_W;
  localparam integer COUNT_W = `ARX_COUNT_W;
  localparam integer MARGIN_W = `ARX_MARGIN_W;
  localparam integer THR_W = 3 * MARGIN_W;
  localparam integer BANKS = `ARX_BANKS;
  localparam integer OUTER_W = `ARX_OUTER_W;
  localparam integer RELATIVE_FRAC = `ARX_RELATIVE_FRAC;
  localparam integer SQUARE_W = 2 * OUTER_W;
  localparam integer SQUARE_FRAC = 2 * RELATIVE_FRAC - 1;
  localparam integer MARGIN_PRODUCT_W = MARGIN_W + SQUARE_W;
  localparam integer MARGIN_SCALED_W = MARGIN_PRODUCT_W - SQUARE_FRAC;
  localparam integer LIMIT_W = MARGIN_W + 1;
  localparam integer LIMIT_SET_W = 3 * LIMIT_W;
  localparam integer SLICER_PRODUCT_W = MARGIN_W + OUTER_W;
  localparam integer SLICER_SCALED_W = SLICER_PRODUCT_W - RELATIVE_FRAC;
  localparam integer LATENCY = `ARX_MLSE_LATENCY;
  localparam integer TABLE_W = STATES * STATES * `ARX_LEVEL_W;
  localparam integer BM_SET_W = STATES * STATES * `ARX_BM_W;
  localparam integer WINDOW = ACQ + BLOCK + TRUNC;
  localparam integer STAGES = (WINDOW + 1) / 2;
  localparam integer LANE_W = SYM_W + REL_W;
  localparam integer DEC_WORD_W = LANES * SYM_W;
  localparam integer REL_WORD_W = LANES * REL_W;

  // coverage is off here, because these functions only compute parameters during elaboration
  /* verilator coverage_off */
  // lane and delay-line tap of step t of decoder k, tap d holding the word loaded d edges ago, and
  // the first and last taps at which any decoder reads a lane
  function integer step_lane;
    input integer decoder_index;
    input integer step_index;
    integer n;
    begin
      n = BLOCK * decoder_index - ACQ + step_index;
      step_lane = n < 0 ? n + LANES : (n >= LANES ? n - LANES : n);
    end
  endfunction

  function integer step_tap;
    input integer decoder_index;
    input integer step_index;
    integer n;
    begin
      n = BLOCK * decoder_index - ACQ + step_index;
      step_tap = step_index / 2 + (n < 0 ? 1 : 0) - (n >= LANES ? 1 : 0);
    end
  endfunction

  function integer lane_first;
    input integer lane_index;
    integer i;
    integer j;
    begin
      lane_first = WINDOW;
      for (i = 0; i < DECODERS; i = i + 1) begin
        for (j = 0; j < WINDOW; j = j + 1) begin
          if (step_lane(i, j) == lane_index && step_tap(i, j) < lane_first) begin
            lane_first = step_tap(i, j);
          end
        end
      end
    end
  endfunction

  function integer lane_last;
    input integer lane_index;
    integer i;
    integer j;
    begin
      lane_last = 0;
      for (i = 0; i < DECODERS; i = i + 1) begin
        for (j = 0; j < WINDOW; j = j + 1) begin
          if (step_lane(i, j) == lane_index && step_tap(i, j) > lane_last) begin
            lane_last = step_tap(i, j);
          end
        end
      end
    end
  endfunction

  function integer tap_used;
    input integer tap_index;
    integer i;
    begin
      tap_used = 0;
      for (i = 0; i < LANES; i = i + 1) begin
        if (lane_first(i) == tap_index) begin
          tap_used = 1;
        end
      end
    end
  endfunction

  function integer last_tap;
    input integer lane_count;
    integer i;
    begin
      last_tap = 0;
      for (i = 0; i < lane_count; i = i + 1) begin
        if (lane_first(i) > last_tap) begin
          last_tap = lane_first(i);
        end
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam integer MAX_TAP = last_tap(LANES);
  // two elements at least, for the shift of the version line
  localparam integer VERSION_DEPTH = (MAX_TAP > 2) ? MAX_TAP : 2;
  localparam integer PAD = LATENCY - STAGES - 3;

  // relative thresholds of both banks, recomputed every cycle from the settings and the bank's
  // signal scale
  reg [BANKS*SQUARE_W-1:0] square_reg;
  reg [BANKS*LIMIT_SET_W-1:0] margin_limit_reg;
  reg [BANKS*THR_W-1:0] slicer_limit_reg;

  genvar bank;
  genvar level;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : scale
      wire [OUTER_W-1:0] bank_outer;

      assign bank_outer = outer[bank*OUTER_W+:OUTER_W];

      always @(posedge clk) begin
        square_reg[bank*SQUARE_W+:SQUARE_W] <=
            {{OUTER_W{1'b0}}, bank_outer} * {{OUTER_W{1'b0}}, bank_outer};
      end

      for (level = 0; level < 3; level = level + 1) begin : grade
        /* verilator lint_off UNUSEDSIGNAL */
        wire [MARGIN_PRODUCT_W-1:0] margin_product;
        wire [SLICER_PRODUCT_W-1:0] slicer_product;
        /* verilator lint_on UNUSEDSIGNAL */
        wire [MARGIN_SCALED_W-1:0] margin_scaled;
        wire [SLICER_SCALED_W-1:0] slicer_scaled;

        assign margin_product = {{SQUARE_W{1'b0}}, cfg_rel_thr[level*MARGIN_W+:MARGIN_W]} *
            {{MARGIN_W{1'b0}}, square_reg[bank*SQUARE_W+:SQUARE_W]};
        assign slicer_product = {{OUTER_W{1'b0}}, cfg_slicer_rel_thr[level*MARGIN_W+:MARGIN_W]} *
            {{MARGIN_W{1'b0}}, bank_outer};
        assign margin_scaled = margin_product[MARGIN_PRODUCT_W-1:SQUARE_FRAC];
        assign slicer_scaled = slicer_product[SLICER_PRODUCT_W-1:RELATIVE_FRAC];

        // A margin limit of 256 or more is never reached by the 8-bit margin, and an error
        // magnitude never exceeds 128, so both saturate without changing a grade.
        always @(posedge clk) begin
          margin_limit_reg[(bank*3+level)*LIMIT_W+:LIMIT_W] <=
              |margin_scaled[MARGIN_SCALED_W-1:LIMIT_W] ? {LIMIT_W{1'b1}} :
              margin_scaled[LIMIT_W-1:0];
          slicer_limit_reg[(bank*3+level)*MARGIN_W+:MARGIN_W] <=
              |slicer_scaled[SLICER_SCALED_W-1:MARGIN_W] ? {MARGIN_W{1'b1}} :
              slicer_scaled[MARGIN_W-1:0];
        end
      end
    end
  endgenerate

  // word settings, element d loaded with the word d edges after the input register, the margin
  // limits from element 1 on
  reg [VERSION_DEPTH-1:0] version_reg;
  reg [STAGES*LIMIT_SET_W-1:0] rel_thr_reg;
  reg [LATENCY-1:0] enable_reg;
  wire [LIMIT_SET_W-1:0] word_margin_limit;

  assign word_margin_limit = version_reg[0] ? margin_limit_reg[LIMIT_SET_W+:LIMIT_SET_W] :
      margin_limit_reg[0+:LIMIT_SET_W];

  always @(posedge clk) begin
    version_reg <= {version_reg[VERSION_DEPTH-2:0], s_version};
    rel_thr_reg <= {rel_thr_reg[(STAGES-1)*LIMIT_SET_W-1:0], word_margin_limit};
    enable_reg  <= {enable_reg[LATENCY-2:0], enable};
  end

  reg [LATENCY:0] valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {(LATENCY + 1) {1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-1:0], s_valid};
    end
  end

  // sample delay lines with the clip flags, each lane as deep as its first use
  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : sample_line
      localparam integer DEPTH = lane_first(lane) + 1;

      wire [ELEMENT_W-1:0] element;
      reg [DEPTH*ELEMENT_W-1:0] line_reg;

      assign element = {s_sat_high[lane], s_sat_low[lane], s_data[lane*Y_W+:Y_W]};

      if (DEPTH == 1) begin : single
        always @(posedge clk) begin
          line_reg <= element;
        end
      end else begin : chain
        always @(posedge clk) begin
          line_reg <= {line_reg[(DEPTH-1)*ELEMENT_W-1:0], element};
        end
      end
    end
  endgenerate

  // expected values of the bank named by the version of the word at each tap
  wire [TABLE_W-1:0] bank0;
  wire [TABLE_W-1:0] bank1;

  assign bank0 = expected[0+:TABLE_W];
  assign bank1 = expected[TABLE_W+:TABLE_W];

  wire [(MAX_TAP+1)*TABLE_W-1:0] table_taps;

  genvar tap;

  generate
    for (tap = 0; tap <= MAX_TAP; tap = tap + 1) begin : table_line
      if (tap_used(tap) != 0) begin : used
        wire version;
        reg [TABLE_W-1:0] table_reg;

        if (tap == 0) begin : input_version
          assign version = s_version;
        end else begin : delayed_version
          assign version = version_reg[tap-1];
        end

        always @(posedge clk) begin
          table_reg <= version ? bank1 : bank0;
        end

        assign table_taps[tap*TABLE_W+:TABLE_W] = table_reg;
      end else begin : unused
        assign table_taps[tap*TABLE_W+:TABLE_W] = {TABLE_W{1'b0}};
      end
    end
  endgenerate

  // Branch metrics are formed once per lane, at the first tap that reads it, and delayed for the
  // decoders that read the lane later. Element e of a line holds the metrics of the word at tap
  // FIRST + 1 + e, which are those a decoder would form from tap FIRST + e, because a bank does not
  // change while a word of its version is in the detector.
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : metric_line
      localparam integer FIRST = lane_first(lane);
      localparam integer DEPTH = lane_last(lane) - FIRST + 1;

      wire [BM_SET_W-1:0] bm;
      reg [DEPTH*BM_SET_W-1:0] line_reg;

      wire [ELEMENT_W-1:0] element;

      assign element = sample_line[lane].line_reg[FIRST*ELEMENT_W+:ELEMENT_W];

      arx_mlse_bm u_bm (
          .sample  (element[Y_W-1:0]),
          .sat_high(element[Y_W+1]),
          .sat_low (element[Y_W]),
          .table_in(table_taps[FIRST*TABLE_W+:TABLE_W]),
          .bm      (bm)
      );

      if (DEPTH == 1) begin : single
        always @(posedge clk) begin
          line_reg <= bm;
        end
      end else begin : chain
        always @(posedge clk) begin
          line_reg <= {line_reg[(DEPTH-1)*BM_SET_W-1:0], bm};
        end
      end
    end
  endgenerate

  // decoders
  wire [DEC_WORD_W-1:0] detector_dec;
  wire [REL_WORD_W-1:0] detector_rel;

  genvar k;
  genvar t;

  generate
    for (k = 0; k < DECODERS; k = k + 1) begin : decoder
      wire [WINDOW*BM_SET_W-1:0] metric;

      for (t = 0; t < WINDOW; t = t + 1) begin : step
        localparam integer LANE = step_lane(k, t);
        localparam integer ELEMENT = step_tap(k, t) - lane_first(LANE);

        assign metric[t*BM_SET_W+:BM_SET_W] =
            metric_line[LANE].line_reg[ELEMENT*BM_SET_W+:BM_SET_W];
      end

      arx_mlse_decoder #(
          .ACQ  (ACQ),
          .BLOCK(BLOCK),
          .TRUNC(TRUNC)
      ) u_decoder (
          .clk      (clk),
          .s_bm     (metric),
          .s_rel_thr(rel_thr_reg),
          .m_dec    (detector_dec[k*BLOCK*SYM_W+:BLOCK*SYM_W]),
          .m_rel    (detector_rel[k*BLOCK*REL_W+:BLOCK*REL_W])
      );
    end
  endgenerate

  // reduced windows are padded to the fixed latency
  wire [DEC_WORD_W-1:0] aligned_dec;
  wire [REL_WORD_W-1:0] aligned_rel;

  generate
    if (PAD > 0) begin : pad
      arx_mlse_delay #(
          .WIDTH(DEC_WORD_W + REL_WORD_W),
          .DEPTH(PAD)
      ) u_delay (
          .clk(clk),
          .d  ({detector_rel, detector_dec}),
          .q  ({aligned_rel, aligned_dec})
      );
    end else begin : no_pad
      assign aligned_dec = detector_dec;
      assign aligned_rel = detector_rel;
    end
  endgenerate

  // final slicer decisions and their reliability from the error magnitude
  localparam integer SLICER_DEPTH = LATENCY - 2;

  wire [LANES*LANE_W-1:0] slicer_lane;
  wire [LANES*LANE_W-1:0] slicer_word;
  wire [THR_W-1:0] slicer_thr;
  reg [THR_W-1:0] slicer_thr_reg;

  // The limits of a word are formed at the edge after its samples, one edge before the final
  // slicer takes the word, so the bank is picked with the version of the word before.
  always @(posedge clk) begin
    slicer_thr_reg <= version_reg[0] ? slicer_limit_reg[THR_W+:THR_W] : slicer_limit_reg[0+:THR_W];
  end

  assign slicer_thr = slicer_thr_reg;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : slicer_reliability
      wire [ERR_W-1:0] err;
      wire [ERR_W-1:0] magnitude;
      wire [REL_W-1:0] count;

      assign err = s_err[lane*ERR_W+:ERR_W];

      // the magnitude of -128 is 128, which the unsigned 8-bit result holds
      assign magnitude = err[ERR_W-1] ? -err : err;
      assign count = {1'b0, magnitude >= slicer_thr[0+:MARGIN_W]} +
          {1'b0, magnitude >= slicer_thr[MARGIN_W+:MARGIN_W]} +
          {1'b0, magnitude >= slicer_thr[2*MARGIN_W+:MARGIN_W]};

      assign slicer_lane[lane*LANE_W+:LANE_W] = {2'd3 - count, s_dec[lane*SYM_W+:SYM_W]};
    end
  endgenerate

  arx_mlse_delay #(
      .WIDTH(LANES * LANE_W),
      .DEPTH(SLICER_DEPTH)
  ) u_slicer (
      .clk(clk),
      .d  (slicer_lane),
      .q  (slicer_word)
  );

  // output select and disagreement flags
  wire use_detector;
  reg [DEC_WORD_W-1:0] dec_reg;
  reg [REL_WORD_W-1:0] rel_reg;
  reg [LANES-1:0] disagree_reg;

  assign use_detector = enable_reg[LATENCY-1];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : select
      wire [SYM_W-1:0] slicer_dec;
      wire [REL_W-1:0] slicer_rel;
      wire [SYM_W-1:0] dec;
      wire [REL_W-1:0] rel;

      assign {slicer_rel, slicer_dec} = slicer_word[lane*LANE_W+:LANE_W];
      assign dec = aligned_dec[lane*SYM_W+:SYM_W];
      assign rel = aligned_rel[lane*REL_W+:REL_W];

      always @(posedge clk) begin
        dec_reg[lane*SYM_W+:SYM_W] <= use_detector ? dec : slicer_dec;
        rel_reg[lane*REL_W+:REL_W] <= use_detector ? rel : slicer_rel;
        disagree_reg[lane]         <= dec != slicer_dec;
      end
    end
  endgenerate

  // disagreement count
  wire [COUNT_W-1:0] count_next;
  reg  [COUNT_W-1:0] count_reg;

  arx_count #(
      .WIDTH  (LANES),
      .COUNT_W(COUNT_W)
  ) u_count (
      .flags(disagree_reg),
      .count(count_next)
  );

  always @(posedge clk) begin
    count_reg <= count_next;
  end

  assign m_dec = dec_reg;
  assign m_rel = rel_reg;
  assign m_valid = valid_reg[LATENCY];
  assign m_disagree = count_reg;

  // a window with a single decoder never reads the word at tap 0
  wire unused_ok;

  assign unused_ok = &{1'b0, table_taps};

endmodule
