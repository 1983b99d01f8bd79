// ============================================================================
// cfx_tb_tests_heldshort.svh : latency of short frames held for their CRC
// ============================================================================

class HeldShortTests;
  localparam int LatencyTarget = 40;
  localparam int SizeMin = 64;
  localparam int SizeMax = 960;
  localparam int SizeStep = 64;
  localparam int RunFrames = 3;
  localparam int Settings = 2;

  // Write-response settings, fixed or drawn
  static int response_min[Settings] = '{4, 4};
  static int response_max[Settings] = '{4, 128};

  // ---- Held frames of one size ---------------------------------------------------------------
  // Sends one frame alone, then a run of frames, and takes each held frame's
  // figure from the AXI model. A frame that was never timed is an error.
  static task size_case(Env env, Xchg x, int size, ref longint worst, ref int frames_timed,
                        ref int misses);
    Frame frames[$];
    int   counts[2] = '{1, RunFrames};
    foreach (counts[c]) begin
      int count = counts[c];
      env.send_sequence(x, count * size, size, frames);
      env.wait_quiet();
      foreach (frames[i]) begin
        Frame   f = frames[i];
        longint latency;
        if (f.cut_through != 0) continue;
        if (!env.mem.latency_of_addr.exists(f.last_byte_addr)) begin
          env.error($sformatf("%0d-byte held frame %0d of %0d: last byte never written",
                              size, i + 1, frames.size()));
          continue;
        end
        latency = env.mem.latency_of_addr[f.last_byte_addr];
        frames_timed++;
        if (latency > worst) worst = latency;
        if (latency > LatencyTarget) misses++;
      end
    end
  endtask

  // ---- top_latency_held_short ----------------------------------------------------------------
  static task latency_held_short(Env env);
    Login random;
    Xchg  y;
    env.start();
    env.install(2, 24'h1B1B02, env.param(.random(1)), random);
    for (int setting = 0; setting < Settings; setting++) begin
      env.mem.b_latency_min = response_min[setting];
      env.mem.b_latency_max = response_max[setting];
      TestLib::open_posted(env, random, 16'h1500 + 16'(setting), POLICY_PROCESS, 1 << 20, y, 15);
      TbStats::clear_latency();
      env.mem.latency_of_addr.delete();
      for (int size = SizeMin; size <= SizeMax; size += SizeStep) begin
        longint worst = 0;
        int     timed = 0;
        int     misses = 0;
        size_case(env, y, size, worst, timed, misses);
        $display("RESULT latency_held_short: %0d-byte held frames, write responses after %0d to %0d cycles: %0d timed, at most %0d cycles",
                 size, response_min[setting], response_max[setting], timed, worst);
        env.check(timed > 0, $sformatf("%0d-byte frames: no held frame was measured", size));
        env.check(misses == 0, $sformatf(
                  "%0d-byte held frames, write responses after %0d to %0d cycles: %0d miss, latency up to %0d cycles from last beat to last W beat, target %0d",
                  size, response_min[setting], response_max[setting], misses, worst, LatencyTarget));
      end
    end
    env.check_counters();
  endtask

  // ---- Dispatch -----------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "latency_held_short": latency_held_short(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
