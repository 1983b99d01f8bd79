// ============================================================================
// cfx_xlookup_free.v : ESB index free list
// ============================================================================
`include "cfx_defs.vh"

module cfx_xlookup_free #(
    parameter EXCH_LOG2 = 12
) (
    input wire clk,
    input wire rst,

    // ---- Returned indices ------------------------------------------------------
    input wire                  free_valid,
    input wire [`CFX_ESB_W-1:0] free_esb,
    input wire                  return_valid,
    input wire [`CFX_ESB_W-1:0] return_esb,

    // ---- Next index to hand out ------------------------------------------------
    output wire                  ready_valid,
    output wire [`CFX_ESB_W-1:0] ready_esb,
    input  wire                  take,

    output wire [EXCH_LOG2:0] free_count,
    output wire               room,
    output wire               stage_overflow,
    output wire               busy
);

  localparam EXCHANGES = 1 << EXCH_LOG2;
  localparam COUNT_W = EXCH_LOG2 + 1;
  localparam STAGES = 4;
  localparam STAGE_COUNT_W = 3;

  // ---- State -----------------------------------------------------------------
  // Indices never handed out since reset come from a counter, so the RAM
  // needs no initialisation. Returned indices queue in the RAM behind a
  // small staging queue that takes two returns a cycle. Returns are taken
  // only while room is set, which holds when the queue can take two more.
  reg     [           COUNT_W-1:0] fresh_reg;
  reg     [           COUNT_W-1:0] fresh_next;
  reg     [         EXCH_LOG2-1:0] write_pointer_reg;
  reg     [         EXCH_LOG2-1:0] write_pointer_next;
  reg     [         EXCH_LOG2-1:0] read_pointer_reg;
  reg     [         EXCH_LOG2-1:0] read_pointer_next;
  reg     [           COUNT_W-1:0] queued_reg;
  reg     [           COUNT_W-1:0] queued_next;
  reg     [ STAGES*`CFX_ESB_W-1:0] stage_reg;
  reg     [ STAGES*`CFX_ESB_W-1:0] stage_next;
  reg     [     STAGE_COUNT_W-1:0] stage_count_reg;
  reg     [     STAGE_COUNT_W-1:0] stage_count_next;
  reg                              ready_valid_reg;
  reg                              ready_valid_next;
  reg     [        `CFX_ESB_W-1:0] ready_esb_reg;
  reg     [        `CFX_ESB_W-1:0] ready_esb_next;
  reg                              reading_reg;
  reg                              reading_next;
  reg     [           COUNT_W-1:0] free_count_reg;
  reg     [           COUNT_W-1:0] free_count_next;
  reg                              stage_overflow_next;
  reg                              room_reg;

  reg                              ram_en;
  reg                              ram_we;
  reg     [         EXCH_LOG2-1:0] ram_addr;
  reg     [        `CFX_ESB_W-1:0] ram_wdata;
  wire    [        `CFX_ESB_W-1:0] ram_rdata;

  reg                              refill;
  reg                              stage_pop;
  reg     [     STAGE_COUNT_W-1:0] stage_fill;
  reg     [                  31:0] free_index;
  reg     [                  31:0] return_index;
  integer                          slot;

  wire                             fresh_left;
  wire    [        `CFX_ESB_W-1:0] fresh_esb;
  // Zero extension of the counter; its top bits are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire    [`CFX_ESB_W+COUNT_W-1:0] fresh_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fresh_left = !fresh_reg[EXCH_LOG2];
  assign fresh_wide = {{`CFX_ESB_W{1'b0}}, fresh_reg};
  assign fresh_esb  = fresh_wide[`CFX_ESB_W-1:0];

  // ---- Next state ------------------------------------------------------------
  always @(*) begin
    fresh_next          = fresh_reg;
    write_pointer_next  = write_pointer_reg;
    read_pointer_next   = read_pointer_reg;
    queued_next         = queued_reg;
    stage_next          = stage_reg;
    ready_valid_next    = ready_valid_reg && !take;
    ready_esb_next      = ready_esb_reg;
    reading_next        = 1'b0;
    stage_overflow_next = 1'b0;
    ram_en              = 1'b0;
    ram_we              = 1'b0;
    ram_addr            = read_pointer_reg;
    ram_wdata           = stage_reg[`CFX_ESB_W-1:0];
    stage_pop           = 1'b0;

    // refill order: counter, staging queue, RAM
    refill              = !ready_valid_next && !reading_reg;

    if (reading_reg) begin
      ready_valid_next = 1'b1;
      ready_esb_next   = ram_rdata;
    end else if (refill && fresh_left) begin
      ready_valid_next = 1'b1;
      ready_esb_next   = fresh_esb;
      fresh_next       = fresh_reg + 1'b1;
    end else if (refill && stage_count_reg != 0) begin
      ready_valid_next = 1'b1;
      ready_esb_next   = stage_reg[`CFX_ESB_W-1:0];
      stage_pop        = 1'b1;
    end else if (refill && queued_reg != 0) begin
      ram_en            = 1'b1;
      reading_next      = 1'b1;
      read_pointer_next = read_pointer_reg + 1'b1;
      queued_next       = queued_reg - 1'b1;
    end

    // staging queue to RAM when the port is free
    if (!ram_en && !stage_pop && stage_count_reg != 0) begin
      ram_en             = 1'b1;
      ram_we             = 1'b1;
      ram_addr           = write_pointer_reg;
      write_pointer_next = write_pointer_reg + 1'b1;
      queued_next        = queued_reg + 1'b1;
      stage_pop          = 1'b1;
    end

    // staging queue shift and append
    if (stage_pop) begin
      stage_next = stage_reg >> `CFX_ESB_W;
    end
    stage_fill   = stage_count_reg - {{(STAGE_COUNT_W - 1) {1'b0}}, stage_pop};

    free_index   = {{(32 - STAGE_COUNT_W) {1'b0}}, stage_fill};
    return_index = free_index + {{(32 - 1) {1'b0}}, free_valid};

    if (free_valid) begin
      for (slot = 0; slot < STAGES; slot = slot + 1) begin
        if (slot == free_index) begin
          stage_next[slot*`CFX_ESB_W+:`CFX_ESB_W] = free_esb;
        end
      end
    end
    if (return_valid) begin
      for (slot = 0; slot < STAGES; slot = slot + 1) begin
        if (slot == return_index) begin
          stage_next[slot*`CFX_ESB_W+:`CFX_ESB_W] = return_esb;
        end
      end
    end

    stage_count_next = stage_fill + {{(STAGE_COUNT_W - 1) {1'b0}}, free_valid} +
        {{(STAGE_COUNT_W - 1) {1'b0}}, return_valid};
    if (stage_count_next > STAGES) begin
      stage_overflow_next = 1'b1;
    end

    free_count_next = free_count_reg + {{(COUNT_W - 1) {1'b0}}, free_valid} +
        {{(COUNT_W - 1) {1'b0}}, return_valid} - {{(COUNT_W - 1) {1'b0}}, take};
  end

  always @(posedge clk) begin
    if (rst) begin
      fresh_reg         <= {COUNT_W{1'b0}};
      write_pointer_reg <= {EXCH_LOG2{1'b0}};
      read_pointer_reg  <= {EXCH_LOG2{1'b0}};
      queued_reg        <= {COUNT_W{1'b0}};
      stage_count_reg   <= {STAGE_COUNT_W{1'b0}};
      ready_valid_reg   <= 1'b0;
      reading_reg       <= 1'b0;
      free_count_reg    <= {1'b1, {EXCH_LOG2{1'b0}}};
      room_reg          <= 1'b0;
    end else begin
      fresh_reg         <= fresh_next;
      write_pointer_reg <= write_pointer_next;
      read_pointer_reg  <= read_pointer_next;
      queued_reg        <= queued_next;
      stage_count_reg   <= stage_count_next;
      ready_valid_reg   <= ready_valid_next;
      reading_reg       <= reading_next;
      free_count_reg    <= free_count_next;
      room_reg          <= stage_count_next <= STAGES - 2;
    end
  end

  always @(posedge clk) begin
    stage_reg     <= stage_next;
    ready_esb_reg <= ready_esb_next;
  end

  // ---- Returned index queue --------------------------------------------------
  cfx_ram_sp #(
      .DEPTH(EXCHANGES),
      .WIDTH(`CFX_ESB_W)
  ) queue_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign ready_valid = ready_valid_reg;
  assign ready_esb = ready_esb_reg;
  assign free_count = free_count_reg;
  assign stage_overflow = stage_overflow_next;
  assign room = room_reg;
  assign busy = reading_reg || stage_count_reg != 0 || (!ready_valid_reg && free_count_reg != 0);

endmodule
