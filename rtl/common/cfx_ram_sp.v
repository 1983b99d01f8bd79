// ============================================================================
// cfx_ram_sp.v : single-port RAM wrapper
// ============================================================================

module cfx_ram_sp #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  // ---- Implementation --------------------------------------------------------
  // Arrays smaller than FLOP_BITS stay in flops in every build.
`ifdef CFX_ASAP7
  localparam FLOP_BITS = 4096;
  localparam USE_MACROS = (DEPTH * WIDTH >= FLOP_BITS);
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS) begin : g_macros
      cfx_ram_tiles #(
          .DEPTH(DEPTH),
          .WIDTH(WIDTH)
      ) tiles (
          .clk  (clk),
          .en   (en),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end else begin : g_array
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end
  endgenerate

endmodule
