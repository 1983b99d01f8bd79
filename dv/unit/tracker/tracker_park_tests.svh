// ============================================================================
// tracker_park_tests.svh : parked opening of a sequence
// ============================================================================

// One exchange in continuously increasing mode. The command that opens it is
// SEQ_CNT 0, so sequence A (SEQ_ID 2) is SEQ_CNT 1 to 4, B (SEQ_ID 3) 5 to 7
// and C (SEQ_ID 4) 8 to 9, each frame 64 bytes at 64 times its index.
localparam int PARK_A = 2;
localparam int PARK_B = 3;
localparam int PARK_C = 4;
localparam int T_PARK = T_OPEN + 5;
localparam int SLOT_PARK = (T_PARK + E_D_TOV + 1) % 64;

task automatic park_begin(string name, int policy, output int esb, input bit [15:0] ox_id);
  begin_test(name);
  manual_time = 1'b1;
  manual_now  = 16'(T_OPEN);
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1, E_D_TOV));
  open_exchange(esb, ox_id, policy);
  expect_map(1'b1, esb, SLOT_A);
endtask

task automatic park_end(int esb, bit closed = 1'b0);
  if (!closed) begin
    close_exchange(esb);
    expect_map(1'b0, esb, SLOT_A);
  end
  wheel_log.delete();
  timer_end();
endtask

// Frames 0 to 2 of A at tick T_OPEN; returns A's SSB
task automatic park_open_a(input int esb, input bit [15:0] ox_id, output int ssb);
  int n[3];
  for (int i = 0; i < 3; i++)
    n[i] = send(seq_frame(SID_A, ox_id, esb, 8'(PARK_A), 1 + i, i, i == 0, 0));
  wait_idle();
  for (int i = 0; i < 3; i++) begin
    expect_frame(n[i], `CFX_DEST_DATA, ANY, esb, 64 * i);
    expect_verdict(n[i], 1'b1);
    expect_outcome(0);
  end
  ssb = expect_wheel(1'b1, ANY, SLOT_OPEN);
  expect_no_wheel();
  manual_now = 16'(T_PARK);
endtask

function automatic void expect_login_count(int count);
  checks++;
  if (seq_count[SLOT_A] != count)
    fail($sformatf("login sequence count %0d, expected %0d", seq_count[SLOT_A], count));
endfunction

// Frame 4 of B (flagged) after A's last frame was lost: A ends with the gap,
// B is parked on A's SSB. Process only.
task automatic park_b(input int esb, input bit [15:0] ox_id, input int ssb);
  int n;
  n = send(seq_frame(SID_A, ox_id, esb, 8'(PARK_B), 5, 4, 1, 0));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, 256);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, PARK_A, 4, 4, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_A, 1, 3, 192, F_LOSS, F_LOSS, esb));
  expect_verdict(n, 1'b1);
  expect_outcome(0);
  expect_access(n, 1, 1, 1, 0, 0);
  void'(expect_wheel(1'b0, ssb, SLOT_OPEN));
  void'(expect_wheel(1'b1, ssb, SLOT_PARK));
  expect_no_wheel();
  expect_login_count(1);
endtask

// ---- Last frame of A lost -------------------------------------------------------------------
task automatic test_park_tail_lost(int policy);
  int esb;
  int ssb;
  int n[3];
  park_begin($sformatf("parked opening, tail lost, policy %0d", policy), policy, esb, 16'h3100);
  park_open_a(esb, 16'h3100, ssb);
  n[0] = send(seq_frame(SID_A, 16'h3100, esb, 8'(PARK_B), 5, 4, 1, 0));
  wait_idle();
  expect_access(n[0], 1, 1, 1, 0, 0);
  if (policy == `CFX_POLICY_DISCARD_EXCH) begin
    // the loss discards the exchange, so nothing is parked
    expect_frame(n[0], `CFX_DEST_DROP);
    void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, PARK_A, 4, 4, ANY, 0, 0, esb));
    void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, PARK_A, ANY, ANY, ANY, 0, 0, esb));
    expect_verdict(n[0], 1'b0);
    expect_outcome(`CFX_DROP_DISCARD);
    void'(expect_wheel(1'b0, ssb, SLOT_OPEN));
    expect_no_wheel();
    expect_login_count(0);
    n[1] = send(seq_frame(SID_A, 16'h3100, esb, 8'(PARK_B), 6, 5, 0, 1));
    wait_idle();
    expect_frame(n[1], `CFX_DEST_DROP);
    expect_verdict(n[1], 1'b0);
    expect_outcome(`CFX_DROP_DISCARD);
    park_end(esb);
    return;
  end
  expect_frame(n[0], `CFX_DEST_DATA, ANY, esb, 256);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, PARK_A, 4, 4, ANY, 0, 0, esb));
  if (policy == `CFX_POLICY_PROCESS)
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_A, 1, 3, 192, F_LOSS, F_LOSS, esb));
  else void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, PARK_A, ANY, ANY, ANY, 0, 0, esb));
  expect_verdict(n[0], 1'b1);
  expect_outcome(0);
  void'(expect_wheel(1'b0, ssb, SLOT_OPEN));
  void'(expect_wheel(1'b1, ssb, SLOT_PARK));
  expect_no_wheel();
  expect_login_count(1);

  // the next frame moves B into the SSB row, the last one ends it
  n[1] = send(seq_frame(SID_A, 16'h3100, esb, 8'(PARK_B), 6, 5, 0, 0));
  n[2] = send(seq_frame(SID_A, 16'h3100, esb, 8'(PARK_B), 7, 6, 0, 1));
  wait_idle();
  for (int i = 1; i < 3; i++) begin
    expect_frame(n[i], `CFX_DEST_DATA, ANY, esb, 256 + 64 * i);
    expect_verdict(n[i], 1'b1);
  end
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_B, 5, 7, 192, F_LOSS, 0, esb));
  expect_outcome(0);
  expect_outcome(0);
  expect_access(n[1], 1, 1, 0, 1, 0);
  expect_access(n[2], 1, 1, 1, 0, 0);
  void'(expect_wheel(1'b0, ssb, SLOT_PARK));
  expect_no_wheel();
  expect_login_count(0);
  park_end(esb);
endtask

// ---- Frames 3 and 4 lost: an unflagged start splits the gap ---------------------------------
task automatic test_park_unflagged(int policy);
  int esb;
  int ssb;
  int n[2];
  park_begin($sformatf("parked opening, unflagged start, policy %0d", policy), policy, esb,
             16'h3200);
  park_open_a(esb, 16'h3200, ssb);
  n[0] = send(seq_frame(SID_A, 16'h3200, esb, 8'(PARK_B), 6, 5, 0, 0));
  wait_idle();
  expect_access(n[0], 1, 1, 1, 0, 0);
  expect_frame(n[0], policy == `CFX_POLICY_PROCESS ? `CFX_DEST_DATA : `CFX_DEST_DROP, ANY, esb,
               320);
  if (policy == `CFX_POLICY_DISCARD_EXCH) begin
    // only the frame's own loss, then both sequences are discarded
    expect_verdict(n[0], 1'b0);
    void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_FIRST_MISSING, PARK_B, 4, 5, ANY, 0, 0, esb));
    void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, PARK_B, ANY, ANY, ANY, 0, 0, esb));
    void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, PARK_A, ANY, ANY, ANY, 0, 0, esb));
    expect_outcome(`CFX_DROP_DISCARD);
    void'(expect_wheel(1'b0, ssb, SLOT_OPEN));
    expect_no_wheel();
    expect_login_count(0);
    park_end(esb);
    return;
  end
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, PARK_A, 4, 4, ANY, 0, 0, esb));
  if (policy == `CFX_POLICY_PROCESS)
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_A, 1, 3, 192, F_LOSS, F_LOSS, esb));
  else void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, PARK_A, ANY, ANY, ANY, 0, 0, esb));
  expect_verdict(n[0], policy == `CFX_POLICY_PROCESS);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_FIRST_MISSING, PARK_B, 5, 5, ANY, 0, 0, esb));
  expect_outcome(policy == `CFX_POLICY_PROCESS ? 0 : `CFX_DROP_DISCARD);
  void'(expect_wheel(1'b0, ssb, SLOT_OPEN));
  void'(expect_wheel(1'b1, ssb, SLOT_PARK));
  expect_no_wheel();
  expect_login_count(1);

  // the last frame ends the parked sequence from its record
  n[1] = send(seq_frame(SID_A, 16'h3200, esb, 8'(PARK_B), 7, 6, 0, 1));
  wait_idle();
  expect_access(n[1], 1, 1, 0, 0, 0);
  if (policy == `CFX_POLICY_PROCESS) begin
    expect_frame(n[1], `CFX_DEST_DATA, ANY, esb, 384);
    expect_verdict(n[1], 1'b1);
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_B, 5, 7, 128, F_LOSS, F_LOSS, esb));
    expect_outcome(0);
  end else begin
    expect_frame(n[1], `CFX_DEST_DROP);
    expect_verdict(n[1], 1'b0);
    void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, PARK_B, ANY, ANY, ANY, 0, 0, esb));
    expect_outcome(`CFX_DROP_DISCARD);
  end
  void'(expect_wheel(1'b0, ssb, SLOT_PARK));
  expect_no_wheel();
  expect_login_count(0);
  park_end(esb);
