`include "arx_defs.vh"

module arx_tical_skew (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire [`ARX_SLICES*`ARX_SLICE_TED_W-1:0] s_slice_ted,
    input  wire                                    first,
    input  wire                                    window_end,
    input  wire                                    window_valid,
    input  wire                                    window_qualified,
    input  wire                                    run,
    input  wire                                    freeze,
    input  wire                                    reload,
    input  wire [                `ARX_TIMER_W-1:0] cfg_skew_interval,
    input  wire [                `ARX_SHIFT_W-1:0] cfg_skew_shift,
    output wire [     `ARX_SLICES*`ARX_TRIM_W-1:0] m_skew_trim,
    output wire                                    m_step,
    output wire                                    m_recenter
);

  localparam integer SLICES = `ARX_SLICES;
  localparam integer TED_W = `ARX_SLICE_TED_W;
  localparam integer TRIM_W = `ARX_TRIM_W;
  localparam integer TIMER_W = `ARX_TIMER_W;
  localparam integer MAX_WINDOW_LOG = 19;
  localparam integer WINDOW_W = TED_W + MAX_WINDOW_LOG;
  localparam integer INTERVAL_W = WINDOW_W + 4;
  localparam integer GROUPS = 6;
  localparam integer GROUP_W = INTERVAL_W + 3;
  localparam integer TOTAL_W = INTERVAL_W + 6;
  localparam integer DEVIATION_W = TOTAL_W + 1;
  localparam integer TRIM_SUM_W = TRIM_W + 6;
  localparam signed [TRIM_W-1:0] TRIM_MAX = `ARX_TRIM_MAX;
  localparam signed [TRIM_W-1:0] TRIM_MIN = `ARX_TRIM_MIN;
  localparam signed [TRIM_SUM_W-1:0] RECENTER_UP = SLICES[TRIM_SUM_W-1:0];
  localparam signed [TRIM_SUM_W-1:0] RECENTER_DOWN = -RECENTER_UP;
  localparam signed [TRIM_W:0] TRIM_ONE = 1;

  genvar slice;
  genvar group;

  // per-slice window sums, then interval sums over qualifying windows
  wire [SLICES*INTERVAL_W-1:0] interval_sums;
  reg [TIMER_W-1:0] interval_count_reg;
  reg interval_first_reg;
  reg decide_reg;

  wire interval_add = run && window_valid && window_qualified;
  wire [TIMER_W-1:0] interval_count_next = interval_count_reg + 1'b1;
  wire interval_end = interval_add && interval_count_next >= cfg_skew_interval;

  always @(posedge clk) begin
    if (!rst_n || reload || !run) begin
      interval_count_reg <= {TIMER_W{1'b0}};
      interval_first_reg <= 1'b1;
      decide_reg         <= 1'b0;
    end else begin
      decide_reg <= interval_end;
      if (interval_add) begin
        interval_count_reg <= interval_end ? {TIMER_W{1'b0}} : interval_count_next;
        interval_first_reg <= interval_end;
      end
    end
  end

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      reg signed [WINDOW_W-1:0] window_reg;
      reg signed [WINDOW_W-1:0] snap_reg;
      reg signed [INTERVAL_W-1:0] interval_reg;

      wire [TED_W-1:0] ted = s_slice_ted[slice*TED_W+:TED_W];
      wire signed [WINDOW_W-1:0] ted_wide = {{(WINDOW_W - TED_W) {ted[TED_W-1]}}, ted};
      wire signed [WINDOW_W-1:0] window_next = first ? ted_wide : window_reg + ted_wide;
      wire signed [INTERVAL_W-1:0] snap_wide = {
        {(INTERVAL_W - WINDOW_W) {snap_reg[WINDOW_W-1]}}, snap_reg
      };
      wire signed [INTERVAL_W:0] interval_sum = $signed(
          {interval_reg[INTERVAL_W-1], interval_reg}
      ) + $signed(
          {snap_wide[INTERVAL_W-1], snap_wide}
      );
      wire interval_fits = interval_sum[INTERVAL_W] == interval_sum[INTERVAL_W-1];
      wire signed [INTERVAL_W-1:0] interval_limited =
          interval_fits ? interval_sum[INTERVAL_W-1:0]
                        : {interval_sum[INTERVAL_W], {(INTERVAL_W - 1) {~interval_sum[INTERVAL_W]}}};

      always @(posedge clk) begin
        window_reg <= window_next;
        if (window_end) begin
          snap_reg <= window_next;
        end
        if (interval_add) begin
          interval_reg <= interval_first_reg ? snap_wide : interval_limited;
        end
      end

      assign interval_sums[slice*INTERVAL_W+:INTERVAL_W] = interval_reg;
    end
  endgenerate

  // sum over all slices in two registered levels of six
  reg [GROUPS*GROUP_W-1:0] group_sum_reg;
  reg [       TOTAL_W-1:0] total_reg;
  reg                      group_valid_reg;
  reg                      total_valid_reg;
  reg                      deviation_valid_reg;

  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      reg [GROUP_W-1:0] sum;
      integer member;

      always @(*) begin
        sum = {GROUP_W{1'b0}};
        for (member = 0; member < SLICES / GROUPS; member = member + 1) begin
          sum = sum + {{(GROUP_W - INTERVAL_W) {interval_sums[(group*(SLICES/GROUPS)+member+1)*INTERVAL_W-1]}},
                       interval_sums[(group*(SLICES/GROUPS)+member)*INTERVAL_W+:INTERVAL_W]};
        end
      end

      always @(posedge clk) begin
        group_sum_reg[group*GROUP_W+:GROUP_W] <= sum;
      end
    end
  endgenerate

  reg [TOTAL_W-1:0] total_next;
  integer part;

  always @(*) begin
    total_next = {TOTAL_W{1'b0}};
    for (part = 0; part < GROUPS; part = part + 1) begin
      total_next = total_next + {{(TOTAL_W - GROUP_W) {group_sum_reg[(part+1)*GROUP_W-1]}},
                                 group_sum_reg[part*GROUP_W+:GROUP_W]};
    end
  end

  always @(posedge clk) begin
    total_reg <= total_next;
  end

  always @(posedge clk) begin
    if (!rst_n || reload || !run) begin
      group_valid_reg     <= 1'b0;
      total_valid_reg     <= 1'b0;
      deviation_valid_reg <= 1'b0;
    end else begin
      group_valid_reg     <= decide_reg;
      total_valid_reg     <= group_valid_reg;
      deviation_valid_reg <= total_valid_reg;
    end
  end

  // deviation from the mean, 36 times the slice sum less the total, and the step it asks for
  wire signed [DEVIATION_W-1:0] limit = {{(DEVIATION_W - 1) {1'b0}}, 1'b1} << cfg_skew_shift;
  reg [SLICES-1:0] up_reg;
  reg [SLICES-1:0] down_reg;

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_deviation
      wire [INTERVAL_W-1:0] own = interval_sums[slice*INTERVAL_W+:INTERVAL_W];
      wire signed [DEVIATION_W-1:0] own_wide = {
        {(DEVIATION_W - INTERVAL_W) {own[INTERVAL_W-1]}}, own
      };
      wire signed [DEVIATION_W-1:0] total_wide = {total_reg[TOTAL_W-1], total_reg};
      wire signed [DEVIATION_W-1:0] deviation = (own_wide <<< 5) + (own_wide <<< 2) - total_wide;

      always @(posedge clk) begin
        up_reg[slice]   <= deviation >= limit;
        down_reg[slice] <= deviation <= -limit;
      end
    end
  endgenerate

  // trims, moved by one code toward the mean, then re-centred when the mean reaches one code
  reg [SLICES*TRIM_W-1:0] trim_reg;
  reg [SLICES*TRIM_W-1:0] trim_next;
  reg [TRIM_SUM_W-1:0] trim_sum_reg;
  reg changed_reg;

  wire step = deviation_valid_reg && run && !freeze;
  wire recenter_down = $signed(trim_sum_reg) >= RECENTER_UP;
  wire recenter_up = $signed(trim_sum_reg) <= RECENTER_DOWN;
  wire recenter = !step && !changed_reg && run && !freeze && (recenter_down || recenter_up);

  reg [TRIM_SUM_W-1:0] trim_sum_next;
  integer index;

  always @(*) begin : trim_update
    reg signed [TRIM_W:0] moved;
    reg signed [TRIM_W:0] current;

    trim_next = trim_reg;
    trim_sum_next = {TRIM_SUM_W{1'b0}};
    for (index = 0; index < SLICES; index = index + 1) begin
      current = $signed({trim_reg[(index+1)*TRIM_W-1], trim_reg[index*TRIM_W+:TRIM_W]});
      moved   = current;
      if (step && up_reg[index]) begin
        moved = current + TRIM_ONE;
      end else if (step && down_reg[index]) begin
        moved = current - TRIM_ONE;
      end else if (recenter && recenter_down) begin
        moved = current - TRIM_ONE;
      end else if (recenter && recenter_up) begin
        moved = current + TRIM_ONE;
      end
      if (moved > $signed({TRIM_MAX[TRIM_W-1], TRIM_MAX})) begin
        moved = $signed({TRIM_MAX[TRIM_W-1], TRIM_MAX});
      end else if (moved < $signed({TRIM_MIN[TRIM_W-1], TRIM_MIN})) begin
        moved = $signed({TRIM_MIN[TRIM_W-1], TRIM_MIN});
      end
      trim_next[index*TRIM_W+:TRIM_W] = moved[TRIM_W-1:0];
      trim_sum_next = trim_sum_next + {{(TRIM_SUM_W - TRIM_W) {trim_reg[(index+1)*TRIM_W-1]}},
                                       trim_reg[index*TRIM_W+:TRIM_W]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || reload) begin
      trim_reg     <= {SLICES * TRIM_W{1'b0}};
      trim_sum_reg <= {TRIM_SUM_W{1'b0}};
      changed_reg  <= 1'b1;
    end else begin
      trim_reg     <= trim_next;
      trim_sum_reg <= trim_sum_next;
      changed_reg  <= step || recenter;
    end
  end

  assign m_skew_trim = trim_reg;
  assign m_step = step;
  assign m_recenter = recenter;

endmodule
