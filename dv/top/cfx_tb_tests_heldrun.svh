// ============================================================================
// cfx_tb_tests_heldrun.svh : runs of held frames and fences below first frames
// ============================================================================

class HeldRunTests;
  localparam int LatencyTarget = 40;
  localparam int LongTov = 30000;
  localparam int HeldSkip = 4096;
  localparam int LaneFrames = 4;
  localparam int Rounds = 2;

  // Places of the three held frames among the cut-through frames
  localparam int PlaceAhead = 0;
  localparam int PlaceInside = 1;
  localparam int PlaceApart = 2;

  // Frames of one exchange below its first frame
  localparam int HighOffset = 32768;
  localparam int HighBytes = 1088;
  localparam int LowBytes = 1024;
  localparam int BelowOffset = 1088;
  localparam int BelowBytes = 8;

  static function string place_name(int place);
    case (place)
      PlaceAhead: return "ahead of";
      PlaceInside: return "in a row between";
      default: return "one by one between";
    endcase
  endfunction

  // ---- Three held frames and cut-through frames -----------------------------------------------
  // Every cut-through exchange starts a sequence of LaneFrames + 1 frames and
  // its first frame is written. Each held exchange then sends one
  // single-frame sequence HeldSkip bytes past its next offset, and the held
  // frames and the remaining frames of the cut-through sequences, taken in
  // turn, follow back to back in the order place gives.
  static task held_round(Env env, Xchg held[$], int held_bytes[$], Xchg cut[$], int cut_bytes[$],
                         int place, string label, ref longint worst, ref int over, ref int timed,
                         ref longint held_worst);
    OrderSequence lanes[$];
    Frame hold[$];
    Frame cuts[$];
    Frame order[$];
    foreach (cut[i]) begin
      OrderSequence s = new();
      OrderTests::build_sequence(env, cut[i], LaneFrames + 1, cut_bytes[i], 0, s.frames);
      env.send(s.frames[0]);
      lanes.push_back(s);
    end
    env.wait_quiet();
    foreach (lanes[i])
      OrderTests::expect_cut(env, lanes[i].frames[0], $sformatf(
                             "%s: first frame of OX_ID %04h", label, cut[i].ox_id));

    foreach (held[i]) begin
      Frame one[$];
      OrderTests::build_sequence(env, held[i], 1, held_bytes[i], HeldSkip, one);
      hold.push_back(one[0]);
    end
    for (int k = 1; k <= LaneFrames; k++) foreach (lanes[i]) cuts.push_back(lanes[i].frames[k]);

    case (place)
      PlaceAhead: begin
        foreach (hold[i]) order.push_back(hold[i]);
        foreach (cuts[i]) order.push_back(cuts[i]);
      end
      PlaceInside: begin
        foreach (cuts[i]) begin
          if (i == 2) foreach (hold[j]) order.push_back(hold[j]);
          order.push_back(cuts[i]);
        end
      end
      default: begin
        foreach (cuts[i]) begin
          order.push_back(cuts[i]);
          if (i < hold.size()) order.push_back(hold[i]);
        end
      end
    endcase

    TbStats::clear_latency();
    foreach (order[i]) env.send(order[i]);
    env.wait_quiet();

    foreach (hold[i]) begin
      longint latency = PlaceTests::latency_of(env, hold[i]);
      OrderTests::expect_held(env, hold[i], $sformatf("%s: held frame %0d", label, i + 1));
      env.check(latency >= 0, $sformatf("%s: held frame %0d: no last W beat measured", label, i + 1
                ));
      if (latency > held_worst) held_worst = latency;
      $display("RESULT %s: held frame %0d, OX_ID %04h, %0d bytes, latency %0d cycles", label,
               i + 1, hold[i].ox_id, hold[i].payload.size(), latency);
    end
    foreach (cuts[i]) begin
      longint latency = PlaceTests::latency_of(env, cuts[i]);
      OrderTests::expect_cut(env, cuts[i], $sformatf("%s: cut-through frame %0d", label, i + 1));
      env.check(latency >= 0, $sformatf(
                "%s: cut-through frame %0d: no last W beat measured", label, i + 1));
      $display(
          "RESULT %s: cut-through frame %0d of %0d, OX_ID %04h SEQ_CNT %0d, %0d bytes, latency %0d cycles",
          label, i + 1, cuts.size(), cuts[i].ox_id, cuts[i].seq_cnt, cuts[i].payload.size(),
          latency);
      if (latency < 0) continue;
      timed++;
      if (latency > worst) worst = latency;
      if (latency > LatencyTarget) over++;
    end
  endtask

  // ---- top_order_latency_held_three -----------------------------------------------------------
  // One login, three held exchanges and two cut-through exchanges, each with a
  // 256 KB buffer of 64 KB pages, write responses after 20 to 128 cycles.
  // Held frames of 2,112 bytes, of 256 bytes, and a 2,112-byte one followed
  // by two of 256 bytes, ahead of the cut-through frames and between them,
  // Rounds rounds each.
  static task latency_held_three(Env env);
    Login l;
    Xchg held[$];
    Xchg cut[$];
    int cut_bytes[$];
    int sizes[3][3];
    env.start();
    env.mem.b_latency_min = 20;
    env.mem.b_latency_max = 128;
    env.install(1, 24'h6D0001, env.param(.edtov(LongTov)), l);
    for (int i = 0; i < 3; i++) begin
      Xchg x;
      OrderTests::open_lane(env, l, 16'h0C00 + 16'(i), POLICY_PROCESS, 1, x, 1 << 18);
      held.push_back(x);
    end
    for (int i = 0; i < 2; i++) begin
      Xchg x;
      OrderTests::open_lane(env, l, 16'h0C10 + 16'(i), POLICY_PROCESS, 1, x, 1 << 18);
      cut.push_back(x);
    end
    cut_bytes.push_back(env.max_payload);
    cut_bytes.push_back(1024);
    sizes[0] = '{env.max_payload, env.max_payload, env.max_payload};
    sizes[1] = '{256, 256, 256};
    sizes[2] = '{env.max_payload, 256, 256};
    env.wait_quiet();

    foreach (sizes[s])
      for (int place = PlaceAhead; place <= PlaceApart; place++) begin
        int held_bytes[$] = '{sizes[s][0], sizes[s][1], sizes[s][2]};
        longint worst = 0;
        longint held_worst = 0;
        int over = 0;
        int timed = 0;
        string label = $sformatf(
            "three held frames of %0d, %0d and %0d bytes %s %0d-byte and 1024-byte cut-through frames",
            held_bytes[0],
            held_bytes[1],
            held_bytes[2],
            place_name(
                place
            ),
            env.max_payload
        );
        for (int round = 0; round < Rounds; round++) begin
          string name = $sformatf("%s, round %0d", label, round + 1);
          held_round(env, held, held_bytes, cut, cut_bytes, place, name, worst, over, timed,
                     held_worst);
        end
        $display(
            "RESULT %s: %0d cut-through frames timed, %0d over %0d cycles, at most %0d cycles; held frames at most %0d cycles",
            label, timed, over, LatencyTarget, worst, held_worst);
        env.check(timed == Rounds * LaneFrames * cut.size(), $sformatf(
                  "%s: %0d of %0d cut-through frames timed",
                  label,
                  timed,
                  Rounds * LaneFrames * cut.size()
                  ));
        env.check(over == 0, $sformatf(
                  "%s: %0d of %0d cut-through frames miss, latency up to %0d cycles from last beat to last W beat, target %0d",
                  label,
                  over,
                  timed,
                  worst,
                  LatencyTarget
                  ));
      end
    OrderTests::check_bursts(env, "three held frames");
    env.check_counters();
  endtask

  // ---- Rejected frame over bytes placed below a first frame -----------------------------------
  // Sequence 1 opens at HighOffset, so its first frame starts the island of
  // the record. Sequence 2 opens at 0 while sequence 1 is open, so both are
  // held. Sequence 1 then places BelowBytes at BelowOffset, below its own
  // first frame, either with no relative offset (the running byte count of
  // its sequence is HighBytes) or at its Parameter after a SEQ_CNT gap.
  // Those bytes stay out of the record while sequence 1 is open. The next
  // frame of sequence 2 matches at LowBytes, its range of 2,112 bytes lies
  // below the island, and it is rejected. It may not write the bytes of
  // sequence 1 (Interface Specification, section 10.2).
  static task below_case(Env env, Login l, bit [15:0] ox_id, bit after_gap, int length, bit crc_bad,
                         int reason, string what);
    Xchg  x;
    Frame high;
    Frame low;
    Frame below;
    Frame rejected;
    int   expected;
    int   tolerated;
    int   value;
    int   exch;
    int   wrong = 0;
    int   rewritten = 0;
    OrderTests::open_lane(env, l, ox_id, POLICY_PROCESS, 1, x, 65536);
    env.wait_quiet();
    high = env.data(x, 8'd1, 16'd0, HighOffset, HighBytes, 0, 1);
    low  = env.data(x, 8'd2, 16'd0, 0, LowBytes, 0, 1);
    if (after_gap) below = env.data(x, 8'd1, 16'd2, BelowOffset, BelowBytes, 0, 0);
    else below = env.data(x, 8'd1, 16'd1, 0, BelowBytes, 0, 0, 1, 0);
    rejected = env.data(x, 8'd2, 16'd1, LowBytes, length, 0, 0);
    rejected.crc_good = !crc_bad;

    TestLib::expect_frame(env, high, REF_ACCEPT, {what, ": sequence 1, first frame"});
    TestLib::expect_frame(env, low, REF_ACCEPT, {what, ": sequence 2, first frame"});
    TestLib::expect_frame(env, below, REF_ACCEPT, {what, ": sequence 1, frame below its first"});
    env.wait_quiet();
    OrderTests::expect_held(env, high, {what, ": sequence 1, first frame"});
    OrderTests::expect_held(env, low, {what, ": sequence 2, first frame"});
    void'(ref_dpi_expected_byte(
        OrderTests::host_address(x, BelowOffset), expected, tolerated, value, exch
    ));
    env.check(expected == 1 && value == int'(below.payload[0]), $sformatf(
              "%s: stimulus: the model places sequence 1's frame at offset %0d %0d times",
              what,
              BelowOffset,
              expected
              ));

    TestLib::expect_frame(env, rejected, reason, {what, ": sequence 2, rejected frame"});
    env.wait_quiet();

    // a byte of the range that nothing accepted is tolerated only for a cut-through frame
    void'(ref_dpi_expected_byte(
        OrderTests::host_address(x, LowBytes), expected, tolerated, value, exch
    ));
    env.check(expected == 0 && tolerated != 0, $sformatf(
              "%s: stimulus: the model does not write the rejected frame as it arrives", what));

    foreach (below.payload[k]) begin
      longint at = OrderTests::host_address(x, BelowOffset + k);
      if (tb_mem_host_read(at) != int'(below.payload[k])) wrong++;
      if (tb_mem_writes(at) != 1) rewritten++;
    end
    $display(
        "RESULT %s: %0d of sequence 1's %0d bytes at offset %0d changed, %0d written more than once",
        what, wrong, BelowBytes, BelowOffset, rewritten);
    env.check(wrong == 0 && rewritten == 0, $sformatf(
              "%s: %0d of the %0d bytes that sequence 1 placed at offset %0d, below its first frame at %0d, changed and %0d were written more than once",
              what,
              wrong,
              BelowBytes,
              BelowOffset,
              HighOffset,
              rewritten
              ));
    env.close_exchange(x);
    env.wait_quiet();
  endtask

  // ---- top_fence_below_first ------------------------------------------------------------------
  static task fence_below_first(Env env);
    Login l;
    env.start();
    env.install(1, 24'h3F0B01, env.param(.rx_size(2112), .per_exch(2), .edtov(LongTov)), l);
    below_case(env, l, 16'h4B00, 1'b0, 2116, 1'b0, `CFX_DROP_OVERSIZE,
               "frame with no relative offset, then a 2,116-byte frame longer than RX_SIZE");
    below_case(env, l, 16'h4B02, 1'b0, 1024, 1'b1, `CFX_DROP_CRC,
               "frame with no relative offset, then a 1,024-byte frame with a bad CRC");
    below_case(env, l, 16'h4B04, 1'b1, 2116, 1'b0, `CFX_DROP_OVERSIZE,
               "frame after a SEQ_CNT gap, then a 2,116-byte frame longer than RX_SIZE");
    below_case(env, l, 16'h4B06, 1'b1, 1024, 1'b1, `CFX_DROP_CRC,
               "frame after a SEQ_CNT gap, then a 1,024-byte frame with a bad CRC");
    env.check_counters();
  endtask

  // ---- Dispatch -----------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "order_latency_held_three": latency_held_three(env);
      "fence_below_first": fence_below_first(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
