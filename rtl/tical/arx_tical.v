`include "arx_defs.vh"

module arx_tical #(
    parameter integer LANES = 144
) (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire [         LANES*`ARX_SAMPLE_W-1:0] s_data,
    input  wire [                `ARX_COUNT_W-1:0] s_sat_count,
    input  wire [`ARX_SLICES*`ARX_SLICE_TED_W-1:0] s_slice_ted,
    input  wire                                    enable,
    input  wire                                    skew_enable,
    input  wire                                    hold,
    input  wire                                    restart,
    input  wire [                             3:0] cfg_window,
    input  wire [                `ARX_TIMER_W-1:0] cfg_level_min,
    input  wire [                `ARX_TIMER_W-1:0] cfg_sat_max,
    input  wire [                             7:0] cfg_target_mag,
    input  wire [                `ARX_SHIFT_W-1:0] cfg_offset_shift,
    input  wire [                `ARX_SHIFT_W-1:0] cfg_gain_shift,
    input  wire [                             7:0] cfg_settle_step,
    input  wire [                `ARX_TIMER_W-1:0] cfg_skew_interval,
    input  wire [                `ARX_SHIFT_W-1:0] cfg_skew_shift,
    input  wire [                             1:0] cfg_freeze,
    output wire [   `ARX_SLICES*`ARX_OFFSET_W-1:0] m_offset,
    output wire [     `ARX_SLICES*`ARX_GAIN_W-1:0] m_gain,
    output wire [     `ARX_SLICES*`ARX_TRIM_W-1:0] m_skew_trim,
    output wire                                    m_cal_done,
    output wire [                `ARX_EVENT_W-1:0] m_discard_count
);

  localparam integer SLICES = `ARX_SLICES;
  localparam integer SAMPLE_W = `ARX_SAMPLE_W;
  localparam integer TIMER_W = `ARX_TIMER_W;
  localparam integer EVENT_W = `ARX_EVENT_W;
  localparam integer COUNT_W = `ARX_COUNT_W;
  localparam integer PER_SLICE = LANES / SLICES;
  localparam integer PER_LOG = PER_SLICE >= 8 ? 3 : PER_SLICE >= 4 ? 2 : PER_SLICE >= 2 ? 1 : 0;
  localparam integer BASE = `ARX_TICAL_WINDOW_BASE;
  localparam integer WINDOW_W = 15 + BASE;
  localparam integer SETTLE = `ARX_TICAL_SETTLE_WINDOWS;
  localparam integer SETTLE_W = 3;

  // window timing, a window in progress is dropped when the unit stops
  reg [WINDOW_W-1:0] timer_reg;
  reg first_reg;
  reg [TIMER_W-1:0] sat_left_reg;
  reg sat_over_reg;
  reg cal_done_reg;

  wire run = enable && !hold;
  wire [5:0] window_exponent = {2'b0, cfg_window} + BASE[5:0];
  wire [5:0] window_log = window_exponent + PER_LOG[5:0];
  wire [WINDOW_W-1:0] window_mask =
      ({{(WINDOW_W - 1) {1'b0}}, 1'b1} << window_exponent) - {{(WINDOW_W - 1) {1'b0}}, 1'b1};
  wire window_end = run && (timer_reg & window_mask) == window_mask;
  wire first = first_reg;

  // gentler loop gains once offset and gain have settled
  wire [`ARX_SHIFT_W-1:0] track_shift = cal_done_reg ? `ARX_TICAL_TRACK_SHIFT : {`ARX_SHIFT_W{1'b0}};
  wire [`ARX_SHIFT_W:0] offset_shift = {1'b0, cfg_offset_shift} + {1'b0, track_shift};
  wire [`ARX_SHIFT_W:0] gain_shift = {1'b0, cfg_gain_shift} + {1'b0, track_shift};

  // saturated samples still allowed in the window
  wire [TIMER_W-1:0] sat_count = {{(TIMER_W - COUNT_W) {1'b0}}, s_sat_count};
  wire [TIMER_W-1:0] sat_base = first ? cfg_sat_max : sat_left_reg;
  wire sat_over_next = (!first && sat_over_reg) || sat_count > sat_base;
  wire [TIMER_W-1:0] sat_left_next = sat_count > sat_base ? {TIMER_W{1'b0}} : sat_base - sat_count;

  always @(posedge clk) begin
    if (!rst_n || restart || !run) begin
      timer_reg    <= {WINDOW_W{1'b0}};
      first_reg    <= 1'b1;
      sat_left_reg <= {TIMER_W{1'b0}};
      sat_over_reg <= 1'b0;
    end else begin
      timer_reg    <= window_end ? {WINDOW_W{1'b0}} : timer_reg + 1'b1;
      first_reg    <= window_end;
      sat_left_reg <= sat_left_next;
      sat_over_reg <= sat_over_next;
    end
  end

  // offset and gain of every slice
  wire [SLICES-1:0] sparse;
  wire [SLICES-1:0] quiet;
  wire estimate;
  wire apply;

  genvar slice;
  genvar member;

  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
      wire [PER_SLICE*SAMPLE_W-1:0] samples;

      for (member = 0; member < PER_SLICE; member = member + 1) begin : g_member
        assign samples[member*SAMPLE_W+:SAMPLE_W] = s_data[(slice+member*SLICES)*SAMPLE_W+:SAMPLE_W];
      end

      arx_tical_slice #(
          .PER_SLICE(PER_SLICE),
          .PER_LOG  (PER_LOG)
      ) u_slice (
          .clk            (clk),
          .rst_n          (rst_n),
          .s_data         (samples),
          .first          (first),
          .window_end     (window_end),
          .estimate       (estimate),
          .apply          (apply),
          .reload         (restart),
          .window_log     (window_log),
          .cfg_level_min  (cfg_level_min),
          .cfg_target_mag (cfg_target_mag),
          .offset_shift   (offset_shift),
          .gain_shift     (gain_shift),
          .cfg_settle_step(cfg_settle_step),
          .m_sparse       (sparse[slice]),
          .m_quiet        (quiet[slice]),
          .m_offset       (m_offset[slice*`ARX_OFFSET_W+:`ARX_OFFSET_W]),
          .m_gain         (m_gain[slice*`ARX_GAIN_W+:`ARX_GAIN_W])
      );
    end
  endgenerate

  // window verdict, then estimate and apply two and three cycles after the window
  reg                 window_valid_reg;
  reg                 qualified_reg;
  reg                 estimate_reg;
  reg                 estimate_qualified_reg;
  reg                 apply_valid_reg;
  reg                 apply_qualified_reg;
  reg  [SETTLE_W-1:0] settle_count_reg;
  reg  [ EVENT_W-1:0] discard_count_reg;

  wire                settled = settle_count_reg == SETTLE[SETTLE_W-1:0];
  wire                counted = apply_valid_reg && apply_qualified_reg && run;

  always @(posedge clk) begin
    if (!rst_n || restart || !run) begin
      window_valid_reg <= 1'b0;
      estimate_reg     <= 1'b0;
      apply_valid_reg  <= 1'b0;
    end else begin
      window_valid_reg <= window_end;
      estimate_reg     <= window_valid_reg;
      apply_valid_reg  <= estimate_reg;
    end
  end

  always @(posedge clk) begin
    if (window_end) begin
      qualified_reg <= !(|sparse) && !sat_over_next;
    end
    estimate_qualified_reg <= qualified_reg;
    apply_qualified_reg    <= estimate_qualified_reg;
  end

  always @(posedge clk) begin
    if (!rst_n || restart || !enable) begin
      settle_count_reg <= {SETTLE_W{1'b0}};
      cal_done_reg     <= 1'b0;
    end else begin
      if (counted && !settled) begin
        settle_count_reg <= &quiet ? settle_count_reg + 1'b1 : {SETTLE_W{1'b0}};
      end
      cal_done_reg <= settled || cfg_freeze[0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      discard_count_reg <= {EVENT_W{1'b0}};
    end else if (window_valid_reg && !qualified_reg && !(&discard_count_reg)) begin
      discard_count_reg <= discard_count_reg + 1'b1;
    end
  end

  assign estimate = estimate_reg;
  assign apply = counted && !cfg_freeze[0];

  // skew trims
  wire skew_step;
  wire skew_recenter;

  arx_tical_skew u_skew (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_slice_ted      (s_slice_ted),
      .first            (first),
      .window_end       (window_end),
      .window_valid     (window_valid_reg),
      .window_qualified (qualified_reg),
      .run              (run && skew_enable),
      .freeze           (cfg_freeze[1]),
      .reload           (restart),
      .cfg_skew_interval(cfg_skew_interval),
      .cfg_skew_shift   (cfg_skew_shift),
      .m_skew_trim      (m_skew_trim),
      .m_step           (skew_step),
      .m_recenter       (skew_recenter)
  );

  assign m_cal_done = cal_done_reg;
  assign m_discard_count = discard_count_reg;

endmodule
