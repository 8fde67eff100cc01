`include "arx_defs.vh"

module arx_slicer #(
    parameter integer LANES = 144
) (
    input  wire                                                            clk,
    input  wire                                                            rst_n,
    input  wire [                                      LANES*`ARX_Y_W-1:0] s_data,
    input  wire                                                            s_valid,
    input  wire                                                            s_version,
    input  wire [     `ARX_BANKS*`ARX_LEVELS*`ARX_LEVELS*`ARX_LEVEL_W-1:0] expected,
    input  wire [`ARX_BANKS*`ARX_LEVELS*(`ARX_LEVELS-1)*`ARX_THRESH_W-1:0] threshold,
    output wire [                                    LANES*`ARX_SYM_W-1:0] m_dec,
    output wire [                                    LANES*`ARX_ERR_W-1:0] m_err,
    output wire                                                            m_valid,
    output wire                                                            m_version,
    output wire [                                        `ARX_COUNT_W-1:0] m_trans,
    output wire [                                       `ARX_ERRSUM_W-1:0] m_err_sum
);

  localparam integer LEVELS = `ARX_LEVELS;
  localparam integer BOUNDS = `ARX_LEVELS - 1;
  localparam integer LEVEL_W = `ARX_LEVEL_W;
  localparam integer THRESH_W = `ARX_THRESH_W;
  localparam integer Y_W = `ARX_Y_W;
  localparam integer SYM_W = `ARX_SYM_W;
  localparam integer ERR_W = `ARX_ERR_W;
  localparam integer MAGNITUDE_W = `ARX_ERR_W - 1;
  localparam integer DIFF_W = `ARX_Y_W + 1;
  localparam integer MAP_W = LEVELS * SYM_W;
  localparam integer COUNT_W = `ARX_COUNT_W;
  localparam integer ERRSUM_W = `ARX_ERRSUM_W;
  localparam integer TABLE_W = LEVELS * LEVELS * LEVEL_W;
  localparam integer THRESH_TABLE_W = LEVELS * BOUNDS * THRESH_W;
  localparam integer SPANS = $clog2(LANES);
  localparam integer LEAVES = 1 << SPANS;
  localparam integer LAST = LANES - 1;

  // bank of the word in each stage
  wire [ THRESH_TABLE_W-1:0] threshold_word;
  wire [        TABLE_W-1:0] expected_word;

  // stage 1 registers
  reg  [    LANES*MAP_W-1:0] map_reg;
  reg  [      LANES*Y_W-1:0] y_reg;
  reg                        valid_stage_reg;
  reg                        version_stage_reg;
  reg  [    LANES*MAP_W-1:0] map_next;

  // stage 2 registers
  reg  [    LANES*SYM_W-1:0] dec_reg;
  reg  [    LANES*ERR_W-1:0] err_reg;
  reg  [          SYM_W-1:0] seed_reg;
  reg                        valid_reg;
  reg                        version_reg;
  wire [    LANES*MAP_W-1:0] prefix;
  reg  [    LANES*SYM_W-1:0] dec_next;
  reg  [    LANES*ERR_W-1:0] err_next;
  wire [          SYM_W-1:0] seed;

  // stage 3 registers
  reg  [        COUNT_W-1:0] trans_reg;
  reg  [       ERRSUM_W-1:0] err_sum_reg;
  wire [    LANES*SYM_W-1:0] step;
  reg  [ LEAVES*COUNT_W-1:0] count_tree;
  reg  [ LEAVES*COUNT_W-1:0] negative_tree;
  reg  [LEAVES*ERRSUM_W-1:0] total_tree;

  genvar row;
  genvar span;

  assign threshold_word = s_version ? threshold[THRESH_TABLE_W+:THRESH_TABLE_W] :
      threshold[0+:THRESH_TABLE_W];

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
            if (y > $signed(threshold_word[(row*BOUNDS+bound)*THRESH_W+:THRESH_W])) begin
              decision = decision + 1'b1;
            end
          end
          map_next[lane*MAP_W+row*SYM_W+:SYM_W] = decision;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    map_reg           <= map_next;
    y_reg             <= s_data;
    version_stage_reg <= s_version;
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

  // resolve, then one error per lane
  //
  // Each lane picks E[p][d_p] for its four candidates off the prefix path and the resolved previous
  // decision selects one of them, so only one subtract and clamp per lane follow the prefix.
  assign seed = dec_reg[LAST*SYM_W+:SYM_W];
  assign expected_word = version_stage_reg ? expected[TABLE_W+:TABLE_W] : expected[0+:TABLE_W];

  always @* begin : p_resolve
    integer lane;
    integer entry;
    reg [SYM_W-1:0] previous;
    reg [SYM_W-1:0] candidate;
    reg [LEVELS*LEVEL_W-1:0] candidate_expected;
    reg signed [Y_W-1:0] y;
    reg signed [LEVEL_W-1:0] target;
    reg signed [DIFF_W-1:0] diff;

    previous = seed;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      for (entry = 0; entry < LEVELS; entry = entry + 1) begin
        candidate = map_reg[lane*MAP_W+entry*SYM_W+:SYM_W];
        candidate_expected[entry*LEVEL_W+:LEVEL_W] =
            expected_word[entry*LEVELS*LEVEL_W+candidate*LEVEL_W+:LEVEL_W];
      end

      y = y_reg[lane*Y_W+:Y_W];
      target = candidate_expected[previous*LEVEL_W+:LEVEL_W];
      diff = y - target;
      if (diff[DIFF_W-1:ERR_W-1] == {(DIFF_W - ERR_W + 1) {diff[DIFF_W-1]}}) begin
        err_next[lane*ERR_W+:ERR_W] = diff[ERR_W-1:0];
      end else begin
        err_next[lane*ERR_W+:ERR_W] = {diff[DIFF_W-1], {(ERR_W - 1) {~diff[DIFF_W-1]}}};
      end

      dec_next[lane*SYM_W+:SYM_W] = prefix[lane*MAP_W+seed*SYM_W+:SYM_W];
      previous = dec_next[lane*SYM_W+:SYM_W];
    end
  end

  always @(posedge clk) begin
    dec_reg     <= dec_next;
    err_reg     <= err_next;
    seed_reg    <= seed;
    version_reg <= version_stage_reg;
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
  //
  // abs(e) is summed as the inverted magnitude bits plus a count of the negative lanes, which
  // saves an incrementer per lane.
  always @* begin : p_statistics
    integer lane;
    integer width;
    reg [ERR_W-1:0] err;

    count_tree = {(LEAVES * COUNT_W) {1'b0}};
    negative_tree = {(LEAVES * COUNT_W) {1'b0}};
    total_tree = {(LEAVES * ERRSUM_W) {1'b0}};
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      err = err_reg[lane*ERR_W+:ERR_W];
      count_tree[lane*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, |step[lane*SYM_W+:SYM_W]};
      negative_tree[lane*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, err[ERR_W-1]};
      total_tree[lane*ERRSUM_W+:ERRSUM_W] = {
        {(ERRSUM_W - MAGNITUDE_W) {1'b0}}, err[MAGNITUDE_W-1:0] ^ {MAGNITUDE_W{err[ERR_W-1]}}
      };
    end
    for (width = LEAVES / 2; width > 0; width = width / 2) begin
      for (lane = 0; lane < width; lane = lane + 1) begin
        count_tree[lane*COUNT_W+:COUNT_W] =
            count_tree[2*lane*COUNT_W+:COUNT_W] + count_tree[(2*lane+1)*COUNT_W+:COUNT_W];
        negative_tree[lane*COUNT_W+:COUNT_W] =
            negative_tree[2*lane*COUNT_W+:COUNT_W] + negative_tree[(2*lane+1)*COUNT_W+:COUNT_W];
        total_tree[lane*ERRSUM_W+:ERRSUM_W] =
            total_tree[2*lane*ERRSUM_W+:ERRSUM_W] + total_tree[(2*lane+1)*ERRSUM_W+:ERRSUM_W];
      end
    end
  end

  always @(posedge clk) begin
    trans_reg <= count_tree[COUNT_W-1:0];
    err_sum_reg <= total_tree[ERRSUM_W-1:0] + {{(ERRSUM_W - COUNT_W) {1'b0}}, negative_tree[COUNT_W-1:0]};
  end

  assign m_dec = dec_reg;
  assign m_err = err_reg;
  assign m_valid = valid_reg;
  assign m_version = version_reg;
  assign m_trans = trans_reg;
  assign m_err_sum = err_sum_reg;

endmodule
