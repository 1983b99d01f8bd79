// ============================================================================
// tracker_tx_tests.svh : transmit start, end and stop tests
// ============================================================================

// ---- Transmit sequencer stand-in ---------------------------------------------------------
// Starts and ends are driven from queues as the sequencer would send them;
// answers and stops are logged.
typedef struct {
  int slot;
  int rx_id;
  bit [31:0] tag;
} tx_start_t;

typedef struct {
  bit frame_only;
  int rx_id;
  bit [31:0] tag;
  bit [7:0] opcode;
  bit [7:0] status;
  bit [3:0] flags;
  bit [7:0] seq_id;
  bit [15:0] first;
  bit [15:0] last;
  bit [31:0] bytes;
  bit [15:0] ox_id;
  bit [23:0] d_id;
  int login_slot;
} tx_end_t;

typedef struct {
  int slot;
  bit ok;
  int seq_id;
  int seq_cnt;
  int ox_id;
  int d_id;
  int frame_size;
  int login_slot;
  int concurrent;
} tx_answer_t;

tx_start_t  start_queue[$];
tx_end_t    end_queue  [$];
tx_answer_t answer_log [$];
int         stop_log   [$];
int         stop_seq_log[$];
int         tx_wait_max;

localparam int TX_SEQ_INIT = 1 << `CFX_TX_FLAG_SEQ_INIT;
localparam int TX_LAST_SEQ = 1 << `CFX_TX_FLAG_LAST_SEQ;
localparam int TX_FIRST_SEQ = 1 << `CFX_TX_FLAG_FIRST_SEQ;

task automatic drive_start();
  tx_start_t r;
  int wait_cycles;
  forever begin
    @(negedge clk);
    s_start_valid = 1'b0;
    if (rst || start_queue.size() == 0) continue;
    r = start_queue.pop_front();
    s_start_valid = 1'b1;
    s_start_slot  = 4'(r.slot);
    s_start_rx_id = 12'(r.rx_id);
    s_start_tag   = r.tag;
    wait_cycles   = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (rst) break;
    end while (!s_start_ready);
    if (wait_cycles > tx_wait_max) tx_wait_max = wait_cycles;
    #1;
    s_start_valid = 1'b0;
  end
endtask

task automatic drive_end();
  tx_end_t r;
  int wait_cycles;
  forever begin
    @(negedge clk);
    s_end_valid = 1'b0;
    if (rst || end_queue.size() == 0) continue;
    r = end_queue.pop_front();
    s_end_valid         = 1'b1;
    s_end_frame_only    = r.frame_only;
    s_end_rx_id         = 16'(r.rx_id);
    s_end_tag           = r.tag;
    s_end_opcode        = r.opcode;
    s_end_status        = r.status;
    s_end_flags         = r.flags;
    s_end_seq_id        = r.seq_id;
    s_end_first_seq_cnt = r.first;
    s_end_last_seq_cnt  = r.last;
    s_end_bytes         = r.bytes;
    s_end_ox_id         = r.ox_id;
    s_end_d_id          = r.d_id;
    s_end_login_slot    = 9'(r.login_slot);
    wait_cycles         = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (rst) break;
    end while (!s_end_ready);
    if (wait_cycles > tx_wait_max) tx_wait_max = wait_cycles;
    #1;
    s_end_valid = 1'b0;
  end
endtask

always @(posedge clk) begin
  if (rst) begin
    start_queue.delete();
    end_queue.delete();
    answer_log.delete();
    stop_log.delete();
    stop_seq_log.delete();
  end else begin
    if (m_started_valid) begin
      tx_answer_t a;
      a.slot       = int'(m_started_slot);
      a.ok         = m_started_ok;
      a.seq_id     = int'(m_started_seq_id);
      a.seq_cnt    = int'(m_started_seq_cnt);
      a.ox_id      = int'(m_started_ox_id);
      a.d_id       = int'(m_started_d_id);
      a.frame_size = int'(m_started_frame_size);
      a.login_slot = int'(m_started_login_slot);
      a.concurrent = int'(m_started_concurrent);
      answer_log.push_back(a);
    end
    if (m_stop_valid) begin
      stop_log.push_back(int'(m_stop_rx_id));
      stop_seq_log.push_back(int'(m_stop_seq_id));
    end
  end
end

initial begin
  s_start_valid = 1'b0;
  s_end_valid   = 1'b0;
  tx_wait_max   = 0;
  fork
    drive_start();
    drive_end();
  join_none
end

function automatic bit tx_busy();
  return start_queue.size() != 0 || end_queue.size() != 0 || s_start_valid || s_end_valid;
endfunction

// ---- Stimulus and checks ------------------------------------------------------------------
function automatic void tx_start(int rx_id, bit [31:0] tag, int slot = 0);
  tx_start_t r;
  r.slot  = slot;
  r.rx_id = rx_id;
  r.tag   = tag;
  start_queue.push_back(r);
endfunction

function automatic void tx_end(int rx_id, bit [31:0] tag, int status, int flags, int seq_id,
                               int first, int last, int bytes, bit [15:0] ox_id,
                               int login_slot = SLOT_A);
  tx_end_t r;
  r.frame_only = 1'b0;
  r.rx_id      = rx_id;
  r.tag        = tag;
  r.opcode     = `CFX_CMD_SEND_SEQUENCE;
  r.status     = 8'(status);
  r.flags      = 4'(flags);
  r.seq_id     = 8'(seq_id);
  r.first      = 16'(first);
  r.last       = 16'(last);
  r.bytes      = 32'(bytes);
  r.ox_id      = ox_id;
  r.d_id       = SID_A;
  r.login_slot = login_slot;
  end_queue.push_back(r);