endtask

// ---- Timeout of a parked sequence ------------------------------------------------------------
task automatic test_park_timeout();
  int esb;
  int ssb;
  int rearm;
  park_begin("parked sequence times out", `CFX_POLICY_PROCESS, esb, 16'h3300);
  park_open_a(esb, 16'h3300, ssb);
  park_b(esb, 16'h3300, ssb);

  // before the deadline the check re-arms from the record's tick
  manual_now = 16'(T_PARK + E_D_TOV);
  send_check(ssb, SLOT_PARK);
  wait_idle();
  rearm = (T_PARK + E_D_TOV + 2) % 64;
  void'(expect_wheel(1'b1, ssb, rearm));
  expect_no_wheel();
  expect_quiet();

  // at the deadline B ends with SEQ_CNT 6 lost
  manual_now = 16'(T_PARK + E_D_TOV + 1);
  send_check(ssb, rearm);
  wait_idle();
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_TIMEOUT, PARK_B, 6, 6, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_B, 5, 5, 64, F_LOSS, F_LOSS, esb));
  void'(expect_wheel(1'b0, ssb, rearm));
  expect_no_wheel();
  expect_login_count(0);
  park_end(esb);
endtask

// ---- Close, abort and termination that find a parked sequence -----------------------------------
task automatic test_park_release(int how);
  int esb;
  int ssb;
  park_begin($sformatf("parked sequence released, case %0d", how), `CFX_POLICY_PROCESS, esb,
             16'h3400);
  park_open_a(esb, 16'h3400, ssb);
  park_b(esb, 16'h3400, ssb);
  if (how == 0) begin
    host_op(`CFX_CMD_CLOSE_EXCHANGE, esb, 32'h7000 + esb);
    wait_idle();
    void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_TIMEOUT, PARK_B, 6, 6, ANY, 0, 0, esb));
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_B, 5, 5, 64, F_LOSS, F_LOSS, esb));
    void'(expect_event(`CFX_CPL_COMMAND_DONE, ANY, ANY, ANY, ANY, ANY, 0, 0, esb));
    expect_delete(esb);
    expect_free(esb);
    expect_map(1'b0, esb, SLOT_A);
  end else if (how == 1) begin
    // the highest SEQ_CNT comes from the record
    host_op(`CFX_CMD_ABORT_EXCHANGE, esb, 32'h7100 + esb);
    wait_idle();
    void'(expect_event(
        `CFX_CPL_ABORTED, ANY, PARK_A, 4, 5, ANY, F_SEQ_ID_VALID, F_SEQ_ID_VALID, esb
    ));
    void'(expect_event(`CFX_CPL_COMMAND_DONE, ANY, ANY, ANY, ANY, ANY, 0, 0, esb));
    expect_delete(esb);
    close_exchange(esb, 1'b1);
    expect_map(1'b0, esb, SLOT_A);
  end else begin
    // a reclaim termination of the stale login
    remove_login(SLOT_A);
    term_queue.push_back(esb);
    wait_idle();
    void'(expect_event(`CFX_CPL_TERMINATED, ANY, ANY, ANY, ANY, ANY, 0, 0, esb));
    expect_delete(esb);
    host_op(`CFX_CMD_CLOSE_EXCHANGE, esb, 32'h7200 + esb);
    wait_idle();
    void'(expect_event(`CFX_CPL_COMMAND_DONE, ANY, ANY, ANY, ANY, ANY, 0, 0, esb));
    expect_free(esb);
    expect_map(1'b0, esb, SLOT_A);
  end
  // the disarm names B's slot, never A's
  void'(expect_wheel(1'b0, ssb, SLOT_PARK));
  expect_no_wheel();
  expect_login_count(0);
  park_end(esb, 1'b1);
endtask

// ---- CRC-bad frame in the middle ----------------------------------------------------------------
task automatic test_park_crc(int policy);
  int esb;
  int ssb;
  int n[2];
  frame_t f;
  park_begin($sformatf("parked sequence, CRC-bad frame, policy %0d", policy), policy, esb,
             16'h3500);
  park_open_a(esb, 16'h3500, ssb);
  n[0] = send(seq_frame(SID_A, 16'h3500, esb, 8'(PARK_B), 5, 4, 1, 0));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, ANY, esb, 256);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, PARK_A, 4, 4, ANY, 0, 0, esb));
  void'(expect_event(
      policy == `CFX_POLICY_PROCESS ? `CFX_CPL_SEQ_DELIVERED : `CFX_CPL_SEQ_DISCARDED,
      ANY,
      PARK_A,
      ANY,
      ANY,
      ANY,
      0,
      0,
      esb
  ));
  expect_verdict(n[0], 1'b1);
  expect_outcome(0);
  wheel_log.delete();

  // the CRC-bad frame changes nothing, the next one finds the gap in the record
  f = seq_frame(SID_A, 16'h3500, esb, 8'(PARK_B), 6, 5, 0, 0);
  f.crc_good = 1'b0;
  n[0] = send(f);
  n[1] = send(seq_frame(SID_A, 16'h3500, esb, 8'(PARK_B), 7, 6, 0, 1));
  wait_idle();
  expect_access(n[0], 1, 0, 0, 0, 0);
  expect_access(n[1], 1, 1, 0, 0, 0);
  expect_frame(n[0], `CFX_DEST_DATA, ANY, esb, 320);
  expect_verdict(n[0], 1'b0);
  expect_frame(n[1], policy == `CFX_POLICY_PROCESS ? `CFX_DEST_DATA : `CFX_DEST_DROP, ANY, esb,
               384);
  expect_verdict(n[1], policy == `CFX_POLICY_PROCESS);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, PARK_B, 6, 6, ANY, 0, 0, esb));
  if (policy == `CFX_POLICY_PROCESS)
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_B, 5, 7, 128, F_LOSS, F_LOSS, esb));
  else void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, PARK_B, ANY, ANY, ANY, 0, 0, esb));
  expect_outcome(`CFX_DROP_CRC);
  expect_outcome(policy == `CFX_POLICY_PROCESS ? 0 : `CFX_DROP_DISCARD);
  void'(expect_wheel(1'b0, ssb, SLOT_PARK));
  expect_no_wheel();
  expect_login_count(0);
  park_end(esb);
