// ============================================================================
// tb_cfx_tx.sv : transmit sequencer test
// ============================================================================
`include "cfx_defs.vh"

// Models update their state and check it within one clocked process, and the
// stimulus tasks share the driver variables with the clocked processes.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
module tb_cfx_tx #(
    parameter int MAX_PAYLOAD = 2112
);

  localparam int SLOTS = 16;
  localparam longint WATCHDOG = 4_000_000;
  localparam int IDLE_BOUND = 40;

  logic clk;
  logic rst;
  longint cycle;
  int errors;

  // ---- DUT ports -----------------------------------------------------------------------
  logic [23:0] cfg_port_id;
  logic s_cmd_valid;
  logic s_cmd_ready;
  logic [511:0] s_cmd_data;
  logic m_start_valid;
  logic m_start_ready;
  logic [3:0] m_start_slot;
  logic [11:0] m_start_rx_id;
  logic [31:0] m_start_tag;
  logic s_started_valid;
  logic [3:0] s_started_slot;
  logic s_started_ok;
  logic [7:0] s_started_seq_id;
  logic [15:0] s_started_seq_cnt;
  logic [15:0] s_started_ox_id;
  logic [23:0] s_started_d_id;
  logic [11:0] s_started_frame_size;
  logic [8:0] s_started_login_slot;
  logic [7:0] s_started_concurrent;
  logic s_stop_valid;
  logic [11:0] s_stop_rx_id;
  logic [7:0] s_stop_seq_id;
  logic m_end_valid;
  logic m_end_ready;
  logic m_end_frame_only;
  logic [15:0] m_end_rx_id;
  logic [31:0] m_end_tag;
  logic [7:0] m_end_opcode;
  logic [7:0] m_end_status;
  logic [3:0] m_end_flags;
  logic [7:0] m_end_seq_id;
  logic [15:0] m_end_first_seq_cnt;
  logic [15:0] m_end_last_seq_cnt;
  logic [31:0] m_end_bytes;
  logic [15:0] m_end_ox_id;
  logic [23:0] m_end_d_id;
  logic [8:0] m_end_login_slot;
  logic m_tr_ar_valid;
  logic m_tr_ar_ready;
  logic [63:0] m_tr_ar_addr;
  logic [7:0] m_tr_ar_len;
  logic m_tr_r_valid;
  logic m_tr_r_ready;
  logic [255:0] m_tr_r_data;
  logic [1:0] m_tr_r_resp;
  logic m_tr_r_last;
  logic m_tx_valid;
  logic m_tx_ready;
  logic m_tx_header;
  logic [7:0] m_tx_r_ctl;
  logic [23:0] m_tx_d_id;
  logic [7:0] m_tx_cs_ctl;
  logic [23:0] m_tx_s_id;
  logic [7:0] m_tx_type;
  logic [23:0] m_tx_f_ctl;
  logic [7:0] m_tx_seq_id;
  logic [7:0] m_tx_df_ctl;
  logic [15:0] m_tx_seq_cnt;
  logic [15:0] m_tx_ox_id;
  logic [15:0] m_tx_rx_id;
  logic [31:0] m_tx_parameter;
  logic [10:0] m_tx_flags;
  logic m_tx_sof_initiate;
  logic [255:0] m_tx_data;
  logic [5:0] m_tx_bytes;
  logic m_tx_last;
  logic tx_frame;
  logic [4:0] tx_active_count;
  logic [5:0] tx_waiting_count;
  logic [5:0] tx_started_count;
  logic [6:0] tx_held_count;
  logic busy;
  logic unit_enable;
  logic unit_clk;

  // The enable the top level gives the unit's clock gate
  assign unit_enable = rst | busy | s_cmd_valid | s_started_valid | s_stop_valid | m_tr_r_valid;

  cfx_clock_gate gate (
      .clk        (clk),
      .enable     (unit_enable),
      .test_enable(1'b0),
      .gated_clk  (unit_clk)
  );

  cfx_tx #(
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) dut (
      .clk                 (unit_clk),
      .rst                 (rst),
      .cfg_port_id         (cfg_port_id),
      .s_cmd_valid         (s_cmd_valid),
      .s_cmd_ready         (s_cmd_ready),
      .s_cmd_data          (s_cmd_data),
      .m_start_valid       (m_start_valid),
      .m_start_ready       (m_start_ready),
      .m_start_slot        (m_start_slot),
      .m_start_rx_id       (m_start_rx_id),
      .m_start_tag         (m_start_tag),
      .s_started_valid     (s_started_valid),
      .s_started_slot      (s_started_slot),
      .s_started_ok        (s_started_ok),
      .s_started_seq_id    (s_started_seq_id),
      .s_started_seq_cnt   (s_started_seq_cnt),
      .s_started_ox_id     (s_started_ox_id),
      .s_started_d_id      (s_started_d_id),
      .s_started_frame_size(s_started_frame_size),
      .s_started_login_slot(s_started_login_slot),
      .s_started_concurrent(s_started_concurrent),
      .s_stop_valid        (s_stop_valid),
      .s_stop_rx_id        (s_stop_rx_id),
      .s_stop_seq_id       (s_stop_seq_id),
      .m_end_valid         (m_end_valid),
      .m_end_ready         (m_end_ready),
      .m_end_frame_only    (m_end_frame_only),
      .m_end_rx_id         (m_end_rx_id),
      .m_end_tag           (m_end_tag),
      .m_end_opcode        (m_end_opcode),
      .m_end_status        (m_end_status),
      .m_end_flags         (m_end_flags),
      .m_end_seq_id        (m_end_seq_id),
      .m_end_first_seq_cnt (m_end_first_seq_cnt),
      .m_end_last_seq_cnt  (m_end_last_seq_cnt),
      .m_end_bytes         (m_end_bytes),
      .m_end_ox_id         (m_end_ox_id),
      .m_end_d_id          (m_end_d_id),
      .m_end_login_slot    (m_end_login_slot),
      .m_tr_ar_valid       (m_tr_ar_valid),
      .m_tr_ar_ready       (m_tr_ar_ready),
      .m_tr_ar_addr        (m_tr_ar_addr),
      .m_tr_ar_len         (m_tr_ar_len),
      .m_tr_r_valid        (m_tr_r_valid),
      .m_tr_r_ready        (m_tr_r_ready),
      .m_tr_r_data         (m_tr_r_data),
      .m_tr_r_resp         (m_tr_r_resp),
      .m_tr_r_last         (m_tr_r_last),
      .m_tx_valid          (m_tx_valid),
      .m_tx_ready          (m_tx_ready),
      .m_tx_header         (m_tx_header),
      .m_tx_r_ctl          (m_tx_r_ctl),
      .m_tx_d_id           (m_tx_d_id),
      .m_tx_cs_ctl         (m_tx_cs_ctl),
      .m_tx_s_id           (m_tx_s_id),
      .m_tx_type           (m_tx_type),
      .m_tx_f_ctl          (m_tx_f_ctl),
      .m_tx_seq_id         (m_tx_seq_id),
      .m_tx_df_ctl         (m_tx_df_ctl),
      .m_tx_seq_cnt        (m_tx_seq_cnt),
      .m_tx_ox_id          (m_tx_ox_id),
      .m_tx_rx_id          (m_tx_rx_id),
      .m_tx_parameter      (m_tx_parameter),
      .m_tx_flags          (m_tx_flags),
      .m_tx_sof_initiate   (m_tx_sof_initiate),
      .m_tx_data           (m_tx_data),
      .m_tx_bytes          (m_tx_bytes),
      .m_tx_last           (m_tx_last),
      .tx_frame            (tx_frame),
      .tx_active_count     (tx_active_count),
      .tx_waiting_count    (tx_waiting_count),
      .tx_started_count    (tx_started_count),
      .tx_held_count       (tx_held_count),
      .busy                (busy)
  );

  // ---- Clock and failures ----------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_cfx_tx: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 30) $display("FAIL tb_cfx_tx: cycle %0d %s", cycle, message);
  endfunction

  // ---- Host memory -------------------------------------------------------------------------
  // Every byte is a hash of its address, and beats listed as bad answer SLVERR.
  bit bad_beat[longint];

  function automatic logic [7:0] memory_byte(longint address);
    logic [63:0] mixed;
    mixed = 64'(address) * 64'h9E37_79B9_7F4A_7C15;
    return mixed[47:40] ^ mixed[15:8];
  endfunction

  // ---- Knobs -------------------------------------------------------------------------------
  int ar_ready_percent;
  int r_gap_percent;
  int latency_min;
  int latency_max;
  int mac_ready_percent;
  int start_ready_percent;
  int end_ready_percent;
  int answer_delay_min;
  bit end_with_refusal;
  longint same_cycle_retires;
  int answer_delay_max;

  // ---- Commands, exchanges and logins ----------------------------------------------------------
  typedef struct {
    int           tag;
    bit           frame_only;
    int           rx_id;
    int           length;
    longint       addr;
    logic [7:0]   r_ctl;
    logic [7:0]   type_code;
    logic [7:0]   df_ctl;
    logic [3:0]   flags;
    logic [31:0]  parameter_base;
    logic [191:0] header;
    // progress
    bit           started;
    bit           refused;
    bit           ended;
    bit           abandoned;
    int           slot;
    logic [7:0]   seq_id;
    logic [15:0]  first_seq_cnt;
    logic [15:0]  ox_id;
    logic [23:0]  d_id;
    int           segment;
    int           login;
    int           frames_seen;
    longint       bytes_seen;
    int           stop_frames;
    int           begun;
    int           stop_begun;
    longint       start_cycle;
    longint       end_cycle;
  } command_t;

  typedef struct {
    logic [15:0]    ox_id;
    logic [23:0]    d_id;
    int             frame_size;
    int             login;
    bit continuous;
    logic [15:0]    next_seq_cnt;
    logic [7:0]     tx_seq_id;
    int             active_tag;
    int             refuse_count;
    int             pending[$];
  } exchange_t;

  command_t commands[int];
  exchange_t exchanges[int];
  int login_limit[int];
  int login_sending[int];
  int next_tag;
  int slot_tag[SLOTS];
  int send_queue[$];
  int frame_order[$];
  longint ends_seen;
  longint frames_seen_total;
  longint starts_seen;
  longint refusals_seen;
  longint read_errors_seen;
  longint stops_seen;

  function automatic void add_exchange(int rx_id, int frame_size, int login, bit continuous,
                                       logic [15:0] seq_cnt);
    exchange_t x;
    x.ox_id = 16'(16'h1000 + rx_id * 7);
    x.d_id = 24'(32'h010000 + login * 256 + 3);
    x.frame_size = frame_size;
    x.login = login;
    x.continuous = continuous;
    x.next_seq_cnt = seq_cnt;
    x.tx_seq_id = 8'(rx_id * 5);
    x.active_tag = -1;
    x.refuse_count = 0;
    x.pending = {};
    exchanges[rx_id] = x;
    if (!login_limit.exists(login)) login_limit[login] = 255;
    if (!login_sending.exists(login)) login_sending[login] = 0;
  endfunction

  function automatic int new_sequence(int rx_id, int length, longint addr, logic [3:0] flags);
    command_t c;
    c = '{default: 0};
    c.tag = next_tag++;
    c.frame_only = 1'b0;
    c.rx_id = rx_id;
    c.length = length;
    c.addr = addr;
    c.r_ctl = 8'h01;
    c.type_code = 8'h08;
    c.df_ctl = 8'(c.tag);
    c.flags = flags;
    c.parameter_base = 32'($urandom);
    c.stop_frames = -1;
    c.slot = -1;
    commands[c.tag] = c;
    exchanges[rx_id].pending.push_back(c.tag);
    send_queue.push_back(c.tag);
    return c.tag;
  endfunction

  function automatic int new_frame(int length, longint addr);
    command_t c;
    c = '{default: 0};
    c.tag = next_tag++;
    c.frame_only = 1'b1;
    c.length = length;
    c.addr = addr;
    c.header = {
      8'h22,
      24'(24'hFFFC00 + c.tag),
      8'h00,
      24'h0A0B0C,  // words 0 and 1 in wire order
      8'h01,
      24'h980003,
      8'(c.tag),
      8'h00,
      16'(16'h8000 + c.tag),
      16'(16'h4000 + c.tag),
      16'hFFFF,
      32'(32'hC0DE_0000 + c.tag)
    };
    c.stop_frames = -1;
    c.slot = -1;
    commands[c.tag] = c;
    send_queue.push_back(c.tag);
    return c.tag;
  endfunction

  function automatic logic [511:0] encode(command_t c);
    logic [511:0] e;
    e = '0;
    e[63:32] = 32'(c.tag);
    e[87:64] = 24'(c.length);
    e[223:160] = 64'(c.addr);
    if (c.frame_only) begin
      e[7:0] = 8'h03;
      // header words little endian from byte 40, word 0 first
      e[351:320] = c.header[191:160];
      e[383:352] = c.header[159:128];
      e[415:384] = c.header[127:96];
      e[447:416] = c.header[95:64];
      e[479:448] = c.header[63:32];
      e[511:480] = c.header[31:0];
    end else begin
      e[7:0] = 8'h02;
      e[31:16] = 16'(c.rx_id);
      e[231:224] = c.r_ctl;
      e[239:232] = c.type_code;
      e[247:240] = c.df_ctl;
      e[255:248] = {4'h0, c.flags};
      e[287:256] = c.parameter_base;
    end
    return e;
  endfunction

  function automatic int segment_of(int frame_size);
    int s;
    s = frame_size & ~3;
    if (s < 256) s = 256;
    if (s > MAX_PAYLOAD) s = MAX_PAYLOAD;
    return s;
  endfunction

  function automatic int total_frames(command_t c);
    if (c.frame_only) return 1;
    return (c.length + c.segment - 1) / c.segment;
  endfunction

  // frame k fails when any 32-byte beat it reads is bad
  function automatic bit frame_fails(command_t c, int k);
    longint first;
    longint last;
    int len;
    if (c.frame_only) begin
      if (c.length == 0) return 1'b0;
      first = c.addr;
      len   = c.length;
    end else begin
      first = c.addr + longint'(k) * c.segment;
      len   = (c.length - k * c.segment < c.segment) ? c.length - k * c.segment : c.segment;
    end
    last = first + longint'(len) - 1;
    for (longint b = first >> 5; b <= last >> 5; b++) begin
      if (bad_beat.exists(b)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int first_failing(command_t c);
    for (int k = 0; k < total_frames(c); k++) begin
      if (frame_fails(c, k)) return k;
    end
    return -1;
  endfunction

  // ---- Command driver ------------------------------------------------------------------------
  int cmd_gap_percent;

  // With ring_reads set, a command is presented only once its ring entry
  // has been read through the read channel that the payload uses, and at
  // most one every four cycles, the pace of the command intake.
  bit ring_reads;
  longint ring_taken_cycle;
  longint ring_taken;
  longint ring_issued;
  longint ring_read;

  // Commands are presented from the negative edge and taken at the positive edge.
  task automatic drive_commands();
    forever begin
      @(negedge clk);
      if (!rst && send_queue.size() > 0 && !s_cmd_valid &&
          (!ring_reads || (ring_read > ring_taken && cycle >= ring_taken_cycle + 4)) &&
          $urandom_range(
              99
          ) >= cmd_gap_percent) begin
        s_cmd_data  = encode(commands[send_queue[0]]);
        s_cmd_valid = 1'b1;
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst && s_cmd_valid && s_cmd_ready) begin
      void'(send_queue.pop_front());
      ring_taken++;
      ring_taken_cycle = cycle;
      #1 s_cmd_valid = 1'b0;
    end
  end

  // ---- AXI read subordinate --------------------------------------------------------------------
  // The channel returns bursts in order, one beat a cycle. With ring_reads
  // set it also carries the command ring reads of the host queues, two beats
  // an entry: up to RING_AHEAD entries read and not yet taken, less the
  // commands the unit holds but never fewer than RING_FLOOR, in bursts of up
  // to eight entries, one burst a cycle. Their beats are not offered to the
  // unit, but they hold the channel as they do at the top level.
  localparam longint RING_AHEAD = 64;
  localparam longint RING_FLOOR = 16;

  function automatic longint ring_limit();
    longint held = longint'(tx_held_count);
    return (held > RING_AHEAD - RING_FLOOR) ? RING_FLOOR : RING_AHEAD - held;
  endfunction

  typedef struct {
    longint addr;
    int     beats;
    longint due;
    int     entries;
  } burst_t;

  burst_t bursts[$];
  int beat_index;
  longint ar_count;
  longint r_beats;
  bit ring_beat;

  always @(posedge clk) begin
    if (rst) begin
      bursts.delete();
      beat_index = 0;
    end else begin
      if (ring_beat) begin
        beat_index++;
        if (beat_index == bursts[0].beats) begin
          ring_read += longint'(bursts[0].entries);
          void'(bursts.pop_front());
          beat_index = 0;
        end
      end
      if (ring_reads && ring_issued < ring_taken + longint'(send_queue.size()) &&
          ring_issued - ring_taken < ring_limit()) begin
        burst_t b;
        longint room;
        room = ring_limit() - (ring_issued - ring_taken);
        b.entries = int'(ring_taken + longint'(send_queue.size()) - ring_issued);
        if (b.entries > 8) b.entries = 8;
        if (longint'(b.entries) > room) b.entries = int'(room);
        b.addr  = -1;
        b.beats = 2 * b.entries;
        b.due   = cycle + longint'($urandom_range(latency_min, latency_max));
        if (bursts.size() > 0 && bursts[$].due > b.due) b.due = bursts[$].due;
        bursts.push_back(b);
        ring_issued += longint'(b.entries);
      end
      if (m_tr_ar_valid && m_tr_ar_ready) begin
        burst_t b;
        b.entries = 0;
        b.addr = longint'(m_tr_ar_addr);
        b.beats = int'(m_tr_ar_len) + 1;
        b.due = cycle + longint'($urandom_range(latency_min, latency_max));
        if (m_tr_ar_addr[4:0] != 0)
          fail($sformatf("read address %h not beat aligned", m_tr_ar_addr));
        if (b.beats > 16) fail($sformatf("read burst of %0d beats", b.beats));
        if ((b.addr & 4095) + b.beats * 32 > 4096)
          fail($sformatf("read burst at %h crosses 4 KB", b.addr));
        if (bursts.size() > 0 && bursts[$].due > b.due) b.due = bursts[$].due;
        bursts.push_back(b);
        ar_count++;
      end
      if (m_tr_r_valid && m_tr_r_ready) begin
        r_beats++;
        beat_index++;
        if (beat_index == bursts[0].beats) begin
          void'(bursts.pop_front());
          beat_index = 0;
        end
      end
      if (!m_tr_r_ready) fail("read data refused");
    end
  end

  always @(negedge clk) begin
    m_tr_ar_ready = !rst && ($urandom_range(99) < ar_ready_percent);
    ring_beat = !rst && bursts.size() > 0 && cycle >= bursts[0].due && bursts[0].entries > 0;
    if (!rst && bursts.size() > 0 && cycle >= bursts[0].due && bursts[0].entries == 0 &&
        ($urandom_range(
            99
        ) >= r_gap_percent)) begin
      longint a;
      a = bursts[0].addr + beat_index * 32;
      m_tr_r_valid = 1'b1;
      for (int i = 0; i < 32; i++) m_tr_r_data[8*i+:8] = memory_byte(a + longint'(i));
      m_tr_r_resp = bad_beat.exists(a >> 5) ? 2'b10 : 2'b00;
      m_tr_r_last = (beat_index == bursts[0].beats - 1);
    end else begin
      m_tr_r_valid = 1'b0;
      m_tr_r_data  = 'x;
      m_tr_r_resp  = 'x;
      m_tr_r_last  = 1'bx;
    end
  end

  // ---- Tracker: start answers -------------------------------------------------------------------
  typedef struct {
    longint due;
    int slot;
    int tag;
    bit ok;
  } answer_t;

  answer_t answers[$];
  bit slot_busy[SLOTS];

  always @(posedge clk) begin
    if (!rst && m_start_valid && m_start_ready) begin
      int tag;
      answer_t a;
      tag = int'(m_start_tag);
      starts_seen++;
      if (!commands.exists(tag)) begin
        fail($sformatf("start for unknown tag %0d", tag));
      end else begin
        command_t c;
        c = commands[tag];
        if (c.frame_only || c.started) fail($sformatf("start for tag %0d again", tag));
        if (int'(m_start_rx_id) != c.rx_id)
          fail($sformatf("start of tag %0d names RX_ID %0d", tag, m_start_rx_id));
        if (exchanges[c.rx_id].pending.size() == 0 || exchanges[c.rx_id].pending[0] != tag) begin
          fail($sformatf("start of tag %0d out of the exchange's command order", tag));
        end
        if (exchanges[c.rx_id].active_tag >= 0) begin
          fail($sformatf(
               "start of tag %0d while tag %0d of its exchange is active",
               tag,
               exchanges[c.rx_id].active_tag
               ));
        end
        if (slot_busy[m_start_slot])
          fail($sformatf("start on slot %0d with its answer outstanding", m_start_slot));
        slot_busy[m_start_slot] = 1'b1;
        c.started = 1'b1;
        c.slot = int'(m_start_slot);
        c.start_cycle = cycle;
        a.due = cycle + longint'($urandom_range(answer_delay_min, answer_delay_max));
        if (answers.size() > 0 && answers[$].due >= a.due) a.due = answers[$].due + 1;
        a.slot = int'(m_start_slot);
        a.tag  = tag;
        a.ok   = (exchanges[c.rx_id].refuse_count == 0);
        if (a.ok) begin
          exchange_t x;
          x = exchanges[c.rx_id];
          x.tx_seq_id = x.tx_seq_id + 1;
          x.active_tag = tag;
          c.seq_id = x.tx_seq_id;
          c.first_seq_cnt = x.continuous ? x.next_seq_cnt : 16'd0;
          c.ox_id = x.ox_id;
          c.d_id = x.d_id;
          c.segment = segment_of(x.frame_size);
          c.login = x.login;
          exchanges[c.rx_id] = x;
        end else begin
          exchanges[c.rx_id].refuse_count--;
          c.refused = 1'b1;
          refusals_seen++;
          void'(exchanges[c.rx_id].pending.pop_front());
        end
        commands[tag] = c;
        answers.push_back(a);
      end
    end
  end

  always @(negedge clk) begin
    m_start_ready = !rst && ($urandom_range(99) < start_ready_percent);
    s_started_valid = 1'b0;
    s_started_slot = 'x;
    s_started_ok = 1'bx;
    if (!rst && answers.size() > 0 && cycle >= answers[0].due) begin
      answer_t  a;
      command_t c;
      a = answers.pop_front();
      c = commands[a.tag];
      s_started_valid = 1'b1;
      s_started_slot = 4'(a.slot);
      s_started_ok = a.ok;
      s_started_seq_id = c.seq_id;
      s_started_seq_cnt = c.first_seq_cnt;
      s_started_ox_id = c.ox_id;
      s_started_d_id = c.d_id;
      s_started_frame_size = 12'(exchanges[c.rx_id].frame_size);
      s_started_login_slot = 9'(exchanges[c.rx_id].login);
      s_started_concurrent = 8'(login_limit[exchanges[c.rx_id].login]);
      slot_busy[a.slot] = 1'b0;
    end
  end

  // A frame that starts in the beat read for the frame before it emits at
  // its first read beat, so it must never meet the flush of the job before.
  always @(posedge clk) begin
    if (!rst && dut.align.flush_reg && dut.align.beat && dut.align.shared_first)
      fail("shared first beat meets the flush of the job before");
  end

  // Started sequences count from the accepted start to the accepted end.
  int started_open;
  int held_open;

  always @(posedge clk) begin
    if (rst) begin
      started_open = 0;
      held_open = 0;
    end else begin
      if (s_started_valid && s_started_ok) started_open++;
      if (m_end_valid && m_end_ready && !m_end_frame_only) started_open--;
      if (s_cmd_valid && s_cmd_ready) held_open++;
      if (m_end_valid && m_end_ready) held_open--;
      if (s_started_valid && !s_started_ok) held_open--;
    end
  end

  always @(negedge clk) begin
    if (!rst && int'(tx_started_count) != started_open)
      fail($sformatf("%0d sequences counted started, expected %0d", tx_started_count, started_open
           ));
    if (!rst && int'(tx_held_count) != held_open)
      fail($sformatf("%0d commands counted held, expected %0d", tx_held_count, held_open));
  end

  // ---- Tracker: stops -------------------------------------------------------------------------
  // A stop names the SEQ_ID of the sequence it stops and acts only on that one.
  task automatic stop_sequence(int rx_id, logic [7:0] seq_id);
    @(negedge clk);
    s_stop_valid  = 1'b1;
    s_stop_rx_id  = 12'(rx_id);
    s_stop_seq_id = seq_id;
    if (exchanges[rx_id].active_tag >= 0) begin
      command_t c;
      c = commands[exchanges[rx_id].active_tag];
      if (c.seq_id == seq_id && c.stop_frames < 0) begin
        c.stop_frames = c.frames_seen;
        c.stop_begun  = c.begun;
      end
      commands[exchanges[rx_id].active_tag] = c;
    end
    stops_seen++;
    @(negedge clk);
    s_stop_valid = 1'b0;
  endtask

  // the stop an ABTS or a close sends now, with the exchange's TX_SEQ_ID
  task automatic stop_exchange(int rx_id);
    stop_sequence(rx_id, exchanges[rx_id].tx_seq_id);
  endtask

  // ---- Tracker: end operations -------------------------------------------------------------------
  // With end_with_refusal set, an end is taken only in a cycle that also
  // carries a refused start answer.
  always @(negedge clk) begin
    #1;
    if (end_with_refusal) m_end_ready = !rst && s_started_valid && !s_started_ok;
    else m_end_ready = !rst && ($urandom_range(99) < end_ready_percent);
  end

  always @(posedge clk) begin
    if (!rst && m_end_valid && m_end_ready && s_started_valid && !s_started_ok)
      same_cycle_retires++;
  end

  always @(posedge clk) begin
    if (!rst && m_end_valid && m_end_ready) begin
      int tag;
      tag = int'(m_end_tag);
      ends_seen++;
      if (!commands.exists(tag)) begin
        fail($sformatf("end for unknown tag %0d", tag));
      end else begin
        check_end(tag);
      end
    end
  end

  task automatic check_end(int tag);
    command_t c;
    int frames;
    int fails_at;
    logic [7:0] status;
    logic [15:0] last;
    c = commands[tag];
    if (c.ended) fail($sformatf("second end for tag %0d", tag));
    if (c.refused) fail($sformatf("end for refused tag %0d", tag));
    if (!c.frame_only && !c.started) fail($sformatf("end for tag %0d before its start", tag));
    frames   = total_frames(c);
    fails_at = first_failing(c);
    if (fails_at >= 0 && c.frames_seen >= fails_at) begin
      status = 8'd1;
      if (c.frames_seen != fails_at)
        fail($sformatf(
             "tag %0d sent %0d frames past a read error at %0d", tag, c.frames_seen, fails_at));
      // A stop sent no later than the failing frame meets its read result. It
      // stops the sequence while the sequence holds its slot, and a retired
      // sequence ends on the read error.
      if (c.stop_frames >= 0 && c.stop_frames <= fails_at && m_end_status == 8'd2) status = 8'd2;
    end else if (c.stop_frames >= 0 && c.frames_seen < frames) begin
      status = 8'd2;
    end else begin
      status = 8'd0;
      if (c.frames_seen != frames)
        fail($sformatf("tag %0d ended after %0d of %0d frames", tag, c.frames_seen, frames));
    end
    // Only the frames already queued for the MAC, two at most, begin after
    // the stop. Headers taken in the cycle the stop is sampled count as later.
    if (c.stop_frames >= 0 && c.begun - c.stop_begun > 2)
      fail($sformatf("tag %0d began %0d frames after its stop", tag, c.begun - c.stop_begun));
    if (status == 8'd1) read_errors_seen++;
    if (m_end_status != status)
      fail($sformatf("tag %0d end status %0d, expected %0d", tag, m_end_status, status));
    if (m_end_frame_only != c.frame_only) fail($sformatf("tag %0d end frame_only", tag));
    if (m_end_opcode != (c.frame_only ? 8'h03 : 8'h02)) fail($sformatf("tag %0d end opcode", tag));
    if (m_end_bytes != 32'(c.bytes_seen))
      fail($sformatf("tag %0d end bytes %0d, sent %0d", tag, m_end_bytes, c.bytes_seen));
    if (c.frame_only) begin
      if (m_end_seq_id != c.header[95:88] || m_end_first_seq_cnt != c.header[79:64] ||
          m_end_last_seq_cnt != c.header[79:64] || m_end_ox_id != c.header[63:48] ||
          m_end_rx_id != c.header[47:32] || m_end_d_id != c.header[183:160]) begin
        fail($sformatf("tag %0d frame end fields", tag));
      end
    end else begin
      last = c.first_seq_cnt + 16'(c.frames_seen) - 16'd1;
      if (m_end_rx_id != 16'(c.rx_id) || m_end_seq_id != c.seq_id ||
          m_end_first_seq_cnt != c.first_seq_cnt || m_end_last_seq_cnt != last ||
          m_end_ox_id != c.ox_id || m_end_d_id != c.d_id || m_end_login_slot != 9'(c.login) ||
          m_end_flags != c.flags) begin
        fail($sformatf(
             "tag %0d end fields: rx %0d seq_id %0d first %0d last %0d (expected %0d) ox %h d %h login %0d flags %h",
             tag,
             m_end_rx_id,
             m_end_seq_id,
             m_end_first_seq_cnt,
             m_end_last_seq_cnt,
             last,
             m_end_ox_id,
             m_end_d_id,
             m_end_login_slot,
             m_end_flags
             ));
      end
      if (exchanges[c.rx_id].active_tag != tag)
        fail($sformatf("tag %0d ends but is not active", tag));
      exchanges[c.rx_id].active_tag = -1;
      void'(exchanges[c.rx_id].pending.pop_front());
      if (exchanges[c.rx_id].continuous) exchanges[c.rx_id].next_seq_cnt = last + 16'd1;
      if (c.frames_seen > 0) login_sending[c.login]--;
    end
    c.ended = 1'b1;
    c.end_cycle = cycle;
    commands[tag] = c;
  endtask

  // ---- MAC sink ------------------------------------------------------------------------------------
  int mac_tag;
  int mac_length;
  int mac_offset;
  int mac_beat;
  bit mac_in_frame;
  longint mac_transfers;
  longint mac_first_cycle;
  longint mac_last_cycle;
  longint header_cycles[$];
  longint header_transfers[$];
  bit mac_hold;
  logic mac_valid_last;
  logic [255:0] mac_data_last;
  logic mac_header_last;

  always @(negedge clk) begin
    m_tx_ready = !rst && !mac_hold && ($urandom_range(99) < mac_ready_percent);
  end

  always @(posedge clk) begin
    if (rst) begin
      mac_in_frame   = 1'b0;
      mac_valid_last = 1'b0;
    end else begin
      if (mac_valid_last && !m_tx_valid) fail("m_tx_valid fell before its transfer");
      if (mac_valid_last && m_tx_valid && (m_tx_data != mac_data_last || m_tx_header != mac_header_last))
        fail("m_tx data changed before its transfer");
      mac_valid_last  = m_tx_valid && !m_tx_ready;
      mac_data_last   = m_tx_data;
      mac_header_last = m_tx_header;
      if (m_tx_valid && m_tx_ready) begin
        mac_transfers++;
        if (m_tx_header) begin
          header_cycles.push_back(cycle);
          header_transfers.push_back(mac_transfers - 1);
        end
        if (mac_first_cycle < 0) mac_first_cycle = cycle;
        mac_last_cycle = cycle;
        if (m_tx_header) mac_header();
        else mac_payload();
      end
    end
  end

  function automatic logic [10:0] decode_flags(logic [23:0] f);
    return {f[1:0], f[5:4], f[3], f[16], f[19], f[20], f[21], f[22], f[23]};
  endfunction

  task automatic mac_header();
    command_t c;
    int tag;
    int k;
    bit last;
    logic [23:0] f_ctl;
    logic [31:0] parameter_value;
    logic [191:0] seen;
    if (mac_in_frame) fail("header transfer inside a frame");
    seen = {
      m_tx_r_ctl,
      m_tx_d_id,
      m_tx_cs_ctl,
      m_tx_s_id,
      m_tx_type,
      m_tx_f_ctl,
      m_tx_seq_id,
      m_tx_df_ctl,
      m_tx_seq_cnt,
      m_tx_ox_id,
      m_tx_rx_id,
      m_tx_parameter
    };
    tag = -1;
    if (m_tx_r_ctl == 8'h22) begin
      tag = int'(m_tx_parameter[15:0]);
      if (!commands.exists(tag) || !commands[tag].frame_only) begin
        fail($sformatf("frame with unknown SEND_FRAME header %h", seen));
        return;
      end
    end else begin
      if (!exchanges.exists(int'(m_tx_rx_id)) || exchanges[int'(m_tx_rx_id)].active_tag < 0) begin
        fail($sformatf("frame for RX_ID %0d with no active sequence", m_tx_rx_id));
        return;
      end
      tag = exchanges[int'(m_tx_rx_id)].active_tag;
    end
    c = commands[tag];
    if (c.ended) fail($sformatf("frame of tag %0d after its end", tag));
    k = c.frames_seen;
    if (k >= total_frames(c)) begin
      fail($sformatf("tag %0d sends frame %0d of %0d", tag, k, total_frames(c)));
      return;
    end
    if (frame_fails(c, k))
      fail($sformatf("tag %0d frame %0d sent although its read failed", tag, k));
    if (c.frame_only) begin
      mac_offset = 0;
      mac_length = c.length;
      f_ctl = {c.header[119:98], 2'(4 - c.length % 4)};
      if (c.length % 4 == 0) f_ctl[1:0] = 2'd0;
      if ({seen[191:120], seen[95:0]} != {c.header[191:120], c.header[95:0]} || m_tx_f_ctl != f_ctl)
        fail($sformatf(
             "tag %0d frame header %h, expected %h with F_CTL %h", tag, seen, c.header, f_ctl));
      if (!m_tx_sof_initiate) fail($sformatf("tag %0d single frame without SOFi", tag));
    end else begin
      mac_offset = k * c.segment;
      mac_length = (c.length - mac_offset < c.segment) ? c.length - mac_offset : c.segment;
      last = (mac_offset + mac_length == c.length);
      f_ctl = 24'h800000;
      f_ctl[21] = c.flags[0];
      f_ctl[20] = last && c.flags[1];
      f_ctl[19] = last;
      f_ctl[16] = last && c.flags[2];
      f_ctl[3] = c.flags[3];
      if (last && (c.length % 4 != 0)) f_ctl[1:0] = 2'(4 - c.length % 4);
      parameter_value = c.flags[3] ? c.parameter_base + 32'(mac_offset) : c.parameter_base;
      if (m_tx_r_ctl != c.r_ctl || m_tx_d_id != c.d_id || m_tx_cs_ctl != 8'h00 ||
          m_tx_s_id != cfg_port_id || m_tx_type != c.type_code || m_tx_f_ctl != f_ctl ||
          m_tx_seq_id != c.seq_id || m_tx_df_ctl != c.df_ctl ||
          m_tx_seq_cnt != 16'(c.first_seq_cnt + 16'(k)) || m_tx_ox_id != c.ox_id ||
          m_tx_rx_id != 16'(c.rx_id) || m_tx_parameter != parameter_value) begin
        fail($sformatf(
             "tag %0d frame %0d header %h: expected F_CTL %h SEQ_CNT %h Parameter %h SEQ_ID %h",
             tag,
             k,
             seen,
             f_ctl,
             16'(c.first_seq_cnt + 16'(k)),
             parameter_value,
             c.seq_id
             ));
      end
      if (m_tx_sof_initiate != (k == 0))
        fail($sformatf("tag %0d frame %0d SOFi %0d", tag, k, m_tx_sof_initiate));
      if (k == 0) begin
        login_sending[c.login]++;
        if (login_sending[c.login] > login_limit[c.login]) begin
          fail($sformatf(
               "login %0d has %0d sequences sending, limit %0d",
               c.login,
               login_sending[c.login],
               login_limit[c.login]
               ));
        end
      end
    end
    if (m_tx_flags != decode_flags(m_tx_f_ctl))
      fail($sformatf("tag %0d flags %h for F_CTL %h", tag, m_tx_flags, m_tx_f_ctl));
    commands[tag].begun++;
    mac_tag  = tag;
    mac_beat = 0;
    frame_order.push_back(c.frame_only ? -1 : c.rx_id);
    if (mac_length == 0) begin
      if (!m_tx_last) fail($sformatf("tag %0d empty frame without last", tag));
      frame_done();
    end else begin
      if (m_tx_last) fail($sformatf("tag %0d header marked last with %0d bytes", tag, mac_length));
      mac_in_frame = 1'b1;
    end
  endtask

  task automatic mac_payload();
    command_t c;
    int padded;
    int beats;
    int valid_bytes;
    longint base;
    logic [7:0] expected;
    if (!mac_in_frame) begin
      fail("payload transfer outside a frame");
      return;
    end
    c = commands[mac_tag];
    padded = (mac_length + 3) & ~3;
    beats = (padded + 31) / 32;
    valid_bytes = (mac_beat == beats - 1) ? padded - 32 * (beats - 1) : 32;
    if (int'(m_tx_bytes) != valid_bytes)
      fail($sformatf(
           "tag %0d beat %0d bytes %0d, expected %0d", mac_tag, mac_beat, m_tx_bytes, valid_bytes));
    if (m_tx_last != (mac_beat == beats - 1))
      fail($sformatf("tag %0d beat %0d last %0d", mac_tag, mac_beat, m_tx_last));
    base = c.addr + longint'(mac_offset);
    for (int i = 0; i < valid_bytes; i++) begin
      int index;
      index = mac_beat * 32 + i;
      expected = (index < mac_length) ? memory_byte(base + longint'(index)) : 8'h00;
      if (m_tx_data[8*i+:8] !== expected) begin
        fail($sformatf(
             "tag %0d offset %0d byte %0d is %h, expected %h",
             mac_tag,
             mac_offset,
             index,
             m_tx_data[8*i+:8],
             expected
             ));
        break;
      end
    end
    mac_beat++;
    if (m_tx_last) begin
      mac_in_frame = 1'b0;
      frame_done();
    end
  endtask

  task automatic frame_done();
    command_t c;
    c = commands[mac_tag];
    c.frames_seen++;
    c.bytes_seen += longint'(mac_length);
    commands[mac_tag] = c;
    frames_seen_total++;
  endtask

  // ---- Reset and bring-up ----------------------------------------------------------------------------
  task automatic clear_models();
    answers.delete();
    send_queue.delete();
    foreach (slot_busy[i]) slot_busy[i] = 1'b0;
    foreach (commands[tag]) begin
      if (!commands[tag].ended && !commands[tag].refused) commands[tag].abandoned = 1'b1;
    end
    foreach (exchanges[rx_id]) begin
      exchanges[rx_id].active_tag = -1;
      exchanges[rx_id].pending.delete();
    end
    foreach (login_sending[login]) login_sending[login] = 0;
    mac_in_frame = 1'b0;
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst = 1'b1;
    s_cmd_valid = 1'b0;
    s_stop_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    clear_models();
    rst = 1'b0;
  endtask

  task automatic defaults();
    ar_ready_percent = 100;
    r_gap_percent = 0;
    latency_min = 1;
    latency_max = 20;
    mac_ready_percent = 100;
    start_ready_percent = 100;
    end_ready_percent = 100;
    answer_delay_min = 1;
    answer_delay_max = 4;
    cmd_gap_percent = 0;
    mac_hold = 1'b0;
    end_with_refusal = 1'b0;
  endtask

  task automatic random_knobs();
    ar_ready_percent = $urandom_range(30, 100);
    r_gap_percent = $urandom_range(0, 30);
    latency_min = $urandom_range(1, 20);
    latency_max = latency_min + $urandom_range(0, 108);
    mac_ready_percent = $urandom_range(30, 100);
    start_ready_percent = $urandom_range(30, 100);
    end_ready_percent = $urandom_range(30, 100);
    answer_delay_min = 1;
    answer_delay_max = $urandom_range(1, 20);
    cmd_gap_percent = $urandom_range(0, 60);
  endtask

  // every command has ended, been refused or been abandoned at a reset
  task automatic wait_done(longint limit = 400000);
    longint start;
    bit open;
    start = cycle;
    forever begin
      @(negedge clk);
      open = (send_queue.size() > 0) || s_cmd_valid;
      foreach (commands[tag]) begin
        if (!commands[tag].ended && !commands[tag].refused && !commands[tag].abandoned) open = 1'b1;
      end
      if (!open) break;
      if (cycle - start > limit) begin
        fail("commands did not complete");
        foreach (commands[tag]) begin
          if (!commands[tag].ended && !commands[tag].refused && !commands[tag].abandoned)
            $display(
                "  open tag %0d rx %0d started %0d frames %0d",
                tag,
                commands[tag].rx_id,
                commands[tag].started,
                commands[tag].frames_seen
            );
        end
        break;
      end
    end
  endtask

  // With nothing held the unit's clock enable drops within a few cycles.
  task automatic check_idle();
    int waited;
    waited = 0;
    while (busy && waited < IDLE_BOUND) begin
      @(negedge clk);
      waited++;
    end
    if (busy) fail("busy stays high with nothing held");
    if (unit_enable) fail("clock enable high with nothing held");
    if (tx_active_count != 0 || tx_waiting_count != 0 || tx_started_count != 0) begin
      fail($sformatf(
           "idle with %0d active, %0d waiting and %0d started",
           tx_active_count,
           tx_waiting_count,
           tx_started_count
           ));
    end
  endtask

  function automatic longint buffer_address(int index, int misalign);
    return 64'h0000_0012_0000_0000 + longint'(index) * 64'h40000 + longint'(misalign);
  endfunction

  // ---- Tests -------------------------------------------------------------------------------------
  // a mix of lengths, alignments and flags, and single frames
  task automatic test_basic();
    for (int x = 0; x < 6; x++) add_exchange(x, 2112, x, 1'(x % 2), 16'(x * 100));
    void'(new_sequence(0, 1, buffer_address(0, 0), 4'b0001));
    void'(new_sequence(1, 100, buffer_address(1, 3), 4'b1010));
    void'(new_sequence(2, 2112, buffer_address(2, 31), 4'b1111));
    void'(new_sequence(3, 5000, buffer_address(3, 17), 4'b1000));
    void'(new_sequence(4, 4224, buffer_address(4, 0), 4'b0100));
    void'(new_sequence(5, 33, buffer_address(5, 4095), 4'b0000));
    void'(new_frame(0, buffer_address(6, 0)));
    void'(new_frame(36, buffer_address(7, 30)));
    void'(new_frame(MAX_PAYLOAD, buffer_address(8, 9)));
    wait_done();
  endtask

  // segment at 256, at the largest size and at sizes that are not a power of two
  task automatic test_segment();
    add_exchange(0, 256, 0, 0, 0);
    add_exchange(1, 2112, 1, 0, 0);
    add_exchange(2, 1000, 2, 0, 0);
    add_exchange(3, 1001, 3, 0, 0);
    add_exchange(4, 100, 4, 0, 0);
    add_exchange(5, 4095, 5, 0, 0);
    for (int x = 0; x < 6; x++) begin
      void'(new_sequence(x, 10000, buffer_address(x, x * 5), 4'b1000));
      void'(new_sequence(x, 256 * 3, buffer_address(x + 8, 0), 4'b1000));
      void'(new_sequence(x, 2113, buffer_address(x + 16, 1), 4'b0000));
    end
    wait_done();
  endtask

  // every length modulo 4 and 32, single frames of 0 to 8 bytes
  task automatic test_fill();
    for (int x = 0; x < 8; x++) add_exchange(x, 256, x, 0, 0);
    for (int n = 1; n <= 70; n++) void'(new_sequence(n % 8, n, buffer_address(n, n % 32), 4'b1000));
    for (int n = 0; n <= 8; n++) void'(new_frame(n, buffer_address(100 + n, 29)));
    for (int n = 253; n <= 260; n++) void'(new_sequence(n % 8, n, buffer_address(n, 2), 4'b0001));
    wait_done();
  endtask

  // continuously increasing SEQ_CNT across the wrap, and normal mode beside it
  task automatic test_seqcnt();
    add_exchange(1, 256, 1, 1, 16'hFFF8);
    add_exchange(2, 256, 2, 0, 0);
    add_exchange(3, 256, 3, 1, 16'hFFFF);
    for (int s = 0; s < 4; s++) begin
      void'(new_sequence(1, 256 * 5 - s, buffer_address(s, s), 4'b1000));
      void'(new_sequence(2, 256 * 3 + s, buffer_address(s + 4, 0), 4'b0000));
      void'(new_sequence(3, 256, buffer_address(s + 8, 7), 4'b1000));
    end
    wait_done();
    if (exchanges[1].next_seq_cnt != 16'(16'hFFF8 + 4 * 5)) begin
      fail($sformatf("continuous SEQ_CNT ends at %h", exchanges[1].next_seq_cnt));
    end
  endtask

  // the longest sequence at the smallest segment: 65,536 frames, so SEQ_CNT
  // ends at FFFFh in normal mode and wraps in continuously increasing mode
  task automatic test_longest();
    add_exchange(0, 256, 0, 0, 0);
    add_exchange(1, 256, 1, 1, 16'h8000);
    void'(new_sequence(0, 32'hFFFFFF, buffer_address(0, 0), 4'b1011));
    void'(new_sequence(1, 32'hFFFFFF, buffer_address(100, 5), 4'b0000));
    void'(new_sequence(1, 300, buffer_address(200, 0), 4'b1000));
    wait_done(2_000_000);
    if (exchanges[1].next_seq_cnt != 16'h8002) begin
      fail($sformatf("continuous SEQ_CNT ends at %h", exchanges[1].next_seq_cnt));
    end
  endtask

  // sixteen exchanges round-robin with a seventeenth waiting, and a second
  // sequence of one exchange waiting behind its first
  task automatic test_order();
    int last_seen[int];
    int between[int];
    int tag17;
    int tag_second;
    int tag_other;
    longint release_cycle;
    for (int x = 0; x < 18; x++) add_exchange(x, 512, x, 0, 0);
    mac_hold = 1'b1;
    for (int x = 0; x < 16; x++) begin
      void'(new_sequence(x, (x == 3) ? 512 * 60 : 512 * 20, buffer_address(x, 0), 4'b1000));
    end
    tag17 = new_sequence(16, 512 * 2, buffer_address(16, 0), 4'b1000);
    tag_second = new_sequence(3, 512 * 2, buffer_address(20, 0), 4'b1000);
    tag_other = new_sequence(17, 100, buffer_address(21, 0), 4'b1000);
    repeat (400) @(negedge clk);
    if (tx_active_count != 16)
      fail($sformatf("%0d sequences active, expected 16", tx_active_count));
    if (tx_waiting_count != 3)
      fail($sformatf("%0d commands waiting, expected 3", tx_waiting_count));
    if (commands[tag17].started || commands[tag_other].started || commands[tag_second].started) begin
      fail("a command started with every slot held");
    end
    frame_order.delete();
    release_cycle = cycle;
    mac_hold = 1'b0;
    wait_done();

    // between two frames of one exchange no other exchange sends twice
    for (int i = 0; i < frame_order.size(); i++) begin
      int x;
      x = frame_order[i];
      if (x < 0 || x >= 16) continue;
      if (i > 16 * 18) break;
      if (last_seen.exists(x)) begin
        between.delete();
        for (int j = last_seen[x] + 1; j < i; j++) begin
          if (frame_order[j] >= 0 && frame_order[j] < 16) begin
            if (between.exists(frame_order[j])) begin
              fail($sformatf(
                   "exchange %0d sent twice between two frames of exchange %0d", frame_order[j], x
                   ));
            end
            between[frame_order[j]] = 1;
          end
        end
      end
      last_seen[x] = i;
    end

    // While the MAC is held no slot can choose all its frames, so none is free.
    if (commands[tag17].start_cycle < release_cycle)
      fail("seventeenth exchange started with every slot held");
    foreach (commands[tag]) begin
      if (commands[tag].rx_id == 3 && tag != tag_second && !commands[tag].frame_only) begin
        if (commands[tag_second].start_cycle < commands[tag].end_cycle) begin
          fail("second sequence of an exchange started before the first ended");
        end
        if (commands[tag_other].start_cycle > commands[tag].end_cycle) begin
          fail("a waiting sequence blocked another exchange's command");
        end
      end
    end
  endtask

  // 32 commands held, the executor stalled, then every one completes
  // Sixteen slots and 32 waiting commands held, the executor stalled, then
  // every one completes. Then 48 sequences in flight, most of them retired
  // with their frames waiting for the MAC, and again 32 waiting commands.
  task automatic test_full();
    int open;
    for (int x = 0; x < 100; x++) add_exchange(x, 256, x, 0, 0);
    mac_hold = 1'b1;
    for (int n = 0; n < 16; n++) void'(new_sequence(n, 256 * 40, buffer_address(n, n), 4'b1000));
    for (int n = 16; n < 56; n++)
      void'(new_sequence(16 + n % 20, 256 * 4, buffer_address(n, n), 4'b1000));
    repeat (600) @(negedge clk);
    if (tx_active_count != 16 || tx_waiting_count != 32) begin
      fail($sformatf("full: %0d active, %0d waiting", tx_active_count, tx_waiting_count));
    end
    if (send_queue.size() != 8 || !s_cmd_valid || s_cmd_ready) begin
      fail($sformatf("full: %0d commands not taken, ready %0d", send_queue.size(), s_cmd_ready));
    end
    mac_hold = 1'b0;
    wait_done();

    mac_hold = 1'b1;
    for (int n = 0; n < 100; n++) void'(new_sequence(n, 128, buffer_address(100 + n, 0), 4'b1000));
    repeat (600) @(negedge clk);
    open = 0;
    foreach (commands[tag]) if (commands[tag].started && !commands[tag].ended) open++;
    if (open != 48 || tx_active_count > 16 || tx_waiting_count != 32) begin
      fail($sformatf(
           "full: %0d sequences in flight, %0d active, %0d waiting",
           open,
           tx_active_count,
           tx_waiting_count
           ));
    end
    if (send_queue.size() != 20 || !s_cmd_valid || s_cmd_ready) begin
      fail($sformatf("full: %0d commands not taken, ready %0d", send_queue.size(), s_cmd_ready));
    end
    mac_hold = 1'b0;
    wait_done();
  endtask

  // four sequences of one login with a limit of two, beside another login
  task automatic test_concurrent();
    for (int x = 0; x < 6; x++) add_exchange(x, 256, (x < 4) ? 7 : 8, 0, 0);
    login_limit[7] = 2;
    login_limit[8] = 1;
    for (int x = 0; x < 6; x++) void'(new_sequence(x, 256 * 8, buffer_address(x, 0), 4'b1000));
    wait_done();
  endtask

  // A retired sequence counts against its login's limit until its end
  // operation, so the next sequence of that login waits for it.
  task automatic test_concurrent_retired();
    for (int x = 0; x < 6; x++) add_exchange(x, 2112, (x < 4) ? 7 : 8, 0, 0);
    login_limit[7] = 1;
    login_limit[8] = 2;
    latency_min = 100;
    latency_max = 128;
    end_ready_percent = 30;
    for (int n = 0; n < 24; n++) void'(new_sequence(n % 6, 128, buffer_address(n, n), 4'b1000));
    wait_done();
  endtask

  // A command that arrives while the sequence before it in its exchange is
  // retired waits for that sequence's end, and other exchanges go on.
  task automatic test_order_retired();
    int tag_a;
    int tag_b;
    int tag_c;
    for (int x = 0; x < 2; x++) add_exchange(x, 256, x, 0, 0);
    mac_hold = 1'b1;
    tag_a = new_sequence(0, 128, buffer_address(0, 0), 4'b1000);
    repeat (100) @(negedge clk);
    if (tx_active_count != 0 || !commands[tag_a].started) fail("first sequence not retired");
    if (tx_started_count != 1)
      fail($sformatf("%0d sequences counted started with one retired", tx_started_count));
    tag_b = new_sequence(0, 128, buffer_address(1, 0), 4'b1000);
    tag_c = new_sequence(1, 128, buffer_address(2, 0), 4'b1000);
    repeat (100) @(negedge clk);
    if (commands[tag_b].started)
      fail("a command started before its exchange's retired sequence ended");
    if (!commands[tag_c].started)
      fail("a command behind a retired sequence blocked another exchange");
    if (tx_waiting_count != 1)
      fail($sformatf("%0d commands waiting, expected 1", tx_waiting_count));
    mac_hold = 1'b0;
    wait_done();
    if (commands[tag_b].start_cycle < commands[tag_a].end_cycle)
      fail("second sequence of an exchange started before the first ended");
  endtask

  // A command read ahead starts only after the older commands that can start.
  // The tracker takes starts slowly, so older commands of other exchanges
  // still wait for the start register when the sequence ahead of the one read
  // ahead ends.
  task automatic test_start_order();
    int others[$];
    int read_ahead;
    int overtaken;
    for (int x = 0; x < 40; x++) add_exchange(x, 2112, x, 0, 0);
    latency_min = 1;
    latency_max = 4;
    start_ready_percent = 15;
    for (int round = 0; round < 4; round++) begin
      others.delete();
      void'(new_sequence(round * 10, 128, buffer_address(next_tag, 0), 4'b1000));
      for (int x = 1; x < 10; x++) begin
        others.push_back(new_sequence(round * 10 + x, 128, buffer_address(next_tag, 0), 4'b1000));
      end
      read_ahead = new_sequence(round * 10, 128, buffer_address(next_tag, 0), 4'b1000);
      wait_done();
      overtaken = 0;
      foreach (others[i]) begin
        if (commands[others[i]].start_cycle > commands[read_ahead].start_cycle) overtaken++;
      end
      if (overtaken != 0)
        fail($sformatf(
             "tag %0d, read ahead, started ahead of %0d older commands that could start",
             read_ahead,
             overtaken
             ));
    end
    if (early_seen == 0) fail("no frame was read ahead");
  endtask

  // Commands read ahead take sequence contexts while older commands wait for
  // the start register. Once the first sequences end, one at a time because
  // the MAC is slow, the commands read ahead may start only after the older
  // commands of other exchanges.
  task automatic test_start_contexts();
    int others[$];
    int read_ahead[$];
    int overtaken;
    for (int x = 0; x < 48; x++) add_exchange(x, 2112, x, 0, 0);
    latency_min = 1;
    latency_max = 4;
    mac_hold = 1'b1;
    for (int x = 0; x < 30; x++) void'(new_sequence(x, 128, buffer_address(next_tag, 0), 4'b1000));
    repeat (400) @(negedge clk);
    if (tx_active_count != 0 || tx_started_count != 30)
      fail($sformatf(
           "%0d started and %0d active, expected 30 retired", tx_started_count, tx_active_count));
    start_ready_percent = 0;
    for (int x = 40; x < 44; x++) begin
      others.push_back(new_sequence(x, 128, buffer_address(next_tag, 0), 4'b1000));
    end
    for (int x = 0; x < 18; x++) begin
      read_ahead.push_back(new_sequence(x, 128, buffer_address(next_tag, 0), 4'b1000));
    end
    repeat (300) @(negedge clk);
    mac_ready_percent = 10;
    start_ready_percent = 100;
    mac_hold = 1'b0;
    wait_done();
    overtaken = 0;
    foreach (read_ahead[k]) begin
      foreach (others[i]) begin
        if (commands[others[i]].start_cycle > commands[read_ahead[k]].start_cycle) overtaken++;
      end
    end
    if (overtaken != 0)
      fail($sformatf("commands read ahead started %0d times ahead of older commands", overtaken));
    if (early_seen == 0) fail("no frame was read ahead");
  endtask

  // read errors in the middle, at the start and on a beat shared by two frames
  task automatic test_error();
    for (int x = 0; x < 6; x++) add_exchange(x, 256, x, 0, 0);
    bad_beat[(buffer_address(0, 0)+256*3+40)>>5] = 1;
    bad_beat[buffer_address(1, 8)>>5] = 1;
    bad_beat[(buffer_address(2, 16)+256*2)>>5] = 1;
    bad_beat[buffer_address(9, 0)>>5] = 1;
    void'(new_sequence(0, 256 * 8, buffer_address(0, 0), 4'b1000));
    void'(new_sequence(1, 256 * 4, buffer_address(1, 8), 4'b1000));
    void'(new_sequence(2, 256 * 5, buffer_address(2, 16), 4'b1000));
    void'(new_sequence(3, 256 * 5, buffer_address(3, 0), 4'b1000));
    void'(new_sequence(0, 256 * 2, buffer_address(4, 0), 4'b1000));
    void'(new_frame(64, buffer_address(9, 0)));
    latency_min = 30;
    latency_max = 128;
    wait_done();
    if (read_errors_seen != 4) fail($sformatf("%0d read error ends, expected 4", read_errors_seen));
  endtask

  // stops while frames go out, before the start answer, and for an idle exchange
  task automatic test_stop();
    int tag_a;
    int tag_b;
    for (int x = 0; x < 5; x++) add_exchange(x, 256, x, 0, 0);
    mac_ready_percent = 60;
    tag_a = new_sequence(0, 256 * 40, buffer_address(0, 0), 4'b1000);
    void'(new_sequence(1, 256 * 40, buffer_address(1, 3), 4'b1000));
    void'(new_sequence(0, 256 * 2, buffer_address(2, 0), 4'b1000));
    while (commands[tag_a].frames_seen < 5) @(negedge clk);
    stop_exchange(0);
    stop_exchange(4);
    answer_delay_min = 20;
    answer_delay_max = 30;
    tag_b = new_sequence(2, 256 * 10, buffer_address(3, 0), 4'b1000);
    while (!commands[tag_b].started) @(negedge clk);
    stop_exchange(2);
    wait_done();
    if (!commands[tag_a].ended || commands[tag_a].frames_seen >= 40)
      fail("stop did not cut the sequence");
    if (commands[tag_b].frames_seen != 0) fail("sequence stopped before its answer sent frames");
  endtask

  // A close that found the sequence active sends its stop, the end of that
  // sequence is taken and the next sequence of the exchange starts before the
  // stop arrives. The late stop names the ended SEQ_ID and must not touch the
  // next sequence, whether it is still waiting for its start answer or sending.
  task automatic test_stop_race();
    int tag_old;
    int tag_new;
    int tag_cut;
    logic [7:0] old_seq_id;
    for (int x = 0; x < 3; x++) add_exchange(x, 256, x, 0, 0);

    // the next sequence waits for its start answer
    answer_delay_min = 20;
    answer_delay_max = 30;
    tag_old = new_sequence(0, 256 * 2, buffer_address(0, 0), 4'b1000);
    tag_new = new_sequence(0, 256 * 12, buffer_address(1, 5), 4'b1000);
    while (!commands[tag_old].ended || !commands[tag_new].started) @(negedge clk);
    old_seq_id = commands[tag_old].seq_id;
    if (old_seq_id == commands[tag_new].seq_id) fail("both sequences carry one SEQ_ID");
    stop_sequence(0, old_seq_id);
    wait_done();
    if (commands[tag_new].frames_seen != 12)
      fail($sformatf("late stop cut a starting sequence: %0d", commands[tag_new].frames_seen));

    // the next sequence sends
    answer_delay_min = 1;
    answer_delay_max = 4;
    mac_ready_percent = 50;
    tag_old = new_sequence(1, 256, buffer_address(2, 0), 4'b1000);
    tag_new = new_sequence(1, 256 * 20, buffer_address(3, 9), 4'b1000);
    while (!commands[tag_old].ended || commands[tag_new].frames_seen < 2) @(negedge clk);
    old_seq_id = commands[tag_old].seq_id;
    stop_sequence(1, old_seq_id);
    wait_done();
    if (commands[tag_new].frames_seen != 20)
      fail($sformatf("late stop cut a sending sequence: %0d", commands[tag_new].frames_seen));

    // a stop with the SEQ_ID of the sequence that sends still cuts it
    tag_cut = new_sequence(2, 256 * 40, buffer_address(4, 0), 4'b1000);
    while (commands[tag_cut].frames_seen < 3) @(negedge clk);
    stop_sequence(2, commands[tag_cut].seq_id);
    wait_done();
    if (commands[tag_cut].frames_seen >= 40) fail("stop with the active SEQ_ID did not cut");
  endtask

  // A stop that finds its sequence retired, every frame chosen and waiting
  // for the MAC, drops the frames that are not yet queued for the MAC.
  task automatic test_stop_retired();
    int tag_a;
    int tag_b;
    for (int x = 0; x < 2; x++) add_exchange(x, 256, x, 0, 0);
    mac_hold = 1'b1;
    tag_a = new_sequence(0, 256 * 3, buffer_address(0, 0), 4'b1010);
    tag_b = new_sequence(1, 100, buffer_address(1, 7), 4'b1000);
    repeat (300) @(negedge clk);
    if (tx_active_count != 0 || !commands[tag_a].started || !commands[tag_b].started ||
        commands[tag_a].ended || commands[tag_b].ended) begin
      fail($sformatf("sequences not retired: %0d active", tx_active_count));
    end
    stop_exchange(0);
    stop_exchange(1);
    repeat (20) @(negedge clk);
    mac_hold = 1'b0;
    wait_done();
    if (commands[tag_a].frames_seen + commands[tag_b].frames_seen > 2)
      fail("a stop of retired sequences let more than the two queued frames go");
    if (commands[tag_a].frames_seen == 3) fail("a stop did not cut a retired sequence");
  endtask

  // A stop swept over the whole sequence: as the start request is taken, in
  // the cycle after the start answer and after each frame, with the MAC
  // ready about a third of the time. With short read latencies the slot
  // chooses every frame and retires long before the last one is sent.
  task automatic test_stop_sweep();
    int lengths[3] = '{8, 16, 40};
    int round;
    round = 0;
    for (int x = 0; x < 3; x++) add_exchange(x, 512, x, 0, 0);
    mac_ready_percent = 30;
    foreach (lengths[f]) begin
      for (int point = -2; point < lengths[f]; point++) begin
        int tag;
        int x;
        x = round % 3;
        latency_min = (round % 2 == 0) ? 4 : 100;
        latency_max = latency_min + 4;
        tag = new_sequence(x, 512 * lengths[f] - round % 5, buffer_address(round, round % 33),
                           4'b1000);
        round++;
        while (!commands[tag].started) @(negedge clk);
        if (point == -1) begin
          @(posedge clk);
          while (!(s_started_valid && int'(s_started_slot) == commands[tag].slot)) @(posedge clk);
        end
        while (commands[tag].frames_seen < point) @(negedge clk);
        stop_exchange(x);
        wait_done();
        if (point + 3 < lengths[f] && commands[tag].frames_seen == lengths[f])
          fail($sformatf("stop after %0d frames let all %0d go", point, lengths[f]));
      end
    end
  endtask

  // refused starts free their slot, and the next command of the exchange goes on
  task automatic test_refuse();
    for (int x = 0; x < 4; x++) add_exchange(x, 512, x, 0, 0);
    exchanges[0].refuse_count = 2;
    exchanges[2].refuse_count = 1;
    for (int n = 0; n < 4; n++) begin
      for (int x = 0; x < 4; x++)
      void'(new_sequence(x, 700 + n, buffer_address(4 * n + x, n), 4'b1000));
    end
    wait_done();
    if (refusals_seen != 3) fail($sformatf("%0d refusals seen, expected 3", refusals_seen));

    // an end and a refused start retire two entries in one cycle
    end_with_refusal = 1'b1;
    exchanges[1].refuse_count = 16;
    void'(new_sequence(0, 100, buffer_address(40, 0), 4'b1000));
    for (int n = 0; n < 16; n++) void'(new_sequence(1, 100, buffer_address(41 + n, 0), 4'b1000));
    void'(new_sequence(0, 100, buffer_address(60, 0), 4'b1000));
    void'(new_sequence(1, 100, buffer_address(61, 0), 4'b1000));
    while (refusals_seen < 19) @(negedge clk);
    repeat (20) @(negedge clk);
    end_with_refusal = 1'b0;
    wait_done();
    if (same_cycle_retires == 0) fail("no end met a refused start in one cycle");
  endtask

  // resets in mid-transmit, each followed by a command in its first cycle
  task automatic test_reset();
    int tag;
    for (int x = 0; x < 8; x++) add_exchange(x, 1024, x, 0, 0);
    for (int round = 0; round < 6; round++) begin
      random_knobs();
      for (int x = 0; x < 8; x++)
      void'(new_sequence(x, 3000 + round, buffer_address(x, round * 3), 4'b1000));
      repeat ($urandom_range(50, 600)) @(negedge clk);
      apply_reset($urandom_range(1, 4));
      // the reset has just been released at this negative edge
      tag = new_sequence(round % 8, 1500, buffer_address(30 + round, 1), 4'b1000);
      s_cmd_data = encode(commands[tag]);
      s_cmd_valid = 1'b1;
      @(posedge clk);
      #1;
      if (send_queue.size() != 0) fail("command in the first cycle after reset not taken");
      defaults();
      wait_done();
      if (!commands[tag].ended) fail("command after reset did not complete");
      check_idle();
    end
  endtask

  // MAC rate with 128-cycle read latency, long frames and 128-byte frames
  task automatic measure_rate(string name, int frame_size, int length, int count, int misalign,
                              int exchange_count = 16, bit required = 1'b1);
    longint transfers;
    real rate;
    defaults();
    latency_min = 128;
    latency_max = 128;
    exchanges.delete();
    for (int x = 0; x < exchange_count; x++) add_exchange(x, frame_size, x, 0, 0);
    mac_hold = 1'b1;
    for (int n = 0; n < count; n++)
      void'(new_sequence(n % exchange_count, length, buffer_address(n, misalign), 4'b1000));
    repeat (200) @(negedge clk);
    mac_first_cycle = -1;
    mac_transfers = 0;
    mac_hold = 1'b0;
    wait_done();
    rate = real'(mac_transfers) / real'(mac_last_cycle - mac_first_cycle + 1);
    $display("RATE %s: %0d transfers in %0d cycles, %.4f transfers per cycle", name, mac_transfers,
             mac_last_cycle - mac_first_cycle + 1, rate);
    if (required && rate < 0.99)
      fail($sformatf("MAC rate %.3f below one transfer per cycle", rate));
  endtask

  // The MAC is held while the buffer fills, so the figure is the rate that
  // reads with 128-cycle latency sustain once frames flow.
  task automatic test_rate();
    measure_rate("2112-byte frames aligned", 2112, 2112 * 60, 2, 0);
    measure_rate("2112-byte frames unaligned", 2112, 2112 * 60, 2, 13);
    measure_rate("256-byte frames aligned", 256, 256 * 200, 16, 0);
    measure_rate("256-byte frames unaligned", 256, 256 * 200, 16, 13);
  endtask

  // Single-frame sequences on 16 exchanges, each with a queue of them, then
  // spread over 64 exchanges. The unaligned figure on 16 exchanges and the
  // sizes whose last buffer row holds one beat are only reported.
  task automatic test_rate_small();
    measure_rate("128-byte sequences on 16 exchanges aligned", 2112, 128, 640, 0, 16);
    measure_rate("128-byte sequences on 16 exchanges unaligned", 2112, 128, 640, 13, 16, 1'b0);
    measure_rate("160-byte sequences on 16 exchanges aligned", 2112, 160, 640, 0, 16, 1'b0);
    measure_rate("200-byte sequences on 16 exchanges aligned", 2112, 200, 640, 0, 16, 1'b0);
    measure_rate("128-byte sequences aligned", 2112, 128, 600, 0, 64);
    measure_rate("128-byte sequences unaligned", 2112, 128, 600, 13, 64);
    measure_rate("256-byte sequences aligned", 2112, 256, 400, 0, 64);
    measure_rate("256-byte sequences unaligned", 2112, 256, 400, 13, 64);
    measure_rate("2112-byte sequences aligned", 2112, 2112, 100, 0, 64);
    measure_rate("2112-byte sequences unaligned", 2112, 2112, 100, 13, 64);
  endtask

  // The MAC is not held, and the rate is taken from the 16th frame to the
  // 16th before the last, as a steady flow without the start and the drain.
  task automatic measure_flow(string name, int frame_size, int length, int count, int misalign,
                              int exchange_count, int answer_delay = 12, int gap = 0);
    real rate;
    int  first;
    int  last;
    defaults();
    latency_min = 128;
    latency_max = 128;
    answer_delay_min = answer_delay;
    answer_delay_max = answer_delay;
    r_gap_percent = gap;
    exchanges.delete();
    for (int x = 0; x < exchange_count; x++) add_exchange(x, frame_size, x, 0, 0);
    header_cycles.delete();
    header_transfers.delete();
    mac_transfers = 0;
    for (int n = 0; n < count; n++)
      void'(new_sequence(n % exchange_count, length, buffer_address(n, misalign), 4'b1000));
    wait_done();
    first = 16;
    last = header_cycles.size() - 16;
    rate = real'(header_transfers[last] - header_transfers[first]) /
        real'(header_cycles[last] - header_cycles[first]);
    $display("RATE %s: %0d transfers in %0d cycles, %.4f transfers per cycle", name,
             header_transfers[last] - header_transfers[first],
             header_cycles[last] - header_cycles[first], rate);
    if (rate < 0.999) fail($sformatf("MAC rate %.4f below one transfer per cycle", rate));
  endtask

  task automatic test_rate_sequences();
    measure_flow("768-byte sequences on 16 exchanges aligned", 256, 768, 96, 0, 16);
    measure_flow("768-byte sequences on 16 exchanges unaligned", 256, 768, 96, 13, 16);
    measure_flow("768-byte sequences on 32 exchanges aligned", 256, 768, 192, 0, 32);
    measure_flow("768-byte sequences on 16 exchanges, answers after 80 cycles", 256, 768, 960, 0,
                 16, 80);
    measure_flow("768-byte sequences on 16 exchanges, read data gaps 8%", 256, 768, 960, 0, 16, 12,
                 8);
  endtask

  // Segments of 256 to 2,112 bytes on 20 exchanges, four per size, each with
  // five sequences of three to five frames queued at once. The MAC is not
  // held, and the rate is taken from the end of the 11th frame to the end of
  // the 10th before the last, so it covers the first frames of the large
  // sizes queued behind the small ones. Each read burst takes latency_low to
  // 128 cycles, served in order.
  task automatic measure_mixed(string name, int misalign, int answer_delay = 4,
                               int latency_low = 128);
    int  sizes [5] = '{256, 512, 1000, 1024, 2112};
    real rate;
    int  first;
    int  last;
    defaults();
    latency_min = latency_low;
    latency_max = 128;
    answer_delay_min = answer_delay;
    answer_delay_max = answer_delay;
    exchanges.delete();
    for (int x = 0; x < 20; x++) add_exchange(x, sizes[x/4], x / 4, 0, 0);
    header_cycles.delete();
    header_transfers.delete();
    mac_transfers = 0;
    for (int n = 0; n < 5; n++) begin
      for (int x = 0; x < 20; x++) begin
        int segment = sizes[x/4];
        int length = $urandom_range(4, 2) * segment + $urandom_range(segment, 128);
        void'(new_sequence(x, length, buffer_address(next_tag, misalign), 4'b1000));
      end
    end
    wait_done();
    first = 11;
    last = header_cycles.size() - 9;
    rate = real'(header_transfers[last] - header_transfers[first]) /
        real'(header_cycles[last] - header_cycles[first]);
    $display("RATE %s: %0d transfers in %0d cycles, %.4f transfers per cycle", name,
             header_transfers[last] - header_transfers[first],
             header_cycles[last] - header_cycles[first], rate);
    if (rate < 0.999) fail($sformatf("%s: MAC rate %.4f below one transfer per cycle", name, rate));
  endtask

  task automatic test_rate_mixed();
    for (int draw = 0; draw < 3; draw++) begin
      measure_mixed($sformatf("mixed segments, draw %0d, aligned", draw), 0);
      measure_mixed($sformatf("mixed segments, draw %0d, offset 13", draw), 13);
    end
    measure_mixed("mixed segments, answers after 80 cycles, aligned", 0, 80);
    measure_mixed("mixed segments, reads at 2 to 128 cycles, aligned", 0, 4, 2);
    measure_mixed("mixed segments, reads at 2 to 128 cycles, offset 13", 13, 4, 2);
  endtask

  // Every command is read from the ring on the payload's read channel and
  // answered four cycles after its start request, as at the top level, and
  // the first RING_AHEAD entries are read before the unit takes any. The
  // rate is taken from the 17th frame to the 17th before the last.
  task automatic measure_ring(string name, int frame_size, int length, int each, int misalign,
                              int exchange_count);
    real rate;
    int  first;
    int  last;
    defaults();
    latency_min = 128;
    latency_max = 128;
    answer_delay_min = 4;
    answer_delay_max = 4;
    exchanges.delete();
    for (int x = 0; x < exchange_count; x++) add_exchange(x, frame_size, x, 0, 0);
    header_cycles.delete();
    header_transfers.delete();
    mac_transfers = 0;
    ring_taken = 0;
    ring_taken_cycle = 0;
    ring_issued = 0;
    ring_read = 0;
    ring_reads = 1'b1;
    for (int n = 0; n < each; n++) begin
      for (int x = 0; x < exchange_count; x++) begin
        void'(new_sequence(x, length, buffer_address(next_tag, misalign), 4'b1000));
      end
    end

    // the host queues read the first entries while software posted them
    ring_issued = (longint'(send_queue.size()) < RING_AHEAD) ? longint'(send_queue.size()) : RING_AHEAD;
    ring_read = ring_issued;
    wait_done();
    ring_reads = 1'b0;
    first = 16;
    last = header_cycles.size() - 17;
    rate = real'(header_transfers[last] - header_transfers[first]) /
        real'(header_cycles[last] - header_cycles[first]);
    $display("RATE %s: %0d transfers in %0d cycles, %.4f transfers per cycle", name,
             header_transfers[last] - header_transfers[first],
             header_cycles[last] - header_cycles[first], rate);
    if (rate < 0.999) fail($sformatf("%s: MAC rate %.4f below one transfer per cycle", name, rate));
  endtask

  // Six three-frame sequences queued on each exchange at once
  task automatic test_rate_ring();
    measure_ring("768-byte sequences from the ring on 16 exchanges aligned", 256, 768, 6, 0, 16);
    measure_ring("768-byte sequences from the ring on 16 exchanges unaligned", 256, 768, 6, 13, 16);
    measure_ring("768-byte sequences from the ring on 32 exchanges aligned", 256, 768, 6, 0, 32);
  endtask

  // Queues of short sequences on a few exchanges, so that the next sequence
  // of an exchange reads its frame ahead, with refused starts, stops, read
  // errors and a login limit of one.
  longint early_seen;
  longint early_dropped;

  always @(posedge clk) begin
    if (!rst && dut.queue.dispatch_early) early_seen++;
    if (!rst && dut.frame.m_drop_valid && dut.contexts.refused_reg[dut.frame.m_drop_context])
      early_dropped++;
  end

  task automatic test_read_ahead(int exchange_count = 6);
    for (int x = 0; x < exchange_count; x++)
      add_exchange(x, (x % 6 == 5) ? 256 : 2112, (x % 6 < 3) ? 7 : 8, 1'(x % 2), 0);
    login_limit[7] = 1;
    login_limit[8] = 3;
    for (int round = 0; round < 12; round++) begin
      random_knobs();
      latency_min = $urandom_range(60, 100);
      latency_max = latency_min + 28;
      for (int n = 0; n < 5; n++) begin
        for (int x = 0; x < exchange_count; x++) begin
          int length;
          int tag;
          longint addr;
          length = ($urandom_range(4) == 0) ? $urandom_range(300, 2500) : $urandom_range(1, 300);
          addr   = buffer_address(next_tag, $urandom_range(0, 63));
          if ($urandom_range(11) == 0) exchanges[x].refuse_count++;
          tag = new_sequence(x, length, addr, ($urandom_range(9) == 0) ? 4'b1100 : 4'b1000);
          if ($urandom_range(9) == 0) bad_beat[(addr+longint'($urandom_range(0, length-1)))>>5] = 1;
        end
      end
      repeat ($urandom_range(100, 600)) @(negedge clk);
      if ($urandom_range(2) == 0) stop_exchange($urandom_range(0, exchange_count - 1));
    end
    defaults();
    wait_done();
    if (early_seen == 0 || early_dropped == 0)
      fail($sformatf("%0d frames read ahead, %0d of refused starts", early_seen, early_dropped));
  endtask

  // mixed random traffic with backpressure, errors, stops, refusals and resets
  // Each command reads its own buffer, so a bad beat added with a new command
  // affects no command already in flight.
  task automatic test_random();
    for (int x = 0; x < 40; x++) begin
      int frame_size;
      frame_size = ($urandom_range(3) == 0) ? $urandom_range(256, 2112) :
          256 << $urandom_range(0, 3);
      add_exchange(x, frame_size, x % 12, 1'($urandom_range(1)), 16'($urandom));
    end
    for (int l = 0; l < 12; l++) login_limit[l] = $urandom_range(1, 4);
    for (int round = 0; round < 30; round++) begin
      random_knobs();
      for (int n = 0; n < $urandom_range(5, 40); n++) begin
        int x;
        int length;
        int tag;
        longint addr;
        x = $urandom_range(0, 39);
        case ($urandom_range(
            4
        ))
          0: length = $urandom_range(1, 64);
          1: length = $urandom_range(1, 3000);
          2: length = $urandom_range(3000, 12000);
          default: length = $urandom_range(1, 700);
        endcase
        addr = buffer_address(next_tag, $urandom_range(0, 4095));
        if ($urandom_range(9) == 0) begin
          length = $urandom_range(0, MAX_PAYLOAD);
          tag = new_frame(length, addr);
        end else begin
          if ($urandom_range(15) == 0) exchanges[x].refuse_count++;
          tag = new_sequence(x, length, addr, 4'($urandom));
        end
        if (length > 0 && $urandom_range(7) == 0) begin
          bad_beat[(addr+longint'($urandom_range(0, length-1)))>>5] = 1;
        end
      end
      repeat ($urandom_range(100, 3000)) @(negedge clk);
      for (int s = 0; s < $urandom_range(0, 3); s++) begin
        int x;
        x = $urandom_range(0, 39);
        // a late stop names the SEQ_ID before the exchange's last one
        if ($urandom_range(3) == 0) stop_sequence(x, exchanges[x].tx_seq_id - 8'd1);
        else stop_exchange(x);
      end
      if ($urandom_range(9) == 0) apply_reset($urandom_range(1, 3));
    end
    defaults();
    wait_done();
    if (read_errors_seen == 0 || stops_seen == 0)
      fail("random traffic met no read error or no stop");
  endtask

  // ---- Sequence --------------------------------------------------------------------------------------
  initial begin
    string name;
    cycle = 0;
    errors = 0;
    next_tag = 1;
    ends_seen = 0;
    frames_seen_total = 0;
    starts_seen = 0;
    refusals_seen = 0;
    read_errors_seen = 0;
    stops_seen = 0;
    early_seen = 0;
    early_dropped = 0;
    same_cycle_retires = 0;
    ar_count = 0;
    r_beats = 0;
    mac_transfers = 0;
    mac_first_cycle = -1;
    mac_last_cycle = 0;
    cfg_port_id = 24'h0A0B0C;
    s_cmd_valid = 1'b0;
    s_cmd_data = '0;
    s_stop_valid = 1'b0;
    s_stop_rx_id = '0;
    s_stop_seq_id = '0;
    s_started_valid = 1'b0;
    m_tr_r_valid = 1'b0;
    defaults();
    rst = 1'b1;
    repeat (5) @(negedge clk);
    rst = 1'b0;
    fork
      drive_commands();
    join_none

    if (!$value$plusargs("test=%s", name)) name = "basic";
    case (name)
      "basic":              test_basic();
      "segment":            test_segment();
      "fill":               test_fill();
      "seqcnt":             test_seqcnt();
      "longest":            test_longest();
      "order":              test_order();
      "concurrent":         test_concurrent();
      "full":               test_full();
      "error":              test_error();
      "stop":               test_stop();
      "stop_race":          test_stop_race();
      "stop_retired":       test_stop_retired();
      "stop_sweep":         test_stop_sweep();
      "concurrent_retired": test_concurrent_retired();
      "order_retired":      test_order_retired();
      "start_order":        test_start_order();
      "start_contexts":     test_start_contexts();
      "refuse":             test_refuse();
      "reset":              test_reset();
      "rate":               test_rate();
      "rate_small":         test_rate_small();
      "rate_sequences":     test_rate_sequences();
      "rate_ring":          test_rate_ring();
      "rate_mixed":         test_rate_mixed();
      "random":             test_random();
      "read_ahead":         test_read_ahead();
      "read_ahead_wide":    test_read_ahead(20);
      default:              fail($sformatf("no test named %s", name));
    endcase

    check_idle();
    if (frames_seen_total == 0) fail("no frame was sent");
    if (errors == 0) begin
      $display(
          "PASS tb_cfx_tx %s: %0d commands, %0d starts, %0d refused, %0d ends, %0d read errors, %0d stops, %0d frames, %0d read bursts, %0d cycles",
          name, next_tag - 1, starts_seen, refusals_seen, ends_seen, read_errors_seen, stops_seen,
          frames_seen_total, ar_count, cycle);
      if (early_seen != 0)
        $display("READ AHEAD %0d frames, %0d dropped", early_seen, early_dropped);
    end else begin
      $display("FAIL tb_cfx_tx %s: %0d errors", name, errors);
    end
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on MULTIDRIVENPROC */
/* verilator lint_on BLKSEQ */

bind cfx_tx cfx_tx_checker tx_checker (
    .*,
    .free_rows(fetch.free_rows_reg),
    .rows_ready(frame.rows_ready_reg),
    .rows_reading(frame.rows_reading_reg),
    .rows_left(frame.rows_left_reg),
    .lead_armed(frame.lead_wait_reg),
    .lead_wait(!frame.lead_met),
    .context_used(contexts.used_reg),
    .context_started(contexts.used_reg & ~contexts.hold_reg & ~contexts.refused_reg),
    .context_static(contexts.static_reg),
    .end_in_flight(contexts.inflight_reg[contexts.end_context_reg*7+:7] != 7'd0)
);
