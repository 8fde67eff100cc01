`include "arx_defs.vh"
`include "arx_regs.vh"

module arx_csr_rx #(
    parameter integer                     SHADOWS      = 50,
    parameter integer                     STATUS_WORDS = 34,
    parameter         [    SHADOWS*3-1:0] SHADOW_SET   = {SHADOWS * 3{1'b0}},
    parameter         [   SHADOWS*32-1:0] SHADOW_MASK  = {SHADOWS * 32{1'b0}},
    parameter         [   SHADOWS*32-1:0] SHADOW_RESET = {SHADOWS * 32{1'b0}},
    parameter integer                     PAYLOAD_W    = 10
) (
    input  wire                                       clk,
    input  wire                                       rst_n,
    input  wire                                       link_down,
    output wire                                       link_down_ack,
    output wire                                       rx_ready,
    input  wire [                     SHADOWS*32-1:0] shadow,
    output wire [                     SHADOWS*32-1:0] active,
    output wire [                     SHADOWS*32-1:0] active_next,
    input  wire                                       cmd_req_toggle,
    input  wire [                      PAYLOAD_W-1:0] cmd_payload,
    output wire                                       cmd_ack_toggle,
    output wire                                       cmd_ack_ok,
    output wire                                       cmd_clear_counters,
    output wire                                       cmd_clear_hist,
    output wire                                       cmd_gain_write,
    input  wire [                STATUS_WORDS*32-1:0] status,
    output wire [                STATUS_WORDS*32-1:0] snapshot,
    input  wire                                       ind_req_toggle,
    input  wire [                               11:0] ind_address,
    output wire                                       ind_ack_toggle,
    output wire                                       ind_ack_ok,
    output wire [                               31:0] ind_data,
    input  wire [   `ARX_SLICES*`ARX_OFFSET_W-1:0]    st_offset,
    input  wire [     `ARX_SLICES*`ARX_GAIN_W-1:0]    st_gain,
    input  wire [     `ARX_SLICES*`ARX_TRIM_W-1:0]    st_trim,
    output wire                                       hist_rd_req,
    output wire [                                1:0] hist_rd_level,
    output wire [                                7:0] hist_rd_bin,
    input  wire                                       hist_rd_valid,
    input  wire [                               31:0] hist_rd_data,
    input  wire                                       ev_req_toggle,
    output wire                                       ev_ack_toggle,
    output wire                                       ev_ack_ok,
    output wire [                                4:0] ev_data,
    input  wire                                       ev_lock_loss,
    input  wire                                       ev_saturation,
    input  wire                                       sig_det,
    input  wire [                `ARX_EVENT_W-1:0]    st_timeout_count
);

  localparam integer OFFSET_W = `ARX_OFFSET_W;
  localparam integer GAIN_W = `ARX_GAIN_W;
  localparam integer TRIM_W = `ARX_TRIM_W;
  localparam integer COMMAND_BASE = `ARX_SETS;
  localparam integer SNAPSHOT_BIT = COMMAND_BASE + `ARX_F_COMMAND_SNAPSHOT_LSB;
  localparam integer CLEAR_COUNTERS_BIT = COMMAND_BASE + `ARX_F_COMMAND_CLEAR_COUNTERS_LSB;
  localparam integer CLEAR_HIST_BIT = COMMAND_BASE + `ARX_F_COMMAND_CLEAR_HIST_LSB;
  localparam integer GAIN_WRITE_BIT = COMMAND_BASE + `ARX_F_COMMAND_GAIN_WRITE_LSB;

  // arx_mon answers a histogram read within 8 cycles, the guard only keeps the bus from hanging
  localparam [3:0] HIST_GUARD = 4'd15;

  // link state
  wire link_down_sync;
  wire flush;
  wire ready;
  reg  link_down_last_reg;
  reg  link_down_ack_reg;
  reg  rx_ready_reg;

  arx_sync u_link_down_sync (
      .clk(clk),
      .d  (link_down),
      .q  (link_down_sync)
  );

  // The handshakes align their last-seen toggles for one edge more after the link-down level falls,
  // so a cleared request toggle that reaches this domain at the same edge as the fall is aligned to
  // and never taken as a request, whatever the clock ratio. Like the synchronizer flops, the flop
  // that holds the level for that edge has no reset, because the alignment runs in either reset.
  always @(posedge clk) begin
    link_down_last_reg <= link_down_sync;
  end

  assign flush = link_down_sync || link_down_last_reg;
  assign ready = rst_n && !flush;

  // The acknowledge follows the request in either reset, because the pclk end must be able to
  // finish its own reset while this domain is held in reset.
  always @(posedge clk) begin
    link_down_ack_reg <= flush;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rx_ready_reg <= 1'b0;
    end else begin
      rx_ready_reg <= !flush;
    end
  end

  assign link_down_ack = link_down_ack_reg;
  assign rx_ready = rx_ready_reg;

  // command handshake
  wire                 cmd_request;
  wire                 cmd_take;
  wire [`ARX_SETS-1:0] commit_sets;

  arx_handshake_dst u_cmd_dst (
      .clk       (clk),
      .flush     (flush),
      .refuse    (!rst_n),
      .req_toggle(cmd_req_toggle),
      .respond   (cmd_take),
      .respond_ok(1'b1),
      .request   (cmd_request),
      .ack_toggle(cmd_ack_toggle),
      .ack_ok    (cmd_ack_ok)
  );

  assign cmd_take = cmd_request && ready;
  assign commit_sets = cmd_payload[`ARX_SETS-1:0];

  // settings in force
  //
  // active_next is the value that active takes at the coming edge. Copies and products of a setting
  // elsewhere register it, so they change at the same edge as the setting itself.
  reg [31:0] active_reg[0:SHADOWS-1];

  genvar entry;
  generate
    for (entry = 0; entry < SHADOWS; entry = entry + 1) begin : settings
      localparam [31:0] MASK = SHADOW_MASK[entry*32+:32];
      localparam [31:0] RESET = SHADOW_RESET[entry*32+:32];
      localparam [2:0] SET = SHADOW_SET[entry*3+:3];

      reg [31:0] setting_next;

      always @(*) begin
        if (!rst_n) begin
          setting_next = RESET & MASK;
        end else if (cmd_take && commit_sets[SET]) begin
          setting_next = shadow[entry*32+:32] & MASK;
        end else begin
          setting_next = active_reg[entry];
        end
      end

      always @(posedge clk) begin
        active_reg[entry] <= setting_next;
      end

      assign active[entry*32+:32] = active_reg[entry];
      assign active_next[entry*32+:32] = setting_next;
    end
  endgenerate

  // command pulses
  reg clear_counters_reg;
  reg clear_hist_reg;
  reg gain_write_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      clear_counters_reg <= 1'b0;
      clear_hist_reg     <= 1'b0;
      gain_write_reg     <= 1'b0;
    end else begin
      clear_counters_reg <= cmd_take && cmd_payload[CLEAR_COUNTERS_BIT];
      clear_hist_reg     <= cmd_take && cmd_payload[CLEAR_HIST_BIT];
      gain_write_reg     <= cmd_take && cmd_payload[GAIN_WRITE_BIT];
    end
  end

  assign cmd_clear_counters = clear_counters_reg;
  assign cmd_clear_hist = clear_hist_reg;
  assign cmd_gain_write = gain_write_reg;

  // snapshot holding registers, kept through a reset of this domain
  reg [STATUS_WORDS*32-1:0] snapshot_reg;

  always @(posedge clk) begin
    if (cmd_take && cmd_payload[SNAPSHOT_BIT]) begin
      snapshot_reg <= status;
    end
  end

  assign snapshot = snapshot_reg;

  // indirect reads
  localparam IND_IDLE = 1'b0;
  localparam IND_HIST = 1'b1;

  wire        ind_request;
  wire        ind_take;
  wire        ind_respond;
  wire        ind_respond_ok;
  wire [ 2:0] ind_space;
  wire [ 7:0] ind_index;
  reg  [31:0] slice_value;
  reg         ind_state_reg;
  reg  [ 3:0] ind_guard_reg;
  reg  [31:0] ind_data_reg;
  reg         hist_rd_req_reg;
  reg  [ 1:0] hist_rd_level_reg;
  reg  [ 7:0] hist_rd_bin_reg;

  arx_handshake_dst u_ind_dst (
      .clk       (clk),
      .flush     (flush),
      .refuse    (!rst_n),
      .req_toggle(ind_req_toggle),
      .respond   (ind_respond),
      .respond_ok(ind_respond_ok),
      .request   (ind_request),
      .ack_toggle(ind_ack_toggle),
      .ack_ok    (ind_ack_ok)
  );

  assign ind_space = ind_address[`ARX_F_IND_ADDR_SPACE_LSB+:3];
  assign ind_index = ind_address[`ARX_F_IND_ADDR_INDEX_LSB+:`ARX_F_IND_ADDR_INDEX_W];
  assign ind_take = ind_request && ready && ind_state_reg == IND_IDLE;

  // slice spaces answer at once, histogram spaces when arx_mon returns the bin
  assign ind_respond = (ind_take && !ind_space[2]) ||
      (ind_state_reg == IND_HIST && (hist_rd_valid || ind_guard_reg == HIST_GUARD));
  assign ind_respond_ok = ind_state_reg == IND_IDLE || hist_rd_valid;

  integer slice;

  always @(*) begin
    slice_value = 32'd0;
    for (slice = 0; slice < `ARX_SLICES; slice = slice + 1) begin
      if (ind_index == slice[7:0]) begin
        case (ind_space[1:0])
          2'd0: begin
            slice_value = {
              {32 - OFFSET_W{st_offset[slice*OFFSET_W+OFFSET_W-1]}}, st_offset[slice*OFFSET_W+:OFFSET_W]
            };
          end
          2'd1: slice_value = {{32 - GAIN_W{1'b0}}, st_gain[slice*GAIN_W+:GAIN_W]};
          default: begin
            slice_value = {{32 - TRIM_W{st_trim[slice*TRIM_W+TRIM_W-1]}}, st_trim[slice*TRIM_W+:TRIM_W]};
          end
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      ind_state_reg   <= IND_IDLE;
      ind_guard_reg   <= 4'd0;
      hist_rd_req_reg <= 1'b0;
    end else begin
      hist_rd_req_reg <= ind_take && ind_space[2];
      if (ind_take && ind_space[2]) begin
        ind_state_reg <= IND_HIST;
        ind_guard_reg <= 4'd0;
      end else if (ind_respond) begin
        ind_state_reg <= IND_IDLE;
      end else if (ind_state_reg == IND_HIST) begin
        ind_guard_reg <= ind_guard_reg + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hist_rd_level_reg <= 2'd0;
      hist_rd_bin_reg   <= 8'd0;
    end else if (ind_take && ind_space[2]) begin
      hist_rd_level_reg <= ind_space[1:0];
      hist_rd_bin_reg   <= ind_index;
    end
  end

  always @(posedge clk) begin
    if (ind_take && !ind_space[2]) begin
      ind_data_reg <= slice_value;
    end else if (ind_state_reg == IND_HIST && hist_rd_valid) begin
      ind_data_reg <= hist_rd_data;
    end
  end

  assign ind_data = ind_data_reg;
  assign hist_rd_req = hist_rd_req_reg;
  assign hist_rd_level = hist_rd_level_reg;
  assign hist_rd_bin = hist_rd_bin_reg;

  // event detection
  reg                     sig_det_prev_reg;
  reg [`ARX_EVENT_W-1:0] timeout_prev_reg;
  reg [              4:0] events;

  always @(posedge clk) begin
    sig_det_prev_reg <= sig_det;
    timeout_prev_reg <= st_timeout_count;
  end

  always @(*) begin
    events = 5'd0;
    events[`ARX_F_INT_STATUS_LOCK_LOSS_LSB] = ev_lock_loss;
    events[`ARX_F_INT_STATUS_SATURATION_LSB] = ev_saturation;
    events[`ARX_F_INT_STATUS_SIGNAL_LOSS_LSB] = sig_det_prev_reg && !sig_det;
    events[`ARX_F_INT_STATUS_TIMEOUT_LSB] = st_timeout_count != timeout_prev_reg;
  end

  // event accumulator, handed over and refilled in one cycle
  wire       ev_request;
  wire       ev_take;
  reg  [4:0] ev_pending_reg;
  reg  [4:0] ev_data_reg;

  arx_handshake_dst u_ev_dst (
      .clk       (clk),
      .flush     (flush),
      .refuse    (!rst_n),
      .req_toggle(ev_req_toggle),
      .respond   (ev_take),
      .respond_ok(1'b1),
      .request   (ev_request),
      .ack_toggle(ev_ack_toggle),
      .ack_ok    (ev_ack_ok)
  );

  assign ev_take = ev_request && ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_pending_reg <= 5'd1 << `ARX_F_INT_STATUS_RX_RESET_LSB;
    end else if (ev_take) begin
      ev_pending_reg <= events;
    end else begin
      ev_pending_reg <= ev_pending_reg | events;
    end
  end

  always @(posedge clk) begin
    if (ev_take) begin
      ev_data_reg <= ev_pending_reg;
    end
  end

  assign ev_data = ev_data_reg;

  // spaces above 7 are refused at the pclk end
  wire unused_ok;

  assign unused_ok = &{1'b0, ind_address[11]};

endmodule
