// ============================================================================
// cfx_timer_wheel_formal.sv : timer wheel proof wrapper
// ============================================================================
`include "cfx_defs.vh"

module cfx_timer_wheel_formal #(
    parameter SSB_LOG2 = 6,
    parameter READY_ALWAYS = 0,
    parameter CHOICE = 0
) (
    input wire                         clk,
    input wire                         rst,
    input wire                         tick,
    input wire                         s_arm_valid,
    input wire                         s_arm_set,
    input wire [       `CFX_SSB_W-1:0] s_arm_ssb,
    input wire [`CFX_WHEEL_SLOT_W-1:0] s_arm_slot,
    input wire [ `CFX_TIMER_NOW_W-1:0] s_arm_now,
    input wire                         m_check_ready
);

  localparam SSBS = 1 << SSB_LOG2;
  localparam SLOT_W = `CFX_WHEEL_SLOT_W;

  wire [ `CFX_TIMER_NOW_W-1:0] timer_now;
  wire                         s_arm_ready;
  wire                         m_check_valid;
  wire [       `CFX_SSB_W-1:0] m_check_ssb;
  wire [`CFX_WHEEL_SLOT_W-1:0] m_check_slot;
  wire                         busy;

  cfx_timer_wheel #(
      .SSB_LOG2(SSB_LOG2)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .tick         (tick),
      .timer_now    (timer_now),
      .s_arm_valid  (s_arm_valid),
      .s_arm_ready  (s_arm_ready),
      .s_arm_set    (s_arm_set),
      .s_arm_ssb    (s_arm_ssb),
      .s_arm_slot   (s_arm_slot),
      .s_arm_now    (s_arm_now),
      .m_check_valid(m_check_valid),
      .m_check_ready(m_check_ready),
      .m_check_ssb  (m_check_ssb),
      .m_check_slot (m_check_slot),
      .busy         (busy)
  );

  // ---- Reset -----------------------------------------------------------------
  reg stepped_reg = 1'b0;

  always @(posedge clk) begin
    stepped_reg <= 1'b1;
  end

  // For the slot choice the wheel is never a full revolution behind.
  localparam NOW_W = `CFX_TIMER_NOW_W;
  localparam SLOTS = `CFX_WHEEL_SLOTS;

  always @(*) begin
    if (!stepped_reg) assume (rst);
    assume (s_arm_ssb < SSBS);
    if (READY_ALWAYS) assume (m_check_ready);
    if (CHOICE) begin
      if (tick) assume (dut.lag_reg < SLOTS - 1);
    end
  end

  // ---- Watched bit -------------------------------------------------------------
  // One SSB and one slot chosen by the solver. Armed follows the arms and
  // disarms as the wheel applies them, in arrival order. Pending covers the
  // bit from the read of its row to its scan, and queued counts its checks in
  // the output FIFO.
  reg [SSB_LOG2-1:0] watched_ssb_reg;
  reg [SLOT_W-1:0] watched_slot_reg;
  reg armed_reg;
  reg pending_reg;
  reg [1:0] queued_reg;
  reg [7:0] wait_reg;
  reg [NOW_W-1:0] due_reg;

  // Count of the last slot taken in tick order. A due count is ahead of it
  // when the distance is 1 to 32,768 plus the lag, as the wheel reads it.
  wire [NOW_W-1:0] take_position = dut.timer_now_reg - {{(NOW_W - 8) {1'b0}}, dut.lag_reg};

  function automatic ahead_of_take(input [NOW_W-1:0] due);
    reg [NOW_W:0] distance;
    begin
      distance = {1'b0, due - take_position};
      ahead_of_take = distance != 0 && distance <= 17'd32768 + {9'd0, dut.lag_reg};
    end
  endfunction

  wire                arm_watched = dut.arm_pop && dut.arm_slot == watched_slot_reg &&
      dut.arm_ssb[SSB_LOG2-1:0] == watched_ssb_reg;
  wire take_watched = dut.row_read && dut.read_slot == watched_slot_reg;
  wire                scan_watched = dut.scan && dut.drain_slot_reg == watched_slot_reg &&
      dut.scan_index == watched_ssb_reg;
  wire                check_watched = m_check_valid && m_check_ready &&
      m_check_slot == watched_slot_reg && m_check_ssb == watched_ssb_reg;

  always @(posedge clk) begin
    watched_ssb_reg  <= watched_ssb_reg;
    watched_slot_reg <= watched_slot_reg;
    if (rst) begin
      armed_reg   <= 1'b0;
      pending_reg <= 1'b0;
      queued_reg  <= 2'd0;
    end else begin
      if (arm_watched) armed_reg <= dut.arm_set;
      if (arm_watched) due_reg <= dut.arm_due;
      else if (take_watched) armed_reg <= 1'b0;
      if (take_watched) pending_reg <= armed_reg;
      else if (scan_watched) pending_reg <= 1'b0;
      queued_reg <= queued_reg + scan_watched - check_watched;
    end
  end

  // Cycles since the read of the row
  always @(posedge clk) begin
    if (rst) begin
      wait_reg <= 8'd0;
    end else if (take_watched) begin
      wait_reg <= 8'd1;
    end else if (!pending_reg && queued_reg == 0) begin
      wait_reg <= 8'd0;
    end else if (wait_reg != 8'hFF) begin
      wait_reg <= wait_reg + 1'b1;
    end
  end

  // ---- Properties ------------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      // an armed slot is never skipped, and its row carries the bit
      if (dut.due_skip && dut.due_slot == watched_slot_reg) a_no_skip : assert (!armed_reg);
      if (dut.due_skip_second && dut.due_slot_second == watched_slot_reg)
        a_no_skip_second : assert (!armed_reg);

      // one check per arm, and none without one
      if (scan_watched) a_scan_once : assert (pending_reg);
      if (check_watched) a_check_once : assert (queued_reg != 0);

      if (READY_ALWAYS && check_watched) a_check_bound : assert (wait_reg <= watched_ssb_reg + 3);

      // a row marked for a late arm is read before any slot in tick order
      if (dut.due_read) a_marked_first : assert ((dut.recheck_reg & dut.nonempty_reg) == 0);

      // Slot choice: an armed bit whose row is not marked is due after the
      // take position, so the take of its slot at the latest at its due count
      // reads it. A bit that came after its due count was taken is in a
      // marked row.
      if (CHOICE && armed_reg && !dut.recheck_reg[watched_slot_reg])
        a_choice : assert (ahead_of_take(due_reg));
    end
  end

  // ---- Induction support -----------------------------------------------------

  wire    [  SSBS-1:0] watched_row = dut.wheel_ram.g_array.mem[watched_slot_reg];
  wire    [  SSBS-1:0] read_row = dut.wheel_ram.g_array.rdata_reg;

  // Bits of the drain row still to go ahead of the watched one
  reg     [SSB_LOG2:0] below_count;
  integer              position;

  always @(*) begin
    below_count = {(SSB_LOG2 + 1) {1'b0}};
    for (position = 0; position < SSBS; position = position + 1) begin
      if (position < watched_ssb_reg && dut.drain_row_reg[position]) begin
        below_count = below_count + 1'b1;
      end
    end
  end

  // Checks of the watched bit held in the output FIFO
  localparam CHECK_DEPTH = `CFX_WHEEL_CHECK_DEPTH;
  localparam CHECK_POINTER_W = $clog2(CHECK_DEPTH);
  localparam ARM_POINTER_W = $clog2(`CFX_WHEEL_ARM_DEPTH);
  wire [`CFX_SSB_W+SLOT_W-1:0] watched_entry = {
    watched_slot_reg, {(`CFX_SSB_W - SSB_LOG2) {1'b0}}, watched_ssb_reg
  };
  reg [1:0] queued_count;
  integer place;

  always @(*) begin
    queued_count = 2'd0;
    for (place = 0; place < CHECK_DEPTH; place = place + 1) begin
      if (place < dut.check_fifo.count_reg &&
          dut.check_fifo.storage[dut.check_fifo.read_pointer_reg + place[CHECK_POINTER_W-1:0]]
          == watched_entry) begin
        queued_count = queued_count + 1'b1;
      end
    end
  end

  always @(*) begin
    if (stepped_reg && !rst) begin
      if (dut.nonempty_reg[watched_slot_reg])
        h_row :
        assert (watched_row[watched_ssb_reg] == armed_reg);
        else h_empty_row : assert (!armed_reg);
      if (dut.arm_read_reg) begin
        h_arm_read_valid : assert (dut.arm_valid && dut.nonempty_reg[dut.arm_slot]);
        if (dut.arm_slot == watched_slot_reg)
          h_arm_read_row : assert (read_row[watched_ssb_reg] == armed_reg);
      end
      if (dut.capture_reg) begin
        h_capture_drain_empty : assert (dut.drain_row_reg == {SSBS{1'b0}} && !dut.arm_read_reg);
      end
      if (dut.capture_reg && dut.capture_slot_reg == watched_slot_reg) begin
        h_capture_row : assert (read_row[watched_ssb_reg] == pending_reg);
      end else if (!dut.capture_reg && dut.drain_slot_reg == watched_slot_reg) begin
        h_drain_row : assert (dut.drain_row_reg[watched_ssb_reg] == pending_reg);
      end else begin
        h_not_pending : assert (!pending_reg);
      end
      h_queued : assert (queued_reg == queued_count);
      h_marked_nonempty : assert ((dut.recheck_reg & ~dut.nonempty_reg) == 0);
      if (armed_reg) h_due_slot : assert (due_reg[SLOT_W-1:0] == watched_slot_reg);
      if (CHOICE) begin
        h_lag : assert (dut.lag_reg < SLOTS);
        // an arm read for its write decided in the read cycle
        if (dut.arm_read_reg && dut.arm_set && !dut.recheck_reg[dut.arm_slot])
          h_arm_read_choice : assert (ahead_of_take(dut.arm_due));
      end

      // with the output always ready, the scan never stalls
      if (READY_ALWAYS) begin
        h_check_one : assert (dut.check_fifo.count_reg <= 1);
        if (pending_reg && dut.capture_reg) h_wait_capture : assert (wait_reg == 1);
        if (pending_reg && !dut.capture_reg)
          h_wait_drain : assert (wait_reg + below_count <= watched_ssb_reg + 2);
        if (queued_reg != 0) h_wait_queued : assert (wait_reg <= watched_ssb_reg + 3);
      end
    end
  end

  always @(*) begin
    if (stepped_reg && !rst) begin
      h_check_count : assert (dut.check_fifo.count_reg <= CHECK_DEPTH);
      h_check_pointers :
      assert (dut.check_fifo.write_pointer_reg ==
          dut.check_fifo.read_pointer_reg + dut.check_fifo.count_reg[CHECK_POINTER_W-1:0]);
      h_arm_count : assert (dut.arm_fifo.count_reg <= `CFX_WHEEL_ARM_DEPTH);
      h_arm_pointers :
      assert (dut.arm_fifo.write_pointer_reg ==
          dut.arm_fifo.read_pointer_reg + dut.arm_fifo.count_reg[ARM_POINTER_W-1:0]);
    end
  end

  // Every queued arm is due at a count of its own slot
  localparam ARM_DEPTH = `CFX_WHEEL_ARM_DEPTH;
  localparam ARM_W = 1 + `CFX_SSB_W + SLOT_W + NOW_W;

  genvar queued_arm;
  generate
    for (queued_arm = 0; queued_arm < ARM_DEPTH; queued_arm = queued_arm + 1) begin : g_arm_due
      wire [ARM_W-1:0] entry = dut.arm_fifo.storage[queued_arm];
      wire [ARM_POINTER_W-1:0] place = queued_arm - dut.arm_fifo.read_pointer_reg;

      always @(*) begin
        if (stepped_reg && !rst && place < dut.arm_fifo.count_reg)
          h_arm_due_slot : assert (entry[NOW_W+:SLOT_W] == entry[SLOT_W-1:0]);
      end
    end
  endgenerate

  // ---- Reachability ----------------------------------------------------------
  always @(*) begin
    if (stepped_reg && !rst) begin
      c_check : cover (check_watched && watched_ssb_reg == 1 && wait_reg == watched_ssb_reg + 3);
      c_rearmed_check : cover (check_watched && armed_reg);
      c_late_arm :
      cover (dut.recheck_read && pending_reg == 1'b0 && dut.read_slot == watched_slot_reg &&
                          armed_reg);
    end
  end

endmodule