endfunction

function automatic void expect_answer(bit ok, int seq_id = ANY, int seq_cnt = ANY,
                                      int ox_id = ANY, int slot = ANY, int frame_size = 2112,
                                      int concurrent = 255);
  tx_answer_t a;
  checks++;
  if (answer_log.size() == 0) begin
    fail($sformatf("missing start answer ok %0d", ok));
    return;
  end
  a = answer_log.pop_front();
  if (a.ok != ok || (slot != ANY && a.slot != slot) ||
      (ok && ((seq_id != ANY && a.seq_id != seq_id) || (seq_cnt != ANY && a.seq_cnt != seq_cnt) ||
              (ox_id != ANY && a.ox_id != ox_id) || a.d_id != int'(SID_A) ||
              a.login_slot != SLOT_A || a.frame_size != frame_size ||
              a.concurrent != concurrent)))
    fail($sformatf(
         "start answer ok %0d slot %0d seq %0d cnt %0d ox %h d_id %h login %0d size %0d limit %0d, expected ok %0d slot %0d seq %0d cnt %0d ox %h",
         a.ok,
         a.slot,
         a.seq_id,
         a.seq_cnt,
         a.ox_id,
         a.d_id,
         a.login_slot,
         a.frame_size,
         a.concurrent,
         ok,
         slot,
         seq_id,
         seq_cnt,
         ox_id
         ));
endfunction

// The stop names the exchange and its active sequence.
function automatic void expect_stop(int esb, int seq_id);
  checks++;
  if (stop_log.size() == 0) fail($sformatf("missing stop of exchange %0d", esb));
  else if (stop_log[0] != esb || stop_seq_log[0] != seq_id)
    fail($sformatf(
         "stop of %0d sequence %0d, expected %0d sequence %0d",
         stop_log[0],
         stop_seq_log[0],
         esb,
         seq_id
         ));
  if (stop_log.size() != 0) begin
    void'(stop_log.pop_front());
    void'(stop_seq_log.pop_front());
  end
endfunction

function automatic void expect_tx_quiet();
  checks++;
  if (answer_log.size() != 0) fail($sformatf("%0d unexpected start answers", answer_log.size()));
  if (stop_log.size() != 0) fail($sformatf("unexpected stop of %0d", stop_log[0]));
  answer_log.delete();
  stop_log.delete();
  stop_seq_log.delete();
endfunction

