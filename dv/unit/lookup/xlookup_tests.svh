// ============================================================================
// xlookup_tests.svh : exchange lookup directed and random phases
// ============================================================================
// Included inside tb_cfx_xlookup after the model and the drivers.

// OX_ID of every header pass out of the unit, by frame
bit [15:0] opened_ox[int];

// Keys of the directed phases, so that a new key never meets an old one
bit used_key[bit [39:0]];

// ---- Helpers -------------------------------------------------------------------
function automatic bit [15:0] fresh_ox(bit [23:0] s_id, int set);
  bit [15:0] ox_id;
  do ox_id = ox_id_for_set(s_id, set); while (used_key.exists({s_id, ox_id}));
  used_key[{s_id, ox_id}] = 1'b1;
  return ox_id;
endfunction

task automatic wait_cycles(int cycles);
  repeat (cycles) @(posedge clk);
endtask

// Wait until every record is out, every open is resolved and the unit is idle.
task automatic wait_quiet(string phase);
  int start;
  start = cycle;
  while (send_queue.size() != 0 || in_flight.size() != 0 || script.size() != 0 ||
         tracker_pending.size() != 0 || login_requests.size() != 0 || s_op_valid ||
         end_reports.size() != 0 || update_held) begin
    @(posedge clk);
    if (cycle - start > 400_000) begin
      fail($sformatf("%s: no quiet state after %0d cycles", phase, cycle - start));
      return;
    end
  end
  start = cycle;
  while (busy) begin
    @(posedge clk);
    if (cycle - start > 200) begin
      fail($sformatf("%s: busy stays high with no work", phase));
      return;
    end
  end
endtask

task automatic wait_end_seen();
  while (tracker_pending.size() == 0 || !tracker_pending[0].end_seen) @(posedge clk);
endtask

task automatic run_script(script_t item);
  script.push_back(item);
  while (script.size() != 0) @(posedge clk);
endtask

function automatic script_t no_update();
  script_t item;
  item = '{default: 0};
  return item;
endfunction

task automatic set_tracker(int keep, int deletes, int frees, int logins);
  keep_percent   = keep;
  delete_percent = deletes;
  free_percent   = frees;
  login_percent  = logins;
endtask

