// ============================================================================
// tracker_tests.svh : directed and random sequence tracker tests
// ============================================================================

localparam bit [23:0] SID_A = 24'h0A0001;
localparam bit [23:0] SID_B = 24'h0B0002;
localparam int SLOT_A = 1;
localparam int SLOT_B = 2;

// ---- Scenario helpers ------------------------------------------------------------
// Single-frame unsolicited command that opens an exchange (ring, no buffer).
function automatic frame_t command_frame(bit [23:0] s_id, bit [15:0] ox_id, bit [7:0] seq_id,
                                         int policy = `CFX_POLICY_PROCESS, int length = 32);
  frame_t f;
  f = data_frame(s_id, ox_id, seq_id, 0, length);
  f.first_seq = 1'b1;
  f.end_seq = 1'b1;
  f.seq_init = 1'b1;
  f.sof = 1'b1;
  f.rel_off = 1'b0;
  f.abort_cond = 2'(policy);
  return f;
endfunction

// Frame of sequence seq_id with count cnt of 64 bytes at offset 64 * index.
function automatic frame_t seq_frame(bit [23:0] s_id, bit [15:0] ox_id, int rx_id, bit [7:0] seq_id,
                                     int cnt, int index, bit start, bit last, int length = 64,
                                     int base = 0);
  frame_t f;
  f = data_frame(s_id, ox_id, seq_id, 16'(cnt), length, 32'(base + 64 * index));
  f.rx_id = 16'(rx_id);
  f.sof = start;
  f.end_seq = last;
  return f;
endfunction

// Opens an exchange with a command and posts a buffer; returns its ESB.
task automatic open_exchange(output int esb, input bit [15:0] ox_id, input int policy,
                             input bit [23:0] s_id = SID_A, input bit post = 1'b1);
  int n;
  n = send(command_frame(s_id, ox_id, 8'd1, policy));
  wait_idle();
  esb = esb_of(s_id, ox_id);
  if (esb < 0) begin
    fail("exchange did not open");
    esb = 0;
  end
  expect_frame(n, `CFX_DEST_RING, `CFX_MODE_HOLD, esb);
  expect_verdict(n, 1'b1, 32);
  expect_event(`CFX_CPL_NEW_EXCHANGE, ANY, ANY, ANY, ANY, ANY, 0, 0, esb);
  void'(expect_event(
      `CFX_CPL_SEQ_DELIVERED, ANY, 1, 0, 0, 32, F_RING | F_SEQ_INIT | F_LOSS, F_RING | F_SEQ_INIT
  ));
  expect_outcome(0);
  expect_commit(1'b1);
  if (post) begin
    host_op(`CFX_CMD_POST_BUFFER, esb, 32'h5000 + esb, make_bufd(65536));
    wait_idle();
    void'(expect_event(`CFX_CPL_COMMAND_DONE));
  end
endtask

task automatic close_exchange(int esb, bit ended = 1'b0);
  host_op(`CFX_CMD_CLOSE_EXCHANGE, esb, 32'h7000 + esb);
  wait_idle();
  void'(expect_event(`CFX_CPL_COMMAND_DONE));
  if (!ended) expect_delete(esb);
  expect_free(esb);
endtask

// ---- Frame classes and access counts ------------------------------------------------
task automatic test_access_table();
  int n[8];
  int esb;
  begin_test("access table");
  install_login(SLOT_A, SID_A, make_param());

  // opens an exchange, single frame
  n[0] = send(command_frame(SID_A, 16'h100, 8'd1));
  wait_idle();
  esb = esb_of(SID_A, 16'h100);
  expect_frame(n[0], `CFX_DEST_RING, `CFX_MODE_HOLD, esb);
  expect_verdict(n[0], 1'b1, 32);
  expect_event(`CFX_CPL_NEW_EXCHANGE, ANY, ANY, ANY, ANY, ANY, 0, 0, esb);
  void'(expect_event(
      `CFX_CPL_SEQ_DELIVERED, ANY, 1, 0, 0, 32, F_RING | F_SEQ_INIT | F_LOSS, F_RING | F_SEQ_INIT
  ));
  expect_outcome(0);
  expect_commit(1'b1);
  expect_access(n[0], 0, 1, 0, 0, 1);

  host_op(`CFX_CMD_POST_BUFFER, esb, 32'hAB, make_bufd(4096));
  wait_idle();
  void'(expect_event(`CFX_CPL_COMMAND_DONE, ANY, ANY, ANY, ANY, ANY, 0, 0, esb));

  // opens a sequence that continues, middle, closes
  n[1] = send(seq_frame(SID_A, 16'h100, esb, 8'd2, 0, 0, 1, 0));
  n[2] = send(seq_frame(SID_A, 16'h100, esb, 8'd2, 1, 1, 0, 0));
  n[3] = send(seq_frame(SID_A, 16'h100, esb, 8'd2, 2, 2, 0, 1));
  // single-frame sequence at the exchange's next offset
  n[4] = send(seq_frame(SID_A, 16'h100, esb, 8'd3, 0, 3, 1, 1, 16));
  wait_idle();
  expect_frame(n[1], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 0);
  expect_verdict(n[1], 1'b1, 64);
  expect_frame(n[2], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 64);
  expect_verdict(n[2], 1'b1, 64);
  expect_frame(n[3], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 128);
  expect_verdict(n[3], 1'b1, 64);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 2, 192, F_LOSS | F_RING, 0, esb));
  expect_frame(n[4], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 192);
  expect_verdict(n[4], 1'b1, 16);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 0, 0, 16, F_LOSS | F_RING, 0, esb));
  for (int i = 0; i < 4; i++) expect_outcome(0);
  expect_access(n[1], 1, 1, 0, 1, 0);
  expect_access(n[2], 1, 0, 1, 1, 0);
  expect_access(n[3], 1, 1, 1, 0, 0);
  expect_access(n[4], 1, 1, 0, 0, 0);

  // opens an exchange, sequence continues (first burst to the ring)
  begin
    frame_t f;
    int esb2;
    f = command_frame(SID_A, 16'h200, 8'd5);
    f.end_seq = 1'b0;
    f.rel_off = 1'b1;
    f.length = 64;
    n[5] = send(f);
    wait_idle();
    esb2 = esb_of(SID_A, 16'h200);
    n[6] = send(seq_frame(SID_A, 16'h200, esb2, 8'd5, 1, 1, 0, 1));
    wait_idle();
    expect_frame(n[5], `CFX_DEST_RING, `CFX_MODE_HOLD, esb2);
    expect_verdict(n[5], 1'b1, 64);
    expect_event(`CFX_CPL_NEW_EXCHANGE, ANY, ANY, ANY, ANY, ANY, 0, 0, esb2);
    expect_frame(n[6], `CFX_DEST_RING, `CFX_MODE_HOLD, esb2);
    expect_verdict(n[6], 1'b1, 64);
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 5, 0, 1, 128, F_LOSS | F_RING, F_RING, esb2));
    expect_outcome(0);
    expect_outcome(0);
    expect_commit(1'b1);
    expect_access(n[5], 0, 1, 0, 1, 1);
    expect_access(n[6], 1, 1, 1, 0, 0);
    close_exchange(esb2);
  end

  // the last sequence ends the exchange and deletes its tag
  begin
    frame_t f;
    f = seq_frame(SID_A, 16'h100, esb, 8'd4, 0, 4, 1, 1, 8, 16 - 64);
    f.last_seq = 1'b1;
    n[7] = send(f);
    wait_idle();
    expect_frame(n[7], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 208);
    expect_verdict(n[7], 1'b1, 8);
    void'(expect_event(
        `CFX_CPL_SEQ_DELIVERED,
        ANY,
        4,
        0,
        0,
        8,
        F_LAST_SEQ | F_ENDED | F_LOSS,
        F_LAST_SEQ | F_ENDED,
        esb
    ));
    expect_outcome(0);
    expect_delete(esb);
  end

  // frames after the end and after the close
  n[0] = send(seq_frame(SID_A, 16'h100, esb, 8'd6, 0, 5, 1, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DROP);
  expect_verdict(n[0], 1'b0);
  expect_outcome(`CFX_DROP_DISCARD);
  close_exchange(esb, 1'b1);
  n[0] = send(seq_frame(SID_A, 16'h100, esb, 8'd6, 0, 5, 1, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DROP);
  expect_verdict(n[0], 1'b0);
  expect_outcome(`CFX_DROP_RX_ID);
  if (seq_count[SLOT_A] != 0) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));
  end_test();
endtask

// Closes an exchange of Process policy that still has count open sequences,
// SEQ_IDs first_id up, the oldest first: each reports its loss and is
// delivered with the LOSS flag before the command completes.
task automatic close_open_exchange(int esb, int first_id, int count);
  host_op(`CFX_CMD_CLOSE_EXCHANGE, esb, 32'h7000 + esb);
  wait_idle();
  for (int i = 0; i < count; i++) begin
    void'(expect_event(`CFX_CPL_LOSS, ANY, first_id + i));
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, first_id + i, ANY, ANY, ANY, F_LOSS, F_LOSS));
  end
  void'(expect_event(`CFX_CPL_COMMAND_DONE));
  expect_delete(esb);
  expect_free(esb);
endtask

// ---- Losses under each policy -----------------------------------------------------------
// Sequence 2 of four frames; one frame is lost at the given place.
task automatic test_loss(int policy, int lost);
  int esb;
  int n[4];
  int after;
  begin_test($sformatf("loss policy %0d frame %0d", policy, lost));
  install_login(SLOT_A, SID_A, make_param());
  open_exchange(esb, 16'h300, policy);
  for (int i = 0; i < 4; i++) begin
    if (i == lost) n[i] = -1;
    else n[i] = send(seq_frame(SID_A, 16'h300, esb, 8'd2, i, i, i == 0, i == 3));
  end
  wait_idle();
  after = 0;
  for (int i = 0; i < 4; i++) begin
    if (i == lost) continue;
    if (i == 0 || (i < lost)) begin
      expect_frame(n[i], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 64 * i);
      expect_verdict(n[i], 1'b1);
      expect_outcome(0);
    end else if (i == lost + 1 || (lost == 0 && i == 1)) begin
      // frame that finds the loss
      if (policy == `CFX_POLICY_PROCESS)
        expect_frame(n[i], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 64 * i);
      else expect_frame(n[i], `CFX_DEST_DROP);
      expect_verdict(n[i], policy == `CFX_POLICY_PROCESS);
      void'(expect_event(
          `CFX_CPL_LOSS, lost == 0 ? `CFX_LOSS_FIRST_MISSING : `CFX_LOSS_GAP, 2, lost, lost
      ));
      if (policy != `CFX_POLICY_PROCESS) begin
        // Discard Exchange discards at once, Discard Sequence when the sequence ends
        if (policy == `CFX_POLICY_DISCARD_EXCH || i == 3)
          void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 2));
        expect_outcome(`CFX_DROP_DISCARD);
      end else begin
        if (i == 3)
          void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, ANY, 3, ANY, F_LOSS, F_LOSS));
        expect_outcome(0);
      end
    end else begin
      if (policy == `CFX_POLICY_PROCESS) begin
        expect_frame(n[i], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 64 * i);
        expect_verdict(n[i], 1'b1);
        if (i == 3)
          void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, ANY, 3, ANY, F_LOSS, F_LOSS));
        expect_outcome(0);
      end else begin
        expect_frame(n[i], `CFX_DEST_DROP);
        expect_verdict(n[i], 1'b0);
        // the end of a discarding sequence reports it
        if (policy == `CFX_POLICY_DISCARD_SEQ && i == 3)
          void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 2));
        expect_outcome(`CFX_DROP_DISCARD);
      end
    end
  end

  // the next sequence: delivered unless the exchange is discarding
  n[0] = send(seq_frame(SID_A, 16'h300, esb, 8'd3, 0, 8, 1, 1));
  wait_idle();
  if (lost == 3) begin
    // the tail of sequence 2 is still missing; sequence 3 opens beside it
    if (policy == `CFX_POLICY_DISCARD_EXCH) begin
      expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 512);
      expect_verdict(n[0], 1'b1);
      expect_outcome(0);
    end else begin
      expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 512);
      expect_verdict(n[0], 1'b1);
      void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 0, 0, 64));
      expect_outcome(0);
    end
  end else if (policy == `CFX_POLICY_DISCARD_EXCH) begin
    expect_frame(n[0], `CFX_DEST_DROP);
    expect_verdict(n[0], 1'b0);
    expect_outcome(`CFX_DROP_DISCARD);
  end else begin
    expect_frame(n[0], `CFX_DEST_DATA, ANY, esb, 512);
    expect_verdict(n[0], 1'b1);
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 0, 0, 64, F_LOSS, 0));
    expect_outcome(0);
  end
  if (lost == 3) begin
    // the close finds sequence 2 open: its loss, then its policy; under
    // Discard Exchange the held sequence 3 is discarded with it
    host_op(`CFX_CMD_CLOSE_EXCHANGE, esb, 32'h7000 + esb);
    wait_idle();
    void'(expect_event(`CFX_CPL_LOSS, ANY, 2));
    if (policy == `CFX_POLICY_PROCESS)
      void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 2, 192, F_LOSS, F_LOSS));
    else void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 2));
    if (policy == `CFX_POLICY_DISCARD_EXCH) void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 3));
    void'(expect_event(`CFX_CPL_COMMAND_DONE));
    expect_delete(esb);
    expect_free(esb);
  end else begin
    close_exchange(esb);
  end
  if (seq_count[SLOT_A] != 0) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));
  end_test();
