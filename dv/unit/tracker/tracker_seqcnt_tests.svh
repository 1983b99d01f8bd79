// ============================================================================
// tracker_seqcnt_tests.svh : exchange next SEQ_CNT against received frames
// ============================================================================

// ---- Helpers -----------------------------------------------------------------------------
function automatic void seqcnt_post(int esb);
  host_op(`CFX_CMD_POST_BUFFER, esb, 32'h5C00 + esb, make_bufd(1 << 20));
endfunction

task automatic seqcnt_posted(int esb);
  seqcnt_post(esb);
  wait_idle();
  void'(expect_event(`CFX_CPL_COMMAND_DONE));
endtask

// One frame dropped with the given reason and no entry.
task automatic seqcnt_dropped(frame_t f, int reason);
  int n;
  n = send(f);
  wait_idle();
  expect_frame(n, `CFX_DEST_DROP);
  expect_verdict(n, 1'b0);
  expect_outcome(reason);
endtask

// Frame accepted and written at the given offset, no entry.
task automatic seqcnt_written(frame_t f, int esb, int offset);
  int n;
  n = send(f);
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, offset);
  expect_verdict(n, 1'b1, 64);
  expect_outcome(0);
endtask

// A transmit start answered with the given SEQ_ID and SEQ_CNT, and its end
// after one frame.
task automatic seqcnt_send_one(int esb, bit [15:0] ox_id, bit [31:0] tag, int seq_id, int seq_cnt,
                               int concurrent);
  tx_start(esb, tag);
  wait_idle();
  expect_answer(1'b1, seq_id, seq_cnt, ANY, ANY, 2112, concurrent);
  tx_end(esb, tag, 0, 0, seq_id, seq_cnt, seq_cnt, 10, ox_id);
  wait_idle();
  expect_done(esb, tag, 0, seq_id, seq_cnt, seq_cnt, 10, ox_id, F_SEQ_ID_VALID);
endtask

// ---- Refused sequence that opens after a transmit end --------------------------------------
// The login has room for one sequence. X's sequence 1 is refused at SEQ_CNT
// 1, X sends SEQ_CNTs 2 to 4, and the refused sequence then opens with its
// later frames 2 and 3, behind the next SEQ_CNT 5 that the transmit end set.
// Its end leaves the value at 5, so a new sequence at 4 is stale.
task automatic test_seqcnt_tx_end_refused(int policy);
  int esb_a;
  int esb_x;
  int n[2];
  bit delivered;
  delivered = policy == `CFX_POLICY_PROCESS;
  begin_test($sformatf("next SEQ_CNT, refused sequence after a transmit end, policy %0d", policy));
  install_login(SLOT_A, SID_A, make_param(2112, 1, 2, 7, 1'b0, 1'b1));
  open_exchange(esb_a, 16'h3E00, `CFX_POLICY_PROCESS);
  open_tx_exchange(esb_x, 16'h3F00, 1'b1, policy);
  seqcnt_posted(esb_x);

  // A holds the login's one sequence, so X's sequence 1 is refused
  seqcnt_written(seq_frame(SID_A, 16'h3E00, esb_a, 8'd2, 1, 0, 1, 0), esb_a, 0);
  n[0] = send(seq_frame(SID_A, 16'h3F00, esb_x, 8'd1, 1, 0, 1, 0));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DROP);
  expect_verdict(n[0], 1'b0);
  void'(expect_event(`CFX_CPL_LIMIT, ANY, 1, 1, 1, ANY, 0, 0, esb_x));
  expect_outcome(`CFX_DROP_LIMIT);

  // three frames sent, SEQ_CNT 2 to 4
  tx_start(esb_x, 32'hF001);
  wait_idle();
  expect_answer(1'b1, 1, 2, ANY, ANY, 2112, 1);
  tx_end(esb_x, 32'hF001, 0, 0, 1, 2, 4, 3 * 2112 - 100, 16'h3F00);
  wait_idle();
  expect_done(esb_x, 32'hF001, 0, 1, 2, 4, 3 * 2112 - 100, 16'h3F00, F_SEQ_ID_VALID);

  // A ends, and the refused sequence opens with its later frames
  n[0] = send(seq_frame(SID_A, 16'h3E00, esb_a, 8'd2, 2, 1, 0, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, ANY, esb_a, 64);
  expect_verdict(n[0], 1'b1, 64);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 1, 2, 128, F_LOSS, 0, esb_a));
  expect_outcome(0);
  for (int i = 0; i < 2; i++) begin
    n[i] = send(seq_frame(SID_A, 16'h3F00, esb_x, 8'd1, 2 + i, i, 0, i == 1));
    wait_idle();
    if (delivered) begin
      expect_frame(n[i], `CFX_DEST_DATA, ANY, esb_x, 64 * i);
      expect_verdict(n[i], 1'b1, 64);
      if (i == 1)
        void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 1, 5, 3, 128, F_LOSS, F_LOSS, esb_x));
      expect_outcome(0);
    end else begin
      expect_frame(n[i], `CFX_DEST_DROP);
      expect_verdict(n[i], 1'b0);
      if (i == 1)
        void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 1, ANY, ANY, ANY, 0, 0, esb_x));
      expect_outcome(`CFX_DROP_DISCARD);
    end
  end

  // behind the next SEQ_CNT with no sequence open
  seqcnt_dropped(seq_frame(SID_A, 16'h3F00, esb_x, 8'd2, 4, 2, 1, 1), `CFX_DROP_STALE);
  seqcnt_send_one(esb_x, 16'h3F00, 32'hF002, 2, 5, 1);
  close_exchange(esb_x);
  close_exchange(esb_a);
  expect_tx_quiet();
  end_test();
endtask

// ---- Refused sequence that opens behind a charged one ----------------------------------------
// X's sequence 2 is refused at SEQ_CNT 1. Sequence 3 runs from 2 to 4 and is
// ended by a later frame of the refused sequence at SEQ_CNT 2, which is
// behind the next SEQ_CNT 5. The refused sequence ends at 3 and the value
// stays at 5.
task automatic test_seqcnt_charge_refused(int policy);
  int esb_a;
  int esb_x;
  int n;
  bit delivered;
  delivered = policy == `CFX_POLICY_PROCESS;
  begin_test($sformatf("next SEQ_CNT, refused sequence behind a charged one, policy %0d", policy));
  install_login(SLOT_A, SID_A, make_param(2112, 1, 2, 7, 1'b0, 1'b1));
  open_exchange(esb_a, 16'h3E10, `CFX_POLICY_PROCESS);
  open_exchange(esb_x, 16'h3F10, policy);

  seqcnt_written(seq_frame(SID_A, 16'h3E10, esb_a, 8'd2, 1, 0, 1, 0), esb_a, 0);
  n = send(seq_frame(SID_A, 16'h3F10, esb_x, 8'd2, 1, 0, 1, 0));
  wait_idle();
  expect_frame(n, `CFX_DEST_DROP);
  expect_verdict(n, 1'b0);
  void'(expect_event(`CFX_CPL_LIMIT, ANY, 2, 1, 1, ANY, 0, 0, esb_x));
  expect_outcome(`CFX_DROP_LIMIT);
  n = send(seq_frame(SID_A, 16'h3E10, esb_a, 8'd2, 2, 1, 0, 1));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb_a, 64);
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 1, 2, 128, F_LOSS, 0, esb_a));
  expect_outcome(0);

  // sequence 3 holds the next SEQ_CNT at 5
  for (int i = 0; i < 3; i++)
    seqcnt_written(seq_frame(SID_A, 16'h3F10, esb_x, 8'd3, 2 + i, i, i == 0, 0), esb_x, 64 * i);

  // the refused sequence ends it with an empty loss and opens behind it
  n = send(seq_frame(SID_A, 16'h3F10, esb_x, 8'd2, 2, 3, 0, 0));
  wait_idle();
  expect_frame(n, delivered ? `CFX_DEST_DATA : `CFX_DEST_DROP, ANY, esb_x, 192);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, 3, 5, 4, ANY, 0, 0, esb_x));
  if (delivered)
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 2, 4, 192, F_LOSS, F_LOSS, esb_x));
  else void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 3, ANY, ANY, ANY, 0, 0, esb_x));
  expect_verdict(n, delivered);
  expect_outcome(delivered ? 0 : `CFX_DROP_DISCARD);
  n = send(seq_frame(SID_A, 16'h3F10, esb_x, 8'd2, 3, 4, 0, 1));
  wait_idle();
  if (delivered) begin
    expect_frame(n, `CFX_DEST_DATA, ANY, esb_x, 256);
    expect_verdict(n, 1'b1, 64);
    // a parked sequence keeps no first SEQ_CNT of its own
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, ANY, 3, 128, F_LOSS, F_LOSS, esb_x));
    expect_outcome(0);
  end else begin
    expect_frame(n, `CFX_DEST_DROP);
    expect_verdict(n, 1'b0);
    void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 2, ANY, ANY, ANY, 0, 0, esb_x));
    expect_outcome(`CFX_DROP_DISCARD);
  end

  // 4 is stale, and 5 opens with no gap
  seqcnt_dropped(seq_frame(SID_A, 16'h3F10, esb_x, 8'd4, 4, 5, 1, 1), `CFX_DROP_STALE);
  n = send(seq_frame(SID_A, 16'h3F10, esb_x, 8'd4, 5, 5, 1, 1));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb_x, 320);
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 4, 5, 5, 64, F_LOSS, 0, esb_x));
  expect_outcome(0);
  close_exchange(esb_x);
  close_exchange(esb_a);
  end_test();
