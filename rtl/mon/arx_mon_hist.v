`include "arx_defs.vh"

module arx_mon_hist #(
    parameter integer BIN_W  = 8,
    parameter integer DATA_W = 32
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [             BIN_W-1:0] s_bin,
    input  wire [        `ARX_SYM_W-1:0] s_level,
    input  wire                          s_valid,
    input  wire                          cfg_freeze,
    input  wire                          clear,
    input  wire                          rd_req,
    input  wire [        `ARX_SYM_W-1:0] rd_level,
    input  wire [             BIN_W-1:0] rd_bin,
    output wire                          rd_valid,
    output wire [            DATA_W-1:0] rd_data,
    output wire                          m_busy,
    output wire [       `ARX_LEVELS-1:0] ram_enable,
    output wire [       `ARX_LEVELS-1:0] ram_write,
    output wire [             BIN_W-1:0] ram_addr,
    output wire [            DATA_W-1:0] ram_wdata,
    input  wire [`ARX_LEVELS*DATA_W-1:0] ram_rdata
);

  localparam integer LEVELS = `ARX_LEVELS;
  localparam integer LEVEL_W = `ARX_SYM_W;
  localparam [BIN_W-1:0] BIN_LAST = {BIN_W{1'b1}};
  localparam [DATA_W-1:0] BIN_MAX = {DATA_W{1'b1}};

  reg                phase_reg;
  reg                clear_reg;
  reg  [  BIN_W-1:0] clear_addr_reg;
  reg                read_pending_reg;
  reg  [LEVEL_W-1:0] read_level_reg;
  reg  [  BIN_W-1:0] read_bin_reg;
  reg                update_pending_reg;
  reg  [LEVEL_W-1:0] update_level_reg;
  reg  [  BIN_W-1:0] update_bin_reg;
  reg                answer_reg;
  reg  [LEVEL_W-1:0] answer_level_reg;
  reg                rd_valid_reg;
  reg  [ DATA_W-1:0] rd_data_reg;

  wire               take_read;
  wire               take_update;
  wire               write_back;
  wire               clear_write;
  wire [ DATA_W-1:0] current;
  wire [ DATA_W-1:0] incremented;

  // Every RAM is read in the cycles with phase low and written back in the next one. A host read
  // takes the place of an update, and during a clear it holds the clear for one cycle.
  assign take_read = read_pending_reg && (clear_reg || !phase_reg);
  assign take_update = !phase_reg && s_valid && !cfg_freeze && !clear_reg && !read_pending_reg;
  assign write_back = update_pending_reg && !clear_reg;
  assign clear_write = clear_reg && !take_read;

  // saturating increment of the word read in the cycle before
  assign current = ram_rdata[update_level_reg*DATA_W+:DATA_W];
  assign incremented = current == BIN_MAX ? BIN_MAX : current + 1'b1;

  genvar level;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      assign ram_enable[level] = clear_write ||
          (take_read && read_level_reg == level) ||
          (take_update && s_level == level) ||
          (write_back && update_level_reg == level);
      assign ram_write[level] = clear_write || (write_back && update_level_reg == level);
    end
  endgenerate

  assign ram_addr = clear_write ? clear_addr_reg :
      take_read ? read_bin_reg :
      write_back ? update_bin_reg : s_bin;
  assign ram_wdata = clear_write ? {DATA_W{1'b0}} : incremented;

  // slot phase
  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= 1'b0;
    end else begin
      phase_reg <= !phase_reg;
    end
  end

  // clear sweep, also run after every reset
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      clear_reg      <= 1'b1;
      clear_addr_reg <= {BIN_W{1'b0}};
    end else if (clear_write) begin
      clear_addr_reg <= clear_addr_reg + 1'b1;
      if (clear_addr_reg == BIN_LAST) begin
        clear_reg <= 1'b0;
      end
    end
  end

  // update write-back
  always @(posedge clk) begin
    if (!rst_n) begin
      update_pending_reg <= 1'b0;
    end else begin
      update_pending_reg <= take_update;
    end
  end

  always @(posedge clk) begin
    update_level_reg <= s_level;
    update_bin_reg   <= s_bin;
  end

  // host read
  always @(posedge clk) begin
    if (!rst_n) begin
      read_pending_reg <= 1'b0;
    end else if (rd_req) begin
      read_pending_reg <= 1'b1;
    end else if (take_read) begin
      read_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rd_req) begin
      read_level_reg <= rd_level;
      read_bin_reg   <= rd_bin;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      answer_reg   <= 1'b0;
      rd_valid_reg <= 1'b0;
    end else begin
      answer_reg   <= take_read;
      rd_valid_reg <= answer_reg;
    end
  end

  always @(posedge clk) begin
    answer_level_reg <= read_level_reg;
    if (answer_reg) begin
      rd_data_reg <= ram_rdata[answer_level_reg*DATA_W+:DATA_W];
    end
  end

  assign rd_valid = rd_valid_reg;
  assign rd_data  = rd_data_reg;
  assign m_busy   = clear_reg;

endmodule
