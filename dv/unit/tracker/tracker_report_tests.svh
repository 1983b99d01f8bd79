// ============================================================================
// tracker_report_tests.svh : delivery order, ABORTED and initiative tests
// ============================================================================

// ---- Collected results ----------------------------------------------------------------------
// Each step is read as a list of entries, and a check looks for the entries
// it names, so entries it does not name are left unchecked.
bit [255:0] seen_events[$];
int         seen_drops [$];
int         seen_writes;
int         seen_deletes;

task automatic gather();
  wait_idle();
  seen_events.delete();
  seen_drops.delete();
  seen_writes = 0;
  foreach (plop_log[i]) begin
    if (plop_log[i][`CFX_PLOP_KIND] == `CFX_PL_EVENT) seen_events.push_back(plop_log[i][`CFX_PLOP_EVENT]);
    if (plop_log[i][`CFX_PLOP_KIND] == `CFX_PL_VERDICT && plop_log[i][`CFX_PLOP_WRITE]) seen_writes++;
  end
  foreach (drop_log[i]) seen_drops.push_back(drop_log[i]);
  seen_deletes = delete_log.size();
  plop_log.delete();
  drop_log.delete();
  commit_log.delete();
  delete_log.delete();
  free_log.delete();
  map_log.delete();
endtask

