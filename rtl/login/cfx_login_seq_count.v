// ============================================================================
// cfx_login_seq_count.v : open-sequence counters per login
// ============================================================================
`include "cfx_defs.vh"

module cfx_login_seq_count #(
    parameter LOGIN_LOG2 = 9
) (
    input  wire                                      clk,
    input  wire                                      rst,
    input  wire                                      s_seq_inc_valid,
    input  wire [                   `CFX_SLOT_W-1:0] s_seq_inc_slot,
    input  wire [                    `CFX_GEN_W-1:0] s_seq_inc_gen,
    input  wire                                      s_seq_dec_valid,
    input  wire [                   `CFX_SLOT_W-1:0] s_seq_dec_slot,
    input  wire [                    `CFX_GEN_W-1:0] s_seq_dec_gen,
    input  wire                                      s_seq_query_valid,
    input  wire [                   `CFX_SLOT_W-1:0] s_seq_query_slot,
    output wire [                               7:0] m_seq_query_count,
    input  wire                                      s_clear_valid,
    input  wire [                    LOGIN_LOG2-1:0] s_clear_slot,
    input  wire [`CFX_GEN_W*(1 << LOGIN_LOG2) - 1:0] live_gen
);

  localparam LOGINS = 1 << LOGIN_LOG2;
  localparam COUNT_W = 8;
  localparam [`CFX_SLOT_W:0] SLOT_LIMIT = LOGINS;

  reg  [LOGINS*COUNT_W-1:0] count_reg;
  reg  [LOGINS*COUNT_W-1:0] count_next;
  reg  [       COUNT_W-1:0] query_reg;
  reg  [       COUNT_W-1:0] query_next;

  wire [    LOGIN_LOG2-1:0] inc_index;
  wire [    LOGIN_LOG2-1:0] dec_index;
  wire [    LOGIN_LOG2-1:0] query_index;
  wire                      inc_hit;
  wire                      dec_hit;
  wire                      both_same;
  wire                      query_inc;
  wire                      query_dec;
  wire [       COUNT_W-1:0] inc_value;
  wire [       COUNT_W-1:0] dec_value;
  wire [       COUNT_W-1:0] query_value;

  assign inc_index = s_seq_inc_slot[LOGIN_LOG2-1:0];
  assign dec_index = s_seq_dec_slot[LOGIN_LOG2-1:0];
  assign query_index = s_seq_query_slot[LOGIN_LOG2-1:0];

  // ---- Counter update -------------------------------------------------------
  // An update counts only for the slot's current generation, so the
  // sequences of an old login leave the count when its generation advances,
  // and their later releases are dropped. A login update clears the slot in
  // the cycle its generation advances, ahead of any update of that cycle.
  // An increment and a decrement of one slot in one cycle cancel.
  assign inc_hit = s_seq_inc_valid && ({1'b0, s_seq_inc_slot} < SLOT_LIMIT) &&
                   (live_gen[inc_index*`CFX_GEN_W+:`CFX_GEN_W] == s_seq_inc_gen) &&
                   !(s_clear_valid && s_clear_slot == inc_index);
  assign dec_hit = s_seq_dec_valid && ({1'b0, s_seq_dec_slot} < SLOT_LIMIT) &&
                   (live_gen[dec_index*`CFX_GEN_W+:`CFX_GEN_W] == s_seq_dec_gen) &&
                   !(s_clear_valid && s_clear_slot == dec_index);
  assign both_same = inc_hit && dec_hit && (s_seq_inc_slot == s_seq_dec_slot);

  assign inc_value = count_reg[inc_index*COUNT_W+:COUNT_W] + 1'b1;
  assign dec_value = count_reg[dec_index*COUNT_W+:COUNT_W] - 1'b1;

  always @(*) begin
    count_next = count_reg;
    if (inc_hit && !both_same) begin
      count_next[inc_index*COUNT_W+:COUNT_W] = inc_value;
    end
    if (dec_hit && !both_same) begin
      count_next[dec_index*COUNT_W+:COUNT_W] = dec_value;
    end
    if (s_clear_valid) begin
      count_next[s_clear_slot*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
    end
  end

  // ---- Query ----------------------------------------------------------------
  // The registered count includes the updates of the query cycle.
  assign query_value = count_reg[query_index*COUNT_W+:COUNT_W];
  assign query_inc   = inc_hit && !both_same && (s_seq_inc_slot == s_seq_query_slot);
  assign query_dec   = dec_hit && !both_same && (s_seq_dec_slot == s_seq_query_slot);

  always @(*) begin
    query_next = query_value;
    if ({1'b0, s_seq_query_slot} >= SLOT_LIMIT) begin
      query_next = {COUNT_W{1'b0}};
    end else if (s_clear_valid && s_clear_slot == query_index) begin
      query_next = {COUNT_W{1'b0}};
    end else if (query_inc) begin
      query_next = query_value + 1'b1;
    end else if (query_dec) begin
      query_next = query_value - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {(LOGINS * COUNT_W) {1'b0}};
      query_reg <= {COUNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
      if (s_seq_query_valid) query_reg <= query_next;
    end
  end

  assign m_seq_query_count = query_reg;

endmodule
