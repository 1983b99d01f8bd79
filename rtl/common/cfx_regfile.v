// ============================================================================
// cfx_regfile.v : flop register file, one write and two read ports
// ============================================================================

module cfx_regfile #(
    parameter DEPTH = 1024,
    parameter WIDTH = 8
) (
    input  wire                     clk,
    input  wire                     write_enable,
    input  wire [$clog2(DEPTH)-1:0] write_addr,
    input  wire [        WIDTH-1:0] write_data,
    input  wire [$clog2(DEPTH)-1:0] read_a_addr,
    output wire [        WIDTH-1:0] read_a_data,
    input  wire                     read_b_enable,
    input  wire [$clog2(DEPTH)-1:0] read_b_addr,
    output wire [        WIDTH-1:0] read_b_data
);

  // ---- Storage ---------------------------------------------------------------
  // Built as one register per word, so that synthesis keeps it in flops and
  // does not infer a memory, because the platform macros have a single port.
  // Port A reads in the same cycle. Port B returns its word the cycle after
  // the read and holds it until its next read. Either returns the word
  // stored before a write to the same address in the same cycle.
  wire [DEPTH*WIDTH-1:0] words;
  reg  [      WIDTH-1:0] read_b_reg;

  genvar index;
  generate
    for (index = 0; index < DEPTH; index = index + 1) begin : g_word
      reg [WIDTH-1:0] word_reg;

      always @(posedge clk) begin
        if (write_enable && (write_addr == index)) begin
          word_reg <= write_data;
        end
      end

      assign words[index*WIDTH+:WIDTH] = word_reg;
    end
  endgenerate

  // ---- Read ports ------------------------------------------------------------
  always @(posedge clk) begin
    if (read_b_enable) begin
      read_b_reg <= words[read_b_addr*WIDTH+:WIDTH];
    end
  end

  assign read_a_data = words[read_a_addr*WIDTH+:WIDTH];
  assign read_b_data = read_b_reg;

endmodule