function automatic int find_event(int kind, int seq_id = ANY, int from = 0);
  for (int i = from; i < seen_events.size(); i++)
    if (seen_events[i][`CFX_CPL_TYPE] == 8'(kind) &&
        (seq_id == ANY || seen_events[i][`CFX_CPL_SEQ_ID] == 8'(seq_id)))
      return i;
  return -1;
endfunction

// Index of the entry found, -1 when it is missing
function automatic int want_event(string what, int kind, int seq_id = ANY, int reason = ANY,
                                  int first = ANY, int last = ANY, int after = -1);
  int i;
  checks++;
  i = find_event(kind, seq_id, after + 1);
  if (i < 0) begin
    fail($sformatf("%s: no entry of type %02h for SEQ_ID %0d", what, kind, seq_id));
    return -1;
  end
  if ((reason != ANY && seen_events[i][`CFX_CPL_REASON] != 8'(reason)) ||
      (first != ANY && seen_events[i][`CFX_CPL_SEQ_CNT_FIRST] != 16'(first)) ||
      (last != ANY && seen_events[i][`CFX_CPL_SEQ_CNT_LAST] != 16'(last)))
    fail($sformatf(
         "%s: entry %02h reason %0d SEQ_CNT %04h..%04h, expected reason %0d SEQ_CNT %04h..%04h",
         what,
         kind,
         seen_events[i][`CFX_CPL_REASON],
         seen_events[i][`CFX_CPL_SEQ_CNT_FIRST],
         seen_events[i][`CFX_CPL_SEQ_CNT_LAST],
         reason,
         16'(first),
         16'(last)
         ));
  return i;
endfunction

function automatic void want_none(string what, int kind, int seq_id = ANY);
  checks++;
  if (find_event(kind, seq_id) >= 0)
    fail($sformatf("%s: unexpected entry of type %02h for SEQ_ID %0d", what, kind, seq_id));
endfunction

function automatic void want_drops(string what, int reasons[$]);
  checks++;
  if (seen_drops.size() != reasons.size()) begin
    fail($sformatf("%s: %0d frame outcomes, expected %0d", what, seen_drops.size(),
                   reasons.size()));
    return;
  end
  foreach (reasons[i])
    if (seen_drops[i] != reasons[i])
      fail($sformatf("%s: frame %0d outcome %0d, expected %0d", what, i, seen_drops[i], reasons[i]));
endfunction

function automatic frame_t abts_frame(bit [15:0] ox_id, int rx_id, int length = 0);
  frame_t f;
  f = data_frame(SID_A, ox_id, 8'd0, 0, length);
  f.cls = `CFX_CLASS_ABTS;
  f.rx_id = 16'(rx_id);
  f.rel_off = 1'b0;
  return f;
endfunction

// SSB of the last arm request since the log was last emptied
function automatic int last_arm();
  int ssb;
  ssb = -1;
  foreach (wheel_log[i]) if (wheel_log[i].set) ssb = wheel_log[i].ssb;
  wheel_log.delete();
  return ssb;
endfunction

task automatic report_end(int esb);
  host_op(`CFX_CMD_CLOSE_EXCHANGE, esb, 32'h7700 + esb);
  gather();
  wheel_log.delete();
  manual_time = 1'b0;
  expect_wheel_empty();
  if (seq_count[SLOT_A] != 0) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));
  end_test();
endtask

// ---- Held delivery of a sequence that opens and completes in one frame ------------------------
// Discard Exchange: B opens, A opens, B completes and is delivered, then C
// is a single frame while A is open. C is younger than A, so it is held
// until A is delivered and discarded when A is lost (0 A completes, 1 A
// loses a frame, 2 A times out).
task automatic test_held_single_frame(bit last_seq, int older_end);
  int esb;
  int ssb_a;
  int i;
  frame_t f;
  bit [15:0] ox_id;
  ox_id = 16'h4100 + 16'(older_end) + (last_seq ? 16'h10 : 16'h0);
  begin_test($sformatf("held single-frame sequence, last %0d, older end %0d", last_seq, older_end));
  manual_time = 1'b1;
  manual_now  = 16'(T_OPEN);
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b0, E_D_TOV));
  open_exchange(esb, ox_id, `CFX_POLICY_DISCARD_EXCH);
  gather();
  void'(send(seq_frame(SID_A, ox_id, esb, 8'd2, 0, 0, 1, 0)));
  void'(send(seq_frame(SID_A, ox_id, esb, 8'd1, 0, 8, 1, 0)));
  wait_idle();
  ssb_a = last_arm();
  void'(send(seq_frame(SID_A, ox_id, esb, 8'd2, 1, 1, 0, 1)));
  gather();
  void'(want_event("B completes before A", `CFX_CPL_SEQ_DELIVERED, 2, ANY, 0, 1));

  f = seq_frame(SID_A, ox_id, esb, 8'd3, 0, 16, 1, 1);
  f.last_seq = last_seq;
  void'(send(f));
  gather();
  want_drops("C", '{0});
  want_none("C completes while A is open", `CFX_CPL_SEQ_DELIVERED, 3);
  want_none("C completes while A is open", `CFX_CPL_SEQ_DISCARDED, 3);
  if (seen_deletes != int'(last_seq))
    fail($sformatf("C with last sequence %0d: %0d tag deletes", last_seq, seen_deletes));

  case (older_end)
    0: begin
      void'(send(seq_frame(SID_A, ox_id, esb, 8'd1, 1, 9, 0, 1)));
      gather();
      i = want_event("A completes", `CFX_CPL_SEQ_DELIVERED, 1, ANY, 0, 1);
      void'(want_event("C after A", `CFX_CPL_SEQ_DELIVERED, 3, ANY, 0, 0, i));
    end
    1: begin
      void'(send(seq_frame(SID_A, ox_id, esb, 8'd1, 2, 10, 0, 1)));
      gather();
      void'(want_event("A loses SEQ_CNT 1", `CFX_CPL_LOSS, 1, `CFX_LOSS_GAP, 1, 1));
      i = want_event("A loses SEQ_CNT 1", `CFX_CPL_SEQ_DISCARDED, 1);
      void'(want_event("C with A", `CFX_CPL_SEQ_DISCARDED, 3, ANY, ANY, ANY, i));
      want_none("C with A", `CFX_CPL_SEQ_DELIVERED, 3);
    end
    default: begin
      manual_now = 16'(T_OPEN + E_D_TOV + 1);
      send_check(ssb_a, SLOT_OPEN);
      gather();
      void'(want_event("A times out", `CFX_CPL_LOSS, 1, `CFX_LOSS_TIMEOUT));
      i = want_event("A times out", `CFX_CPL_SEQ_DISCARDED, 1);
      void'(want_event("C with A", `CFX_CPL_SEQ_DISCARDED, 3, ANY, ANY, ANY, i));
      want_none("C with A", `CFX_CPL_SEQ_DELIVERED, 3);
    end
  endcase
  report_end(esb);
endtask

// ---- Highest SEQ_CNT of ABORTED -------------------------------------------------------------
// Normal mode, Process: sequences 1 (SEQ_CNT 0 to 4) and 2 (0 to 2) both
// lead the exchange's value in turn; the highest counted is 4.
task automatic test_highest_two_leading();
  int esb;
  bit [15:0] ox_id;
  ox_id = 16'h4200;
  begin_test("ABORTED highest SEQ_CNT, two leading sequences");
  install_login(SLOT_A, SID_A, make_param());
  open_exchange(esb, ox_id, `CFX_POLICY_PROCESS);
  for (int cnt = 0; cnt < 4; cnt++)
    void'(send(seq_frame(SID_A, ox_id, esb, 8'd1, cnt, cnt, cnt == 0, 0)));
  void'(send(seq_frame(SID_A, ox_id, esb, 8'd2, 0, 16, 1, 0)));
  void'(send(seq_frame(SID_A, ox_id, esb, 8'd2, 1, 17, 0, 0)));
  void'(send(seq_frame(SID_A, ox_id, esb, 8'd1, 4, 4, 0, 1)));
  void'(send(seq_frame(SID_A, ox_id, esb, 8'd2, 2, 18, 0, 1)));
  gather();
  want_drops("both sequences", '{0, 0, 0, 0, 0, 0, 0, 0});
  void'(send(abts_frame(ox_id, esb)));
  gather();
  void'(want_event("ABTS after both sequences", `CFX_CPL_ABORTED, ANY, ANY, 3, 4));
  report_end(esb);
endtask

// Continuously increasing mode, Discard Exchange: sequence 1 opens at
// SEQ_CNT 1, and the start of sequence 2 at 4 ends it with a loss and
// discards the exchange. That frame is counted, so the highest is 4.
task automatic test_highest_discarding_start();
  int esb;
  bit [15:0] ox_id;
  ox_id = 16'h4300;
  begin_test("ABORTED highest SEQ_CNT, discarding start");
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1));
  open_exchange(esb, ox_id, `CFX_POLICY_DISCARD_EXCH);
  void'(send(seq_frame(SID_A, ox_id, esb, 8'd1, 1, 0, 1, 0)));
  void'(send(seq_frame(SID_A, ox_id, esb, 8'd2, 4, 8, 1, 0)));
  gather();
  want_drops("sequence 1, then the start of 2", '{0, `CFX_DROP_DISCARD});
  void'(want_event("start of 2", `CFX_CPL_LOSS, 1, `CFX_LOSS_GAP, 2, 3));
  void'(send(abts_frame(ox_id, esb)));
  gather();
  void'(want_event("ABTS after the discard", `CFX_CPL_ABORTED, ANY, ANY, ANY, 4));
  report_end(esb);