// A refused start writes COMMAND_ERROR with the command's tag and opcode.
function automatic void expect_refusal(int reason, int esb, bit [31:0] tag);
  bit [255:0] e;
  e = expect_event(`CFX_CPL_COMMAND_ERROR, reason, ANY, ANY, ANY, ANY, 0, 0, esb);
  if (e[`CFX_CPL_CMD_TAG] != tag || e[`CFX_CPL_CMD_OPCODE] != `CFX_CMD_SEND_SEQUENCE)
    fail($sformatf("refusal tag %h opcode %h", e[`CFX_CPL_CMD_TAG], e[`CFX_CPL_CMD_OPCODE]));
  expect_answer(1'b0);
endfunction

// TX_DONE of a SEND_SEQUENCE: every field as the end request gave it.
function automatic void expect_done(int esb, bit [31:0] tag, int status, int seq_id, int first,
                                    int last, int bytes, bit [15:0] ox_id, int flags_value);
  bit [255:0] e;
  e = expect_event(`CFX_CPL_TX_DONE, status, seq_id, first, last, bytes, 8'h7F, flags_value, esb);
  if (e[`CFX_CPL_OX_ID] != ox_id || e[`CFX_CPL_S_ID] != SID_A ||
      e[`CFX_CPL_LOGIN_SLOT] != 16'(SLOT_A) || e[`CFX_CPL_CMD_TAG] != tag ||
      e[`CFX_CPL_CMD_OPCODE] != `CFX_CMD_SEND_SEQUENCE || e[`CFX_CPL_SLOT] != 0 ||
      e[`CFX_CPL_PHASE] != 0)
    fail($sformatf(
         "TX_DONE ox %h s_id %h login %0d tag %h opcode %h",
         e[`CFX_CPL_OX_ID],
         e[`CFX_CPL_S_ID],
         e[`CFX_CPL_LOGIN_SLOT],
         e[`CFX_CPL_CMD_TAG],
         e[`CFX_CPL_CMD_OPCODE]
         ));
endfunction

// Opens an exchange with a single-frame command whose sequence initiative
// flag is given; posts no buffer.
task automatic open_tx_exchange(output int esb, input bit [15:0] ox_id, input bit seq_init,
                                input int policy = `CFX_POLICY_PROCESS);
  frame_t f;
  int n;
  f = command_frame(SID_A, ox_id, 8'd1, policy);
  f.seq_init = seq_init;
  n = send(f);
  wait_idle();
  esb = esb_of(SID_A, ox_id);
  if (esb < 0) begin
    fail("exchange did not open");
    esb = 0;
  end
  expect_frame(n, `CFX_DEST_RING, `CFX_MODE_HOLD, esb);
  expect_verdict(n, 1'b1, 32);
  expect_event(`CFX_CPL_NEW_EXCHANGE, ANY, ANY, ANY, ANY, ANY, 0, 0, esb);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 1, 0, 0, 32, F_SEQ_INIT | F_LOSS,
                     seq_init ? F_SEQ_INIT : 0));
  expect_outcome(0);
  expect_commit(1'b1);
endtask

// One frame that is a whole sequence, through the ring, with the given flags.
task automatic receive_sequence(int esb, bit [15:0] ox_id, int seq_id, int seq_cnt,
                                bit seq_init, bit last_seq = 1'b0);
  frame_t f;
  int n;
  f = seq_frame(SID_A, ox_id, esb, 8'(seq_id), seq_cnt, 0, 1, 1, 40);
  f.rel_off = 1'b0;
  f.seq_init = seq_init;
  f.last_seq = last_seq;
  n = send(f);
  wait_idle();
  expect_frame(n, `CFX_DEST_RING, `CFX_MODE_HOLD, esb);
  expect_verdict(n, 1'b1, 40);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, seq_id, seq_cnt, seq_cnt, 40,
                     F_SEQ_INIT | F_LOSS | F_LAST_SEQ, (seq_init ? F_SEQ_INIT : 0) |
                     (last_seq ? F_LAST_SEQ : 0)));
  expect_outcome(0);
  if (last_seq) expect_delete(esb);
endtask

// ---- Start decisions ------------------------------------------------------------------------
task automatic test_tx_start();
  int esb;
  int esb2;
  int unused_esb;
  begin_test("transmit start decisions");
  install_login(SLOT_A, SID_A, make_param(1024, 17));

  // RX_ID: an index out of range, then an index with no exchange
  tx_start(EXCHANGES + 3, 32'hA001, 1);
  wait_idle();
  expect_refusal(`CFX_CMDERR_RX_ID, EXCHANGES + 3, 32'hA001);
  open_tx_exchange(esb, 16'h3100, 1'b0);
  unused_esb = (esb + 7) % EXCHANGES;
  tx_start(unused_esb, 32'hA002, 2);
  wait_idle();
  expect_refusal(`CFX_CMDERR_RX_ID, unused_esb, 32'hA002);

  // an exchange opened without the initiative refuses, until a received
  // sequence passes it
  tx_start(esb, 32'hA003, 3);
  wait_idle();
  expect_refusal(`CFX_CMDERR_INITIATIVE, esb, 32'hA003);
  receive_sequence(esb, 16'h3100, 2, 0, 1'b0);
  tx_start(esb, 32'hA004, 4);
  wait_idle();
  expect_refusal(`CFX_CMDERR_INITIATIVE, esb, 32'hA004);
  receive_sequence(esb, 16'h3100, 3, 0, 1'b1);
  tx_start(esb, 32'hA005, 5);
  wait_idle();
  // first transmitted sequence: SEQ_ID 1, normal mode SEQ_CNT 0, the
  // exchange's peer, frame size and concurrent-sequence limit
  expect_answer(1'b1, 1, 0, 16'h3100, 5, 1024, 17);

  // a second start while the first is active
  tx_start(esb, 32'hA006, 6);
  wait_idle();
  expect_refusal(`CFX_CMDERR_STATE, esb, 32'hA006);

  // the active sequence ends without passing the initiative; the next one
  // takes the next SEQ_ID
  tx_end(esb, 32'hA005, 0, TX_FIRST_SEQ, 1, 0, 2, 3000, 16'h3100);
  wait_idle();
  expect_done(esb, 32'hA005, 0, 1, 0, 2, 3000, 16'h3100, F_SEQ_ID_VALID);
  tx_start(esb, 32'hA007, 7);
  wait_idle();
  expect_answer(1'b1, 2, 0, 16'h3100, 7, 1024, 17);

  // an end that passes the initiative
  tx_end(esb, 32'hA007, 0, TX_SEQ_INIT, 2, 0, 0, 10, 16'h3100);
  wait_idle();
  expect_done(esb, 32'hA007, 0, 2, 0, 0, 10, 16'h3100, F_SEQ_ID_VALID | F_SEQ_INIT);
  tx_start(esb, 32'hA008, 8);
  wait_idle();
  expect_refusal(`CFX_CMDERR_INITIATIVE, esb, 32'hA008);

  // STATE: aborting; TERMINATED after the login is removed
  receive_sequence(esb, 16'h3100, 4, 0, 1'b1);
  host_op(`CFX_CMD_ABORT_EXCHANGE, esb, 32'hB001);
  wait_idle();
  void'(expect_event(`CFX_CPL_ABORTED, ANY, ANY, ANY, ANY, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_COMMAND_DONE));
  expect_delete(esb);
  tx_start(esb, 32'hA009, 9);
  wait_idle();
  expect_refusal(`CFX_CMDERR_STATE, esb, 32'hA009);
  close_exchange(esb, 1'b1);

  open_tx_exchange(esb2, 16'h3200, 1'b1);
  remove_login(SLOT_A);
  term_queue.push_back(esb2);
  wait_idle();
  void'(expect_event(`CFX_CPL_TERMINATED, ANY, ANY, ANY, ANY, ANY, 0, 0, esb2));
  expect_delete(esb2);
  tx_start(esb2, 32'hA00A, 10);
  wait_idle();
  expect_refusal(`CFX_CMDERR_TERMINATED, esb2, 32'hA00A);
  close_exchange(esb2, 1'b1);
  expect_tx_quiet();
  end_test();
endtask

// ---- End decisions --------------------------------------------------------------------------
task automatic test_tx_end();
  int esb;
  bit [255:0] e;
  tx_end_t r;
  begin_test("transmit end decisions");
  install_login(SLOT_A, SID_A, make_param());
  open_tx_exchange(esb, 16'h3300, 1'b1);

  // a read error with LAST_SEQ and SEQ_INIT asked changes neither
  tx_start(esb, 32'hC001);
  wait_idle();
  expect_answer(1'b1, 1, 0);
  tx_end(esb, 32'hC001, 1, TX_LAST_SEQ | TX_SEQ_INIT, 1, 0, 0, 2048, 16'h3300);
  wait_idle();
  expect_done(esb, 32'hC001, 1, 1, 0, 0, 2048, 16'h3300, F_SEQ_ID_VALID);

  // LAST_SEQ and SEQ_INIT sent: the exchange ends and its tag is deleted
  tx_start(esb, 32'hC002);
  wait_idle();
  expect_answer(1'b1, 2, 0);
  tx_end(esb, 32'hC002, 0, TX_LAST_SEQ | TX_SEQ_INIT, 2, 0, 4, 5000, 16'h3300);
  wait_idle();
  expect_done(esb, 32'hC002, 0, 2, 0, 4, 5000, 16'h3300,
              F_SEQ_ID_VALID | F_LAST_SEQ | F_SEQ_INIT | F_ENDED);
  expect_delete(esb);
  tx_start(esb, 32'hC003);
  wait_idle();
  expect_refusal(`CFX_CMDERR_STATE, esb, 32'hC003);
  close_exchange(esb, 1'b1);

  // SEND_FRAME: no exchange state, the header fields given, RX_ID FFFFh of a
  // reply outside any exchange included
  r.frame_only = 1'b1;
  r.rx_id      = 16'hFFFF;
  r.tag        = 32'hC004;
  r.opcode     = `CFX_CMD_SEND_FRAME;
  r.status     = 8'd0;
  r.flags      = 4'd0;
  r.seq_id     = 8'h5A;
  r.first      = 16'h1234;
  r.last       = 16'h1234;
  r.bytes      = 32'd77;
  r.ox_id      = 16'h4321;
  r.d_id       = 24'h0C0003;
  r.login_slot = 0;
  end_queue.push_back(r);
  wait_idle();
  e = expect_event(`CFX_CPL_TX_DONE, 0, 8'h5A, 16'h1234, 16'h1234, 77, 8'h7F, F_SEQ_ID_VALID,
                   16'hFFFF);
  if (e[`CFX_CPL_OX_ID] != 16'h4321 || e[`CFX_CPL_S_ID] != 24'h0C0003 ||
      e[`CFX_CPL_LOGIN_SLOT] != 0 || e[`CFX_CPL_CMD_TAG] != 32'hC004 ||
      e[`CFX_CPL_CMD_OPCODE] != `CFX_CMD_SEND_FRAME)
    fail("SEND_FRAME TX_DONE fields");
  expect_tx_quiet();
  end_test();
endtask

// ---- Listing of a last-sequence end ---------------------------------------------------------
// An end with LAST_SEQ and status 0 is listed to the lookup with its ESB index
// and tag set until it leaves W, and waits at issue while the lookup reports
// a header pass that could meet it. Other ends are neither listed nor held.
function automatic int listed_slot(int esb, int set);
  for (int slot = 0; slot < `CFX_TX_END_SLOTS; slot++)
  if (m_tx_end_valid[slot] && int'(m_tx_end_esb[slot*`CFX_ESB_W+:`CFX_ESB_W]) == esb &&
      int'(m_tx_end_set[slot*`CFX_TAG_SET_W+:`CFX_TAG_SET_W]) == set)
    return slot;
  return -1;
endfunction

task automatic test_tx_end_listed();
  int esb;
  int set;
  begin_test("transmit end listed to the lookup");
  install_login(SLOT_A, SID_A, make_param());
  open_tx_exchange(esb, 16'h3B00, 1'b1);
  set = ref_dpi_tag_set(int'(SID_A), 'h3B00, EXCH_LOG2);

  // an end without LAST_SEQ goes by; the report changes between clock edges
  @(negedge clk);
  s_meet_ahead = 1'b1;
  tx_start(esb, 32'hB101);
  wait_idle();
  expect_answer(1'b1, 1, 0);
  tx_end(esb, 32'hB101, 0, 0, 1, 0, 0, 100, 16'h3B00);
  wait_idle();
  expect_done(esb, 32'hB101, 0, 1, 0, 0, 100, 16'h3B00, F_SEQ_ID_VALID);
  checks++;
  if (m_tx_end_valid != '0) fail("an end without LAST_SEQ is listed");

  // a last sequence waits while a pass that could meet it is reported
  tx_start(esb, 32'hB102);
  wait_idle();
  expect_answer(1'b1, 2, 0);
  tx_end(esb, 32'hB102, 0, TX_LAST_SEQ, 2, 0, 0, 100, 16'h3B00);
  repeat (40) @(posedge clk);
  checks++;
  if (!s_end_valid || listed_slot(esb, set) < 0)
    fail($sformatf("a last-sequence end is taken or not listed (ESB %0d, set %0d)", esb, set));
  @(negedge clk);
  s_meet_ahead = 1'b0;
  wait_idle();
  expect_done(esb, 32'hB102, 0, 2, 0, 0, 100, 16'h3B00, F_SEQ_ID_VALID | F_LAST_SEQ | F_ENDED);
  expect_delete(esb);
  checks++;
  if (m_tx_end_valid != '0) fail("a last-sequence end stays listed after W");
  close_exchange(esb, 1'b1);
  expect_tx_quiet();
  end_test();
endtask

// ---- SEQ_CNT in both modes ------------------------------------------------------------------
task automatic test_tx_seq_cnt();
  int esb;
  begin_test("transmit SEQ_CNT, continuously increasing");
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1));
  // the command frame has SEQ_CNT 0, so the received sequence starts at 1
  open_tx_exchange(esb, 16'h3400, 1'b0);
  receive_sequence(esb, 16'h3400, 2, 1, 1'b1);
  tx_start(esb, 32'hD001);
  wait_idle();
  expect_answer(1'b1, 1, 2);

  // a stopped sequence that sent nothing leaves the next SEQ_CNT where it was
  tx_end(esb, 32'hD001, 2, 0, 1, 2, 1, 0, 16'h3400);
  wait_idle();
  expect_done(esb, 32'hD001, 2, 1, 2, 1, 0, 16'h3400, F_SEQ_ID_VALID);
  tx_start(esb, 32'hD002);
  wait_idle();
  expect_answer(1'b1, 2, 2);

  // frames 2 to 6 sent; the peer's next sequence continues at 7
  tx_end(esb, 32'hD002, 0, TX_SEQ_INIT, 2, 2, 6, 900, 16'h3400);
  wait_idle();
  expect_done(esb, 32'hD002, 0, 2, 2, 6, 900, 16'h3400, F_SEQ_ID_VALID | F_SEQ_INIT);
  receive_sequence(esb, 16'h3400, 3, 7, 1'b1);
  tx_start(esb, 32'hD003);
  wait_idle();
  expect_answer(1'b1, 3, 8);

  // a counter that wraps
  tx_end(esb, 32'hD003, 0, 0, 3, 8, 16'hFFFF, 100, 16'h3400);
  wait_idle();
  expect_done(esb, 32'hD003, 0, 3, 8, 16'hFFFF, 100, 16'h3400, F_SEQ_ID_VALID);
  tx_start(esb, 32'hD004);
  wait_idle();
  expect_answer(1'b1, 4, 0);
  tx_end(esb, 32'hD004, 0, 0, 4, 0, 0, 10, 16'h3400);
  wait_idle();
  expect_done(esb, 32'hD004, 0, 4, 0, 0, 10, 16'h3400, F_SEQ_ID_VALID);
  close_exchange(esb);
  expect_tx_quiet();
  end_test();
endtask

// ---- Received frames behind the next SEQ_CNT -----------------------------------------------
// LOSS entry of a gap in sequence seq_id, taken wherever it sits in the log.
function automatic bit [255:0] expect_loss_entry(int seq_id, int first, int last);
  bit [`CFX_PLOP_W-1:0] p;
  bit [255:0] e;
  p = take_plop(`CFX_PL_EVENT, `CFX_CPL_LOSS);
  e = p[`CFX_PLOP_EVENT];
  if (e[`CFX_CPL_REASON] != `CFX_LOSS_GAP || e[`CFX_CPL_SEQ_ID] != 8'(seq_id) ||
      e[`CFX_CPL_SEQ_CNT_FIRST] != 16'(first) || e[`CFX_CPL_SEQ_CNT_LAST] != 16'(last))
    fail($sformatf(
         "LOSS reason %0d seq %0d cnt %0d..%0d, expected gap seq %0d cnt %0d..%0d",
         e[`CFX_CPL_REASON],
         e[`CFX_CPL_SEQ_ID],
         e[`CFX_CPL_SEQ_CNT_FIRST],
         e[`CFX_CPL_SEQ_CNT_LAST],
         seq_id,
         first,
         last
         ));
  return e;
endfunction

// A received sequence that ends behind a transmit end leaves the next SEQ_CNT
// at that end. One that passes the value it opened after by more than half
// the counter range still moves it.
task automatic test_tx_seq_cnt_behind();
  int esb;
  int n[4];
  bit [`CFX_PLOP_W-1:0] p;
  bit [255:0] e;
  begin_test("transmit SEQ_CNT, received frames behind the next SEQ_CNT");
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1));
  open_tx_exchange(esb, 16'h3A00, 1'b1);
  host_op(`CFX_CMD_POST_BUFFER, esb, 32'h5A00, make_bufd(1 << 20));
  wait_idle();
  void'(expect_event(`CFX_CPL_COMMAND_DONE));
  tx_start(esb, 32'hE001);
  wait_idle();
  expect_answer(1'b1, 1, 1);

  // the peer opens a sequence at SEQ_CNT 1 while A is active
  n[0] = send(seq_frame(SID_A, 16'h3A00, esb, 8'd2, 1, 0, 1, 0));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 0);
  expect_verdict(n[0], 1'b1, 64);
  expect_outcome(0);

  // A ends at 000Ch, then the peer's sequence ends at 2
  tx_end(esb, 32'hE001, 0, 0, 1, 1, 12, 3000, 16'h3A00);
  wait_idle();
  expect_done(esb, 32'hE001, 0, 1, 1, 12, 3000, 16'h3A00, F_SEQ_ID_VALID);
  n[1] = send(seq_frame(SID_A, 16'h3A00, esb, 8'd2, 2, 1, 0, 1));
  wait_idle();
  expect_frame(n[1], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 64);
  expect_verdict(n[1], 1'b1, 64);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 1, 2, 128, F_LOSS | F_RING, 0, esb));
  expect_outcome(0);
  tx_start(esb, 32'hE002);
  wait_idle();
  expect_answer(1'b1, 2, 13);
  tx_end(esb, 32'hE002, 0, 0, 2, 13, 20, 800, 16'h3A00);
  wait_idle();
  expect_done(esb, 32'hE002, 0, 2, 13, 20, 800, 16'h3A00, F_SEQ_ID_VALID);

  // gaps carry a sequence from 21 to 40021, more than half the range
  n[0] = send(seq_frame(SID_A, 16'h3A00, esb, 8'd3, 21, 0, 1, 0));
  n[1] = send(seq_frame(SID_A, 16'h3A00, esb, 8'd3, 20021, 1, 0, 0));
  n[2] = send(seq_frame(SID_A, 16'h3A00, esb, 8'd3, 40020, 2, 0, 0));
  n[3] = send(seq_frame(SID_A, 16'h3A00, esb, 8'd3, 40021, 3, 0, 1));
  wait_idle();
  void'(expect_loss_entry(3, 22, 20020));
  void'(expect_loss_entry(3, 20022, 40019));
  p = take_plop(`CFX_PL_EVENT, `CFX_CPL_SEQ_DELIVERED);
  e = p[`CFX_PLOP_EVENT];
  if (e[`CFX_CPL_SEQ_ID] != 8'd3 || e[`CFX_CPL_SEQ_CNT_FIRST] != 16'd21 ||
      e[`CFX_CPL_SEQ_CNT_LAST] != 16'd40021)
    fail($sformatf(
         "SEQ_DELIVERED seq %0d cnt %0d..%0d, expected seq 3 cnt 21..40021",
         e[`CFX_CPL_SEQ_ID],
         e[`CFX_CPL_SEQ_CNT_FIRST],
         e[`CFX_CPL_SEQ_CNT_LAST]
         ));
  for (int i = 0; i < 4; i++) begin
    void'(take_plop(`CFX_PL_FRAME, ANY, n[i]));
    p = take_plop(`CFX_PL_VERDICT, ANY, n[i]);
    if (!p[`CFX_PLOP_WRITE]) fail($sformatf("frame %0d of the gap chain not written", i));
    expect_outcome(0);
  end
  expect_quiet();
  tx_start(esb, 32'hE003);
  wait_idle();
  expect_answer(1'b1, 3, 40022);
  tx_end(esb, 32'hE003, 0, 0, 3, 40022, 40022, 10, 16'h3A00);
  wait_idle();
  expect_done(esb, 32'hE003, 0, 3, 40022, 40022, 10, 16'h3A00, F_SEQ_ID_VALID);
  close_exchange(esb);
  expect_tx_quiet();
  end_test();
endtask

// ---- Aborts, terminations and closes while a sequence is active -----------------------------
task automatic test_tx_wait();
  int esb;
  int n;
  frame_t f;
  bit [255:0] e;
  begin_test("transmit wait for abort, terminate and close");
  install_login(SLOT_A, SID_A, make_param());

  // ABORT_EXCHANGE during the second sequence: done at once, the stop names
  // that sequence, ABORTED after TX_DONE
  open_tx_exchange(esb, 16'h3500, 1'b1);
  tx_start(esb, 32'hE000);
  wait_idle();
  expect_answer(1'b1, 1, 0);
  tx_end(esb, 32'hE000, 0, 0, 1, 0, 0, 8, 16'h3500);
  wait_idle();
  expect_done(esb, 32'hE000, 0, 1, 0, 0, 8, 16'h3500, F_SEQ_ID_VALID);
  tx_start(esb, 32'hE001);
  wait_idle();
  expect_answer(1'b1, 2, 0);
  host_op(`CFX_CMD_ABORT_EXCHANGE, esb, 32'hB101);
  wait_idle();
  void'(expect_event(`CFX_CPL_COMMAND_DONE));
  expect_delete(esb);
  expect_stop(esb, 2);
  expect_quiet();
  tx_end(esb, 32'hE001, 2, TX_LAST_SEQ, 2, 0, 2, 4096, 16'h3500);
  wait_idle();
  expect_done(esb, 32'hE001, 2, 2, 0, 2, 4096, 16'h3500, F_SEQ_ID_VALID);
  // the command frame (SEQ_CNT 0) is the last delivered and the highest
  void'(expect_event(`CFX_CPL_ABORTED, ANY, 1, 1, 0, ANY, F_SEQ_ID_VALID, F_SEQ_ID_VALID, esb));
  close_exchange(esb, 1'b1);

  // ABTS: the frame goes to the ring, ABORTED follows TX_DONE
  open_tx_exchange(esb, 16'h3600, 1'b1);
  tx_start(esb, 32'hE002);
  wait_idle();
  expect_answer(1'b1, 1, 0);
  f = data_frame(SID_A, 16'h3600, 8'd0, 0, 0);
  f.cls = `CFX_CLASS_ABTS;
  f.rx_id = 16'(esb);
  f.rel_off = 1'b0;
  n = send(f);
  wait_idle();
  expect_frame(n, `CFX_DEST_RING, `CFX_MODE_HOLD);
  expect_verdict(n, 1'b1);
  expect_outcome(0);
  expect_delete(esb);
  expect_stop(esb, 1);
  expect_quiet();
  // its last frame had begun: sent whole, but the exchange no longer ends
  tx_end(esb, 32'hE002, 0, TX_LAST_SEQ | TX_SEQ_INIT, 1, 0, 0, 20, 16'h3600);
  wait_idle();
  expect_done(esb, 32'hE002, 0, 1, 0, 0, 20, 16'h3600,
              F_SEQ_ID_VALID | F_LAST_SEQ | F_SEQ_INIT);
  void'(expect_event(`CFX_CPL_ABORTED, ANY, 1, 1, 0, ANY, F_SEQ_ID_VALID, F_SEQ_ID_VALID, esb));
  close_exchange(esb, 1'b1);

  // CLOSE_EXCHANGE: BUSY and a stop, with an open received sequence left alone
  open_tx_exchange(esb, 16'h3700, 1'b1);
  tx_start(esb, 32'hE003);
  wait_idle();
  expect_answer(1'b1, 1, 0);
  n = send(seq_frame(SID_A, 16'h3700, esb, 8'd2, 0, 0, 1, 0, 40));
  wait_idle();
  expect_frame(n, `CFX_DEST_RING, `CFX_MODE_HOLD, esb);
  expect_verdict(n, 1'b1);
  expect_outcome(0);
  host_op(`CFX_CMD_CLOSE_EXCHANGE, esb, 32'hB102);
  wait_idle();
  e = expect_event(`CFX_CPL_COMMAND_ERROR, `CFX_CMDERR_BUSY, ANY, ANY, ANY, ANY, 0, 0, esb);
  if (e[`CFX_CPL_CMD_TAG] != 32'hB102) fail("close BUSY tag");
  expect_stop(esb, 1);
  expect_quiet();
  if (seq_count[SLOT_A] != 1) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));
  tx_end(esb, 32'hE003, 2, 0, 1, 0, 0, 1000, 16'h3700);
  wait_idle();
  expect_done(esb, 32'hE003, 2, 1, 0, 0, 1000, 16'h3700, F_SEQ_ID_VALID);
  // the repeated close reports the open sequence and frees the exchange
  host_op(`CFX_CMD_CLOSE_EXCHANGE, esb, 32'hB103);
  wait_idle();
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_TIMEOUT, 2, 1, 1));
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 0, ANY, F_LOSS, F_LOSS));
  void'(expect_event(`CFX_CPL_COMMAND_DONE));
  expect_delete(esb);
  expect_free(esb);
  if (seq_count[SLOT_A] != 0) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));

  // an abort and then a terminate while the sequence is active: one stop, and
  // the terminate's entry replaces the abort's
  open_tx_exchange(esb, 16'h3A00, 1'b1);
  tx_start(esb, 32'hE005);
  wait_idle();
  expect_answer(1'b1, 1, 0);
  host_op(`CFX_CMD_ABORT_EXCHANGE, esb, 32'hB104);
  wait_idle();
  void'(expect_event(`CFX_CPL_COMMAND_DONE));
  expect_delete(esb);
  expect_stop(esb, 1);
  remove_login(SLOT_A);
  term_queue.push_back(esb);
  wait_idle();
  expect_quiet();
  expect_tx_quiet();
  tx_end(esb, 32'hE005, 2, 0, 1, 0, 0, 0, 16'h3A00);
  wait_idle();
  expect_done(esb, 32'hE005, 2, 1, 0, 0, 0, 16'h3A00, F_SEQ_ID_VALID);
  void'(expect_event(`CFX_CPL_TERMINATED, ANY, 1, 1, 0, ANY, F_SEQ_ID_VALID, F_SEQ_ID_VALID,
                     esb));
  close_exchange(esb, 1'b1);
  install_login(SLOT_A, SID_A, make_param());

  // reclaim terminate: TERMINATED after TX_DONE
  open_tx_exchange(esb, 16'h3800, 1'b1);
  tx_start(esb, 32'hE004);
  wait_idle();
  expect_answer(1'b1, 1, 0);
  remove_login(SLOT_A);
  term_queue.push_back(esb);
  wait_idle();
  expect_delete(esb);
  expect_stop(esb, 1);
  expect_quiet();
  // a second terminate finds it terminated and waits for nothing
  term_queue.push_back(esb);
  wait_idle();
  expect_quiet();
  expect_tx_quiet();
  tx_end(esb, 32'hE004, 0, TX_LAST_SEQ, 1, 0, 3, 6000, 16'h3800);
  wait_idle();
  expect_done(esb, 32'hE004, 0, 1, 0, 3, 6000, 16'h3800, F_SEQ_ID_VALID | F_LAST_SEQ);
  void'(expect_event(`CFX_CPL_TERMINATED, ANY, 1, 1, 0, ANY, F_SEQ_ID_VALID, F_SEQ_ID_VALID,
                     esb));
  close_exchange(esb, 1'b1);
  expect_tx_quiet();
  end_test();
endtask

// ---- Bounded service under receive traffic --------------------------------------------------
// Starts and ends wait a bounded time while headers and host commands stream.
task automatic test_tx_service();
  int esb;
  begin_test("transmit service under traffic");
  install_login(SLOT_A, SID_A, make_param());
  open_tx_exchange(esb, 16'h3900, 1'b1);
  host_op(`CFX_CMD_POST_BUFFER, esb, 32'h5000, make_bufd(1 << 20));
  wait_idle();
  void'(expect_event(`CFX_CPL_COMMAND_DONE));
  tx_wait_max = 0;
  for (int i = 0; i < 200; i++) void'(send(seq_frame(SID_A, 16'h3900, esb, 8'd2, i, i, i == 0, 0)));
  for (int i = 0; i < 8; i++) begin
    tx_start(esb, 32'hF000 + i);
    tx_end(esb, 32'hF000 + i, 0, 0, i + 1, 0, 0, 1, 16'h3900);
  end
  wait_idle();
  plop_log.delete();
  drop_log.delete();
  answer_log.delete();
  if (tx_wait_max > 40) fail($sformatf("a transmit request waited %0d cycles", tx_wait_max));
  reset_dut();
  expect_tx_quiet();
  end_test();
endtask

task automatic run_tx_tests();
  test_tx_start();
  test_tx_end();
  test_tx_end_listed();
  test_tx_seq_cnt();
  test_tx_seq_cnt_behind();
  test_tx_wait();
  test_tx_service();
endtask
