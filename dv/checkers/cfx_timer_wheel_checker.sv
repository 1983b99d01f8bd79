// ============================================================================
// cfx_timer_wheel_checker.sv : timer wheel handshake and drain assertions
// ============================================================================
`include "cfx_defs.vh"

// The shadow rows are updated and read within one clocked process.
/* verilator lint_off BLKSEQ */
module cfx_timer_wheel_checker #(
    parameter int SSB_LOG2    = 10,
    parameter int ARM_DEPTH   = 4,
    parameter int CHECK_DEPTH = 2
) (
    input logic clk,
    input logic rst,

    // ---- Ports ---------------------------------------------------------------
    input logic                         tick,
    input logic [ `CFX_TIMER_NOW_W-1:0] timer_now,
    input logic                         s_arm_valid,
    input logic                         s_arm_ready,
    input logic                         s_arm_set,
    input logic [       `CFX_SSB_W-1:0] s_arm_ssb,
    input logic [`CFX_WHEEL_SLOT_W-1:0] s_arm_slot,
    input logic [ `CFX_TIMER_NOW_W-1:0] s_arm_now,
    input logic                         m_check_valid,
    input logic                         m_check_ready,
    input logic [       `CFX_SSB_W-1:0] m_check_ssb,
    input logic [`CFX_WHEEL_SLOT_W-1:0] m_check_slot,
    input logic                         busy,

    // ---- Observation points --------------------------------------------------
    input logic [  $clog2(ARM_DEPTH):0] arm_count,
    input logic [$clog2(CHECK_DEPTH):0] check_count,
    input logic                         arm_valid,
    input logic                         arm_pop,
    input logic                         arm_write,
    input logic                         arm_read_reg,
    input logic [`CFX_WHEEL_SLOT_W-1:0] arm_slot,
    input logic [    (1<<SSB_LOG2)-1:0] arm_row,
    input logic                         ram_en,
    input logic                         ram_we,
    input logic [`CFX_WHEEL_SLOT_W-1:0] ram_addr,
    input logic [    (1<<SSB_LOG2)-1:0] ram_rdata,
    input logic                         due_read,
    input logic                         row_read,
    input logic [`CFX_WHEEL_SLOT_W-1:0] read_slot,
    input logic [ `CFX_WHEEL_SLOTS-1:0] recheck_reg,
    input logic                         due_skip,
    input logic                         due_skip_second,
    input logic [`CFX_WHEEL_SLOT_W-1:0] due_slot,
    input logic [`CFX_WHEEL_SLOT_W+1:0] lag_reg,
    input logic [ `CFX_WHEEL_SLOTS-1:0] nonempty_reg,
    input logic                         capture_reg,
    input logic [`CFX_WHEEL_SLOT_W-1:0] capture_slot_reg,
    input logic [    (1<<SSB_LOG2)-1:0] drain_row_reg,
    input logic [`CFX_WHEEL_SLOT_W-1:0] drain_slot_reg,
    input logic                         scan,
    input logic [         SSB_LOG2-1:0] scan_index,
    input logic                         drain_port_request
);

  localparam int SSBS = 1 << SSB_LOG2;
  localparam int SLOTS = `CFX_WHEEL_SLOTS;
  localparam int DRAIN_WAIT_BOUND = 1;
  localparam int ARM_WAIT_BOUND = 2;

  logic arm_fire;
  logic check_fire;

  assign arm_fire   = s_arm_valid && s_arm_ready;
  assign check_fire = m_check_valid && m_check_ready;

  // ---- Build parameters ------------------------------------------------------
  initial begin
    assert (SSB_LOG2 >= 6 && SSB_LOG2 <= `CFX_SSB_LOG2_MAX)
    else $fatal(1, "cfx_timer_wheel SSB_LOG2 %0d outside 6 to 10", SSB_LOG2);
  end

  // ---- Reset -----------------------------------------------------------------
  a_no_arm_in_reset :
  assert property (@(posedge clk) rst |-> !s_arm_ready);

  a_no_check_in_reset :
  assert property (@(posedge clk) rst |-> !m_check_valid);

  a_empty_after_reset :
  assert property (@(posedge clk) rst |=> !m_check_valid && timer_now == 0 && lag_reg == 0 &&
      nonempty_reg == 0 && drain_row_reg == 0 && !capture_reg && !arm_read_reg);

  // ---- Handshakes ------------------------------------------------------------
  a_arm_hold :
  assert property (@(posedge clk) disable iff (rst)
      s_arm_valid && !s_arm_ready |=> s_arm_valid && $stable(
      s_arm_set
  ) && $stable(
      s_arm_ssb
  ) && $stable(
      s_arm_slot
  ) && $stable(
      s_arm_now
  ));

  a_check_hold :
  assert property (@(posedge clk) disable iff (rst)
      m_check_valid && !m_check_ready |=> m_check_valid && $stable(
      m_check_ssb
  ) && $stable(
      m_check_slot
  ));

  a_arm_index_range :
  assert property (@(posedge clk) disable iff (rst) s_arm_valid |-> int'(s_arm_ssb) < SSBS);

  a_check_index_range :
  assert property (@(posedge clk) disable iff (rst) m_check_valid |-> int'(m_check_ssb) < SSBS);

  // ---- FIFOs -----------------------------------------------------------------
  a_arm_fifo_bound :
  assert property (@(posedge clk) disable iff (rst) int'(arm_count) <= ARM_DEPTH);

  a_arm_ready_room :
  assert property (@(posedge clk) disable iff (rst) s_arm_ready == (int'(arm_count) < ARM_DEPTH));

  a_check_fifo_bound :
  assert property (@(posedge clk) disable iff (rst) int'(check_count) <= CHECK_DEPTH);

  a_scan_room :
  assert property (@(posedge clk) disable iff (rst) scan |-> int'(check_count) < CHECK_DEPTH);

  a_pop_valid :
  assert property (@(posedge clk) disable iff (rst) arm_pop |-> arm_valid);

  // ---- RAM port --------------------------------------------------------------
  // The write of an arm follows its read at once, so no drain read separates
  // them.
  a_arm_read_then_write :
  assert property (@(posedge clk) disable iff (rst)
      arm_read_reg |-> ram_en && ram_we && ram_addr == arm_slot && arm_pop && !row_read);

  a_read_nonempty_only :
  assert property (@(posedge clk) disable iff (rst) ram_en && !ram_we |-> nonempty_reg[ram_addr]);

  a_drain_read_one_row :
  assert property (@(posedge clk) disable iff (rst)
      row_read |-> drain_row_reg == 0 && !capture_reg && ram_en && !ram_we && ram_addr == read_slot);

  // A marked row is read ahead of the due slots
  a_recheck_first :
  assert property (@(posedge clk) disable iff (rst)
      due_read |-> (recheck_reg & nonempty_reg) == 0 && read_slot == due_slot);

  a_second_skip_empty_only :
  assert property (@(posedge clk) disable iff (rst)
      due_skip_second |-> due_skip && !nonempty_reg[6'(due_slot + 6'd1)] && lag_reg != 0);

  a_skip_empty_only :
  assert property (@(posedge clk) disable iff (rst) due_skip |-> !nonempty_reg[due_slot]);

  a_flag_follows_write :
  assert property (@(posedge clk) disable iff (rst) arm_write |=> nonempty_reg[$past(
      arm_slot
  )] == ($past(
      arm_row
  ) != 0));

  // ---- Due slots -------------------------------------------------------------
  a_lag_bound :
  assert property (@(posedge clk) disable iff (rst) int'(lag_reg) <= 2 * SLOTS);

  a_due_slot :
  assert property (@(posedge clk) disable iff (rst)
      due_slot == 6'(timer_now[5:0] + 6'd1 - lag_reg[5:0]));

  a_idle_means_empty :
  assert property (@(posedge clk) disable iff (rst)
      !busy |-> lag_reg == 0 && !arm_valid && drain_row_reg == 0 && !m_check_valid && !capture_reg);

  // ---- Waits -----------------------------------------------------------------
  int drain_wait;
  int arm_wait;

  always @(posedge clk) begin
    if (rst) begin
      drain_wait <= 0;
      arm_wait   <= 0;
    end else begin
      drain_wait <= (drain_port_request && !row_read) ? drain_wait + 1 : 0;
      arm_wait   <= (arm_valid && !arm_pop) ? arm_wait + 1 : 0;
    end
  end

  a_drain_wait_bound :
  assert property (@(posedge clk) disable iff (rst) drain_wait <= DRAIN_WAIT_BOUND);

  a_arm_wait_bound :
  assert property (@(posedge clk) disable iff (rst) arm_wait <= ARM_WAIT_BOUND);

  // ---- Rows and drains -------------------------------------------------------
  // A shadow of every logical row: a row with its flag set holds exactly its
  // shadow in the RAM, and every bit of a captured row leaves once.
  logic [ SSBS-1:0] shadow       [SLOTS];
  logic [SLOTS-1:0] shadow_set;
  logic [ SSBS-1:0] captured;
  logic [ SSBS-1:0] read_row;
  logic [ SSBS-1:0] sent;
  logic             capture_seen;

  always @(posedge clk) begin
    if (rst) begin
      foreach (shadow[i]) shadow[i] = '0;
      read_row     = '0;
      captured     = '0;
      sent         = '0;
      capture_seen = 1'b0;
    end else begin
      if (arm_read_reg) begin
        a_arm_row_intact :
        assert (ram_rdata == shadow[arm_slot])
        else $error("cfx_timer_wheel: row %0d read for an arm differs from its shadow", arm_slot);
      end

      if (capture_reg) begin
        a_capture_intact :
        assert (ram_rdata == read_row && ram_rdata != 0)
        else $error("cfx_timer_wheel: row %0d captured differs from its shadow", capture_slot_reg);
        captured     = ram_rdata;
        sent         = '0;
        capture_seen = 1'b1;
      end

      if (scan) begin
        a_sent_once :
        assert (captured[scan_index] && !sent[scan_index])
        else
          $error(
              "cfx_timer_wheel: bit %0d of slot %0d sent twice or never set",
              scan_index,
              drain_slot_reg
          );
        a_lowest_first :
        assert ((captured & ~sent & ((SSBS'(1) << scan_index) - SSBS'(1))) == '0)
        else $error("cfx_timer_wheel: bit %0d sent before a lower one", scan_index);
        sent[scan_index] = 1'b1;
      end

      if (capture_seen && !capture_reg && drain_row_reg == 0) begin
        a_drain_complete :
        assert (sent == captured)
        else $error("cfx_timer_wheel: drain of slot %0d ended with bits unsent", drain_slot_reg);
        capture_seen = 1'b0;
      end

      if (row_read) begin
        read_row = shadow[read_slot];
        shadow[read_slot] = '0;
      end
      if (arm_write) begin
        shadow[arm_slot] = arm_row;
      end
    end
    foreach (shadow[i]) shadow_set[i] = shadow[i] != '0;
  end

  // ---- Armed slots and checks ------------------------------------------------
  // A slot holding an armed bit is never skipped. Every check leaves in scan
  // order, and with the output ready from the read of its row, the check of
  // bit n leaves at most n + 3 cycles after that read.
  localparam int CHECK_W = `CFX_WHEEL_SLOT_W + `CFX_SSB_W;

  logic   [CHECK_W-1:0] scanned           [    $];
  logic   [CHECK_W-1:0] scanned_head;
  int                   scanned_count;
  longint               cycle;
  longint               stall_cycle;
  longint               read_cycle        [SLOTS];
  longint               check_latency;
  logic                 check_ready_since;

  always @(posedge clk) begin
    if (rst) begin
      scanned.delete();
      cycle       <= 0;
      stall_cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (!m_check_ready) stall_cycle <= cycle;
      if (row_read) read_cycle[read_slot] <= cycle;
      if (check_fire && scanned.size() != 0) void'(scanned.pop_front());
      if (scan) begin
        scanned.push_back({drain_slot_reg, {(`CFX_SSB_W - SSB_LOG2) {1'b0}}, scan_index});
      end
    end
    scanned_head  <= (scanned.size() != 0) ? scanned[0] : '0;
    scanned_count <= scanned.size();
  end

  assign check_latency     = cycle - read_cycle[m_check_slot];
  assign check_ready_since = read_cycle[m_check_slot] > stall_cycle;

  a_no_skip :
  assert property (@(posedge clk) disable iff (rst) due_skip |-> !shadow_set[due_slot]);

  a_no_skip_second :
  assert property (@(posedge clk) disable iff (rst)
      due_skip_second |-> !shadow_set[6'(due_slot + 6'd1)]);

  a_scan_once :
  assert property (@(posedge clk) disable iff (rst)
      scan |-> captured[scan_index] && !sent[scan_index]);

  a_check_once :
  assert property (@(posedge clk) disable iff (rst)
      check_fire |-> scanned_count != 0 && {m_check_slot, m_check_ssb} == scanned_head);

  a_check_bound :
  assert property (@(posedge clk) disable iff (rst)
      check_fire && check_ready_since |-> check_latency <= longint'(m_check_ssb) + 3);

  // ---- Busy ------------------------------------------------------------------
  a_busy_with_work :
  assert property (@(posedge clk) disable iff (rst)
      arm_valid || m_check_valid || capture_reg || drain_row_reg != 0 |-> busy);

  // ---- Coverage --------------------------------------------------------------
  c_lag_full :
  cover property (@(posedge clk) disable iff (rst) int'(lag_reg) == SLOTS);

  c_lag_past_revolution :
  cover property (@(posedge clk) disable iff (rst) int'(lag_reg) > SLOTS + 1);

  c_recheck_read :
  cover property (@(posedge clk) disable iff (rst) row_read && !due_read);

  c_arm_beside_drain :
  cover property (@(posedge clk) disable iff (rst) arm_write && drain_row_reg != 0);

  c_check_stall :
  cover property (@(posedge clk) disable iff (rst) m_check_valid && !m_check_ready);

  c_full_slot :
  cover property (@(posedge clk) disable iff (rst) arm_write && &arm_row);

  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ports = &{1'b0, tick, arm_fire, s_arm_now};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
/* verilator lint_on BLKSEQ */