endtask

// Normal mode, Discard Exchange: sequence 1 is open at SEQ_CNT 10 when the
// exchange is discarded without reading its SSB (0 a gap of sequence 2,
// ABTS; 1 the same, ABORT_EXCHANGE; 2 sequence 3 refused at the limit of
// two, sequence 2 open at 3; 3 sequence 2 times out). The highest counted
// is 10. The SSB of each unread sequence stays out of the free list until
// the abort.
task automatic test_highest_unread(int how);
  int esb;
  int ssb_b;
  int free_open;
  int free_discarded;
  int free_aborted;
  bit [15:0] ox_id;
  ox_id = 16'h4400 + 16'(how);
  begin_test($sformatf("ABORTED highest SEQ_CNT, sequence closed unread, case %0d", how));
  manual_time = 1'b1;
  manual_now  = 16'(T_OPEN);
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b0, E_D_TOV));
  open_exchange(esb, ox_id, `CFX_POLICY_DISCARD_EXCH);
  for (int cnt = 0; cnt <= 10; cnt++)
    void'(send(seq_frame(SID_A, ox_id, esb, 8'd1, cnt, cnt, cnt == 0, 0)));
  wait_idle();
  void'(last_arm());
  for (int cnt = 0; cnt <= 1 + int'(how == 2); cnt++)
    void'(send(seq_frame(SID_A, ox_id, esb, 8'd2, cnt, 32 + cnt, cnt == 0, 0)));
  wait_idle();
  ssb_b = last_arm();
  gather();
  free_open = int'(dut.free_count);
  case (how)
    0, 1: begin
      void'(send(seq_frame(SID_A, ox_id, esb, 8'd2, 3, 35, 0, 0)));
      gather();
      void'(want_event("gap of sequence 2", `CFX_CPL_SEQ_DISCARDED, 1));
    end
    2: begin
      void'(send(seq_frame(SID_A, ox_id, esb, 8'd3, 0, 64, 1, 0)));
      gather();
      void'(want_event("sequence 3 at the limit", `CFX_CPL_LIMIT, 3));
      void'(want_event("sequence 3 at the limit", `CFX_CPL_SEQ_DISCARDED, 1));
    end
    default: begin
      manual_now = 16'(T_OPEN + E_D_TOV + 1);
      send_check(ssb_b, SLOT_OPEN);
      gather();
      void'(want_event("timeout of sequence 2", `CFX_CPL_SEQ_DISCARDED, 1));
    end
  endcase
  wait_idle();
  free_discarded = int'(dut.free_count);
  if (how == 1) host_op(`CFX_CMD_ABORT_EXCHANGE, esb, 32'h7600 + esb);
  else void'(send(abts_frame(ox_id, esb)));
  gather();
  wait_idle();
  free_aborted = int'(dut.free_count);
  void'(want_event("abort of the discarding exchange", `CFX_CPL_ABORTED, ANY, ANY, ANY, 10));
  // two sequences open; the discard returns the one it read, except at the limit
  if (free_discarded != free_open + (how == 2 ? 0 : 1) || free_aborted != free_open + 2)
    fail($sformatf(
         "free SSBs %0d with two open, %0d after the discard, %0d after the abort; expected %0d and %0d",
         free_open,
         free_discarded,
         free_aborted,
         free_open + (how == 2 ? 0 : 1),
         free_open + 2
         ));
  report_end(esb);