endtask

// ---- Second boundary loss while parked ------------------------------------------------------------
task automatic test_park_again();
  int esb;
  int ssb;
  int n[2];
  park_begin("parked sequence ends by the next parked one", `CFX_POLICY_PROCESS, esb, 16'h3600);
  park_open_a(esb, 16'h3600, ssb);
  park_b(esb, 16'h3600, ssb);
  manual_now = 16'(T_PARK + 3);
  n[0] = send(seq_frame(SID_A, 16'h3600, esb, 8'(PARK_C), 8, 7, 1, 0));
  wait_idle();
  expect_access(n[0], 1, 1, 0, 0, 0);
  expect_frame(n[0], `CFX_DEST_DATA, ANY, esb, 448);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, PARK_B, 6, 7, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_B, 5, 5, 64, F_LOSS, F_LOSS, esb));
  expect_verdict(n[0], 1'b1);
  expect_outcome(0);
  void'(expect_wheel(1'b0, ssb, SLOT_PARK));
  void'(expect_wheel(1'b1, ssb, (T_PARK + 3 + E_D_TOV + 1) % 64));
  expect_no_wheel();
  expect_login_count(1);

  n[1] = send(seq_frame(SID_A, 16'h3600, esb, 8'(PARK_C), 9, 8, 0, 1));
  wait_idle();
  expect_access(n[1], 1, 1, 0, 0, 0);
  expect_frame(n[1], `CFX_DEST_DATA, ANY, esb, 512);
  expect_verdict(n[1], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_C, 8, 9, 128, F_LOSS, 0, esb));
  expect_outcome(0);
  void'(expect_wheel(1'b0, ssb, (T_PARK + 3 + E_D_TOV + 1) % 64));
  expect_login_count(0);
  park_end(esb);
endtask

// ---- Flagged start with nothing missing, normal-mode copies -------------------------------------
// In continuously increasing mode the next flagged start ends the open
// sequence with an empty range; in normal mode a flagged frame of an open
// SEQ_ID is a copy whatever its SEQ_CNT.
task automatic test_park_rules();
  int esb;
  int ssb;
  int n[3];
  park_begin("flagged start with no gap, normal-mode copy", `CFX_POLICY_PROCESS, esb, 16'h3700);
  park_open_a(esb, 16'h3700, ssb);
  n[0] = send(seq_frame(SID_A, 16'h3700, esb, 8'(PARK_B), 4, 3, 1, 0));
  wait_idle();
  expect_access(n[0], 1, 1, 1, 0, 0);
  expect_frame(n[0], `CFX_DEST_DATA, ANY, esb, 192);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, PARK_A, 4, 3, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_A, 1, 3, 192, F_LOSS, F_LOSS, esb));
  expect_verdict(n[0], 1'b1);
  expect_outcome(0);
  void'(expect_wheel(1'b0, ssb, SLOT_OPEN));
  void'(expect_wheel(1'b1, ssb, SLOT_PARK));
  n[1] = send(seq_frame(SID_A, 16'h3700, esb, 8'(PARK_B), 5, 4, 0, 1));
  wait_idle();
  expect_access(n[1], 1, 1, 0, 0, 0);
  expect_frame(n[1], `CFX_DEST_DATA, ANY, esb, 256);
  expect_verdict(n[1], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_B, 4, 5, 128, F_LOSS, 0, esb));
  expect_outcome(0);
  void'(expect_wheel(1'b0, ssb, SLOT_PARK));
  close_exchange(esb);
  expect_map(1'b0, esb, SLOT_A);

  // normal mode: SEQ_CNT ahead of the expected one with the start flag
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b0, E_D_TOV));
  open_exchange(esb, 16'h3701, `CFX_POLICY_PROCESS);
  expect_map(1'b1, esb, SLOT_A);
  n[0] = send(seq_frame(SID_A, 16'h3701, esb, 8'd2, 0, 0, 1, 0));
  n[1] = send(seq_frame(SID_A, 16'h3701, esb, 8'd2, 3, 3, 1, 0));
  n[2] = send(seq_frame(SID_A, 16'h3701, esb, 8'd2, 1, 1, 0, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, ANY, esb, 0);
  expect_verdict(n[0], 1'b1);
  expect_frame(n[1], `CFX_DEST_DROP);
  expect_verdict(n[1], 1'b0);
  expect_frame(n[2], `CFX_DEST_DATA, ANY, esb, 64);
  expect_verdict(n[2], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 1, 128, F_LOSS, 0, esb));
  expect_outcome(0);
  expect_outcome(`CFX_DROP_DUPLICATE);
  expect_outcome(0);
  wheel_log.delete();
  park_end(esb);
endtask

// ---- Pipeline hazards -------------------------------------------------------------------------------
// Frames without payload back to back, so that each end pass follows its
// header pass in the next cycle and the next header pass meets it in the
// pipeline: the park, the move into the SSB row and the end.
task automatic test_park_back_to_back();
  int esb;
  int ssb;
  int n[8];
  frame_t f;
  park_begin("parked opening, back-to-back frames", `CFX_POLICY_PROCESS, esb, 16'h3800);
  park_open_a(esb, 16'h3800, ssb);
  rx_gap_percent = 0;
  for (int i = 0; i < 6; i++) begin
    // B 5 to 7 after A's tail was lost, then C 8 to 10 with 8 lost
    f = seq_frame(
        SID_A,
        16'h3800,
        esb,
        8'(i < 3 ? PARK_B : PARK_C),
        i < 3 ? 5 + i : 6 + i,
        4 + i,
        i == 0,
        i == 2 || i == 5,
        0
    );
    f.rel_off = 1'b0;
    n[i] = send(f);
  end
  wait_idle();
  rx_gap_percent = 20;
  for (int i = 0; i < 6; i++) begin
    expect_frame(n[i], `CFX_DEST_DATA, ANY, esb, 0);
    if (i == 0) begin
      void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, PARK_A, 4, 4, ANY, 0, 0, esb));
      void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_A, 1, 3, 192, F_LOSS, F_LOSS, esb));
    end
    expect_verdict(n[i], 1'b1, 0);
    if (i == 2) void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_B, 5, 7, 0, F_LOSS, 0, esb));
    if (i == 3) begin
      // the unflagged start of C has nothing of B to report
      void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_FIRST_MISSING, PARK_C, 8, 8, ANY, 0, 0, esb));
    end
    if (i == 5)
      void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_C, 8, 11, 0, F_LOSS, F_LOSS, esb));
    expect_outcome(0);
  end
  expect_access(n[0], 1, 1, 1, 0, 0);
  expect_access(n[1], 1, 1, 0, 1, 0);
  expect_access(n[2], 1, 1, 1, 0, 0);
  expect_access(n[3], 1, 1, 0, 1, 0);
  expect_access(n[4], 1, 0, 1, 1, 0);
  expect_access(n[5], 1, 1, 1, 0, 0);
  expect_login_count(0);
  park_end(esb);
endtask

// A check of the parked sequence, past its deadline, against its next frame
// `offset` cycles later: either the check comes first and the frame finds B
// ended (STALE), or the frame moves B into its row and the check re-arms.
// The frame never makes more than three accesses.
task automatic test_park_check_race(int offset);
  int esb;
  int ssb;
  int n;
  int got;
  park_begin($sformatf("parked sequence, check against a frame, offset %0d", offset),
             `CFX_POLICY_PROCESS, esb, 16'h3900);
  park_open_a(esb, 16'h3900, ssb);
  park_b(esb, 16'h3900, ssb);
  manual_now = 16'(T_PARK + E_D_TOV + 1);
  rx_gap_percent = 0;
  send_check(ssb, SLOT_PARK);
  repeat (offset) @(posedge clk);
  n = send(seq_frame(SID_A, 16'h3900, esb, 8'(PARK_B), 6, 5, 0, 0));
  wait_idle();
  rx_gap_percent = 20;
  got = drop_log.size() > 0 ? drop_log[0] : -1;
  $display("  check %s the frame", got == `CFX_DROP_STALE ? "before" : "after");
  if (got == `CFX_DROP_STALE) begin
    void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_TIMEOUT, PARK_B, 6, 6, ANY, 0, 0, esb));
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, PARK_B, 5, 5, 64, F_LOSS, F_LOSS, esb));
    expect_frame(n, `CFX_DEST_DROP);
    expect_verdict(n, 1'b0);
    expect_outcome(`CFX_DROP_STALE);
    void'(expect_wheel(1'b0, ssb, SLOT_PARK));
    expect_login_count(0);
  end else begin
    expect_frame(n, `CFX_DEST_DATA, ANY, esb, 320);
    expect_verdict(n, 1'b1);
    expect_outcome(0);
    expect_access(n, 1, 1, 0, 1, 0);
    void'(expect_wheel(1'b1, ssb, ANY));
    expect_login_count(1);
    close_open_exchange(esb, PARK_B, 1);
    expect_map(1'b0, esb, SLOT_A);
    void'(expect_wheel(1'b0, ssb, ANY));
  end
  expect_no_wheel();
  park_end(esb, got != `CFX_DROP_STALE);
endtask
