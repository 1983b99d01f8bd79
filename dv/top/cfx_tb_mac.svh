// ============================================================================
// cfx_tb_mac.svh : MAC receive driver
// ============================================================================

class MacDriver;
  virtual cfx_tb_mac_rx_if vif;
  mailbox #(Frame)         queue;
  int                      gap_percent;
  int                      forwarded_count;
  int                      frames_driven;
  bit                      busy;
  int                      epoch;
  Frame                    history         [$];
  bit                      keep_history;

  function new(virtual cfx_tb_mac_rx_if vif);
    this.vif = vif;
    queue = new();
    gap_percent = 0;
    keep_history = 1'b1;
  endfunction

  // ---- Model ----------------------------------------------------------------
  function void model_begin(Frame f);
    ref_dpi_advance_time(TbStats::cycle);
    ref_dpi_rx_begin(int'(f.r_ctl), int'(f.d_id), int'(f.cs_ctl), int'(f.s_id), int'(f.type_),
                     int'(f.f_ctl()), int'(f.seq_id), int'(f.df_ctl), int'(f.seq_cnt),
                     int'(f.ox_id), int'(f.rx_id), int'(f.parameter_), int'(f.flags), int'(f.sof));
  endfunction

  function void stage_payload(Frame f);
    for (int beat = 0; beat * 32 < f.payload.size(); beat++) begin
      bit [255:0] data = '0;
      for (int i = 0; i < 32 && beat * 32 + i < f.payload.size(); i++)
      data[8*i+:8] = f.payload[beat*32+i];
      ref_dpi_stage_beat(beat, data);
    end
  endfunction

  // A frame of an exchange with a posted buffer that may meet its sequence's
  // timeout: the scoreboard models it once the block has shown the order.
  function void model_race(Frame f);
    ref_dpi_advance_time(TbStats::cycle);
    stage_payload(f);
    tb_sb_race_frame(int'(f.r_ctl), int'(f.d_id), int'(f.s_id), int'(f.type_), int'(f.f_ctl()),
                     int'(f.seq_id), int'(f.seq_cnt), int'(f.ox_id), int'(f.rx_id),
                     int'(f.parameter_), int'(f.flags), int'(f.sof), f.payload.size(),
                     int'(f.crc_good));
    f.modeled = 1'b1;
    f.number = forwarded_count;
    TbStats::frame_class_of[forwarded_count] = REF_FC_NONE;
    TbStats::frame_latest = forwarded_count;
    forwarded_count++;
  endfunction

  function void model_end(Frame f);
    int     frame_class;
    int     dest;
    int     cut;
    int     exch;
    int     opened;
    int     forwarded;
    int     slot;
    longint last_addr;
    stage_payload(f);
    f.drop = ref_dpi_rx_end(
        f.payload.size(),
        int'(f.crc_good),
        frame_class,
        dest,
        cut,
        exch,
        opened,
        forwarded,
        slot,
        last_addr
    );
    f.frame_class = frame_class;
    f.dest = dest;
    f.cut_through = cut;
    f.exch = exch;
    f.opened = opened;
    f.forwarded = forwarded;
    f.ring_slot = slot;
    f.last_byte_addr = last_addr;
    f.modeled = 1'b1;
    if (forwarded != 0) begin
      f.number = forwarded_count;
      TbStats::frame_class_of[forwarded_count] = frame_class;
      TbStats::frame_latest = forwarded_count;
      forwarded_count++;
    end else begin
      f.number = -1;
    end
  endfunction

  // ---- Driving --------------------------------------------------------------
  function void idle();
    vif.valid  <= 1'b0;
    vif.header <= 1'b0;
    vif.last   <= 1'b0;
  endfunction

  function void junk_header();
    vif.r_ctl <= 8'($urandom());
    vif.d_id <= 24'($urandom());
    vif.cs_ctl <= 8'($urandom());
    vif.s_id <= 24'($urandom());
    vif.type_ <= 8'($urandom());
    vif.f_ctl <= 24'($urandom());
    vif.seq_id <= 8'($urandom());
    vif.df_ctl <= 8'($urandom());
    vif.seq_cnt <= 16'($urandom());
    vif.ox_id <= 16'($urandom());
    vif.rx_id <= 16'($urandom());
    vif.parameter_ <= $urandom();
    vif.flags <= 11'($urandom());
    vif.sof_initiate <= 1'($urandom());
  endfunction

  task gap(Frame f);
    int percent = f.gap_percent >= 0 ? f.gap_percent : gap_percent;
    if (percent > 0 && $urandom_range(99) < percent) begin
      vif.valid <= 1'b0;
      repeat ($urandom_range(3, 1)) @(negedge vif.clk);
    end
  endtask

  // One transfer; returns 0 when a reset cut it short
  task transfer(Frame f, bit is_header, int beat, int beats, output bit ok);
    bit last = (beat == beats - 1) || (is_header && beats == 0);
    gap(f);
    vif.valid <= 1'b1;
    vif.header <= is_header;
    vif.last <= last;
    vif.crc_good <= last ? f.crc_good : 1'($urandom());
    if (is_header) begin
      vif.r_ctl <= f.r_ctl;
      vif.d_id <= f.d_id;
      vif.cs_ctl <= f.cs_ctl;
      vif.s_id <= f.s_id;
      vif.type_ <= f.type_;
      vif.f_ctl <= f.f_ctl();
      vif.seq_id <= f.seq_id;
      vif.df_ctl <= f.df_ctl;
      vif.seq_cnt <= f.seq_cnt;
      vif.ox_id <= f.ox_id;
      vif.rx_id <= f.rx_id;
      vif.parameter_ <= f.parameter_;
      vif.flags <= f.flags;
      vif.sof_initiate <= f.sof;
      vif.data <= {8{$urandom()}};
      vif.bytes <= 6'($urandom());
    end else begin
      logic [255:0] data;
      int count = f.payload.size() - beat * 32;
      if (count > 32) count = 32;
      for (int i = 0; i < 32; i++) data[8*i+:8] = i < count ? f.payload[beat*32+i] : 8'($urandom());
      junk_header();
      vif.data  <= data;
      vif.bytes <= last ? 6'(count) : 6'd32;
    end
    do @(posedge vif.clk); while (!vif.ready && !vif.rst);
    ok = !vif.rst;
    @(negedge vif.clk);
  endtask

  task drive(Frame f);
    int beats = (f.payload.size() + 31) / 32;
    int my_epoch = epoch;
    bit ok;
    if (f.race) model_race(f);
    else if (!f.model_at_accept) begin
      model_begin(f);
      if (f.stall_after < 0 || f.stall_after >= beats) model_end(f);
    end
    if (f.idle_before > 0) begin
      vif.valid <= 1'b0;
      repeat (f.idle_before) @(negedge vif.clk);
    end
    transfer(f, 1'b1, -1, beats, ok);
    if (!ok || my_epoch != epoch) begin
      f.aborted = 1'b1;
      f.done = 1'b1;
      return;
    end
    // The block took the header, so the model sees the frame now
    if (f.model_at_accept) begin
      model_begin(f);
      if (f.stall_after < 0 || f.stall_after >= beats) model_end(f);
    end
    f.header_cycle = TbStats::cycle;
    for (int beat = 0; beat < beats; beat++) begin
      if (beat == f.stall_after) begin
        vif.valid <= 1'b0;
        f.stalled = 1'b1;
        while (!f.resume && my_epoch == epoch) @(negedge vif.clk);
        model_end(f);
      end
      transfer(f, 1'b0, beat, beats, ok);
      if (!ok || my_epoch != epoch) begin
        f.aborted = 1'b1;
        f.done = 1'b1;
        return;
      end
    end
    f.last_cycle = TbStats::cycle;
    if (!f.race) ref_dpi_frame_taken(TbStats::cycle);
    if (f.drop == REF_ACCEPT && f.dest == REF_DEST_DATA && f.last_byte_addr != 0)
      TbStats::latency_watch[f.last_byte_addr] = f;
    f.done = 1'b1;
  endtask

  task run();
    Frame f;
    idle();
    @(negedge vif.clk);
    forever begin
      if (queue.try_get(f) == 0) begin
        busy = 1'b0;
        idle();
        queue.get(f);
        @(negedge vif.clk);
      end
      busy = 1'b1;
      if (keep_history) history.push_back(f);
      drive(f);
      frames_driven++;
      if (queue.num() == 0) busy = 1'b0;
    end
  endtask

  // ---- Control --------------------------------------------------------------
  task send(Frame f);
    busy = 1'b1;
    queue.put(f);
  endtask

  function bit idle_now();
    return !busy && queue.num() == 0;
  endfunction

  // Block reset: frames in flight are abandoned
  function void flush();
    Frame f;
    while (queue.try_get(
        f
    ) != 0) begin
      f.aborted = 1'b1;
      f.done = 1'b1;
    end
    epoch++;
    forwarded_count = 0;
    TbStats::frame_latest = -1;
  endfunction
endclass

// ---- MAC transmit sink ----------------------------------------------------------
// Frames seen at m_tx, for the tests that look at order and timing
class TxRecord;
  bit     [15:0] rx_id;
  bit     [15:0] ox_id;
  bit     [ 7:0] seq_id;
  bit     [15:0] seq_cnt;
  bit     [23:0] f_ctl;
  bit     [23:0] d_id;
  int            length;
  longint        header_cycle;
  longint        last_cycle;
endclass

// Transmit frame kept from the model while TxSink holds it
class TxHeldFrame;
  bit           [31:0] words  [6];
  bit           [10:0] flags;
  bit                  sof;
  byte unsigned        payload[$];
endclass

// Sampled from the top module at every rising edge; the MAC takes a
// transfer whenever m_tx_ready is high, and m_tx_ready follows ready_percent.
class TxSink;
  static int                   ready_percent       = 70;
  static bit                   keep_log            = 1'b1;
  static TxRecord              log            [$];
  static int                   frames;
  static longint               transfers;
  static bit                   rate_window;
  static longint               rate_cycles;
  static longint               rate_transfers;

  static bit                   waiting;
  static logic         [467:0] waiting_value;
  static bit                   in_frame;
  static TxRecord              current;
  static bit           [ 31:0] header_words   [6];
  static bit           [ 10:0] header_flags;
  static bit                   header_sof;
  static byte unsigned         payload        [$];

  static function void clear_log();
    log.delete();
  endfunction

  // A test that learns the order of a transmit end and a received frame from
  // the block sets hold_model, so frames reach the model at release_model.
  static bit         hold_model;
  static TxHeldFrame held       [$];

  static function void model_frame(bit [31:0] words[6], bit [10:0] flags, bit sof,
                                   byte unsigned bytes[$]);
    int beats = (bytes.size() + 31) / 32;
    for (int beat = 0; beat < beats; beat++) begin
      bit [255:0] data = '0;
      for (int i = 0; i < 32 && beat * 32 + i < bytes.size(); i++) data[8*i+:8] = bytes[beat*32+i];
      ref_dpi_stage_beat(beat, data);
    end
    tb_sb_tx_frame(int'(words[0][31:24]), int'(words[0][23:0]), int'(words[1][31:24]),
                   int'(words[1][23:0]), int'(words[2][31:24]), int'(words[2][23:0]),
                   int'(words[3][31:24]), int'(words[3][23:16]), int'(words[3][15:0]),
                   int'(words[4][31:16]), int'(words[4][15:0]), int'(words[5]), int'(flags),
                   int'(sof), bytes.size());
  endfunction

  static function void release_model();
    hold_model = 1'b0;
    while (held.size() != 0) begin
      TxHeldFrame h = held.pop_front();
      model_frame(h.words, h.flags, h.sof, h.payload);
    end
  endfunction

  static function void complete();
    if (hold_model) begin
      TxHeldFrame h = new();
      h.words = header_words;
      h.flags = header_flags;
      h.sof = header_sof;
      h.payload = payload;
      held.push_back(h);
    end else begin
      model_frame(header_words, header_flags, header_sof, payload);
    end
    current.length = payload.size();
    current.last_cycle = TbStats::cycle;
    if (keep_log) log.push_back(current);
    frames++;
    in_frame = 1'b0;
  endfunction

  static function void sample (logic rst, logic valid, logic ready, logic header, logic [7:0] r_ctl,
                               logic [23:0] d_id, logic [7:0] cs_ctl, logic [23:0] s_id,
                               logic [7:0] type_, logic [23:0] f_ctl, logic [7:0] seq_id,
                               logic [7:0] df_ctl, logic [15:0] seq_cnt, logic [15:0] ox_id,
                               logic [15:0] rx_id, logic [31:0] parameter_, logic [10:0] flags,
                               logic sof, logic [255:0] data, logic [5:0] bytes, logic last);
    logic [467:0] value = {
      header,
      r_ctl,
      d_id,
      cs_ctl,
      s_id,
      type_,
      f_ctl,
      seq_id,
      df_ctl,
      seq_cnt,
      ox_id,
      rx_id,
      parameter_,
      flags,
      sof,
      data,
      bytes,
      last
    };
    if (rst) begin
      if (valid !== 1'b0) tb_sb_fail("m_tx_valid is not low during reset");
      waiting  = 1'b0;
      in_frame = 1'b0;
      frames   = 0;
      payload.delete();
      return;
    end
    if (valid !== 1'b0 && valid !== 1'b1) tb_sb_fail("m_tx_valid is unknown");

    // handshake rules
    if (waiting) begin
      if (valid !== 1'b1) tb_sb_fail("m_tx_valid fell before its transfer");
      else if (value !== waiting_value)
        tb_sb_fail("m_tx outputs changed while m_tx_valid waited for m_tx_ready");
    end
    waiting = valid === 1'b1 && ready !== 1'b1;
    waiting_value = value;
    if (rate_window) rate_cycles++;
    if (valid !== 1'b1 || ready !== 1'b1) return;
    transfers++;
    if (rate_window) rate_transfers++;

    // frames
    if (header) begin
      if (in_frame) tb_sb_fail("m_tx header transfer inside a frame");
      current = new();
      current.rx_id = rx_id;
      current.ox_id = ox_id;
      current.seq_id = seq_id;
      current.seq_cnt = seq_cnt;
      current.f_ctl = f_ctl;
      current.d_id = d_id;
      current.header_cycle = TbStats::cycle;
      header_words[0] = {r_ctl, d_id};
      header_words[1] = {cs_ctl, s_id};
      header_words[2] = {type_, f_ctl};
      header_words[3] = {seq_id, df_ctl, seq_cnt};
      header_words[4] = {ox_id, rx_id};
      header_words[5] = parameter_;
      header_flags = flags;
      header_sof = sof;
      payload.delete();
      in_frame = 1'b1;
      if (last) complete();
    end else if (!in_frame) begin
      tb_sb_fail("m_tx payload transfer outside a frame");
    end else begin
      int count = last ? int'(bytes) : 32;
      if (!last && bytes != 6'd32)
        tb_sb_fail($sformatf("m_tx_bytes %0d on a payload beat that is not the last", bytes));
      if (last && (bytes == 0 || bytes > 32))
        tb_sb_fail($sformatf("m_tx_bytes %0d on the last beat", bytes));
      if (count > 32) count = 32;
      for (int i = 0; i < count; i++) payload.push_back(data[8*i+:8]);
      if (last) complete();
    end
  endfunction
endclass
