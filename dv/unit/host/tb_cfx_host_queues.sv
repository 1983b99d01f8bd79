// ============================================================================
// tb_cfx_host_queues.sv : command, completion and unsolicited ring test
// ============================================================================
`include "cfx_defs.vh"

// Models update their state and check it within one clocked process, every
// model counts into one error total, and hash inputs are partly unused.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
module tb_cfx_host_queues #(
    parameter int EXCH_LOG2   = 12,
    parameter int MAX_PAYLOAD = 2112
);

  localparam int CYCLES = 80000;
  localparam int WATCHDOG = CYCLES + 40000;

  logic                   clk;
  logic                   rst;
  int                     cycle;
  int                     errors;

  // ---- DUT ports -------------------------------------------------------------------
  logic                   init_done;
  logic                   cfg_cmd_enable;
  logic [           63:0] cfg_cmd_base;
  logic [            3:0] cfg_cmd_size;
  logic [           11:0] cfg_cmd_producer;
  logic [           63:0] cfg_cpl_base;
  logic [            3:0] cfg_cpl_size;
  logic [           14:0] cfg_cpl_consumer;
  logic [            3:0] cfg_uns_size;
  logic [           11:0] cfg_uns_consumer;
  logic [           11:0] cmd_consumer;
  logic [           14:0] cpl_producer;
  logic [           11:0] uns_producer;
  logic                   event_completion;
  logic                   event_unsolicited;
  logic                   event_axi_error;
  logic                   cr_ar_valid;
  logic                   cr_ar_ready;
  logic [           63:0] cr_ar_addr;
  logic [            7:0] cr_ar_len;
  logic                   cr_r_valid;
  logic                   cr_r_ready;
  logic [          255:0] cr_r_data;
  logic [            1:0] cr_r_resp;
  logic                   cr_r_last;
  logic                   cw_aw_valid;
  logic                   cw_aw_ready;
  logic [           63:0] cw_aw_addr;
  logic [            7:0] cw_aw_len;
  logic                   cw_w_valid;
  logic                   cw_w_ready;
  logic [          255:0] cw_w_data;
  logic [           31:0] cw_w_strb;
  logic                   cw_w_last;
  logic                   cw_b_valid;
  logic                   cw_b_ready;
  logic [            1:0] cw_b_resp;
  logic                   load_valid;
  logic                   load_ready;
  logic [           63:0] load_list_addr;
  logic [           15:0] load_count;
  logic [           12:0] load_base;
  logic                   load_done;
  logic                   load_error;
  logic                   host_valid;
  logic                   host_ready;
  logic [            7:0] host_opcode;
  logic [           11:0] host_rx_id;
  logic [           31:0] host_tag;
  logic [`CFX_BUFD_W-1:0] host_bufd;
  logic                   send_valid;
  logic                   send_ready;
  logic [          511:0] send_data;
  logic                   event_valid;
  logic                   event_ready;
  logic [          255:0] event_data;
  logic                   reserve_valid;
  logic                   reserve_ready;
  logic [           12:0] reserve_slot;
  logic                   filled_valid;
  logic                   filled_error;
  logic                   busy;
  logic [            6:0] tx_held_count;

  cfx_host_queues #(
      .EXCH_LOG2  (EXCH_LOG2),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) dut (
      .clk                (clk),
      .rst                (rst),
      .init_done          (init_done),
      .cfg_cmd_enable     (cfg_cmd_enable),
      .cfg_cmd_base       (cfg_cmd_base),
      .cfg_cmd_size       (cfg_cmd_size),
      .cfg_cmd_producer   (cfg_cmd_producer),
      .cfg_cpl_base       (cfg_cpl_base),
      .cfg_cpl_size       (cfg_cpl_size),
      .cfg_cpl_consumer   (cfg_cpl_consumer),
      .cfg_uns_size       (cfg_uns_size),
      .cfg_uns_consumer   (cfg_uns_consumer),
      .cmd_consumer       (cmd_consumer),
      .cpl_producer       (cpl_producer),
      .uns_producer       (uns_producer),
      .tx_held_count      (tx_held_count),
      .event_completion   (event_completion),
      .event_unsolicited  (event_unsolicited),
      .event_axi_error    (event_axi_error),
      .m_cr_ar_valid      (cr_ar_valid),
      .m_cr_ar_ready      (cr_ar_ready),
      .m_cr_ar_addr       (cr_ar_addr),
      .m_cr_ar_len        (cr_ar_len),
      .m_cr_r_valid       (cr_r_valid),
      .m_cr_r_ready       (cr_r_ready),
      .m_cr_r_data        (cr_r_data),
      .m_cr_r_resp        (cr_r_resp),
      .m_cr_r_last        (cr_r_last),
      .m_cw_aw_valid      (cw_aw_valid),
      .m_cw_aw_ready      (cw_aw_ready),
      .m_cw_aw_addr       (cw_aw_addr),
      .m_cw_aw_len        (cw_aw_len),
      .m_cw_w_valid       (cw_w_valid),
      .m_cw_w_ready       (cw_w_ready),
      .m_cw_w_data        (cw_w_data),
      .m_cw_w_strb        (cw_w_strb),
      .m_cw_w_last        (cw_w_last),
      .m_cw_b_valid       (cw_b_valid),
      .m_cw_b_ready       (cw_b_ready),
      .m_cw_b_resp        (cw_b_resp),
      .m_load_valid       (load_valid),
      .m_load_ready       (load_ready),
      .m_load_list_addr   (load_list_addr),
      .m_load_count       (load_count),
      .m_load_base        (load_base),
      .s_load_done        (load_done),
      .s_load_error       (load_error),
      .m_host_valid       (host_valid),
      .m_host_ready       (host_ready),
      .m_host_opcode      (host_opcode),
      .m_host_rx_id       (host_rx_id),
      .m_host_tag         (host_tag),
      .m_host_bufd        (host_bufd),
      .m_send_valid       (send_valid),
      .m_send_ready       (send_ready),
      .m_send_data        (send_data),
      .s_event_valid      (event_valid),
      .s_event_ready      (event_ready),
      .s_event_data       (event_data),
      .s_uns_reserve_valid(reserve_valid),
      .s_uns_reserve_ready(reserve_ready),
      .s_uns_reserve_slot (reserve_slot),
      .s_uns_filled_valid (filled_valid),
      .s_uns_filled_error (filled_error),
      .busy               (busy)
  );

  // ---- Knobs -----------------------------------------------------------------------
  int percent_ready;
  int percent_valid;
  int latency_max;
  int percent_consume;
  int event_percent;
  bit generate_commands;
  bit generate_events;
  bit generate_reserves;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic [31:0] ring_mask(int size, int limit);
    int bits;
    bits = (size < 1) ? 1 : ((size > limit) ? limit : size);
    return (32'd1 << bits) - 1;
  endfunction

  // ---- Host memory -----------------------------------------------------------------
  // 32-byte lines; flagged lines answer with SLVERR.
  logic [255:0] memory    [longint];
  bit           read_fault[longint];
  bit           list_fault[logic     [63:0]];

  function automatic logic [255:0] line(logic [63:0] addr);
    return memory.exists(addr >> 5) ? memory[addr>>5] : '0;
  endfunction

  // ---- Command model ---------------------------------------------------------------
  // Outcome of every command, from the interface specification, with the
  // precedence read error, opcode, RX_ID, range, scatter load. Transmit
  // commands that pass go to the sequencer and have no entry in ring order.
  typedef enum int {
    BY_ENGINE,
    BY_LOAD,
    BY_TRACKER,
    BY_SEQUENCER
  } route_t;

  typedef struct {
    int           number;
    logic [255:0] beat;
    logic [255:0] beat_high;
    route_t       route;
    logic [7:0]   reason;
    bit           resolved;
    logic [255:0] completion;
  } command_t;

  command_t commands        [int];
  int       completion_order[ $];
  int       load_order      [ $];
  int       tracker_order   [ $];
  int       sequencer_order [ $];
  int       next_command;
  int       cmd_producer;
  int       cmd_fetched;
  int       cmd_taken;
  int       commands_done;
  int       command_kinds   [12];

  function automatic logic [255:0] make_command(output route_t route, output logic [7:0] reason,
                                                output int kind);
    logic [255:0] beat;
    logic [7:0] opcode;
    logic [15:0] rx_id;
    logic [31:0] length;
    logic [4:0] shift;
    logic [15:0] first;
    logic [12:0] base;
    logic [15:0] count;
    logic [63:0] list;
    longint room;

    beat = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    kind = $urandom_range(11);
    opcode = `CFX_CMD_POST_BUFFER;
    rx_id = 16'($urandom_range((1 << EXCH_LOG2) - 1));
    shift = 5'($urandom_range(12, 16));
    count = 16'($urandom_range(1, 40));
    first = 16'($urandom_range((1 << shift) - 1));
    base = 13'($urandom_range(8192 - count));
    room = (longint'(count) << shift) - longint'(first);
    length = 32'($urandom_range(0, int'(room)));
    list = {$urandom(), $urandom()} & ~64'h7;
    route = BY_TRACKER;
    reason = 8'd0;

    case (kind)
      0: ;
      1: begin
        // exactly at the limits
        length = 32'(room);
        base   = 13'(8192 - int'(count));
      end
      2: begin
        opcode = ($urandom_range(1) == 0) ? `CFX_CMD_ABORT_EXCHANGE : `CFX_CMD_CLOSE_EXCHANGE;
      end
      3: begin
        // transmit commands at and around their length limits
        opcode = 8'($urandom_range(2, 3));
        route  = BY_SEQUENCER;
        case ($urandom_range(
            5
        ))
          0: length = (opcode == `CFX_CMD_SEND_SEQUENCE) ? 32'd1 : 32'd0;
          1: length = (opcode == `CFX_CMD_SEND_SEQUENCE) ? 32'h00FF_FFFF : 32'(MAX_PAYLOAD);
          2: begin
            length = (opcode == `CFX_CMD_SEND_SEQUENCE) ? 32'd0 : 32'(MAX_PAYLOAD + 1);
            route  = BY_ENGINE;
            reason = `CFX_CMDERR_RANGE;
          end
          3: begin
            length = (opcode == `CFX_CMD_SEND_SEQUENCE) ? 32'h0100_0000 : 32'hFFFF_FFFF;
            route  = BY_ENGINE;
            reason = `CFX_CMDERR_RANGE;
          end
          default: begin
            length = (opcode == `CFX_CMD_SEND_SEQUENCE) ? 32'($urandom_range(1, 100000)) :
                32'($urandom_range(0, MAX_PAYLOAD));
          end
        endcase
      end
      4: begin
        opcode = ($urandom_range(1) == 0) ? 8'h00 : 8'($urandom_range(6, 255));
        route  = BY_ENGINE;
        reason = `CFX_CMDERR_OPCODE;
      end
      5: begin
        // RX_ID comes before the range, and a SEND_FRAME has no RX_ID
        opcode = 8'($urandom_range(1, 5));
        rx_id  = 16'($urandom_range(1 << EXCH_LOG2, 65535));
        route  = BY_ENGINE;
        reason = `CFX_CMDERR_RX_ID;
        if (opcode == `CFX_CMD_SEND_FRAME) begin
          length = 32'($urandom_range(0, MAX_PAYLOAD + 2));
          route  = (length > MAX_PAYLOAD) ? BY_ENGINE : BY_SEQUENCER;
          reason = (length > MAX_PAYLOAD) ? `CFX_CMDERR_RANGE : 8'd0;
        end else if (opcode == `CFX_CMD_SEND_SEQUENCE && $urandom_range(1) == 0) begin
          length = 32'd0;
        end
      end
      6: begin
        shift = ($urandom_range(0, 1) != 0) ? 5'($urandom_range(0, 11)) :
            5'($urandom_range(17, 31));
        first = 16'($urandom_range((1 << shift) - 1));
        route = BY_ENGINE;
        reason = `CFX_CMDERR_RANGE;
      end
      7: begin
        if (shift > 5'd15) shift = 5'd15;
        first  = 16'($urandom_range(1 << shift, 65535));
        route  = BY_ENGINE;
        reason = `CFX_CMDERR_RANGE;
      end
      8: begin
        length = 32'(room + 1 + longint'($urandom_range(3)));
        if ($urandom_range(3) == 0) begin
          length = 32'hFFFF_FFFF;
        end
        route  = BY_ENGINE;
        reason = `CFX_CMDERR_RANGE;
      end
      9: begin
        if ($urandom_range(1) == 0) begin
          count  = 16'($urandom_range(2, 40));
          base   = 13'($urandom_range(8193 - int'(count), 8191));
          room   = (longint'(count) << shift) - longint'(first);
          length = 32'($urandom_range(0, int'(room)));
        end else begin
          count = 16'($urandom_range(8193 - int'(base), 65535));
        end
        route  = BY_ENGINE;
        reason = `CFX_CMDERR_RANGE;
      end
      10: begin
        count  = 16'd0;
        first  = 16'd0;
        length = 32'd0;
        route  = BY_ENGINE;
        reason = `CFX_CMDERR_RANGE;
      end
      default: begin
        list_fault[list] = 1'b1;
        route = BY_LOAD;
        reason = `CFX_CMDERR_READ;
      end
    endcase

    beat[`CFX_CMD_OPCODE]       = opcode;
    beat[`CFX_CMD_RX_ID]        = rx_id;
    beat[`CFX_CMD_LENGTH]       = length;
    beat[`CFX_CMD_PAGE_SHIFT]   = shift;
    beat[`CFX_CMD_FIRST_OFFSET] = first;
    beat[`CFX_CMD_SCATTER_BASE] = base;
    beat[`CFX_CMD_PAGE_COUNT]   = count;
    beat[`CFX_CMD_LIST_ADDR]    = list;
    if (route == BY_TRACKER && opcode == `CFX_CMD_POST_BUFFER && list_fault.exists(list)) begin
      list_fault.delete(list);
    end
    return beat;
  endfunction

  function automatic logic [255:0] engine_error(logic [255:0] beat, logic [7:0] reason);
    logic [255:0] entry;
    entry                      = '0;
    entry[`CFX_CPL_TYPE]       = `CFX_CPL_COMMAND_ERROR;
    entry[`CFX_CPL_REASON]     = reason;
    entry[`CFX_CPL_RX_ID]      = beat[`CFX_CMD_RX_ID];
    entry[`CFX_CPL_CMD_TAG]    = beat[`CFX_CMD_TAG];
    entry[`CFX_CPL_CMD_OPCODE] = beat[`CFX_CMD_OPCODE];
    return entry;
  endfunction

  // Software posts a command in the ring when there is room.
  task automatic post_command();
    command_t command;
    logic [31:0] mask;
    logic [63:0] addr;
    int kind;
    mask = ring_mask(int'(cfg_cmd_size), 12);
    if (((cmd_producer + 1) & mask) == (int'(cmd_consumer) & mask)) begin
      return;
    end
    command.number = next_command++;
    command.beat   = make_command(command.route, command.reason, kind);
    command_kinds[kind]++;
    command.resolved = 1'b0;
    command.beat[`CFX_CMD_TAG] = 32'(command.number);
    addr = cfg_cmd_base + 64'(cmd_producer * 64);
    memory[addr>>5] = command.beat;
    command.beat_high = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    memory[(addr>>5)+1] = command.beat_high;
    read_fault.delete(addr >> 5);
    read_fault.delete((addr >> 5) + 1);
    if ($urandom_range(15) == 0) begin
      read_fault[(addr>>5)+longint'($urandom_range(1))] = 1'b1;
      command.route = BY_ENGINE;
      command.reason = `CFX_CMDERR_READ;
    end
    if (command.route == BY_ENGINE) begin
      command.resolved   = 1'b1;
      command.completion = engine_error(command.beat, command.reason);
    end
    commands[command.number] = command;
    if (command.route == BY_SEQUENCER) begin
      sequencer_order.push_back(command.number);
    end else begin
      completion_order.push_back(command.number);
    end
    if (command.route == BY_LOAD || command.route == BY_TRACKER) begin
      load_order.push_back(command.number);
    end
    cmd_producer = (cmd_producer + 1) & int'(mask);
    cfg_cmd_producer = 12'(cmd_producer);
  endtask

  // ---- Command read responder ------------------------------------------------------
  // A burst holds whole entries, from the next one not yet read, all posted
  // by software and none past the ring end. Each burst is answered after its
  // own latency, in request order, and read faults are given beat by beat.
  typedef struct {
    logic [63:0] addr;
    int          beats;
    int          due;
  } read_t;

  read_t cr_pending[$];
  int    cr_beat;
  bit    ar_held;
  bit    fetch_enabled;
  int    read_faults_seen;
  int    latency_fixed;
  int    bursts_read;
  int    burst_entries_max;

  always @(posedge clk) begin
    if (rst) begin
      cr_ar_ready <= 1'b0;
      cr_r_valid  <= 1'b0;
      cr_pending.delete();
      cr_beat = 0;
      ar_held = 1'b0;
      fetch_enabled = 1'b0;
    end else begin
      if (cr_ar_valid && cr_ar_ready) begin
        read_t read;
        logic [63:0] expected;
        logic [31:0] mask;
        int entries;
        int posted;
        mask = ring_mask(int'(cfg_cmd_size), 12);
        expected = cfg_cmd_base + 64'(cmd_fetched * 64);
        entries = (int'(cr_ar_len) + 1) / 2;
        posted = (cmd_producer - cmd_fetched) & int'(mask);
        if (cr_ar_addr !== expected || cr_ar_len[0] !== 1'b1 || entries > 8 ||
            entries > posted || cmd_fetched + entries > int'(mask) + 1 ||
            int'(cr_ar_addr[11:0]) + 64 * entries > 4096) begin
          $display(
              "FAIL tb_cfx_host_queues: command read %h len %0d, expected entry %0d at %h, %0d posted, ring of %0d",
              cr_ar_addr, cr_ar_len, cmd_fetched, expected, posted, mask + 1);
          errors++;
        end
        cmd_fetched = (cmd_fetched + entries) & int'(mask);
        read.addr = cr_ar_addr;
        read.beats = int'(cr_ar_len) + 1;
        read.due = cycle + ((latency_fixed >= 0) ? latency_fixed : $urandom_range(latency_max));
        cr_pending.push_back(read);
        bursts_read++;
        if (entries > burst_entries_max) begin
          burst_entries_max = entries;
        end
      end

      if (cr_r_valid && cr_r_ready) begin
        if (cr_beat % 2 == 1) begin
          cmd_taken++;
        end
        if (cr_r_last) begin
          void'(cr_pending.pop_front());
          cr_beat = 0;
        end else begin
          cr_beat++;
        end
      end
      if (!cr_r_valid || cr_r_ready) begin
        if (cr_pending.size() != 0 && cr_pending[0].due <= cycle && (latency_fixed >= 0 || chance(
                percent_valid
            ))) begin
          longint index;
          index = longint'((cr_pending[0].addr >> 5) + 64'(cr_beat));
          cr_r_valid <= 1'b1;
          cr_r_data  <= line(cr_pending[0].addr + 64'(cr_beat * 32));
          cr_r_resp  <= read_fault.exists(index) ? 2'b10 : 2'b00;
          cr_r_last  <= cr_beat == cr_pending[0].beats - 1;
          if (read_fault.exists(index)) begin
            read_faults_seen++;
          end
        end else begin
          cr_r_valid <= 1'b0;
        end
      end
      // a read is only started while fetching is enabled
      if (cr_ar_valid && !ar_held && !fetch_enabled) begin
        $display("FAIL tb_cfx_host_queues: command read started while fetch is disabled");
        errors++;
      end
      ar_held = cr_ar_valid && !cr_ar_ready;
      fetch_enabled = cfg_cmd_enable && init_done;
      cr_ar_ready <= (latency_fixed >= 0) || chance(percent_ready);
    end
  end

  // ---- Placement engine stand-in: scatter loads ------------------------------------
  int load_countdown;
  int load_current;
  int load_faults;

  always @(posedge clk) begin
    if (rst) begin
      load_ready <= 1'b0;
      load_done  <= 1'b0;
      load_countdown = -1;
    end else begin
      load_done <= 1'b0;
      if (load_valid && load_ready) begin
        logic [255:0] beat;
        if (load_order.size() == 0) begin
          $display("FAIL tb_cfx_host_queues: cycle %0d scatter load with no command expecting one",
                   cycle);
          errors++;
        end else begin
          load_current = load_order[0];
          beat = commands[load_current].beat;
          if (beat[`CFX_CMD_OPCODE] != `CFX_CMD_POST_BUFFER ||
              load_list_addr !== beat[`CFX_CMD_LIST_ADDR] ||
              load_count !== beat[`CFX_CMD_PAGE_COUNT] ||
              load_base !== beat[`CFX_CMD_SCATTER_BASE]) begin
            $display("FAIL tb_cfx_host_queues: scatter load %h/%0d/%0d for command %0d",
                     load_list_addr, load_count, load_base, load_current);
            errors++;
          end
          load_countdown = $urandom_range(latency_max);
        end
      end
      if (load_countdown == 0) begin
        load_done  <= 1'b1;
        load_error <= list_fault.exists(load_list_addr);
        void'(load_order.pop_front());
        if (list_fault.exists(load_list_addr)) begin
          load_faults++;
          commands[load_current].completion =
              engine_error(commands[load_current].beat, `CFX_CMDERR_READ);
          commands[load_current].resolved = 1'b1;
        end else begin
          tracker_order.push_back(load_current);
        end
      end
      if (load_countdown >= 0) begin
        load_countdown--;
      end
      load_ready <= chance(percent_ready);
    end
  end

  // Commands that bypass the load go to the tracker in order with the others.
  always @(posedge clk) begin
    if (!rst) begin
      while (load_order.size() != 0 &&
             commands[load_order[0]].beat[`CFX_CMD_OPCODE] != `CFX_CMD_POST_BUFFER &&
             load_countdown < 0) begin
        tracker_order.push_back(load_order.pop_front());
      end
    end
  end

  // ---- Placement engine stand-in: completion entries -------------------------------
  logic [255:0] event_queue    [$];
  int           sequencer_ops;
  int           send_cycles    [$];
  bit           sequencer_tags [logic [31:0]];
  logic [255:0] expected_events[$];
  int           events_sent;

  // ---- Sequence tracker stand-in ---------------------------------------------------
  typedef struct {
    logic [255:0] entry;
    int           due;
  } reply_t;

  reply_t replies     [$];
  int     tracker_ops;

  always @(posedge clk) begin
    if (rst) begin
      host_ready <= 1'b0;
      replies.delete();
    end else begin
      if (host_valid && host_ready) begin
        logic [255:0] beat;
        logic [`CFX_BUFD_W-1:0] bufd;
        reply_t reply;
        int number;
        if (tracker_order.size() == 0) begin
          $display("FAIL tb_cfx_host_queues: tracker command with none expected");
          errors++;
        end else begin
          number = tracker_order.pop_front();
          beat   = commands[number].beat;
          bufd   = '0;
          if (beat[`CFX_CMD_OPCODE] == `CFX_CMD_POST_BUFFER) begin
            bufd = {
              1'b1,
              beat[`CFX_CMD_LENGTH],
              beat[`CFX_CMD_PAGE_SHIFT],
              beat[`CFX_CMD_FIRST_OFFSET],
              beat[`CFX_CMD_SCATTER_BASE]
            };
          end
          if (host_opcode !== beat[`CFX_CMD_OPCODE] ||
              host_rx_id !== beat[27:16] || host_tag !== beat[`CFX_CMD_TAG] ||
              host_bufd !== bufd) begin
            $display("FAIL tb_cfx_host_queues: tracker command %h/%h/%h/%h, expected command %0d",
                     host_opcode, host_rx_id, host_tag, host_bufd, number);
            errors++;
          end
          reply.entry = {
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom()
          };
          reply.entry[`CFX_CPL_TYPE] = chance(80) ? `CFX_CPL_COMMAND_DONE : `CFX_CPL_COMMAND_ERROR;
          reply.entry[`CFX_CPL_RX_ID] = beat[`CFX_CMD_RX_ID];
          reply.entry[`CFX_CPL_CMD_TAG] = beat[`CFX_CMD_TAG];
          reply.entry[`CFX_CPL_CMD_OPCODE] = beat[`CFX_CMD_OPCODE];
          reply.due = cycle + $urandom_range(latency_max * 2);
          commands[number].completion = reply.entry;
          commands[number].resolved = 1'b1;
          replies.push_back(reply);
          tracker_ops++;
        end
      end
      if (replies.size() != 0 && replies[0].due <= cycle) begin
        event_queue.push_back(replies.pop_front().entry);
      end
      host_ready <= chance(percent_ready);
    end
  end

  // ---- Transmit sequencer stand-in -------------------------------------------------
  // It takes whole entries in ring order, and its own TX_DONE or start
  // refusal comes back later as an engine entry outside ring order.
  always @(posedge clk) begin
    if (rst) begin
      send_ready <= 1'b0;
    end else begin
      if (send_valid && send_ready) begin
        int number;
        logic [255:0] entry;
        if (sequencer_order.size() == 0) begin
          $display("FAIL tb_cfx_host_queues: transmit command with none expected");
          errors++;
        end else begin
          number = sequencer_order.pop_front();
          if (send_data !== {commands[number].beat_high, commands[number].beat}) begin
            $display("FAIL tb_cfx_host_queues: transmit command %h, expected command %0d",
                     send_data, number);
            errors++;
          end
          entry = {
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom()
          };
          entry[`CFX_CPL_TYPE] = chance(50) ? `CFX_CPL_TX_DONE : `CFX_CPL_COMMAND_ERROR;
          entry[`CFX_CPL_CMD_TAG] = commands[number].beat[`CFX_CMD_TAG];
          entry[`CFX_CPL_CMD_OPCODE] = commands[number].beat[`CFX_CMD_OPCODE];
          event_queue.push_back(entry);
          sequencer_tags[entry[`CFX_CPL_CMD_TAG]] = 1'b1;
          commands.delete(number);
          sequencer_ops++;
          send_cycles.push_back(cycle);
        end
      end
      send_ready <= chance(percent_ready);
    end
  end

  // An entry of the sequencer stand-in, which the executor's own errors of
  // transmit commands are not
  function automatic bit transmit_entry(logic [255:0] entry);
    return (entry[`CFX_CPL_CMD_OPCODE] == `CFX_CMD_SEND_SEQUENCE ||
            entry[`CFX_CPL_CMD_OPCODE] == `CFX_CMD_SEND_FRAME) &&
           sequencer_tags.exists(entry[`CFX_CPL_CMD_TAG]);
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      event_valid <= 1'b0;
      event_queue.delete();
    end else begin
      if (event_valid && event_ready) begin
        logic [7:0] kind;
        kind = event_data[`CFX_CPL_TYPE];
        if ((kind != `CFX_CPL_COMMAND_DONE && kind != `CFX_CPL_COMMAND_ERROR) || transmit_entry(
                event_data
            )) begin
          expected_events.push_back(event_data);
        end
        events_sent++;
      end
      if (generate_events && chance(event_percent)) begin
        logic [255:0] entry;
        entry = {
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        };
        entry[`CFX_CPL_TYPE] = 8'($urandom_range(1, 9));
        event_queue.push_back(entry);
      end
      if (!event_valid || event_ready) begin
        if (event_queue.size() != 0 && chance(percent_valid)) begin
          event_valid <= 1'b1;
          event_data  <= event_queue.pop_front();
        end else begin
          event_valid <= 1'b0;
        end
      end
    end
  end

  // ---- Completion write responder --------------------------------------------------
  typedef struct {
    int index;
    int due;
    bit fault;
  } write_t;

  int             aw_queue    [$];
  logic   [255:0] w_queue     [$];
  write_t         b_queue     [$];
  bit             occupied    [int];
  int             b_faults;
  int             responses;
  int             full_stalls;

  always @(posedge clk) begin
    if (rst) begin
      cw_aw_ready <= 1'b0;
      cw_w_ready  <= 1'b0;
      cw_b_valid  <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      occupied.delete();
    end else begin
      logic [31:0] mask;
      mask = ring_mask(int'(cfg_cpl_size), 15);
      if (cw_aw_valid && cw_aw_ready) begin
        int index;
        index = int'((cw_aw_addr - cfg_cpl_base) >> 5);
        if (cw_aw_addr[4:0] != 0 || index < 0 || index > int'(mask) || occupied.exists(index)) begin
          $display("FAIL tb_cfx_host_queues: completion write to %h, entry %0d not free",
                   cw_aw_addr, index);
          errors++;
        end
        occupied[index] = 1'b1;
        aw_queue.push_back(index);
      end
      // data may be taken before its address
      if (cw_w_valid && cw_w_ready) begin
        w_queue.push_back(cw_w_data);
      end
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        write_t write;
        write.index = aw_queue.pop_front();
        write.due = cycle + $urandom_range(latency_max);
        write.fault = chance(2);
        memory[(cfg_cpl_base>>5)+longint'(write.index)] = w_queue.pop_front();
        b_queue.push_back(write);
      end
      if (cw_b_valid && cw_b_ready) begin
        void'(b_queue.pop_front());
        responses++;
      end
      if (!cw_b_valid || cw_b_ready) begin
        if (b_queue.size() != 0 && b_queue[0].due <= cycle && chance(percent_valid)) begin
          cw_b_valid <= 1'b1;
          cw_b_resp  <= b_queue[0].fault ? 2'b10 : 2'b00;
          if (b_queue[0].fault) begin
            b_faults++;
          end
        end else begin
          cw_b_valid <= 1'b0;
        end
      end
      if ((event_valid || dut.error_valid) && dut.writer.ring_full) begin
        full_stalls++;
      end
      cw_aw_ready <= chance(percent_ready);
      cw_w_ready  <= chance(percent_ready);
    end
  end

  // Own error entries are not starved by a busy event stream.
  int error_wait;

  always @(posedge clk) begin
    if (rst || !dut.error_valid || dut.error_ready || dut.writer.ring_full) begin
      error_wait = 0;
    end else begin
      error_wait++;
      if (error_wait == 300) begin
        $display("FAIL tb_cfx_host_queues: cycle %0d command error entry starved", cycle);
        errors++;
      end
    end
  end

  // ---- Software: completion consumer -----------------------------------------------
  int cpl_consumer;
  bit cpl_phase;
  int phase_flips;
  int completions_read;

  function automatic bit same_entry(logic [255:0] got, logic [255:0] expected);
    expected[`CFX_CPL_PHASE] = got[`CFX_CPL_PHASE];
    return got === expected;
  endfunction

  always @(negedge clk) begin
    if (!rst && cpl_consumer != int'(cpl_producer) && chance(percent_consume)) begin
      logic [255:0] entry;
      logic [  7:0] kind;
      logic [ 31:0] mask;
      mask  = ring_mask(int'(cfg_cpl_size), 15);
      entry = line(cfg_cpl_base + 64'(cpl_consumer * 32));
      kind  = entry[`CFX_CPL_TYPE];
      if (entry[`CFX_CPL_PHASE] !== cpl_phase) begin
        $display("FAIL tb_cfx_host_queues: completion %0d phase %0b, expected %0b", cpl_consumer,
                 entry[`CFX_CPL_PHASE], cpl_phase);
        errors++;
      end
      if ((kind == `CFX_CPL_COMMAND_DONE || kind == `CFX_CPL_COMMAND_ERROR) && !transmit_entry(
              entry
          )) begin
        int number;
        if (completion_order.size() == 0) begin
          $display("FAIL tb_cfx_host_queues: command completion with no command open");
          errors++;
        end else begin
          number = completion_order.pop_front();
          if (!commands[number].resolved || !same_entry(entry, commands[number].completion)) begin
            $display("FAIL tb_cfx_host_queues: completion %h for command %0d, expected %h", entry,
                     number, commands[number].completion);
            errors++;
          end
          commands.delete(number);
          commands_done++;
        end
      end else if (expected_events.size() == 0 || !same_entry(entry, expected_events[0])) begin
        $display("FAIL tb_cfx_host_queues: completion %h is not the next engine entry", entry);
        errors++;
      end else begin
        void'(expected_events.pop_front());
      end
      occupied.delete(cpl_consumer);
      completions_read++;
      if (cpl_consumer == int'(mask)) begin
        cpl_phase = !cpl_phase;
        phase_flips++;
      end
      cpl_consumer = (cpl_consumer + 1) & int'(mask);
      cfg_cpl_consumer = 15'(cpl_consumer);
    end
  end

  // ---- Unsolicited ring: tracker reservations, fills and software -----------------
  int uns_reserved;
  int uns_filled;
  int uns_consumer;
  bit uns_phase;
  int fill_pending[$];
  int fills;
  int fill_faults;
  int reserves;
  int ring_full_seen;

  always @(posedge clk) begin
    if (rst) begin
      reserve_valid <= 1'b0;
      filled_valid  <= 1'b0;
      fill_pending.delete();
    end else begin
      logic [31:0] mask;
      bit expected_ready;
      mask = ring_mask(int'(cfg_uns_size), 12);
      expected_ready = ((uns_reserved + 1) & int'(mask)) != uns_consumer;
      if (reserve_ready !== expected_ready) begin
        $display("FAIL tb_cfx_host_queues: reserve ready %0b, reserved %0d consumer %0d size %0d",
                 reserve_ready, uns_reserved, uns_consumer, cfg_uns_size);
        errors++;
      end
      if (reserve_valid && !reserve_ready) begin
        ring_full_seen++;
      end
      if (reserve_valid && reserve_ready) begin
        if (reserve_slot !== {uns_phase, 12'(uns_reserved)}) begin
          $display("FAIL tb_cfx_host_queues: reserved slot %h, expected index %0d phase %0b",
                   reserve_slot, uns_reserved, uns_phase);
          errors++;
        end
        fill_pending.push_back(cycle + $urandom_range(latency_max));
        if (uns_reserved == int'(mask)) begin
          uns_phase = !uns_phase;
        end
        uns_reserved = (uns_reserved + 1) & int'(mask);
        reserves++;
      end
      if (!reserve_valid || reserve_ready) begin
        reserve_valid <= generate_reserves && chance(20);
      end

      if (filled_valid) begin
        uns_filled = (uns_filled + 1) & int'(mask);
        fills++;
        fill_faults += int'(filled_error);
      end
      filled_valid <= 1'b0;
      if (fill_pending.size() != 0 && fill_pending[0] <= cycle && chance(50)) begin
        void'(fill_pending.pop_front());
        filled_valid <= 1'b1;
        filled_error <= chance(3);
      end
    end
  end

  always @(negedge clk) begin
    if (!rst && init_done) begin
      if (int'(uns_producer) != uns_filled) begin
        $display("FAIL tb_cfx_host_queues: UNS_PRODUCER %0d, %0d slots filled", uns_producer,
                 uns_filled);
        errors++;
      end
      if (uns_consumer != uns_filled && chance(percent_consume / 2)) begin
        uns_consumer = (uns_consumer + 1) & int'(ring_mask(int'(cfg_uns_size), 12));
        cfg_uns_consumer = 12'(uns_consumer);
      end
      if (int'(cmd_consumer) != (cmd_taken & int'(ring_mask(int'(cfg_cmd_size), 12)))) begin
        $display("FAIL tb_cfx_host_queues: CMD_CONSUMER %0d after %0d entries read", cmd_consumer,
                 cmd_taken);
        errors++;
      end
    end
  end

  // ---- Interrupt events --------------------------------------------------------------
  int completion_events;
  int unsolicited_events;
  int axi_error_events;

  // A pulse raised just before a reset is still seen at the first reset edge.
  always @(posedge clk) begin
    if (cycle > 2) begin
      completion_events += int'(event_completion);
      unsolicited_events += int'(event_unsolicited);
      axi_error_events += int'(event_axi_error);
    end
  end

  // ---- Software: command producer --------------------------------------------------
  // Now and then a batch is posted with one producer write, so that reads of
  // several entries meet faults, ring ends and 512-byte boundaries.
  always @(negedge clk) begin
    if (!rst && init_done && generate_commands) begin
      if (chance(2)) begin
        repeat ($urandom_range(2, 24)) post_command();
      end else if (chance(10)) begin
        post_command();
      end
    end
  end

  // ---- Transmit commands held -------------------------------------------------------
  // The count of commands held by the transmit sequencer narrows the read
  // ahead. It wanders over its whole range, except in the intake rate test.
  initial tx_held_count = 7'd0;

  always @(negedge clk) begin
    if (!$test$plusargs("rate") && chance(1)) begin
      tx_held_count = chance(25) ? 7'($urandom_range(48, 80)) : 7'($urandom_range(0, 47));
    end
  end

  // ---- Clock, reset and watchdog ---------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_cfx_host_queues: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Reset, then program the rings as software does after reset
  int resets;
  int full_rings_checked;

  task automatic reset_block(int cycles);
    int sizes[6];
    @(negedge clk);
    rst = 1'b1;
    repeat (cycles) @(negedge clk);
    // Small rings wrap often; one configuration in three uses large ones.
    sizes = '{0, 1, 2, 3, 4, 2};
    cfg_cmd_size = 4'(sizes[$urandom_range(5)]);
    cfg_cpl_size = 4'(sizes[$urandom_range(5)]);
    cfg_uns_size = 4'(sizes[$urandom_range(5)]);
    if (resets % 3 == 2) begin
      cfg_cmd_size = 4'($urandom_range(12, 15));
      cfg_cpl_size = 4'($urandom_range(13, 15));
      cfg_uns_size = 4'($urandom_range(12, 15));
    end
    cfg_cmd_base = {$urandom(), $urandom()} & ~64'h3F;
    cfg_cpl_base = {$urandom(), $urandom()} & ~64'h1F;
    cfg_cmd_producer = '0;
    cfg_cpl_consumer = '0;
    cfg_uns_consumer = '0;
    cmd_producer = 0;
    cmd_fetched = 0;
    cmd_taken = 0;
    cpl_consumer = 0;
    cpl_phase = 1'b1;
    uns_reserved = 0;
    uns_filled = 0;
    uns_consumer = 0;
    uns_phase = 1'b1;
    commands.delete();
    completion_order.delete();
    load_order.delete();
    tracker_order.delete();
    sequencer_order.delete();
    expected_events.delete();
    resets++;
    rst = 1'b0;
  endtask

  // ---- Intake rate ---------------------------------------------------------------
  // Valid single-frame SEND_SEQUENCE entries with every ready high. The rate
  // is taken over the middle of the run, in cycles per entry handed to the
  // sequencer, with command reads answered after a fixed latency. Software
  // posts the entries at once or one every other cycle.
  localparam int RATE_ENTRIES = 640;
  localparam int RATE_MARGIN = 64;
  localparam real RATE_TARGET = 4.0;

  int rate_latencies[3] = '{0, 16, 128};

  function automatic bit post_send();
    command_t command;
    logic [31:0] mask;
    logic [63:0] addr;
    mask = ring_mask(int'(cfg_cmd_size), 12);
    if (((cmd_producer + 1) & mask) == (int'(cmd_consumer) & mask)) begin
      return 1'b0;
    end
    command.number = next_command++;
    command.beat = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    command.beat[`CFX_CMD_OPCODE] = `CFX_CMD_SEND_SEQUENCE;
    command.beat[`CFX_CMD_RX_ID] = 16'($urandom_range((1 << EXCH_LOG2) - 1));
    command.beat[`CFX_CMD_TAG] = 32'(command.number);
    command.beat[`CFX_CMD_LENGTH] = 32'd128;
    command.beat_high = {
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    };
    command.route = BY_SEQUENCER;
    command.reason = 8'd0;
    command.resolved = 1'b0;
    addr = cfg_cmd_base + 64'(cmd_producer * 64);
    memory[addr>>5] = command.beat;
    memory[(addr>>5)+1] = command.beat_high;
    read_fault.delete(addr >> 5);
    read_fault.delete((addr >> 5) + 1);
    commands[command.number] = command;
    sequencer_order.push_back(command.number);
    cmd_producer = (cmd_producer + 1) & int'(mask);
    cfg_cmd_producer = 12'(cmd_producer);
    return 1'b1;
  endfunction

  task automatic rate_run(int latency, bit trickle, output real cycles_per_entry);
    string posting;
    int posted;
    int guard;
    int first;
    int last;
    posting = trickle ? "one entry posted every other cycle" : "all entries posted at once";
    reset_block(2);
    cfg_cmd_size = 4'd10;
    cfg_cpl_size = 4'd12;
    latency_fixed = latency;
    percent_ready = 100;
    percent_valid = 100;
    percent_consume = 100;
    send_cycles.delete();
    posted = 0;
    guard  = 0;
    while (posted < RATE_ENTRIES && guard < 100000) begin
      if (trickle) begin
        posted += int'(post_send());
        @(negedge clk);
        @(negedge clk);
      end else begin
        while (posted < RATE_ENTRIES && post_send()) begin
          posted++;
        end
        @(negedge clk);
      end
      guard++;
    end
    guard = 0;
    while ((sequencer_order.size() != 0 || completion_order.size() != 0 ||
            event_queue.size() != 0) && guard < 100000) begin
      @(negedge clk);
      guard++;
    end
    repeat (50) @(negedge clk);
    cycles_per_entry = 1.0e9;
    if (send_cycles.size() != RATE_ENTRIES || sequencer_order.size() != 0) begin
      $display("FAIL tb_cfx_host_queues: rate run took %0d of %0d entries", send_cycles.size(),
               RATE_ENTRIES);
      errors++;
    end else begin
      first = send_cycles[RATE_MARGIN];
      last = send_cycles[RATE_ENTRIES-RATE_MARGIN];
      cycles_per_entry = real'(last - first) / real'(RATE_ENTRIES - 2 * RATE_MARGIN);
    end
    $display("RESULT host_queues intake: %0.2f cycles per entry, read latency %0d, %s",
             cycles_per_entry, latency, posting);
    if (cycles_per_entry > RATE_TARGET) begin
      $display(
          "FAIL tb_cfx_host_queues: intake of %0.2f cycles per entry at read latency %0d, target %0.1f",
          cycles_per_entry, latency, RATE_TARGET);
      errors++;
    end
  endtask

  task automatic rate_test();
    real measured;
    generate_commands = 1'b0;
    generate_events = 1'b0;
    generate_reserves = 1'b0;
    init_done = 1'b1;
    foreach (rate_latencies[i]) begin
      rate_run(rate_latencies[i], 1'b0, measured);
      rate_run(rate_latencies[i], 1'b1, measured);
    end
    if (burst_entries_max != 8) begin
      $display("FAIL tb_cfx_host_queues: largest command burst %0d entries", burst_entries_max);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_cfx_host_queues: intake rate, %0d entries in %0d bursts", sequencer_ops,
               bursts_read);
    end else begin
      $display("FAIL tb_cfx_host_queues: %0d errors", errors);
    end
    $finish;
  endtask

  // ---- Sequence --------------------------------------------------------------------
  initial begin
    int guard;
    cycle = 0;
    errors = 0;
    next_command = 0;
    resets = 0;
    full_rings_checked = 0;
    commands_done = 0;
    read_faults_seen = 0;
    load_faults = 0;
    events_sent = 0;
    tracker_ops = 0;
    sequencer_ops = 0;
    b_faults = 0;
    responses = 0;
    full_stalls = 0;
    completions_read = 0;
    phase_flips = 0;
    fills = 0;
    fill_faults = 0;
    reserves = 0;
    ring_full_seen = 0;
    completion_events = 0;
    unsolicited_events = 0;
    axi_error_events = 0;
    for (int kind = 0; kind < 12; kind++) begin
      command_kinds[kind] = 0;
    end
    percent_ready = 70;
    percent_valid = 80;
    latency_max = 10;
    percent_consume = 60;
    event_percent = 8;
    generate_commands = 1'b1;
    generate_events = 1'b1;
    generate_reserves = 1'b1;
    init_done = 1'b0;
    cfg_cmd_enable = 1'b1;
    rst = 1'b1;
    reset_block(3);
    latency_fixed = -1;
    bursts_read = 0;
    burst_entries_max = 0;
    if ($test$plusargs("rate")) begin
      rate_test();
    end

    // no fetch before initialisation
    repeat (200) @(negedge clk);
    init_done = 1'b1;

    for (int phase = 0; phase < 12; phase++) begin
      case (phase % 4)
        0: begin
          percent_ready = 70;
          percent_valid = 80;
          latency_max = 10;
          percent_consume = 60;
        end
        1: begin
          // software stops reading completions, so the ring fills
          percent_ready = 90;
          percent_valid = 90;
          latency_max = 3;
          percent_consume = 0;
        end
        2: begin
          percent_ready = 20;
          percent_valid = 30;
          latency_max = 40;
          percent_consume = 90;
        end
        default: begin
          percent_ready = 100;
          percent_valid = 100;
          latency_max = 0;
          percent_consume = 100;
        end
      endcase
      event_percent = (phase == 7) ? 100 : 8;
      repeat ($urandom_range(2500, 5000)) @(negedge clk);
      if (phase % 4 == 1) begin
        // with nothing consumed the ring holds exactly one entry less than its size
        logic [31:0] mask;
        mask = ring_mask(int'(cfg_cpl_size), 15);
        if (((int'(cpl_producer) - cpl_consumer) & int'(mask)) != int'(mask) && mask < 1000) begin
          $display("FAIL tb_cfx_host_queues: full ring holds %0d of %0d entries",
                   (int'(cpl_producer) - cpl_consumer) & int'(mask), mask + 1);
          errors++;
        end
        full_rings_checked++;
      end
      if (phase == 5) begin
        // fetch stops with the enable and goes on from where it was
        cfg_cmd_enable = 1'b0;
        repeat (500) @(negedge clk);
        cfg_cmd_enable = 1'b1;
      end
      if (phase % 3 == 2) begin
        reset_block($urandom_range(1, 4));
      end
    end

    // drain
    generate_commands = 1'b0;
    generate_events = 1'b0;
    generate_reserves = 1'b0;
    percent_consume = 80;
    percent_ready = 80;
    percent_valid = 80;
    latency_max = 10;
    guard = 0;
    while ((completion_order.size() != 0 || expected_events.size() != 0 ||
            event_queue.size() != 0 || replies.size() != 0) && guard < 20000) begin
      @(negedge clk);
      guard++;
    end
    repeat (100) @(negedge clk);

    if (completion_order.size() != 0 || expected_events.size() != 0) begin
      $display("FAIL tb_cfx_host_queues: %0d command and %0d engine completions never written",
               completion_order.size(), expected_events.size());
      errors++;
    end
    if (busy) begin
      $display("FAIL tb_cfx_host_queues: busy after drain");
      errors++;
    end
    if (completion_events != responses || unsolicited_events != fills) begin
      $display(
          "FAIL tb_cfx_host_queues: %0d completion events for %0d writes, %0d unsolicited for %0d fills",
          completion_events, responses, unsolicited_events, fills);
      errors++;
    end
    if (axi_error_events == 0 || axi_error_events > b_faults + read_faults_seen + load_faults +
        fill_faults + 1000) begin
      $display("FAIL tb_cfx_host_queues: %0d AXI error events", axi_error_events);
      errors++;
    end
    for (int kind = 0; kind < 12; kind++) begin
      if (command_kinds[kind] < 20) begin
        $display("FAIL tb_cfx_host_queues: command kind %0d posted %0d times", kind,
                 command_kinds[kind]);
        errors++;
      end
    end
    if (commands_done < 500 || tracker_ops < 150 || sequencer_ops < 30 || full_stalls < 100 ||
        ring_full_seen < 100 || resets < 4 || phase_flips < 50 || burst_entries_max < 8) begin
      $display(
          "FAIL tb_cfx_host_queues: coverage: %0d commands, %0d tracker commands, %0d transmit commands, %0d full stalls, %0d reserve stalls, %0d resets, %0d phase flips, command reads of up to %0d entries",
          commands_done, tracker_ops, sequencer_ops, full_stalls, ring_full_seen, resets,
          phase_flips, burst_entries_max);
      errors++;
    end

    if (errors == 0) begin
      $display(
          "PASS tb_cfx_host_queues: %0d commands, %0d completions, %0d unsolicited slots, %0d resets, %0d command reads of up to %0d entries",
          commands_done, completions_read, fills, resets, bursts_read, burst_entries_max);
    end else begin
      $display("FAIL tb_cfx_host_queues: %0d errors", errors);
    end
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on MULTIDRIVENPROC */
/* verilator lint_on BLKSEQ */

bind cfx_host_queues cfx_host_queues_checker host_queues_checker (
    .clk                (clk),
    .rst                (rst),
    .cfg_cmd_base       (cfg_cmd_base),
    .cfg_cpl_base       (cfg_cpl_base),
    .cfg_cpl_size       (cfg_cpl_size),
    .cfg_cpl_consumer   (cfg_cpl_consumer),
    .m_cr_ar_valid      (m_cr_ar_valid),
    .m_cr_ar_ready      (m_cr_ar_ready),
    .m_cr_ar_addr       (m_cr_ar_addr),
    .m_cr_ar_len        (m_cr_ar_len),
    .m_cr_r_valid       (m_cr_r_valid),
    .m_cr_r_ready       (m_cr_r_ready),
    .m_cw_aw_valid      (m_cw_aw_valid),
    .m_cw_aw_ready      (m_cw_aw_ready),
    .m_cw_aw_addr       (m_cw_aw_addr),
    .m_cw_aw_len        (m_cw_aw_len),
    .m_cw_w_valid       (m_cw_w_valid),
    .m_cw_w_ready       (m_cw_w_ready),
    .m_cw_w_data        (m_cw_w_data),
    .m_cw_w_strb        (m_cw_w_strb),
    .m_cw_w_last        (m_cw_w_last),
    .m_cw_b_valid       (m_cw_b_valid),
    .m_cw_b_ready       (m_cw_b_ready),
    .m_load_valid       (m_load_valid),
    .m_load_ready       (m_load_ready),
    .m_load_list_addr   (m_load_list_addr),
    .m_load_count       (m_load_count),
    .m_load_base        (m_load_base),
    .s_load_done        (s_load_done),
    .m_host_valid       (m_host_valid),
    .m_host_ready       (m_host_ready),
    .m_host_opcode      (m_host_opcode),
    .m_host_rx_id       (m_host_rx_id),
    .m_host_tag         (m_host_tag),
    .m_host_bufd        (m_host_bufd),
    .m_send_valid       (m_send_valid),
    .m_send_ready       (m_send_ready),
    .m_send_data        (m_send_data),
    .s_event_valid      (s_event_valid),
    .s_event_ready      (s_event_ready),
    .s_event_data       (s_event_data),
    .s_uns_reserve_valid(s_uns_reserve_valid),
    .s_uns_reserve_ready(s_uns_reserve_ready),
    .s_uns_reserve_slot (s_uns_reserve_slot),
    .load_waiting       (exec.state_reg == 3'd3),
    .command_done       (writer.command_done),
    .tracker_pending    (exec.pending_reg),
    .busy               (busy)
);

bind cfx_uns_alloc cfx_uns_alloc_checker #(.INDEX_W(INDEX_W)) alloc_checker (.*);

bind cfx_cmd_fetch cfx_cmd_fetch_checker #(.INDEX_W(INDEX_W)) fetch_checker (.*);