endtask

// ---- Transmit end while a received sequence is open ----------------------------------------
// The peer opens sequence 2 at SEQ_CNT 1 while the port sends SEQ_CNTs 1
// to 12. Sequence 2 goes on at 8, behind the next SEQ_CNT 13, and then
// passes it at 20 and ends at 21.
task automatic test_seqcnt_tx_end_open();
  int esb;
  int n[3];
  bit [`CFX_PLOP_W-1:0] p;
  begin_test("next SEQ_CNT, received sequence passes a transmit end");
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1));
  open_tx_exchange(esb, 16'h3F20, 1'b1);
  seqcnt_posted(esb);
  tx_start(esb, 32'hF101);
  wait_idle();
  expect_answer(1'b1, 1, 1);
  seqcnt_written(seq_frame(SID_A, 16'h3F20, esb, 8'd2, 1, 0, 1, 0), esb, 0);
  tx_end(esb, 32'hF101, 0, 0, 1, 1, 12, 3000, 16'h3F20);
  wait_idle();
  expect_done(esb, 32'hF101, 0, 1, 1, 12, 3000, 16'h3F20, F_SEQ_ID_VALID);

  n[0] = send(seq_frame(SID_A, 16'h3F20, esb, 8'd2, 8, 1, 0, 0));
  n[1] = send(seq_frame(SID_A, 16'h3F20, esb, 8'd2, 20, 2, 0, 0));
  n[2] = send(seq_frame(SID_A, 16'h3F20, esb, 8'd2, 21, 3, 0, 1));
  wait_idle();
  void'(expect_loss_entry(2, 2, 7));
  void'(expect_loss_entry(2, 9, 19));
  void'(take_plop(`CFX_PL_EVENT, `CFX_CPL_SEQ_DELIVERED));
  for (int i = 0; i < 3; i++) begin
    void'(take_plop(`CFX_PL_FRAME, ANY, n[i]));
    p = take_plop(`CFX_PL_VERDICT, ANY, n[i]);
    if (!p[`CFX_PLOP_WRITE]) fail($sformatf("frame %0d of sequence 2 not written", i));
    expect_outcome(0);
  end
  expect_quiet();
  seqcnt_dropped(seq_frame(SID_A, 16'h3F20, esb, 8'd3, 21, 4, 1, 1), `CFX_DROP_STALE);
  seqcnt_send_one(esb, 16'h3F20, 32'hF102, 2, 22, 255);
  close_exchange(esb);
  expect_tx_quiet();
  end_test();
endtask

// ---- Timeout after a chain of gaps ---------------------------------------------------------
// Gaps carry sequence 2 from 1 to 40001, more than half the counter range,
// and it times out there. The next SEQ_CNT follows it to 40002.
task automatic test_seqcnt_timeout_chain();
  int esb;
  int ssb;
  int n[3];
  bit [`CFX_PLOP_W-1:0] p;
  begin_test("next SEQ_CNT, timeout after a chain of gaps");
  manual_time = 1'b1;
  manual_now  = 16'(T_OPEN);
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1, E_D_TOV));
  open_exchange(esb, 16'h3F30, `CFX_POLICY_PROCESS);
  expect_map(1'b1, esb, SLOT_A);
  n[0] = send(seq_frame(SID_A, 16'h3F30, esb, 8'd2, 1, 0, 1, 0));
  n[1] = send(seq_frame(SID_A, 16'h3F30, esb, 8'd2, 20001, 1, 0, 0));
  n[2] = send(seq_frame(SID_A, 16'h3F30, esb, 8'd2, 40001, 2, 0, 0));
  wait_idle();
  void'(expect_loss_entry(2, 2, 20000));
  void'(expect_loss_entry(2, 20002, 40000));
  for (int i = 0; i < 3; i++) begin
    void'(take_plop(`CFX_PL_FRAME, ANY, n[i]));
    p = take_plop(`CFX_PL_VERDICT, ANY, n[i]);
    if (!p[`CFX_PLOP_WRITE]) fail($sformatf("frame %0d of the gap chain not written", i));
    expect_outcome(0);
  end
  expect_quiet();
  ssb = expect_wheel(1'b1, ANY, SLOT_OPEN);

  manual_now = 16'(T_OPEN + E_D_TOV + 1);
  send_check(ssb, SLOT_OPEN);
  wait_idle();
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_TIMEOUT, 2, 40002, 40002, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 1, 40001, 192, F_LOSS, F_LOSS, esb));
  void'(expect_wheel(1'b0, ssb, SLOT_OPEN));

  n[0] = send(seq_frame(SID_A, 16'h3F30, esb, 8'd3, 40002, 3, 1, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, ANY, esb, 192);
  expect_verdict(n[0], 1'b1, 64);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 40002, 40002, 64, F_LOSS, 0, esb));
  expect_outcome(0);
  close_exchange(esb);
  expect_map(1'b0, esb, SLOT_A);
  timer_end();
endtask

// ---- New sequence after a chain of gaps --------------------------------------------------
// Gaps carry sequence 2 from 1 to 40001 while it stays open, so the next
// SEQ_CNT is 40002. A flagged frame of sequence 3 at 40002 ends sequence 2
// with an empty loss and opens.
task automatic test_seqcnt_chain_open();
  int esb;
  int n[3];
  bit [`CFX_PLOP_W-1:0] p;
  begin_test("next SEQ_CNT, new sequence after a chain of gaps");
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1));
  open_exchange(esb, 16'h3F40, `CFX_POLICY_PROCESS);
  n[0] = send(seq_frame(SID_A, 16'h3F40, esb, 8'd2, 1, 0, 1, 0));
  n[1] = send(seq_frame(SID_A, 16'h3F40, esb, 8'd2, 20001, 1, 0, 0));
  n[2] = send(seq_frame(SID_A, 16'h3F40, esb, 8'd2, 40001, 2, 0, 0));
  wait_idle();
  void'(expect_loss_entry(2, 2, 20000));
  void'(expect_loss_entry(2, 20002, 40000));
  for (int i = 0; i < 3; i++) begin
    void'(take_plop(`CFX_PL_FRAME, ANY, n[i]));
    p = take_plop(`CFX_PL_VERDICT, ANY, n[i]);
    if (!p[`CFX_PLOP_WRITE]) fail($sformatf("frame %0d of the gap chain not written", i));
    expect_outcome(0);
  end
  expect_quiet();

  n[0] = send(seq_frame(SID_A, 16'h3F40, esb, 8'd3, 40002, 3, 1, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, ANY, esb, 192);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, 2, 40002, 40001, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 1, 40001, 192, F_LOSS, F_LOSS, esb));
  expect_verdict(n[0], 1'b1, 64);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 40002, 40002, 64, F_LOSS, 0, esb));
  expect_outcome(0);
  close_exchange(esb);
  end_test();
endtask

// ---- Refused sequence that passes the next SEQ_CNT through gaps ----------------------------
// As above, with random offset, but the refused sequence opens at 2, behind
// the next SEQ_CNT 5, and ends at 40002 through gaps at 20002. The next
// SEQ_CNT follows it past half the counter range to 40003.
task automatic test_seqcnt_refused_pass(int policy);
  int esb_a;
  int esb_x;
  int n;
  int cnt[3];
  bit delivered;
  cnt = '{2, 20002, 40002};
  delivered = policy == `CFX_POLICY_PROCESS;
  begin_test($sformatf("next SEQ_CNT, refused sequence passes it by gaps, policy %0d", policy));
  install_login(SLOT_A, SID_A, make_param(2112, 1, 2, 7, 1'b1, 1'b1));
  open_exchange(esb_a, 16'h3E50, `CFX_POLICY_PROCESS);
  open_tx_exchange(esb_x, 16'h3F50, 1'b1, policy);
  seqcnt_posted(esb_x);

  seqcnt_written(seq_frame(SID_A, 16'h3E50, esb_a, 8'd2, 1, 0, 1, 0), esb_a, 0);
  n = send(seq_frame(SID_A, 16'h3F50, esb_x, 8'd1, 1, 0, 1, 0));
  wait_idle();
  expect_frame(n, `CFX_DEST_DROP);
  expect_verdict(n, 1'b0);
  void'(expect_event(`CFX_CPL_LIMIT, ANY, 1, 1, 1, ANY, 0, 0, esb_x));
  expect_outcome(`CFX_DROP_LIMIT);

  tx_start(esb_x, 32'hF201);
  wait_idle();
  expect_answer(1'b1, 1, 2, ANY, ANY, 2112, 1);
  tx_end(esb_x, 32'hF201, 0, 0, 1, 2, 4, 3 * 2112 - 100, 16'h3F50);
  wait_idle();
  expect_done(esb_x, 32'hF201, 0, 1, 2, 4, 3 * 2112 - 100, 16'h3F50, F_SEQ_ID_VALID);

  n = send(seq_frame(SID_A, 16'h3E50, esb_a, 8'd2, 2, 1, 0, 1));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb_a, 64);
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 1, 2, 128, F_LOSS, 0, esb_a));
  expect_outcome(0);

  // the refused sequence opens behind 5 and passes it
  for (int i = 0; i < 3; i++) begin
    n = send(seq_frame(SID_A, 16'h3F50, esb_x, 8'd1, cnt[i], i, 0, i == 2));
    wait_idle();
    if (delivered) begin
      expect_frame(n, `CFX_DEST_DATA, ANY, esb_x, 64 * i);
      expect_verdict(n, 1'b1, 64);
      if (i > 0)
        void'(expect_event(
            `CFX_CPL_LOSS, `CFX_LOSS_GAP, 1, cnt[i-1] + 1, cnt[i] - 1, ANY, 0, 0, esb_x
        ));
      if (i == 2)
        void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 1, 5, 40002, 192, F_LOSS, F_LOSS, esb_x));
      expect_outcome(0);
    end else begin
      expect_frame(n, `CFX_DEST_DROP);
      expect_verdict(n, 1'b0);
      if (i == 2) void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 1, ANY, ANY, ANY, 0, 0, esb_x));
      expect_outcome(`CFX_DROP_DISCARD);
    end
  end

  // the peer's next sequence at 40003
  seqcnt_dropped(seq_frame(SID_A, 16'h3F50, esb_x, 8'd2, 40002, 3, 1, 1), `CFX_DROP_STALE);
  n = send(seq_frame(SID_A, 16'h3F50, esb_x, 8'd2, 40003, 3, 1, 1));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb_x, 192);
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 40003, 40003, 64, F_LOSS, 0, esb_x));
  expect_outcome(0);
  seqcnt_send_one(esb_x, 16'h3F50, 32'hF202, 2, 40004, 1);
  close_exchange(esb_x);
  close_exchange(esb_a);
  expect_tx_quiet();
  end_test();
endtask

// ---- Transmit end after the received sequence held the value -------------------------------
// Sequence 2 opens at 1 and goes on at 2 while the port sends 1 to 12, so
// the transmit end sets 13 after sequence 2 held the value. Its frame 8 is
// behind 13, so a new sequence at 9 is stale. It then passes 13 at 20000 and
// ends at 40000, and the next SEQ_CNT is 40001.
task automatic test_seqcnt_tx_end_reached();
  int esb;
  int n;
  begin_test("next SEQ_CNT, transmit end after the received sequence held it");
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1));
  open_tx_exchange(esb, 16'h3F60, 1'b1);
  seqcnt_posted(esb);
  tx_start(esb, 32'hF301);
  wait_idle();
  expect_answer(1'b1, 1, 1);
  seqcnt_written(seq_frame(SID_A, 16'h3F60, esb, 8'd2, 1, 0, 1, 0), esb, 0);
  seqcnt_written(seq_frame(SID_A, 16'h3F60, esb, 8'd2, 2, 1, 0, 0), esb, 64);
  tx_end(esb, 32'hF301, 0, 0, 1, 1, 12, 3000, 16'h3F60);
  wait_idle();
  expect_done(esb, 32'hF301, 0, 1, 1, 12, 3000, 16'h3F60, F_SEQ_ID_VALID);

  n = send(seq_frame(SID_A, 16'h3F60, esb, 8'd2, 8, 2, 0, 0));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, 128);
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, 2, 3, 7, ANY, 0, 0, esb));
  expect_outcome(0);
  seqcnt_dropped(seq_frame(SID_A, 16'h3F60, esb, 8'd3, 9, 3, 1, 1), `CFX_DROP_STALE);

  n = send(seq_frame(SID_A, 16'h3F60, esb, 8'd2, 20000, 3, 0, 0));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, 192);
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, 2, 9, 19999, ANY, 0, 0, esb));
  expect_outcome(0);
  n = send(seq_frame(SID_A, 16'h3F60, esb, 8'd2, 40000, 4, 0, 1));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, 256);
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, 2, 20001, 39999, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 1, 40000, 320, F_LOSS, F_LOSS, esb));
  expect_outcome(0);

  n = send(seq_frame(SID_A, 16'h3F60, esb, 8'd3, 40001, 5, 1, 1));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, 320);
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 40001, 40001, 64, F_LOSS, 0, esb));
  expect_outcome(0);
  seqcnt_send_one(esb, 16'h3F60, 32'hF302, 2, 40002, 255);
  close_exchange(esb);
  expect_tx_quiet();
  end_test();
