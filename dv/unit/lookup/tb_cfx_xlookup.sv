// ============================================================================
// tb_cfx_xlookup.sv : exchange lookup unit testbench
// ============================================================================
`include "cfx_defs.vh"

module tb_cfx_xlookup #(
    parameter int EXCH_LOG2  = 12,
    parameter int LOGIN_LOG2 = 9
);

  localparam int EXCHANGES = 1 << EXCH_LOG2;
  localparam int SETS = EXCHANGES / 2;
  localparam int LOGINS = 1 << LOGIN_LOG2;
  localparam int WAYS = `CFX_TAG_WAYS;
  localparam int CAM_ENTRIES = `CFX_TAG_CAM_ENTRIES;
  localparam int WATCHDOG = 2_000_000;
  localparam int STALL_LIMIT = 4000;

  // Codes used as arguments in the test phases
  localparam bit [1:0] CLASS_CONTEXT = `CFX_CLASS_CONTEXT;
  localparam bit [1:0] CLASS_ABTS = `CFX_CLASS_ABTS;
  localparam bit [1:0] CLASS_FIRMWARE = `CFX_CLASS_FIRMWARE;
  localparam bit [15:0] RX_ID_NONE = `CFX_RX_ID_NONE;
  localparam bit [2:0] XLU_NONE = `CFX_XLU_NONE;
  localparam bit [2:0] XLU_HIT = `CFX_XLU_HIT;
  localparam bit [2:0] XLU_OPEN = `CFX_XLU_OPEN;
  localparam bit [2:0] XLU_REPLACE = `CFX_XLU_REPLACE;
  localparam bit [2:0] XLU_BY_RX_ID = `CFX_XLU_BY_RX_ID;
  localparam bit [3:0] DROP_NONE = `CFX_DROP_NONE;
  localparam bit [3:0] DROP_NO_LOGIN = `CFX_DROP_NO_LOGIN;
  localparam bit [3:0] DROP_NO_EXCHANGE = `CFX_DROP_NO_EXCHANGE;
  localparam bit [3:0] DROP_REFUSED = `CFX_DROP_REFUSED;
  localparam bit [3:0] DROP_RX_ID = `CFX_DROP_RX_ID;

  logic                         clk;
  logic                         rst;
  int                           cycle;

  // ---- DUT -------------------------------------------------------------------
  logic                         s_op_valid;
  logic                         s_op_ready;
  logic [      `CFX_RXOP_W-1:0] s_op_data;
  logic [       `CFX_LKL_W-1:0] s_op_login;
  logic                         m_op_valid;
  logic                         m_op_ready;
  logic [      `CFX_RXOP_W-1:0] m_op_data;
  logic [       `CFX_LKL_W-1:0] m_op_login;
  logic [       `CFX_XLU_W-1:0] m_op_lookup;
  logic [           LOGINS-1:0] live_valid;
  logic [LOGINS*`CFX_GEN_W-1:0] live_gen;
  logic                         s_update_ready;
  logic                         s_commit_valid;
  logic                         s_commit_keep;
  logic                         s_delete_valid;
  logic [       `CFX_ESB_W-1:0] s_delete_esb;
  logic [   `CFX_TAG_SET_W-1:0] s_delete_set;
  logic [                  3:0] s_delete_way;
  logic                         s_delete_in_cam;
  logic                         s_free_valid;
  logic [       `CFX_ESB_W-1:0] s_free_esb;
  logic                         s_end_valid;
  logic [                 15:0] s_end_frame;
  logic                         s_close_ahead;
  logic [`CFX_TX_END_SLOTS-1:0] s_tx_end_valid;
  logic [`CFX_TX_END_ESB_W-1:0] s_tx_end_esb;
  logic [`CFX_TX_END_SET_W-1:0] s_tx_end_set;
  logic                         meet_ahead;
  logic                         init_done;
  logic                         busy;

  cfx_xlookup #(
      .EXCH_LOG2 (EXCH_LOG2),
      .LOGIN_LOG2(LOGIN_LOG2)
  ) dut (
      .clk            (clk),
      .rst            (rst),
      .s_op_valid     (s_op_valid),
      .s_op_ready     (s_op_ready),
      .s_op_data      (s_op_data),
      .s_op_login     (s_op_login),
      .m_op_valid     (m_op_valid),
      .m_op_ready     (m_op_ready),
      .m_op_data      (m_op_data),
      .m_op_login     (m_op_login),
      .m_op_lookup    (m_op_lookup),
      .live_valid     (live_valid),
      .live_gen       (live_gen),
      .s_update_ready (s_update_ready),
      .s_commit_valid (s_commit_valid),
      .s_commit_keep  (s_commit_keep),
      .s_delete_valid (s_delete_valid),
      .s_delete_esb   (s_delete_esb),
      .s_delete_set   (s_delete_set),
      .s_delete_way   (s_delete_way),
      .s_delete_in_cam(s_delete_in_cam),
      .s_free_valid   (s_free_valid),
      .s_free_esb     (s_free_esb),
      .s_end_valid    (s_end_valid),
      .s_end_frame    (s_end_frame),
      .s_close_ahead  (s_close_ahead),
      .s_tx_end_valid (s_tx_end_valid),
      .s_tx_end_esb   (s_tx_end_esb),
      .s_tx_end_set   (s_tx_end_set),
      .meet_ahead     (meet_ahead),
      .init_done      (init_done),
      .busy           (busy)
  );

  // A close or a transmit end ahead in the tracker, raised only by their own tests
  initial begin
    s_close_ahead  = 1'b0;
    s_tx_end_valid = '0;
    s_tx_end_esb   = '0;
    s_tx_end_set   = '0;
  end

  // ---- Knobs -----------------------------------------------------------------
  int commit_delay_min = 1;
  int commit_delay_max = 12;
  int keep_percent = 85;
  int valid_percent = 80;
  int ready_percent = 70;
  int delete_percent = 4;
  int end_delay_min = 0;
  int end_delay_max = 12;
  int free_percent = 4;
  int login_percent = 0;
  bit tracker_auto = 1'b1;

  `include "xlookup_env.svh"

  // ---- Clock, watchdog and progress ------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int last_progress;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_cfx_xlookup: watchdog at cycle %0d", cycle);
      $finish;
    end
    if (in_flight.size() != 0 && cycle - last_progress > STALL_LIMIT) begin
      $display("FAIL tb_cfx_xlookup: no record out for %0d cycles with %0d in flight at cycle %0d",
               STALL_LIMIT, in_flight.size(), cycle);
      $finish;
    end
  end

  // ---- Login table stand-in --------------------------------------------------
  localparam int SIDS = 6;
  bit [23:0] pool_s_id[SIDS];
  int        pool_slot[SIDS];

  function automatic bit [`CFX_LKL_W-1:0] login_of(bit [23:0] s_id);
    bit [`CFX_LKL_W-1:0] login;
    login = '0;
    for (int i = 0; i < SIDS; i++) begin
      if (pool_s_id[i] == s_id && live_valid[pool_slot[i]]) begin
        login[`CFX_LKL_HIT]  = 1'b1;
        login[`CFX_LKL_SLOT] = 9'(pool_slot[i]);
        login[`CFX_LKL_GEN]  = live_gen[pool_slot[i]*4+:4];
        return login;
      end
    end
    login[`CFX_LKL_DROP] = `CFX_DROP_NO_LOGIN;
    return login;
  endfunction

  // ---- Frames ----------------------------------------------------------------
  typedef struct {
    bit [`CFX_RXOP_W-1:0] op;
    bit [`CFX_LKL_W-1:0]  login;
  } record_t;

  // header passes that end their exchange, otherwise random F_CTL flags
  bit end_exchange;
  record_t send_queue[$];
  bit [15:0] frame_number;

  function automatic bit [`CFX_RXOP_W-1:0] random_op();
    bit [`CFX_RXOP_W-1:0] op;
    for (int b = 0; b < `CFX_RXOP_W; b += 32) op[b+:32] = $urandom();
    return op;
  endfunction

  // Push a header pass and its end pass; returns the frame number.
  function automatic int push_frame(bit [23:0] s_id, bit [15:0] ox_id, bit [15:0] rx_id,
                                    bit first_seq, bit [1:0] class_code, bit given_login = 1'b0,
                                    bit [`CFX_LKL_W-1:0] login = '0);
    record_t                    header;
    record_t                    end_pass;
    bit      [  `CFX_HDR_W-1:0] hdr;
    bit      [`CFX_FLAGS_W-1:0] flags;
    bit      [            10:0] set;
    int                         frame;

    frame = int'(frame_number);
    header.op = random_op();
    header.op[`CFX_RXOP_KIND] = `CFX_OP_HEADER;
    header.op[`CFX_RXOP_CLASS] = class_code;
    header.op[`CFX_RXOP_FRAME] = frame_number;
    hdr = header.op[`CFX_RXOP_HDR];
    hdr[`CFX_HDR_S_ID] = s_id;
    hdr[`CFX_HDR_OX_ID] = ox_id;
    hdr[`CFX_HDR_RX_ID] = rx_id;
    header.op[`CFX_RXOP_HDR] = hdr;
    flags = header.op[`CFX_RXOP_FLAGS];
    flags[`CFX_FLAG_FIRST_SEQ] = first_seq;
    if (end_exchange) begin
      flags[`CFX_FLAG_END_SEQ]  = 1'b1;
      flags[`CFX_FLAG_LAST_SEQ] = 1'b1;
    end
    header.op[`CFX_RXOP_FLAGS] = flags;
    // bits of the set field above the build's set width must be ignored
    set = 11'($urandom()) & ~11'(SETS - 1);
    header.op[`CFX_RXOP_TAG_SET] = set | 11'(tag_set_of(s_id, ox_id));
    header.login = given_login ? login : class_code == `CFX_CLASS_FIRMWARE ? '0 : login_of(s_id);

    end_pass.op = random_op();
    end_pass.op[`CFX_RXOP_KIND] = `CFX_OP_END;
    end_pass.op[`CFX_RXOP_FRAME] = frame_number;
    end_pass.login = '0;

    send_queue.push_back(header);
    send_queue.push_back(end_pass);
    frame_number++;
    return frame;
  endfunction

  // ---- Record driver ---------------------------------------------------------
  bit s_op_fired;

  always @(negedge clk) begin
    if (rst) begin
      s_op_valid = 1'b0;
    end else if (s_op_valid && !s_op_fired) begin
      // hold
    end else if (send_queue.size() != 0 && $urandom_range(99) < valid_percent) begin
      record_t record;
      record     = send_queue.pop_front();
      s_op_valid = 1'b1;
      s_op_data  = record.op;
      s_op_login = record.login;
    end else begin
      s_op_valid = 1'b0;
      s_op_data  = random_op();
    end
    m_op_ready = $urandom_range(99) < ready_percent;
  end

  // ---- Tracker role ----------------------------------------------------------
  typedef struct {
    bit        commit;
    bit        keep;
    bit        delete_valid;
    int        set;
    int        place;
    bit        in_cam;
    bit [11:0] esb;
    bit        free;
    bit [11:0] free_esb;
    bit        end_valid;
    bit [15:0] end_frame;
  } script_t;

  typedef struct {
    int        slot;
    bit        valid;
    bit        new_s_id;
    bit [23:0] s_id;
    bit        set_gen;
    bit [3:0]  gen;
  } login_request_t;

  script_t        script           [$];
  bit             keep_plan        [$];
  login_request_t login_requests   [$];
  bit             live_change;
  int             live_change_slot;

  function automatic void drive_delete(int set, int place, bit in_cam, bit [11:0] esb);
    s_delete_valid  = 1'b1;
    s_delete_set    = 11'(set);
    s_delete_way    = 4'(place);
    s_delete_in_cam = in_cam;
    s_delete_esb    = esb;
  endfunction

  function automatic void change_login(int slot, bit valid, bit [3:0] gen);
    live_valid[slot]    = valid;
    live_gen[slot*4+:4] = gen;
    live_change         = 1'b1;
    live_change_slot    = slot;
  endfunction

  // An offer the unit did not take is held unchanged, as the tracker holds
  // its write stage.
  bit update_held;
  int update_waits;

  // The end pass a test reports by script is left out here.
  function automatic bit end_report_due();
    while (end_reports.size() != 0 && int'(end_reports[0].frame) == end_hold_frame) begin
      void'(end_reports.pop_front());
    end
    return end_reports.size() != 0 && end_reports[0].due <= cycle;
  endfunction

  always @(negedge clk) begin
    live_change = 1'b0;
    if (!update_held) begin
      s_commit_valid  = 1'b0;
      s_commit_keep   = 1'(($urandom()));
      s_delete_valid  = 1'b0;
      s_delete_set    = 11'($urandom());
      s_delete_way    = 4'($urandom());
      s_delete_in_cam = 1'($urandom());
      s_delete_esb    = 12'($urandom());
      s_free_valid    = 1'b0;
      s_free_esb      = 12'($urandom());
      s_end_valid     = 1'b0;
      s_end_frame     = 16'($urandom());
    end

    if (!rst && init_done) begin
      // login commands of the test, one a cycle
      if (login_requests.size() != 0) begin
        login_request_t request;
        request = login_requests.pop_front();
        for (int i = 0; i < SIDS; i++) begin
          if (pool_slot[i] == request.slot && request.new_s_id) pool_s_id[i] = request.s_id;
        end
        change_login(request.slot, request.valid,
                     request.set_gen ? request.gen : live_gen[request.slot*4+:4] + 1'b1);
      end

      if (update_held) begin
        // the offer stays
      end else if (script.size() != 0) begin
        script_t item;
        item           = script.pop_front();
        s_commit_valid = item.commit;
        s_commit_keep  = item.keep;
        if (item.delete_valid) drive_delete(item.set, item.place, item.in_cam, item.esb);
        s_free_valid = item.free;
        s_free_esb   = item.free_esb;
        s_end_valid  = item.end_valid;
        s_end_frame  = item.end_frame;
      end else begin
        // end passes are reported in order, each after its own delay
        if (end_report_due()) begin
          s_end_valid = 1'b1;
          s_end_frame = end_reports.pop_front().frame;
        end

        if (tracker_auto) begin
          // resolve the oldest open once its end pass is out
          if (tracker_pending.size() != 0 && tracker_pending[0].end_seen) begin
            if (tracker_pending[0].age >= tracker_pending[0].delay) begin
              s_commit_valid = 1'b1;
              s_commit_keep = keep_plan.size() != 0 ? keep_plan.pop_front() :
                  $urandom_range(99) < keep_percent;
            end
            tracker_pending[0].age++;
          end

          // deletes: current tags mostly, some stale places and some at random
          if ($urandom_range(99) < delete_percent) begin
            int pick;
            pick = $urandom_range(99);
            if (pick < 80 && active_list.size() != 0) begin
              int esb;
              esb = active_list[$urandom_range(active_list.size()-1)];
              drive_delete(esb_set[esb], esb_place[esb], esb_in_cam[esb], 12'(esb));
            end else if (pick < 95 && gone_list.size() != 0) begin
              int esb;
              esb = gone_list[$urandom_range(gone_list.size()-1)];
              drive_delete(esb_set[esb], esb_place[esb], esb_in_cam[esb], 12'(esb));
            end else begin
              bit cam;
              cam = $urandom_range(3) == 0;
              drive_delete($urandom_range(SETS - 1), cam ? $urandom_range(CAM_ENTRIES - 1
                           ) : $urandom_range(WAYS - 1), cam, 12'($urandom_range(EXCHANGES - 1)));
            end
          end

          // closes return released indices
          if ($urandom_range(99) < free_percent && gone_list.size() != 0) begin
            s_free_valid = 1'b1;
            s_free_esb   = 12'(gone_list[$urandom_range(gone_list.size()-1)]);
          end
        end
      end

      // login changes: re-login, remove or install
      if (tracker_auto && !live_change && $urandom_range(999) < login_percent) begin
        int i;
        int slot;
        i    = $urandom_range(SIDS - 1);
        slot = pool_slot[i];
        case ($urandom_range(
            2
        ))
          0: if (live_valid[slot]) change_login(slot, 1'b1, live_gen[slot*4+:4] + 1'b1);
          1: if (live_valid[slot]) change_login(slot, 1'b0, live_gen[slot*4+:4] + 1'b1);
          default: begin
            if (!live_valid[slot]) begin
              // a new S_ID may take the slot
              if ($urandom_range(1) == 0) pool_s_id[i] = 24'($urandom());
              change_login(slot, 1'b1, live_gen[slot*4+:4] + 1'b1);
            end
          end
        endcase
      end
    end
  end

  // ---- Monitor and model -----------------------------------------------------
  bit init_done_seen;
  int init_first_cycle;
  int first_accept_cycle;

  always @(posedge clk) begin
    s_op_fired <= s_op_valid && s_op_ready;
    if (rst) begin
      model_reset();
      update_held        <= 1'b0;
      init_done_seen     <= 1'b0;
      first_accept_cycle <= -1;
      last_progress      <= cycle;
    end else begin
      if (init_done && !init_done_seen) begin
        init_done_seen   <= 1'b1;
        init_first_cycle <= cycle;
      end

      if (m_op_valid && m_op_ready) begin
        check_output(m_op_data, m_op_login, m_op_lookup);
        last_progress <= cycle;
      end

      if (s_op_valid && s_op_ready) begin
        sent_t sent;
        sent.op           = s_op_data;
        sent.login        = s_op_login;
        sent.accept_cycle = cycle;
        in_flight.push_back(sent);
        if (first_accept_cycle < 0) first_accept_cycle <= cycle;
        if (in_flight.size() == 1) last_progress <= cycle;
      end

      // same order as the unit: commit, delete, then frees, each when taken
      update_held <= (s_commit_valid || s_delete_valid || s_free_valid || s_end_valid) &&
          !s_update_ready;
      if ((s_commit_valid || s_delete_valid || s_free_valid || s_end_valid) && !s_update_ready) begin
        update_waits++;
      end
      if (s_commit_valid && s_update_ready) apply_commit(s_commit_keep);
      if (s_delete_valid && s_update_ready) begin
        apply_delete(s_delete_in_cam ? 0 : int'(s_delete_set) & (SETS - 1),
                     s_delete_in_cam ? int'(s_delete_way) : int'(s_delete_way) & (WAYS - 1),
                     s_delete_in_cam, s_delete_esb);
      end
      if (live_change) begin
        apply_live(live_change_slot, live_valid[live_change_slot], live_gen[live_change_slot*4+:4]);
      end
      if (s_free_valid && s_update_ready) apply_free(s_free_esb);
      trim_undo_log();
    end
  end

  // ---- Reset -----------------------------------------------------------------
  task automatic reset_unit(int cycles);
    @(negedge clk);
    rst = 1'b1;
    send_queue.delete();
    script.delete();
    repeat (cycles) @(negedge clk);
    rst = 1'b0;
  endtask

  int resets_random;

  `include "xlookup_tests.svh"

endmodule

bind cfx_xlookup cfx_xlookup_checker #(
    .EXCH_LOG2 (EXCH_LOG2),
    .LOGIN_LOG2(LOGIN_LOG2),
    .WB_ENTRIES(WRITE_BUFFER_ENTRIES)
) xlookup_checker (
    .clk               (clk),
    .rst               (rst),
    .s_op_valid        (s_op_valid),
    .s_op_ready        (s_op_ready),
    .s_op_data         (s_op_data),
    .s_op_login        (s_op_login),
    .m_op_valid        (m_op_valid),
    .m_op_ready        (m_op_ready),
    .m_op_data         (m_op_data),
    .m_op_login        (m_op_login),
    .m_op_lookup       (m_op_lookup),
    .s_update_ready    (s_update_ready),
    .s_commit_valid    (s_commit_valid),
    .s_commit_keep     (s_commit_keep),
    .s_delete_valid    (s_delete_valid),
    .s_delete_esb      (s_delete_esb),
    .s_free_valid      (s_free_valid),
    .s_free_esb        (s_free_esb),
    .s_end_valid       (s_end_valid),
    .s_end_frame       (s_end_frame),
    .s_close_ahead     (s_close_ahead),
    .s_tx_end_valid    (s_tx_end_valid),
    .s_tx_end_esb      (s_tx_end_esb),
    .s_tx_end_set      (s_tx_end_set),
    .meet_ahead        (meet_ahead),
    .init_done         (init_done),
    .busy              (busy),
    .wait_resolution   (wait_resolution),
    .out_push          (decide_valid_reg),
    .out_ready         (out_ready),
    .wb_alloc_overflow (write_buffer_alloc_overflow),
    .wb_cond_overflow  (write_buffer_delete_overflow),
    .esb_stage_overflow(esb_stage_overflow),
    .esb_free_count    (esb_free_count),
    .esb_take          (esb_take),
    .esb_ready_valid   (esb_ready_valid),
    .pending_push      (pending_push),
    .pending_frame     (decide_op_reg[`CFX_RXOP_FRAME]),
    .commit            (commit),
    .head_esb          (head_tag[`CFX_ESB_W-1:0]),
    .compare_valid     (compare_valid_reg && compare_key_reg),
    .compare_header    (compare_valid_reg && compare_op_reg[`CFX_RXOP_KIND] == `CFX_OP_HEADER),
    .compare_op        (compare_op_reg),
    .way_hit           (way_hit),
    .cam_hit           (cam_hit),
    .wb_valid          (write_buffer.valid_reg),
    .drain_grant       (drain_grant),
    .drain_valid       (drain_valid),
    .drain_priority    (drain_priority),
    .wb_update         (write_buffer_insert || write_buffer_delete),
    .wb_room           (write_buffer_room),
    .drain_write       (drain_write),
    .drain_chosen      (write_buffer.chosen)
);

bind cfx_xlookup_free cfx_xlookup_free_checker #(.EXCH_LOG2(EXCH_LOG2)) free_checker (.*);
