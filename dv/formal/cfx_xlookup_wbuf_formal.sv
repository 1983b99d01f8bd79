// ============================================================================
// cfx_xlookup_wbuf_formal.sv : tag write buffer proof wrapper
// ============================================================================
`include "cfx_defs.vh"

module cfx_xlookup_wbuf_formal #(
    parameter SET_W = 4
) (
    input wire                  clk,
    input wire                  rst,
    input wire                  insert_valid,
    input wire [     SET_W-1:0] insert_set,
    input wire [           1:0] insert_way,
    input wire [          41:0] insert_tag,
    input wire                  delete_valid,
    input wire [     SET_W-1:0] delete_set,
    input wire [           1:0] delete_way,
    input wire [`CFX_ESB_W-1:0] delete_esb,
    input wire [     SET_W-1:0] query_set,
    input wire [           7:0] overlay_select,
    input wire [      4*42-1:0] row_rdata,
    input wire                  drain_grant
);

  localparam ENTRIES = 8;

  wire [ENTRIES-1:0] query_match;
  wire [   4*42-1:0] overlay_row;
  wire               drain_valid;
  wire               drain_write;
  wire [  SET_W-1:0] drain_set;
  wire [   4*42-1:0] drain_row;
  wire               drain_priority;
  wire               room;
  wire               alloc_overflow;
  wire               cond_overflow;
  wire               busy;

  cfx_xlookup_wbuf #(
      .SET_W     (SET_W),
      .ENTRIES   (ENTRIES),
      .HIGH_WATER(2),
      .AGE_LIMIT (8)
  ) dut (
      .clk           (clk),
      .rst           (rst),
      .insert_valid  (insert_valid),
      .insert_set    (insert_set),
      .insert_way    (insert_way),
      .insert_tag    (insert_tag),
      .delete_valid  (delete_valid),
      .delete_set    (delete_set),
      .delete_way    (delete_way),
      .delete_esb    (delete_esb),
      .query_set     (query_set),
      .query_match   (query_match),
      .overlay_select(overlay_select),
      .row_rdata     (row_rdata),
      .overlay_row   (overlay_row),
      .drain_valid   (drain_valid),
      .drain_write   (drain_write),
      .drain_set     (drain_set),
      .drain_row     (drain_row),
      .drain_grant   (drain_grant),
      .drain_priority(drain_priority),
      .room          (room),
      .alloc_overflow(alloc_overflow),
      .cond_overflow (cond_overflow),
      .busy          (busy)
  );

  // ---- Reset -----------------------------------------------------------------
  reg stepped_reg = 1'b0;

  always @(posedge clk) begin
    stepped_reg <= 1'b1;
  end

  always @(*) begin
    if (!stepped_reg) assume (rst);
  end

  // ---- Environment -----------------------------------------------------------
  // Updates come only while room is set, at most one insert and one delete a
  // cycle. The port is granted only to a drain request, and always when the
  // buffer asks for priority, because lookups then wait. Row data is free.
  always @(*) begin
    if (!rst) begin
      if (insert_valid || delete_valid) assume (room);
      if (drain_grant) assume (drain_valid);
      if (drain_priority && drain_valid) assume (drain_grant);
    end
  end

  // ---- Properties ------------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      a_wb_alloc : assert (!alloc_overflow);
      a_wb_cond : assert (!cond_overflow);
    end
  end

  // ---- Inductive strengthening -----------------------------------------------
  // Room means that at most six rows are in use. At most one row waits to be
  // read for a conditional delete, and a way holds a second conditional delete
  // only while its row is being read.
  reg     [3:0] used;
  reg     [3:0] urgent_count;
  reg           second_unread;
  reg           cond_known;
  reg           second_alone;
  reg           set_twice;
  integer       entry;
  integer       other;

  always @(*) begin
    used          = 4'd0;
    urgent_count  = 4'd0;
    second_unread = 1'b0;
    cond_known    = 1'b0;
    second_alone  = 1'b0;
    set_twice     = 1'b0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      used         = used + {3'd0, dut.valid_reg[entry]};
      urgent_count = urgent_count + {3'd0, dut.urgent[entry]};
      if (dut.valid_reg[entry] && |dut.cond1_reg[entry*4+:4] && !dut.reading_reg[entry]) begin
        second_unread = 1'b1;
      end
      if (dut.valid_reg[entry] &&
          |((dut.cond0_reg[entry*4+:4] | dut.cond1_reg[entry*4+:4]) & dut.known_reg[entry*4+:4])) begin
        cond_known = 1'b1;
      end
      if (dut.valid_reg[entry] && |(dut.cond1_reg[entry*4+:4] & ~dut.cond0_reg[entry*4+:4])) begin
        second_alone = 1'b1;
      end
      for (other = entry + 1; other < ENTRIES; other = other + 1) begin
        if (dut.valid_reg[entry] && dut.valid_reg[other] &&
            dut.set_reg[entry*SET_W+:SET_W] == dut.set_reg[other*SET_W+:SET_W]) begin
          set_twice = 1'b1;
        end
      end
    end
  end

  always @(*) begin
    if (stepped_reg && !rst) begin
      h_room_rows : assert (!dut.room_reg || used <= ENTRIES - 2);
      h_one_urgent : assert (urgent_count <= 4'd1);
      h_second_read : assert (!second_unread);
      h_cond_unknown : assert (!cond_known);
      h_second_after_first : assert (!second_alone);
      h_unique_sets : assert (!set_twice);
    end
  end

  // ---- Reachability ----------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      c_full_buffer : cover (&dut.valid_reg);
      c_two_new_rows : cover (insert_valid && delete_valid && insert_set != delete_set);
      c_update_held : cover (!room && busy);
    end
  end

endmodule
