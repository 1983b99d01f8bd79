// ============================================================================
// tb_cfx_timer_wheel.sv : timer wheel and tick prescaler test
// ============================================================================
`include "cfx_defs.vh"

// Models update their state and check it within one clocked process, and the
// stimulus tasks share the driver variables with the clocked processes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
module tb_cfx_timer_wheel #(
    parameter int SSB_LOG2 = 10
);

  localparam int SSBS = 1 << SSB_LOG2;
  localparam int SLOTS = 64;
  localparam longint ARM_APPLY_BOUND = 16;
  localparam longint QUIET_TAKE_BOUND = 1;
  localparam longint WATCHDOG = 2_000_000;

  logic          clk;
  logic          rst;
  longint        cycle;
  int            errors;

  // ---- DUT ---------------------------------------------------------------------------
  logic   [23:0] cfg_tick_period;
  logic          tick;
  logic          wheel_clk;
  logic          wheel_enable;
  logic   [15:0] timer_now;
  logic          s_arm_valid;
  logic          s_arm_ready;
  logic          s_arm_set;
  logic   [ 9:0] s_arm_ssb;
  logic   [ 5:0] s_arm_slot;
  logic          m_check_valid;
  logic          m_check_ready;
  logic   [ 9:0] m_check_ssb;
  logic   [ 5:0] m_check_slot;
  logic          busy;

  cfx_timer_tick tick_unit (
      .clk            (clk),
      .rst            (rst),
      .cfg_tick_period(cfg_tick_period),
      .tick           (tick)
  );

  // The enable the top level gives the wheel's clock gate
  assign wheel_enable = rst | busy | tick | s_arm_valid;

`ifdef CFX_ASAP7
  // The ASAP7 clock gate cell has no simulation model, so the macro view
  // gates with a latch of the same behaviour.
  logic enable_latch;

  always_latch begin
    if (!clk) enable_latch = wheel_enable;
  end

  assign wheel_clk = clk & enable_latch;