endtask

// ---- New sequence after a marked one passes the value --------------------------------------
// A transmit end sets 13 while sequence 2 is open at 2. Gaps carry sequence 2
// to 40000, and a flagged frame of sequence 3 at 40001 ends it with an empty
// loss and opens.
task automatic test_seqcnt_tx_end_charge();
  int esb;
  int n;
  begin_test("next SEQ_CNT, new sequence after a marked one passes it");
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1));
  open_tx_exchange(esb, 16'h3F70, 1'b1);
  seqcnt_posted(esb);
  tx_start(esb, 32'hF401);
  wait_idle();
  expect_answer(1'b1, 1, 1);
  seqcnt_written(seq_frame(SID_A, 16'h3F70, esb, 8'd2, 1, 0, 1, 0), esb, 0);
  tx_end(esb, 32'hF401, 0, 0, 1, 1, 12, 3000, 16'h3F70);
  wait_idle();
  expect_done(esb, 32'hF401, 0, 1, 1, 12, 3000, 16'h3F70, F_SEQ_ID_VALID);

  n = send(seq_frame(SID_A, 16'h3F70, esb, 8'd2, 20000, 1, 0, 0));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, 64);
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, 2, 2, 19999, ANY, 0, 0, esb));
  expect_outcome(0);
  n = send(seq_frame(SID_A, 16'h3F70, esb, 8'd2, 40000, 2, 0, 0));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, 128);
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, 2, 20001, 39999, ANY, 0, 0, esb));
  expect_outcome(0);

  n = send(seq_frame(SID_A, 16'h3F70, esb, 8'd3, 40001, 3, 1, 1));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, 192);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, 2, 40001, 40000, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 1, 40000, 192, F_LOSS, F_LOSS, esb));
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 40001, 40001, 64, F_LOSS, 0, esb));
  expect_outcome(0);
  seqcnt_send_one(esb, 16'h3F70, 32'hF402, 2, 40002, 255);
  close_exchange(esb);
  expect_tx_quiet();
  end_test();
