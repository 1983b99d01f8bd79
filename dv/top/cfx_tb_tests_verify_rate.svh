// ============================================================================
// cfx_tb_tests_verify_rate.svh : transmit rate with frames of five sizes
// ============================================================================

class VerifyRateTests;
  localparam int Sizes[5] = '{256, 512, 1000, 1024, 2112};
  localparam int ExchangesEach = 4;
  localparam int SequencesEach = 5;
  localparam int SkipFirst = 11;
  localparam int SkipLast = 10;

  // Lengths come from a generator of their own, so a draw does not depend on
  // the simulator's random state or the run's seed.
  static int unsigned draw_state;

  static function int unsigned draw_next();
    draw_state ^= draw_state << 13;
    draw_state ^= draw_state >> 17;
    draw_state ^= draw_state << 5;
    return draw_state;
  endfunction

  static function int draw_range(int low, int high);
    return low + int'(draw_next() % (high - low + 1));
  endfunction

  // Five sequences of 3 to 5 frames on every exchange, round by round, the
  // last frame 128 bytes to one whole segment
  static function void plan(Env env, Xchg x[$], int seed, ref int order[$], ref int lengths[$],
                            ref int frames[$]);
    draw_state = 32'h9E37_79B9 ^ (32'(seed) * 32'h0101_0101);
    order.delete();
    lengths.delete();
    frames.delete();
    for (int s = 0; s < SequencesEach; s++) begin
      foreach (x[i]) begin
        int segment = TxRateTests::segment_of(env, x[i].login);
        int count = draw_range(3, 5);
        order.push_back(i);
        lengths.push_back((count - 1) * segment + draw_range(128, segment));
        frames.push_back(count);
      end
    end
  endfunction

  // Every command is queued before the ring is fetched. The rate is the
  // transfers to the MAC per cycle from the end of the 11th frame to the end
  // of the 10th before the last, and over the middle half of the frames.
  static task rate_phase(Env env, Xchg x[$], int order[$], int lengths[$], int align, string label);
    int tags[$];
    int total = 0;
    int transfers = 0;
    int beats = 0;
    int at[4];
    longint cycle_at[4];
    longint sent_at[4];
    real start_rate;
    real steady_rate;

    foreach (order[c]) begin
      transfers += TxRateTests::transfers_of(env, x[order[c]].login, lengths[c]);
      beats += TxRateTests::read_beats_of(lengths[c], align);
    end
    if (beats > transfers)
      env.error($sformatf(
                "%s: stimulus: %0d read beats for %0d transfers, beyond the AXI read channel",
                label,
                beats,
                transfers
                ));

    env.reg_write(`CFX_REG_CONTROL, 32'h1);
    foreach (order[c]) begin
      int tag;
      TxTests::send_sequence(env, x[order[c]], lengths[c], TxTests::TXF_RO, tag, align);
      tags.push_back(tag);
      total += TxTests::frames_of(env, x[order[c]].login, lengths[c]);
    end
    env.reg_write(`CFX_REG_CONTROL, 32'h3);

    at[0] = TxSink::frames + SkipFirst;
    at[1] = TxSink::frames + total / 4;
    at[2] = TxSink::frames + 3 * total / 4;
    at[3] = TxSink::frames + total - SkipLast;
    for (int p = 0; p < 4; p++) begin
      while (TxSink::frames < at[p]) @(negedge env.ctrl.clk);
      cycle_at[p] = TbStats::cycle;
      sent_at[p]  = TxSink::transfers;
    end
    start_rate  = TxRateTests::ratio(sent_at[3] - sent_at[0], cycle_at[3] - cycle_at[0]);
    steady_rate = TxRateTests::ratio(sent_at[2] - sent_at[1], cycle_at[2] - cycle_at[1]);
    $display(
        "RESULT tx_rate_sizes %s: %0.4f (%0d in %0d cycles), middle half %0.4f (%0d in %0d cycles), %0d frames, %0d read beats for %0d transfers",
        label, start_rate, sent_at[3] - sent_at[0], cycle_at[3] - cycle_at[0], steady_rate,
        sent_at[2] - sent_at[1], cycle_at[2] - cycle_at[1], total, beats, transfers);
    env.check(start_rate >= TxRateTests::RATE_TARGET, $sformatf(
              "%s: transmit rate %0.4f transfers per cycle (%0d in %0d cycles), target 1",
              label,
              start_rate,
              sent_at[3] - sent_at[0],
              cycle_at[3] - cycle_at[0]
              ));
    env.check(steady_rate >= TxRateTests::RATE_TARGET, $sformatf(
              "%s, middle half: transmit rate %0.4f transfers per cycle (%0d in %0d cycles), target 1",
              label,
              steady_rate,
              sent_at[2] - sent_at[1],
              cycle_at[2] - cycle_at[1]
              ));
    foreach (tags[i]) TxTests::expect_result(env, tags[i], TxTests::TX_SENT, label, 4000000);
    env.wait_quiet(4000000);
  endtask

  static task rate_sizes(Env env);
    Login l[5];
    Xchg x[$];
    int order[$];
    int lengths[$];
    int frames[$];
    TxRateTests::rate_setup(env);
    foreach (Sizes[k]) begin
      env.install(1 + k, 24'h3D4001 + 24'(k), env.param(.rx_size(Sizes[k])), l[k]);
      TxRateTests::open_many(env, l[k], 16'h5C00 + 16'(16 * k), ExchangesEach, x);
    end
    TxRateTests::read_latency(env, 128);
    env.mem.b_latency_min = 100;
    env.mem.b_latency_max = 100;
    for (int seed = 1; seed <= 4; seed++) begin
      int counts[3] = '{0, 0, 0};
      plan(env, x, seed, order, lengths, frames);
      foreach (frames[c]) counts[frames[c]-3]++;
      $display("RESULT tx_rate_sizes draw %0d: %0d, %0d and %0d sequences of 3, 4 and 5 frames",
               seed, counts[0], counts[1], counts[2]);
      rate_phase(env, x, order, lengths, 0, $sformatf(
                 "RX_SIZE 256 to 2112, draw %0d, reads at 128 cycles, aligned", seed));
      rate_phase(env, x, order, lengths, 13, $sformatf(
                 "RX_SIZE 256 to 2112, draw %0d, reads at 128 cycles, offset 13", seed));
    end
    TxTests::check_registers(env);
  endtask

  // ---- Dispatch -----------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "tx_rate_sizes": rate_sizes(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
