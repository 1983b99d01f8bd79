// ============================================================================
// cfx_xlookup_pending.v : unresolved opens and replaces, oldest first
// ============================================================================

module cfx_xlookup_pending #(
    parameter SET_W        = 11,
    parameter TAG_W        = 41,
    parameter ENTRIES_LOG2 = 2
) (
    input wire clk,
    input wire rst,

    // ---- New open or replace ------------------------------------------------
    input wire             push_valid,
    input wire [SET_W-1:0] push_set,
    input wire [      3:0] push_place,
    input wire             push_in_cam,
    input wire [TAG_W-1:0] push_tag,

    // ---- Oldest entry, resolved by the sequence tracker ---------------------
    input  wire             resolve,
    output wire             head_valid,
    output reg  [SET_W-1:0] head_set,
    output reg  [      3:0] head_place,
    output reg              head_in_cam,
    output reg  [TAG_W-1:0] head_tag,

    // ---- Set of the waiting header pass -------------------------------------
    input  wire [SET_W-1:0] query_set,
    output reg              query_match,

    output reg  [ENTRIES_LOG2:0] count,
    output wire                  full
);

  localparam ENTRIES = 1 << ENTRIES_LOG2;

  reg     [      ENTRIES-1:0] valid_reg;
  reg     [      ENTRIES-1:0] valid_next;
  reg     [ ENTRIES_LOG2-1:0] head_reg;
  reg     [ ENTRIES_LOG2-1:0] tail_reg;
  reg     [ENTRIES*SET_W-1:0] set_reg;
  reg     [    ENTRIES*4-1:0] place_reg;
  reg     [      ENTRIES-1:0] in_cam_reg;
  reg     [ENTRIES*TAG_W-1:0] tag_reg;

  integer                     count_slot;
  integer                     head_slot;
  integer                     query_slot;

  assign head_valid = valid_reg[head_reg];
  assign full       = &valid_reg;

  // ---- Count, head and set query --------------------------------------------
  always @(*) begin
    count = {(ENTRIES_LOG2 + 1) {1'b0}};
    for (count_slot = 0; count_slot < ENTRIES; count_slot = count_slot + 1) begin
      count = count + {{ENTRIES_LOG2{1'b0}}, valid_reg[count_slot]};
    end
  end

  always @(*) begin
    head_set    = {SET_W{1'b0}};
    head_place  = 4'd0;
    head_in_cam = 1'b0;
    head_tag    = {TAG_W{1'b0}};
    for (head_slot = 0; head_slot < ENTRIES; head_slot = head_slot + 1) begin
      if (head_reg == head_slot[ENTRIES_LOG2-1:0]) begin
        head_set    = set_reg[head_slot*SET_W+:SET_W];
        head_place  = place_reg[head_slot*4+:4];
        head_in_cam = in_cam_reg[head_slot];
        head_tag    = tag_reg[head_slot*TAG_W+:TAG_W];
      end
    end
  end

  always @(*) begin
    query_match = 1'b0;
    for (query_slot = 0; query_slot < ENTRIES; query_slot = query_slot + 1) begin
      if (valid_reg[query_slot] && set_reg[query_slot*SET_W+:SET_W] == query_set) begin
        query_match = 1'b1;
      end
    end
  end

  // ---- Queue ----------------------------------------------------------------
  always @(*) begin
    valid_next = valid_reg;
    if (resolve) begin
      valid_next[head_reg] = 1'b0;
    end
    if (push_valid) begin
      valid_next[tail_reg] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {ENTRIES{1'b0}};
      head_reg  <= {ENTRIES_LOG2{1'b0}};
      tail_reg  <= {ENTRIES_LOG2{1'b0}};
    end else begin
      valid_reg <= valid_next;
      if (resolve) begin
        head_reg <= head_reg + 1'b1;
      end
      if (push_valid) begin
        tail_reg <= tail_reg + 1'b1;
      end
    end
  end

  integer tail_slot;

  always @(posedge clk) begin
    for (tail_slot = 0; tail_slot < ENTRIES; tail_slot = tail_slot + 1) begin
      if (push_valid && tail_reg == tail_slot[ENTRIES_LOG2-1:0]) begin
        set_reg[tail_slot*SET_W+:SET_W] <= push_set;
        place_reg[tail_slot*4+:4]       <= push_place;
        in_cam_reg[tail_slot]           <= push_in_cam;
        tag_reg[tail_slot*TAG_W+:TAG_W] <= push_tag;
      end
    end
  end

endmodule
