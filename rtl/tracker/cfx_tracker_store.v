// ============================================================================
// cfx_tracker_store.v : ESB and SSB RAMs with their write buffers
// ============================================================================
`include "cfx_defs.vh"
`include "cfx_tracker_defs.vh"

module cfx_tracker_store #(
    parameter EXCH_LOG2 = 12,
    parameter SSB_LOG2  = 10
) (
    input  wire                      clk,
    input  wire                      rst,
    output wire                      init_running,
    // reads
    input  wire                      esb_read,
    input  wire [    `CFX_ESB_W-1:0] esb_read_index,
    output wire [`CFX_ESB_ROW_W-1:0] esb_rdata,
    input  wire                      ssb_read,
    input  wire [    `CFX_SSB_W-1:0] ssb_read_index,
    output wire [`CFX_SSB_ROW_W-1:0] ssb_rdata,
    // writes leaving W
    input  wire                      w_retire,
    input  wire                      w_esb_we,
    input  wire [    `CFX_ESB_W-1:0] w_esb_index,
    input  wire [`CFX_ESB_ROW_W-1:0] w_esb_row,
    input  wire                      w_ssb_we,
    input  wire [    `CFX_SSB_W-1:0] w_ssb_index,
    input  wire [`CFX_SSB_ROW_W-1:0] w_ssb_row,
    input  wire [              15:0] w_frame,
    // write buffers
    output reg                       esb_wb_valid_reg,
    output reg  [    `CFX_ESB_W-1:0] esb_wb_index_reg,
    output reg  [`CFX_ESB_ROW_W-1:0] esb_wb_row_reg,
    output reg  [              15:0] esb_wb_frame_reg,
    output reg                       ssb_wb_valid_reg,
    output reg  [    `CFX_SSB_W-1:0] ssb_wb_index_reg,
    output reg  [`CFX_SSB_ROW_W-1:0] ssb_wb_row_reg,
    output reg  [              15:0] ssb_wb_frame_reg,
    // port activity for the access monitor
    output reg                       esb_en,
    output reg                       esb_ram_we,
    output reg                       ssb_en,
    output reg                       ssb_ram_we
);

  localparam EXCHANGES = 1 << EXCH_LOG2;
  localparam SEQUENCES = 1 << SSB_LOG2;
  localparam ESB_ROW_W = `CFX_ESB_ROW_W;
  localparam SSB_ROW_W = `CFX_SSB_ROW_W;

  // ---- Initialisation -----------------------------------------------------------------
  // Clears every ESB row once after reset, so that valid bits start low.
  reg [EXCH_LOG2:0] init_index_reg;

  assign init_running = !init_index_reg[EXCH_LOG2];

  always @(posedge clk) begin
    if (rst) init_index_reg <= {(EXCH_LOG2 + 1) {1'b0}};
    else if (init_running) init_index_reg <= init_index_reg + 1'b1;
  end

  // ---- RAMs -------------------------------------------------------------------------------
  reg [EXCH_LOG2-1:0] esb_addr;
  reg [ESB_ROW_W-1:0] esb_wdata;
  reg [ SSB_LOG2-1:0] ssb_addr;
  reg [SSB_ROW_W-1:0] ssb_wdata;

  cfx_ram_sp #(
      .DEPTH(EXCHANGES),
      .WIDTH(ESB_ROW_W)
  ) esb_ram (
      .clk  (clk),
      .en   (esb_en),
      .we   (esb_ram_we),
      .addr (esb_addr),
      .wdata(esb_wdata),
      .rdata(esb_rdata)
  );

  cfx_ram_sp #(
      .DEPTH(SEQUENCES),
      .WIDTH(SSB_ROW_W)
  ) ssb_ram (
      .clk  (clk),
      .en   (ssb_en),
      .we   (ssb_ram_we),
      .addr (ssb_addr),
      .wdata(ssb_wdata),
      .rdata(ssb_rdata)
  );

  // ---- RAM ports -------------------------------------------------------------------------------------
  // Reads win the port; a write buffer drains in a cycle without a read.
  always @(*) begin
    esb_en     = 1'b0;
    esb_ram_we = 1'b0;
    esb_addr   = esb_read_index[EXCH_LOG2-1:0];
    esb_wdata  = esb_wb_row_reg;
    if (init_running) begin
      esb_en     = 1'b1;
      esb_ram_we = 1'b1;
      esb_addr   = init_index_reg[EXCH_LOG2-1:0];
      esb_wdata  = {ESB_ROW_W{1'b0}};
    end else if (esb_read) begin
      esb_en = 1'b1;
    end else if (esb_wb_valid_reg) begin
      esb_en     = 1'b1;
      esb_ram_we = 1'b1;
      esb_addr   = esb_wb_index_reg[EXCH_LOG2-1:0];
    end

    ssb_en     = 1'b0;
    ssb_ram_we = 1'b0;
    ssb_addr   = ssb_read_index[SSB_LOG2-1:0];
    ssb_wdata  = ssb_wb_row_reg;
    if (ssb_read) begin
      ssb_en = 1'b1;
    end else if (ssb_wb_valid_reg) begin
      ssb_en     = 1'b1;
      ssb_ram_we = 1'b1;
      ssb_addr   = ssb_wb_index_reg[SSB_LOG2-1:0];
    end
  end

  // ---- Write buffers ------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst) begin
      esb_wb_valid_reg <= 1'b0;
      ssb_wb_valid_reg <= 1'b0;
    end else begin
      // a buffer drains on a free port
      if (esb_wb_valid_reg && !esb_read && !init_running) esb_wb_valid_reg <= 1'b0;
      if (ssb_wb_valid_reg && !ssb_read) ssb_wb_valid_reg <= 1'b0;

      if (w_retire) begin
        if (w_esb_we) begin
          esb_wb_valid_reg <= 1'b1;
          esb_wb_index_reg <= w_esb_index;
          esb_wb_row_reg   <= w_esb_row;
          esb_wb_frame_reg <= w_frame;
        end
        if (w_ssb_we) begin
          ssb_wb_valid_reg <= 1'b1;
          ssb_wb_index_reg <= w_ssb_index;
          ssb_wb_row_reg   <= w_ssb_row;
          ssb_wb_frame_reg <= w_frame;
        end
      end
    end
  end

endmodule
