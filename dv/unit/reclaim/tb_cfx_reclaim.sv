// ============================================================================
// tb_cfx_reclaim.sv : login reclaim unit testbench
// ============================================================================
`include "cfx_defs.vh"

module tb_cfx_reclaim #(
    parameter int EXCH_LOG2  = 12,
    parameter int LOGIN_LOG2 = 9
);

  // ---- Limits of the specification ------------------------------------------
  localparam int EXCHANGES = 1 << EXCH_LOG2;
  localparam int LOGINS = 1 << LOGIN_LOG2;
  localparam int ENTRIES = 16;
  localparam int ROWS = EXCHANGES / ENTRIES;
  localparam int HOLDOFF = 8;
  localparam int PASS_LIMIT = ROWS + 16;
  localparam int UPDATE_COST = 2;
  // An update still queued when a pass begins was offered at most this many
  // cycles before, or while the pass waited for initialisation.
  localparam int QUEUE_WINDOW = 32;
  localparam int WATCHDOG = 20_000_000;
  localparam int STALL_LIMIT = 50_000;

  logic  clk;
  logic  rst;
  int    cycle;
  int    errors;
  int    checks;
  string phase;

  // ---- Clock and watchdog ---------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int last_progress;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_cfx_reclaim: watchdog at cycle %0d in phase %s", cycle, phase);
      $finish;
    end
    if (cycle - last_progress > STALL_LIMIT) begin
      $display("FAIL tb_cfx_reclaim: no progress for %0d cycles in phase %s", STALL_LIMIT, phase);
      $finish;
    end
  end

  // ---- DUT ------------------------------------------------------------------
  logic                   s_stale_valid;
  logic [`CFX_SLOT_W-1:0] s_stale_slot;
  logic                   m_pass_done;
  logic                   s_map_valid;
  logic                   s_map_ready;
  logic [ `CFX_ESB_W-1:0] s_map_esb;
  logic [`CFX_SLOT_W-1:0] s_map_slot;
  logic                   s_map_set;
  logic                   m_term_valid;
  logic                   m_term_ready;
  logic [ `CFX_ESB_W-1:0] m_term_esb;
  logic                   busy;
  logic                   unit_clk;

  // The unit runs on a gated clock enabled as the top enables it.
`ifdef CFX_ASAP7
  // The clock gate cell has no simulation model, so the macro view of the
  // RAMs runs on the free clock.
  assign unit_clk = clk;
`else
  cfx_clock_gate gate (
      .clk        (clk),
      .enable     (rst || busy || s_stale_valid || s_map_valid),
      .test_enable(1'b0),
      .gated_clk  (unit_clk)
  );
`endif

  cfx_reclaim #(
      .EXCH_LOG2 (EXCH_LOG2),
      .LOGIN_LOG2(LOGIN_LOG2)
  ) dut (
      .clk          (unit_clk),
      .rst          (rst),
      .s_stale_valid(s_stale_valid),
      .s_stale_slot (s_stale_slot),
      .m_pass_done  (m_pass_done),
      .s_map_valid  (s_map_valid),
      .s_map_ready  (s_map_ready),
      .s_map_esb    (s_map_esb),
      .s_map_slot   (s_map_slot),
      .s_map_set    (s_map_set),
      .m_term_valid (m_term_valid),
      .m_term_ready (m_term_ready),
      .m_term_esb   (m_term_esb),
      .busy         (busy)
  );

  // ---- Reference model ------------------------------------------------------
  // The map as the tracker's updates leave it, taken at the cycle each update
  // is first offered. A pass keeps the map of its stale event and the updates
  // offered after it. Row r cannot be read before HOLDOFF + 1 + r cycles
  // after the event, and was read before any request for an ESB of row r or
  // above left, so an entry is checked against every state it held between
  // those two cycles.
  typedef struct {
    int cycle;
    int esb;
    bit set;
    int slot;
  } update_t;

  class pass_t;
    int      slot;
    int      stale_cycle;
    int      begin_cycle;
    bit      snap_valid     [];
    int      snap_slot      [];
    update_t log            [$ ];
    bit      sent[int];
    int      row_passed     [];
    int      passed_upto;
    int      updates;
    int      waiting;
    int      waiting_before;
    int      requests;
    int      stalls;

    function new(int pass_slot, int at_cycle, bit valid_now[], int slot_now[], int recent);
      slot        = pass_slot;
      stale_cycle = at_cycle;
      begin_cycle = at_cycle;
      snap_valid  = valid_now;
      snap_slot   = slot_now;
      row_passed  = new[ROWS];
      foreach (row_passed[row]) row_passed[row] = -1;
      passed_upto    = 0;
      updates        = 0;
      waiting        = recent;
      waiting_before = recent;
      requests       = 0;
      stalls         = 0;
    endfunction

    function void add(update_t update);
      log.push_back(update);
      if (update.cycle >= begin_cycle) begin
        updates++;
      end
    endfunction

    // Updates of a queued pass count from the cycle it can begin, and those
    // offered shortly before may still be waiting then.
    function void restart(int at_cycle, bit after_init);
      begin_cycle = at_cycle;
      stalls      = 0;
      updates     = 0;
      waiting     = after_init ? waiting_before : 0;
      foreach (log[i]) begin
        if (log[i].cycle >= begin_cycle) begin
          updates++;
        end else if (after_init || log[i].cycle >= begin_cycle - QUEUE_WINDOW) begin
          waiting++;
        end
      end
    endfunction
  endclass

  bit    map_valid          [];
  int    map_slot           [];
  pass_t passes             [$ ];
  int    last_done_cycle;
  int    init_end_cycle;

  // Statistics over the run
  int    passes_done;
  int    requests_total;
  int    stable_matches;
  int    ahead_opens;
  int    ahead_frees;
  int    raced_either;
  int    behind_opens;
  int    longest_empty_pass;

  task automatic model_reset();
    foreach (map_valid[esb]) begin
      map_valid[esb] = 1'b0;
      map_slot[esb]  = 0;
    end
    passes.delete();
  endtask

  function automatic bit slot_match(bit valid, int entry_slot, int pass_slot);
    return valid && entry_slot == pass_slot;
  endfunction

  // Compares the requests of a finished pass with the model.
  task automatic finish_pass(pass_t pass, int done_cycle);
    int      limit;
    update_t by_esb[int][$];
    foreach (pass.log[i]) begin
      by_esb[pass.log[i].esb].push_back(pass.log[i]);
    end
    for (int esb = 0; esb < EXCHANGES; esb++) begin
      int      row = esb / ENTRIES;
      int      earliest = pass.stale_cycle + HOLDOFF + 1 + row;
      int      latest = pass.row_passed[row] >= 0 ? pass.row_passed[row] : done_cycle;
      bit      valid = pass.snap_valid[esb];
      int      entry_slot = pass.snap_slot[esb];
      bit      any_match;
      bit      all_match;
      bit      later_match = 1'b0;
      bit      raced = 1'b0;
      bit      early = 1'b0;
      bit      snap_match = slot_match(valid, entry_slot, pass.slot);
      update_t entry_log                                                              [$];
      if (by_esb.exists(esb)) begin
        entry_log = by_esb[esb];
      end
      foreach (entry_log[i]) begin
        if (entry_log[i].cycle < earliest) begin
          early      = 1'b1;
          valid      = entry_log[i].set;
          entry_slot = entry_log[i].slot;
        end
      end
      any_match = slot_match(valid, entry_slot, pass.slot);
      all_match = any_match;
      foreach (entry_log[i]) begin
        if (entry_log[i].cycle >= earliest) begin
          bit match = slot_match(entry_log[i].set, entry_log[i].slot, pass.slot);
          if (entry_log[i].cycle < latest) begin
            raced     = 1'b1;
            any_match = any_match || match;
            all_match = all_match && match;
          end else if (match) begin
            later_match = 1'b1;
          end
        end
      end
      checks++;
      if (all_match && !pass.sent.exists(esb)) begin
        $display(
            "FAIL tb_cfx_reclaim: phase %s pass of slot %0d (stale at %0d, done at %0d) sent no request for ESB %0d",
            phase, pass.slot, pass.stale_cycle, done_cycle, esb);
        errors++;
      end else if (!any_match && pass.sent.exists(esb)) begin
        $display(
            "FAIL tb_cfx_reclaim: phase %s pass of slot %0d (stale at %0d, done at %0d) sent ESB %0d, which never held the slot while its row could be read",
            phase, pass.slot, pass.stale_cycle, done_cycle, esb);
        errors++;
      end
      if (!raced && !early && all_match) begin
        stable_matches++;
      end else if (!raced && early && all_match && !snap_match) begin
        ahead_opens++;
      end else if (!raced && early && !any_match && snap_match) begin
        ahead_frees++;
      end else if (raced && any_match != all_match) begin
        raced_either++;
      end
      if (later_match && !any_match) begin
        behind_opens++;
      end
    end

    // Duration, from the cycle the pass could start
    limit = PASS_LIMIT + UPDATE_COST * (pass.updates + pass.waiting) + pass.requests + pass.stalls;
    if (done_cycle - pass.begin_cycle > limit) begin
      $display(
          "FAIL tb_cfx_reclaim: phase %s pass of slot %0d took %0d cycles from cycle %0d, limit %0d (%0d updates, %0d waiting at the start, %0d requests, %0d stalls)",
          phase, pass.slot, done_cycle - pass.begin_cycle, pass.begin_cycle, limit, pass.updates,
          pass.waiting, pass.requests, pass.stalls);
      errors++;
    end
    if (pass.requests == 0 && pass.updates == 0 && pass.waiting == 0 &&
        done_cycle - pass.begin_cycle > longest_empty_pass) begin
      longest_empty_pass = done_cycle - pass.begin_cycle;
    end
    passes_done++;
    requests_total += pass.requests;
    last_done_cycle = done_cycle;
  endtask

  // ---- Monitor --------------------------------------------------------------
  bit map_offered;
  int recent_offers[$];

  always @(posedge clk) begin
    if (rst) begin
      model_reset();
      recent_offers.delete();
      map_offered     = 1'b0;
      init_end_cycle  = cycle + 1 + ROWS;
      last_done_cycle = cycle;
      if (s_map_ready) begin
        $display("FAIL tb_cfx_reclaim: s_map_ready high in reset at cycle %0d", cycle);
        errors++;
      end
    end else begin
      // Updates count from the first cycle they are offered
      if (s_map_valid && !map_offered) begin
        update_t update;
        update.cycle = cycle;
        update.esb = int'(s_map_esb);
        update.set = s_map_set;
        update.slot = int'(s_map_slot);
        map_valid[update.esb] = update.set;
        map_slot[update.esb] = update.set ? update.slot : 0;
        foreach (passes[i]) begin
          passes[i].add(update);
        end
        recent_offers.push_back(cycle);
        map_offered = 1'b1;
      end
      if (s_map_valid && s_map_ready) begin
        map_offered   = 1'b0;
        last_progress = cycle;
      end

      // Stale events
      while (recent_offers.size() != 0 && recent_offers[0] < cycle - QUEUE_WINDOW) begin
        void'(recent_offers.pop_front());
      end
      if (s_stale_valid) begin
        pass_t pass;
        pass = new(int'(s_stale_slot), cycle, map_valid, map_slot, recent_offers.size());
        passes.push_back(pass);
      end

      // Requests
      if (m_term_valid && !m_term_ready && passes.size() != 0) begin
        passes[0].stalls++;
      end
      if (m_term_valid && m_term_ready) begin
        int esb;
        esb = int'(m_term_esb);
        checks++;
        last_progress = cycle;
        if (passes.size() == 0) begin
          $display("FAIL tb_cfx_reclaim: cycle %0d request for ESB %0d with no pass", cycle, esb);
          errors++;
        end else begin
          pass_t pass;
          pass = passes[0];
          if (pass.sent.exists(esb)) begin
            $display("FAIL tb_cfx_reclaim: cycle %0d ESB %0d sent twice in the pass of slot %0d",
                     cycle, esb, pass.slot);
            errors++;
          end
          pass.sent[esb] = 1'b1;
          pass.requests++;
          for (int row = pass.passed_upto; row <= esb / ENTRIES; row++) begin
            pass.row_passed[row] = cycle;
          end
          if (esb / ENTRIES + 1 > pass.passed_upto) begin
            pass.passed_upto = esb / ENTRIES + 1;
          end
        end
      end

      // Pass ends, one per stale event and in order
      if (m_pass_done) begin
        checks++;
        last_progress = cycle;
        if (passes.size() == 0) begin
          $display("FAIL tb_cfx_reclaim: cycle %0d pass done with no pass", cycle);
          errors++;
        end else begin
          finish_pass(passes.pop_front(), cycle);
          if (passes.size() != 0) begin
            passes[0].restart(cycle + 1, 1'b0);
          end
        end
      end

      // A pass begins no earlier than its event and the end of initialisation
      foreach (passes[i]) begin
        if (passes[i].begin_cycle < init_end_cycle) begin
          passes[i].restart(init_end_cycle, 1'b1);
        end
      end
    end
  end

  // ---- Map update driver ----------------------------------------------------
  // Directed updates are sent first. Otherwise random opens and frees go to
  // rows random_low to random_high, as the tracker makes them: an open takes a
  // free ESB and a free releases an open one.
  update_t directed           [ $];
  bit      random_updates;
  int      random_low;
  int      random_high;
  int      random_slot_a;
  int      random_slot_b;
  int      map_percent;
  int      term_ready_percent;
  bit      driver_valid       [];
  bit      first_cycle_update;
  bit      stream_active;
  int      stream_gap;
  int      stream_wait;

  function automatic update_t random_update();
    update_t update;
    int row = $urandom_range(random_high, random_low);
    update.esb = row * ENTRIES + $urandom_range(ENTRIES - 1);
    update.set = !driver_valid[update.esb];
    case ($urandom_range(
        3
    ))
      0:       update.slot = random_slot_a;
      1:       update.slot = random_slot_b;
      default: update.slot = $urandom_range(LOGINS - 1);
    endcase
    return update;
  endfunction

  task automatic drive_update(update_t update);
    s_map_valid <= 1'b1;
    s_map_esb <= `CFX_ESB_W'(update.esb);
    s_map_set <= update.set;
    s_map_slot <= update.set ? `CFX_SLOT_W'(update.slot) : `CFX_SLOT_W'($urandom_range(LOGINS - 1));
    driver_valid[update.esb] = update.set;
  endtask

  always @(posedge clk) begin
    if (rst) begin
      // With first_cycle_update an update is offered from reset on and waits
      // for the ready.
      foreach (driver_valid[esb]) driver_valid[esb] = 1'b0;
      if (first_cycle_update) begin
        if (!s_map_valid && directed.size() != 0) begin
          drive_update(directed.pop_front());
        end
      end else begin
        s_map_valid <= 1'b0;
        s_map_esb   <= `CFX_ESB_W'($urandom());
        s_map_slot  <= `CFX_SLOT_W'($urandom());
        s_map_set   <= 1'($urandom());
      end
    end else if (!(s_map_valid && !s_map_ready)) begin
      stream_wait = (stream_wait == 0) ? stream_gap - 1 : stream_wait - 1;
      if (stream_active && directed.size() == 0) begin
        // one update every stream_gap cycles to the row being walked
        random_low  = int'(dut.walk_row_reg);
        random_high = random_low;
        if (stream_wait == 0) begin
          drive_update(random_update());
        end else begin
          s_map_valid <= 1'b0;
        end
      end else if (directed.size() != 0 && $urandom_range(99) < map_percent) begin
        drive_update(directed.pop_front());
      end else if (directed.size() == 0 && random_updates && $urandom_range(99) < map_percent) begin
        drive_update(random_update());
      end else begin
        s_map_valid <= 1'b0;
        s_map_esb   <= `CFX_ESB_W'($urandom());
        s_map_slot  <= `CFX_SLOT_W'($urandom());
        s_map_set   <= 1'($urandom());
      end
    end
  end

  always @(posedge clk) begin
    m_term_ready <= !rst && $urandom_range(99) < term_ready_percent;
  end

  // ---- Phase helpers --------------------------------------------------------
  function automatic update_t make_update(int esb, bit set, int slot);
    update_t update;
    update.cycle = 0;
    update.esb   = esb;
    update.set   = set;
    update.slot  = slot;
    return update;
  endfunction

  // Waits run on the falling edge, after the monitor has seen the rising one.
  task automatic wait_updates();
    @(negedge clk);
    while (directed.size() != 0 || s_map_valid) begin
      @(negedge clk);
    end
  endtask

  task automatic wait_passes();
    @(negedge clk);
    while (passes.size() != 0) begin
      @(negedge clk);
    end
  endtask

  // Every pass ended and the map written: the unit must be idle.
  task automatic quiesce();
    random_updates = 1'b0;
    wait_updates();
    wait_passes();
    repeat (24) @(posedge clk);
    checks++;
    if (busy) begin
      $display("FAIL tb_cfx_reclaim: busy high with nothing held, phase %s, cycle %0d", phase,
               cycle);
      errors++;
    end
  endtask

  task automatic stale(int slot);
    s_stale_valid <= 1'b1;
    s_stale_slot  <= `CFX_SLOT_W'(slot);
    @(posedge clk);
    s_stale_valid <= 1'b0;
    s_stale_slot  <= `CFX_SLOT_W'($urandom_range(LOGINS - 1));
  endtask

  // Opens ESBs for the given slot with the given percentage, and for other
  // slots with other_percent, on a map that is first emptied.
  task automatic fill(int slot, int slot_percent, int other_percent);
    for (int esb = 0; esb < EXCHANGES; esb++) begin
      int choice = $urandom_range(99);
      if (choice < slot_percent) begin
        if (driver_valid[esb]) directed.push_back(make_update(esb, 1'b0, 0));
        directed.push_back(make_update(esb, 1'b1, slot));
      end else if (choice < slot_percent + other_percent) begin
        int other;
        do other = $urandom_range(LOGINS - 1); while (other == slot);
        if (driver_valid[esb]) directed.push_back(make_update(esb, 1'b0, 0));
        directed.push_back(make_update(esb, 1'b1, other));
      end else if (driver_valid[esb]) begin
        directed.push_back(make_update(esb, 1'b0, 0));
      end
    end
    wait_updates();
  endtask

  task automatic apply_reset(int cycles, bit stale_after, int stale_slot);
    @(posedge clk);
    rst <= 1'b1;
    repeat (cycles) begin
      // Stale events in reset are ignored
      s_stale_valid <= 1'($urandom_range(1));
      s_stale_slot  <= `CFX_SLOT_W'($urandom_range(LOGINS - 1));
      @(posedge clk);
    end
    rst           <= 1'b0;
    s_stale_valid <= stale_after;
    s_stale_slot  <= `CFX_SLOT_W'(stale_slot);
    @(posedge clk);
    s_stale_valid <= 1'b0;
  endtask

  // ---- Phases ---------------------------------------------------------------
  task automatic phase_first_cycle();
    int slot = $urandom_range(LOGINS - 1);
    phase = "stale event in the first cycle after reset";
    map_percent = 100;
    term_ready_percent = 100;
    first_cycle_update = 1'b1;
    directed.push_back(make_update($urandom_range(EXCHANGES - 1), 1'b1, slot));
    apply_reset(4, 1'b1, slot);
    first_cycle_update = 1'b0;
    quiesce();
  endtask

  task automatic phase_no_match();
    int slot = $urandom_range(LOGINS - 1);
    int start;
    phase = "pass with no match";
    map_percent = 100;
    term_ready_percent = 50;
    fill(slot, 0, 60);
    repeat (20) @(posedge clk);
    start = cycle;
    stale(slot);
    wait_passes();
    $display("INFO tb_cfx_reclaim: pass with no match ended %0d cycles after the stale event",
             last_done_cycle - start);
    checks++;
    if (last_done_cycle - start > PASS_LIMIT) begin
      $display("FAIL tb_cfx_reclaim: pass with no match took %0d cycles, limit %0d",
               last_done_cycle - start, PASS_LIMIT);
      errors++;
    end
    quiesce();
  endtask

  task automatic phase_matches(int ready_percent);
    int slot = $urandom_range(LOGINS - 1);
    int requests_before = requests_total;
    phase = "pass with matches in many rows";
    map_percent = 100;
    term_ready_percent = ready_percent;
    fill(slot, 35, 40);
    // Whole rows of the slot
    for (int i = 0; i < 4; i++) begin
      int row = $urandom_range(ROWS - 1);
      for (int entry = 0; entry < ENTRIES; entry++) begin
        int esb = row * ENTRIES + entry;
        if (driver_valid[esb]) directed.push_back(make_update(esb, 1'b0, 0));
        directed.push_back(make_update(esb, 1'b1, slot));
      end
    end
    wait_updates();
    repeat (10) @(posedge clk);
    stale(slot);
    quiesce();
    $display("INFO tb_cfx_reclaim: pass with matches sent %0d requests at %0d%% ready",
             requests_total - requests_before, ready_percent);
  endtask

  // Opens and frees in rows ahead of and behind the walk while it runs
  task automatic phase_race(int rounds);
    phase = "updates racing the walk";
    for (int round = 0; round < rounds; round++) begin
      int slot = $urandom_range(LOGINS - 1);
      int start;
      map_percent = $urandom_range(100, 20);
      term_ready_percent = $urandom_range(100, 30);
      fill(slot, 20, 40);
      random_slot_a = slot;
      random_slot_b = slot;
      start = cycle;
      stale(slot);
      random_updates = 1'b1;
      @(negedge clk);
      while (passes.size() != 0) begin
        int progress;
        progress = cycle - start - HOLDOFF;
        // Rows far ahead early, rows behind late, anything between
        case ($urandom_range(
            2
        ))
          0: begin
            random_low  = (progress + 24 < ROWS) ? progress + 24 : ROWS - 1;
            random_high = ROWS - 1;
          end
          1: begin
            random_low  = 0;
            random_high = (progress > 1 && progress < ROWS) ? progress / 2 : 0;
          end
          default: begin
            random_low  = 0;
            random_high = ROWS - 1;
          end
        endcase
        @(negedge clk);
      end
      random_updates = 1'b0;
      quiesce();
    end
  endtask

  // Entries of the slot freed before their rows are walked: in the hold-off
  // window for the first rows, at once for the last rows.
  task automatic phase_free_ahead();
    int slot = $urandom_range(LOGINS - 1);
    phase = "free before the row is walked";
    map_percent = 100;
    term_ready_percent = 70;
    fill(slot, 30, 30);
    repeat (5) @(posedge clk);
    for (int esb = EXCHANGES - 1; esb >= EXCHANGES - 4 * ENTRIES; esb--) begin
      if (driver_valid[esb]) directed.push_back(make_update(esb, 1'b0, 0));
    end
    directed.push_back(make_update(0, driver_valid[0] ? 1'b0 : 1'b1, slot));
    stale(slot);
    quiesce();
  endtask

  task automatic phase_back_to_back(int rounds);
    phase = "back-to-back stale events";
    for (int round = 0; round < rounds; round++) begin
      int slot_a = $urandom_range(LOGINS - 1);
      int slot_b;
      do slot_b = $urandom_range(LOGINS - 1); while (slot_b == slot_a);
      map_percent = 100;
      term_ready_percent = $urandom_range(100, 20);
      fill(slot_a, 20, 0);
      for (int esb = 0; esb < EXCHANGES; esb++) begin
        if (!driver_valid[esb] && $urandom_range(99) < 30) begin
          directed.push_back(make_update(esb, 1'b1, slot_b));
        end
      end
      wait_updates();
      stale(slot_a);
      stale(slot_b);
      if (round % 2 == 1) begin
        random_slot_a  = slot_a;
        random_slot_b  = slot_b;
        random_low     = 0;
        random_high    = ROWS - 1;
        map_percent    = 30;
        random_updates = 1'b1;
      end
      quiesce();
    end
  endtask

  task automatic phase_reset_mid_pass(int rounds);
    phase = "reset in mid-pass";
    for (int round = 0; round < rounds; round++) begin
      int slot = $urandom_range(LOGINS - 1);
      map_percent = 100;
      term_ready_percent = $urandom_range(80, 20);
      fill(slot, 40, 20);
      stale(slot);
      random_slot_a  = slot;
      random_slot_b  = $urandom_range(LOGINS - 1);
      random_low     = 0;
      random_high    = ROWS - 1;
      random_updates = 1'b1;
      repeat ($urandom_range(ROWS + 40, 2)) @(posedge clk);
      random_updates = 1'b0;
      directed.delete();
      // Updates and a stale event from the first cycle after reset
      first_cycle_update = round % 2 == 0;
      for (int i = 0; i < 8; i++) begin
        directed.push_back(
            make_update(
            $urandom_range(EXCHANGES - 1), 1'b1, (i % 2 == 0) ? slot : $urandom_range(LOGINS - 1)));
      end
      apply_reset($urandom_range(3, 1), 1'b1, slot);
      first_cycle_update = 1'b0;
      quiesce();
    end
  endtask

  // A stream of updates to the row being walked, for the whole pass. Each
  // update adds at most two cycles to the pass, however close they come.
  task automatic phase_stream(int rounds);
    phase = "updates to the row being walked";
    for (int round = 0; round < rounds; round++) begin
      int slot = $urandom_range(LOGINS - 1);
      int start;
      map_percent = 100;
      term_ready_percent = (round % 2 == 0) ? 100 : 50;
      fill(slot, 20, 40);
      random_slot_a = slot;
      random_slot_b = $urandom_range(LOGINS - 1);
      stream_gap = 1 + round % 3;
      stream_wait = 0;
      start = cycle;
      stale(slot);
      stream_active = 1'b1;
      @(negedge clk);
      while (passes.size() != 0 && cycle - start < 12 * ROWS) begin
        @(negedge clk);
      end
      stream_active = 1'b0;
      quiesce();
      $display(
          "INFO tb_cfx_reclaim: pass under a stream every %0d cycles ended %0d cycles after the stale event",
          stream_gap, last_done_cycle - start);
    end
  endtask

  task automatic phase_random(int rounds);
    phase = "random";
    for (int round = 0; round < rounds; round++) begin
      int slot_a = $urandom_range(LOGINS - 1);
      int slot_b = $urandom_range(LOGINS - 1);
      map_percent = $urandom_range(100, 5);
      term_ready_percent = $urandom_range(100, 10);
      random_slot_a = slot_a;
      random_slot_b = slot_b;
      random_low = 0;
      random_high = ROWS - 1;
      random_updates = 1'b1;
      repeat ($urandom_range(ROWS * 4)) @(posedge clk);
      stale(slot_a);
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(ROWS)) @(posedge clk);
        stale(slot_b);
      end
      wait_passes();
      if ($urandom_range(3) == 0) begin
        quiesce();
      end
    end
    quiesce();
  endtask

  // ---- Main -----------------------------------------------------------------
  initial begin
    errors             = 0;
    checks             = 0;
    cycle              = 0;
    last_progress      = 0;
    phase              = "reset";
    map_valid          = new[EXCHANGES];
    map_slot           = new[EXCHANGES];
    driver_valid       = new[EXCHANGES];
    random_updates     = 1'b0;
    first_cycle_update = 1'b0;
    stream_active      = 1'b0;
    stream_gap         = 1;
    stream_wait        = 0;
    map_percent        = 100;
    term_ready_percent = 100;
    random_low         = 0;
    random_high        = ROWS - 1;
    s_stale_valid      = 1'b0;
    s_stale_slot       = '0;
    model_reset();
    rst = 1'b1;
    repeat (3) @(posedge clk);

    if ($test$plusargs("stream")) begin
      phase_first_cycle();
      phase_stream(6);
    end else begin
      phase_first_cycle();
      phase_no_match();
      phase_matches(100);
      phase_matches(40);
      phase_free_ahead();
      phase_race(12);
      phase_back_to_back(6);
      phase_reset_mid_pass(8);
      phase_no_match();
      phase_random(30);
    end

    $display(
        "INFO tb_cfx_reclaim: passes %0d, requests %0d, stable matches %0d, opens ahead of the walk %0d, frees ahead %0d, raced either way %0d, opens behind %0d",
        passes_done, requests_total, stable_matches, ahead_opens, ahead_frees, raced_either,
        behind_opens);
    $display("INFO tb_cfx_reclaim: longest pass with no request and no update %0d cycles",
             longest_empty_pass);
    if (!$test$plusargs(
            "stream"
        ) && (ahead_opens == 0 || ahead_frees == 0 || raced_either == 0 || behind_opens == 0)) begin
      $display("FAIL tb_cfx_reclaim: racing updates not exercised");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_cfx_reclaim: EXCH_LOG2 %0d LOGIN_LOG2 %0d, %0d checks, %0d cycles",
               EXCH_LOG2, LOGIN_LOG2, checks, cycle);
    end else begin
      $display("FAIL tb_cfx_reclaim: %0d errors", errors);
    end
    $finish;
  end

endmodule

bind cfx_reclaim cfx_reclaim_checker #(
    .EXCH_LOG2 (EXCH_LOG2),
    .LOGIN_LOG2(LOGIN_LOG2)
) reclaim_checker (
    .clk           (clk),
    .rst           (rst),
    .s_stale_valid (s_stale_valid),
    .s_stale_slot  (s_stale_slot),
    .m_pass_done   (m_pass_done),
    .s_map_valid   (s_map_valid),
    .s_map_ready   (s_map_ready),
    .s_map_esb     (s_map_esb),
    .s_map_slot    (s_map_slot),
    .s_map_set     (s_map_set),
    .m_term_valid  (m_term_valid),
    .m_term_ready  (m_term_ready),
    .m_term_esb    (m_term_esb),
    .busy          (busy),
    .event_ready   (event_ready),
    .match_push    (found_valid_reg),
    .match_ready   (match_ready),
    .pass_active   (state_reg != 2'd0),
    .walking       (state_reg == 2'd2),
    .init_active   (map.init_active_reg),
    .write_pending (map.write_pending_reg),
    .queue_pop     (map.queue_pop),
    .queue_valid   (map.queue_valid),
    .queue_push    (map.queue_push),
    .queue_head_esb(`CFX_ESB_W'(map.queue_data[EXCH_LOG2-1:0])),
    .walk_grant    (walk_grant),
    .walk_row      (`CFX_ESB_W'(walk_row_reg))
);

bind cfx_fifo cfx_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) fifo_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);

bind cfx_reclaim_map cfx_reclaim_map_checker #(
    .EXCH_LOG2 (EXCH_LOG2),
    .LOGIN_LOG2(LOGIN_LOG2)
) map_checker (.*);
