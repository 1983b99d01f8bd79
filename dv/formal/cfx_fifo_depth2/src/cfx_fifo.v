// ============================================================================
// cfx_fifo.v : synchronous flop FIFO
// ============================================================================

module cfx_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 8
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire                   s_valid,
    output wire                   s_ready,
    input  wire [      WIDTH-1:0] s_data,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [      WIDTH-1:0] m_data,
    output wire [$clog2(DEPTH):0] count
);

  localparam POINTER_WIDTH = $clog2(DEPTH);
  localparam COUNT_WIDTH = POINTER_WIDTH + 1;

  reg  [POINTER_WIDTH-1:0] write_pointer_reg;
  reg  [POINTER_WIDTH-1:0] write_pointer_next;
  reg  [POINTER_WIDTH-1:0] read_pointer_reg;
  reg  [POINTER_WIDTH-1:0] read_pointer_next;
  reg  [  COUNT_WIDTH-1:0] count_reg;
  reg  [  COUNT_WIDTH-1:0] count_next;

  reg  [        WIDTH-1:0] storage            [0:DEPTH-1];

  wire                     push;
  wire                     pop;

  // ---- Handshakes ------------------------------------------------------------
  // The count never exceeds DEPTH, a power of two, so its top bit means full.
  assign s_ready = !count_reg[POINTER_WIDTH];
  assign m_valid = |count_reg;
  assign m_data  = storage[read_pointer_reg];
  assign count   = count_reg;

  assign push    = s_valid & s_ready;
  assign pop     = m_valid & m_ready;

  // ---- Pointers and count ----------------------------------------------------
  always @(*) begin
    write_pointer_next = write_pointer_reg;
    read_pointer_next  = read_pointer_reg;
    count_next         = count_reg;

    if (push) begin
      write_pointer_next = write_pointer_reg + 1'b1;
    end

    if (pop) begin
      read_pointer_next = read_pointer_reg + 1'b1;
    end

    if (push && !pop) begin
      count_next = count_reg + 1'b1;
    end else if (pop && !push) begin
      count_next = count_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      write_pointer_reg <= {POINTER_WIDTH{1'b0}};
      read_pointer_reg  <= {POINTER_WIDTH{1'b0}};
      count_reg         <= {COUNT_WIDTH{1'b0}};
    end else begin
      write_pointer_reg <= write_pointer_next;
      read_pointer_reg  <= read_pointer_next;
      count_reg         <= count_next;
    end
  end

  // ---- Storage ---------------------------------------------------------------
  always @(posedge clk) begin
    if (push) begin
      storage[write_pointer_reg] <= s_data;
    end
  end

endmodule
