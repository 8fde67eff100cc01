`include "arx_defs.vh"
`include "arx_regs.vh"

module arx_csr_apb #(
    parameter integer                      LANES          = 144,
    parameter integer                      SHADOWS        = 50,
    parameter integer                      STATUS_WORDS   = 34,
    parameter         [     SHADOWS*12-1:0] SHADOW_ADDRESS = {SHADOWS * 12{1'b0}},
    parameter         [     SHADOWS*32-1:0] SHADOW_MASK    = {SHADOWS * 32{1'b0}},
    parameter         [     SHADOWS*32-1:0] SHADOW_RESET   = {SHADOWS * 32{1'b0}},
    parameter         [   STATUS_WORDS-1:0] STATUS_PRESENT = {STATUS_WORDS{1'b0}},
    parameter integer                      PAYLOAD_W      = 10
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [               11:0] s_apb_paddr,
    input  wire [               31:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    output wire [               31:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,
    output wire                       irq,
    output wire                       link_down,
    input  wire                       link_down_ack,
    input  wire                       rx_ready,
    output wire [     SHADOWS*32-1:0] shadow,
    output wire                       cmd_req_toggle,
    output wire [      PAYLOAD_W-1:0] cmd_payload,
    input  wire                       cmd_ack_toggle,
    input  wire                       cmd_ack_ok,
    input  wire [STATUS_WORDS*32-1:0] snapshot,
    output wire                       ind_req_toggle,
    output wire [               11:0] ind_address,
    input  wire                       ind_ack_toggle,
    input  wire                       ind_ack_ok,
    input  wire [               31:0] ind_data,
    output wire                       ev_req_toggle,
    input  wire                       ev_ack_toggle,
    input  wire                       ev_ack_ok,
    input  wire [                4:0] ev_data
);

  localparam [31:0] ID_VALUE = 32'h41525831;
  localparam integer DECODERS = LANES / `ARX_BLOCK;
  localparam integer INT_W = `ARX_F_INT_ENABLE_ENABLE_W;
  localparam integer IND_W = `ARX_F_IND_ADDR_INDEX_W + `ARX_F_IND_ADDR_SPACE_W;
  localparam integer COMMAND_W = 4;
  localparam [11:0] STATUS_FIRST = `ARX_REG_ST_LINK;
  localparam [11:0] STATUS_LAST = `ARX_REG_SNR_SUM;
  localparam [63:0] STATUS_MAP = {{64 - STATUS_WORDS{1'b0}}, STATUS_PRESENT};

  // link states of a pclk reset
  localparam [1:0] LINK_DOWN_WAIT = 2'd0;
  localparam [1:0] LINK_CLEARED = 2'd1;
  localparam [1:0] LINK_UP_WAIT = 2'd2;
  localparam [1:0] LINK_UP = 2'd3;

  // transfer kinds
  localparam [1:0] KIND_NOW = 2'd0;
  localparam [1:0] KIND_COMMAND = 2'd1;
  localparam [1:0] KIND_INDIRECT = 2'd2;

  wire link_down_ack_sync;
  wire rx_ready_sync;

  arx_sync #(
      .WIDTH(2)
  ) u_link_sync (
      .clk(clk),
      .d  ({link_down_ack, rx_ready}),
      .q  ({link_down_ack_sync, rx_ready_sync})
  );

  // link control
  reg  [1:0] link_state_reg;
  reg        link_down_reg;
  wire       clear;
  wire       cmd_idle;
  wire       ind_idle;
  wire       ev_idle;
  wire       toggles_cleared;
  wire       link_up;

  assign clear = link_state_reg == LINK_CLEARED;
  assign link_up = link_state_reg == LINK_UP;
  assign toggles_cleared = !cmd_req_toggle && !ind_req_toggle && !ev_req_toggle;

  // The toggles are cleared only while the rx_clk end holds its last-seen toggles aligned. The
  // link-down request is held until every request toggle is at its cleared value and every
  // acknowledge has come back equal to it, so the rx_clk end has seen the cleared toggles before it
  // takes requests again, whatever the clock ratio. The idle flags compare the acknowledge with the
  // toggle as it is before the edge, and a toggle that clear takes to 0 at this edge is not yet 0,
  // so the toggles themselves are part of the condition.
  always @(posedge clk) begin
    if (!rst_n) begin
      link_state_reg <= link_down_ack_sync ? LINK_CLEARED : LINK_DOWN_WAIT;
      link_down_reg  <= 1'b1;
    end else begin
      case (link_state_reg)
        LINK_DOWN_WAIT: begin
          if (link_down_ack_sync) begin
            link_state_reg <= LINK_CLEARED;
          end
        end
        LINK_CLEARED: begin
          if (toggles_cleared && cmd_idle && ind_idle && ev_idle) begin
            link_state_reg <= LINK_UP_WAIT;
            link_down_reg  <= 1'b0;
          end
        end
        LINK_UP_WAIT: begin
          if (!link_down_ack_sync) begin
            link_state_reg <= LINK_UP;
          end
        end
        default: link_state_reg <= LINK_UP;
      endcase
    end
  end

  assign link_down = link_down_reg;

  // transfer decode
  wire        setup;
  wire        access;
  wire        complete;
  wire        abandon;
  wire [31:0] byte_mask;
  wire [31:0] write_bits;
  wire [ 9:0] word;
  wire        status_word;
  wire [ 5:0] status_index;
  wire [ 3:0] ind_space;
  wire [ 7:0] ind_index;
  wire        ind_valid;
  reg         active_reg;
  reg         pready_reg;
  reg         pslverr_reg;
  reg  [31:0] prdata_reg;
  reg  [ 1:0] kind_reg;

  assign setup = s_apb_psel && !active_reg && link_up;
  assign access = s_apb_psel && s_apb_penable;
  assign complete = access && pready_reg;
  assign abandon = active_reg && !s_apb_psel;
  assign byte_mask = {{8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}};
  assign write_bits = s_apb_pwdata & byte_mask;
  assign word = s_apb_paddr[11:2];
  assign status_index = word[5:0] - STATUS_FIRST[7:2];
  assign status_word = word >= STATUS_FIRST[11:2] && word <= STATUS_LAST[11:2] &&
      STATUS_MAP[status_index];

  assign ind_space = ind_address[`ARX_F_IND_ADDR_SPACE_LSB+:`ARX_F_IND_ADDR_SPACE_W];
  assign ind_index = ind_address[`ARX_F_IND_ADDR_INDEX_LSB+:`ARX_F_IND_ADDR_INDEX_W];
  assign ind_valid = !ind_space[3] && (ind_space[2] || (ind_space[1:0] != 2'd3 && ind_index < `ARX_SLICES));

  // shadow registers
  reg  [        31:0] shadow_reg      [0:SHADOWS-1];
  reg  [ SHADOWS-1:0] shadow_hit;
  reg  [        31:0] shadow_read;

  integer entry;

  always @(*) begin
    shadow_read = 32'd0;
    for (entry = 0; entry < SHADOWS; entry = entry + 1) begin
      shadow_hit[entry] = {word, 2'b00} == SHADOW_ADDRESS[entry*12+:12];
      if (shadow_hit[entry]) begin
        shadow_read = shadow_reg[entry];
      end
    end
  end

  genvar index;
  generate
    for (index = 0; index < SHADOWS; index = index + 1) begin : shadows
      localparam [31:0] MASK = SHADOW_MASK[index*32+:32];
      localparam [31:0] RESET = SHADOW_RESET[index*32+:32];

      always @(posedge clk) begin
        if (clear) begin
          shadow_reg[index] <= RESET & MASK;
        end else if (complete && s_apb_pwrite && shadow_hit[index]) begin
          shadow_reg[index] <= ((shadow_reg[index] & ~byte_mask) | write_bits) & MASK;
        end
      end

      assign shadow[index*32+:32] = shadow_reg[index];
    end
  endgenerate

  // interrupt, indirect address and snapshot registers
  reg  [        INT_W-1:0] int_status_reg;
  reg  [        INT_W-1:0] int_enable_reg;
  reg                      irq_reg;
  reg  [        IND_W-1:0] ind_address_reg;
  reg  [STATUS_WORDS*32-1:0] snapshot_reg;
  wire                     cmd_done;
  wire                     ind_done;
  wire                     ev_done;
  wire                     write_int_status;
  wire                     write_int_enable;
  wire                     write_ind_address;
  reg  [    PAYLOAD_W-1:0] cmd_payload_reg;

  assign write_int_status = complete && s_apb_pwrite && {word, 2'b00} == `ARX_REG_INT_STATUS;
  assign write_int_enable = complete && s_apb_pwrite && {word, 2'b00} == `ARX_REG_INT_ENABLE;
  assign write_ind_address = complete && s_apb_pwrite && {word, 2'b00} == `ARX_REG_IND_ADDR;

  // The interrupt registers feed no rx_clk logic, so the pclk reset clears them at once and irq
  // falls whatever the rx_clk end does. INT_STATUS is cleared again with the rest, because an event
  // answer can still arrive between the reset and the clear. An event in the same cycle as its
  // write-one-to-clear wins.
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      int_status_reg <= {INT_W{1'b0}};
    end else begin
      int_status_reg <= (int_status_reg & ~(write_int_status ? write_bits[INT_W-1:0] : {INT_W{1'b0}})) |
          ((ev_done && ev_ack_ok) ? ev_data : {INT_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      int_enable_reg <= {INT_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      if (write_int_enable) begin
        int_enable_reg <= (int_enable_reg & ~byte_mask[INT_W-1:0]) | write_bits[INT_W-1:0];
      end
      irq_reg <= |(int_status_reg & int_enable_reg);
    end
  end

  // the rx_clk end reads the indirect address, so it returns to reset only with the clear
  always @(posedge clk) begin
    if (clear) begin
      ind_address_reg <= {IND_W{1'b0}};
    end else if (write_ind_address) begin
      ind_address_reg <= (ind_address_reg & ~byte_mask[IND_W-1:0]) | write_bits[IND_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      snapshot_reg <= {STATUS_WORDS * 32{1'b0}};
    end else if (cmd_done && cmd_ack_ok &&
                 cmd_payload_reg[`ARX_SETS+`ARX_F_COMMAND_SNAPSHOT_LSB]) begin
      snapshot_reg <= snapshot;
    end
  end

  assign irq = irq_reg;
  assign ind_address = ind_address_reg;
  assign cmd_payload = cmd_payload_reg;

  // immediate read data and response
  reg [31:0] read_value;
  reg        read_error;
  reg [ 1:0] kind;
  reg [PAYLOAD_W-1:0] command_bits;

  always @(*) begin
    read_value = 32'd0;
    read_error = 1'b0;
    kind = KIND_NOW;
    command_bits = {PAYLOAD_W{1'b0}};
    case ({word, 2'b00})
      `ARX_REG_ID: read_value = ID_VALUE;
      `ARX_REG_BUILD: begin
        read_value[`ARX_F_BUILD_LANES_LSB+:`ARX_F_BUILD_LANES_W] = LANES[`ARX_F_BUILD_LANES_W-1:0];
        read_value[`ARX_F_BUILD_DECODERS_LSB+:`ARX_F_BUILD_DECODERS_W] =
            DECODERS[`ARX_F_BUILD_DECODERS_W-1:0];
      end
      `ARX_REG_COMMIT: begin
        command_bits[`ARX_SETS-1:0] = write_bits[`ARX_F_COMMIT_SETS_LSB+:`ARX_SETS];
        if (s_apb_pwrite && |command_bits) begin
          kind = KIND_COMMAND;
        end
      end
      `ARX_REG_COMMAND: begin
        command_bits[`ARX_SETS+:COMMAND_W] = write_bits[COMMAND_W-1:0];
        if (s_apb_pwrite && |command_bits) begin
          kind = KIND_COMMAND;
        end
      end
      `ARX_REG_INT_STATUS: read_value[INT_W-1:0] = int_status_reg;
      `ARX_REG_INT_ENABLE: read_value[INT_W-1:0] = int_enable_reg;
      `ARX_REG_LINK: read_value[`ARX_F_LINK_RX_READY_LSB] = rx_ready_sync;
      `ARX_REG_IND_ADDR: read_value[IND_W-1:0] = ind_address_reg;
      `ARX_REG_IND_DATA: begin
        if (!s_apb_pwrite) begin
          if (ind_valid) begin
            kind = KIND_INDIRECT;
          end else begin
            read_error = 1'b1;
          end
        end
      end
      default: begin
        if (|shadow_hit) begin
          read_value = shadow_read;
        end else if (status_word) begin
          read_value = snapshot_reg[status_index*32+:32];
        end else begin
          read_error = 1'b1;
        end
      end
    endcase
  end

  // transfers
  wire cmd_start;
  wire ind_start;

  assign cmd_start = setup && kind == KIND_COMMAND;
  assign ind_start = setup && kind == KIND_INDIRECT;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg  <= 1'b0;
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
      prdata_reg  <= 32'd0;
      kind_reg    <= KIND_NOW;
    end else if (setup) begin
      active_reg  <= 1'b1;
      kind_reg    <= kind;
      pready_reg  <= kind == KIND_NOW;
      pslverr_reg <= kind == KIND_NOW && read_error;
      prdata_reg  <= (kind == KIND_NOW && !s_apb_pwrite && !read_error) ? read_value : 32'd0;
    end else if (complete || abandon) begin
      active_reg  <= 1'b0;
      kind_reg    <= KIND_NOW;
      pready_reg  <= 1'b0;
      pslverr_reg <= 1'b0;
      prdata_reg  <= 32'd0;
    end else if (kind_reg == KIND_COMMAND && cmd_done) begin
      pready_reg  <= 1'b1;
      pslverr_reg <= !cmd_ack_ok;
    end else if (kind_reg == KIND_INDIRECT && ind_done) begin
      pready_reg  <= 1'b1;
      pslverr_reg <= !ind_ack_ok;
      prdata_reg  <= ind_ack_ok ? ind_data : 32'd0;
    end
  end

  always @(posedge clk) begin
    if (clear) begin
      cmd_payload_reg <= {PAYLOAD_W{1'b0}};
    end else if (cmd_start) begin
      cmd_payload_reg <= command_bits;
    end
  end

  // A requester reset drops psel without waiting for the answer, and the slave sees that reset
  // only through the synchronizer. The response is therefore gated with the access phase, so a
  // ready registered for a transfer that is cut never shows outside it.
  assign s_apb_pready = pready_reg && access;
  assign s_apb_pslverr = pslverr_reg && access;
  assign s_apb_prdata = prdata_reg;

  // handshakes
  arx_handshake_src u_cmd_src (
      .clk       (clk),
      .clear     (clear),
      .start     (cmd_start),
      .ack_toggle(cmd_ack_toggle),
      .req_toggle(cmd_req_toggle),
      .idle      (cmd_idle),
      .done      (cmd_done)
  );

  arx_handshake_src u_ind_src (
      .clk       (clk),
      .clear     (clear),
      .start     (ind_start),
      .ack_toggle(ind_ack_toggle),
      .req_toggle(ind_req_toggle),
      .idle      (ind_idle),
      .done      (ind_done)
  );

  // the event loop asks again as soon as each answer is in
  arx_handshake_src u_ev_src (
      .clk       (clk),
      .clear     (clear),
      .start     (link_up && ev_idle),
      .ack_toggle(ev_ack_toggle),
      .req_toggle(ev_req_toggle),
      .idle      (ev_idle),
      .done      (ev_done)
  );

  // the two low address bits select bytes, which this register file does not
  wire unused_ok;

  assign unused_ok = &{1'b0, s_apb_paddr[1:0]};

endmodule