endtask

// ---- Duplicate, CRC, oversize and offset -------------------------------------------------
task automatic test_frame_errors();
  int esb;
  int n[8];
  frame_t f;
  begin_test("frame errors");
  install_login(SLOT_A, SID_A, make_param(1024));
  open_exchange(esb, 16'h400, `CFX_POLICY_PROCESS);

  n[0] = send(seq_frame(SID_A, 16'h400, esb, 8'd2, 0, 0, 1, 0));
  n[1] = send(seq_frame(SID_A, 16'h400, esb, 8'd2, 1, 1, 0, 0));
  // duplicate of frame 1
  n[2] = send(seq_frame(SID_A, 16'h400, esb, 8'd2, 1, 1, 0, 0));
  // frame 2 with a bad CRC and a corrupt SEQ_CNT, then with a bad CRC only
  f = seq_frame(SID_A, 16'h400, esb, 8'd2, 2, 2, 0, 0);
  f.crc_good = 1'b0;
  f.corrupt_cnt = 1'b1;
  f.corrupt_value = 16'd9;
  n[3] = send(f);
  f = seq_frame(SID_A, 16'h400, esb, 8'd2, 2, 2, 0, 0);
  f.crc_good = 1'b0;
  n[4] = send(f);
  n[5] = send(seq_frame(SID_A, 16'h400, esb, 8'd2, 2, 2, 0, 0));
  // frame 3 with a wrong offset, frame 4 longer than RX_SIZE, frame 5 ends
  f = seq_frame(SID_A, 16'h400, esb, 8'd2, 3, 3, 0, 0);
  f.param = 32'd5000;
  n[6] = send(f);
  f = seq_frame(SID_A, 16'h400, esb, 8'd2, 4, 4, 0, 0, 1040);
  f.param = 32'd5064;
  n[7] = send(f);
  wait_idle();

  expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 0);
  expect_verdict(n[0], 1'b1);
  expect_frame(n[1], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 64);
  expect_verdict(n[1], 1'b1);
  expect_frame(n[2], `CFX_DEST_DROP);
  expect_verdict(n[2], 1'b0);
  expect_frame(n[3], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 128);
  expect_verdict(n[3], 1'b0);
  expect_frame(n[4], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 128);
  expect_verdict(n[4], 1'b0);
  expect_frame(n[5], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 128);
  expect_verdict(n[5], 1'b1);
  expect_frame(n[6], `CFX_DEST_DROP);
  expect_verdict(n[6], 1'b0);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_OFFSET, 2, 3, 3));
  // each rejected frame has its own loss report
  expect_frame(n[7], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 5064);
  expect_verdict(n[7], 1'b0);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_REJECTED, 2, 4, 4));
  expect_outcome(0);
  expect_outcome(0);
  expect_outcome(`CFX_DROP_DUPLICATE);
  expect_outcome(`CFX_DROP_CRC);
  expect_outcome(`CFX_DROP_CRC);
  expect_outcome(0);
  expect_outcome(`CFX_DROP_OFFSET);
  expect_outcome(`CFX_DROP_OVERSIZE);
  // the expected offset follows each rejected frame
  n[0] = send(seq_frame(SID_A, 16'h400, esb, 8'd2, 5, 0, 0, 1, 64, 6104));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 6104);
  expect_verdict(n[0], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 5, 256, F_LOSS, F_LOSS));
  expect_outcome(0);

  // a CRC-bad first frame changes nothing
  f = seq_frame(SID_A, 16'h400, esb, 8'd3, 0, 4, 1, 1);
  f.crc_good = 1'b0;
  n[0] = send(f);
  n[1] = send(seq_frame(SID_A, 16'h400, esb, 8'd3, 0, 4, 1, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 256);
  expect_verdict(n[0], 1'b0);
  expect_frame(n[1], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 256);
  expect_verdict(n[1], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 0, 0, 64, F_LOSS, 0));
  expect_outcome(`CFX_DROP_CRC);
  expect_outcome(0);
  close_exchange(esb);
  end_test();
endtask

// ---- Random offset in reverse order ------------------------------------------------------
task automatic test_random_offset();
  int esb;
  int n[4];
  begin_test("random offset reverse order");
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b1));
  open_exchange(esb, 16'h500, `CFX_POLICY_PROCESS);
  for (int i = 0; i < 4; i++)
    n[i] = send(seq_frame(SID_A, 16'h500, esb, 8'd2, i, 3 - i, i == 0, i == 3));
  wait_idle();
  for (int i = 0; i < 4; i++) begin
    expect_frame(n[i], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 64 * (3 - i));
    expect_verdict(n[i], 1'b1);
    expect_outcome(0);
  end
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 3, 256, F_LOSS, 0));
  close_exchange(esb);
  end_test();
endtask

// ---- Continuously increasing SEQ_CNT and wrap --------------------------------------------
task automatic test_seqcnt_ci();
  int esb;
  int n[6];
  begin_test("continuously increasing SEQ_CNT");
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1));
  open_exchange(esb, 16'h600, `CFX_POLICY_PROCESS);
  // the command was SEQ_CNT 0, so sequence 2 starts at 1
  n[0] = send(seq_frame(SID_A, 16'h600, esb, 8'd2, 1, 0, 1, 0));
  n[1] = send(seq_frame(SID_A, 16'h600, esb, 8'd2, 2, 1, 0, 1));
  n[2] = send(seq_frame(SID_A, 16'h600, esb, 8'd3, 3, 2, 1, 1));
  // sequence 4 starts one late: SEQ_CNT 4 was lost
  n[3] = send(seq_frame(SID_A, 16'h600, esb, 8'd4, 5, 3, 1, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 0);
  expect_verdict(n[0], 1'b1);
  expect_frame(n[1], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 64);
  expect_verdict(n[1], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 1, 2, 128, F_LOSS, 0));
  expect_frame(n[2], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 128);
  expect_verdict(n[2], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 3, 3, 64, F_LOSS, 0));
  expect_frame(n[3], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 192);
  // a whole sequence was lost: one gap report, and sequence 4 itself is complete
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, ANY, 4, 4));
  expect_verdict(n[3], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 4, 5, 5, 64, F_LOSS, 0));
  for (int i = 0; i < 4; i++) expect_outcome(0);
  close_exchange(esb);
  end_test();
endtask

// Normal mode, one sequence of 65,540 frames without payload across the wrap.
task automatic test_seqcnt_wrap();
  int esb;
  int n;
  int last;
  frame_t f;
  begin_test("SEQ_CNT wrap");
  install_login(SLOT_A, SID_A, make_param());
  open_exchange(esb, 16'h700, `CFX_POLICY_PROCESS);
  rx_gap_percent = 0;
  plop_ready_percent = 100;
  for (int i = 0; i < 65540; i++) begin
    f = seq_frame(SID_A, 16'h700, esb, 8'd2, i & 16'hFFFF, 0, i == 0, i == 65539, 0);
    f.rel_off = 1'b0;
    n = send(f);
    if (rx_queue.size() > 64) while (rx_queue.size() > 8) @(posedge clk);
    if (plop_log.size() > 64) begin
      while (plop_log.size() > 0) begin
        bit [`CFX_PLOP_W-1:0] p;
        p = plop_log.pop_front();
        if (p[`CFX_PLOP_KIND] == `CFX_PL_VERDICT && !p[`CFX_PLOP_WRITE]) fail("frame rejected");
        if (p[`CFX_PLOP_KIND] == `CFX_PL_EVENT) fail($sformatf("event %0h", p[7:0]));
      end
      while (drop_log.size() > 0) if (drop_log.pop_front() != 0) fail("frame dropped");
    end
  end
  wait_idle();
  last = 65539 & 16'hFFFF;
  while (plop_log.size() > 3) begin
    bit [`CFX_PLOP_W-1:0] p;
    p = plop_log.pop_front();
    if (p[`CFX_PLOP_KIND] == `CFX_PL_VERDICT && !p[`CFX_PLOP_WRITE]) fail("frame rejected");
  end
  while (drop_log.size() > 1) if (drop_log.pop_front() != 0) fail("frame dropped");
  expect_frame(n, `CFX_DEST_DATA, `CFX_MODE_CUT, esb);
  expect_verdict(n, 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, last, 0, F_LOSS, 0));
  expect_outcome(0);
  close_exchange(esb);
  rx_gap_percent = 20;
  plop_ready_percent = 70;
  end_test();
endtask