endtask

// ---- First frames missing against the limit --------------------------------------------------
// CONCURRENT_SEQ 1, held by a sequence of another exchange. Exchange X gets
// an unflagged frame of a new SEQ_ID: in normal mode at SEQ_CNT 1 (first
// frames 0 to 0 missing), in continuously increasing mode at its next
// SEQ_CNT 1 (an empty range, written 1 to 0). The FIRST_MISSING loss comes
// before the limit outcome; under Discard Exchange it discards the exchange
// and no LIMIT is written.
task automatic test_first_missing_limit(bit ci, int policy);
  int esb;
  int other;
  int loss;
  bit [15:0] ox_id;
  ox_id = 16'h4500 + (ci ? 16'h10 : 16'h0) + 16'(policy);
  begin_test($sformatf("first frames missing at the limit, ci %0d, policy %0d", ci, policy));
  install_login(SLOT_A, SID_A, make_param(2112, 1, 2, 7, 1'b0, ci));
  open_exchange(esb, ox_id, policy);
  open_exchange(other, ox_id + 16'h100, `CFX_POLICY_PROCESS);
  void'(send(seq_frame(SID_A, ox_id + 16'h100, other, 8'd2, ci ? 1 : 0, 0, 1, 0)));
  gather();
  if (seq_count[SLOT_A] != 1) fail($sformatf("login count %0d, expected 1", seq_count[SLOT_A]));

  void'(send(seq_frame(SID_A, ox_id, esb, 8'd2, 1, 1, 0, 0)));
  gather();
  loss = want_event("unflagged opener", `CFX_CPL_LOSS, 2, `CFX_LOSS_FIRST_MISSING, ci ? 1 : 0, 0);
  if (policy == `CFX_POLICY_DISCARD_EXCH) begin
    want_none("unflagged opener, Discard Exchange", `CFX_CPL_LIMIT);
    want_drops("unflagged opener, Discard Exchange", '{`CFX_DROP_DISCARD});
    void'(send(seq_frame(SID_A, ox_id, esb, 8'd4, ci ? 2 : 0, 8, 1, 1)));
    gather();
    want_drops("next frame of the discarded exchange", '{`CFX_DROP_DISCARD});
  end else begin
    void'(want_event("unflagged opener", `CFX_CPL_LIMIT, 2, ANY, ANY, ANY, loss));
    want_drops("unflagged opener", '{`CFX_DROP_LIMIT});
  end
  host_op(`CFX_CMD_CLOSE_EXCHANGE, other, 32'h7800);
  report_end(esb);
endtask

// ---- Initiative from a rejected end frame ------------------------------------------------------
// An exchange opened without the initiative; the end frame of a sequence
// carries the initiative flag and is not accepted: 0 longer than RX_SIZE,
// 1 at the wrong offset, 2 the frame that reveals a gap under Discard
// Sequence. A transmit start then fails with INITIATIVE.
task automatic test_initiative_rejected(int how);
  int esb;
  frame_t f;
  bit [15:0] ox_id;
  ox_id = 16'h4600 + 16'(how);
  begin_test($sformatf("initiative from a rejected end frame, case %0d", how));
  install_login(SLOT_A, SID_A, make_param(256));
  open_tx_exchange(esb, ox_id, 1'b0,
                   how == 2 ? `CFX_POLICY_DISCARD_SEQ : `CFX_POLICY_PROCESS);
  host_op(`CFX_CMD_POST_BUFFER, esb, 32'h5000 + esb, make_bufd(65536));
  void'(send(seq_frame(SID_A, ox_id, esb, 8'd2, 0, 0, 1, 0)));
  gather();
  f = seq_frame(SID_A, ox_id, esb, 8'd2, how == 2 ? 2 : 1, how == 1 ? 9 : 1, 0, 1,
                how == 0 ? 512 : 64);
  f.seq_init = 1'b1;
  void'(send(f));
  gather();
  want_drops("end frame", '{how == 0 ? `CFX_DROP_OVERSIZE : how == 1 ? `CFX_DROP_OFFSET :
                           `CFX_DROP_DISCARD});
  tx_start(esb, 32'hA600 + 32'(how), 2);
  gather();
  void'(want_event("start after the rejected end frame", `CFX_CPL_COMMAND_ERROR, ANY,
                   `CFX_CMDERR_INITIATIVE));
  if (answer_log.size() != 1 || answer_log[0].ok) fail("the start was answered ok");
  answer_log.delete();
  report_end(esb);
endtask

// ---- ABTS naming no exchange, login removed in its window ------------------------------------------
task automatic test_abts_stale_login();
  frame_t f;
  begin_test("ABTS naming no exchange, login removed in its window");
  install_login(SLOT_A, SID_A, make_param());
  f = abts_frame(16'h4700, 16'hFFFF, 32);
  f.window = 60;
  void'(send(f));
  while (ops_driven % 2 == 0) @(posedge clk);
  repeat (5) @(posedge clk);
  remove_login(SLOT_A);
  gather();
  want_drops("ABTS", '{`CFX_DROP_NO_LOGIN});
  if (seen_writes != 0) fail("the ABTS was written to the unsolicited ring");
  end_test();
endtask

task automatic run_report_tests();
  test_held_single_frame(1'b0, 0);
  test_held_single_frame(1'b0, 1);
  test_held_single_frame(1'b0, 2);
  test_held_single_frame(1'b1, 2);
  test_highest_two_leading();
  test_highest_discarding_start();
  for (int how = 0; how < 4; how++) test_highest_unread(how);
  test_first_missing_limit(1'b0, `CFX_POLICY_DISCARD_EXCH);
  for (int p = 0; p < 3; p++) test_first_missing_limit(1'b1, p);
  for (int how = 0; how < 3; how++) test_initiative_rejected(how);
  test_abts_stale_login();
endtask