`else
  cfx_clock_gate wheel_gate (
      .clk        (clk),
      .enable     (wheel_enable),
      .test_enable(1'b0),
      .gated_clk  (wheel_clk)
  );
`endif

  cfx_timer_wheel #(
      .SSB_LOG2(SSB_LOG2)
  ) dut (
      .clk          (wheel_clk),
      .rst          (rst),
      .tick         (tick),
      .timer_now    (timer_now),
      .s_arm_valid  (s_arm_valid),
      .s_arm_ready  (s_arm_ready),
      .s_arm_set    (s_arm_set),
      .s_arm_ssb    (s_arm_ssb),
      .s_arm_slot   (s_arm_slot),
      .m_check_valid(m_check_valid),
      .m_check_ready(m_check_ready),
      .m_check_ssb  (m_check_ssb),
      .m_check_slot (m_check_slot),
      .busy         (busy)
  );

  // ---- Model -------------------------------------------------------------------------
  // The model holds the rows of the wheel as the contract defines them. Arms
  // and disarms are applied in acceptance order, and a due slot is drained or
  // skipped in tick order. The wheel's own apply and take strobes give only
  // the moment of each step, so an arm racing a drain may land in either
  // revolution, and the model checks that each strobe is legal: an arm is
  // applied within a bound of its acceptance, and a take names the oldest due
  // slot. What a drain must send comes from the model's rows.
  typedef struct {
    bit     set;
    int     ssb;
    int     slot;
    longint accepted;
  } op_t;

  typedef struct {
    int     slot;
    longint tick_cycle;
    bit     quiet;
  } due_t;

  typedef struct {
    int ssb;
    int slot;
  } check_t;

  logic   [SSBS-1:0] model_row        [SLOTS];
  op_t               ops              [    $];
  due_t              due              [    $];
  check_t            expected         [    $];
  int                model_now;
  int                model_count;
  bit                model_tick;
  longint            ticks_seen;
  longint            checks_seen;
  longint            arms_accepted;
  longint            arms_applied;
  longint            rows_read;
  longint            rows_skipped;
  int                largest_row;
  longint            ram_reads;
  longint            ram_writes;
  longint            enabled_cycles;
  longint            busy_cycles;
  bit                now_wrapped;
  bit                slot_wrapped;
  bit                arm_accepted_now;

  function automatic void fail(string message);
    $display("FAIL tb_cfx_timer_wheel: cycle %0d %s", cycle, message);
    errors++;
  endfunction

  function automatic int popcount(logic [SSBS-1:0] row);
    int total;
    total = 0;
    for (int i = 0; i < SSBS; i++) total += int'(row[i]);
    return total;
  endfunction

  function automatic void model_reset();
    foreach (model_row[i]) model_row[i] = '0;
    ops.delete();
    due.delete();
    expected.delete();
    model_now   = 0;
    model_count = 1;
    model_tick  = 1'b0;
  endfunction

  function automatic void push_due(int slot, bit quiet);
    due_t entry;
    // a slot due again while it waits is taken once, as the newest
    if (due.size() == SLOTS) begin
      void'(due.pop_front());
    end
    entry.slot = slot;
    entry.tick_cycle = cycle;
    entry.quiet = quiet;
    due.push_back(entry);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    arm_accepted_now = 1'b0;
    if (rst) begin
      model_reset();
    end else begin
      bit tick_pushed;
      bit quiet;
      int takes;
      int new_slot;

      // prescaler: a tick when the cycles since the last one reach the period
      if (tick !== model_tick) begin
        fail($sformatf("tick %0b, model %0b (period %0d)", tick, model_tick, cfg_tick_period));
      end
      if (timer_now !== 16'(model_now)) begin
        fail($sformatf("timer_now %0d, model %0d", timer_now, model_now));
      end

      // slot takes, oldest due slot first; a tick on an idle wheel is taken
      // at once or after the write of an arm
      quiet = (due.size() == 0) && (expected.size() == 0);
      tick_pushed = 1'b0;
      new_slot = (model_now + 1) % SLOTS;
      takes = int'(dut.due_skip || dut.due_read) + int'(dut.due_skip_second);
      for (int take = 0; take < takes; take++) begin
        due_t head;
        int   slot;
        slot = (int'(dut.due_slot) + take) % SLOTS;
        if (due.size() == 0 && tick && !tick_pushed) begin
          push_due(new_slot, quiet);
          tick_pushed = 1'b1;
        end
        if (due.size() == 0) begin
          fail($sformatf("slot %0d taken with no slot due", slot));
          break;
        end
        head = due.pop_front();
        if (slot != head.slot) begin
          fail($sformatf("slot %0d taken, slot %0d is the oldest due", slot, head.slot));
        end
        if (head.quiet && cycle - head.tick_cycle > QUIET_TAKE_BOUND) begin
          fail($sformatf(
               "slot %0d taken %0d cycles after its tick on an idle wheel",
               head.slot,
               cycle - head.tick_cycle
               ));
        end
        if (take == 0 && dut.due_read) begin
          check_t entry;
          rows_read++;
          if (popcount(model_row[head.slot]) > largest_row) begin
            largest_row = popcount(model_row[head.slot]);
          end
          for (int i = 0; i < SSBS; i++) begin
            if (model_row[head.slot][i]) begin
              entry.ssb  = i;
              entry.slot = head.slot;
              expected.push_back(entry);
            end
          end
          model_row[head.slot] = '0;
        end else begin
          rows_skipped++;
          if (model_row[head.slot] != '0) begin
            fail($sformatf(
                 "slot %0d skipped with %0d bits set", head.slot, popcount(model_row[head.slot])));
          end
        end
      end
      if (tick && !tick_pushed) begin
        push_due(new_slot, quiet);
      end
      if (tick) begin
        ticks_seen++;
        if (model_now == 'hFFFF) now_wrapped = 1'b1;
        if (new_slot == 0) slot_wrapped = 1'b1;
        model_now = (model_now + 1) % 65536;
      end

      // arms, in acceptance order
      if (dut.arm_pop) begin
        if (ops.size() == 0) begin
          fail("arm applied with none accepted");
        end else begin
          op_t op;
          op = ops.pop_front();
          arms_applied++;
          if (cycle - op.accepted > ARM_APPLY_BOUND) begin
            fail($sformatf("arm applied %0d cycles after acceptance", cycle - op.accepted));
          end
          model_row[op.slot][op.ssb] = op.set;
        end
      end
      if (s_arm_valid && s_arm_ready) begin
        op_t op;
        op.set = s_arm_set;
        op.ssb = int'(s_arm_ssb);
        op.slot = int'(s_arm_slot);
        op.accepted = cycle;
        ops.push_back(op);
        arms_accepted++;
        arm_accepted_now = 1'b1;
      end

      // checks
      if (m_check_valid && m_check_ready) begin
        checks_seen++;
        if (expected.size() == 0) begin
          fail($sformatf("check of SSB %0d slot %0d not expected", m_check_ssb, m_check_slot));
        end else begin
          check_t head;
          head = expected.pop_front();
          if (int'(m_check_ssb) != head.ssb || int'(m_check_slot) != head.slot) begin
            fail($sformatf(
                 "check of SSB %0d slot %0d, expected SSB %0d slot %0d",
                 m_check_ssb,
                 m_check_slot,
                 head.ssb,
                 head.slot
                 ));
          end
        end
      end

      // prescaler model for the next cycle
      if (cfg_tick_period == 0) begin
        model_tick  = 1'b0;
        model_count = 1;
      end else if (model_count >= int'(cfg_tick_period)) begin
        model_tick  = 1'b1;
        model_count = 1;
      end else begin
        model_tick  = 1'b0;
        model_count = model_count + 1;
      end

      // activity
      if (dut.wheel_ram.en) begin
        if (dut.wheel_ram.we) ram_writes++;
        else ram_reads++;
      end
      if (wheel_enable) enabled_cycles++;
      if (busy) busy_cycles++;
    end

    if (cycle > WATCHDOG) begin
      $display("FAIL tb_cfx_timer_wheel: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // ---- Arm driver ----------------------------------------------------------------------
  // Requests wait in a queue and are offered one at a time; a valid request is
  // held until it is taken, reset included.
  op_t arm_queue       [$];
  int  arm_gap_percent;

  always @(negedge clk) begin
    if (!s_arm_valid || arm_accepted_now) begin
      if (arm_queue.size() != 0 && $urandom_range(99) >= arm_gap_percent) begin
        op_t op;
        op = arm_queue.pop_front();
        s_arm_valid <= 1'b1;
        s_arm_set   <= op.set;
        s_arm_ssb   <= 10'(op.ssb);
        s_arm_slot  <= 6'(op.slot);
      end else begin
        s_arm_valid <= 1'b0;
        s_arm_set   <= 1'($urandom());
        s_arm_ssb   <= 10'($urandom());
        s_arm_slot  <= 6'($urandom());
      end
    end
  end

  function automatic void queue_arm(bit set, int ssb, int slot);
    op_t op;
    op.set = set;
    op.ssb = ssb;
    op.slot = slot % SLOTS;
    op.accepted = 0;
    arm_queue.push_back(op);
  endfunction

  // ---- Check consumer ------------------------------------------------------------------
  // Ready is drawn every cycle. A responder can re-arm each accepted check, as
  // the sequence tracker does, at the slot it was found in or a later one.
  int ready_percent;
  int rearm_percent;
  int rearm_distance;

  always @(negedge clk) begin
    m_check_ready <= ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (!rst && m_check_valid && m_check_ready && $urandom_range(99) < rearm_percent) begin
      queue_arm(1'b1, int'(m_check_ssb), int'(m_check_slot) + rearm_distance);
    end
  end

  // ---- Clock -------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---- Helpers -------------------------------------------------------------------------
  task automatic reset_wheel(int cycles);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
  endtask

  task automatic start(int period);
    cfg_tick_period = 24'(period);
    ready_percent   = 100;
    rearm_percent   = 0;
    rearm_distance  = 0;
    arm_gap_percent = 0;
    arm_queue.delete();
    reset_wheel(3);
  endtask

  task automatic wait_ticks(int count);
    longint target;
    target = ticks_seen + longint'(count);
    while (ticks_seen < target) @(negedge clk);
  endtask

  task automatic wait_arms_taken();
    while (arm_queue.size() != 0 || s_arm_valid) @(negedge clk);
  endtask

  // Stops new requests, lets every slot come due once more and checks that the
  // wheel ends empty, with every armed bit sent.
  task automatic drain_all();
    int guard;
    rearm_percent = 0;
    wait_arms_taken();
    wait_ticks(SLOTS + 1);
    ready_percent = 100;
    guard = 0;
    while ((busy || expected.size() != 0 || due.size() != 0) && guard < 100000) begin
      @(negedge clk);
      guard++;
    end
    if (busy || expected.size() != 0 || ops.size() != 0) begin
      fail($sformatf(
           "wheel not drained: busy %0b, %0d checks and %0d arms outstanding",
           busy,
           expected.size(),
           ops.size()
           ));
    end
    foreach (model_row[i]) begin
      if (model_row[i] != '0) begin
        fail($sformatf("slot %0d still holds %0d bits after a revolution", i, popcount(model_row[i])
             ));
      end
    end
  endtask

  function automatic int near_slot(int ahead);
    return (model_now + ahead) % SLOTS;
  endfunction

  task automatic random_arms(int count, int ssb_span, int slot_span, int set_percent);
    for (int i = 0; i < count; i++) begin
      queue_arm($urandom_range(99) < set_percent, $urandom_range(ssb_span - 1), near_slot(
                $urandom_range(1, slot_span)));
    end
  endtask

  // ---- Tests ---------------------------------------------------------------------------
  // arms and disarms of a few SSBs on slots close to due, with backpressure
  task automatic test_order();
    start(24);
    for (int round = 0; round < 200; round++) begin
      ready_percent   = (round % 10 == 9) ? 0 : $urandom_range(20, 100);
      arm_gap_percent = $urandom_range(0, 60);
      random_arms($urandom_range(1, 40), (SSBS < 48) ? SSBS : 48, $urandom_range(1, 6), 70);
      repeat ($urandom_range(20, 120)) @(negedge clk);
    end
    drain_all();
  endtask

  // every SSB in one slot, drained under random backpressure while a responder
  // re-arms into the slot being drained
  task automatic test_full();
    int order[SSBS];
    int slot;
    // the tick is stopped while the row fills
    start(0);
    foreach (order[i]) order[i] = i;
    order.shuffle();
    slot = near_slot(12);
    foreach (order[i]) queue_arm(1'b1, order[i], slot);
    wait_arms_taken();
    cfg_tick_period = 16;
    ready_percent   = 35;
    rearm_percent   = 30;
    rearm_distance  = 0;
    wait_ticks(SLOTS * 3);
    rearm_percent = 0;
    drain_all();
    if (largest_row != SSBS) begin
      fail($sformatf("the largest row drained held %0d bits, expected %0d", largest_row, SSBS));
    end
  endtask

  // arms and disarms timed around the tick that makes their slot due
  task automatic test_race();
    start(40);
    for (int round = 0; round < 150; round++) begin
      int slot;
      int offset;
      slot = near_slot(1);
      // a row to drain, then requests at the tick
      random_arms($urandom_range(0, 30), SSBS, 1, 100);
      offset = $urandom_range(0, 12);
      while (model_count != int'(cfg_tick_period) - offset) @(negedge clk);
      ready_percent = $urandom_range(10, 100);
      for (int i = 0; i < 24; i++) begin
        queue_arm($urandom_range(99) < 75, $urandom_range(SSBS - 1), slot);
      end
      wait_ticks(1);
      repeat ($urandom_range(0, 20)) @(negedge clk);
    end
    drain_all();
  endtask

  // timer_now across FFFFh to 0 and the slot across 63 to 0, one tick a cycle
  task automatic test_wrap();
    start(1);
    ready_percent = 70;
    while (ticks_seen < 66_000 || !now_wrapped) begin
      if (arm_queue.size() < 8) random_arms(2, SSBS, 63, 80);
      repeat (8) @(negedge clk);
    end
    drain_all();
    if (!now_wrapped || !slot_wrapped) fail("timer_now or the slot index did not wrap");
  endtask

  // tick periods 1, 0, FFFFFFh and changes within a period
  task automatic test_period();
    longint ticks_before;
    int now_before;
    start(1);
    random_arms(40, SSBS, 63, 80);
    repeat (500) @(negedge clk);
    if (ticks_seen < 495) fail($sformatf("%0d ticks in 500 cycles at period 1", ticks_seen));

    // stopped: no tick, arms are still applied and the wheel goes idle
    cfg_tick_period = 0;
    @(negedge clk);
    @(negedge clk);
    ticks_before = ticks_seen;
    now_before   = model_now;
    random_arms(40, SSBS, 63, 80);
    repeat (3000) @(negedge clk);
    if (ticks_seen != ticks_before || timer_now != 16'(now_before)) begin
      fail("a tick with TICK_PERIOD 0");
    end
    if (busy || ops.size() != 0) fail("wheel busy with the tick stopped");

    // the largest period: the count is checked over a window, then moved near
    // its end to see the tick
    cfg_tick_period = 24'hFF_FFFF;
    ticks_before = ticks_seen;
    repeat (20000) @(negedge clk);
    if (ticks_seen != ticks_before) fail("a tick within 20000 cycles at period FFFFFFh");
    if (int'(tick_unit.count_reg) != model_count || model_count < 20000) begin
      fail($sformatf("prescaler count %0d, model %0d", tick_unit.count_reg, model_count));
    end
    @(negedge clk);
    tick_unit.count_reg = 24'hFF_FFF0;
    model_count = 'hFF_FFF0;
    repeat (20) @(negedge clk);
    if (ticks_seen != ticks_before + 1) fail("no single tick at the end of period FFFFFFh");

    // a shorter period written within a longer one ends it at once
    cfg_tick_period = 1000;
    repeat (1500) @(negedge clk);
    cfg_tick_period = 100;
    repeat (1000) @(negedge clk);
    for (int period = 2; period < 6; period++) begin
      cfg_tick_period = 24'(period);
      random_arms(20, SSBS, 63, 80);
      repeat (300) @(negedge clk);
    end
    cfg_tick_period = 1;
    drain_all();
  endtask

  // reset in mid-drain and mid-arm, with an arm offered through the reset
  task automatic test_reset();
    int mid_drain;
    mid_drain = 0;
    start(8);
    for (int round = 0; round < 12; round++) begin
      int slot;
      slot = near_slot(3);
      for (int i = 0; i < SSBS; i++) queue_arm(1'b1, i, slot);
      random_arms(20, SSBS, 8, 60);
      ready_percent = 60;
      repeat ($urandom_range(30, 900)) @(negedge clk);
      // every other round resets while a row is being sent
      if (round % 2 == 0) begin
        for (int i = 0; i < SSBS; i++) queue_arm(1'b1, i, near_slot(3));
        for (
            int wait_cycles = 0; wait_cycles < 2000 && dut.drain_row_reg == '0; wait_cycles++
        ) begin
          @(negedge clk);
        end
        repeat ($urandom_range(0, 8)) @(negedge clk);
      end
      // a request is held on the port through reset and taken in the first
      // cycle after it
      if (dut.drain_row_reg != '0 || dut.capture_reg) mid_drain++;
      rst = 1'b1;
      arm_queue.push_front('{set: 1'b1, ssb: $urandom_range(SSBS - 1), slot: near_slot(2),
                           accepted: 0});
      repeat ($urandom_range(2, 5)) @(negedge clk);
      rst = 1'b0;
      if (!s_arm_valid) fail("no arm offered across reset");
      @(posedge clk);
      if (!s_arm_ready) fail("arm not taken in the first cycle after reset");
      @(negedge clk);
      arm_queue.delete();
    end
    drain_all();
    if (mid_drain < 5) fail($sformatf("only %0d resets fell in a drain", mid_drain));
  endtask

  // an empty wheel is busy in no cycle, and one armed bit costs a few cycles
  task automatic test_idle();
    longint reads_before;
    longint enabled_before;
    longint busy_before;
    start(50);
    repeat (200) @(negedge clk);
    reads_before = ram_reads;
    enabled_before = enabled_cycles;
    busy_before = busy_cycles;
    ticks_seen = 0;
    repeat (50 * 100) @(negedge clk);
    if (busy_cycles != busy_before || ram_reads != reads_before) begin
      fail($sformatf(
           "empty wheel: %0d busy cycles, %0d RAM reads",
           busy_cycles - busy_before,
           ram_reads - reads_before
           ));
    end
    if (enabled_cycles - enabled_before != ticks_seen) begin
      fail($sformatf(
           "empty wheel: clock enabled %0d cycles for %0d ticks",
           enabled_cycles - enabled_before,
           ticks_seen
           ));
    end

    // one armed bit, then disarmed: the slot is skipped without a read
    queue_arm(1'b1, 5, near_slot(10));
    queue_arm(1'b0, 5, near_slot(10));
    wait_arms_taken();
    repeat (10) @(negedge clk);
    reads_before = ram_reads;
    busy_before  = busy_cycles;
    wait_ticks(SLOTS + 1);
    if (ram_reads != reads_before || busy_cycles != busy_before) begin
      fail("a disarmed slot was read or kept the wheel busy");
    end

    // one armed bit is read and sent once, and the wheel goes quiet again
    queue_arm(1'b1, SSBS - 1, near_slot(10));
    wait_arms_taken();
    wait_ticks(SLOTS + 1);
    busy_before = busy_cycles;
    wait_ticks(20);
    if (busy_cycles != busy_before || checks_seen != 1) begin
      fail($sformatf(
           "one bit: %0d checks, %0d busy cycles between ticks afterwards",
           checks_seen,
           busy_cycles - busy_before
           ));
    end
    drain_all();
  endtask

  // long random traffic with period changes, re-arms and resets
  task automatic test_random();
    start(24);
    for (int round = 0; round < 300; round++) begin
      case ($urandom_range(
          9
      ))
        0: cfg_tick_period = 24'($urandom_range(1, 3));
        1: cfg_tick_period = 24'($urandom_range(4, 80));
        2: cfg_tick_period = 0;
        default: ;
      endcase
      ready_percent   = $urandom_range(0, 100);
      rearm_percent   = $urandom_range(0, 80);
      rearm_distance  = $urandom_range(0, 63);
      arm_gap_percent = $urandom_range(0, 80);
      random_arms($urandom_range(0, 60), SSBS, $urandom_range(1, 63), 70);
      repeat ($urandom_range(50, 600)) @(negedge clk);
      if ($urandom_range(29) == 0) begin
        reset_wheel($urandom_range(1, 3));
      end
    end
    if (cfg_tick_period == 0) cfg_tick_period = 24;
    drain_all();
  endtask

  // ---- Sequence ------------------------------------------------------------------------
  initial begin
    string name;

    cycle = 0;
    errors = 0;
    ticks_seen = 0;
    checks_seen = 0;
    arms_accepted = 0;
    arms_applied = 0;
    rows_read = 0;
    rows_skipped = 0;
    largest_row = 0;
    ram_reads = 0;
    ram_writes = 0;
    enabled_cycles = 0;
    busy_cycles = 0;
    now_wrapped = 1'b0;
    slot_wrapped = 1'b0;
    ready_percent = 100;
    rearm_percent = 0;
    rearm_distance = 0;
    arm_gap_percent = 0;
    s_arm_valid = 1'b0;
    s_arm_set = 1'b0;
    s_arm_ssb = '0;
    s_arm_slot = '0;
    cfg_tick_period = 24'd320;
    rst = 1'b1;
    model_reset();

    if (!$value$plusargs("test=%s", name)) name = "order";
    case (name)
      "order":  test_order();
      "full":   test_full();
      "race":   test_race();
      "wrap":   test_wrap();
      "period": test_period();
      "reset":  test_reset();
      "idle":   test_idle();
      "random": test_random();
      default:  fail($sformatf("no test named %s", name));
    endcase

    if (checks_seen == 0 && name != "period") fail("no check was sent");
    if (errors == 0) begin
      $display(
          "PASS tb_cfx_timer_wheel %s: %0d ticks, %0d arms, %0d checks, %0d rows read, %0d skipped, %0d cycles",
          name, ticks_seen, arms_accepted, checks_seen, rows_read, rows_skipped, cycle);
    end else begin
      $display("FAIL tb_cfx_timer_wheel %s: %0d errors", name, errors);
    end
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on MULTIDRIVENPROC */
/* verilator lint_on BLKSEQ */

bind cfx_timer_wheel cfx_timer_wheel_checker #(
    .SSB_LOG2   (SSB_LOG2),
    .ARM_DEPTH  (ARM_DEPTH),
    .CHECK_DEPTH(CHECK_DEPTH)
) wheel_checker (
    .clk               (clk),
    .rst               (rst),
    .tick              (tick),
    .timer_now         (timer_now),
    .s_arm_valid       (s_arm_valid),
    .s_arm_ready       (s_arm_ready),
    .s_arm_set         (s_arm_set),
    .s_arm_ssb         (s_arm_ssb),
    .s_arm_slot        (s_arm_slot),
    .m_check_valid     (m_check_valid),
    .m_check_ready     (m_check_ready),
    .m_check_ssb       (m_check_ssb),
    .m_check_slot      (m_check_slot),
    .busy              (busy),
    .arm_count         (arm_count),
    .check_count       (check_count),
    .arm_valid         (arm_valid),
    .arm_pop           (arm_pop),
    .arm_write         (arm_write),
    .arm_read_reg      (arm_read_reg),
    .arm_slot          (arm_slot),
    .arm_row           (arm_row),
    .ram_en            (ram_en),
    .ram_we            (ram_we),
    .ram_addr          (ram_addr),
    .ram_rdata         (ram_rdata),
    .due_read          (due_read),
    .due_skip          (due_skip),
    .due_skip_second   (due_skip_second),
    .due_slot          (due_slot),
    .lag_reg           (lag_reg),
    .nonempty_reg      (nonempty_reg),
    .capture_reg       (capture_reg),
    .capture_slot_reg  (capture_slot_reg),
    .drain_row_reg     (drain_row_reg),
    .drain_slot_reg    (drain_slot_reg),
    .scan              (scan),
    .scan_index        (scan_index),
    .drain_port_request(drain_port_request)
);
