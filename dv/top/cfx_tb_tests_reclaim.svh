// ============================================================================
// cfx_tb_tests_reclaim.svh : login reclaim tests in traffic
// ============================================================================

class ReclaimTests;
  static bit     go_written;
  static longint go_cycle;

  // Login command that marks the cycle its GO write completed
  static task login_op(Env env, int op, int slot, bit [63:0] p, output int code,
                       output longint done_cycle);
    bit [31:0] status;
    int expected;
    go_written = 1'b0;
    expected   = ref_dpi_login_command(op, slot, 0, p);
    env.reg_write(`CFX_REG_LOGIN_S_ID, 32'h0);
    env.reg_write(`CFX_REG_LOGIN_PARAM_LO, p[31:0]);
    env.reg_write(`CFX_REG_LOGIN_PARAM_HI, p[63:32]);
    env.reg_write(`CFX_REG_LOGIN_CMD, (32'h1 << `CFX_LOGIN_CMD_GO) | (32'(slot) << 16) | 32'(op));
    go_written = 1'b1;
    go_cycle   = TbStats::cycle;
    forever begin
      env.reg_read(`CFX_REG_LOGIN_STATUS, status);
      if (!status[`CFX_LOGIN_STATUS_BUSY] && status[`CFX_LOGIN_STATUS_DONE]) break;
      if (TbStats::cycle - go_cycle > 50000)
        env.fatal($sformatf("login command %0d on slot %0d never done", op, slot));
    end
    done_cycle = TbStats::cycle;
    code = int'(status[`CFX_LOGIN_STATUS_ERROR]);
    env.check(code == expected, $sformatf(
              "login command %0d slot %0d: error %0d, expected %0d", op, slot, code, expected));
  endtask

  static task wait_consumed(Env env);
    bit [31:0] consumer;
    do begin
      repeat (16) @(negedge env.ctrl.clk);
      env.reg_read(`CFX_REG_CMD_CONSUMER, consumer);
    end while (int'(consumer) != env.host.cmd_producer);
  endtask

  // A login removed or logged in again with exchanges open. Its frames are in
  // the pipeline, an ABTS and a host abort wait for write responses, and host
  // commands for its exchanges wait in the command ring.
  static task mid_traffic(Env env, bit relogin);
    WideTest helper = new(env);
    Login a;
    Login b;
    Login fresh;
    Xchg ax[12];
    Xchg bx[4];
    Xchg nx[$];
    Xchg one;
    Frame rest[12][$];
    Frame frames[$];
    Frame stalled;
    Frame probes[$];
    Frame f;
    int queued_tags[$];
    int rx_ids[$];
    int result;
    int code;
    int mark;
    longint done_cycle;
    longint pages[$];
    longint none[$];

    env.reclaim_built = 1;
    env.start(.cmd_log2(8), .cpl_log2(12), .uns_log2(8));
    env.mem.b_latency_min = 20;
    env.mem.b_latency_max = 60;
    env.install(5, 24'h7A0005, env.param(), a);
    env.install(6, 24'h7A0006, env.param(.ci(1)), b);
    for (int i = 0; i < 12; i++) begin
      if (i < 8) TestLib::open_posted(env, a, 16'h0700 + 16'(i), i % 3, 65536, ax[i]);
      else env.open_exchange(a, 16'h0700 + 16'(i), i % 3, ax[i]);
    end
    for (int i = 0; i < 4; i++)
      TestLib::open_posted(env, b, 16'h0780 + 16'(i), POLICY_PROCESS, 65536, bx[i]);

    // sequences delivered on four exchanges, left open on the others
    for (int i = 0; i < 12; i++) begin
      env.send_sequence(ax[i], 4 * 512, 512, frames, 1, 1, 0);
      if (i < 4) begin
        TestLib::send_all(env, frames);
      end else begin
        env.send(frames[0]);
        env.send(frames[1]);
        rest[i].push_back(frames[2]);
        rest[i].push_back(frames[3]);
      end
    end
    foreach (bx[i]) env.send_sequence(bx[i], 3 * 1024, 1024, frames);
    env.wait_quiet();

    // host abort and ABTS whose ABORTED waits for slow write responses
    env.mem.b_latency_min = 1500;
    env.mem.b_latency_max = 1500;
    env.send_sequence(ax[0], 4 * 1024, 1024, frames);
    TestLib::wait_all(env, frames);
    repeat (100) @(negedge env.ctrl.clk);
    env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, ax[0], result, 0);
    env.send_sequence(ax[1], 4 * 1024, 1024, frames);
    env.send(TestLib::abts(env, ax[1]));
    wait_consumed(env);
    repeat (300) @(negedge env.ctrl.clk);

    // commands for its exchanges wait in the ring
    env.reg_write(`CFX_REG_CONTROL, 32'h1);
    env.host.alloc_pages(1, 12, pages);
    queued_tags.push_back(env.tag_next);
    env.host.submit(`CFX_CMD_POST_BUFFER, ax[8].rx_id, env.tag_next++, 4096, 12, 0, 700, pages, 0,
                    0, -1, 1);
    queued_tags.push_back(env.tag_next);
    env.host.submit(`CFX_CMD_CLOSE_EXCHANGE, ax[9].rx_id, env.tag_next++, 0, 0, 0, 0, none, 0, 0,
                    -1, 1);
    queued_tags.push_back(env.tag_next);
    env.host.submit(`CFX_CMD_ABORT_EXCHANGE, ax[10].rx_id, env.tag_next++, 0, 0, 0, 0, none, 0, 0,
                    -1, 1);
    queued_tags.push_back(env.tag_next);
    env.host.submit(`CFX_CMD_POST_BUFFER, ax[2].rx_id, env.tag_next++, 4096, 12, 0, 701, pages, 0,
                    0, -1, 1);

    // frames in the pipeline: the rest of a sequence, an ABTS, and a frame
    // whose end pass comes after the command
    env.send(rest[5][0]);
    env.send(TestLib::abts(env, ax[11]));
    stalled = rest[6][0];
    stalled.stall_after = 4;
    env.send(stalled);
    while (!stalled.stalled) @(negedge env.ctrl.clk);
    repeat (200) @(negedge env.ctrl.clk);

    foreach (ax[i]) rx_ids.push_back(ax[i].rx_id);
    mark = helper.completion_mark();
    fork
      login_op(env, relogin ? `CFX_LOGIN_OP_RELOGIN : `CFX_LOGIN_OP_REMOVE, 5, 0, code, done_cycle);
      begin
        while (!go_written) @(negedge env.ctrl.clk);
        repeat (4) @(negedge env.ctrl.clk);
        stalled.resume = 1'b1;
        env.mem.b_latency_min = 20;
        env.mem.b_latency_max = 60;

        // the new generation opens exchanges during the pass, one on an old OX_ID
        if (relogin) begin
          for (int i = 0; i < 4; i++) begin
            one = new(a, i == 0 ? 16'h0704 : 16'h0740 + 16'(i), POLICY_PROCESS);
            f   = env.command_frame(a, one.ox_id, POLICY_PROCESS);
            env.send(f);
            nx.push_back(one);
            probes.push_back(f);
          end
        end
        foreach (bx[i]) env.send_sequence(bx[i], 2 * 2048, 2048, frames);
      end
    join
    env.wait_done(stalled);
    env.expect_drop(stalled, 3, "frame of the old login in its window at the command");
    helper.wait_terminated(mark, rx_ids, relogin ? "re-login" : "remove");
    $display("RESULT reclaim %s: DONE read %0d cycles after GO, 12 exchanges open",
             relogin ? "re-login" : "remove", done_cycle - go_cycle);

    // frames of the old login after DONE
    f = env.data(ax[5], ax[5].next_seq_id, 16'h0, 0, 64, 1, 1);
    env.send_wait(f);
    env.wait_modeled(f);
    env.expect_drop(f, 3, "frame of the old login by RX_ID");
    f = TestLib::abts(env, ax[7]);
    env.send_wait(f);
    env.expect_drop(f, 3, "ABTS of the old login by RX_ID");
    f = env.data(ax[4], ax[4].next_seq_id, 16'h0, 0, 64, 1, 1);
    env.send_wait(f);
    env.expect_drop(f, 3, "frame of the old login by RX_ID, exchange with a sequence open");
    if (!relogin) begin
      f = env.command_frame(a, 16'h07F0, POLICY_PROCESS);
      env.send_wait(f);
      env.expect_drop(f, 3, "command of the removed S_ID");
    end

    // commands that waited in the ring run after the pass
    env.host.model_deferred();
    env.reg_write(`CFX_REG_CONTROL, 32'h3);
    foreach (queued_tags[i]) env.wait_command(queued_tags[i], result);

    // a login in the same slot opens exchanges normally
    if (!relogin) begin
      env.install(5, a.s_id, env.param(), fresh);
      for (int i = 0; i < 4; i++) begin
        env.open_exchange(fresh, i == 0 ? 16'h0704 : 16'h0740 + 16'(i), POLICY_PROCESS, one);
        nx.push_back(one);
      end
    end else begin
      foreach (nx[i]) begin
        nx[i].exch = probes[i].exch;
        nx[i].next_seq_id = 8'h01;
        env.check(probes[i].drop == 0 && probes[i].opened != 0, $sformatf(
                  "command OX_ID %04h of the new generation not opened by the model", nx[i].ox_id));
        if (nx[i].exch >= 0) env.wait_bound(nx[i]);
      end
    end
    foreach (nx[i]) begin
      if (nx[i].exch < 0) continue;
      env.post_buffer(nx[i], 65536, result);
      env.send_sequence(nx[i], 3 * 1024, 1024, frames);
    end
    env.wait_quiet();

    foreach (ax[i]) if (i != 9) env.close_exchange(ax[i]);
    foreach (bx[i]) env.close_exchange(bx[i]);
    foreach (nx[i]) if (nx[i].exch >= 0) env.close_exchange(nx[i]);
    env.wait_quiet();
    env.check_counters();
    TestLib::wait_idle_check(env, "after a reclaim pass");
  endtask

  // A frame of a removed login held in its window until the reclaim pass has
  // terminated its exchange
  static task reclaim_window(Env env);
    WideTest helper = new(env);
    Login a;
    Xchg x;
    Frame frames[$];
    Frame stalled;
    int rx_ids[$];
    int code;
    int mark;
    longint done_cycle;

    env.reclaim_built = 1;
    env.start();
    env.install(5, 24'h7B0005, env.param(), a);
    TestLib::open_posted(env, a, 16'h0900, POLICY_PROCESS, 65536, x);
    env.send_sequence(x, 4 * 1024, 1024, frames, 1, 1, 0);
    env.send(frames[0]);
    stalled = frames[1];
    stalled.stall_after = 4;
    env.send(stalled);
    while (!stalled.stalled) @(negedge env.ctrl.clk);
    repeat (200) @(negedge env.ctrl.clk);

    // the pass ends while the frame is between its header and end passes
    rx_ids.push_back(x.rx_id);
    mark = helper.completion_mark();
    login_op(env, `CFX_LOGIN_OP_REMOVE, 5, 0, code, done_cycle);
    repeat (100) @(negedge env.ctrl.clk);
    stalled.resume = 1'b1;
    env.wait_done(stalled);
    env.wait_modeled(stalled);
    env.expect_drop(stalled, `CFX_DROP_NO_LOGIN,
                    "frame of the removed login in its window at the termination");
    helper.wait_terminated(mark, rx_ids, "remove");
    $display("RESULT reclaim window: DONE read %0d cycles after GO", done_cycle - go_cycle);

    env.wait_quiet();
    env.check_counters();
    TestLib::wait_idle_check(env, "after a reclaim pass");
  endtask

  static task reclaim_remove(Env env);
    mid_traffic(env, 1'b0);
  endtask

  static task reclaim_relogin(Env env);
    mid_traffic(env, 1'b1);
  endtask
endclass

// ---- Dispatch of the tests of this file and of the wide test --------------------
class ExtraTests;
  static task run(Env env, string name, output bit found);
    WideTest wide;
    found = 1'b1;
    case (name)
      "wide": begin
        wide = new(env);
        wide.run();
      end
      "wide_reclaim": begin
        wide = new(env);
        wide.reclaim = 1'b1;
        wide.run();
      end
      "reclaim_remove": ReclaimTests::reclaim_remove(env);
      "reclaim_relogin": ReclaimTests::reclaim_relogin(env);
      "reclaim_window": ReclaimTests::reclaim_window(env);
      "wide_c1_abts_discarding": WideCases::c1_abts_discarding(env);
      "wide_c2_aborted_highest": WideCases::c2_aborted_highest(env);
      "wide_c3_gap_before_limit": WideCases::c3_gap_before_limit(env);
      "wide_c4_gap_after_discard": WideCases::c4_gap_after_discard(env);
      "wide_c5_write_error_held": WideCases::c5_write_error_held(env);
      "wide_c6_refused_copy": WideCases::c6_refused_copy(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
