// ============================================================================
// cfx_tb_tests_seqcnt.svh : exchange next SEQ_CNT tests
// ============================================================================

class SeqcntTests;
  // ---- Refused sequence behind a charged one -----------------------------------------------
  // The login has room for one sequence, held by A, so X's sequence 2 is
  // refused at SEQ_CNT 1. Sequence 3 then runs from 2 to 4 and is ended by a
  // later frame of the refused sequence at 2, behind the next SEQ_CNT 5. The
  // refused sequence ends at 3, so a new sequence at 4 is stale and one at 5
  // opens with no gap.
  static task charge_case(Env env, Login l, bit [15:0] ox_id, int policy);
    Xchg a;
    Xchg x;
    bit deliver = policy == POLICY_PROCESS;
    int behind = deliver ? 0 : `CFX_DROP_DISCARD;
    string name = deliver ? "Process" : "Discard Sequence";
    TestLib::open_posted(env, l, ox_id, POLICY_PROCESS, 65536, a);
    TestLib::open_posted(env, l, ox_id + 16'd1, policy, 65536, x);
    env.wait_quiet(20000);

    TestLib::expect_frame(env, SeqTests::frame(env, a, 2, 1, 0, 64, 0, 1), 0,
                          {name, ", A opens its sequence"});
    TestLib::expect_frame(env, SeqTests::frame(env, x, 2, 1, 0, 64, 0, 1), `CFX_DROP_LIMIT,
                          {name, ", sequence 2 at the login's limit"});
    TestLib::expect_frame(env, SeqTests::frame(env, a, 2, 2, 64, 64, 1, 0), 0,
                          {name, ", A ends its sequence"});
    for (int i = 0; i < 3; i++)
      TestLib::expect_frame(env, SeqTests::frame(env, x, 3, 2 + i, 64 * i, 64, 0, i == 0), 0,
                            $sformatf("%s, sequence 3 SEQ_CNT %0d", name, 2 + i));
    TestLib::expect_frame(env, SeqTests::frame(env, x, 2, 2, 192, 64, 0, 0), behind,
                          {name, ", refused sequence at SEQ_CNT 2 ends sequence 3"});
    TestLib::expect_frame(env, SeqTests::frame(env, x, 2, 3, 256, 64, 1, 0), behind,
                          {name, ", refused sequence ends at SEQ_CNT 3"});
    TestLib::expect_frame(env, SeqTests::frame(env, x, 4, 4, 320, 64, 1, 1), `CFX_DROP_STALE,
                          {name, ", new sequence at SEQ_CNT 4"});
    TestLib::expect_frame(env, SeqTests::frame(env, x, 4, 5, 320, 64, 1, 1), 0,
                          {name, ", new sequence at SEQ_CNT 5"});
    env.wait_quiet(20000);
    env.check(SeqTests::count(env, `CFX_CPL_LOSS, x.rx_id, 4) == 0,
              {name, ", a gap reported before SEQ_CNT 5"});
    env.close_exchange(a);
    env.close_exchange(x);
    env.wait_quiet(20000);
  endtask

  static task charge_stale(Env env);
    Login l;
    env.start();
    env.install(1, 24'h3F0901, env.param(.concurrent(1), .ci(1), .edtov(30000)), l);
    charge_case(env, l, 16'h4900, POLICY_PROCESS);
    charge_case(env, l, 16'h4910, POLICY_DISCARD_SEQ);
    env.check_counters();
  endtask

  // ---- Dispatch -----------------------------------------------------------------------------
  static task run(Env env, string name, output bit found);
    found = 1'b1;
    case (name)
      "seqcnt_charge_stale": charge_stale(env);
      default: found = 1'b0;
    endcase
  endtask
endclass
