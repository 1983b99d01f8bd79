// ============================================================================
// cfx_rx_rows_checker.sv : payload row map and free list assertions
// ============================================================================

module cfx_rx_rows_checker #(
    parameter int ROWS  = 256,
    parameter int SLOTS = 1024
) (
    input logic clk,
    input logic rst,

    input logic        alloc_take,
    input logic [ 9:0] alloc_slot,
    input logic [ 7:0] alloc_row,
    input logic        row_available,
    input logic        s_read_valid,
    input logic        s_read_ready,
    input logic [ 9:0] s_read_slot,
    input logic        m_read_valid,
    input logic        m_read_ready,
    input logic [ 7:0] m_read_row,
    input logic        return_valid,
    input logic [ 7:0] return_row,
    input logic        exec_step,
    input logic        walk_step,
    input logic [ 9:0] return_slot,
    input logic [10:0] walk,
    input logic [10:0] release_row,
    input logic        range_push,
    input logic [10:0] range_start,
    input logic [10:0] range_end,
    input logic        range_room,
    input logic        list_ready,
    input logic        list_valid,
    input logic        list_pop,
    input logic [ 8:0] rows_in_use
);

  // ---- Model of row and slot state -------------------------------------------
  // A row is taken from its allocation until its return. A slot returned
  // early must not be read again before it is allocated again.
  bit row_taken    [ROWS];
  bit slot_returned[SLOTS];
  bit slot_pending [SLOTS];
  int rows_taken;

  always @(posedge clk) begin
    if (rst) begin
      foreach (row_taken[row]) row_taken[row] = 1'b0;
      foreach (slot_returned[slot]) slot_returned[slot] = 1'b0;
      foreach (slot_pending[slot]) slot_pending[slot] = 1'b0;
      rows_taken = 0;
    end else begin
      if (return_valid) begin
        if (!row_taken[return_row]) begin
          $error("row %0d returned while free", return_row);
        end
        row_taken[return_row] = 1'b0;
        rows_taken--;
      end
      if (exec_step) begin
        slot_returned[return_slot] = 1'b1;
      end
      // Each slot's row is returned once, by its range or by the walk,
      // before the slot is taken again.
      if (exec_step || walk_step) begin
        if (!slot_pending[return_slot]) begin
          $error("row of slot %0d returned with no row taken for it", return_slot);
        end
        slot_pending[return_slot] = 1'b0;
      end
      if (alloc_take) begin
        if (slot_pending[alloc_slot]) begin
          $error("slot %0d taken again before its row was returned", alloc_slot);
        end
        slot_pending[alloc_slot] = 1'b1;
      end
      if (alloc_take) begin
        if (row_taken[alloc_row]) begin
          $error("row %0d taken twice", alloc_row);
        end
        row_taken[alloc_row] = 1'b1;
        slot_returned[alloc_slot] = 1'b0;
        rows_taken++;
      end
      if (s_read_valid && s_read_ready && slot_returned[s_read_slot]) begin
        $error("read of slot %0d after its row was returned", s_read_slot);
      end
      if (m_read_valid && m_read_ready && !row_taken[m_read_row]) begin
        $error("read of row %0d while it is free", m_read_row);
      end
    end
  end

  // ---- Handshakes ------------------------------------------------------------
  a_alloc_available :
  assert property (@(posedge clk) disable iff (rst) alloc_take |-> row_available)
  else $error("row taken with none free");

  a_list_no_overflow :
  assert property (@(posedge clk) disable iff (rst) return_valid |-> list_ready)
  else $error("free list overflow");

  a_list_no_underflow :
  assert property (@(posedge clk) disable iff (rst) list_pop |-> list_valid)
  else $error("free list underflow");

  a_range_room :
  assert property (@(posedge clk) disable iff (rst) range_push |-> range_room)
  else $error("released range pushed into a full queue");

  a_read_held :
  assert property (@(posedge clk) disable iff (rst)
      m_read_valid && !m_read_ready |=> m_read_valid && $stable(m_read_row))
  else $error("mapped read dropped or changed while held");

  // ---- Counts and ranges -----------------------------------------------------
  a_rows_bound :
  assert property (@(posedge clk) disable iff (rst) int'(rows_in_use) <= ROWS)
  else $error("%0d rows in use", rows_in_use);

  a_rows_count :
  assert property (@(posedge clk) disable iff (rst) ##1 int'(rows_in_use) == rows_taken)
  else $error("rows in use %0d, model %0d", rows_in_use, rows_taken);

  // A released range lies between the walk and the end of the slot ring's
  // use, so the walk reaches its start and steps over it.
  a_range_ahead :
  assert property (@(posedge clk) disable iff (rst)
      range_push |-> int'(11'(range_start - walk)) < SLOTS &&
                     int'(11'(range_end - range_start)) > 0 &&
                     int'(11'(range_end - range_start)) <= 64)
  else $error("range %0d..%0d behind the walk at %0d", range_start, range_end, walk);

  a_walk_behind_release :
  assert property (@(posedge clk) disable iff (rst) int'(11'(release_row - walk)) <= SLOTS)
  else $error("walk %0d past release row %0d", walk, release_row);

  a_one_return :
  assert property (@(posedge clk) disable iff (rst) !(exec_step && walk_step))
  else $error("two rows returned in one cycle");

endmodule