function automatic bit [2:0] result_of(int frame);
  if (!header_result.exists(frame)) return 3'd7;
  return header_result[frame][`CFX_XLU_RESULT];
endfunction

function automatic void expect_result(string phase, int frame, bit [2:0] result, bit [3:0] drop,
                                      int place = -1, int in_cam = -1);
  bit [`CFX_XLU_W-1:0] lookup;
  if (!header_result.exists(frame)) begin
    fail($sformatf("%s: frame %0d has no result", phase, frame));
    return;
  end
  lookup = header_result[frame];
  if (lookup[`CFX_XLU_RESULT] != result || lookup[`CFX_XLU_DROP] != drop ||
      (place >= 0 && int'(lookup[`CFX_XLU_WAY]) != place) ||
      (in_cam >= 0 && int'(lookup[`CFX_XLU_IN_CAM]) != in_cam)) begin
    fail($sformatf(
         "%s: frame %0d result %0d drop %0d place %0d in CAM %0d, expected %0d %0d %0d %0d",
         phase,
         frame,
         lookup[`CFX_XLU_RESULT],
         lookup[`CFX_XLU_DROP],
         lookup[`CFX_XLU_WAY],
         lookup[`CFX_XLU_IN_CAM],
         result,
         drop,
         place,
         in_cam
         ));
  end
endfunction

function automatic bit [11:0] esb_of(int frame);
  return header_result[frame][`CFX_XLU_ESB];
endfunction

function automatic bit [23:0] s_id_of(int index);
  return pool_s_id[index];
endfunction

// Fresh unit and login table for a directed phase
task automatic fresh_start();
  used_key.delete();
  reset_unit(3);
  while (!init_done) @(posedge clk);
  @(posedge clk);
endtask

// Delete an exchange's tag and free its index, one cycle each
task automatic close_exchange(int esb);
  script_t item;
  item              = no_update();
  item.delete_valid = 1'b1;
  item.set          = esb_set[esb];
  item.place        = esb_place[esb];
  item.in_cam       = esb_in_cam[esb];
  item.esb          = 12'(esb);
  run_script(item);
  item          = no_update();
  item.free     = 1'b1;
  item.free_esb = 12'(esb);
  run_script(item);
endtask

// ---- Reset and the first record --------------------------------------------------
task automatic test_first_record();
  int release_cycle;
  int frame;
  valid_percent = 100;
  ready_percent = 100;
  for (int round = 0; round < 3; round++) begin
    reset_unit(1 + round);
    release_cycle = cycle;
    frame = push_frame(s_id_of(0), 16'h0001, 16'h0005, 1'b0, CLASS_CONTEXT);
    while (!init_done_seen || first_accept_cycle < 0) @(posedge clk);
    @(posedge clk);
    if (first_accept_cycle != init_first_cycle) begin
      fail($sformatf(
           "first record taken in cycle %0d, initialisation ended in cycle %0d",
           first_accept_cycle,
           init_first_cycle
           ));
    end
    if (init_first_cycle - release_cycle > SETS + 4) begin
      fail($sformatf("initialisation took %0d cycles", init_first_cycle - release_cycle));
    end
    wait_quiet("first record");
    expect_result("first record", frame, XLU_BY_RX_ID, DROP_NONE);
  end
endtask

// ---- RX_ID path and pass-through records -----------------------------------------
task automatic test_rx_id();
  int rx_ids[$];
  int frames[$];
  rx_ids = '{0, 1, EXCHANGES - 1, EXCHANGES, EXCHANGES + 1, 'h0FFF, 'h1000, 'h7FFF, 'hFFFE};
  valid_percent = 100;
  ready_percent = 60;
  foreach (rx_ids[i]) begin
    bit [1:0] class_code;
    class_code = CLASS_CONTEXT;
    if (i % 2 != 0) class_code = CLASS_ABTS;
    frames.push_back(
        push_frame(
        s_id_of(i % SIDS), 16'($urandom_range('hFFFE)), 16'(rx_ids[i]), 1'($urandom()), class_code
        ));
  end
  // an S_ID with no login, a firmware frame and an RX_ID frame with no login
  frames.push_back(push_frame(24'hFEDCBA, 16'h1234, RX_ID_NONE, 1'b1, CLASS_CONTEXT));
  frames.push_back(push_frame(s_id_of(1), 16'h1234, RX_ID_NONE, 1'b1, CLASS_FIRMWARE));
  frames.push_back(push_frame(24'hFEDCBA, 16'h1234, 16'h0003, 1'b0, CLASS_ABTS));
  wait_quiet("rx_id");
  foreach (rx_ids[i]) begin
    expect_result("rx_id", frames[i], XLU_BY_RX_ID,
                  rx_ids[i] >= EXCHANGES ? DROP_RX_ID : DROP_NONE);
  end
  expect_result("rx_id", frames[rx_ids.size()], XLU_NONE, DROP_NO_LOGIN);
  expect_result("rx_id", frames[rx_ids.size()+1], XLU_NONE, DROP_NONE);
  expect_result("rx_id", frames[rx_ids.size()+2], XLU_NONE, DROP_NO_LOGIN);
endtask

// ---- A command followed at once by first-burst data of its key -------------------
task automatic test_open_then_burst();
  int delays[$];
  delays = '{0, 1, 2, 5, 17, 60};
  valid_percent = 100;
  ready_percent = 100;
  set_tracker(100, 0, 0, 0);
  foreach (delays[i]) begin
    for (int keep = 0; keep < 2; keep++) begin
      bit [23:0] s_id;
      bit [15:0] ox_id;
      int        open_frame;
      int        burst_frame;
      s_id             = s_id_of(i % SIDS);
      ox_id            = fresh_ox(s_id, $urandom_range(SETS - 1));
      commit_delay_min = delays[i];
      commit_delay_max = delays[i];
      keep_plan.push_back(1'(keep));
      open_frame  = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
      burst_frame = push_frame(s_id, ox_id, RX_ID_NONE, 1'b0, CLASS_CONTEXT);
      wait_quiet("open then burst");
      expect_result("open then burst", open_frame, XLU_OPEN, DROP_NONE);
      if (keep != 0) begin
        expect_result("open then burst", burst_frame, XLU_HIT, DROP_NONE);
        if (esb_of(burst_frame) != esb_of(open_frame)) begin
          fail("open then burst: the burst frame found another exchange");
        end
      end else begin
        expect_result("open then burst", burst_frame, XLU_NONE, DROP_NO_EXCHANGE);
      end
      if (header_emit_cycle[burst_frame] <= commit_cycle_of_frame[open_frame]) begin
        fail($sformatf(
             "open then burst: burst result out in cycle %0d, open resolved in cycle %0d",
             header_emit_cycle[burst_frame],
             commit_cycle_of_frame[open_frame]
             ));
      end
    end
  end
  commit_delay_min = 1;
  commit_delay_max = 12;
endtask

// ---- Two opens in one set back to back -------------------------------------------
task automatic test_same_set();
  valid_percent = 100;
  ready_percent = 100;
  for (int keep = 0; keep < 2; keep++) begin
    int        set;
    int        first;
    int        second;
    int        third;
    bit [23:0] s_id;
    fresh_start();
    set_tracker(100, 0, 0, 0);
    set  = $urandom_range(SETS - 1);
    s_id = s_id_of(2);
    keep_plan.push_back(1'(keep));
    keep_plan.push_back(1'b1);
    keep_plan.push_back(1'b1);
    first  = push_frame(s_id, fresh_ox(s_id, set), RX_ID_NONE, 1'b1, CLASS_CONTEXT);
    second = push_frame(s_id_of(3), fresh_ox(s_id_of(3), set), RX_ID_NONE, 1'b1, CLASS_CONTEXT);
    third  = push_frame(s_id_of(4), fresh_ox(s_id_of(4), set), RX_ID_NONE, 1'b1, CLASS_CONTEXT);
    wait_quiet("same set");
    expect_result("same set", first, XLU_OPEN, DROP_NONE, -1, 0);
    expect_result("same set", second, XLU_OPEN, DROP_NONE,
                  int'(header_result[first][`CFX_XLU_WAY]) + keep, 0);
    expect_result("same set", third, XLU_OPEN, DROP_NONE,
                  int'(header_result[first][`CFX_XLU_WAY]) + keep + 1, 0);
  end
endtask

// ---- Deletes racing an insert in the same set -------------------------------------
// A and B hold ways 0 and 1 of a set; C opens and is kept by the script in the
// cycle given by each variant, around deletes of the same set.
function automatic script_t delete_item(int set, int place, bit in_cam, int esb);
  script_t item;
  item              = no_update();
  item.delete_valid = 1'b1;
  item.set          = set;
  item.place        = place;
  item.in_cam       = in_cam;
  item.esb          = 12'(esb);
  return item;
endfunction

function automatic script_t commit_item(script_t item);
  item.commit = 1'b1;
  item.keep   = 1'b1;
  return item;
endfunction

task automatic test_race();
  valid_percent = 100;
  ready_percent = 100;
  for (int variant = 0; variant < 7; variant++) begin
    int        set;
    int        frame_a;
    int        frame_b;
    int        frame_c;
    int        esb_a;
    int        esb_b;
    int        esb_c;
    int        check_a;
    int        check_b;
    int        check_c;
    int        frame_d;
    int        place_c;
    bit        c_in_cam;
    bit        a_gone;
    bit        b_gone;
    bit        c_gone;
    bit [15:0] ox_a;
    bit [15:0] ox_b;
    bit [15:0] ox_c;

    fresh_start();
    set_tracker(100, 0, 0, 0);
    set = $urandom_range(SETS - 1);
    ox_a = fresh_ox(s_id_of(0), set);
    ox_b = fresh_ox(s_id_of(1), set);
    ox_c = fresh_ox(s_id_of(2), set);
    frame_a = push_frame(s_id_of(0), ox_a, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
    frame_b = push_frame(s_id_of(1), ox_b, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
    if (variant == 6) begin
      // two more keys fill the set, so C goes to the CAM
      void'(push_frame(s_id_of(4), fresh_ox(s_id_of(4), set), RX_ID_NONE, 1'b1, CLASS_CONTEXT));
      void'(push_frame(s_id_of(5), fresh_ox(s_id_of(5), set), RX_ID_NONE, 1'b1, CLASS_CONTEXT));
    end
    wait_quiet("race");
    esb_a = int'(esb_of(frame_a));
    esb_b = int'(esb_of(frame_b));

    tracker_auto = 1'b0;
    frame_c = push_frame(s_id_of(2), ox_c, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
    wait_end_seen();
    esb_c    = int'(tracker_pending[0].esb);
    place_c  = tracker_pending[0].place;
    c_in_cam = tracker_pending[0].in_cam;
    a_gone   = 1'b1;
    b_gone   = 1'b0;
    c_gone   = 1'b0;
    case (variant)
      0: begin
        // delete A, then commit C
        script.push_back(delete_item(set, 0, 1'b0, esb_a));
        script.push_back(commit_item(no_update()));
      end
      1: begin
        // both in one cycle
        script.push_back(commit_item(delete_item(set, 0, 1'b0, esb_a)));
      end
      2: begin
        // commit C, then delete A, then delete B
        script.push_back(commit_item(no_update()));
        script.push_back(delete_item(set, 0, 1'b0, esb_a));
        script.push_back(delete_item(set, 1, 1'b0, esb_b));
        b_gone = 1'b1;
      end
      3: begin
        // C ends in the cycle it commits
        script.push_back(commit_item(delete_item(set, place_c, 1'b0, esb_c)));
        a_gone = 1'b0;
        c_gone = 1'b1;
      end
      4: begin
        // a stale delete of A's way with B's index, then the real one
        script.push_back(delete_item(set, 0, 1'b0, esb_b));
        script.push_back(commit_item(delete_item(set, 0, 1'b0, esb_a)));
      end
      5: begin
        // deletes of A and B in consecutive cycles, A again later
        script.push_back(delete_item(set, 1, 1'b0, esb_b));
        script.push_back(delete_item(set, 0, 1'b0, esb_a));
        script.push_back(commit_item(no_update()));
        script.push_back(no_update());
        script.push_back(delete_item(set, 0, 1'b0, esb_a));
        b_gone = 1'b1;
      end
      default: begin
        // C ends in the cycle it commits, in the CAM
        script.push_back(commit_item(delete_item(set, place_c, 1'b1, esb_c)));
        a_gone = 1'b0;
        c_gone = 1'b1;
      end
    endcase
    while (script.size() != 0) @(posedge clk);
    tracker_auto = 1'b1;

    // look every key up at once, then open a new key in the set
    check_a = push_frame(s_id_of(0), ox_a, RX_ID_NONE, 1'b0, CLASS_CONTEXT);
    check_b = push_frame(s_id_of(1), ox_b, RX_ID_NONE, 1'b0, CLASS_CONTEXT);
    check_c = push_frame(s_id_of(2), ox_c, RX_ID_NONE, 1'b0, CLASS_CONTEXT);
    frame_d = push_frame(s_id_of(3), fresh_ox(s_id_of(3), set), RX_ID_NONE, 1'b1, CLASS_CONTEXT);
    wait_quiet("race");
    expect_result("race", frame_c, XLU_OPEN, DROP_NONE, variant == 6 ? 0 : 2, variant == 6 ? 1 : 0);
    expect_result("race", check_a, a_gone ? XLU_NONE : XLU_HIT,
                  a_gone ? DROP_NO_EXCHANGE : DROP_NONE);
    expect_result("race", check_b, b_gone ? XLU_NONE : XLU_HIT,
                  b_gone ? DROP_NO_EXCHANGE : DROP_NONE);
    expect_result("race", check_c, c_gone ? XLU_NONE : XLU_HIT,
                  c_gone ? DROP_NO_EXCHANGE : DROP_NONE);
    expect_result("race", frame_d, XLU_OPEN, DROP_NONE, variant == 6 ? 0 : variant == 3 ? 2 : 0,
                  variant == 6 ? 1 : 0);
  end
endtask

// ---- A set and the CAM full --------------------------------------------------------
task automatic test_set_cam_full();
  int        set;
  int        other;
  int        frames  [$];
  bit [23:0] s_ids   [$];
  bit [15:0] ox_ids  [$];
  int        frame;
  int        refused;
  int        esb;

  fresh_start();
  valid_percent = 100;
  ready_percent = 80;
  set_tracker(100, 0, 0, 0);
  set   = $urandom_range(SETS - 1);
  other = (set + 1) % SETS;

  // 4 ways and 16 CAM entries of keys that all fold to one set
  for (int i = 0; i < WAYS + CAM_ENTRIES; i++) begin
    bit [23:0] s_id;
    bit [15:0] ox_id;
    bit        unique_key;
    do begin
      s_id       = s_id_of(i % SIDS);
      ox_id      = fresh_ox(s_id, set);
      unique_key = 1'b1;
      foreach (ox_ids[j]) if (ox_ids[j] == ox_id && s_ids[j] == s_id) unique_key = 1'b0;
    end while (!unique_key);
    s_ids.push_back(s_id);
    ox_ids.push_back(ox_id);
    frames.push_back(push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT));
  end
  wait_quiet("set and CAM full");
  for (int i = 0; i < WAYS + CAM_ENTRIES; i++) begin
    expect_result("set and CAM full", frames[i], XLU_OPEN, DROP_NONE, i < WAYS ? i : i - WAYS,
                  i < WAYS ? 0 : 1);
  end

  // one more key in the set, and one in a full set of another
  refused = push_frame(s_id_of(5), fresh_ox(s_id_of(5), set), RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  for (int i = 0; i < WAYS; i++) begin
    void'(push_frame(s_id_of(i), fresh_ox(s_id_of(i), other), RX_ID_NONE, 1'b1, CLASS_CONTEXT));
  end
  frame = push_frame(s_id_of(5), fresh_ox(s_id_of(5), other), RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  wait_quiet("set and CAM full");
  expect_result("set and CAM full", refused, XLU_NONE, DROP_REFUSED);
  expect_result("set and CAM full", frame, XLU_NONE, DROP_REFUSED);
  if (header_result[refused][`CFX_XLU_SPARE] != 2'b00)
    fail("set and CAM full: refusal says no ESB");

  // a CAM key is found, and its freed entry is taken again
  frame = push_frame(s_ids[WAYS+6], ox_ids[WAYS+6], RX_ID_NONE, 1'b0, CLASS_CONTEXT);
  wait_quiet("set and CAM full");
  expect_result("set and CAM full", frame, XLU_HIT, DROP_NONE, 6, 1);
  esb = int'(esb_of(frames[WAYS+5]));
  close_exchange(esb);
  frame = push_frame(s_id_of(5), fresh_ox(s_id_of(5), set), RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  wait_quiet("set and CAM full");
  expect_result("set and CAM full", frame, XLU_OPEN, DROP_NONE, 5, 1);

  // a freed way is taken before any CAM entry
  close_exchange(int'(esb_of(frames[2])));
  close_exchange(int'(esb_of(frames[WAYS+1])));
  frame = push_frame(s_id_of(4), fresh_ox(s_id_of(4), set), RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  wait_quiet("set and CAM full");
  expect_result("set and CAM full", frame, XLU_OPEN, DROP_NONE, 2, 0);
endtask

// ---- Stale logins ------------------------------------------------------------------
task automatic login_change(int index, bit valid, bit new_s_id, bit [23:0] s_id, bit set_gen = 1'b0,
                            bit [3:0] gen = 4'd0);
  login_request_t request;
  request.slot     = pool_slot[index];
  request.valid    = valid;
  request.new_s_id = new_s_id;
  request.s_id     = s_id;
  request.set_gen  = set_gen;
  request.gen      = gen;
  login_requests.push_back(request);
  while (login_requests.size() != 0) @(posedge clk);
  @(posedge clk);
endtask

task automatic test_stale();
  int        set;
  bit [23:0] s_id;
  bit [23:0] twin;
  bit [15:0] ox_id;
  int        frame;
  int        open_frame;
  int        replace_frame;
  int        chunk;
  int        bit_index;

  fresh_start();
  valid_percent = 100;
  ready_percent = 90;
  set_tracker(100, 0, 0, 0);
  set = $urandom_range(SETS - 1);
  s_id = s_id_of(0);
  ox_id = fresh_ox(s_id, set);

  open_frame = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  wait_quiet("stale");
  expect_result("stale", open_frame, XLU_OPEN, DROP_NONE);

  // re-login: later frames of the old exchange are stale, a new command replaces it
  login_change(0, 1'b1, 1'b0, s_id);
  frame = push_frame(s_id, ox_id, RX_ID_NONE, 1'b0, CLASS_CONTEXT);
  replace_frame = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  wait_quiet("stale");
  expect_result("stale", frame, XLU_NONE, DROP_NO_LOGIN);
  expect_result("stale", replace_frame, XLU_REPLACE, DROP_NONE,
                int'(header_result[open_frame][`CFX_XLU_WAY]), 0);
  if (header_result[replace_frame][`CFX_XLU_OLD_ESB] != esb_of(open_frame)) begin
    fail("stale: replace reports another old exchange");
  end

  // a late delete of the old exchange leaves the new tag
  begin
    script_t item;
    item              = no_update();
    item.delete_valid = 1'b1;
    item.set          = set;
    item.place        = int'(header_result[open_frame][`CFX_XLU_WAY]);
    item.esb          = esb_of(open_frame);
    run_script(item);
    item          = no_update();
    item.free     = 1'b1;
    item.free_esb = esb_of(open_frame);
    run_script(item);
  end
  frame = push_frame(s_id, ox_id, RX_ID_NONE, 1'b0, CLASS_CONTEXT);
  wait_quiet("stale");
  expect_result("stale", frame, XLU_HIT, DROP_NONE);
  if (esb_of(frame) != esb_of(replace_frame)) fail("stale: hit finds the old exchange");

  // the slot is removed and given to another S_ID whose key folds to the same set
  chunk     = EXCH_LOG2 - 1;
  bit_index = $urandom_range(23 - chunk);
  twin      = s_id ^ (24'd1 << bit_index) ^ (24'd1 << (bit_index + chunk));
  login_change(0, 1'b0, 1'b0, s_id);
  login_change(0, 1'b1, 1'b1, twin);
  if (tag_set_of(twin, ox_id) != set) fail("stale: twin S_ID folds to another set");
  frame = push_frame(twin, ox_id, RX_ID_NONE, 1'b0, CLASS_CONTEXT);
  replace_frame = push_frame(twin, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  wait_quiet("stale");
  expect_result("stale", frame, XLU_NONE, DROP_NO_LOGIN);
  expect_result("stale", replace_frame, XLU_REPLACE, DROP_NONE);

  // a stale tag in the CAM is replaced in place
  for (int i = 0; i < WAYS + 2; i++) begin
    void'(push_frame(s_id_of(1 + i % 4), fresh_ox(s_id_of(1 + i % 4), set), RX_ID_NONE, 1'b1,
                     CLASS_CONTEXT));
  end
  wait_quiet("stale");
  s_id = s_id_of(2);
  ox_id = fresh_ox(s_id, set);
  open_frame = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  wait_quiet("stale");
  expect_result("stale", open_frame, XLU_OPEN, DROP_NONE, -1, 1);
  login_change(2, 1'b1, 1'b0, s_id);
  replace_frame = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  frame = push_frame(s_id, ox_id, RX_ID_NONE, 1'b0, CLASS_CONTEXT);
  wait_quiet("stale");
  expect_result("stale", replace_frame, XLU_REPLACE, DROP_NONE,
                int'(header_result[open_frame][`CFX_XLU_WAY]), 1);
  expect_result("stale", frame, XLU_HIT, DROP_NONE, int'(header_result[open_frame][`CFX_XLU_WAY]),
                1);

  // a removed slot is stale even when its generation has come round again,
  // for frames whose login was found before the removal
  begin
    bit [`CFX_LKL_W-1:0] login;
    login = login_of(s_id);
    login_change(2, 1'b0, 1'b0, s_id, 1'b1, login[`CFX_LKL_GEN]);
    frame = push_frame(s_id, ox_id, RX_ID_NONE, 1'b0, CLASS_CONTEXT, 1'b1, login);
    replace_frame = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT, 1'b1, login);
    wait_quiet("stale");
    expect_result("stale", frame, XLU_NONE, DROP_NO_LOGIN);
    expect_result("stale", replace_frame, XLU_REPLACE, DROP_NONE,
                  int'(header_result[open_frame][`CFX_XLU_WAY]), 1);
    login_change(2, 1'b1, 1'b0, s_id);
  end
endtask

// ---- A new command right after the frame that ended its exchange ------------------
// The tracker deletes the tag, and reports the end pass, a few cycles after
// it takes the ending frame's end pass. A first-sequence frame of the same key
// that follows at once must open a new exchange, not find the old tag.
function automatic script_t ending_item(int esb, int frame);
  script_t item;
  item           = delete_item(esb_set[esb], esb_place[esb], esb_in_cam[esb], esb);
  item.end_valid = 1'b1;
  item.end_frame = 16'(frame);
  return item;
endfunction

task automatic test_end_then_reopen();
  int delays[$];
  delays = '{0, 2, 5};
  valid_percent = 100;
  ready_percent = 100;
  foreach (delays[i]) begin
    for (int abts = 0; abts < 2; abts++) begin
      int        set;
      int        opened;
      int        ending;
      int        reopen;
      int        esb;
      bit [23:0] s_id;
      bit [15:0] ox_id;
      bit [ 1:0] class_code;
      fresh_start();
      set_tracker(100, 0, 0, 0);
      set    = $urandom_range(SETS - 1);
      s_id   = s_id_of(i % SIDS);
      ox_id  = fresh_ox(s_id, set);
      opened = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
      wait_quiet("end then reopen");
      esb = int'(esb_of(opened));

      class_code = abts != 0 ? CLASS_ABTS : CLASS_CONTEXT;
      end_exchange = 1'b1;
      ending = push_frame(s_id, ox_id, RX_ID_NONE, 1'b0, class_code);
      end_hold_frame = ending;
      end_exchange = 1'b0;
      reopen = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
      while (!end_emit_cycle.exists(ending)) @(posedge clk);
      for (int d = 0; d < delays[i]; d++) script.push_back(no_update());
      script.push_back(ending_item(esb, ending));
      wait_quiet("end then reopen");
      end_hold_frame = -1;
      expect_result("end then reopen", ending, XLU_HIT, DROP_NONE);
      expect_result("end then reopen", reopen, XLU_OPEN, DROP_NONE);
    end
  end
endtask

// ---- A tracker stall between the ending frame and a new command ------------------
// The tracker takes the ending frame's end pass and then stalls for longer
// than any fixed hold, in some variants refusing records all the while. The
// first-sequence frame of the same key behind it must still open a new
// exchange.
task automatic test_stalled_end();
  int stalls[$];
  stalls = '{30, 45, 100};
  valid_percent = 100;
  foreach (stalls[i]) begin
    for (int variant = 0; variant < 4; variant++) begin
      int        set;
      int        opened;
      int        ending;
      int        reopen;
      int        esb;
      bit [23:0] s_id;
      bit [15:0] ox_id;
      fresh_start();
      ready_percent = 100;
      set_tracker(100, 0, 0, 0);
      set    = $urandom_range(SETS - 1);
      s_id   = s_id_of(i % SIDS);
      ox_id  = fresh_ox(s_id, set);
      opened = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
      wait_quiet("stalled end");
      esb = int'(esb_of(opened));

      end_exchange = 1'b1;
      ending = push_frame(s_id, ox_id, RX_ID_NONE, 1'b0, variant[0] ? CLASS_ABTS : CLASS_CONTEXT);
      end_hold_frame = ending;
      end_exchange = 1'b0;
      reopen = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
      while (!end_emit_cycle.exists(ending)) @(posedge clk);
      if (variant[1]) ready_percent = 0;
      wait_cycles(stalls[i]);
      ready_percent = 100;
      script.push_back(ending_item(esb, ending));
      wait_quiet("stalled end");
      end_hold_frame = -1;
      expect_result("stalled end", ending, XLU_HIT, DROP_NONE);
      expect_result("stalled end", reopen, XLU_OPEN, DROP_NONE);
    end
  end
endtask

// ---- A close waiting ahead of a new command ------------------------------------------
// A close of the exchange is offered to the stalled tracker before a
// first-sequence frame of the same key arrives. The frame must wait until the
// close has left the write stage and then open a new exchange.
task automatic test_close_then_reopen();
  int stalls[$];
  stalls = '{0, 30, 100};
  valid_percent = 100;
  ready_percent = 100;
  foreach (stalls[i]) begin
    int             set;
    int             opened;
    int             reopen;
    int             esb;
    bit      [23:0] s_id;
    bit      [15:0] ox_id;
    script_t        item;
    fresh_start();
    set_tracker(100, 0, 0, 0);
    set    = $urandom_range(SETS - 1);
    s_id   = s_id_of(i % SIDS);
    ox_id  = fresh_ox(s_id, set);
    opened = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
    wait_quiet("close then reopen");
    esb = int'(esb_of(opened));

    @(negedge clk);
    s_close_ahead = 1'b1;
    reopen = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
    wait_cycles(stalls[i] + 8);
    if (opened_ox.exists(reopen)) fail("close then reopen: a key pass left during the close");
    item          = delete_item(esb_set[esb], esb_place[esb], esb_in_cam[esb], esb);
    item.free     = 1'b1;
    item.free_esb = 12'(esb);
    script.push_back(item);
    while (script.size() != 0 || update_held) @(posedge clk);
    wait_cycles(2);
    @(negedge clk);
    s_close_ahead = 1'b0;
    wait_quiet("close then reopen");
    expect_result("close then reopen", reopen, XLU_OPEN, DROP_NONE);
  end
endtask

// ---- A transmit end of a last sequence ahead ----------------------------------------
// The tracker lists an end in a random slot, with random set bits above the
// build's set width, and unrelated contents in the other slots.
task automatic offer_tx_end(int esb, int set);
  int slot;
  slot = $urandom_range(`CFX_TX_END_SLOTS - 1);
  for (int b = 0; b < $bits(s_tx_end_esb); b += 32) s_tx_end_esb[b+:32] = $urandom();
  for (int b = 0; b < $bits(s_tx_end_set); b += 32) s_tx_end_set[b+:32] = $urandom();
  s_tx_end_valid = '0;
  s_tx_end_valid[slot] = 1'b1;
  s_tx_end_esb[slot*`CFX_ESB_W+:`CFX_ESB_W] = 12'(esb);
  s_tx_end_set[slot*`CFX_TAG_SET_W+:`CFX_TAG_SET_W] = 11'(set) | (11'($urandom()) & ~11'(SETS - 1));
endtask

task automatic clear_tx_end();
  s_tx_end_valid = '0;
endtask

function automatic bit meet_reported();
  return meet_ahead;
endfunction

// The tracker lists a transmit end that can end the exchange while a frame
// of its key is still on its way to the tracker. That frame stays reported
// in flight until the tracker takes it, no header pass of the exchange leaves
// while the end is listed, and a first-sequence frame of the key behind the
// end opens a new exchange once the end has deleted the tag.
task automatic test_tx_end_ahead();
  int stalls[$];
  stalls = '{0, 6, 40};
  valid_percent = 100;
  foreach (stalls[i]) begin
    int             set;
    int             opened;
    int             before_end;
    int             reopen;
    int             by_rx_id;
    int             esb;
    bit      [23:0] s_id;
    bit      [15:0] ox_id;
    fresh_start();
    ready_percent = 100;
    set_tracker(100, 0, 0, 0);
    set    = $urandom_range(SETS - 1);
    s_id   = s_id_of(i % SIDS);
    ox_id  = fresh_ox(s_id, set);
    opened = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
    wait_quiet("transmit end ahead");
    esb = int'(esb_of(opened));

    // a frame looked up before the end, not yet taken by the tracker
    ready_percent = 0;
    before_end = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
    while (send_queue.size() != 0 || s_op_valid) @(posedge clk);
    wait_cycles(4);

    @(negedge clk);
    offer_tx_end(esb, set);
    reopen   = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
    by_rx_id = push_frame(s_id, ox_id, 16'(esb), 1'b0, CLASS_CONTEXT);
    wait_cycles(stalls[i] + 2);
    if (!meet_reported()) fail("transmit end ahead: a header pass not yet taken is not reported");
    ready_percent = 100;
    while (!header_result.exists(before_end)) @(posedge clk);
    wait_cycles(stalls[i] + 8);
    if (meet_reported()) fail("transmit end ahead: headers reported ahead with none in flight");
    if (header_result.exists(reopen) || header_result.exists(by_rx_id))
      fail("transmit end ahead: a header pass left while the end was ahead");

    // the end deletes the tag at its write stage and then leaves
    script.push_back(delete_item(esb_set[esb], esb_place[esb], esb_in_cam[esb], esb));
    while (script.size() != 0 || update_held) @(posedge clk);
    @(negedge clk);
    clear_tx_end();
    wait_quiet("transmit end ahead");
    expect_result("transmit end ahead", before_end, XLU_HIT, DROP_NONE);
    expect_result("transmit end ahead", reopen, XLU_OPEN, DROP_NONE);
    expect_result("transmit end ahead", by_rx_id, XLU_BY_RX_ID, DROP_NONE);
  end
endtask

// ---- A transmit end ahead and passes of other exchanges ----------------------------
// Header passes that cannot meet a transmit end ahead (another tag set by key,
// another RX_ID) neither wait at issue nor count as in flight against it.
// Passes of its tag set or its RX_ID wait until the end has deleted the tag.
task automatic test_tx_end_other();
  int        set;
  int        other_set;
  int        third_set;
  int        opened;
  int        other;
  int        esb;
  int        other_esb;
  int        other_key;
  int        before_end;
  int        other_by_rx_id;
  int        other_open;
  int        same_key;
  int        same_set;
  int        same_rx_id;
  int        waited;
  bit [23:0] s_id;
  bit [23:0] neighbour_s_id;
  bit [15:0] ox_id;
  bit [15:0] other_ox;
  bit [15:0] third_ox;
  bit [15:0] neighbour_ox;
  valid_percent = 100;
  fresh_start();
  ready_percent = 100;
  set_tracker(100, 0, 0, 0);
  set            = $urandom_range(SETS - 1);
  other_set      = (set + 1 + $urandom_range(SETS / 2 - 2)) % SETS;
  third_set      = (set + SETS / 2 + $urandom_range(SETS / 2 - 2)) % SETS;
  s_id           = s_id_of(0);
  neighbour_s_id = s_id_of(1);
  ox_id          = fresh_ox(s_id, set);
  other_ox       = fresh_ox(s_id, other_set);
  third_ox       = fresh_ox(s_id, third_set);
  neighbour_ox   = fresh_ox(neighbour_s_id, set);
  opened         = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  other          = push_frame(s_id, other_ox, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  wait_quiet("transmit end and other exchanges");
  esb       = int'(esb_of(opened));
  other_esb = int'(esb_of(other));

  // in flight when the end comes: a pass of another set, then one of its RX_ID
  ready_percent = 0;
  other_key = push_frame(s_id, other_ox, RX_ID_NONE, 1'b0, CLASS_CONTEXT);
  while (send_queue.size() != 0 || s_op_valid) @(posedge clk);
  wait_cycles(2);
  @(negedge clk);
  offer_tx_end(esb, set);
  wait_cycles(3);
  if (meet_reported())
    fail("transmit end and other exchanges: a pass of another tag set is counted against the end");
  @(negedge clk);
  clear_tx_end();
  before_end = push_frame(s_id, ox_id, 16'(esb), 1'b0, CLASS_CONTEXT);
  while (send_queue.size() != 0 || s_op_valid) @(posedge clk);
  wait_cycles(2);
  @(negedge clk);
  offer_tx_end(esb, set);
  wait_cycles(3);
  if (!meet_reported())
    fail("transmit end and other exchanges: a pass of the end's RX_ID in flight is not reported");
  ready_percent = 100;
  while (!header_result.exists(before_end)) @(posedge clk);
  wait_cycles(3);
  if (meet_reported())
    fail("transmit end and other exchanges: reported in flight after the last such pass left");

  // passes of other exchanges leave while the end is ahead
  other_by_rx_id = push_frame(s_id, other_ox, 16'(other_esb), 1'b0, CLASS_CONTEXT);
  other_open     = push_frame(s_id, third_ox, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  waited         = 0;
  while (!header_result.exists(other_open) && waited < 40) begin
    @(posedge clk);
    waited++;
  end
  if (!header_result.exists(other_by_rx_id) || !header_result.exists(other_open))
    fail("transmit end and other exchanges: a pass of another exchange waited behind the end");

  // passes of its key, its tag set and its RX_ID wait for the delete
  same_key   = push_frame(s_id, ox_id, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  same_set   = push_frame(neighbour_s_id, neighbour_ox, RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  same_rx_id = push_frame(s_id, ox_id, 16'(esb), 1'b0, CLASS_CONTEXT);
  wait_cycles(40);
  if (header_result.exists(same_key) || header_result.exists(same_set) ||
      header_result.exists(same_rx_id))
    fail("transmit end and other exchanges: a pass that can meet the end left before it");
  script.push_back(delete_item(esb_set[esb], esb_place[esb], esb_in_cam[esb], esb));
  while (script.size() != 0 || update_held) @(posedge clk);
  @(negedge clk);
  clear_tx_end();
  wait_quiet("transmit end and other exchanges");
  expect_result("transmit end and other exchanges", other_key, XLU_HIT, DROP_NONE);
  expect_result("transmit end and other exchanges", before_end, XLU_BY_RX_ID, DROP_NONE);
  expect_result("transmit end and other exchanges", other_by_rx_id, XLU_BY_RX_ID, DROP_NONE);
  expect_result("transmit end and other exchanges", other_open, XLU_OPEN, DROP_NONE);
  expect_result("transmit end and other exchanges", same_key, XLU_OPEN, DROP_NONE);
  expect_result("transmit end and other exchanges", same_set, XLU_OPEN, DROP_NONE);
  expect_result("transmit end and other exchanges", same_rx_id, XLU_BY_RX_ID, DROP_NONE);
endtask

// ---- Updates offered back to back ---------------------------------------------------
// Commits, deletes and frees come in every cycle, two returns of the free list
// and two new write buffer rows in one cycle among them, while lookups of the
// same keys go on.
task automatic test_back_to_back();
  int        keys;
  int        during;
  int        waits_before;
  int        frames       [$];
  int        late         [$];
  int        news         [$];
  int        esbs         [$];
  bit [23:0] s_ids        [$];
  bit [15:0] ox_ids       [$];

  fresh_start();
  valid_percent = 100;
  ready_percent = 100;
  set_tracker(100, 0, 0, 0);
  keys = 96;
  for (int i = 0; i < keys; i++) begin
    bit [23:0] s_id;
    s_id = s_id_of(i % SIDS);
    s_ids.push_back(s_id);
    ox_ids.push_back(fresh_ox(s_id, (i * 5) % SETS));
    frames.push_back(push_frame(s_id, ox_ids[i], RX_ID_NONE, 1'b1, CLASS_CONTEXT));
    while (send_queue.size() > 8) @(posedge clk);
  end
  wait_quiet("back to back");
  foreach (frames[i]) esbs.push_back(int'(esb_of(frames[i])));

  // four opens left unresolved
  tracker_auto = 1'b0;
  for (int i = 0; i < 4; i++) begin
    bit [23:0] s_id;
    s_id = s_id_of(i % SIDS);
    news.push_back(push_frame(
                   s_id, fresh_ox(s_id, (i * 5 + 2) % SETS), RX_ID_NONE, 1'b1, CLASS_CONTEXT));
  end
  while (tracker_pending.size() < 4 || !tracker_pending[3].end_seen) @(posedge clk);

  // every cycle a delete and a free, with the four commits first
  waits_before = update_waits;
  for (int i = 0; i < keys; i++) begin
    script_t item;
    item = delete_item(esb_set[esbs[i]], esb_place[esbs[i]], esb_in_cam[esbs[i]], esbs[i]);
    item.free = 1'b1;
    item.free_esb = 12'(esbs[i]);
    if (i < 4) begin
      item.commit = 1'b1;
      item.keep   = i % 2 != 0;
    end
    script.push_back(item);
  end
  for (int i = 0; i < keys; i += 3) begin
    late.push_back(push_frame(s_ids[i], ox_ids[i], RX_ID_NONE, 1'b0, CLASS_CONTEXT));
  end
  while (script.size() != 0) @(posedge clk);
  tracker_auto = 1'b1;
  wait_quiet("back to back");
  if (update_waits == waits_before) fail("back to back: the unit never held an update back");

  expect_result("back to back", news[0], XLU_OPEN, DROP_NONE);
  during = late.size();
  for (int i = 0; i < keys; i += 4) begin
    late.push_back(push_frame(s_ids[i], ox_ids[i], RX_ID_NONE, 1'b0, CLASS_CONTEXT));
  end
  wait_quiet("back to back");
  for (int i = during; i < late.size(); i++) begin
    expect_result("back to back", late[i], XLU_NONE, DROP_NO_EXCHANGE);
  end
endtask

// ---- Update storm --------------------------------------------------------------------
// Deletes of current, released and random places in most cycles, with
// lookups offered every cycle. The write buffer must
// neither overflow nor keep an update out of the RAM beyond its bound.
int storm_percent = 50;

task automatic test_storm(int frames);
  int        opened;
  bit [23:0] s_id;
  fresh_start();
  valid_percent    = 100;
  ready_percent    = 100;
  commit_delay_min = 0;
  commit_delay_max = 4;
  set_tracker(100, 0, 0, 0);
  opened = EXCHANGES / 4;
  for (int i = 0; i < opened; i++) begin
    s_id = s_id_of(i % SIDS);
    void'(push_frame(
        s_id, fresh_ox(s_id, $urandom_range(SETS - 1)), RX_ID_NONE, 1'b1, CLASS_CONTEXT
    ));
    while (send_queue.size() > 8) @(posedge clk);
  end
  wait_quiet("storm");
  set_tracker(90, storm_percent, storm_percent / 2, 0);
  for (int i = 0; i < frames; i++) begin
    while (send_queue.size() > 8) @(posedge clk);
    random_frame();
  end
  wait_quiet("storm");
  commit_delay_min = 1;
  commit_delay_max = 12;
endtask

// ---- No ESB index free -------------------------------------------------------------
task automatic test_no_esb();
  int        frames [$];
  int        frame;
  int        first;
  int        second;
  int        victim;
  bit [23:0] s_id;
  bit [15:0] ox_id;

  fresh_start();
  valid_percent = 100;
  ready_percent = 90;
  set_tracker(100, 0, 0, 0);
  commit_delay_min = 0;
  commit_delay_max = 3;

  // two keys a set, so every index is taken and no set overflows
  for (int i = 0; i < EXCHANGES; i++) begin
    s_id = s_id_of(i % SIDS);
    frames.push_back(push_frame(s_id, fresh_ox(s_id, i % SETS), RX_ID_NONE, 1'b1, CLASS_CONTEXT));
    while (send_queue.size() > 16) @(posedge clk);
  end
  wait_quiet("no ESB");
  foreach (frames[i]) expect_result("no ESB", frames[i], XLU_OPEN, DROP_NONE);
  if (in_use_count != EXCHANGES) fail($sformatf("no ESB: %0d indices in use", in_use_count));

  // a new key and a stale key are refused
  s_id  = s_id_of(5);
  frame = push_frame(s_id, fresh_ox(s_id, 3), RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  wait_quiet("no ESB");
  expect_result("no ESB", frame, XLU_NONE, DROP_REFUSED);
  if (header_result[frame][`CFX_XLU_SPARE] != 2'b01) fail("no ESB: refusal does not say no ESB");
  login_change(1, 1'b1, 1'b0, s_id_of(1));
  victim = frames[1];
  frame  = push_frame(s_id_of(1), opened_ox[victim], RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  wait_quiet("no ESB");
  expect_result("no ESB", frame, XLU_NONE, DROP_REFUSED);

  // with one index free, a second open waits for the first to resolve
  for (int keep = 0; keep < 2; keep++) begin
    close_exchange(int'(esb_of(frames[10+keep])));
    keep_plan.push_back(1'(keep));
    keep_plan.push_back(1'b1);
    commit_delay_min = 8;
    commit_delay_max = 8;
    first = push_frame(s_id_of(0), fresh_ox(s_id_of(0), 5), RX_ID_NONE, 1'b1, CLASS_CONTEXT);
    second = push_frame(s_id_of(3), fresh_ox(s_id_of(3), 6), RX_ID_NONE, 1'b1, CLASS_CONTEXT);
    wait_quiet("no ESB");
    expect_result("no ESB", first, XLU_OPEN, DROP_NONE);
    if (keep != 0) expect_result("no ESB", second, XLU_NONE, DROP_REFUSED);
    else expect_result("no ESB", second, XLU_OPEN, DROP_NONE);
  end

  // two indices freed: the second waits in the free list RAM behind the first
  close_exchange(int'(esb_of(frames[20])));
  close_exchange(int'(esb_of(frames[21])));
  first  = push_frame(s_id_of(1), fresh_ox(s_id_of(1), 7), RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  second = push_frame(s_id_of(2), fresh_ox(s_id_of(2), 8), RX_ID_NONE, 1'b1, CLASS_CONTEXT);
  wait_quiet("no ESB");
  expect_result("no ESB", first, XLU_OPEN, DROP_NONE);
  expect_result("no ESB", second, XLU_OPEN, DROP_NONE);
  commit_delay_min = 1;
  commit_delay_max = 12;
endtask

// ---- Random traffic ----------------------------------------------------------------
int hot_sets[3];

task automatic random_frame();
  int        pick;
  int        index;
  bit [23:0] s_id;
  bit [15:0] ox_id;
  bit [15:0] rx_id;
  bit        first_seq;
  bit [ 1:0] class_code;

  pick  = $urandom_range(99);
  index = $urandom_range(SIDS - 1);
  s_id  = pool_s_id[index];
  if (pick < 40 && active_list.size() != 0) begin
    int   esb;
    tag_t tag;
    esb = active_list[$urandom_range(active_list.size()-1)];
    tag = esb_in_cam[esb] ? cam_tag[esb_place[esb]] : way_tag[esb_set[esb]][esb_place[esb]];
    for (int i = 0; i < SIDS; i++) if (pool_slot[i] == int'(tag.slot)) s_id = pool_s_id[i];
    ox_id     = tag.ox_id;
    first_seq = $urandom_range(99) < 15;
  end else if (pick < 75) begin
    ox_id     = ox_id_for_set(s_id, hot_sets[$urandom_range(2)]);
    first_seq = $urandom_range(99) < 75;
  end else begin
    ox_id     = 16'($urandom_range('hFFFE));
    first_seq = $urandom_range(99) < 75;
  end
  if ($urandom_range(99) < 3) s_id = 24'($urandom());

  pick = $urandom_range(99);
  if (pick < 90) class_code = CLASS_CONTEXT;
  else if (pick < 95) class_code = CLASS_ABTS;
  else class_code = CLASS_FIRMWARE;

  pick = $urandom_range(99);
  if (pick < 85) rx_id = RX_ID_NONE;
  else if (pick < 90 && active_list.size() != 0)
    rx_id = 16'(active_list[$urandom_range(active_list.size()-1)]);
  else if (pick < 95) rx_id = 16'($urandom_range(EXCHANGES - 1));
  else rx_id = 16'($urandom_range('hFFFE, EXCHANGES));
  void'(push_frame(s_id, ox_id, rx_id, first_seq, class_code));
endtask

task automatic test_random(int frames, int resets_per_thousand);
  valid_percent    = 85;
  ready_percent    = 70;
  commit_delay_min = 0;
  commit_delay_max = 20;
  foreach (hot_sets[i]) hot_sets[i] = $urandom_range(SETS - 1);
  for (int i = 0; i < frames; i++) begin
    while (send_queue.size() > 6) @(posedge clk);
    // phases that fill the hot sets and phases that empty them
    if (i % 1500 == 0) begin
      valid_percent = $urandom_range(100, 40);
      ready_percent = $urandom_range(100, 30);
      end_delay_max = $urandom_range(1, 0) != 0 ? 12 : 60;
      case ((i / 1500) % 3)
        0: set_tracker(90, 1, 1, 2);
        1: set_tracker(80, 8, 6, 2);
        default: set_tracker(95, 0, 0, 2);
      endcase
    end
    if ($urandom_range(999) < resets_per_thousand) begin
      resets_random++;
      reset_unit($urandom_range(4, 1));
    end
    random_frame();
  end
  wait_quiet("random");
endtask

// ---- Main --------------------------------------------------------------------------
always @(posedge clk) begin
  if (!rst && m_op_valid && m_op_ready && m_op_data[`CFX_RXOP_KIND] == `CFX_OP_HEADER) begin
    bit [`CFX_HDR_W-1:0] hdr;
    hdr = m_op_data[`CFX_RXOP_HDR];
    opened_ox[int'(m_op_data[`CFX_RXOP_FRAME])] = hdr[`CFX_HDR_OX_ID];
  end
end

initial begin
  string test;
  int    random_frames;

  if (!$value$plusargs("test=%s", test)) test = "all";
  if (!$value$plusargs("frames=%d", random_frames)) random_frames = 20000;
  void'($value$plusargs("storm=%d", storm_percent));

  cycle        = 0;
  errors       = 0;
  frame_number = 16'd0;
  rst          = 1'b1;
  s_op_valid   = 1'b0;
  m_op_ready   = 1'b0;
  s_op_data    = '0;
  s_op_login   = '0;

  // logins: six S_IDs in distinct slots, all installed
  live_valid   = '0;
  live_gen     = '0;
  for (int i = 0; i < SIDS; i++) begin
    pool_s_id[i]                = 24'h010000 + 24'($urandom_range('hFFFF)) + 24'(i << 20);
    pool_slot[i]                = (i * 7 + 3) % LOGINS;
    live_valid[pool_slot[i]]    = 1'b1;
    live_gen[pool_slot[i]*4+:4] = 4'($urandom());
  end
  foreach (model_live_valid[i]) begin
    model_live_valid[i] = live_valid[i];
    model_live_gen[i]   = live_gen[i*4+:4];
  end

  repeat (3) @(negedge clk);
  rst = 1'b0;

  $display("tb_cfx_xlookup: EXCH_LOG2 %0d LOGIN_LOG2 %0d test %s", EXCH_LOG2, LOGIN_LOG2, test);
  if (test == "all" || test == "directed") begin
    test_first_record();
    test_rx_id();
    test_open_then_burst();
    test_same_set();
    test_race();
    test_set_cam_full();
    test_stale();
    test_no_esb();
    test_end_then_reopen();
    test_stalled_end();
    test_close_then_reopen();
    test_tx_end_ahead();
    test_tx_end_other();
    test_back_to_back();
    test_storm(4000);
    storm_percent = 80;
    test_storm(4000);
  end
  if (test == "storm") test_storm(random_frames);
  if (test == "stalled_end") test_stalled_end();
  if (test == "close_then_reopen") test_close_then_reopen();
  if (test == "tx_end_ahead") test_tx_end_ahead();
  if (test == "tx_end_other") test_tx_end_other();
  if (test == "back_to_back") test_back_to_back();
  if (test == "all" || test == "random") begin
    fresh_start();
    test_random(random_frames, 1);
  end
  wait_quiet("end");

  $display(
      "tb_cfx_xlookup: %0d records, results none %0d hit %0d open %0d replace %0d by RX_ID %0d",
      records_checked, result_count[0], result_count[1], result_count[2], result_count[3],
      result_count[4]);
  $display(
      "tb_cfx_xlookup: refused %0d for the table, %0d for no ESB; CAM opens %0d, CAM replaces %0d",
      refused_table, refused_esb, open_in_cam, replace_in_cam);
  $display("tb_cfx_xlookup: commits %0d kept %0d abandoned, deletes %0d done %0d stale, frees %0d",
           commits_keep, commits_abandon, deletes_done, deletes_stale, frees_done);
  $display(
      "tb_cfx_xlookup: login changes %0d, random resets %0d, results with concurrent updates %0d",
      live_changes, resets_random, undo_matches);
  $display("tb_cfx_xlookup: %0d cycles with an update held back", update_waits);

  if (test == "all" || test == "random") begin
    if (result_count[XLU_REPLACE] == 0 || refused_table == 0 || undo_matches == 0) begin
      fail("random traffic did not reach replaces, table refusals and concurrent updates");
    end
  end

  if (errors == 0) $display("PASS tb_cfx_xlookup: %0d cycles", cycle);
  else $display("FAIL tb_cfx_xlookup: %0d errors", errors);
  $finish;
end
