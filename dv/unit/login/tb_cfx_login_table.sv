// ============================================================================
// tb_cfx_login_table.sv : login table unit testbench
// ============================================================================
`include "cfx_defs.vh"

module tb_cfx_login_table #(
    parameter int LOGIN_LOG2 = 9
);

  localparam int LOGINS = 1 << LOGIN_LOG2;
  localparam int SETS = LOGINS / 2;
  localparam int SET_BITS = LOGIN_LOG2 - 1;
  localparam int WAYS = 4;
  localparam int CAM_ENTRIES = 8;
  localparam int WATCHDOG = 3_000_000;
  localparam int STALL_LIMIT = 20_000;
  localparam int INIT_LIMIT = SETS + 4;
  localparam int CMD_LATENCY_LIMIT = 90;

  logic  clk;
  logic  rst;
  int    cycle;
  int    errors;
  int    checks;
  string phase;

  // ---- Clock and watchdog ---------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int last_progress;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_cfx_login_table: watchdog at cycle %0d in phase %s", cycle, phase);
      $finish;
    end
    if (cycle - last_progress > STALL_LIMIT) begin
      $display("FAIL tb_cfx_login_table: no progress for %0d cycles in phase %s", STALL_LIMIT,
               phase);
      $finish;
    end
  end

  // ---- DUT ------------------------------------------------------------------
  logic                   s_op_valid;
  logic                   s_op_ready;
  logic [`CFX_RXOP_W-1:0] s_op_data;
  logic                   m_op_valid;
  logic                   m_op_ready;
  logic [`CFX_RXOP_W-1:0] m_op_data;
  logic [ `CFX_LKL_W-1:0] m_op_login;
  logic                   s_cmd_valid;
  logic                   s_cmd_ready;
  logic [            1:0] s_cmd_op;
  logic [`CFX_SLOT_W-1:0] s_cmd_slot;
  logic [           23:0] s_cmd_s_id;
  logic [           63:0] s_cmd_param;
  logic                   m_cmd_done;
  logic [            2:0] m_cmd_error;
  logic [     LOGINS-1:0] live_valid;
  logic [   4*LOGINS-1:0] live_gen;
  logic                   s_param_rd_valid;
  logic [`CFX_SLOT_W-1:0] s_param_rd_slot;
  logic [           63:0] m_param_rd_data;
  logic                   s_seq_inc_valid;
  logic [`CFX_SLOT_W-1:0] s_seq_inc_slot;
  logic [ `CFX_GEN_W-1:0] s_seq_inc_gen;
  logic                   s_seq_dec_valid;
  logic [`CFX_SLOT_W-1:0] s_seq_dec_slot;
  logic [ `CFX_GEN_W-1:0] s_seq_dec_gen;
  logic [`CFX_SLOT_W-1:0] s_seq_query_slot;
  logic [            7:0] m_seq_query_count;
  logic                   m_stale_valid;
  logic [`CFX_SLOT_W-1:0] m_stale_slot;
  logic                   s_pass_done;
  logic                   init_done;
  logic                   busy;
  logic                   query_valid;
  logic                   unit_clk;

  // The unit runs on a gated clock enabled as the top enables it.
