`include "arx_defs.vh"

module arx_slicer #(
    parameter integer LANES = 144
) (
    input  wire                                            clk,
    input  wire                                            rst_n,
    input  wire [                      LANES*`ARX_Y_W-1:0] s_data,
    input  wire                                            s_valid,
    input  wire [            `ARX_LEVELS*`ARX_LEVEL_W-1:0] level,
    input  wire [                          `ARX_RHO_W-1:0] rho,
    output wire [`ARX_LEVELS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] m_expected,
    output wire [                    LANES*`ARX_SYM_W-1:0] m_dec,
    output wire [                    LANES*`ARX_ERR_W-1:0] m_err,
    output wire                                            m_valid,
    output wire [                        `ARX_COUNT_W-1:0] m_trans,
    output wire [                       `ARX_ERRSUM_W-1:0] m_err_sum
);

  function automatic integer log2_ceil;
    input integer value;
    integer remaining;
    begin
      log2_ceil = 0;
      remaining = value - 1;
      while (remaining > 0) begin
        log2_ceil = log2_ceil + 1;
        remaining = remaining >>> 1;
      end
    end
  endfunction

  localparam integer LEVELS = `ARX_LEVELS;
  localparam integer BOUNDS = `ARX_LEVELS - 1;
  localparam integer LEVEL_W = `ARX_LEVEL_W;
  localparam integer THRESH_W = `ARX_LEVEL_W + 1;
  localparam integer Y_W = `ARX_Y_W;
  localparam integer SYM_W = `ARX_SYM_W;
  localparam integer ERR_W = `ARX_ERR_W;
  localparam integer DIFF_W = `ARX_Y_W + 1;
  localparam integer MAP_W = LEVELS * SYM_W;
  localparam integer COUNT_W = `ARX_COUNT_W;
  localparam integer ERRSUM_W = `ARX_ERRSUM_W;
  localparam integer TABLE_W = LEVELS * LEVELS * LEVEL_W;
  localparam integer THRESH_TABLE_W = LEVELS * BOUNDS * THRESH_W;
  localparam integer SPANS = log2_ceil(LANES);
  localparam integer LEAVES = 1 << SPANS;
  localparam integer LAST = LANES - 1;

  // table stage
  wire [TABLE_W-1:0] table_expected;
  wire [THRESH_TABLE_W-1:0] table_threshold;

  arx_slicer_table u_table (
      .clk        (clk),
      .level      (level),
      .rho        (rho),
      .m_expected (table_expected),
      .m_threshold(table_threshold)
  );

  // stage 1 registers
  reg  [    LANES*MAP_W-1:0] map_reg;
  reg  [      LANES*Y_W-1:0] y_reg;
  reg  [        TABLE_W-1:0] expected_stage_reg;
  reg                        valid_stage_reg;
  reg  [    LANES*MAP_W-1:0] map_next;

  // stage 2 registers
  reg  [    LANES*SYM_W-1:0] dec_reg;
  reg  [    LANES*ERR_W-1:0] err_reg;
  reg  [        TABLE_W-1:0] expected_reg;
  reg  [          SYM_W-1:0] seed_reg;
  reg                        valid_reg;
  wire [    LANES*MAP_W-1:0] prefix;
  reg  [    LANES*SYM_W-1:0] dec_next;
  reg  [    LANES*ERR_W-1:0] err_next;
  wire [          SYM_W-1:0] seed;

  // stage 3 registers
  reg  [        COUNT_W-1:0] trans_reg;
  reg  [       ERRSUM_W-1:0] err_sum_reg;
  wire [    LANES*SYM_W-1:0] step;
  reg  [ LEAVES*COUNT_W-1:0] count_tree;
  reg  [LEAVES*ERRSUM_W-1:0] total_tree;

  genvar row;
  genvar span;

  // candidate decisions, one per previous symbol
  generate
    for (row = 0; row < LEVELS; row = row + 1) begin : g_compare
      always @* begin : p_compare
        integer lane;
        integer bound;
        reg signed [THRESH_W-1:0] y;
        reg [SYM_W-1:0] decision;

        for (lane = 0; lane < LANES; lane = lane + 1) begin
          y = {s_data[lane*Y_W+Y_W-1], s_data[lane*Y_W+:Y_W]};
          decision = {SYM_W{1'b0}};
          for (bound = 0; bound < BOUNDS; bound = bound + 1) begin
            if (y > $signed(table_threshold[(row*BOUNDS+bound)*THRESH_W+:THRESH_W])) begin
              decision = decision + 1'b1;
            end
          end
          map_next[lane*MAP_W+row*SYM_W+:SYM_W] = decision;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    map_reg            <= map_next;
    y_reg              <= s_data;
    expected_stage_reg <= table_expected;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_stage_reg <= 1'b0;
    end else begin
      valid_stage_reg <= s_valid;
    end
  end

  // kogge-stone prefix over the word
  generate
    for (span = 0; span <= SPANS; span = span + 1) begin : g_prefix
      reg [LANES*MAP_W-1:0] map;

      if (span == 0) begin : g_leaf
        always @* begin
          map = map_reg;
        end
      end else begin : g_node
        localparam integer DISTANCE = 1 << (span - 1);

        always @* begin : p_compose
          integer lane;
          integer entry;
          reg [MAP_W-1:0] later;
          reg [MAP_W-1:0] earlier;

          map = g_prefix[span-1].map;
          for (lane = DISTANCE; lane < LANES; lane = lane + 1) begin
            later   = g_prefix[span-1].map[lane*MAP_W+:MAP_W];
            earlier = g_prefix[span-1].map[(lane-DISTANCE)*MAP_W+:MAP_W];
            for (entry = 0; entry < LEVELS; entry = entry + 1) begin
              map[lane*MAP_W+entry*SYM_W+:SYM_W] = later[earlier[entry*SYM_W+:SYM_W]*SYM_W+:SYM_W];
            end
          end
        end
      end
    end
  endgenerate

  assign prefix = g_prefix[SPANS].map;

  // resolve and select errors
  assign seed   = dec_reg[LAST*SYM_W+:SYM_W];

  always @* begin : p_resolve
    integer lane;
    integer entry;
    reg [SYM_W-1:0] previous;
    reg [SYM_W-1:0] candidate;
    reg signed [Y_W-1:0] y;
    reg signed [LEVEL_W-1:0] expected;
    reg signed [DIFF_W-1:0] diff;
    reg [ERR_W-1:0] err;
    reg [LEVELS*ERR_W-1:0] candidate_err;

    previous = seed;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      y = y_reg[lane*Y_W+:Y_W];
      for (entry = 0; entry < LEVELS; entry = entry + 1) begin
        candidate = map_reg[lane*MAP_W+entry*SYM_W+:SYM_W];
        expected = expected_stage_reg[entry*LEVELS*LEVEL_W+candidate*LEVEL_W+:LEVEL_W];
        diff = y - expected;
        if (diff[DIFF_W-1:ERR_W-1] == {(DIFF_W - ERR_W + 1) {diff[DIFF_W-1]}}) begin
          err = diff[ERR_W-1:0];
        end else begin
          err = {diff[DIFF_W-1], {(ERR_W - 1) {~diff[DIFF_W-1]}}};
        end
        candidate_err[entry*ERR_W+:ERR_W] = err;
      end

      dec_next[lane*SYM_W+:SYM_W] = prefix[lane*MAP_W+seed*SYM_W+:SYM_W];
      err_next[lane*ERR_W+:ERR_W] = candidate_err[previous*ERR_W+:ERR_W];
      previous = dec_next[lane*SYM_W+:SYM_W];
    end
  end

  always @(posedge clk) begin
    dec_reg      <= dec_next;
    err_reg      <= err_next;
    expected_reg <= expected_stage_reg;
    seed_reg     <= seed;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= 1'b0;
    end else begin
      valid_reg <= valid_stage_reg;
    end
  end

  // transitions against the previous lane
  assign step = dec_reg ^ {dec_reg[(LANES-1)*SYM_W-1:0], seed_reg};

  // balanced trees for the word statistics
  always @* begin : p_statistics
    integer lane;
    integer width;
    reg [ERR_W-1:0] err;

    count_tree = {(LEAVES * COUNT_W) {1'b0}};
    total_tree = {(LEAVES * ERRSUM_W) {1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      err = err_reg[lane*ERR_W+:ERR_W];
      count_tree[lane*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, |step[lane*SYM_W+:SYM_W]};
      total_tree[lane*ERRSUM_W+:ERRSUM_W] = {
        {(ERRSUM_W - ERR_W) {1'b0}}, err[ERR_W-1] ? (~err + 1'b1) : err
      };
    end
    for (width = LEAVES / 2; width > 0; width = width / 2) begin
      for (lane = 0; lane < width; lane = lane + 1) begin
        count_tree[lane*COUNT_W+:COUNT_W] =
            count_tree[2*lane*COUNT_W+:COUNT_W] + count_tree[(2*lane+1)*COUNT_W+:COUNT_W];
        total_tree[lane*ERRSUM_W+:ERRSUM_W] =
            total_tree[2*lane*ERRSUM_W+:ERRSUM_W] + total_tree[(2*lane+1)*ERRSUM_W+:ERRSUM_W];
      end
    end
  end

  always @(posedge clk) begin
    trans_reg   <= count_tree[COUNT_W-1:0];
    err_sum_reg <= total_tree[ERRSUM_W-1:0];
  end

  assign m_expected = expected_reg;
  assign m_dec = dec_reg;
  assign m_err = err_reg;
  assign m_valid = valid_reg;
  assign m_trans = trans_reg;
  assign m_err_sum = err_sum_reg;

endmodule
