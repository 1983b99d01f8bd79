// ============================================================================
// cfx_tb_tests_fence.svh : rejected cut-through frames over accepted bytes
// ============================================================================

class FenceTests;
  // ---- Rejected frame after another sequence's accepted bytes -------------------------------
  // Sequence 1 writes 2,112 bytes at 0 and stays open. Sequence 2 places 512
  // bytes at 2,196 and is delivered. The next frame of sequence 1 comes at its
  // expected offset 2,112 and is rejected, so none of sequence 2's bytes may
  // change (Interface Specification, section 10.2).
  static task reject_case(Env env, Login l, bit [15:0] ox_id, int buffer, int length, bit crc_bad,
                          int reason, string what);
    Xchg  x;
    Frame first;
    Frame other;
    Frame rejected;
    int   wrong = 0;
    int   rewritten = 0;
    TestLib::open_posted(env, l, ox_id, POLICY_PROCESS, buffer, x);
    env.wait_quiet(20000);
    first = SeqTests::frame(env, x, 1, 0, 0, 2112, 0, 1);
    other = SeqTests::frame(env, x, 2, 0, 2196, 512, 1, 1);
    rejected = SeqTests::frame(env, x, 1, 1, 2112, length, 1, 0);
    rejected.crc_good = !crc_bad;
    TestLib::expect_frame(env, first, 0, {what, ": sequence 1, first frame"});
    TestLib::expect_frame(env, other, 0, {what, ": sequence 2, single frame"});
    env.wait_quiet(20000);
    TestLib::expect_frame(env, rejected, reason, {what, ": sequence 1, rejected frame"});
    env.wait_quiet(20000);
    foreach (other.payload[k]) begin
      longint at = OrderTests::host_address(x, 2196 + k);
      if (tb_mem_host_read(at) != int'(other.payload[k])) wrong++;
      if (tb_mem_writes(at) != 1) rewritten++;
    end
    env.check(wrong == 0 && rewritten == 0, $sformatf(
              "%s: %0d of sequence 2's 512 bytes changed, %0d written more than once", what,
              wrong, rewritten));
    $display("RESULT %s: %0d bytes of sequence 2 changed, %0d written more than once", what,
             wrong, rewritten);
    env.close_exchange(x);
    env.wait_quiet(20000);
  endtask

  static task reject_over_accepted(Env env);
    Login l;
    env.start();
    env.install(1, 24'h3F0A01, env.param(.rx_size(2112), .per_exch(2)), l);
    reject_case(env, l, 16'h4A00, 65536, 2116, 1'b0, `CFX_DROP_OVERSIZE,
                "2,116-byte frame, longer than RX_SIZE");
    reject_case(env, l, 16'h4A02, 2708, 660, 1'b0, `CFX_DROP_OVERSIZE,
                "660-byte frame past the end of a 2,708-byte buffer");
    reject_case(env, l, 16'h4A04, 65536, 660, 1'b1, `CFX_DROP_CRC, "660-byte frame with a bad CRC");
    env.check_counters();
  endtask

  // ---- Dispatch -----------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "fence_reject_over_accepted": reject_over_accepted(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