// ---- Open-sequence limits ----------------------------------------------------------------
task automatic test_limits();
  int esb;
  int esb2;
  int n[4];
  begin_test("limits per exchange and login");
  install_login(SLOT_A, SID_A, make_param(2112, 2, 1));
  open_exchange(esb, 16'h800, `CFX_POLICY_PROCESS);
  // sequence 2 stays open; sequence 3 (a different SEQ_ID) meets the limit of one
  n[0] = send(seq_frame(SID_A, 16'h800, esb, 8'd2, 0, 0, 1, 0));
  n[1] = send(seq_frame(SID_A, 16'h800, esb, 8'd3, 0, 4, 1, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 0);
  expect_verdict(n[0], 1'b1);
  expect_frame(n[1], `CFX_DEST_DROP);
  expect_verdict(n[1], 1'b0);
  void'(expect_event(`CFX_CPL_LIMIT, ANY, 3));
  expect_outcome(0);
  expect_outcome(`CFX_DROP_LIMIT);

  // per login: CONCURRENT_SEQ 2, one open above; a second exchange opens one
  // more and its next sequence is refused, and a third exchange is refused
  open_exchange(esb2, 16'h801, `CFX_POLICY_PROCESS);
  n[0] = send(seq_frame(SID_A, 16'h801, esb2, 8'd2, 0, 0, 1, 0));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_CUT, esb2, 0);
  expect_verdict(n[0], 1'b1);
  expect_outcome(0);
  if (seq_count[SLOT_A] != 2) fail($sformatf("login count %0d, expected 2", seq_count[SLOT_A]));
  n[1] = send(command_frame(SID_A, 16'h802, 8'd1));
  wait_idle();
  expect_frame(n[1], `CFX_DEST_DROP);
  expect_verdict(n[1], 1'b0);
  void'(expect_event(`CFX_CPL_REFUSED, `CFX_REFUSE_NO_SEQUENCE));
  expect_outcome(`CFX_DROP_REFUSED);
  expect_commit(1'b0);
  close_open_exchange(esb, 2, 1);
  close_open_exchange(esb2, 2, 1);
  if (seq_count[SLOT_A] != 0) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));
  end_test();
endtask

// Every SSB taken by open sequences; the next one is refused.
task automatic test_no_ssb();
  int esb[$];
  int n;
  int e;
  begin_test("no free SSB");
  // eight logins, so that the per-login limit of 255 is never met first
  for (int l = 0; l < 8; l++) install_login(l + 1, 24'h0C0000 + l, make_param(2112, 255, 2));
  for (int x = 0; x < SEQUENCES / 2 + 1; x++) begin
    open_exchange(e, 16'(16'h1000 + x), `CFX_POLICY_PROCESS, 24'h0C0000 + x % 8, 1'b0);
    esb.push_back(e);
  end
  for (int s = 0; s < SEQUENCES + 1; s++) begin
    int x;
    x = s / 2;
    n = send(seq_frame(24'h0C0000 + x % 8, 16'(16'h1000 + x), esb[x], 8'(2 + s % 2), 0, 0, 1, 0));
    wait_idle(8);
    expect_frame(n, s < SEQUENCES ? `CFX_DEST_RING : `CFX_DEST_DROP);
    expect_verdict(n, s < SEQUENCES);
    if (s == SEQUENCES) begin
      void'(expect_event(`CFX_CPL_LIMIT, ANY, 2 + s % 2));
      expect_outcome(`CFX_DROP_LIMIT);
    end else expect_outcome(0);
  end
  foreach (esb[x]) close_open_exchange(esb[x], 2, x < SEQUENCES / 2 ? 2 : 0);
  end_test();
endtask

// ---- Refused exchanges ----------------------------------------------------------------------
task automatic test_refused();
  int n[4];
  frame_t f;
  begin_test("refused exchanges");
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 3'b010));
  // policy not in the mask
  n[0] = send(command_frame(SID_A, 16'h900, 8'd1, `CFX_POLICY_PROCESS));
  // reserved policy
  n[1] = send(command_frame(SID_A, 16'h901, 8'd1, `CFX_POLICY_RESERVED));
  wait_idle();
  refuse_opens = 1;
  n[2] = send(command_frame(SID_A, 16'h902, 8'd1, `CFX_POLICY_DISCARD_SEQ));
  // oversize opening frame opens nothing and reports nothing
  f = command_frame(SID_A, 16'h903, 8'd1, `CFX_POLICY_DISCARD_SEQ);
  f.oversize = 1'b1;
  n[3] = send(f);
  wait_idle();
  for (int i = 0; i < 2; i++) begin
    expect_frame(n[i], `CFX_DEST_DROP);
    expect_verdict(n[i], 1'b0);
    void'(expect_event(`CFX_CPL_REFUSED, `CFX_REFUSE_POLICY));
  end
  expect_frame(n[2], `CFX_DEST_DROP);
  expect_verdict(n[2], 1'b0);
  void'(expect_event(`CFX_CPL_REFUSED));
  // an oversize first frame still opens its exchange, with the loss recorded
  expect_frame(n[3], `CFX_DEST_RING, `CFX_MODE_HOLD);
  expect_verdict(n[3], 1'b0);
  expect_event(`CFX_CPL_NEW_EXCHANGE);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_REJECTED, 1, 0, 0));
  void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 1));
  expect_outcome(`CFX_DROP_REFUSED);
  expect_outcome(`CFX_DROP_REFUSED);
  expect_outcome(`CFX_DROP_REFUSED);
  expect_outcome(`CFX_DROP_OVERSIZE);
  expect_commit(1'b0);
  expect_commit(1'b0);
  expect_commit(1'b1);
  if (esb_of(SID_A, 16'h903) < 0) fail("oversize first frame did not open its exchange");
  else close_exchange(esb_of(SID_A, 16'h903));
  end_test();
endtask

// ---- Unsolicited ring full ---------------------------------------------------------------------
task automatic test_ring_full();
  int esb;
  int n[4];
  begin_test("unsolicited ring full");
  install_login(SLOT_A, SID_A, make_param());
  open_exchange(esb, 16'hA00, `CFX_POLICY_PROCESS, SID_A, 1'b0);
  n[0] = send(seq_frame(SID_A, 16'hA00, esb, 8'd2, 0, 0, 1, 0));
  wait_idle();
  uns_force_full = 1'b1;
  n[1] = send(seq_frame(SID_A, 16'hA00, esb, 8'd2, 1, 1, 0, 0));
  n[2] = send(command_frame(SID_A, 16'hA01, 8'd1));
  wait_idle();
  uns_force_full = 1'b0;
  n[3] = send(seq_frame(SID_A, 16'hA00, esb, 8'd2, 2, 2, 0, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_RING, `CFX_MODE_HOLD, esb, 0);
  expect_verdict(n[0], 1'b1);
  expect_frame(n[1], `CFX_DEST_RING, `CFX_MODE_HOLD, esb, 64);
  expect_verdict(n[1], 1'b0);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_RING_FULL, 2, 1, 1));
  // a first frame that finds the ring full opens its exchange with the loss
  expect_frame(n[2], `CFX_DEST_RING, `CFX_MODE_HOLD);
  expect_verdict(n[2], 1'b0);
  expect_event(`CFX_CPL_NEW_EXCHANGE);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_RING_FULL, 1, 0, 0));
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 1, 0, 0, 0, F_LOSS, F_LOSS));
  expect_frame(n[3], `CFX_DEST_RING, `CFX_MODE_HOLD, esb, 128);
  expect_verdict(n[3], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 2, 128, F_LOSS | F_RING, F_LOSS | F_RING));
  expect_outcome(0);
  expect_outcome(`CFX_DROP_RING_FULL);
  expect_outcome(`CFX_DROP_RING_FULL);
  expect_outcome(0);
  expect_commit(1'b1);
  close_exchange(esb);
  close_exchange(esb_of(SID_A, 16'hA01));
  end_test();
endtask

// ---- Discard Exchange held delivery --------------------------------------------------------------
task automatic test_held_delivery(bit lose_older);
  int esb;
  int n[4];
  begin_test($sformatf("held delivery, older lost %0d", lose_older));
  install_login(SLOT_A, SID_A, make_param());
  open_exchange(esb, 16'hB00, `CFX_POLICY_DISCARD_EXCH);
  // sequence 2 opens, sequence 3 completes while 2 is open and is held
  n[0] = send(seq_frame(SID_A, 16'hB00, esb, 8'd2, 0, 0, 1, 0));
  n[1] = send(seq_frame(SID_A, 16'hB00, esb, 8'd3, 0, 4, 1, 1));
  n[2] = send(seq_frame(SID_A, 16'hB00, esb, 8'd2, lose_older ? 2 : 1, lose_older ? 2 : 1, 0, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 0);
  expect_verdict(n[0], 1'b1);
  expect_frame(n[1], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 256);
  expect_verdict(n[1], 1'b1);
  if (!lose_older) begin
    // its range up to RX_SIZE meets the bytes that sequence 3 placed at 256
    expect_frame(n[2], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 64);
    expect_verdict(n[2], 1'b1);
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 1, 128));
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 0, 0, 64));
    for (int i = 0; i < 3; i++) expect_outcome(0);
  end else begin
    expect_frame(n[2], `CFX_DEST_DROP);
    expect_verdict(n[2], 1'b0);
    void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, 2, 1, 1));
    void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 2));
    void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 3));
    expect_outcome(0);
    expect_outcome(0);
    expect_outcome(`CFX_DROP_DISCARD);
  end
  close_exchange(esb);
  if (seq_count[SLOT_A] != 0) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));
  end_test();
endtask

// ---- Accepted bytes below a first frame ----------------------------------------------------------
// Sequence 2 opens at 32,768 and starts the island, sequence 3 opens at 0.
// Sequence 2 then places 8 bytes without relative offset at its running byte
// count of 1,088, below its first frame, so sequence 3's next frame at 1,024,
// whose range reaches 3,136, must be held.
task automatic test_below_first();
  int esb;
  int n[6];
  frame_t f;
  begin_test("accepted bytes below a first frame");
  install_login(SLOT_A, SID_A, make_param());
  open_exchange(esb, 16'hB40, `CFX_POLICY_PROCESS);
  n[0] = send(seq_frame(SID_A, 16'hB40, esb, 8'd2, 0, 0, 1, 0, 1088, 32768));
  n[1] = send(seq_frame(SID_A, 16'hB40, esb, 8'd3, 0, 0, 1, 0, 1024));
  f = seq_frame(SID_A, 16'hB40, esb, 8'd2, 1, 0, 0, 0, 8);
  f.rel_off = 1'b0;
  n[2] = send(f);
  n[3] = send(seq_frame(SID_A, 16'hB40, esb, 8'd3, 1, 0, 0, 0, 1024, 1024));
  f = seq_frame(SID_A, 16'hB40, esb, 8'd2, 2, 0, 0, 1, 8);
  f.rel_off = 1'b0;
  n[4] = send(f);
  n[5] = send(seq_frame(SID_A, 16'hB40, esb, 8'd3, 2, 0, 0, 1, 64, 2048));
  wait_idle();

  expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 32768);
  expect_verdict(n[0], 1'b1);
  expect_frame(n[1], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 0);
  expect_verdict(n[1], 1'b1);
  expect_frame(n[2], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 1088);
  expect_verdict(n[2], 1'b1);
  expect_frame(n[3], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 1024);
  expect_verdict(n[3], 1'b1);
  expect_frame(n[4], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 1096);
  expect_verdict(n[4], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 2, 1104, F_LOSS, 0));
  expect_frame(n[5], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 2048);
  expect_verdict(n[5], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 0, 2, 2112, F_LOSS, 0));
  for (int i = 0; i < 6; i++) expect_outcome(0);
  // the frame below its first frame writes the mark into the ESB
  expect_access(n[2], 1, 1, 1, 1, 0);
  expect_access(n[3], 1, 0, 1, 1, 0);
  close_exchange(esb);
  if (seq_count[SLOT_A] != 0) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));
  end_test();
endtask

// ---- Highest SEQ_CNT over a mark clear --------------------------------------------------------
// Sequence 2 runs a chain of gaps (0, 20000, 40000, 45000) held in its SSB
// while sequence 3, opened at offset 32,768, places frames 10000 and 15000
// either below the island or above it. The highest SEQ_CNT counted is 45000
// in both cases, and the abort reports it.
task automatic test_high_over_clear(bit below);
  int esb;
  int n[7];
  int found;
  frame_t f;
  bit [`CFX_PLOP_W-1:0] p;
  bit [255:0] e;
  begin_test($sformatf("highest SEQ_CNT over a mark clear, %s the island",
                       below ? "below" : "above"));
  install_login(SLOT_A, SID_A, make_param());
  open_exchange(esb, 16'hE00, `CFX_POLICY_PROCESS);
  n[0] = send(seq_frame(SID_A, 16'hE00, esb, 8'd2, 0, 0, 1, 0, 256, 0));
  n[1] = send(seq_frame(SID_A, 16'hE00, esb, 8'd3, 0, 0, 1, 0, 1024, 32768));
  n[2] = send(seq_frame(SID_A, 16'hE00, esb, 8'd2, 20000, 0, 0, 0, 256, 256));
  n[3] = send(seq_frame(SID_A, 16'hE00, esb, 8'd2, 40000, 0, 0, 0, 256, 512));
  f = seq_frame(SID_A, 16'hE00, esb, 8'd3, 10000, 0, 0, 0, 1024, 33792);
  if (below) f.rel_off = 1'b0;
  n[4] = send(f);
  n[5] = send(seq_frame(SID_A, 16'hE00, esb, 8'd2, 45000, 0, 0, 1, 256, 768));
  f = seq_frame(SID_A, 16'hE00, esb, 8'd3, 15000, 0, 0, 1, 1024, 34816);
  if (below) f.rel_off = 1'b0;
  n[6] = send(f);
  wait_idle();
  host_op(`CFX_CMD_ABORT_EXCHANGE, esb, 32'hE1);
  wait_idle();

  found = 0;
  while (plop_log.size() != 0) begin
    p = plop_log.pop_front();
    e = p[`CFX_PLOP_EVENT];
    if (p[`CFX_PLOP_KIND] == `CFX_PL_EVENT && e[`CFX_CPL_TYPE] == `CFX_CPL_ABORTED) begin
      found++;
      checks++;
      if (e[`CFX_CPL_SEQ_CNT_LAST] != 16'd45000)
        fail($sformatf("ABORTED reports last SEQ_CNT %0d, expected 45000",
                       e[`CFX_CPL_SEQ_CNT_LAST]));
    end
  end
  if (found != 1) fail($sformatf("%0d ABORTED entries, expected 1", found));
  drop_log.delete();
  commit_log.delete();
  delete_log.delete();
  free_log.delete();
  end_test();
endtask

// ---- Mark clear with one sequence open ------------------------------------------------------
// With continuously increasing SEQ_CNT only one sequence is open, so a frame
// below the island needs no ESB write and stays within three accesses.
task automatic test_clear_one_open();
  int esb;
  int n[3];
  frame_t f;
  begin_test("frame below the island with continuously increasing SEQ_CNT");
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1));
  open_exchange(esb, 16'hE40, `CFX_POLICY_PROCESS);
  n[0] = send(seq_frame(SID_A, 16'hE40, esb, 8'd2, 1, 0, 1, 0, 1024, 32768));
  f = seq_frame(SID_A, 16'hE40, esb, 8'd2, 2, 0, 0, 0, 8);
  f.rel_off = 1'b0;
  n[1] = send(f);
  f = seq_frame(SID_A, 16'hE40, esb, 8'd2, 3, 0, 0, 1, 8);
  f.rel_off = 1'b0;
  n[2] = send(f);
  wait_idle();
  expect_access(n[1], 1, 0, 1, 1, 0);
  plop_log.delete();
  drop_log.delete();
  commit_log.delete();
  delete_log.delete();
  free_log.delete();
  end_test();
endtask

// ---- Range of a frame below the island -------------------------------------------------------
// Sequence 2 opens at offset 0 and stays open while sequence 3 is received
// whole, in three frames, from offset 2,176 less the shift. The record holds
// [0, 64) and the island of sequence 3. The next frame of sequence 2, at
// offset 64, can reach 64 + 2,112 = 2,176 bytes, so it cuts through only
// when the island starts at 2,176 or above.
task automatic test_fence_below(int lower);
  int esb;
  int n[5];
  int island;
  begin_test($sformatf("range below the island, shift %0d", lower));
  island = 2176 - lower;
  install_login(SLOT_A, SID_A, make_param());
  open_exchange(esb, 16'hB40, `CFX_POLICY_DISCARD_EXCH);
  n[0] = send(seq_frame(SID_A, 16'hB40, esb, 8'd2, 0, 0, 1, 0));
  for (int i = 0; i < 3; i++)
    n[1+i] = send(seq_frame(SID_A, 16'hB40, esb, 8'd3, i, i, i == 0, i == 2, 64, island));
  n[4] = send(seq_frame(SID_A, 16'hB40, esb, 8'd2, 1, 1, 0, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 0);
  expect_verdict(n[0], 1'b1);
  // sequence 2 is open and does not lie above an island
  for (int i = 0; i < 3; i++) begin
    expect_frame(n[1+i], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, island + 64 * i);
    expect_verdict(n[1+i], 1'b1);
  end
  expect_frame(n[4], `CFX_DEST_DATA, (lower > 0) ? `CFX_MODE_HOLD : `CFX_MODE_CUT, esb, 64);
  expect_verdict(n[4], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 1, 128));
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 0, 2, 192));
  for (int i = 0; i < 5; i++) expect_outcome(0);
  close_exchange(esb);
  if (seq_count[SLOT_A] != 0) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));
  end_test();
endtask

// ---- Host operations inside a frame window -------------------------------------------------------
task automatic test_host_in_window(int opcode);
  int esb;
  int n[3];
  frame_t f;
  begin_test($sformatf("host op %0d in a frame window", opcode));
  install_login(SLOT_A, SID_A, make_param());
  open_exchange(esb, 16'hC00, `CFX_POLICY_PROCESS, SID_A, opcode != `CFX_CMD_POST_BUFFER);
  n[0] = send(seq_frame(SID_A, 16'hC00, esb, 8'd2, 0, 0, 1, 0, 2048));
  wait_idle();
  // maximum-size frame with a 70-cycle window; the host op lands inside it
  f = seq_frame(SID_A, 16'hC00, esb, 8'd2, 1, 32, 0, 1, 2112);
  f.window = 70;
  n[1] = send(f);
  while (ops_driven % 2 == 0) @(posedge clk);
  repeat (5) @(posedge clk);
  host_op(8'(opcode), esb, 32'h900D, make_bufd(8192));
  wait_idle();
  n[2] = send(seq_frame(SID_A, 16'hC00, esb, 8'd3, 0, 100, 1, 1, 64));
  wait_idle();
  if (opcode == `CFX_CMD_POST_BUFFER) begin
    // the sequence opened in the ring stays there; the next one uses the buffer
    expect_frame(n[0], `CFX_DEST_RING, `CFX_MODE_HOLD, esb, 0);
    expect_verdict(n[0], 1'b1);
    expect_frame(n[1], `CFX_DEST_RING, `CFX_MODE_HOLD, esb, 2048);
    void'(expect_event(`CFX_CPL_COMMAND_DONE, ANY, ANY, ANY, ANY, ANY, 0, 0, esb));
    expect_verdict(n[1], 1'b1);
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 1, 4160, F_RING, F_RING));
    expect_frame(n[2], `CFX_DEST_DATA, ANY, esb, 6400);
    expect_verdict(n[2], 1'b1);
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 0, 0, 64, F_RING, 0));
    for (int i = 0; i < 3; i++) expect_outcome(0);
    close_exchange(esb);
  end else begin
    expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 0);
    expect_verdict(n[0], 1'b1);
    expect_frame(n[1], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 2048);
    if (opcode == `CFX_CMD_ABORT_EXCHANGE)
      void'(expect_event(`CFX_CPL_ABORTED, ANY, ANY, ANY, ANY, ANY, 0, 0, esb));
    if (opcode == `CFX_CMD_CLOSE_EXCHANGE) begin
      // the close finds sequence 2 open: its loss, then delivery under Process
      void'(expect_event(`CFX_CPL_LOSS, ANY, 2));
      void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 0, 2048, F_LOSS, F_LOSS));
    end
    void'(expect_event(`CFX_CPL_COMMAND_DONE, ANY, ANY, ANY, ANY, ANY, 0, 0, esb));
    expect_verdict(n[1], 1'b0);
    expect_frame(n[2], `CFX_DEST_DROP);
    expect_verdict(n[2], 1'b0);
    expect_outcome(0);
    expect_outcome(opcode == `CFX_CMD_ABORT_EXCHANGE ? `CFX_DROP_ABORTING : `CFX_DROP_RX_ID);
    expect_outcome(opcode == `CFX_CMD_ABORT_EXCHANGE ? `CFX_DROP_ABORTING : `CFX_DROP_RX_ID);
    expect_delete(esb);
    if (opcode == `CFX_CMD_ABORT_EXCHANGE) close_exchange(esb, 1'b1);
    else expect_free(esb);
  end
  if (seq_count[SLOT_A] != 0) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));
  end_test();
endtask

// ---- ABTS with frames in flight ----------------------------------------------------------------
task automatic test_abts();
  int esb;
  int n[4];
  frame_t f;
  begin_test("ABTS with frames in flight");
  install_login(SLOT_A, SID_A, make_param());
  open_exchange(esb, 16'hD00, `CFX_POLICY_PROCESS);
  n[0] = send(seq_frame(SID_A, 16'hD00, esb, 8'd2, 0, 0, 1, 0));
  n[1] = send(seq_frame(SID_A, 16'hD00, esb, 8'd2, 1, 1, 0, 0));
  f = data_frame(SID_A, 16'hD00, 8'd0, 0, 0);
  f.cls = `CFX_CLASS_ABTS;
  f.rx_id = 16'(esb);
  f.rel_off = 1'b0;
  n[2] = send(f);
  n[3] = send(seq_frame(SID_A, 16'hD00, esb, 8'd2, 2, 2, 0, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 0);
  expect_verdict(n[0], 1'b1);
  expect_frame(n[1], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 64);
  expect_verdict(n[1], 1'b1);
  expect_frame(n[2], `CFX_DEST_RING, `CFX_MODE_HOLD);
  expect_verdict(n[2], 1'b1);
  void'(expect_event(`CFX_CPL_ABORTED, ANY, ANY, ANY, 1, ANY, F_SEQ_ID_VALID, F_SEQ_ID_VALID, esb));
  expect_frame(n[3], `CFX_DEST_DROP);
  expect_verdict(n[3], 1'b0);
  for (int i = 0; i < 3; i++) expect_outcome(0);
  expect_outcome(`CFX_DROP_ABORTING);
  expect_delete(esb);
  close_exchange(esb, 1'b1);
  if (seq_count[SLOT_A] != 0) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));
  end_test();
endtask

// ---- Stale login and tag replacement --------------------------------------------------------------
task automatic test_replace();
  int esb;
  int esb2;
  int n[3];
  begin_test("stale login and tag replacement");
  install_login(SLOT_A, SID_A, make_param());
  open_exchange(esb, 16'hE00, `CFX_POLICY_PROCESS);
  n[0] = send(seq_frame(SID_A, 16'hE00, esb, 8'd2, 0, 0, 1, 0));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 0);
  expect_verdict(n[0], 1'b1);
  expect_outcome(0);
  // re-login: frames of the old exchange are NO_LOGIN, a new command replaces the tag
  install_login(SLOT_A, SID_A, make_param());
  n[1] = send(seq_frame(SID_A, 16'hE00, esb, 8'd2, 1, 1, 0, 0));
  n[2] = send(command_frame(SID_A, 16'hE00, 8'd1));
  wait_idle();
  esb2 = esb_of(SID_A, 16'hE00);
  expect_frame(n[1], `CFX_DEST_DROP);
  expect_verdict(n[1], 1'b0);
  expect_frame(n[2], `CFX_DEST_RING, `CFX_MODE_HOLD, esb2);
  expect_verdict(n[2], 1'b1);
  expect_event(`CFX_CPL_NEW_EXCHANGE, ANY, ANY, ANY, ANY, ANY, 0, 0, esb2);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 1));
  void'(expect_event(`CFX_CPL_TERMINATED, ANY, ANY, ANY, ANY, ANY, 0, 0, esb));
  expect_outcome(`CFX_DROP_NO_LOGIN);
  expect_outcome(0);
  expect_commit(1'b1);
  // the old index stays reserved until its close; a post for it fails
  host_op(`CFX_CMD_POST_BUFFER, esb, 32'h1234, make_bufd(100));
  wait_idle();
  void'(expect_event(`CFX_CPL_COMMAND_ERROR, `CFX_CMDERR_TERMINATED));
  host_op(`CFX_CMD_CLOSE_EXCHANGE, esb, 32'h1235);
  wait_idle();
  void'(expect_event(`CFX_CPL_COMMAND_DONE));
  expect_free(esb);
  close_exchange(esb2);
  end_test();
endtask

// ---- Firmware frames and host command errors ----------------------------------------------------
task automatic test_firmware_and_commands();
  int n;
  frame_t f;
  begin_test("firmware frames and command errors");
  f = data_frame(24'h123456, 16'h1, 8'd0, 0, 100);
  f.cls = `CFX_CLASS_FIRMWARE;
  n = send(f);
  wait_idle();
  expect_frame(n, `CFX_DEST_RING, `CFX_MODE_HOLD);
  expect_verdict(n, 1'b1, 100);
  expect_outcome(0);
  uns_force_full = 1'b1;
  n = send(f);
  wait_idle();
  uns_force_full = 1'b0;
  expect_frame(n, `CFX_DEST_RING, `CFX_MODE_HOLD);
  expect_verdict(n, 1'b0);
  expect_outcome(`CFX_DROP_RING_FULL);
  host_op(`CFX_CMD_POST_BUFFER, 5, 32'hC1, make_bufd(100));
  host_op(`CFX_CMD_ABORT_EXCHANGE, EXCHANGES, 32'hC2);
  host_op(`CFX_CMD_CLOSE_EXCHANGE, 7, 32'hC3);
  wait_idle();
  for (int i = 0; i < 3; i++) begin
    bit [255:0] e;
    e = expect_event(`CFX_CPL_COMMAND_ERROR, `CFX_CMDERR_RX_ID);
    if (e[`CFX_CPL_CMD_TAG] != 32'hC1 + i) fail("command tag");
  end
  end_test();
endtask

// ---- Late frames of an ended sequence ------------------------------------------------------
task automatic test_stale();
  int esb;
  int n[5];
  begin_test("late frames after the end of a sequence");
  install_login(SLOT_A, SID_A, make_param());
  open_exchange(esb, 16'hF00, `CFX_POLICY_DISCARD_SEQ);
  n[0] = send(seq_frame(SID_A, 16'hF00, esb, 8'd2, 0, 0, 1, 0));
  n[1] = send(seq_frame(SID_A, 16'hF00, esb, 8'd2, 1, 1, 0, 1));
  // late copies of both frames
  n[2] = send(seq_frame(SID_A, 16'hF00, esb, 8'd2, 1, 1, 0, 1));
  n[4] = send(seq_frame(SID_A, 16'hF00, esb, 8'd3, 0, 2, 1, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 0);
  expect_verdict(n[0], 1'b1);
  expect_frame(n[1], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 64);
  expect_verdict(n[1], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 1, 128, F_LOSS, 0));
  expect_frame(n[2], `CFX_DEST_DROP);
  expect_verdict(n[2], 1'b0);
  expect_frame(n[4], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 128);
  expect_verdict(n[4], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 0, 0, 64, F_LOSS, 0));
  expect_outcome(0);
  expect_outcome(0);
  expect_outcome(`CFX_DROP_STALE);
  expect_outcome(0);
  close_exchange(esb);
  end_test();
endtask

// ---- Back-to-back frames ------------------------------------------------------------------------
// Two exchanges interleaved frame by frame with no gap and no backpressure.
task automatic test_back_to_back();
  int esb[2];
  int n  [2] [4];
  begin_test("back-to-back frames");
  install_login(SLOT_A, SID_A, make_param());
  open_exchange(esb[0], 16'h1100, `CFX_POLICY_PROCESS);
  open_exchange(esb[1], 16'h1101, `CFX_POLICY_DISCARD_EXCH);
  rx_gap_percent = 0;
  plop_ready_percent = 100;
  for (int i = 0; i < 4; i++)
    for (int x = 0; x < 2; x++)
      n[x][i] = send(seq_frame(SID_A, 16'(16'h1100 + x), esb[x], 8'd2, i, i, i == 0, i == 3));
  // one sequence of zero-length frames, then a single-frame sequence
  for (int i = 0; i < 4; i++)
    void'(send(seq_frame(SID_A, 16'h1100, esb[0], 8'd3, i, 4, i == 0, i == 3, 0)));
  wait_idle();
  for (int i = 0; i < 4; i++)
    for (int x = 0; x < 2; x++) begin
      expect_frame(n[x][i], `CFX_DEST_DATA, `CFX_MODE_CUT, esb[x], 64 * i);
      expect_verdict(n[x][i], 1'b1, 64);
      if (i == 3) void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 3, 256, F_LOSS, 0, esb[x]));
      expect_outcome(0);
    end
  for (int i = 0; i < 4; i++) begin
    void'(next_plop("FRAME"));
    void'(next_plop("VERDICT"));
    expect_outcome(0);
  end
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 0, 3, 0, F_LOSS, 0, esb[0]));
  for (int i = 0; i < 8; i++)
    expect_access(n[i%2][i/2], 1, i / 2 != 1 && i / 2 != 2, i / 2 != 0, i / 2 != 3, 0);
  rx_gap_percent = 20;
  plop_ready_percent = 70;
  close_exchange(esb[0]);
  close_exchange(esb[1]);
  end_test();
endtask

// ---- Model counterexamples ---------------------------------------------------------------------
// Cases of the model counterexample list that the tracker decides alone.

// S1: an oversize first frame opens the exchange with its loss
task automatic test_ce_s1(bit copy);
  int n[2];
  int esb;
  frame_t f;
  begin_test($sformatf("model case S1, copy %0d", copy));
  install_login(SLOT_A, SID_A, make_param());
  // RX ingress reports the whole payload length of an oversize frame
  f = command_frame(SID_A, 16'h0100, 8'd1, `CFX_POLICY_PROCESS, 2200);
  f.end_seq = 1'b0;
  f.rel_off = 1'b1;
  f.oversize = 1'b1;
  n[0] = send(f);
  if (copy) begin
    n[1] = send(f);
  end else begin
    f = command_frame(SID_A, 16'h0100, 8'd1, `CFX_POLICY_PROCESS, 256);
    f.sof = 1'b0;
    f.seq_cnt = 16'd1;
    f.rel_off = 1'b1;
    f.param = 32'd2200;
    n[1] = send(f);
  end
  wait_idle();
  esb = esb_of(SID_A, 16'h0100);
  expect_frame(n[0], `CFX_DEST_RING, `CFX_MODE_HOLD, esb);
  expect_verdict(n[0], 1'b0);
  expect_event(`CFX_CPL_NEW_EXCHANGE, ANY, ANY, ANY, ANY, ANY, 0, 0, esb);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_REJECTED, 1, 0, 0));
  if (copy) begin
    expect_frame(n[1], `CFX_DEST_DROP);
    expect_verdict(n[1], 1'b0);
  end else begin
    expect_frame(n[1], `CFX_DEST_RING, `CFX_MODE_HOLD, esb, 2200);
    expect_verdict(n[1], 1'b1);
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 1, ANY, 1, 256, F_LOSS, F_LOSS));
  end
  expect_outcome(`CFX_DROP_OVERSIZE);
  expect_outcome(copy ? `CFX_DROP_DUPLICATE : 0);
  expect_commit(1'b1);
  // with only the copy, sequence 1 is still open when the exchange closes
  if (copy) close_open_exchange(esb, 1, 1);
  else close_exchange(esb);
  end_test();
endtask

// Opens exchange B of login A with one sequence left open, so that login A
// is at its CONCURRENT_SEQ of one.
task automatic hold_login_count(output int esb_b, input int cnt = 0);
  int n;
  open_exchange(esb_b, 16'h0B00, `CFX_POLICY_PROCESS, SID_A, 1'b0);
  n = send(seq_frame(SID_A, 16'h0B00, esb_b, 8'd2, cnt, 0, 1, 0));
  wait_idle();
  expect_frame(n, `CFX_DEST_RING, `CFX_MODE_HOLD, esb_b);
  expect_verdict(n, 1'b1);
  expect_outcome(0);
endtask

// S4: a refusal is a loss and applies Discard Exchange
task automatic test_ce_s4();
  int esb;
  int esb_b;
  int n[2];
  begin_test("model case S4");
  install_login(SLOT_A, SID_A, make_param(2112, 1, 2));
  open_exchange(esb, 16'h0100, `CFX_POLICY_DISCARD_EXCH);
  hold_login_count(esb_b);
  n[0] = send(seq_frame(SID_A, 16'h0100, esb, 8'd2, 0, 0, 1, 1, 256));
  n[1] = send(seq_frame(SID_A, 16'h0100, esb, 8'd3, 0, 0, 1, 1, 256));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DROP);
  expect_verdict(n[0], 1'b0);
  void'(expect_event(`CFX_CPL_LIMIT, ANY, 2));
  expect_frame(n[1], `CFX_DEST_DROP);
  expect_verdict(n[1], 1'b0);
  expect_outcome(`CFX_DROP_LIMIT);
  expect_outcome(`CFX_DROP_DISCARD);
  close_exchange(esb);
  close_open_exchange(esb_b, 2, 1);
  end_test();
endtask

// S6: the gap before a refused frame is still reported
task automatic test_ce_s6();
  int esb;
  int esb_b;
  int n;
  begin_test("model case S6");
  install_login(SLOT_A, SID_A, make_param(2112, 1, 1, 7, 1'b0, 1'b1));
  open_exchange(esb, 16'h0100, `CFX_POLICY_DISCARD_SEQ);
  hold_login_count(esb_b, 1);
  // SEQ_CNT 1 (sequence 2) and 2 (first frame of sequence 3) are lost
  n = send(seq_frame(SID_A, 16'h0100, esb, 8'd3, 3, 3, 0, 1, 256));
  wait_idle();
  expect_frame(n, `CFX_DEST_DROP);
  // an unflagged frame reports its first frames missing before the limit check
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_FIRST_MISSING, ANY, 1, ANY));
  expect_verdict(n, 1'b0);
  void'(expect_event(`CFX_CPL_LIMIT, ANY, 3));
  expect_outcome(`CFX_DROP_LIMIT);
  close_exchange(esb);
  close_open_exchange(esb_b, 2, 1);
  end_test();
endtask

// S8 part b: a whole lost sequence found by continuously increasing SEQ_CNT
task automatic test_ce_s8();
  int esb;
  int n;
  frame_t f;
  begin_test("model case S8");
  install_login(SLOT_A, SID_A, make_param(2112, 255, 1, 7, 1'b0, 1'b1));
  open_exchange(esb, 16'h0100, `CFX_POLICY_DISCARD_EXCH);
  f = seq_frame(SID_A, 16'h0100, esb, 8'd3, 2, 0, 1, 1, 256);
  f.last_seq = 1'b1;
  n = send(f);
  wait_idle();
  expect_frame(n, `CFX_DEST_DROP);
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_GAP, ANY, 1, 1));
  expect_verdict(n, 1'b0);
  expect_outcome(`CFX_DROP_DISCARD);
  close_exchange(esb);
  end_test();
endtask

// S10 part b: a late copy of a first frame is stale in continuously increasing mode
task automatic test_ce_s10();
  int esb;
  int n[4];
  frame_t f;
  begin_test("model case S10");
  install_login(SLOT_A, SID_A, make_param(2112, 255, 1, 7, 1'b0, 1'b1));
  open_exchange(esb, 16'h0100, `CFX_POLICY_DISCARD_SEQ);
  n[0] = send(seq_frame(SID_A, 16'h0100, esb, 8'd2, 1, 0, 1, 1, 256));
  n[1] = send(seq_frame(SID_A, 16'h0100, esb, 8'd3, 2, 0, 1, 0, 256));
  n[2] = send(seq_frame(SID_A, 16'h0100, esb, 8'd3, 3, 4, 0, 1, 256));
  f = command_frame(SID_A, 16'h0100, 8'd1);
  n[3] = send(f);
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 0);
  expect_verdict(n[0], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 1, 1, 256, F_LOSS, 0));
  expect_frame(n[1], `CFX_DEST_DATA, `CFX_MODE_HOLD, esb, 0);
  expect_verdict(n[1], 1'b1);
  expect_frame(n[2], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 256);
  expect_verdict(n[2], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 2, 3, 512, F_LOSS, 0));
  expect_frame(n[3], `CFX_DEST_DROP);
  expect_verdict(n[3], 1'b0);
  for (int i = 0; i < 3; i++) expect_outcome(0);
  expect_outcome(`CFX_DROP_STALE);
  close_exchange(esb);
  end_test();
endtask

// S11: a copy of a first frame after the close opens a new exchange
task automatic test_ce_s11();
  int esb;
  int n;
  frame_t f;
  bit [255:0] e;
  begin_test("model case S11");
  install_login(SLOT_A, SID_A, make_param());
  f = command_frame(SID_A, 16'h0100, 8'd1);
  f.last_seq = 1'b1;
  n = send(f);
  wait_idle();
  expect_frame(n, `CFX_DEST_RING, `CFX_MODE_HOLD);
  expect_verdict(n, 1'b1);
  e   = expect_event(`CFX_CPL_NEW_EXCHANGE);
  esb = int'(e[`CFX_CPL_RX_ID]);
  void'(expect_event(
      `CFX_CPL_SEQ_DELIVERED, ANY, 1, 0, 0, 32, F_LAST_SEQ | F_ENDED, F_LAST_SEQ | F_ENDED
  ));
  expect_outcome(0);
  expect_commit(1'b1);
  expect_delete(esb);
  close_exchange(esb, 1'b1);
  n = send(f);
  wait_idle();
  expect_frame(n, `CFX_DEST_RING, `CFX_MODE_HOLD);
  expect_verdict(n, 1'b1);
  e = expect_event(`CFX_CPL_NEW_EXCHANGE);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 1));
  expect_outcome(0);
  expect_commit(1'b1);
  expect_delete(int'(e[`CFX_CPL_RX_ID]));
  end_test();
endtask

// P4: a first frame with a bad CRC changes nothing; its retransmission opens
task automatic test_ce_p4(int gap);
  int n[2];
  frame_t f;
  begin_test($sformatf("model case P4, gap %0d", gap));
  install_login(SLOT_A, SID_A, make_param());
  rx_gap_percent = 0;
  f = command_frame(SID_A, 16'h0100, 8'd1);
  f.crc_good = 1'b0;
  f.window = gap;
  n[0] = send(f);
  f.crc_good = 1'b1;
  f.window = 0;
  n[1] = send(f);
  wait_idle();
  expect_frame(n[0], `CFX_DEST_RING, `CFX_MODE_HOLD);
  expect_verdict(n[0], 1'b0);
  expect_frame(n[1], `CFX_DEST_RING, `CFX_MODE_HOLD);
  expect_verdict(n[1], 1'b1);
  expect_event(`CFX_CPL_NEW_EXCHANGE);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 1));
  expect_outcome(`CFX_DROP_CRC);
  expect_outcome(0);
  expect_commit(1'b0);
  expect_commit(1'b1);
  rx_gap_percent = 20;
  close_exchange(esb_of(SID_A, 16'h0100));
  end_test();
endtask

// P5: the login is removed and installed again in an opening frame's window
task automatic test_ce_p5();
  int n[2];
  frame_t f;
  begin_test("model case P5");
  install_login(SLOT_A, SID_A, make_param());
  f = command_frame(SID_A, 16'h0100, 8'd1, `CFX_POLICY_PROCESS, 2112);
  f.window = 66;
  n[0] = send(f);
  while (ops_driven % 2 == 0) @(posedge clk);
  repeat (10) @(posedge clk);
  remove_login(SLOT_A);
  @(posedge clk);
  install_login(SLOT_A, SID_A, make_param());
  wait_idle();
  f.window = 0;
  n[1] = send(f);
  wait_idle();
  expect_frame(n[0], `CFX_DEST_RING, `CFX_MODE_HOLD);
  expect_verdict(n[0], 1'b0);
  expect_frame(n[1], `CFX_DEST_RING, `CFX_MODE_HOLD);
  expect_verdict(n[1], 1'b1);
  expect_event(`CFX_CPL_NEW_EXCHANGE);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 1));
  expect_outcome(`CFX_DROP_NO_LOGIN);
  expect_outcome(0);
  expect_commit(1'b0);
  expect_commit(1'b1);
  close_exchange(esb_of(SID_A, 16'h0100));
  end_test();
endtask

// ---- Timer checks ------------------------------------------------------------------------------
// E_D_TOV is 10 ticks and the time is set by the test. A sequence whose last
// frame passed at tick T is armed for slot (T + 11) mod 64 and expires at a
// check made at tick T + 11 or later (interface specification, section 9.3).
localparam int E_D_TOV = 10;
localparam int T_OPEN = 100;
localparam int SLOT_OPEN = (T_OPEN + E_D_TOV + 1) % 64;

task automatic timer_begin(string name, int policy, output int esb, input bit [15:0] ox_id);
  begin_test(name);
  manual_time = 1'b1;
  manual_now  = 16'(T_OPEN);
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b0, E_D_TOV));
  open_exchange(esb, ox_id, policy);
  expect_map(1'b1, esb, SLOT_A);
endtask

task automatic timer_end();
  manual_time = 1'b0;
  expect_wheel_empty();
  if (seq_count[SLOT_A] != 0) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));
  end_test();
endtask

// Opens sequence seq_id with two of its frames at tick T_OPEN; returns its SSB.
function automatic int open_sequence_frames(int esb, bit [15:0] ox_id, int seq_id, ref int n[2]);
  n[0] = send(seq_frame(SID_A, ox_id, esb, 8'(seq_id), 0, 0, 1, 0));
  n[1] = send(seq_frame(SID_A, ox_id, esb, 8'(seq_id), 1, 1, 0, 0));
  return 0;
endfunction

task automatic open_two_frames(input int esb, input bit [15:0] ox_id, input int seq_id,
                               output int ssb);
  int n[2];
  void'(open_sequence_frames(esb, ox_id, seq_id, n));
  wait_idle();
  for (int i = 0; i < 2; i++) begin
    expect_frame(n[i], `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 64 * i);
    expect_verdict(n[i], 1'b1);
    expect_outcome(0);
  end
  ssb = expect_wheel(1'b1, ANY, SLOT_OPEN);
  expect_no_wheel();
endtask

// Expiry under each policy, a check before the deadline, a stale bit, and a
// late frame after the timeout.
task automatic test_timeout(int policy);
  int esb;
  int ssb;
  int n;
  int rearm;
  timer_begin($sformatf("timeout, policy %0d", policy), policy, esb, 16'h2100);
  open_two_frames(esb, 16'h2100, 2, ssb);

  // one tick before the deadline: re-armed two ticks ahead, nothing reported
  manual_now = 16'(T_OPEN + E_D_TOV);
  send_check(ssb, SLOT_OPEN);
  wait_idle();
  rearm = (T_OPEN + E_D_TOV + 2) % 64;
  void'(expect_wheel(1'b1, ssb, rearm));
  expect_quiet();

  // the bit of the old slot is stale
  send_check(ssb, SLOT_OPEN);
  wait_idle();
  expect_no_wheel();
  expect_quiet();

  // at the deadline the sequence times out under its policy
  manual_now = 16'(T_OPEN + E_D_TOV + 1);
  send_check(ssb, rearm);
  wait_idle();
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_TIMEOUT, 2, 2, 2, ANY, 0, 0, esb));
  if (policy == `CFX_POLICY_PROCESS)
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 1, 128, F_LOSS, F_LOSS, esb));
  else void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 2, ANY, ANY, ANY, 0, 0, esb));
  void'(expect_wheel(1'b0, ssb, rearm));
  expect_no_wheel();
  if (seq_count[SLOT_A] != 0) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));

  // a late frame of the timed-out sequence is stale; under Discard Exchange
  // the exchange is discarding
  n = send(seq_frame(SID_A, 16'h2100, esb, 8'd2, 2, 2, 0, 1));
  wait_idle();
  expect_frame(n, `CFX_DEST_DROP);
  expect_verdict(n, 1'b0);
  expect_outcome(policy == `CFX_POLICY_DISCARD_EXCH ? `CFX_DROP_DISCARD : `CFX_DROP_STALE);

  // the next sequence
  n = send(seq_frame(SID_A, 16'h2100, esb, 8'd3, 0, 4, 1, 1));
  wait_idle();
  if (policy == `CFX_POLICY_DISCARD_EXCH) begin
    expect_frame(n, `CFX_DEST_DROP);
    expect_verdict(n, 1'b0);
    expect_outcome(`CFX_DROP_DISCARD);
  end else begin
    expect_frame(n, `CFX_DEST_DATA, ANY, esb, 256);
    expect_verdict(n, 1'b1);
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 0, 0, 64, F_LOSS, 0, esb));
    expect_outcome(0);
  end
  expect_no_wheel();
  close_exchange(esb);
  expect_map(1'b0, esb, SLOT_A);
  timer_end();
endtask

// A sequence completes while an older one is open under Discard Exchange;
// the older one times out, and the held one is discarded with it.
task automatic test_timeout_held();
  int esb;
  int ssb;
  int n;
  timer_begin("timeout with a held delivery", `CFX_POLICY_DISCARD_EXCH, esb, 16'h2200);
  open_two_frames(esb, 16'h2200, 2, ssb);
  n = send(seq_frame(SID_A, 16'h2200, esb, 8'd3, 0, 4, 1, 1));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, 256);
  expect_verdict(n, 1'b1);
  expect_outcome(0);
  expect_quiet();
  expect_no_wheel();
  if (seq_count[SLOT_A] != 2) fail($sformatf("login count %0d, expected 2", seq_count[SLOT_A]));

  manual_now = 16'(T_OPEN + E_D_TOV + 1);
  send_check(ssb, SLOT_OPEN);
  wait_idle();
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_TIMEOUT, 2, ANY, ANY, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 2, ANY, ANY, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 3, ANY, ANY, ANY, 0, 0, esb));
  void'(expect_wheel(1'b0, ssb, SLOT_OPEN));
  close_exchange(esb);
  expect_map(1'b0, esb, SLOT_A);
  timer_end();
endtask

int window_rearms;
int window_after_end;

// The last frame of a sequence is between its passes for 12 cycles long
// after the deadline; a check presented `offset` cycles after its end pass
// never times the sequence out, whichever operation the pipeline takes first.
task automatic test_timeout_window(int offset);
  int esb;
  int ssb;
  int n;
  int aim;
  frame_t f;
  timer_begin($sformatf("check against the last frame, offset %0d", offset), `CFX_POLICY_PROCESS,
              esb, 16'h2300);
  n = send(seq_frame(SID_A, 16'h2300, esb, 8'd2, 0, 0, 1, 0));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 0);
  expect_verdict(n, 1'b1);
  expect_outcome(0);
  ssb = expect_wheel(1'b1, ANY, SLOT_OPEN);

  manual_now = 16'(T_OPEN + 5 * E_D_TOV);
  rx_gap_percent = 0;
  f = seq_frame(SID_A, 16'h2300, esb, 8'd2, 1, 1, 0, 1);
  f.window = 12;
  header_accept_cycle = -1;
  end_present_cycle = -1;
  n = send(f);
  while (header_accept_cycle < 0) @(posedge clk);
  // the end pass is presented 12 cycles after the header is accepted
  aim = header_accept_cycle + 12 + offset;
  while (cycle < aim) @(posedge clk);
  send_check(ssb, SLOT_OPEN);
  wait_idle();
  if (check_present_cycle - end_present_cycle != offset)
    fail($sformatf(
         "check presented %0d cycles after the end pass, aimed at %0d",
         check_present_cycle - end_present_cycle,
         offset
         ));
  expect_frame(n, `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 64);
  expect_verdict(n, 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 1, 128, F_LOSS, 0, esb));
  expect_outcome(0);
  // a check that saw the frame re-arms before the completion disarms
  if (wheel_log.size() > 1) window_rearms++;
  else window_after_end++;
  while (wheel_log.size() > 1) void'(expect_wheel(1'b1, ssb));
  void'(expect_wheel(1'b0, ssb));
  rx_gap_percent = 20;
  close_exchange(esb);
  expect_map(1'b0, esb, SLOT_A);
  timer_end();
endtask

// Continuously increasing SEQ_CNT: after a timeout, the gap up to the next
// flagged frame is not reported again.
task automatic test_timeout_ci();
  int esb;
  int ssb;
  int n[2];
  begin_test("timeout, continuously increasing SEQ_CNT");
  manual_time = 1'b1;
  manual_now  = 16'(T_OPEN);
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1, E_D_TOV));
  open_exchange(esb, 16'h2700, `CFX_POLICY_PROCESS);
  expect_map(1'b1, esb, SLOT_A);
  n[0] = send(seq_frame(SID_A, 16'h2700, esb, 8'd2, 1, 0, 1, 0));
  n[1] = send(seq_frame(SID_A, 16'h2700, esb, 8'd2, 2, 1, 0, 0));
  wait_idle();
  for (int i = 0; i < 2; i++) begin
    expect_frame(n[i], `CFX_DEST_DATA, ANY, esb, 64 * i);
    expect_verdict(n[i], 1'b1);
    expect_outcome(0);
  end
  ssb = expect_wheel(1'b1, ANY, SLOT_OPEN);

  manual_now = 16'(T_OPEN + E_D_TOV + 1);
  send_check(ssb, SLOT_OPEN);
  wait_idle();
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_TIMEOUT, 2, 3, 3, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 1, 2, 128, F_LOSS, F_LOSS, esb));
  void'(expect_wheel(1'b0, ssb, SLOT_OPEN));

  // SEQ_CNT 3 to 5 went with the timed-out tail
  n[0] = send(seq_frame(SID_A, 16'h2700, esb, 8'd3, 6, 4, 1, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, ANY, esb, 256);
  expect_verdict(n[0], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 6, 6, 64, F_LOSS, 0, esb));
  expect_outcome(0);
  close_exchange(esb);
  expect_map(1'b0, esb, SLOT_A);
  timer_end();
endtask

// Removes the FRAME and VERDICT records of one accepted frame from the
// record stream and checks them, leaving the entries in their order.
function automatic void take_frame_records(int handle, longint offset);
  int found;
  found = 0;
  for (int i = 0; i < plop_log.size(); i++) begin
    bit [`CFX_PLOP_W-1:0] p;
    p = plop_log[i];
    if (p[`CFX_PLOP_HANDLE] == (`CFX_HANDLE_W)'(handle) && p[`CFX_PLOP_KIND] != `CFX_PL_EVENT) begin
      checks++;
      if (p[`CFX_PLOP_KIND] == `CFX_PL_FRAME &&
          (p[`CFX_PLOP_DEST] != `CFX_DEST_DATA || p[`CFX_PLOP_OFFSET] != 32'(offset)))
        fail($sformatf(
             "FRAME %0d dest %0d offset %0d", handle, p[`CFX_PLOP_DEST], p[`CFX_PLOP_OFFSET]));
      if (p[`CFX_PLOP_KIND] == `CFX_PL_VERDICT && !p[`CFX_PLOP_WRITE])
        fail($sformatf("VERDICT %0d not written", handle));
      plop_log.delete(i);
      i--;
      found++;
    end
  end
  if (found != 2) fail($sformatf("%0d FRAME and VERDICT records of frame %0d", found, handle));
endfunction

// Continuously increasing SEQ_CNT, sequence 2 open. It times out while the
// first frame of sequence 4, with a gap before it, arrives `offset` cycles
// after the check. Whichever reaches the pipeline first ends sequence 2: the
// timeout reports SEQ_CNT 3, the frame the gap 3 to 4 and parks sequence 4.
// No sequence is delivered twice.
task automatic test_timeout_charge(int offset);
  int esb;
  int ssb;
  int n[2];
  bit [255:0] e;
  begin_test($sformatf("timeout against a charged gap, offset %0d", offset));
  manual_time = 1'b1;
  manual_now  = 16'(T_OPEN);
  install_login(SLOT_A, SID_A, make_param(2112, 255, 2, 7, 1'b0, 1'b1, E_D_TOV));
  open_exchange(esb, 16'h2600, `CFX_POLICY_PROCESS);
  // the command had SEQ_CNT 0
  for (int i = 0; i < 2; i++)
    n[i] = send(seq_frame(SID_A, 16'h2600, esb, 8'd2, 1 + i, i, i == 0, 0));
  wait_idle();
  for (int i = 0; i < 2; i++) begin
    expect_frame(n[i], `CFX_DEST_DATA, ANY, esb, 64 * i);
    expect_verdict(n[i], 1'b1);
    expect_outcome(0);
  end
  ssb = expect_wheel(1'b1, ANY, SLOT_OPEN);

  manual_now = 16'(T_OPEN + E_D_TOV + 1);
  rx_gap_percent = 0;
  send_check(ssb, SLOT_OPEN);
  repeat (offset) @(posedge clk);
  n[0] = send(seq_frame(SID_A, 16'h2600, esb, 8'd4, 5, 32, 1, 0));
  wait_idle();
  rx_gap_percent = 20;
  // the frame's records may come between or after the check's entries
  take_frame_records(n[0], 2048);
  expect_outcome(0);
  e = expect_event(`CFX_CPL_LOSS, ANY, 2, 3, ANY, ANY, 0, 0, esb);
  if (e[`CFX_CPL_REASON] == `CFX_LOSS_TIMEOUT) begin
    // the check came first; the timeout reported the tail
    if (e[`CFX_CPL_SEQ_CNT_LAST] != 16'd3) fail("timeout of sequence 2 is not 3 to 3");
    expect_access(n[0], 1, 1, 0, 1, 0);
  end else if (e[`CFX_CPL_REASON] != `CFX_LOSS_GAP || e[`CFX_CPL_SEQ_CNT_LAST] != 16'd4) begin
    fail("loss of sequence 2 is neither its timeout nor the gap 3 to 4");
  end else begin
    expect_access(n[0], 1, 1, 1, 0, 0);
  end
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 1, 2, 128, F_LOSS, F_LOSS, esb));
  close_open_exchange(esb, 4, 1);
  wheel_log.delete();
  map_log.delete();
  timer_end();
endtask

// Checks that reach a sequence already ended: completed and freed, aborted,
// or closed. None reports anything or arms the wheel.
task automatic test_timeout_ended(int how);
  int esb;
  int ssb;
  int n;
  timer_begin($sformatf("check after the sequence ended, case %0d", how), `CFX_POLICY_PROCESS, esb,
              16'h2400);
  open_two_frames(esb, 16'h2400, 2, ssb);
  if (how == 0) begin
    n = send(seq_frame(SID_A, 16'h2400, esb, 8'd2, 2, 2, 0, 1));
    wait_idle();
    expect_frame(n, `CFX_DEST_DATA, `CFX_MODE_CUT, esb, 128);
    expect_verdict(n, 1'b1);
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 2, 192, F_LOSS, 0, esb));
    expect_outcome(0);
  end else if (how == 1) begin
    host_op(`CFX_CMD_ABORT_EXCHANGE, esb, 32'h2401);
    wait_idle();
    void'(expect_event(`CFX_CPL_ABORTED, ANY, ANY, ANY, ANY, ANY, 0, 0, esb));
    void'(expect_event(`CFX_CPL_COMMAND_DONE, ANY, ANY, ANY, ANY, ANY, 0, 0, esb));
    expect_delete(esb);
  end else begin
    host_op(`CFX_CMD_CLOSE_EXCHANGE, esb, 32'h2402);
    wait_idle();
    void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_TIMEOUT, 2));
    void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 1, 128, F_LOSS, F_LOSS));
    void'(expect_event(`CFX_CPL_COMMAND_DONE));
    expect_delete(esb);
    expect_free(esb);
    expect_map(1'b0, esb, SLOT_A);
  end
  void'(expect_wheel(1'b0, ssb, SLOT_OPEN));
  manual_now = 16'(T_OPEN + E_D_TOV + 1);
  send_check(ssb, SLOT_OPEN);
  wait_idle();
  expect_quiet();
  expect_no_wheel();
  if (how != 2) close_exchange(esb, how == 1);
  if (how != 2) expect_map(1'b0, esb, SLOT_A);
  timer_end();
endtask

// ---- Reclaim terminations ------------------------------------------------------------------------
task automatic test_reclaim();
  int esb;
  int ssb;
  int n;
  timer_begin("reclaim terminations", `CFX_POLICY_PROCESS, esb, 16'h2500);
  open_two_frames(esb, 16'h2500, 2, ssb);

  // the login is live: nothing happens
  term_queue.push_back(esb);
  wait_idle();
  expect_quiet();
  expect_no_wheel();

  // the login is removed: the exchange is terminated once
  remove_login(SLOT_A);
  term_queue.push_back(esb);
  term_queue.push_back(esb);
  term_queue.push_back((esb + 1) % EXCHANGES);
  wait_idle();
  void'(expect_event(`CFX_CPL_TERMINATED, ANY, ANY, ANY, ANY, ANY, 0, 0, esb));
  expect_delete(esb);
  void'(expect_wheel(1'b0, ssb, SLOT_OPEN));
  expect_no_wheel();
  if (seq_count[SLOT_A] != 0) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));
  n = send(seq_frame(SID_A, 16'h2500, esb, 8'd2, 2, 2, 0, 1));
  wait_idle();
  expect_frame(n, `CFX_DEST_DROP);
  expect_verdict(n, 1'b0);
  expect_outcome(`CFX_DROP_NO_LOGIN);

  // the index is freed by the host's close
  close_exchange(esb, 1'b1);
  expect_map(1'b0, esb, SLOT_A);
  term_queue.push_back(esb);
  wait_idle();
  expect_quiet();
  timer_end();
endtask

// Removes the first placement record of a kind (and completion type for an
// event) from the log, wherever it is; the order of a termination against
// the records of a frame in its window is not fixed.
function automatic bit [`CFX_PLOP_W-1:0] take_plop(int kind, int cpl_type = ANY, int handle = ANY);
  bit [255:0] e;
  checks++;
  foreach (plop_log[i]) begin
    e = plop_log[i][`CFX_PLOP_EVENT];
    if (plop_log[i][`CFX_PLOP_KIND] == 2'(kind) &&
        (cpl_type == ANY || e[`CFX_CPL_TYPE] == 8'(cpl_type)) &&
        (handle == ANY || plop_log[i][`CFX_PLOP_HANDLE] == (`CFX_HANDLE_W)'(handle))) begin
      take_plop = plop_log[i];
      plop_log.delete(i);
      return take_plop;
    end
  end
  fail($sformatf("missing placement record kind %0d type %0h handle %0d", kind, cpl_type, handle));
  return '0;
endfunction

// A frame between its passes when its exchange is terminated: counted
// NO_LOGIN when a reclaim visit terminated it for a stale login, ABORTING
// when a tag replacement terminated it with its login live.
task automatic test_reclaim_window(bit stale);
  int esb;
  int ssb;
  int n;
  int opener;
  int new_esb;
  frame_t f;
  frame_t g;
  bit [`CFX_PLOP_W-1:0] verdict;
  timer_begin(stale ? "reclaim visit in a frame's window" : "tag replacement in a frame's window",
              `CFX_POLICY_PROCESS, esb, 16'h2600);
  open_two_frames(esb, 16'h2600, 2, ssb);

  f = seq_frame(SID_A, 16'h2600, esb, 8'd2, 2, 2, 0, 0);
  f.window = 80;
  if (stale) begin
    n = send(f);
    while (rx_queue.size() > 1) @(posedge clk);
    repeat (12) @(posedge clk);
    remove_login(SLOT_A);
    term_queue.push_back(esb);
  end else begin
    // a first-sequence frame of the same key replaces the tag of the live
    // exchange, and the frame follows it at once
    g = command_frame(SID_A, 16'h2600, 8'd7);
    replace_key = {SID_A, 16'h2600};
    replace_armed = 1'b1;
    opener = send(g);
    n = send(f);
  end
  wait_idle();

  if (!stale) begin
    new_esb = esb_of(SID_A, 16'h2600);
    void'(take_plop(`CFX_PL_FRAME, ANY, opener));
    void'(take_plop(`CFX_PL_VERDICT, ANY, opener));
    void'(take_plop(`CFX_PL_EVENT, `CFX_CPL_NEW_EXCHANGE));
    void'(take_plop(`CFX_PL_EVENT, `CFX_CPL_SEQ_DELIVERED));
    expect_outcome(0);
    expect_commit(1'b1);
    expect_map(1'b1, new_esb, SLOT_A);
  end
  void'(take_plop(`CFX_PL_FRAME, ANY, n));
  void'(take_plop(`CFX_PL_EVENT, `CFX_CPL_TERMINATED));
  verdict = take_plop(`CFX_PL_VERDICT, ANY, n);
  if (verdict[`CFX_PLOP_WRITE]) fail("frame of a terminated exchange written");
  expect_outcome(stale ? `CFX_DROP_NO_LOGIN : `CFX_DROP_ABORTING);
  if (stale) expect_delete(esb);
  void'(expect_wheel(1'b0, ssb, SLOT_OPEN));
  expect_no_wheel();
  expect_quiet();

  close_exchange(esb, 1'b1);
  expect_map(1'b0, esb, SLOT_A);
  if (!stale) begin
    close_exchange(new_esb);
    expect_map(1'b0, new_esb, SLOT_A);
  end
  timer_end();
endtask

// A re-login leaves the old login's open sequence out of the count at once.
// With CONCURRENT_SEQ 1 a sequence of the new login opens while the old
// exchange still holds one, and the termination of the old exchange, issued
// `offset` cycles ahead of the opening frame, releases nothing of the new
// login's count.
task automatic test_relogin_count(int offset);
  int old_esb;
  int new_esb;
  int ssb;
  int n[2];
  int opener;
  bit [`CFX_PLOP_W-1:0] p;
  begin_test($sformatf("count across a re-login, offset %0d", offset));
  manual_time = 1'b1;
  manual_now  = 16'(T_OPEN);
  install_login(SLOT_A, SID_A, make_param(2112, 1, 2, 7, 1'b0, 1'b0, E_D_TOV));
  open_exchange(old_esb, 16'h2700, `CFX_POLICY_PROCESS);
  open_two_frames(old_esb, 16'h2700, 2, ssb);
  if (seq_count[SLOT_A] != 1) fail($sformatf("login count %0d, expected 1", seq_count[SLOT_A]));

  install_login(SLOT_A, SID_A, make_param(2112, 1, 2, 7, 1'b0, 1'b0, E_D_TOV));
  open_exchange(new_esb, 16'h2701, `CFX_POLICY_PROCESS);

  term_queue.push_back(old_esb);
  repeat (offset) @(negedge clk);
  opener = send(seq_frame(SID_A, 16'h2701, new_esb, 8'd2, 0, 0, 1, 0));
  wait_idle();
  void'(take_plop(`CFX_PL_EVENT, `CFX_CPL_TERMINATED));
  void'(take_plop(`CFX_PL_FRAME, ANY, opener));
  p = take_plop(`CFX_PL_VERDICT, ANY, opener);
  if (!p[`CFX_PLOP_WRITE]) fail("the first frame of the new login's sequence was not written");
  expect_outcome(0);
  expect_delete(old_esb);
  expect_quiet();
  if (seq_count[SLOT_A] != 1) fail($sformatf("login count %0d, expected 1", seq_count[SLOT_A]));

  n[0] = send(seq_frame(SID_A, 16'h2701, new_esb, 8'd2, 1, 1, 0, 1));
  wait_idle();
  expect_frame(n[0], `CFX_DEST_DATA, ANY, new_esb, 64);
  expect_verdict(n[0], 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 2, 0, 1, 128, F_LOSS, 0, new_esb));
  expect_outcome(0);
  if (seq_count[SLOT_A] != 0) fail($sformatf("login count %0d, expected 0", seq_count[SLOT_A]));
  close_exchange(old_esb, 1'b1);
  close_exchange(new_esb);
  wheel_log.delete();
  wheel_bits.delete();
  map_log.delete();
  manual_time = 1'b0;
  end_test();
endtask

// Discard Sequence: a sequence that is discarding after a gap still reports
// its timeout, from its next expected SEQ_CNT, then its discard.
task automatic test_timeout_discarding();
  int esb;
  int ssb;
  int n;
  bit [`CFX_PLOP_W-1:0] p;
  bit [255:0] e;
  timer_begin("timeout of a discarding sequence", `CFX_POLICY_DISCARD_SEQ, esb, 16'h2800);
  open_two_frames(esb, 16'h2800, 2, ssb);

  // SEQ_CNT 2 is lost; the frame after it reveals the gap and is dropped
  n = send(seq_frame(SID_A, 16'h2800, esb, 8'd2, 3, 3, 0, 0));
  wait_idle();
  void'(take_plop(`CFX_PL_FRAME, ANY, n));
  p = take_plop(`CFX_PL_EVENT, `CFX_CPL_LOSS);
  e = p[`CFX_PLOP_EVENT];
  if (e[`CFX_CPL_REASON] != `CFX_LOSS_GAP || e[`CFX_CPL_SEQ_CNT_FIRST] != 16'd2 ||
      e[`CFX_CPL_SEQ_CNT_LAST] != 16'd2)
    fail($sformatf("gap LOSS reason %0d range %0d..%0d, expected 1, 2..2", e[`CFX_CPL_REASON],
                   e[`CFX_CPL_SEQ_CNT_FIRST], e[`CFX_CPL_SEQ_CNT_LAST]));
  p = take_plop(`CFX_PL_VERDICT, ANY, n);
  if (p[`CFX_PLOP_WRITE]) fail("frame of a discarding sequence written");
  expect_outcome(`CFX_DROP_DISCARD);
  expect_no_wheel();
  expect_quiet();

  // the timeout reports the SEQ_CNTs from the next expected one, then the
  // discard
  manual_now = 16'(T_OPEN + E_D_TOV + 1);
  send_check(ssb, SLOT_OPEN);
  wait_idle();
  void'(expect_event(`CFX_CPL_LOSS, `CFX_LOSS_TIMEOUT, 2, 4, 4, ANY, 0, 0, esb));
  void'(expect_event(`CFX_CPL_SEQ_DISCARDED, ANY, 2, ANY, ANY, ANY, 0, 0, esb));
  void'(expect_wheel(1'b0, ssb, SLOT_OPEN));
  expect_no_wheel();
  expect_quiet();
  if (seq_count[SLOT_A] != 0) fail($sformatf("login sequence count %0d", seq_count[SLOT_A]));

  // the next sequence is delivered normally
  n = send(seq_frame(SID_A, 16'h2800, esb, 8'd3, 0, 4, 1, 1));
  wait_idle();
  expect_frame(n, `CFX_DEST_DATA, ANY, esb, 256);
  expect_verdict(n, 1'b1);
  void'(expect_event(`CFX_CPL_SEQ_DELIVERED, ANY, 3, 0, 0, 64, F_LOSS, 0, esb));
  expect_outcome(0);
  expect_no_wheel();
  close_exchange(esb);
  expect_map(1'b0, esb, SLOT_A);
  timer_end();
endtask

// Highest SEQ_CNT of ABORTED: sequence A leads from its second frame, B then
// moves the exchange's value by ending, and A runs on for more than half the
// counter range past it with middle frames only.
task automatic test_highest_wrap();
  int esb;
  int n;
  int last;
  frame_t f;
  bit [`CFX_PLOP_W-1:0] p;
  bit [255:0] e;
  begin_test("highest SEQ_CNT over half the counter range");
  install_login(SLOT_A, SID_A, make_param());
  open_exchange(esb, 16'h710, `CFX_POLICY_PROCESS);
  rx_gap_percent = 0;
  plop_ready_percent = 100;
  last = 33000;
  for (int i = 0; i <= last; i++) begin
    if (i == 2) begin
      for (int k = 0; k < 6; k++) begin
        f = seq_frame(SID_A, 16'h710, esb, 8'd3, k, 0, k == 0, k == 5, 0);
        f.rel_off = 1'b0;
        void'(send(f));
      end
    end
    f = seq_frame(SID_A, 16'h710, esb, 8'd2, i, 0, i == 0, 1'b0, 0);
    f.rel_off = 1'b0;
    n = send(f);
    if (rx_queue.size() > 64) while (rx_queue.size() > 8) @(posedge clk);
    if (plop_log.size() > 64 || i == last) begin
      if (i == last) wait_idle();
      while (plop_log.size() > 0) begin
        p = plop_log.pop_front();
        e = p[`CFX_PLOP_EVENT];
        if (p[`CFX_PLOP_KIND] == `CFX_PL_VERDICT && !p[`CFX_PLOP_WRITE]) fail("frame rejected");
        if (p[`CFX_PLOP_KIND] == `CFX_PL_EVENT && e[`CFX_CPL_TYPE] != `CFX_CPL_SEQ_DELIVERED)
          fail($sformatf("event %0h", e[`CFX_CPL_TYPE]));
      end
      while (drop_log.size() > 0) if (drop_log.pop_front() != 0) fail("frame dropped");
    end
  end
  wheel_log.delete();

  host_op(`CFX_CMD_ABORT_EXCHANGE, esb, 32'h7100);
  wait_idle();
  p = take_plop(`CFX_PL_EVENT, `CFX_CPL_ABORTED);
  e = p[`CFX_PLOP_EVENT];
  if (e[`CFX_CPL_SEQ_CNT_LAST] != 16'(last))
    fail($sformatf("ABORTED highest SEQ_CNT %0d, expected %0d", e[`CFX_CPL_SEQ_CNT_LAST], last));
  void'(take_plop(`CFX_PL_EVENT, `CFX_CPL_COMMAND_DONE));
  expect_delete(esb);
  expect_quiet();
  close_exchange(esb, 1'b1);
  wheel_log.delete();
  wheel_bits.delete();
  rx_gap_percent = 20;
  plop_ready_percent = 70;
  end_test();
endtask

// end passes that park a sequence
int parks;
always @(posedge clk)
  if (!rst && dut.d_valid_reg && dut.advance && dut.d_op_reg[`CFX_OPR_KIND] == `CFX_TOP_RX_END &&
      dut.dec_esb_we && dut.held_plan_reg[`CFX_PLAN_PARK])
    parks++;

// ---- Random traffic with invariants --------------------------------------------------------------
// Several exchanges with interleaved sequences, faults, host operations and
// reset in mid-traffic. Checks the record stream structure, one outcome per
// frame, commits against opens, and the per-frame access bound.
task automatic test_random(int frames, bit with_reset);
  int open_esb[$];
  int next_cnt[int];
  int next_seq[int];
  int seq_frames[int];
  bit ci_of[int];
  bit [15:0] ox_of[int];
  int frames_sent;
  int headers;
  int ends;
  int expected_frame;
  bit in_frame;
  int handle;
  int over_three;
  over_three = 0;
  parks = 0;
  begin_test($sformatf("random traffic, reset %0d", with_reset));
  install_login(SLOT_A, SID_A, make_param(2112, 64, 2, 7, 1'b0, 1'b0));
  install_login(SLOT_B, SID_B, make_param(1024, 8, 1, 7, 1'b1, 1'b1));
  frames_sent = 0;
  while (frames_sent < frames) begin
    int action;
    action = $urandom_range(99);
    if (rx_queue.size() > 16) begin
      @(posedge clk);
      continue;
    end
    if (action < 8 || open_esb.size() == 0) begin
      bit [15:0] ox;
      bit [23:0] sid;
      ox  = 16'($urandom_range(16'h0FFF));
      sid = $urandom_range(1) ? SID_A : SID_B;
      void'(send(command_frame(sid, ox, 8'd1, $urandom_range(2))));
      frames_sent++;
      wait_idle(4);
      if (esb_of(sid, ox) >= 0 && !(esb_of(sid, ox) inside {open_esb})) begin
        open_esb.push_back(esb_of(sid, ox));
        ox_of[esb_of(sid, ox)] = ox;
        // the command frame was SEQ_CNT 0 of the exchange's counter
        ci_of[esb_of(sid, ox)] = sid == SID_B;
        next_cnt[esb_of(sid, ox)] = sid == SID_B ? 1 : 0;
        seq_frames[esb_of(sid, ox)] = 0;
        next_seq[esb_of(sid, ox)] = 2;
      end
    end else if (action < 12) begin
      int x;
      x = $urandom_range(open_esb.size() - 1);
      host_op($urandom_range(2) == 0 ? `CFX_CMD_POST_BUFFER : `CFX_CMD_CLOSE_EXCHANGE, open_esb[x],
              $urandom(), make_bufd($urandom_range(1 << 16)));
      if (host_queue[$].opcode == `CFX_CMD_CLOSE_EXCHANGE) open_esb.delete(x);
    end else if (action < 14) begin
      int x;
      x = $urandom_range(open_esb.size() - 1);
      host_op(`CFX_CMD_ABORT_EXCHANGE, open_esb[x], $urandom());
    end else begin
      int x;
      int e;
      frame_t f;
      bit [23:0] sid;
      x   = $urandom_range(open_esb.size() - 1);
      e   = open_esb[x];
      sid = esb_reserved[e] ? SID_A : SID_A;
      foreach (tag_of_key[k]) if (tag_of_key[k] == e) sid = k[39:16];
      // continuously increasing mode: now and then the next sequence starts
      // before the last frame of the open one
      if (ci_of[e] && seq_frames[e] != 0 && $urandom_range(10) == 0) begin
        seq_frames[e] = 0;
        next_seq[e]   = (next_seq[e] + 1) % 200 + 2;
      end
      f = seq_frame(
          sid,
          ox_of[e],
          e,
          8'(next_seq[e]),
          next_cnt[e],
          next_cnt[e],
          seq_frames[e] == 0,
          $urandom_range(
              4
          ) == 0,
          32 * $urandom_range(
              1, 8)
      );
      if ($urandom_range(20) == 0) f.crc_good = 1'b0;
      if ($urandom_range(30) == 0) f.seq_cnt += 1;
      if ($urandom_range(30) == 0) begin
        if (use_ref) f.length = 1040 + 32 * $urandom_range(40);
        else f.oversize = 1'b1;
      end
      if ($urandom_range(10) == 0) f.rx_id = 16'hFFFF;
      if ($urandom_range(20) == 0) f.window = $urandom_range(70);
      if (ci_of[e] && f.sof && $urandom_range(8) == 0) f.sof = 1'b0;
      void'(send(f));
      frames_sent++;
      next_cnt[e]++;
      seq_frames[e]++;
      if (f.end_seq) begin
        if (!ci_of[e]) next_cnt[e] = 0;
        seq_frames[e] = 0;
        next_seq[e]   = (next_seq[e] + 1) % 200 + 2;
      end
    end
    if (with_reset && frames_sent == frames / 2) begin
      repeat ($urandom_range(20)) @(posedge clk);
      reset_dut($urandom_range(1, 5));
      install_login(SLOT_A, SID_A, make_param(2112, 64, 2, 7, 1'b0, 1'b0));
      install_login(SLOT_B, SID_B, make_param(1024, 8, 1, 7, 1'b1, 1'b1));
      open_esb.delete();
      frames_sent++;
    end
  end
  wait_idle();

  // structure of the record stream
  in_frame = 1'b0;
  headers = 0;
  ends = 0;
  foreach (plop_log[i]) begin
    bit [`CFX_PLOP_W-1:0] p;
    p = plop_log[i];
    if (p[`CFX_PLOP_KIND] == `CFX_PL_FRAME) begin
      if (in_frame) fail("FRAME while a frame is open");
      in_frame = 1'b1;
      handle   = int'(p[`CFX_PLOP_HANDLE]);
      headers++;
    end else if (p[`CFX_PLOP_KIND] == `CFX_PL_VERDICT) begin
      if (!in_frame || handle != int'(p[`CFX_PLOP_HANDLE])) fail("VERDICT without its FRAME");
      in_frame = 1'b0;
      ends++;
    end
  end
  if (headers != ends) fail($sformatf("%0d FRAME records, %0d VERDICT records", headers, ends));
  if (drop_log.size() != ends)
    fail($sformatf("%0d outcomes for %0d frames", drop_log.size(), ends));
  if (pending.size() != 0) fail($sformatf("%0d opens never committed", pending.size()));
  foreach (access_count[f]) begin
    int total;
    total = 0;
    for (int i = 0; i < 6; i++) total += access_count[f][i];
    if (total > 3) begin
      fail($sformatf("frame %0d made %0d context accesses", f, total));
      over_three++;
    end
  end
  if (use_ref) begin
    int counted;
    counted = 0;
    for (int i = 0; i < LOGINS; i++) counted += seq_count[i];
    $display("  open sequences: login counters %0d, free-list use %0d, reference model %0d",
             counted, SEQUENCES - int'(dut.free_count), ref_dpi_open_sequences());
  end
  plop_log.delete();
  drop_log.delete();
  commit_log.delete();
  delete_log.delete();
  free_log.delete();
  $display(
      "  %-40s done, %0d frames, %0d parked openings, %0d past three context accesses, %0d errors so far",
      test_name, ends, parks, over_three, errors);
endtask

// ---- Sequence of tests ------------------------------------------------------------------------------
initial begin
  string only;
  cycle = 0;
  errors = 0;
  checks = 0;
  rx_gap_percent = 20;
  plop_ready_percent = 70;
  if (!$value$plusargs("test=%s", only)) only = "all";
  rst = 1'b1;

  if (only == "all" || only == "directed" || only == "full") begin
    test_access_table();
    for (int p = 0; p < 3; p++) for (int lost = 0; lost < 4; lost++) test_loss(p, lost);
    test_frame_errors();
    test_random_offset();
    test_seqcnt_ci();
    test_limits();
    test_no_ssb();
    test_refused();
    test_ring_full();
    test_held_delivery(1'b0);
    test_held_delivery(1'b1);
    test_below_first();
    test_high_over_clear(1'b1);
    test_high_over_clear(1'b0);
    test_clear_one_open();
    test_fence_below(0);
    test_fence_below(4);
    test_host_in_window(`CFX_CMD_POST_BUFFER);
    test_host_in_window(`CFX_CMD_ABORT_EXCHANGE);
    test_host_in_window(`CFX_CMD_CLOSE_EXCHANGE);
    test_abts();
    test_replace();
    test_firmware_and_commands();
    test_stale();
    test_back_to_back();
  end
  if (only == "all" || only == "directed" || only == "full" || only == "model") begin
    test_ce_s1(1'b0);
    test_ce_s1(1'b1);
    test_ce_s4();
    test_ce_s6();
    test_ce_s8();
    test_ce_s10();
    test_ce_s11();
    for (int gap = 0; gap < 3; gap++) test_ce_p4(gap);
    test_ce_p5();
  end
  if (only == "all" || only == "directed" || only == "full" || only == "park") begin
    for (int p = 0; p < 3; p++) test_park_tail_lost(p);
    for (int p = 0; p < 3; p++) test_park_unflagged(p);
    test_park_timeout();
    for (int how = 0; how < 3; how++) test_park_release(how);
    test_park_crc(`CFX_POLICY_PROCESS);
    test_park_crc(`CFX_POLICY_DISCARD_SEQ);
    test_park_again();
    test_park_rules();
    test_park_back_to_back();
    for (int offset = 0; offset <= 8; offset++) test_park_check_race(offset);
  end
  if (only == "all" || only == "timer" || only == "full") begin
    for (int p = 0; p < 3; p++) test_timeout(p);
    test_timeout_held();
    test_timeout_discarding();
    // from both passes inside the frame's window to both after its end pass
    for (int offset = -9; offset <= 2; offset++) test_timeout_window(offset);
    $display("  checks against the last frame: %0d found it in its window, %0d after its end pass",
             window_rearms, window_after_end);
    if (window_rearms == 0 || window_after_end == 0) fail("check offsets missed a case");
    for (int how = 0; how < 3; how++) test_timeout_ended(how);
    for (int offset = 0; offset <= 10; offset++) test_timeout_charge(offset);
    test_timeout_ci();
    test_reclaim();
    test_reclaim_window(1'b1);
    test_reclaim_window(1'b0);
    for (int offset = 0; offset <= 6; offset++) test_relogin_count(offset);
  end
  if (only == "all" || only == "full" || only == "report") run_report_tests();
  if (only == "all" || only == "transmit") begin
    run_tx_tests();
    $display("  longest wait of a transmit request: %0d cycles", tx_wait_max);
  end
  if (only == "all" || only == "seqcnt") run_seqcnt_tests();
  if (only == "all" || only == "wrap") begin
    test_seqcnt_wrap();
    test_highest_wrap();
  end
  if (only == "all" || only == "random") begin
    test_random(3000, 1'b0);
    test_random(3000, 1'b1);
  end
  if (only == "all" || only == "reference") begin
    use_ref = 1'b1;
    test_random(3000, 1'b0);
    test_random(3000, 1'b1);
    $display("  reference model: %0d outcome mismatches", ref_mismatches);
    use_ref = 1'b0;
  end

  $display("  longest wait of a host operation: %0d cycles", host_wait_max);
  if (errors == 0) $display("PASS tb_cfx_seq_tracker: %0d checks, %0d cycles", checks, cycle);
  else $display("FAIL tb_cfx_seq_tracker: %0d errors, %0d checks", errors, checks);
  $finish;
end
