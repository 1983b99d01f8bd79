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
  logic   [15:0] s_arm_now;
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
      .s_arm_now    (s_arm_now),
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
  // the moment of each step, and the model checks that each strobe is legal:
  // an arm is applied within a bound of its acceptance, a take names the oldest
  // due slot, and a row is read out of order only when an arm came after its
  // due count was taken. Such a row holds a late arm, and a row taken in order
  // holds no arm due before its count. What a drain must send comes from the
  // model's rows.
  typedef struct {
    bit     set;
    int     ssb;
    int     slot;
    int     now;
    int     due;
    longint accepted;
  } op_t;

  typedef struct {
    int     slot;
    int     count;
    longint tick_cycle;
    bit     quiet;
  } due_t;

  typedef struct {
    int ssb;
    int slot;
  } check_t;

  logic   [SSBS-1:0] model_row        [SLOTS];
  int                model_due        [SLOTS] [SSBS];
  bit                model_late       [SLOTS];
  int                take_before;
  int                take_previous;
  longint            late_arms;
  longint            rows_rechecked;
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
    foreach (model_late[i]) model_late[i] = 1'b0;
    ops.delete();
    due.delete();
    expected.delete();
    model_now   = 0;
    model_count = 1;
    model_tick  = 1'b0;
  endfunction

  // Past two revolutions of lag the newest revolution is dropped: every slot
  // is still due, in the same order.
  function automatic void push_due(int slot, bit quiet);
    due_t entry;
    entry.slot = slot;
    entry.count = (model_now + 1) % 65536;
    entry.tick_cycle = cycle;
    entry.quiet = quiet;
    due.push_back(entry);
    if (due.size() > 2 * SLOTS) begin
      repeat (SLOTS) void'(due.pop_back());
    end
  endfunction

  // Count distance a - b read as a signed 16-bit number
  function automatic int count_diff(int a, int b);
    int diff;
    diff = (a - b) & 'hFFFF;
    return (diff >= 'h8000) ? diff - 'h10000 : diff;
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

      // take position before this cycle's takes
      take_previous = take_before;
      take_before   = (model_now - due.size()) & 'hFFFF;

      // prescaler: a tick when the cycles since the last one reach the period
      if (tick !== model_tick) begin
        fail($sformatf("tick %0b, model %0b (period %0d)", tick, model_tick, cfg_tick_period));
      end
      if (timer_now !== 16'(model_now)) begin
        fail($sformatf("timer_now %0d, model %0d", timer_now, model_now));
      end

      // slot takes, oldest due slot first; a tick on an idle wheel, with no row
      // waiting to be read again, is taken at once or after the write of an arm
      quiet = (due.size() == 0) && (expected.size() == 0) && !(1'b1 inside {model_late});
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
          if (model_late[head.slot]) begin
            fail($sformatf("slot %0d taken in order with a late arm in it", head.slot));
          end
          for (int i = 0; i < SSBS; i++) begin
            if (model_row[head.slot][i] && count_diff(
                    model_due[head.slot][i], head.count
                ) < 0) begin
              fail($sformatf(
                   "slot %0d taken at count %0d with SSB %0d due at %0d",
                   head.slot,
                   head.count,
                   i,
                   model_due[head.slot][i]
                   ));
            end
          end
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

      // a row read again for a late arm, ahead of the due slots
      if (dut.recheck_read) begin
        check_t entry;
        int     slot;
        slot = int'(dut.read_slot);
        rows_rechecked++;
        if (!model_late[slot]) begin
          fail($sformatf("slot %0d read out of order with no late arm in it", slot));
        end
        for (int i = 0; i < SSBS; i++) begin
          if (model_row[slot][i]) begin
            entry.ssb  = i;
            entry.slot = slot;
            expected.push_back(entry);
          end
        end
        model_row[slot]  = '0;
        model_late[slot] = 1'b0;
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
          if (op.set) begin
            int take;
            // a row read for an arm decides in the read cycle
            take = dut.arm_read_reg ? take_previous : take_before;
            model_due[op.slot][op.ssb] = op.due;
            if (count_diff(op.due, take) <= 0) begin
              model_late[op.slot] = 1'b1;
              late_arms++;
            end
          end else if (model_row[op.slot] == '0) begin
            model_late[op.slot] = 1'b0;
          end
        end
      end
      if (s_arm_valid && s_arm_ready) begin
        op_t op;
        op.set = s_arm_set;
        op.ssb = int'(s_arm_ssb);
        op.slot = int'(s_arm_slot);
        op.now = int'(s_arm_now);
        op.due = (op.now + ((op.slot - op.now) & (SLOTS - 1))) & 'hFFFF;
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
        s_arm_now   <= op.now >= 0 ? 16'(op.now) : timer_now;
      end else begin
        s_arm_valid <= 1'b0;
        s_arm_set   <= 1'($urandom());
        s_arm_ssb   <= 10'($urandom());
        s_arm_slot  <= 6'($urandom());
        s_arm_now   <= 16'($urandom());
      end
    end
  end

  // The slot is chosen from TIMER_NOW when the request is offered, unless a
  // count is given.
  function automatic void queue_arm(bit set, int ssb, int slot, int now = -1);
    op_t op;
    op.set = set;
    op.ssb = ssb;
    op.slot = slot % SLOTS;
    op.now = now;
    op.due = 0;
    op.accepted = 0;
    arm_queue.push_back(op);
  endfunction

  // ---- Check consumer ------------------------------------------------------------------
  // Ready is drawn every cycle. A responder can re-arm each accepted check, as
  // the sequence tracker does, at the slot it was found in or a later one.
  int ready_percent;
  int service_period;
  int rearm_percent;
  int rearm_distance;

  always @(negedge clk) begin
    // the tracker takes no check while it holds an arm it cannot hand over
    if (service_period > 0)
      m_check_ready <= (cycle % service_period == 0) && (arm_queue.size() < ARMS_HELD);
    else m_check_ready <= ($urandom_range(99) < ready_percent);
  end

  always @(posedge clk) begin
    if (!rst && m_check_valid && m_check_ready && $urandom_range(99) < rearm_percent) begin
      queue_arm(1'b1, int'(m_check_ssb), int'(m_check_slot) + rearm_distance);
    end
  end

  // ---- Timeout responder ---------------------------------------------------------------
  // For the bound test the responder keeps sequences as the sequence tracker
  // does: an arm at the open, a decision some cycles after each check, a
  // re-arm at the slot of the specification's table when the sequence has not
  // expired, and frames that move its time. Each arm reaches the wheel some
  // cycles after its slot was chosen, and no check is taken while two arms
  // wait. A timeout must be reported within the bounds of the specification,
  // where n counts the checks the wheel sent after the sequence's slot came
  // due and before its own check.
  localparam int DECIDE_DELAY = 6;
  localparam int REPORT_DELAY = 4;
  localparam int CHECK_SERVICE = 8;
  localparam int ARM_DELAY_MAX = 6;
  localparam int UPPER_SLACK = 64;
  localparam int ARMS_HELD = 2;
  localparam int FRAME_CYCLES = 5;
  // On a wheel with no other work, a check leaves within this many cycles of
  // the later of its due tick and the acceptance of its arm
  localparam longint LONE_CHECK_BOUND = 5;
  localparam int BOUND_ROUNDS = 4;
  localparam int BOUND_SSBS = (SSBS < BOUND_ROUNDS * 67) ? SSBS : BOUND_ROUNDS * 67;

  typedef struct {
    bit     open;
    int     edtov;
    int     time_count;
    longint time_cycle;
    int     due;
    longint accepted;
    int     frames;
  } sequence_t;

  typedef struct {
    int     ssb;
    int     checks_ahead;
    longint at;
  } decision_t;

  typedef struct {
    op_t    op;
    longint at;
  } delayed_t;

  sequence_t sequences          [ SSBS];
  decision_t decisions          [    $];
  delayed_t  delayed            [    $];
  longint    check_cycles       [    $];
  longint    tick_cycle_of      [int];
  int        offsets_seen       [SLOTS];
  bit        bound_mode;
  bit        lone_mode;
  int        period_under_test;
  int        timeouts_seen;
  int        rearms_sent;
  int        largest_ahead;
  longint    worst_margin;
  longint    lone_due_cycle;
  longint    lone_latency_worst;

  function automatic int table_slot(int time_count, int edtov, int now);
    int deadline;
    int distance;
    deadline = (time_count + edtov + 1) & 'hFFFF;
    distance = count_diff(deadline, now);
    if (distance <= 1) return (now + 2) % SLOTS;
    if (distance <= 63) return deadline % SLOTS;
    return (now + 63) % SLOTS;
  endfunction

  // The later of the due tick and the acceptance of the arm
  function automatic longint due_cycle(int due, longint accepted);
    if (tick_cycle_of.exists(due) && tick_cycle_of[due] > accepted) return tick_cycle_of[due];
    return accepted;
  endfunction

  function automatic void delay_arm(int ssb, int slot, int now);
    delayed_t item;
    item.op.set = 1'b1;
    item.op.ssb = ssb;
    item.op.slot = slot;
    item.op.now = now;
    item.op.due = 0;
    item.op.accepted = 0;
    item.at = cycle + longint'($urandom_range(1, ARM_DELAY_MAX));
    delayed.push_back(item);
  endfunction

  // ticks, arms and checks as the bound test sees them
  always @(posedge clk) begin
    if (!rst && tick) tick_cycle_of[(int'(timer_now)+1)&'hFFFF] = cycle;
    if (!rst && s_arm_valid && s_arm_ready && s_arm_set && (bound_mode || lone_mode)) begin
      int ssb;
      ssb = int'(s_arm_ssb);
      sequences[ssb].due = (int'(s_arm_now) + ((int'(s_arm_slot) - int'(s_arm_now)) & (SLOTS - 1)))
          & 'hFFFF;
      sequences[ssb].accepted = cycle;
      offsets_seen[(int'(s_arm_slot)-take_before)&(SLOTS-1)]++;
    end
    if (!rst && m_check_valid && m_check_ready && bound_mode) begin
      decision_t decision;
      longint    since;
      int        ahead;
      // from the due tick, or no check ahead for a check before it
      since = tick_cycle_of.exists(sequences[m_check_ssb].due) ?
          tick_cycle_of[sequences[m_check_ssb].due] : cycle;
      ahead = 0;
      foreach (check_cycles[i]) if (check_cycles[i] > since) ahead++;
      decision.ssb = int'(m_check_ssb);
      decision.checks_ahead = ahead;
      decision.at = cycle + DECIDE_DELAY;
      decisions.push_back(decision);
      check_cycles.push_back(cycle);
    end
    if (!rst && m_check_valid && m_check_ready && lone_mode) begin
      longint latency;
      latency = cycle - due_cycle(sequences[m_check_ssb].due, sequences[m_check_ssb].accepted);
      if (latency > lone_latency_worst) lone_latency_worst = latency;
      if (latency > LONE_CHECK_BOUND) begin
        fail($sformatf(
             "period %0d: check of SSB %0d slot %0d left %0d cycles after it came due",
             period_under_test,
             m_check_ssb,
             m_check_slot,
             latency
             ));
      end
      sequences[m_check_ssb].open = 1'b0;
    end
  end

  // decisions, re-arms and frames
  always @(negedge clk) begin
    while (decisions.size() != 0 && decisions[0].at <= cycle) begin
      decision_t decision;
      int        now;
      int        ssb;
      decision = decisions.pop_front();
      ssb = decision.ssb;
      now = int'(timer_now);
      if (!sequences[ssb].open) continue;
      if (count_diff(now, sequences[ssb].time_count) > sequences[ssb].edtov) begin
        longint report;
        longint lower;
        longint upper;
        report = cycle + REPORT_DELAY;
        lower = sequences[ssb].time_cycle + longint'(sequences[ssb].edtov) * period_under_test;
        upper = sequences[ssb].time_cycle +
            longint'(sequences[ssb].edtov + 2) * period_under_test + UPPER_SLACK +
            longint'(CHECK_SERVICE) * decision.checks_ahead;
        if (report < lower) begin
          fail($sformatf(
               "period %0d, E_D_TOV %0d: timeout at cycle %0d, before %0d",
               period_under_test,
               sequences[ssb].edtov,
               report,
               lower
               ));
        end
        if (report > upper) begin
          fail($sformatf(
               "period %0d, E_D_TOV %0d: timeout at cycle %0d, after %0d (frame at %0d, %0d checks ahead)",
               period_under_test,
               sequences[ssb].edtov,
               report,
               upper,
               sequences[ssb].time_cycle,
               decision.checks_ahead
               ));
        end
        if (upper - report < worst_margin) worst_margin = upper - report;
        if (decision.checks_ahead > largest_ahead) largest_ahead = decision.checks_ahead;
        sequences[ssb].open = 1'b0;
        timeouts_seen++;
      end else begin
        delay_arm(ssb, table_slot(sequences[ssb].time_count, sequences[ssb].edtov, now), now);
        rearms_sent++;
      end
    end

    while (delayed.size() != 0 && delayed[0].at <= cycle) begin
      delayed_t item;
      item = delayed.pop_front();
      arm_queue.push_back(item.op);
    end

    if (bound_mode) begin
      for (int ssb = 0; ssb < BOUND_SSBS; ssb++) begin
        if (sequences[ssb].open && sequences[ssb].frames < 2 && $urandom_range(
                (sequences[ssb].edtov + 1) * period_under_test
            ) == 0) begin
          sequences[ssb].time_count = int'(timer_now);
          sequences[ssb].time_cycle = cycle;
          sequences[ssb].frames++;
        end
      end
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
                           now: -1, due: 0, accepted: 0});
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

  // Timeouts at one tick period. First an arm at every offset against the take
  // position on an otherwise empty wheel, each checked within a few cycles of
  // its due tick. Then sequences of every E_D_TOV from 1 to 66 with frames and
  // re-arms, under a fast and a slow check consumer and one at a time, each
  // reported within the bounds.
  task automatic test_bound(int period);
    int offsets_before[SLOTS];
    start(period);
    period_under_test = period;
    worst_margin = longint'(1) << 40;
    lone_latency_worst = 0;

    // one arm at a time, at every offset and a few beyond the take position
    lone_mode = 1'b1;
    for (int offset = -3; offset < SLOTS; offset++) begin
      int ssb;
      int take;
      ssb = (offset + 3) % SSBS;
      while (busy || arm_queue.size() != 0 || s_arm_valid) @(negedge clk);
      take = (model_now - due.size()) & 'hFFFF;
      sequences[ssb].open = 1'b1;
      queue_arm(1'b1, ssb, (take + offset) & (SLOTS - 1));
      @(negedge clk);
      while (sequences[ssb].open) @(negedge clk);
    end
    lone_mode = 1'b0;
    foreach (offsets_seen[offset]) begin
      if (offsets_seen[offset] == 0)
        fail($sformatf("no arm at offset %0d of the take position", offset));
      offsets_before[offset] = offsets_seen[offset];
    end

    // sequences under a check consumer that is always ready, then one that
    // takes one check in CHECK_SERVICE cycles, then one sequence at a time
    bound_mode = 1'b1;
    for (int round = 0; round < BOUND_ROUNDS; round++) begin
      service_period = (round == 0 || round == 3) ? 1 : CHECK_SERVICE;
      for (int edtov = 1; edtov <= 66; edtov++) begin
        int ssb;
        int now;
        ssb = (round * 67 + edtov) % SSBS;
        // sequences open no faster than frames of 128 bytes arrive
        repeat ($urandom_range(FRAME_CYCLES, FRAME_CYCLES + period)) @(negedge clk);
        now = int'(timer_now);
        sequences[ssb].open = 1'b1;
        sequences[ssb].edtov = edtov;
        sequences[ssb].time_count = now;
        sequences[ssb].time_cycle = cycle;
        sequences[ssb].frames = 0;
        delay_arm(ssb, table_slot(now, edtov, now), now);
        if (round == 3) while (sequences[ssb].open) @(negedge clk);
      end
      for (int ssb = 0; ssb < BOUND_SSBS; ssb++) while (sequences[ssb].open) @(negedge clk);
    end
    bound_mode = 1'b0;
    service_period = 0;
    if (timeouts_seen != BOUND_ROUNDS * 66) begin
      fail($sformatf("%0d timeouts, expected %0d", timeouts_seen, BOUND_ROUNDS * 66));
    end
    $display(
        "RESULT period %0d: %0d timeouts, %0d re-arms, worst margin %0d cycles, at most %0d checks ahead, lone check at most %0d cycles after its due tick",
        period, timeouts_seen, rearms_sent, worst_margin, largest_ahead, lone_latency_worst);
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
    late_arms = 0;
    rows_rechecked = 0;
    take_before = 0;
    take_previous = 0;
    ram_reads = 0;
    ram_writes = 0;
    enabled_cycles = 0;
    busy_cycles = 0;
    now_wrapped = 1'b0;
    slot_wrapped = 1'b0;
    ready_percent = 100;
    service_period = 0;
    bound_mode = 1'b0;
    lone_mode = 1'b0;
    timeouts_seen = 0;
    rearms_sent = 0;
    largest_ahead = 0;
    foreach (offsets_seen[i]) offsets_seen[i] = 0;
    foreach (sequences[i]) sequences[i].open = 1'b0;
    rearm_percent = 0;
    rearm_distance = 0;
    arm_gap_percent = 0;
    s_arm_valid = 1'b0;
    s_arm_set = 1'b0;
    s_arm_ssb = '0;
    s_arm_slot = '0;
    s_arm_now = '0;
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
      "bound": begin
        int period;
        if (!$value$plusargs("period=%d", period)) period = 1;
        test_bound(period);
      end
      default:  fail($sformatf("no test named %s", name));
    endcase

    if (checks_seen == 0 && name != "period") fail("no check was sent");
    if (errors == 0) begin
      $display(
          "PASS tb_cfx_timer_wheel %s: %0d ticks, %0d arms (%0d late), %0d checks, %0d rows read, %0d read again, %0d skipped, %0d cycles",
          name, ticks_seen, arms_accepted, late_arms, checks_seen, rows_read, rows_rechecked,
          rows_skipped, cycle);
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
    .s_arm_now         (s_arm_now),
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
    .row_read          (row_read),
    .read_slot         (read_slot),
    .recheck_reg       (recheck_reg),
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