endtask

// ---- Timeout of a marked sequence that passed the value ------------------------------------
// As above, but sequence 2 times out at 40000, and the next SEQ_CNT follows
// it to 40001.
task automatic test_seqcnt_tx_end_timeout();
  int esb;
  int ssb;
  int n;
  begin_test("next SEQ_CNT, timeout of a marked sequence that passed it");
  manual_time = 1'b1;
  manual_now  = 16'(T_OPEN);
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1, E_D_TOV));
  open_tx_exchange(esb, 16'h3F80, 1'b1);
  expect_map(1'b1, esb, SLOT_A);
  seqcnt_posted(esb);
  tx_start(esb, 32'hF501);
  wait_idle();
  expect_answer(1'b1, 1, 1);
  seqcnt_written(seq_frame(SID_A, 16'h3F80, esb, 8'd2, 1, 0, 1, 0), esb, 0);
  tx_end(esb, 32'hF501, 0, 0, 1, 1, 12, 3000, 16'h3F80);
  wait_idle();
  expect_done(esb, 32'hF501, 0, 1, 1, 12, 3000, 16'h3F80, F_SEQ_ID_VALID);
  for (int i = 1; i < 3; i++) begin
    n = send(seq_frame(SID_A, 16'h3F80, esb, 8'd2, 20000 * i, i, 0, 0));
    wait_idle();
    expect_frame(n, `CFX_DEST_DATA, ANY, esb, 64 * i);
    expect_verdict(n, 1'b1, 64);
    void'(expect_event(
        `CFX_CPL_LOSS, `CFX_LOSS_GAP, 2, i == 1 ? 2 : 20001, 20000 * i - 1, ANY, 0, 0, esb
    ));
    expect_outcome(0);
  end
  ssb = expect_wheel(1'b1, ANY, SLOT_OPEN);

  manual_now = 16'(T_OPEN + E_D_TOV + 1);
  send_check(ssb, SLOT_OPEN);
  wait_idle();
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_TIMEOUT, 2, 40001, 40001, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 1, 40000, 192, F_LOSS, F_LOSS, esb));
  void'(expect_wheel(1'b0, ssb, SLOT_OPEN));

  n = send(seq_frame(SID_A, 16'h3F80, esb, 8'd3, 40001, 3, 1, 1));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, 192);
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 40001, 40001, 64, F_LOSS, 0, esb));
  expect_outcome(0);
  seqcnt_send_one(esb, 16'h3F80, 32'hF502, 2, 40002, 255);
  close_exchange(esb);
  expect_map(1'b0, esb, SLOT_A);
  expect_tx_quiet();
  timer_end();
endtask

// ---- Transmit end while the received sequence is in slot 0 ----------------------------------
// Sequences 1 and 2 have ended in slots 0 and 1, so sequence 3 opens in slot
// 0. Its frames at 2 and 3 have reached the exchange's value, and a transmit
// end then sets it to 14. The frame at 9 does not reach 14, so sequence 3
// does not hold the value, and a new sequence at 10 is stale.
task automatic test_seqcnt_tx_end_slot0();
  int esb;
  int n;
  begin_test("next SEQ_CNT, transmit end with the received sequence in slot 0");
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1));
  open_tx_exchange(esb, 16'h3F90, 1'b1);
  seqcnt_posted(esb);
  n = send(seq_frame(SID_A, 16'h3F90, esb, 8'd2, 1, 0, 1, 1));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, 0);
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 1, 1, 64, 0, 0, esb));
  expect_outcome(0);

  tx_start(esb, 32'hF901);
  wait_idle();
  expect_answer(1'b1, 1, 2);
  seqcnt_written(seq_frame(SID_A, 16'h3F90, esb, 8'd3, 2, 1, 1, 0), esb, 64);
  seqcnt_written(seq_frame(SID_A, 16'h3F90, esb, 8'd3, 3, 2, 0, 0), esb, 128);
  tx_end(esb, 32'hF901, 0, 0, 1, 2, 13, 3000, 16'h3F90);
  wait_idle();
  expect_done(esb, 32'hF901, 0, 1, 2, 13, 3000, 16'h3F90, F_SEQ_ID_VALID);

  n = send(seq_frame(SID_A, 16'h3F90, esb, 8'd3, 9, 3, 0, 0));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, 192);
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, 3, 4, 8, ANY, 0, 0, esb));
  expect_outcome(0);
  seqcnt_dropped(seq_frame(SID_A, 16'h3F90, esb, 8'd4, 10, 4, 1, 1), `CFX_DROP_STALE);

  n = send(seq_frame(SID_A, 16'h3F90, esb, 8'd3, 14, 4, 0, 1));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, 256);
  expect_verdict(n, 1'b1, 64);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, 3, 10, 13, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 2, 14, 256, F_LOSS, F_LOSS, esb));
  expect_outcome(0);
  seqcnt_send_one(esb, 16'h3F90, 32'hF902, 2, 15, 255);
  close_exchange(esb);
  expect_tx_quiet();
  end_test();
endtask

task automatic run_seqcnt_tests();
  test_seqcnt_tx_end_refused(`CFX_POLICY_PROCESS);
  test_seqcnt_tx_end_refused(`CFX_POLICY_DISCARD_SEQ);
  test_seqcnt_charge_refused(`CFX_POLICY_PROCESS);
  test_seqcnt_charge_refused(`CFX_POLICY_DISCARD_SEQ);
  test_seqcnt_tx_end_open();
  test_seqcnt_timeout_chain();
  test_seqcnt_chain_open();
  test_seqcnt_refused_pass(`CFX_POLICY_PROCESS);
  test_seqcnt_refused_pass(`CFX_POLICY_DISCARD_SEQ);
  test_seqcnt_tx_end_reached();
  test_seqcnt_tx_end_charge();
  test_seqcnt_tx_end_timeout();
  test_seqcnt_tx_end_slot0();
endtask
