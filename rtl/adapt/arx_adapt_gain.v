`include "arx_defs.vh"

module arx_adapt_gain #(
    parameter integer ERR_LATENCY = 4
) (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                command,
    input  wire                                blocked,
    input  wire                                restart,
    input  wire                                targets_held,
    input  wire [             `ARX_GAIN_W-1:0] cfg_scale,
    input  wire [             `ARX_GAIN_W-1:0] s_common,
    input  wire [`ARX_LEVELS*`ARX_LEVEL_W-1:0] s_level,
    input  wire                                ready_early,
    input  wire                                step_peak_valid,
    input  wire [           `ARX_SAMPLE_W-1:0] s_step_peak,
    input  wire                                cfg_step_enable,
    input  wire [                         3:0] cfg_step_windows,
    input  wire [                         7:0] cfg_step_limit,
    input  wire [                         3:0] cfg_step_hysteresis,
    input  wire [                         3:0] cfg_step_interval,
    output wire                                m_apply,
    output wire [             `ARX_GAIN_W-1:0] m_common,
    output wire                                m_load,
    output wire [`ARX_LEVELS*`ARX_LEVEL_W-1:0] m_level,
    output wire                                m_request,
    output wire                                m_hold,
    output wire                                m_lock,
    output wire                                m_mark,
    output wire                                m_refused,
    output wire [            `ARX_EVENT_W-1:0] m_step_count
);

  localparam integer LEVELS = `ARX_LEVELS;
  localparam integer LEVEL_W = `ARX_LEVEL_W;
  localparam integer GAIN_W = `ARX_GAIN_W;
  localparam integer COMMON_PRODUCT_W = 2 * GAIN_W;
  localparam integer LEVEL_PRODUCT_W = LEVEL_W + GAIN_W + 1;
  localparam integer SCALE_FRAC = 8;
  localparam integer SAMPLE_DELAY = ERR_LATENCY + 1;
  localparam integer SAMPLE_W = `ARX_SAMPLE_W;
  localparam integer EVENT_W = `ARX_EVENT_W;
  localparam integer INTERVAL_W = 16;

  // the slicer takes the first word of the write three edges after the commit edge, through the
  // two stages of the equalizer, and a new write is taken from then on
  localparam [2:0] SETTLE_LAST = 3'd2;

  localparam [2:0] IDLE = 3'd0;
  localparam [2:0] CHECK = 3'd1;
  localparam [2:0] WAIT = 3'd2;
  localparam [2:0] LOAD = 3'd3;
  localparam [2:0] COMMIT = 3'd4;
  localparam [2:0] SETTLE = 3'd5;

  reg [2:0] state_reg;
  reg [2:0] count_reg;
  reg refused_reg;
  reg [GAIN_W-1:0] scale_reg;
  reg step_run_reg;

  // scaled common gain and targets, one multiply per stage
  reg [COMMON_PRODUCT_W-1:0] common_product_reg;
  reg [LEVELS*LEVEL_PRODUCT_W-1:0] level_product_reg;
  reg [GAIN_W-1:0] common_scaled_reg;
  reg [LEVELS*LEVEL_W-1:0] level_scaled_reg;
  reg range_ok_reg;

  localparam [COMMON_PRODUCT_W-1:0] COMMON_HALF = 1 << (SCALE_FRAC - 1);
  localparam signed [LEVEL_PRODUCT_W-1:0] LEVEL_HALF = 1 << (SCALE_FRAC - 1);

  // the low bits of the rounded products are the fraction that the shift drops
  // verilator lint_off UNUSEDSIGNAL
  wire [COMMON_PRODUCT_W-1:0] common_rounded = (common_product_reg + COMMON_HALF) >> SCALE_FRAC;
  // verilator lint_on UNUSEDSIGNAL
  wire common_fits = common_rounded[COMMON_PRODUCT_W-1:GAIN_W] == {(COMMON_PRODUCT_W - GAIN_W) {1'b0}}
      && common_rounded[GAIN_W-1:0] != {GAIN_W{1'b0}};

  reg [LEVELS*LEVEL_W-1:0] level_rounded;
  reg levels_fit;

  always @(*) begin : p_levels
    integer level;
    reg signed [LEVEL_PRODUCT_W-1:0] rounded;
    levels_fit = 1'b1;
    for (level = 0; level < LEVELS; level = level + 1) begin
      rounded = ($signed(level_product_reg[level*LEVEL_PRODUCT_W+:LEVEL_PRODUCT_W]) + LEVEL_HALF)
          >>> SCALE_FRAC;
      level_rounded[level*LEVEL_W+:LEVEL_W] = rounded[LEVEL_W-1:0];
      if (rounded[LEVEL_PRODUCT_W-1:LEVEL_W-1] != {(LEVEL_PRODUCT_W - LEVEL_W + 1) {1'b0}} &&
          rounded[LEVEL_PRODUCT_W-1:LEVEL_W-1] != {(LEVEL_PRODUCT_W - LEVEL_W + 1) {1'b1}}) begin
        levels_fit = 1'b0;
      end
    end
  end

  always @(posedge clk) begin : p_products
    integer level;
    common_product_reg <= s_common * scale_reg;
    for (level = 0; level < LEVELS; level = level + 1) begin
      level_product_reg[level*LEVEL_PRODUCT_W+:LEVEL_PRODUCT_W] <=
          $signed(s_level[level*LEVEL_W+:LEVEL_W]) * $signed({1'b0, scale_reg});
    end
    common_scaled_reg <= common_rounded[GAIN_W-1:0];
    level_scaled_reg  <= level_rounded;
    range_ok_reg      <= common_fits && levels_fit;
  end

  // background step from the window peak
  reg [3:0] over_count_reg;
  reg [INTERVAL_W-1:0] interval_reg;
  reg [EVENT_W-1:0] step_count_reg;

  wire idle = state_reg == IDLE;
  wire step_armed = cfg_step_enable && !blocked && !targets_held;
  wire peak_over = s_step_peak >= cfg_step_limit;
  wire signed [SAMPLE_W+1:0] release_level = $signed({2'b00, cfg_step_limit}) -
      $signed({{(SAMPLE_W - 2) {1'b0}}, cfg_step_hysteresis});
  wire peak_under = $signed({2'b00, s_step_peak}) < release_level;
  wire [3:0] over_count_next = &over_count_reg ? over_count_reg : over_count_reg + 1'b1;
  wire [INTERVAL_W-1:0] interval_next = &interval_reg ? interval_reg : interval_reg + 1'b1;
  wire [INTERVAL_W-1:0] interval_min = {{(INTERVAL_W - 1) {1'b0}}, 1'b1} << cfg_step_interval;
  wire step_due = step_peak_valid && peak_over && over_count_next >= cfg_step_windows &&
      interval_next >= interval_min;

  // refusal rules at the command, and the range once the products describe the held targets
  wire command_accept = command && idle && !blocked && !targets_held;
  wire step_accept = step_due && step_armed && idle && !command;
  wire accept = command_accept || step_accept;
  wire refuse_command = command && !command_accept;
  wire abort = (state_reg == CHECK || state_reg == WAIT) && (restart || blocked);
  wire refuse_range = state_reg == WAIT && !abort && !range_ok_reg;

  // the strobe goes out two cycles before the table is ready, so that the commit meets the
  // first word that the ingress corrects with the new gain
  wire go = state_reg == WAIT && !abort && range_ok_reg && ready_early;

  always @(posedge clk) begin
    if (!rst_n || restart || !step_armed) begin
      over_count_reg <= 4'd0;
      interval_reg   <= {INTERVAL_W{1'b0}};
    end else if (accept) begin
      over_count_reg <= 4'd0;
      interval_reg   <= {INTERVAL_W{1'b0}};
    end else if (step_peak_valid) begin
      if (peak_over) begin
        over_count_reg <= over_count_next;
      end else if (peak_under) begin
        over_count_reg <= 4'd0;
      end
      interval_reg <= interval_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_count_reg <= {EVENT_W{1'b0}};
    end else if (go && step_run_reg && !(&step_count_reg)) begin
      step_count_reg <= step_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg   <= IDLE;
      count_reg   <= 3'd0;
      refused_reg <= 1'b0;
    end else begin
      case (state_reg)
        IDLE: begin
          count_reg <= 3'd0;
          if (accept) begin
            state_reg <= CHECK;
          end
        end
        CHECK: begin
          count_reg <= count_reg + 1'b1;
          if (abort) begin
            state_reg <= IDLE;
          end else if (count_reg == 3'd1) begin
            state_reg <= WAIT;
          end
        end
        WAIT: begin
          if (abort || refuse_range) begin
            state_reg <= IDLE;
          end else if (go) begin
            state_reg <= LOAD;
          end
        end
        LOAD: state_reg <= COMMIT;
        COMMIT: begin
          state_reg <= SETTLE;
          count_reg <= 3'd0;
        end
        default: begin
          count_reg <= count_reg + 1'b1;
          if (count_reg == SETTLE_LAST) begin
            state_reg <= IDLE;
          end
        end
      endcase
      // the flag tells of the last pulse, so a write refused while another runs keeps it set
      if (refuse_command || ((abort || refuse_range) && !step_run_reg)) begin
        refused_reg <= 1'b1;
      end else if (command_accept) begin
        refused_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (command_accept) begin
      scale_reg <= cfg_scale;
    end else if (step_accept) begin
      scale_reg <= `ARX_GAIN_STEP_FACTOR;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      step_run_reg <= 1'b0;
    end else if (accept) begin
      step_run_reg <= step_accept;
    end
  end

  // adaptation takes the first sample of a word of the new gain this many cycles after the commit
  reg [SAMPLE_DELAY:0] mark_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_pipe_reg <= {(SAMPLE_DELAY + 1) {1'b0}};
    end else begin
      mark_pipe_reg <= {mark_pipe_reg[SAMPLE_DELAY-1:0], state_reg == COMMIT};
    end
  end

  assign m_apply = go;
  assign m_common = common_scaled_reg;
  assign m_load = state_reg == LOAD;
  assign m_level = level_scaled_reg;
  assign m_request = state_reg == COMMIT;
  assign m_hold = accept || state_reg == CHECK || state_reg == WAIT || state_reg == LOAD;
  assign m_lock = state_reg == CHECK || state_reg == WAIT || state_reg == LOAD;
  assign m_mark = mark_pipe_reg[SAMPLE_DELAY];
  assign m_refused = refused_reg;
  assign m_step_count = step_count_reg;

endmodule
