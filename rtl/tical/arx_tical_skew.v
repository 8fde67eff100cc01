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
  localparam integer TOTAL_W = INTERVAL_W + 6;
  localparam integer DEVIATION_W = TOTAL_W + 1;
  localparam integer INDEX_W = 6;
  localparam integer TRIM_SUM_W = TRIM_W + 6;
  localparam integer LAST_SLICE = SLICES - 1;
  localparam [INDEX_W-1:0] LAST = LAST_SLICE[INDEX_W-1:0];
  localparam signed [TRIM_W-1:0] TRIM_MAX = `ARX_TRIM_MAX;
  localparam signed [TRIM_W-1:0] TRIM_MIN = `ARX_TRIM_MIN;
  localparam signed [TRIM_SUM_W-1:0] RECENTER_UP = SLICES[TRIM_SUM_W-1:0];
  localparam signed [TRIM_SUM_W-1:0] RECENTER_DOWN = -RECENTER_UP;
  localparam signed [TRIM_W:0] TRIM_ONE = 1;

  genvar slice;

  // walk control, an add walk per kept window and a judging walk per interval
  //
  // A window is captured only if the walk is free in the cycle after it ends. A window that ends
  // during a walk is left out of the skew sums and the interval count, because its snapshot would
  // overwrite one that the walk still reads.
  reg               walk_reg;
  reg               judge_reg;
  reg [INDEX_W-1:0] index_reg;
  reg               load_reg;
  reg               closes_reg;
  reg               captured_reg;
  reg               decided_reg;
  reg [TIMER_W-1:0] interval_count_reg;
  reg               interval_first_reg;

  wire               walk_last = walk_reg && index_reg == LAST;
  wire               walk_free = !walk_reg || (walk_last && (judge_reg || !closes_reg));
  wire               adding = walk_reg && !judge_reg;
  wire               judging = walk_reg && judge_reg;
  wire               start = run && captured_reg && window_valid && window_qualified;
  wire [TIMER_W-1:0] interval_count_next = interval_count_reg + 1'b1;
  wire               closes = interval_count_next >= cfg_skew_interval;

  always @(posedge clk) begin
    if (!rst_n) begin
      captured_reg <= 1'b0;
    end else begin
      captured_reg <= window_end && walk_free;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || reload || !run) begin
      walk_reg           <= 1'b0;
      judge_reg          <= 1'b0;
      index_reg          <= {INDEX_W{1'b0}};
      load_reg           <= 1'b0;
      closes_reg         <= 1'b0;
      decided_reg        <= 1'b0;
      interval_count_reg <= {TIMER_W{1'b0}};
      interval_first_reg <= 1'b1;
    end else begin
      decided_reg <= judging && walk_last;
      if (start) begin
        walk_reg           <= 1'b1;
        judge_reg          <= 1'b0;
        index_reg          <= {INDEX_W{1'b0}};
        load_reg           <= interval_first_reg;
        closes_reg         <= closes;
        interval_count_reg <= closes ? {TIMER_W{1'b0}} : interval_count_next;
        interval_first_reg <= closes;
      end else if (walk_last) begin
        walk_reg  <= adding && closes_reg;
        judge_reg <= adding && closes_reg;
        index_reg <= {INDEX_W{1'b0}};
      end else if (walk_reg) begin
        index_reg <= index_reg + 1'b1;
      end
    end
  end

  // per-slice window sums
  wire [SLICES*WINDOW_W-1:0] window_sums;

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      reg signed [WINDOW_W-1:0] window_reg;

      wire [TED_W-1:0] ted = s_slice_ted[slice*TED_W+:TED_W];
      wire signed [WINDOW_W-1:0] ted_wide = {{(WINDOW_W - TED_W) {ted[TED_W-1]}}, ted};
      wire signed [WINDOW_W-1:0] window_next = first ? ted_wide : window_reg + ted_wide;

      always @(posedge clk) begin
        window_reg <= window_next;
      end

      assign window_sums[slice*WINDOW_W+:WINDOW_W] = window_next;
    end
  endgenerate

  // snapshots and interval sums as rings
  //
  // Both rings turn by one slot per walk cycle, so slot 0 always holds the slice of index_reg and
  // a finished walk leaves every slice back in its own slot. A walk cut short by reload or run
  // leaves the interval ring turned, which is harmless because the next add walk loads every slot.
  reg  [  SLICES*WINDOW_W-1:0] snap_ring_reg;
  reg  [SLICES*INTERVAL_W-1:0] interval_ring_reg;
  reg  [          TOTAL_W-1:0] total_reg;

  wire [         WINDOW_W-1:0] snap_head = snap_ring_reg[WINDOW_W-1:0];
  wire [       INTERVAL_W-1:0] interval_head = interval_ring_reg[INTERVAL_W-1:0];

  wire signed [INTERVAL_W-1:0] snap_wide = {
    {(INTERVAL_W - WINDOW_W) {snap_head[WINDOW_W-1]}}, snap_head
  };
  wire signed [INTERVAL_W:0] interval_sum = $signed(
      {interval_head[INTERVAL_W-1], interval_head}
  ) + $signed(
      {snap_wide[INTERVAL_W-1], snap_wide}
  );
  wire interval_fits = interval_sum[INTERVAL_W] == interval_sum[INTERVAL_W-1];
  wire [INTERVAL_W-1:0] interval_limited =
      interval_fits ? interval_sum[INTERVAL_W-1:0]
                    : {interval_sum[INTERVAL_W], {(INTERVAL_W - 1) {~interval_sum[INTERVAL_W]}}};
  wire [INTERVAL_W-1:0] interval_new = load_reg ? snap_wide : interval_limited;
  wire [INTERVAL_W-1:0] ring_in = judge_reg ? interval_head : interval_new;

  wire [TOTAL_W-1:0] total_base = index_reg == {INDEX_W{1'b0}} ? {TOTAL_W{1'b0}} : total_reg;
  wire [TOTAL_W-1:0] total_next = total_base + {
    {(TOTAL_W - INTERVAL_W) {interval_new[INTERVAL_W-1]}}, interval_new
  };

  always @(posedge clk) begin
    if (window_end && walk_free) begin
      snap_ring_reg <= window_sums;
    end else if (adding) begin
      snap_ring_reg <= {snap_head, snap_ring_reg[SLICES*WINDOW_W-1:WINDOW_W]};
    end
    if (walk_reg) begin
      interval_ring_reg <= {ring_in, interval_ring_reg[SLICES*INTERVAL_W-1:INTERVAL_W]};
    end
    if (adding) begin
      total_reg <= total_next;
    end
  end

  // deviation from the mean, 36 times the slice sum less the total, shifted into the step flags
  wire signed [DEVIATION_W-1:0] limit = {{(DEVIATION_W - 1) {1'b0}}, 1'b1} << cfg_skew_shift;
  wire signed [DEVIATION_W-1:0] own_wide = {
    {(DEVIATION_W - INTERVAL_W) {interval_head[INTERVAL_W-1]}}, interval_head
  };
  wire signed [DEVIATION_W-1:0] total_wide = {total_reg[TOTAL_W-1], total_reg};
  wire signed [DEVIATION_W-1:0] deviation = (own_wide <<< 5) + (own_wide <<< 2) - total_wide;

  reg [SLICES-1:0] up_reg;
  reg [SLICES-1:0] down_reg;

  always @(posedge clk) begin
    if (judging) begin
      up_reg   <= {deviation >= limit, up_reg[SLICES-1:1]};
      down_reg <= {deviation <= -limit, down_reg[SLICES-1:1]};
    end
  end

  // trims, moved by one code toward the mean, then re-centred when the mean reaches one code
  reg [SLICES*TRIM_W-1:0] trim_reg;
  reg [SLICES*TRIM_W-1:0] trim_next;
  reg [TRIM_SUM_W-1:0] trim_sum_reg;
  reg changed_reg;
  reg step_reg;
  reg recenter_reg;

  wire step = decided_reg && run && !freeze;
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
      step_reg     <= 1'b0;
      recenter_reg <= 1'b0;
    end else begin
      trim_reg     <= trim_next;
      trim_sum_reg <= trim_sum_next;
      changed_reg  <= step || recenter;
      step_reg     <= step;
      recenter_reg <= recenter;
    end
  end

  assign m_skew_trim = trim_reg;
  assign m_step = step_reg;
  assign m_recenter = recenter_reg;

endmodule
