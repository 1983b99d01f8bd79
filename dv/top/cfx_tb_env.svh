// ============================================================================
// cfx_tb_env.svh : testbench environment and stimulus helpers
// ============================================================================

class Env;
  // ---- Build ----------------------------------------------------------------
  int                             exch_log2;
  int                             login_log2;
  int                             max_payload;
  int                             exch_count;
  int                             login_count;
  int                             seq_count;

  // ---- Components -----------------------------------------------------------
  virtual cfx_tb_ctrl_if          ctrl;
  virtual cfx_tb_mac_rx_if        rx;
  virtual cfx_tb_axi_if           axi;
  virtual cfx_tb_apb_if           apb_if;
  MacDriver                       mac;
  AxiMemory                       mem;
  ApbDriver                       apb;
  HostDriver                      host;

  // ---- Test state -----------------------------------------------------------
  string                          name;
  int                             timer_built;
  int                             reclaim_built;
  bit                      [23:0] port_id;
  int                             tag_next;
  int                             payload_seed;
  longint                         reset_release;
  longint                         init_done_cycle;
  longint                         status_zero_cycle;
  bit                             finished;
  int                             quiet_cycles;
  int                             timing_slack;
  string                          known_limits      [$];

  function new(virtual cfx_tb_ctrl_if ctrl, virtual cfx_tb_mac_rx_if rx, virtual cfx_tb_axi_if axi,
               virtual cfx_tb_apb_if apb_if, int exch_log2, int login_log2, int max_payload);
    this.ctrl = ctrl;
    this.rx = rx;
    this.axi = axi;
    this.apb_if = apb_if;
    this.exch_log2 = exch_log2;
    this.login_log2 = login_log2;
    this.max_payload = max_payload;
    exch_count = 1 << exch_log2;
    login_count = 1 << login_log2;
    seq_count = exch_count / 4 < 64 ? 64 : exch_count / 4;
    timer_built = 1;
    reclaim_built = 1;
    mac = new(rx);
    mem = new(axi);
    apb = new(apb_if);
    host = new(this);
    port_id = 24'h0A0B0C;
    tag_next = 1;
    payload_seed = 1;
    quiet_cycles = 200;
    timing_slack = 400;
  endfunction

  // ---- Messages -------------------------------------------------------------
  function void error(string message);
    tb_sb_fail(message);
  endfunction

  function void note(string message);
    $display("NOTE [%0d] %s", TbStats::cycle, message);
  endfunction

  task fatal(string message);
    tb_sb_fail(message);
    $display("FAIL top %s: %s", name, message);
    $finish;
  endtask

  function void check(bit condition, string message);
    if (!condition) error(message);
  endfunction

  // ---- Registers ------------------------------------------------------------
  task reg_write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] rdata;
    bit slverr;
    bit ok;
    apb.access(1'b1, addr, data, rdata, slverr, ok);
    if (!ok) fatal($sformatf("APB write to %03h got no PREADY within %0d cycles", addr, 16));
    if (slverr) error($sformatf("APB write to %03h completed with PSLVERR", addr));
  endtask

  task reg_read(bit [11:0] addr, output bit [31:0] data);
    bit slverr;
    bit ok;
    apb.access(1'b0, addr, 32'h0, data, slverr, ok);
    if (!ok) fatal($sformatf("APB read of %03h got no PREADY within %0d cycles", addr, 16));
    if (slverr) error($sformatf("APB read of %03h completed with PSLVERR", addr));
  endtask

  task reg_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                  output bit slverr);
    bit ok;
    apb.access(write, addr, wdata, rdata, slverr, ok);
    if (!ok) fatal($sformatf("APB access to %03h got no PREADY within %0d cycles", addr, 16));
  endtask

  // ---- Start ----------------------------------------------------------------
  task start_components();
    fork
      mac.run();
      mem.run();
      host.poll();
      timer();
    join_none
  endtask

  // Model time for sequence timeouts
  task timer();
    forever begin
      repeat (8) @(negedge ctrl.clk);
      ref_dpi_advance_time(TbStats::cycle);
    end
  endtask

  task set_tick(int cycles);
    reg_write(`CFX_REG_TICK_PERIOD, 32'(cycles));
    ref_dpi_set_tick_period(cycles);
  endtask

  task reset_block(int cycles = 8);
    host.polling = 1'b0;
    ctrl.rst <= 1'b1;
    mac.flush();
    repeat (cycles) @(negedge ctrl.clk);
    tb_sb_block_reset(exch_log2, login_log2, max_payload, timer_built, reclaim_built);
    ref_dpi_set_timing(timing_slack, 1);
    TbStats::clear_context();
    host.reset_state();
    ctrl.rst <= 1'b0;
    @(posedge ctrl.clk);
    reset_release = TbStats::cycle;
  endtask

  // Polls STATUS until INIT_DONE; the specification gives 4,200 cycles
  task wait_init(int limit = 4200);
    bit [31:0] status;
    longint started = reset_release;
    forever begin
      reg_read(`CFX_REG_STATUS, status);
      if (status[`CFX_STATUS_INIT_DONE]) break;
      status_zero_cycle = TbStats::cycle;
      if (TbStats::cycle - started > limit + 64)
        fatal($sformatf("STATUS.INIT_DONE not set %0d cycles after reset", limit));
    end
    init_done_cycle = TbStats::cycle;
    check(init_done_cycle - started <= limit + 8, $sformatf(
          "initialisation took %0d cycles, limit %0d", init_done_cycle - started, limit));
  endtask

  // Rings, port ID and enables
  task setup(int cmd_log2 = 8, int cpl_log2 = 12, int uns_log2 = 8, bit enable = 1);
    tb_sb_region(CMD_BASE, 64 << cmd_log2, REGION_COMMAND);
    tb_sb_region(CPL_BASE, 32 << cpl_log2, REGION_COMPLETION);
    tb_sb_region(UNS_BASE, 4096 << uns_log2, REGION_UNSOLICITED);
    tb_sb_region(LIST_BASE, LIST_SIZE, REGION_LIST);
    tb_sb_region(DATA_BASE, DATA_SIZE, REGION_DATA);
    tb_sb_region(TX_BASE, TX_SIZE, REGION_TRANSMIT);
    host.cmd_log2 = cmd_log2;
    host.cpl_log2 = cpl_log2;
    host.uns_log2 = uns_log2;
    for (int i = 0; i < (1 << cpl_log2); i++) tb_mem_host_write(CPL_BASE + 32 * i + 1, 0);
    for (int i = 0; i < (1 << uns_log2); i++) tb_mem_host_write(UNS_BASE + 4096 * i + 31, 0);
    tb_sb_cpl_ring(CPL_BASE, cpl_log2);
    tb_sb_uns_ring(UNS_BASE, uns_log2);
    reg_write(`CFX_REG_PORT_ID, 32'(port_id));
    ref_dpi_set_port_id(int'(port_id));
    reg_write(`CFX_REG_CMD_BASE_LO, CMD_BASE[31:0]);
    reg_write(`CFX_REG_CMD_BASE_HI, CMD_BASE[63:32]);
    reg_write(`CFX_REG_CMD_SIZE, 32'(cmd_log2));
    reg_write(`CFX_REG_CPL_BASE_LO, CPL_BASE[31:0]);
    reg_write(`CFX_REG_CPL_BASE_HI, CPL_BASE[63:32]);
    reg_write(`CFX_REG_CPL_SIZE, 32'(cpl_log2));
    reg_write(`CFX_REG_UNS_BASE_LO, UNS_BASE[31:0]);
    reg_write(`CFX_REG_UNS_BASE_HI, UNS_BASE[63:32]);
    reg_write(`CFX_REG_UNS_SIZE, 32'(uns_log2));
    host.polling = 1'b1;
    if (enable) reg_write(`CFX_REG_CONTROL, 32'h3);
  endtask

  task start(int cmd_log2 = 8, int cpl_log2 = 12, int uns_log2 = 8);
    reset_block(16);
    wait_init();
    setup(cmd_log2, cpl_log2, uns_log2);
  endtask

  // ---- Logins ---------------------------------------------------------------
  function bit [63:0] param(int rx_size = 2112, int concurrent = 255, int per_exch = 2,
                            int mask = 7, bit random = 0, bit ci = 0, int edtov = 200);
    bit [63:0] p = '0;
    p[`CFX_LP_RX_SIZE] = 12'(rx_size);
    p[`CFX_LP_CONCURRENT_SEQ] = 8'(concurrent);
    p[`CFX_LP_OPEN_PER_EXCH] = 4'(per_exch);
    p[`CFX_LP_POLICY_MASK] = 3'(mask);
    p[`CFX_LP_RANDOM_OFFSET] = random;
    p[`CFX_LP_SEQCNT_CI] = ci;
    p[`CFX_LP_E_D_TOV] = 16'(edtov);
    return p;
  endfunction

  // Issues one login command and checks its error code against the model
  task login_command(int op, int slot, bit [23:0] s_id, bit [63:0] p, output int code);
    bit [31:0] status;
    int expected;
    longint started;
    slot = slot & ((1 << `CFX_SLOT_W) - 1);
    expected = ref_dpi_login_command(op, slot, int'(s_id), p);
    reg_write(`CFX_REG_LOGIN_S_ID, 32'(s_id));
    reg_write(`CFX_REG_LOGIN_PARAM_LO, p[31:0]);
    reg_write(`CFX_REG_LOGIN_PARAM_HI, p[63:32]);
    reg_write(`CFX_REG_LOGIN_CMD, (32'h1 << `CFX_LOGIN_CMD_GO) | (32'(slot) << 16) | 32'(op));
    started = TbStats::cycle;
    forever begin
      reg_read(`CFX_REG_LOGIN_STATUS, status);
      if (!status[`CFX_LOGIN_STATUS_BUSY] && status[`CFX_LOGIN_STATUS_DONE]) break;
      if (TbStats::cycle - started > 50000)
        fatal($sformatf("login command %0d on slot %0d never done", op, slot));
    end
    code = int'(status[`CFX_LOGIN_STATUS_ERROR]);
    check(code == expected, $sformatf(
          "login command %0d slot %0d S_ID %06h: error %0d, expected %0d",
          op,
          slot,
          s_id,
          code,
          expected
          ));
  endtask

  task install(int slot, bit [23:0] s_id, bit [63:0] p, output Login l);
    int code;
    login_command(`CFX_LOGIN_OP_INSTALL, slot, s_id, p, code);
    l = new();
    l.slot = slot;
    l.s_id = s_id;
    l.param = p;
  endtask

  // ---- Frames ---------------------------------------------------------------
  function Frame data(Xchg x, bit [7:0] seq_id, bit [15:0] cnt, longint offset, int length,
                      bit end_seq = 0, bit sof = 0, bit use_rx_id = 1, bit rel = 1);
    Frame f = new();
    f.r_ctl = RCTL_DATA;
    f.d_id = port_id;
    f.s_id = x.login.s_id;
    f.type_ = TYPE_FCP;
    f.seq_id = seq_id;
    f.seq_cnt = cnt;
    f.ox_id = x.ox_id;
    f.rx_id = use_rx_id ? x.frame_rx_id() : 16'hFFFF;
    f.parameter_ = rel ? 32'(offset) : 32'h0;
    f.flags = '0;
    f.flags[FL_REL_OFF] = rel;
    f.flags[FL_END_SEQ] = end_seq;
    f.flags[8:7] = 2'(x.policy);
    f.sof = sof;
    f.fill_payload(length, payload_seed++);
    return f;
  endfunction

  function Frame command_frame(Login l, bit [15:0] ox_id, int policy, int length = 32);
    Frame f = new();
    f.r_ctl = RCTL_COMMAND;
    f.d_id = port_id;
    f.s_id = l.s_id;
    f.type_ = TYPE_FCP;
    f.seq_id = 8'h00;
    f.seq_cnt = 16'h0;
    f.ox_id = ox_id;
    f.rx_id = 16'hFFFF;
    f.flags = '0;
    f.flags[FL_FIRST_SEQ] = 1'b1;
    f.flags[FL_END_SEQ] = 1'b1;
    f.flags[FL_SEQ_INIT] = 1'b1;
    f.flags[8:7] = 2'(policy);
    f.sof = 1'b1;
    f.fill_payload(length, payload_seed++);
    return f;
  endfunction

  function Frame firmware_frame(bit [7:0] r_ctl, bit [7:0] type_, bit [23:0] s_id, bit [23:0] d_id,
                                int length, bit exch_ctx = 0);
    Frame f = new();
    f.r_ctl = r_ctl;
    f.type_ = type_;
    f.s_id = s_id;
    f.d_id = d_id;
    f.ox_id = 16'($urandom());
    f.rx_id = 16'hFFFF;
    f.flags = '0;
    f.flags[FL_EXCH_CTX] = exch_ctx;
    f.flags[FL_FIRST_SEQ] = 1'b1;
    f.flags[FL_END_SEQ] = 1'b1;
    f.sof = 1'b1;
    f.fill_payload(length, payload_seed++);
    return f;
  endfunction

  task send(Frame f);
    mac.send(f);
  endtask

  task send_wait(Frame f);
    mac.send(f);
    wait_done(f);
  endtask

  task wait_done(Frame f, int limit = 200000);
    longint started = TbStats::cycle;
    while (!f.done) begin
      @(negedge ctrl.clk);
      if (TbStats::cycle - started > limit)
        fatal($sformatf("frame %s not taken by s_rx_ready within %0d cycles", f.describe(), limit));
    end
  endtask

  task wait_modeled(Frame f);
    while (!f.modeled) @(negedge ctrl.clk);
  endtask

  function void expect_drop(Frame f, int reason, string what);
    check(
        f.drop == reason, $sformatf(
        "%s: model gives drop reason %0d, test expects %0d (%s)", what, f.drop, reason, f.describe()
        ));
  endfunction

  // ---- Exchanges ------------------------------------------------------------
  task wait_bound(Xchg x, int limit = 100000);
    longint started = TbStats::cycle;
    while (ref_dpi_exchange_rx_id(
        x.exch
    ) < 0) begin
      @(negedge ctrl.clk);
      if (TbStats::cycle - started > limit)
        fatal($sformatf(
              "no NEW_EXCHANGE or unsolicited slot for OX_ID %04h within %0d cycles", x.ox_id, limit
              ));
    end
    x.rx_id = ref_dpi_exchange_rx_id(x.exch);
  endtask

  // Command frame that opens an exchange; waits for its RX_ID
  task open_exchange(Login l, bit [15:0] ox_id, int policy, output Xchg x, input int length = 32,
                     input bit wait_rx_id = 1);
    Frame f = command_frame(l, ox_id, policy, length);
    x = new(l, ox_id, policy);
    send(f);
    wait_modeled(f);
    x.exch = f.exch;
    x.next_seq_id = 8'h01;
    x.next_cnt = l.seqcnt_ci() ? 16'h1 : 16'h0;
    // A command rejected for its size or a full ring still opens the exchange
    if (f.drop != REF_ACCEPT)
      note($sformatf(
           "command for OX_ID %04h dropped by the model, reason %0d%s",
           ox_id,
           f.drop,
           f.opened ? ", exchange opened with the loss" : ""
           ));
    if (!f.opened) begin
      x.exch = -1;
      return;
    end
    if (wait_rx_id) wait_bound(x);
  endtask

  task wait_command(int tag, output int result, input int limit = 200000);
    longint started = TbStats::cycle;
    result = tb_sb_command_result(tag);
    while (result < 0) begin
      @(negedge ctrl.clk);
      result = tb_sb_command_result(tag);
      if (TbStats::cycle - started > limit)
        fatal($sformatf("no completion for command tag %08h within %0d cycles", tag, limit));
    end
  endtask

  // Posts a buffer of length bytes; pages of 2^shift, first page offset first
  task post_buffer(Xchg x, int length, output int result, input int shift = 12, input int first = 0,
                   input bit wait_done_ = 1);
    longint pages[$];
    int count = int'((longint'(first) + length + (longint'(1) << shift) - 1) >> shift);
    int base;
    int tag = tag_next++;
    if (count == 0) count = 1;
    host.alloc_pages(count, shift, pages);
    base = host.alloc_scatter(count);
    host.submit(`CFX_CMD_POST_BUFFER, x.rx_id, tag, length, shift, first, base, pages);
    x.buffer_length = length;
    x.pages = pages;
    x.page_shift = shift;
    x.first_offset = first;
    x.next_offset = 0;
    result = 0;
    if (wait_done_) wait_command(tag, result);
  endtask

  task exchange_command(int opcode, Xchg x, output int result, input bit wait_done_ = 1);
    longint none[$];
    int tag = tag_next++;
    host.submit(opcode, x.rx_id, tag, 0, 0, 0, 0, none);
    result = 0;
    if (wait_done_) wait_command(tag, result);
  endtask

  task close_exchange(Xchg x);
    int result;
    exchange_command(`CFX_CMD_CLOSE_EXCHANGE, x, result);
  endtask

  // One sequence of total bytes in frames of frame_bytes, queued on the MAC
  task send_sequence(Xchg x, int total, int frame_bytes, ref Frame frames[$],
                     input bit use_rx_id = 1, input bit rel = 1, input bit queue_frames = 1);
    bit [7:0] seq_id = x.next_seq_id;
    bit [15:0] cnt = x.login.seqcnt_ci() ? x.next_cnt : 16'h0;
    longint offset = x.next_offset;
    int left = total;
    frames.delete();
    do begin
      int length = left > frame_bytes ? frame_bytes : left;
      Frame f = data(
          x, seq_id, cnt, offset, length, left == length, frames.size() == 0, use_rx_id, rel
      );
      frames.push_back(f);
      cnt++;
      offset += length;
      left -= length;
    end while (left > 0);
    x.next_seq_id = seq_id + 1;
    if (x.login.seqcnt_ci()) x.next_cnt = cnt;
    x.next_offset = offset;
    if (queue_frames) foreach (frames[i]) send(frames[i]);
  endtask

  // ---- Quiet and finish -----------------------------------------------------
  task wait_quiet(int limit = 100000);
    longint started = TbStats::cycle;
    int still = 0;
    while (still < quiet_cycles) begin
      @(negedge ctrl.clk);
      if (mac.idle_now() && mem.idle_now() && tb_sb_pending() == 0) still++;
      else still = 0;
      if (TbStats::cycle - started > limit) begin
        error($sformatf(
              "not quiet within %0d cycles: MAC %s, AXI %s, %0d completions pending",
              limit,
              mac.idle_now() ? "idle" : "busy",
              mem.idle_now() ? "idle" : "busy",
              tb_sb_pending()
              ));
        tb_sb_report_pending();
        return;
      end
    end
  endtask

  task check_counters();
    bit [31:0] value;
    for (int i = 0; i < `CFX_DROP_COUNT; i++) begin
      reg_read(12'(`CFX_REG_DROP_BASE + 4 * i), value);
      check(value == 32'(ref_dpi_drop_count(i)), $sformatf(
            "DROP_COUNT[%0d] is %0d, expected %0d", i, value, ref_dpi_drop_count(i)));
    end
    reg_read(`CFX_REG_RX_FRAMES, value);
    check(value == 32'(ref_dpi_rx_frames()), $sformatf(
          "RX_FRAMES is %0d, expected %0d", value, ref_dpi_rx_frames()));
  endtask

  // The frame of a monitor number, when the MAC driver kept it
  function string describe_number(int number);
    foreach (mac.history[i])
    if (mac.history[i].number == number) begin
      Frame f = mac.history[i];
      return $sformatf(": %s%s", f.describe(), f.sof ? " start" : "");
    end
    return "";
  endfunction

  function void check_context();
    if (!TbStats::tracker_observed) return;
    foreach (TbStats::context_total[frame]) begin
      int total = TbStats::context_total[frame];
      int fclass = TbStats::frame_class_of.exists(frame) ? TbStats::frame_class_of[frame] : -1;
      if (fclass > REF_FC_NONE && total > 3)
        error($sformatf(
              "frame %0d (class %0d) made %0d context accesses (ESB r%0d w%0d, SSB r%0d w%0d, login r%0d)%s",
              frame,
              fclass,
              total,
              TbStats::context_access[frame][0][0],
              TbStats::context_access[frame][0][1],
              TbStats::context_access[frame][1][0],
              TbStats::context_access[frame][1][1],
              TbStats::context_access[frame][2][0],
              describe_number(
                  frame
              )
              ));
    end
  endfunction

  task finish();
    int errors;
    if (finished) return;
    finished = 1'b1;
    wait_quiet();
    check_counters();
    check_context();
    errors = tb_sb_final_check();
    foreach (known_limits[i]) note(known_limits[i]);
    $display("SUMMARY %s: %0d frames driven, %0d completions, %0d unsolicited slots, %0d cycles",
             name, mac.frames_driven, tb_sb_completions(), tb_sb_slots(), TbStats::cycle);
    if (errors == 0) $display("PASS top %s", name);
    else $display("FAIL top %s: %0d errors", name, errors);
    $finish;
  endtask
endclass