`ifdef CFX_ASAP7
  // The clock gate cell has no simulation model, so the macro view of the
  // RAMs runs on the free clock.
  assign unit_clk = clk;
`else
  cfx_clock_gate gate (
      .clk(clk),
      .enable     (busy || s_op_valid || s_cmd_valid || s_param_rd_valid || s_seq_inc_valid ||
                   s_seq_dec_valid || query_valid || s_pass_done || rst),
      .test_enable(1'b0),
      .gated_clk(unit_clk)
  );
`endif

  cfx_login_table #(
      .LOGIN_LOG2(LOGIN_LOG2)
  ) dut (
      .clk              (unit_clk),
      .rst              (rst),
      .s_op_valid       (s_op_valid),
      .s_op_ready       (s_op_ready),
      .s_op_data        (s_op_data),
      .m_op_valid       (m_op_valid),
      .m_op_ready       (m_op_ready),
      .m_op_data        (m_op_data),
      .m_op_login       (m_op_login),
      .s_cmd_valid      (s_cmd_valid),
      .s_cmd_ready      (s_cmd_ready),
      .s_cmd_op         (s_cmd_op),
      .s_cmd_slot       (s_cmd_slot),
      .s_cmd_s_id       (s_cmd_s_id),
      .s_cmd_param      (s_cmd_param),
      .m_cmd_done       (m_cmd_done),
      .m_cmd_error      (m_cmd_error),
      .live_valid       (live_valid),
      .live_gen         (live_gen),
      .s_param_rd_valid (s_param_rd_valid),
      .s_param_rd_slot  (s_param_rd_slot),
      .m_param_rd_data  (m_param_rd_data),
      .s_seq_inc_valid  (s_seq_inc_valid),
      .s_seq_inc_slot   (s_seq_inc_slot),
      .s_seq_inc_gen    (s_seq_inc_gen),
      .s_seq_dec_valid  (s_seq_dec_valid),
      .s_seq_dec_slot   (s_seq_dec_slot),
      .s_seq_dec_gen    (s_seq_dec_gen),
      .s_seq_query_valid(query_valid),
      .s_seq_query_slot (s_seq_query_slot),
      .m_seq_query_count(m_seq_query_count),
      .m_stale_valid    (m_stale_valid),
      .m_stale_slot     (m_stale_slot),
      .s_pass_done      (s_pass_done),
      .init_done        (init_done),
      .busy             (busy)
  );

  // ---- Reference model ------------------------------------------------------
  // Slots, an associative S_ID map and the occupancy of every index set and of
  // the CAM, from the specification.
  bit          slot_valid       [LOGINS];
  bit          slot_written     [LOGINS];
  int          slot_gen         [LOGINS];
  logic [23:0] slot_s_id        [LOGINS];
  logic [63:0] slot_active      [LOGINS];
  logic [63:0] slot_staged      [LOGINS];
  bit          slot_staged_valid[LOGINS];
  int          s_id_slot        [int];
  bit          s_id_in_cam      [int];
  int          set_used         [  SETS];
  int          cam_used;
  int          seq_count        [LOGINS];

  function automatic int set_of(logic [23:0] s_id);
    int result = 0;
    for (int start = 0; start < 24; start += SET_BITS) begin
      result ^= int'((s_id >> start) & ((24'd1 << SET_BITS) - 1));
    end
    return result;
  endfunction

  // An S_ID of the given set: the low chunk is corrected by the XOR of the
  // set of a random S_ID with the target.
  function automatic logic [23:0] s_id_in_set(int target);
    logic [23:0] s_id;
    do begin
      s_id = 24'($urandom());
      s_id = s_id ^ 24'((set_of(s_id) ^ target) & ((1 << SET_BITS) - 1));
    end while (s_id_slot.exists(
        int'(s_id)
    ));
    return s_id;
  endfunction

  function automatic logic [23:0] fresh_s_id();
    logic [23:0] s_id;
    do begin
      s_id = 24'($urandom());
    end while (s_id_slot.exists(
        int'(s_id)
    ));
    return s_id;
  endfunction

  task automatic model_reset();
    for (int i = 0; i < LOGINS; i++) begin
      slot_valid[i]        = 1'b0;
      slot_gen[i]          = 0;
      slot_staged_valid[i] = 1'b0;
      seq_count[i]         = 0;
    end
    for (int i = 0; i < SETS; i++) begin
      set_used[i] = 0;
    end
    s_id_slot.delete();
    s_id_in_cam.delete();
    cam_used = 0;
  endtask

  int errors_by_code[8];
  int ops_done[4];

  // Applies an accepted command; returns its error code.
  function automatic logic [2:0] model_command(logic [1:0] op, int slot, logic [23:0] s_id,
                                               logic [63:0] param);
    bit in_range = slot < LOGINS;
    bit live = in_range && slot_valid[slot];
    case (op)
      `CFX_LOGIN_OP_INSTALL: begin
        int set = set_of(s_id);
        if (live || !in_range) begin
          return `CFX_LOGIN_ERR_SLOT;
        end
        if (s_id_slot.exists(int'(s_id))) begin
          return `CFX_LOGIN_ERR_DUPLICATE;
        end
        if (set_used[set] == WAYS && cam_used == CAM_ENTRIES) begin
          return `CFX_LOGIN_ERR_FULL;
        end
        if (set_used[set] < WAYS) begin
          set_used[set]++;
          s_id_in_cam[int'(s_id)] = 1'b0;
        end else begin
          cam_used++;
          s_id_in_cam[int'(s_id)] = 1'b1;
        end
        s_id_slot[int'(s_id)]   = slot;
        slot_valid[slot]        = 1'b1;
        slot_written[slot]      = 1'b1;
        slot_gen[slot]          = (slot_gen[slot] + 1) % 16;
        slot_s_id[slot]         = s_id;
        slot_active[slot]       = param;
        slot_staged_valid[slot] = 1'b0;
      end
      `CFX_LOGIN_OP_STAGE: begin
        if (!live) begin
          return `CFX_LOGIN_ERR_NOT_VALID;
        end
        slot_staged[slot]       = param;
        slot_staged_valid[slot] = 1'b1;
      end
      `CFX_LOGIN_OP_RELOGIN: begin
        if (!live) begin
          return `CFX_LOGIN_ERR_NOT_VALID;
        end
        if (slot_staged_valid[slot]) begin
          slot_active[slot] = slot_staged[slot];
        end
        slot_staged_valid[slot] = 1'b0;
        slot_gen[slot] = (slot_gen[slot] + 1) % 16;
      end
      default: begin
        int key;
        if (!live) begin
          return `CFX_LOGIN_ERR_NOT_VALID;
        end
        key = int'(slot_s_id[slot]);
        if (s_id_in_cam[key]) begin
          cam_used--;
        end else begin
          set_used[set_of(slot_s_id[slot])]--;
        end
        s_id_slot.delete(key);
        s_id_in_cam.delete(key);
        slot_valid[slot] = 1'b0;
        slot_gen[slot]   = (slot_gen[slot] + 1) % 16;
      end
    endcase
    return `CFX_LOGIN_ERR_NONE;
  endfunction

  function automatic logic [`CFX_LKL_W-1:0] model_lookup(logic [`CFX_RXOP_W-1:0] record);
    logic [191:0] header = record[`CFX_RXOP_HDR];
    int key = int'(header[`CFX_HDR_S_ID]);
    logic [`CFX_LKL_W-1:0] result = '0;
    if (record[`CFX_RXOP_KIND] != `CFX_OP_HEADER || record[`CFX_RXOP_CLASS] == `CFX_CLASS_FIRMWARE) begin
      return result;
    end
    if (s_id_slot.exists(key)) begin
      result[`CFX_LKL_HIT]  = 1'b1;
      result[`CFX_LKL_SLOT] = 9'(s_id_slot[key]);
      result[`CFX_LKL_GEN]  = 4'(slot_gen[s_id_slot[key]]);
    end else begin
      result[`CFX_LKL_DROP] = `CFX_DROP_NO_LOGIN;
    end
    return result;
  endfunction

  // ---- Stimulus knobs -------------------------------------------------------
  int op_percent;
  int lookup_percent;
  int installed_percent;
  int out_ready_percent;
  int param_percent;
  int counter_percent;
  bit ops_enabled;

  typedef struct {
    logic [1:0]  op;
    int          slot;
    logic [23:0] s_id;
    logic [63:0] param;
  } command_t;

  command_t command_queue[$];
  int       command_gap;

  function automatic logic [63:0] random_param();
    return {$urandom(), $urandom()};
  endfunction

  function automatic logic [23:0] lookup_s_id();
    int choice = $urandom_range(99);
    if (choice < installed_percent) begin
      for (int tries = 0; tries < 8; tries++) begin
        int slot = $urandom_range(LOGINS - 1);
        if (slot_valid[slot]) begin
          return slot_s_id[slot];
        end
      end
    end
    if (choice % 2 == 0) begin
      return slot_s_id[$urandom_range(LOGINS-1)];
    end
    return 24'($urandom());
  endfunction

  function automatic logic [`CFX_RXOP_W-1:0] make_record();
    logic [`CFX_RXOP_W-1:0] record;
    logic [191:0] header;
    logic [23:0] s_id = lookup_s_id();
    for (int i = 0; i < `CFX_RXOP_W; i += 32) begin
      record[i+:32] = $urandom();
    end
    if ($urandom_range(99) < lookup_percent) begin
      record[`CFX_RXOP_KIND]  = `CFX_OP_HEADER;
      record[`CFX_RXOP_CLASS] = ($urandom_range(3) == 0) ? `CFX_CLASS_ABTS : `CFX_CLASS_CONTEXT;
    end else begin
      case ($urandom_range(
          2
      ))
        0: begin
          record[`CFX_RXOP_KIND]  = `CFX_OP_HEADER;
          record[`CFX_RXOP_CLASS] = `CFX_CLASS_FIRMWARE;
        end
        default: begin
          record[`CFX_RXOP_KIND]  = `CFX_OP_END;
          record[`CFX_RXOP_CLASS] = 2'($urandom_range(2));
        end
      endcase
    end
    header                      = record[`CFX_RXOP_HDR];
    header[`CFX_HDR_S_ID]       = s_id;
    record[`CFX_RXOP_HDR]       = header;
    record[`CFX_RXOP_LOGIN_SET] = 8'(set_of(s_id));
    return record;
  endfunction

  // ---- Drivers --------------------------------------------------------------
  int records_sent;
  int records_received;
  int lookups_hit;
  int lookups_missed;
  int command_start;
  int command_latency_max;
  int commands_accepted;
  int gap_left;
  int first_cycle_ops;
  bit command_waiting;
  bit early_commands;

  always @(posedge clk) begin
    if (rst) begin
      // With first_cycle_ops a record and a command are already offered in
      // the first cycle after reset, and wait for init_done.
      gap_left = 0;
      command_waiting = 1'b0;
      if (first_cycle_ops != 0) begin
        if (!s_op_valid) begin
          s_op_valid <= 1'b1;
          s_op_data  <= make_record();
        end
        if (!s_cmd_valid && command_queue.size() != 0) begin
          command_t command;
          command = command_queue.pop_front();
          s_cmd_valid <= 1'b1;
          s_cmd_op    <= command.op;
          s_cmd_slot  <= 9'(command.slot);
          s_cmd_s_id  <= command.s_id;
          s_cmd_param <= command.param;
        end
      end else begin
        s_op_valid  <= 1'b0;
        s_cmd_valid <= 1'b0;
      end
    end else begin
      // records
      if (s_op_valid && s_op_ready) begin
        records_sent++;
        last_progress = cycle;
      end
      if (!(s_op_valid && !s_op_ready)) begin
        if (ops_enabled && $urandom_range(99) < op_percent) begin
          s_op_valid <= 1'b1;
          s_op_data  <= make_record();
        end else begin
          s_op_valid <= 1'b0;
          for (int i = 0; i < `CFX_RXOP_W; i += 32) begin
            s_op_data[i+:32] <= $urandom();
          end
        end
      end

      // commands; the latency counts from the end of initialisation
      if (!init_done) begin
        command_start = cycle + 1;
      end
      if (m_cmd_done) begin
        command_waiting = 1'b0;
        if (command_start < 0) begin
          command_start = cycle + 1;
        end
      end
      if (s_cmd_valid && s_cmd_ready) begin
        command_waiting = 1'b1;
        commands_accepted++;
        last_progress = cycle;
        if (command_start >= 0 && cycle - command_start > command_latency_max) begin
          command_latency_max = cycle - command_start;
        end
        if (command_start >= 0 && cycle - command_start > CMD_LATENCY_LIMIT) begin
          $display(
              "FAIL tb_cfx_login_table: command op %0d slot %0d took %0d cycles, accepted at cycle %0d in phase %s",
              s_cmd_op, s_cmd_slot, cycle - command_start, cycle, phase);
          errors++;
        end
        gap_left = command_gap;
      end
      if (!(s_cmd_valid && !s_cmd_ready)) begin
        // The registers offer the next command once the last one is done.
        // With early_commands it is offered at once and must wait for DONE.
        if (gap_left > 0) begin
          gap_left--;
          s_cmd_valid <= 1'b0;
        end else if (command_queue.size() != 0 && (!command_waiting || early_commands)) begin
          command_t command;
          command = command_queue.pop_front();
          s_cmd_valid <= 1'b1;
          s_cmd_op    <= command.op;
          s_cmd_slot  <= 9'(command.slot);
          s_cmd_s_id  <= command.s_id;
          s_cmd_param <= command.param;
          command_start = command_waiting ? -1 : cycle + 1;
        end else begin
          s_cmd_valid <= 1'b0;
          s_cmd_op    <= 2'($urandom());
          s_cmd_slot  <= 9'($urandom());
        end
      end
    end
  end

  // Parameter reads, counter updates and queries, as the sequence tracker
  // makes them. Called by the scoreboard after it has applied this cycle's
  // updates, so the counters are never driven past 0 or 255.
  // Updates carry the slot's generation, and one in ten the generation
  // before it, as a release of an old login's sequence does. Half of them go
  // to the first 16 slots, so that login updates meet counts above zero.
  task automatic drive_tracker(bit active);
    int inc_slot = ($urandom_range(1) != 0) ? $urandom_range(15) : $urandom_range(LOGINS - 1);
    int dec_slot = ($urandom_range(1) != 0) ? $urandom_range(15) : $urandom_range(LOGINS - 1);
    bit do_inc = active && $urandom_range(99) < counter_percent;
    bit do_dec = active && $urandom_range(99) < counter_percent;
    bit inc_stale = $urandom_range(9) == 0;
    bit dec_stale = $urandom_range(9) == 0;
    if (!(do_inc && do_dec && inc_slot == dec_slot && !inc_stale && !dec_stale)) begin
      if (do_inc && !inc_stale && seq_count[inc_slot] == 255) begin
        do_inc = 1'b0;
      end
      if (do_dec && !dec_stale && seq_count[dec_slot] == 0) begin
        do_dec = 1'b0;
      end
    end
    s_seq_inc_gen    <= 4'(slot_gen[inc_slot] - (inc_stale ? 1 : 0));
    s_seq_dec_gen    <= 4'(slot_gen[dec_slot] - (dec_stale ? 1 : 0));
    s_param_rd_valid <= active && $urandom_range(99) < param_percent;
    s_param_rd_slot  <= 9'($urandom_range(LOGINS - 1));
    s_seq_inc_valid  <= do_inc;
    s_seq_inc_slot   <= 9'(inc_slot);
    s_seq_dec_valid  <= do_dec;
    s_seq_dec_slot   <= 9'(dec_slot);
    query_valid      <= active && $urandom_range(99) < counter_percent + 10;
    s_seq_query_slot <= ($urandom_range(1) != 0) ? 9'(inc_slot) : 9'($urandom_range(LOGINS - 1));
  endtask

  always @(posedge clk) begin
    if (rst) begin
      m_op_ready <= 1'b0;
    end else begin
      m_op_ready <= $urandom_range(99) < out_ready_percent;
    end
  end

  // ---- Reclaim pass ---------------------------------------------------------
  // Each stale event is answered by a pass end after a random delay of 1 to
  // pass_delay_max cycles, as the reclaim unit answers it.
  int pass_delay_max;
  bit pass_running;
  int pass_due;

  always @(posedge clk) begin
    if (rst) begin
      pass_running = 1'b0;
      s_pass_done <= 1'b0;
    end else begin
      s_pass_done <= 1'b0;
      if (m_stale_valid) begin
        pass_running = 1'b1;
        pass_due     = cycle + $urandom_range(pass_delay_max, 1);
      end
      if (pass_running && cycle >= pass_due) begin
        pass_running = 1'b0;
        s_pass_done <= 1'b1;
      end
    end
  end

  // ---- Scoreboard -----------------------------------------------------------
  logic [`CFX_RXOP_W+`CFX_LKL_W-1:0] expected_out      [$];
  bit                                expect_done;
  logic [                       2:0] expect_error;
  bit                                expect_stale;
  int                                expect_stale_slot;
  bit                                waiting_pass;
  int                                passes_waited;
  bit                                expect_param;
  bit                                check_param;
  logic [                      63:0] expected_param;
  bit                                expect_query;
  int                                expected_query;
  int                                params_checked;
  int                                queries_checked;
  int                                stale_dropped;
  int                                nonzero_clears;

  always @(posedge clk) begin
    if (rst) begin
      model_reset();
      expected_out.delete();
      expect_done  = 1'b0;
      expect_stale = 1'b0;
      expect_param = 1'b0;
      expect_query = 1'b0;
      waiting_pass = 1'b0;
      if (s_op_ready || s_cmd_ready) begin
        $display("FAIL tb_cfx_login_table: ready in reset at cycle %0d", cycle);
        errors++;
      end
      drive_tracker(first_cycle_ops != 0);
    end else begin
      // Liveness, done and stale pulses reflect commands of earlier cycles.
      for (int slot = 0; slot < LOGINS; slot++) begin
        if (live_valid[slot] !== slot_valid[slot] ||
            live_gen[4*slot+:4] !== 4'(slot_gen[slot])) begin
          $display("FAIL tb_cfx_login_table: cycle %0d slot %0d live %0b gen %0d, expected %0b %0d",
                   cycle, slot, live_valid[slot], live_gen[4*slot+:4], slot_valid[slot],
                   slot_gen[slot]);
          errors++;
          break;
        end
      end
      if (m_cmd_done !== expect_done || (expect_done && m_cmd_error !== expect_error)) begin
        $display("FAIL tb_cfx_login_table: cycle %0d done %0b error %0d, expected %0b %0d", cycle,
                 m_cmd_done, m_cmd_error, expect_done, expect_error);
        errors++;
      end
      if (m_stale_valid !== expect_stale ||
          (expect_stale && int'(m_stale_slot) != expect_stale_slot)) begin
        $display("FAIL tb_cfx_login_table: cycle %0d stale %0b slot %0d, expected %0b %0d", cycle,
                 m_stale_valid, m_stale_slot, expect_stale, expect_stale_slot);
        errors++;
      end
      if (expect_param) begin
        checks++;
        params_checked++;
        if (check_param && m_param_rd_data !== expected_param) begin
          $display("FAIL tb_cfx_login_table: cycle %0d parameters %h, expected %h", cycle,
                   m_param_rd_data, expected_param);
          errors++;
        end
      end
      if (expect_query) begin
        checks++;
        queries_checked++;
        if (int'(m_seq_query_count) != expected_query) begin
          $display("FAIL tb_cfx_login_table: cycle %0d count %0d, expected %0d", cycle,
                   m_seq_query_count, expected_query);
          errors++;
        end
      end
      checks += 3;
      expect_done  = 1'b0;
      expect_stale = 1'b0;
      expect_param = 1'b0;
      expect_query = 1'b0;

      // Parameter read of this cycle, served ahead of any command write
      if (s_param_rd_valid) begin
        int slot;
        slot           = int'(s_param_rd_slot);
        expect_param   = 1'b1;
        check_param    = slot_written[slot];
        expected_param = slot_active[slot];
      end

      // Counters, against the generations before this cycle's command. An
      // update of another generation is dropped.
      begin
        bit inc_hit;
        bit dec_hit;
        inc_hit = s_seq_inc_valid && 4'(slot_gen[s_seq_inc_slot]) == s_seq_inc_gen;
        dec_hit = s_seq_dec_valid && 4'(slot_gen[s_seq_dec_slot]) == s_seq_dec_gen;
        if (s_seq_inc_valid && !inc_hit) stale_dropped++;
        if (s_seq_dec_valid && !dec_hit) stale_dropped++;
        if (!(inc_hit && dec_hit && s_seq_inc_slot == s_seq_dec_slot)) begin
          if (inc_hit) begin
            seq_count[s_seq_inc_slot]++;
          end
          if (dec_hit) begin
            seq_count[s_seq_dec_slot]--;
          end
        end
      end

      // A command accepted this cycle reports done in the next one, except a
      // re-login or remove, which starts a reclaim pass and reports done in
      // the cycle after the pass ends. One command runs at a time.
      if (s_cmd_valid && s_cmd_ready) begin
        if (waiting_pass) begin
          $display("FAIL tb_cfx_login_table: cycle %0d command accepted before the pass ended",
                   cycle);
          errors++;
        end
        expect_error = model_command(s_cmd_op, int'(s_cmd_slot), s_cmd_s_id, s_cmd_param);
        // every install, re-login and remove clears the slot's count
        if (expect_error == `CFX_LOGIN_ERR_NONE && s_cmd_op != `CFX_LOGIN_OP_STAGE) begin
          if (seq_count[int'(s_cmd_slot)] != 0) nonzero_clears++;
          seq_count[int'(s_cmd_slot)] = 0;
        end
        errors_by_code[expect_error]++;
        ops_done[s_cmd_op]++;
        if (expect_error == `CFX_LOGIN_ERR_NONE &&
            (s_cmd_op == `CFX_LOGIN_OP_RELOGIN || s_cmd_op == `CFX_LOGIN_OP_REMOVE)) begin
          expect_stale      = 1'b1;
          expect_stale_slot = int'(s_cmd_slot);
          waiting_pass      = 1'b1;
          passes_waited++;
        end else begin
          expect_done = 1'b1;
        end
      end
      if (s_pass_done && waiting_pass) begin
        expect_done  = 1'b1;
        expect_error = `CFX_LOGIN_ERR_NONE;
        waiting_pass = 1'b0;
      end
      if (s_op_valid && s_op_ready) begin
        logic [`CFX_LKL_W-1:0] result;
        result = model_lookup(s_op_data);
        expected_out.push_back({s_op_data, result});
        if (result[`CFX_LKL_HIT]) begin
          lookups_hit++;
        end else if (result != '0) begin
          lookups_missed++;
        end
      end

      if (query_valid) begin
        expect_query   = 1'b1;
        expected_query = seq_count[s_seq_query_slot];
      end

      // Output
      if (m_op_valid && m_op_ready) begin
        checks++;
        records_received++;
        if (expected_out.size() == 0) begin
          $display("FAIL tb_cfx_login_table: cycle %0d unexpected record", cycle);
          errors++;
        end else begin
          if ({m_op_data, m_op_login} !== expected_out[0]) begin
            $display(
                "FAIL tb_cfx_login_table: cycle %0d phase %s result %h, expected %h (record %s)",
                cycle, phase, m_op_login, expected_out[0][`CFX_LKL_W-1:0],
                (m_op_data === expected_out[0][`CFX_RXOP_W+`CFX_LKL_W-1:`CFX_LKL_W]) ? "equal" : "differs");
            errors++;
          end
          void'(expected_out.pop_front());
        end
      end
      drive_tracker(1'b1);
    end
  end

  // ---- Phase helpers --------------------------------------------------------
  task automatic set_traffic(int ops, int lookups, int installed, int out_ready, int params,
                             int counters);
    op_percent        = ops;
    lookup_percent    = lookups;
    installed_percent = installed;
    out_ready_percent = out_ready;
    param_percent     = params;
    counter_percent   = counters;
  endtask

  task automatic command(logic [1:0] op, int slot, logic [23:0] s_id, logic [63:0] param);
    command_t entry;
    entry.op    = op;
    entry.slot  = slot;
    entry.s_id  = s_id;
    entry.param = param;
    command_queue.push_back(entry);
  endtask

  // Runs queued commands one at a time so each sees the model state it
  // was chosen for, then checks the error code of each.
  task automatic run_command(logic [1:0] op, int slot, logic [23:0] s_id, logic [63:0] param,
                             logic [2:0] expected);
    int count_before = commands_done;
    command(op, slot, s_id, param);
    while (commands_done == count_before) begin
      @(posedge clk);
    end
    @(posedge clk);
    if (expect_error_last != expected) begin
      $display("FAIL tb_cfx_login_table: %s op %0d slot %0d error %0d, expected %0d", phase, op,
               slot, expect_error_last, expected);
      errors++;
    end
  endtask

  logic [2:0] expect_error_last;
  int         commands_done;

  always @(posedge clk) begin
    if (m_cmd_done) begin
      expect_error_last <= m_cmd_error;
      commands_done <= commands_done + 1;
    end
  end

  task automatic wait_drained();
    int quiet = 0;
    while (quiet < 6) begin
      @(posedge clk);
      if (command_queue.size() == 0 && !s_cmd_valid && !command_waiting && expected_out.size() == 0 &&
          (!ops_enabled || op_percent == 0) && !s_op_valid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic wait_commands();
    while (command_queue.size() != 0 || s_cmd_valid || command_waiting) begin
      @(posedge clk);
    end
    repeat (3) @(posedge clk);
  endtask

  task automatic quiesce();
    ops_enabled = 1'b0;
    set_traffic(0, 0, 0, 100, 0, 0);
    wait_drained();
    repeat (4) @(posedge clk);
    if (busy) begin
      $display("FAIL tb_cfx_login_table: busy high with nothing held, phase %s", phase);
      errors++;
    end
  endtask

  task automatic apply_reset(int cycles, bit first_cycle);
    @(posedge clk);
    rst <= 1'b1;
    command_queue.delete();
    first_cycle_ops = first_cycle;
    if (first_cycle) begin
      random_command();
    end
    repeat (cycles) @(posedge clk);
    rst <= 1'b0;
  endtask

  // ---- Phases ---------------------------------------------------------------
  task automatic phase_init();
    int start;
    phase = "init";
    apply_reset(3, 1'b1);
    start = cycle;
    while (!init_done) begin
      @(posedge clk);
    end
    $display("INFO tb_cfx_login_table: init_done %0d cycles after reset", cycle - start);
    if (cycle - start > INIT_LIMIT) begin
      $display("FAIL tb_cfx_login_table: initialisation took %0d cycles", cycle - start);
      errors++;
    end
    first_cycle_ops = 0;
    quiesce();
  endtask

  task automatic phase_errors();
    int slot_a = $urandom_range(LOGINS - 1);
    int slot_b = (slot_a + 1) % LOGINS;
    logic [23:0] s_id_a = fresh_s_id();
    logic [23:0] s_id_b = fresh_s_id();
    phase = "errors";
    ops_enabled = 1'b1;
    set_traffic(50, 70, 70, 70, 30, 20);
    remove_all();
    run_command(`CFX_LOGIN_OP_STAGE, slot_a, 0, random_param(), `CFX_LOGIN_ERR_NOT_VALID);
    run_command(`CFX_LOGIN_OP_RELOGIN, slot_a, 0, 0, `CFX_LOGIN_ERR_NOT_VALID);
    run_command(`CFX_LOGIN_OP_REMOVE, slot_a, 0, 0, `CFX_LOGIN_ERR_NOT_VALID);
    run_command(`CFX_LOGIN_OP_INSTALL, slot_a, s_id_a, random_param(), `CFX_LOGIN_ERR_NONE);
    run_command(`CFX_LOGIN_OP_INSTALL, slot_a, s_id_b, random_param(), `CFX_LOGIN_ERR_SLOT);
    run_command(`CFX_LOGIN_OP_INSTALL, slot_b, s_id_a, random_param(), `CFX_LOGIN_ERR_DUPLICATE);
    run_command(`CFX_LOGIN_OP_INSTALL, slot_a, s_id_a, random_param(), `CFX_LOGIN_ERR_SLOT);
    if (LOGINS < 512) begin
      run_command(`CFX_LOGIN_OP_INSTALL, LOGINS + $urandom_range(511 - LOGINS), s_id_b,
                  random_param(), `CFX_LOGIN_ERR_SLOT);
      run_command(`CFX_LOGIN_OP_STAGE, LOGINS, 0, random_param(), `CFX_LOGIN_ERR_NOT_VALID);
      run_command(`CFX_LOGIN_OP_RELOGIN, 511, 0, 0, `CFX_LOGIN_ERR_NOT_VALID);
      run_command(`CFX_LOGIN_OP_REMOVE, LOGINS + 1, 0, 0, `CFX_LOGIN_ERR_NOT_VALID);
    end
    run_command(`CFX_LOGIN_OP_INSTALL, slot_b, s_id_b, random_param(), `CFX_LOGIN_ERR_NONE);

    // Stage, re-login without and with staged parameters, remove, reinstall
    run_command(`CFX_LOGIN_OP_RELOGIN, slot_a, 0, 0, `CFX_LOGIN_ERR_NONE);
    run_command(`CFX_LOGIN_OP_STAGE, slot_a, 0, random_param(), `CFX_LOGIN_ERR_NONE);
    run_command(`CFX_LOGIN_OP_STAGE, slot_a, 0, random_param(), `CFX_LOGIN_ERR_NONE);
    run_command(`CFX_LOGIN_OP_RELOGIN, slot_a, 0, 0, `CFX_LOGIN_ERR_NONE);
    run_command(`CFX_LOGIN_OP_RELOGIN, slot_a, 0, 0, `CFX_LOGIN_ERR_NONE);
    run_command(`CFX_LOGIN_OP_REMOVE, slot_a, 0, 0, `CFX_LOGIN_ERR_NONE);
    run_command(`CFX_LOGIN_OP_REMOVE, slot_a, 0, 0, `CFX_LOGIN_ERR_NOT_VALID);
    run_command(`CFX_LOGIN_OP_INSTALL, slot_b, s_id_a, random_param(), `CFX_LOGIN_ERR_SLOT);
    run_command(`CFX_LOGIN_OP_INSTALL, slot_a, s_id_b, random_param(), `CFX_LOGIN_ERR_DUPLICATE);
    run_command(`CFX_LOGIN_OP_INSTALL, slot_a, s_id_a, random_param(), `CFX_LOGIN_ERR_NONE);
    quiesce();
  endtask

  // Fills one set and the CAM with colliding S_IDs, then frees ways and
  // entries and refills them.
  task automatic phase_full();
    int target = $urandom_range(SETS - 1);
    int slots[$];
    logic [23:0] ids[$];
    phase = "set and CAM full";
    ops_enabled = 1'b1;
    set_traffic(60, 80, 80, 80, 20, 10);
    remove_all();
    for (int slot = 0; slot < LOGINS && slots.size() < WAYS + CAM_ENTRIES + 2; slot++) begin
      if (!slot_valid[slot]) begin
        slots.push_back(slot);
      end
    end
    for (int i = 0; i < WAYS + CAM_ENTRIES + 2; i++) begin
      ids.push_back(s_id_in_set(target));
    end
    for (int i = 0; i < WAYS + CAM_ENTRIES; i++) begin
      run_command(`CFX_LOGIN_OP_INSTALL, slots[i], ids[i], random_param(), `CFX_LOGIN_ERR_NONE);
    end
    run_command(`CFX_LOGIN_OP_INSTALL, slots[WAYS+CAM_ENTRIES], ids[WAYS+CAM_ENTRIES],
                random_param(), `CFX_LOGIN_ERR_FULL);
    run_command(`CFX_LOGIN_OP_INSTALL, slots[WAYS+CAM_ENTRIES], ids[WAYS+2], random_param(),
                `CFX_LOGIN_ERR_DUPLICATE);
    run_command(`CFX_LOGIN_OP_INSTALL, slots[WAYS+CAM_ENTRIES], ids[2], random_param(),
                `CFX_LOGIN_ERR_DUPLICATE);
    repeat (200) @(posedge clk);

    // A way of the set freed, then a CAM entry
    run_command(`CFX_LOGIN_OP_REMOVE, slots[1], 0, 0, `CFX_LOGIN_ERR_NONE);
    run_command(`CFX_LOGIN_OP_INSTALL, slots[WAYS+CAM_ENTRIES], ids[WAYS+CAM_ENTRIES],
                random_param(), `CFX_LOGIN_ERR_NONE);
    run_command(`CFX_LOGIN_OP_INSTALL, slots[1], ids[1], random_param(), `CFX_LOGIN_ERR_FULL);
    run_command(`CFX_LOGIN_OP_REMOVE, slots[WAYS+1], 0, 0, `CFX_LOGIN_ERR_NONE);
    run_command(`CFX_LOGIN_OP_INSTALL, slots[WAYS+1], ids[WAYS+CAM_ENTRIES+1], random_param(),
                `CFX_LOGIN_ERR_NONE);
    run_command(`CFX_LOGIN_OP_INSTALL, slots[1], ids[1], random_param(), `CFX_LOGIN_ERR_FULL);
    repeat (200) @(posedge clk);

    // Everything of the set goes again
    for (int i = 0; i < WAYS + CAM_ENTRIES; i++) begin
      if (slot_valid[slots[i]] && set_of(slot_s_id[slots[i]]) == target) begin
        run_command(`CFX_LOGIN_OP_REMOVE, slots[i], 0, 0, `CFX_LOGIN_ERR_NONE);
      end
    end
    quiesce();
  endtask

  task automatic remove_all();
    for (int slot = 0; slot < LOGINS; slot++) begin
      if (slot_valid[slot]) begin
        run_command(`CFX_LOGIN_OP_REMOVE, slot, 0, 0, `CFX_LOGIN_ERR_NONE);
      end
    end
  endtask

  // With the CAM full, every set must still take four S_IDs, which also
  // shows that initialisation cleared every set.
  task automatic phase_sets();
    int target = $urandom_range(SETS - 1);
    phase = "every set";
    ops_enabled = 1'b1;
    set_traffic(50, 80, 80, 80, 20, 10);
    remove_all();
    for (int slot = 0; slot < WAYS + CAM_ENTRIES; slot++) begin
      run_command(`CFX_LOGIN_OP_INSTALL, slot, s_id_in_set(target), random_param(),
                  `CFX_LOGIN_ERR_NONE);
    end
    for (int set = 0; set < SETS; set++) begin
      if (set == target) begin
        continue;
      end
      for (int way = 0; way < WAYS; way++) begin
        run_command(`CFX_LOGIN_OP_INSTALL, WAYS + CAM_ENTRIES + way, s_id_in_set(set),
                    random_param(), `CFX_LOGIN_ERR_NONE);
      end
      for (int way = 0; way < WAYS; way++) begin
        run_command(`CFX_LOGIN_OP_REMOVE, WAYS + CAM_ENTRIES + way, 0, 0, `CFX_LOGIN_ERR_NONE);
      end
    end
    quiesce();
  endtask

  task automatic random_command();
    int slot = $urandom_range(LOGINS - 1);
    case ($urandom_range(
        9
    ))
      0, 1, 2, 3: begin
        logic [23:0] s_id = ($urandom_range(
            4
        ) == 0) ? slot_s_id[$urandom_range(
            LOGINS-1
        )] : ($urandom_range(
            1
        ) != 0) ? s_id_in_set(
            $urandom_range(3)
        ) : fresh_s_id();
        command(`CFX_LOGIN_OP_INSTALL, ($urandom_range(20) == 0) ? $urandom_range(511) : slot, s_id,
                random_param());
      end
      4, 5: command(`CFX_LOGIN_OP_STAGE, slot, 24'($urandom()), random_param());
      6: command(`CFX_LOGIN_OP_RELOGIN, slot, 24'($urandom()), random_param());
      default: command(`CFX_LOGIN_OP_REMOVE, slot, 24'($urandom()), random_param());
    endcase
  endtask

  task automatic phase_random(int commands);
    phase = "random";
    ops_enabled = 1'b1;
    for (int i = 0; i < commands; i++) begin
      if (i % 50 == 0) begin
        set_traffic($urandom_range(100, 10), $urandom_range(100, 30), $urandom_range(100, 30),
                    $urandom_range(100, 20), $urandom_range(50), $urandom_range(60));
        command_gap = $urandom_range(20);
        pass_delay_max = $urandom_range(400, 1);
        early_commands = 1'($urandom_range(1));
      end
      random_command();
      while (command_queue.size() > 2) begin
        @(posedge clk);
      end
    end
    wait_commands();
    quiesce();
  endtask

  // Every cycle offers a record that needs a lookup, so commands rely on the
  // starvation guard.
  task automatic phase_full_traffic();
    int  sent_before;
    int  start;
    int  accepted_before;
    real rate;
    phase = "commands under full lookup traffic";
    ops_enabled = 1'b1;
    set_traffic(100, 100, 80, 100, 0, 0);
    command_gap = 0;
    command_latency_max = 0;
    pass_delay_max = 2;
    early_commands = 1'b1;
    repeat (20) @(posedge clk);
    sent_before = records_sent;
    accepted_before = commands_accepted;
    start = cycle;
    for (int i = 0; i < 200; i++) begin
      random_command();
      while (command_queue.size() > 1) begin
        @(posedge clk);
      end
    end
    wait_commands();
    rate = real'(records_sent - sent_before) / real'(cycle - start);
    $display(
        "RATE tb_cfx_login_table: %0.4f records per cycle with %0d back-to-back commands in %0d cycles, longest command %0d cycles",
        rate, commands_accepted - accepted_before, cycle - start, command_latency_max);
    if (rate < 0.75) begin
      $display("FAIL tb_cfx_login_table: record rate %0.4f under commands", rate);
      errors++;
    end

    // No commands: one record per cycle
    sent_before = records_sent;
    start = cycle;
    repeat (2000) @(posedge clk);
    rate = real'(records_sent - sent_before) / real'(cycle - start);
    $display("RATE tb_cfx_login_table: %0.4f records per cycle without commands", rate);
    if (rate < 0.999) begin
      $display("FAIL tb_cfx_login_table: record rate %0.4f without commands", rate);
      errors++;
    end
    quiesce();
  endtask

  task automatic phase_resets();
    phase = "reset in traffic";
    for (int round = 0; round < 12; round++) begin
      ops_enabled = 1'b1;
      set_traffic($urandom_range(100, 30), 70, 70, $urandom_range(100, 30), 30, 30);
      command_gap = $urandom_range(5);
      for (int i = 0; i < 20; i++) begin
        random_command();
      end
      repeat ($urandom_range(300, 5)) @(posedge clk);
      apply_reset($urandom_range(3, 1), 1'b1);
      while (!init_done) begin
        @(posedge clk);
      end
      first_cycle_ops = 0;
      for (int i = 0; i < 30; i++) begin
        random_command();
      end
      wait_commands();
      quiesce();
    end
  endtask

  // ---- Main -----------------------------------------------------------------
  initial begin
    errors          = 0;
    checks          = 0;
    cycle           = 0;
    last_progress   = 0;
    first_cycle_ops = 0;
    ops_enabled     = 1'b0;
    command_gap     = 0;
    pass_delay_max  = 300;
    early_commands  = 1'b0;
    phase           = "reset";
    set_traffic(0, 0, 0, 100, 0, 0);
    model_reset();
    for (int i = 0; i < LOGINS; i++) begin
      slot_written[i] = 1'b0;
      slot_s_id[i]    = 24'($urandom());
    end
    rst = 1'b1;
    repeat (3) @(posedge clk);

    phase_init();
    phase_sets();
    phase_errors();
    phase_full();
    phase_random(1500);
    phase_full();
    phase_full_traffic();
    phase_resets();
    phase_random(500);

    $display("INFO tb_cfx_login_table: counter updates of an old generation %0d, counts cleared above zero %0d",
             stale_dropped, nonzero_clears);
    if (stale_dropped == 0 || nonzero_clears == 0) begin
      $display("FAIL tb_cfx_login_table: the counters never met an old generation or a login update");
      errors++;
    end
    for (int code = 0; code <= `CFX_LOGIN_ERR_NOT_VALID; code++) begin
      if (errors_by_code[code] == 0) begin
        $display("FAIL tb_cfx_login_table: error code %0d never seen", code);
        errors++;
      end
    end
    $display(
        "INFO tb_cfx_login_table: commands %0d (install %0d stage %0d re-login %0d remove %0d), errors none %0d slot %0d duplicate %0d full %0d not valid %0d",
        commands_accepted, ops_done[0], ops_done[1], ops_done[2], ops_done[3], errors_by_code[0],
        errors_by_code[1], errors_by_code[2], errors_by_code[3], errors_by_code[4]);
    $display(
        "INFO tb_cfx_login_table: records %0d, hits %0d, misses %0d, parameter reads %0d, counter queries %0d, reclaim passes waited %0d",
        records_received, lookups_hit, lookups_missed, params_checked, queries_checked,
        passes_waited);
    if (errors == 0) begin
      $display("PASS tb_cfx_login_table: LOGIN_LOG2 %0d, %0d checks, %0d cycles", LOGIN_LOG2,
               checks, cycle);
    end else begin
      $display("FAIL tb_cfx_login_table: %0d errors", errors);
    end
    $finish;
  end

endmodule

bind cfx_login_table cfx_login_table_checker #(
    .LOGIN_LOG2  (LOGIN_LOG2),
    .CMD_BUNDLE_W(2 + 9 + 24 + 64)
) login_table_checker (
    .clk             (clk),
    .rst             (rst),
    .s_op_valid      (s_op_valid),
    .s_op_ready      (s_op_ready),
    .s_op_data       (s_op_data),
    .m_op_valid      (m_op_valid),
    .m_op_ready      (m_op_ready),
    .m_op_data       (m_op_data),
    .m_op_login      (m_op_login),
    .s_cmd_valid     (s_cmd_valid),
    .s_cmd_ready     (s_cmd_ready),
    .s_cmd_bundle    ({s_cmd_op, s_cmd_slot, s_cmd_s_id, s_cmd_param}),
    .m_cmd_done      (m_cmd_done),
    .m_cmd_error     (m_cmd_error),
    .m_stale_valid   (m_stale_valid),
    .s_pass_done     (s_pass_done),
    .pass_wait       (cmd.state_reg == 4'd8),
    .s_param_rd_valid(s_param_rd_valid),
    .s_param_rd_slot (s_param_rd_slot),
    .s_seq_inc_valid (seq_count.inc_hit),
    .s_seq_inc_slot  (s_seq_inc_slot),
    .s_seq_dec_valid (seq_count.dec_hit),
    .s_seq_dec_slot  (s_seq_dec_slot),
    .seq_counts      (seq_count.count_reg),
    .init_done       (init_done),
    .init_active     (init_active_reg),
    .index_lookup    (index_lookup),
    .compare_lookup  (s2_valid_reg && s2_lookup_reg),
    .cmd_index_read  (cmd_index_read),
    .cmd_index_write (cmd_index_write),
    .cmd_login_read  (cmd_login_read),
    .cmd_login_write (cmd_login_write),
    .cam_write       (cam_write),
    .live_update     (live_update),
    .push            (s3_valid_reg),
    .hit             (s3_valid_reg && s3_lookup_reg && s3_hit_reg),
    .hit_live        (live_valid[s3_slot_reg]),
    .fifo_ready      (fifo_ready),
    .hold            (hold)
);

bind cfx_fifo cfx_fifo_checker #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) fifo_checker (
    .clk    (clk),
    .rst    (rst),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_data (s_data),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_data (m_data),
    .count  (count)
);
