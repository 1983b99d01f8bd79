// ============================================================================
// cfx_tb_tests.svh : top-level tests
// ============================================================================

class TestLib;

  // ---- Helpers ------------------------------------------------------------------
  static task open_posted(Env env, Login l, bit [15:0] ox_id, int policy, int length, output Xchg x,
                          input int shift = 12, input int first = 0);
    int result;
    env.open_exchange(l, ox_id, policy, x);
    if (x.exch < 0) return;
    env.post_buffer(x, length, result, shift, first);
    env.check(result == 0, $sformatf(
              "POST_BUFFER for OX_ID %04h failed with reason %0d", ox_id, result));
  endtask

  static task send_all(Env env, Frame frames[$]);
    foreach (frames[i]) env.send(frames[i]);
  endtask

  static task wait_all(Env env, Frame frames[$]);
    foreach (frames[i]) env.wait_done(frames[i]);
  endtask

  // Copy with a bad CRC and one header field changed
  static function Frame corrupt(Frame f, int field);
    Frame c = f.copy();
    c.crc_good = 1'b0;
    case (field)
      0: c.parameter_ = 32'h0;
      1: c.seq_cnt = f.seq_cnt + 16'd5;
      2: c.ox_id = f.ox_id ^ 16'h0001;
      3: c.s_id = f.s_id ^ 24'h000100;
      4: c.flags[FL_END_SEQ] = !f.flags[FL_END_SEQ];
      5: c.rx_id = f.rx_id ^ 16'h0001;
      6: c.parameter_ = f.parameter_ + 32'd512;
      default: if (c.payload.size() != 0) c.payload[0] = c.payload[0] ^ 8'hFF;
    endcase
    c.note = $sformatf("CRC-bad copy, field %0d changed", field);
    return c;
  endfunction

  static function Frame abts(Env env, Xchg x, bit use_rx_id = 1);
    Frame f = new();
    f.r_ctl = `CFX_RCTL_ABTS;
    f.type_ = 8'h00;
    f.d_id = env.port_id;
    f.s_id = x.login.s_id;
    f.ox_id = x.ox_id;
    f.rx_id = use_rx_id ? x.frame_rx_id() : 16'hFFFF;
    f.seq_id = x.next_seq_id;
    f.flags = '0;
    f.flags[FL_END_SEQ] = 1'b1;
    f.flags[FL_SEQ_INIT] = 1'b1;
    f.sof = 1'b1;
    f.payload = new[0];
    return f;
  endfunction

  // OX_IDs of one S_ID whose keys fall in the tag set of first
  static function void colliding(Env env, bit [23:0] s_id, bit [15:0] first, int count,
                                 ref bit [15:0] ox_ids[$]);
    int set = ref_dpi_tag_set(int'(s_id), int'(first), env.exch_log2);
    ox_ids.delete();
    for (int ox = int'(first); ox < 16'hFFFF && ox_ids.size() < count; ox++) begin
      if (ref_dpi_tag_set(int'(s_id), ox, env.exch_log2) == set) ox_ids.push_back(16'(ox));
    end
  endfunction

  // ---- smoke ----------------------------------------------------------------------
  // FCP write: the command opens the exchange through the unsolicited ring, the
  // host posts a buffer, data sequences are placed, the host closes.
  static task smoke(Env env);
    Login l;
    Xchg x;
    Frame frames[$];
    int small_frame = env.max_payload < 1024 ? env.max_payload : 1024;
    int large_frame = env.max_payload < 2048 ? env.max_payload : 2048;
    env.start();
    env.install(0, 24'h010101, env.param(.rx_size(2112), .concurrent(16)), l);
    open_posted(env, l, 16'h0100, POLICY_PROCESS, 16384, x);
    env.send_sequence(x, 4096, small_frame, frames);
    env.send_sequence(x, 3000, large_frame, frames);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // ---- registers --------------------------------------------------------------------
  static task registers(Env env);
    bit [31:0] value;
    bit [31:0] expected;
    bit slverr;
    int seq_log2 = $clog2(env.seq_count);
    bit [11:0] unmapped[$] = '{
        12'h01C,
        12'h028,
        12'h044,
        12'h0A4,
        12'h0FC,
        12'h144,
        12'h800,
        12'hFFC
    };
    bit [11:0] rw_addr[$];
    bit [31:0] rw_mask[$];
    Frame f;
    Login nobody;
    Xchg stray;

    rw_addr.push_back(`CFX_REG_PORT_ID);
    rw_mask.push_back(32'h00FF_FFFF);
    rw_addr.push_back(`CFX_REG_FCP_TYPE);
    rw_mask.push_back(32'h0000_00FF);
    rw_addr.push_back(`CFX_REG_TICK_PERIOD);
    rw_mask.push_back(32'h00FF_FFFF);
    rw_addr.push_back(`CFX_REG_IRQ_MASK);
    rw_mask.push_back(32'h0000_000F);
    rw_addr.push_back(`CFX_REG_CMD_SIZE);
    rw_mask.push_back(32'h0000_000F);
    rw_addr.push_back(`CFX_REG_CPL_SIZE);
    rw_mask.push_back(32'h0000_000F);
    rw_addr.push_back(`CFX_REG_UNS_SIZE);
    rw_mask.push_back(32'h0000_000F);
    rw_addr.push_back(`CFX_REG_LOGIN_S_ID);
    rw_mask.push_back(32'h00FF_FFFF);
    env.reset_block(16);

    // reset values, read in the first cycles after reset
    env.reg_read(`CFX_REG_ID, value);
    env.check(value == `CFX_REG_ID_VALUE, $sformatf("ID reads %08h", value));
    expected = (32'(env.max_payload) << 16) | (32'(seq_log2) << 8) | (32'(env.login_log2) << 4) |
        32'(env.exch_log2);
    env.reg_read(`CFX_REG_BUILD, value);
    env.check(value == expected, $sformatf("BUILD reads %08h, expected %08h", value, expected));
    env.reg_read(`CFX_REG_FCP_TYPE, value);
    env.check(value == 32'h08, $sformatf("FCP_TYPE resets to %08h", value));
    env.reg_read(`CFX_REG_TICK_PERIOD, value);
    env.check(value == 32'd320, $sformatf("TICK_PERIOD resets to %0d", value));
    foreach (rw_addr[i]) begin
      if (rw_addr[i] == `CFX_REG_FCP_TYPE || rw_addr[i] == `CFX_REG_TICK_PERIOD) continue;
      env.reg_read(rw_addr[i], value);
      env.check(value == 0, $sformatf("register %03h resets to %08h", rw_addr[i], value));
    end
    for (int i = 0; i < `CFX_DROP_COUNT; i++) begin
      env.reg_read(12'(`CFX_REG_DROP_BASE + 4 * i), value);
      env.check(value == 0, $sformatf("DROP_COUNT[%0d] resets to %0d", i, value));
    end
    env.wait_init();

    // read and write
    foreach (rw_addr[i]) begin
      env.reg_write(rw_addr[i], 32'hFFFF_FFFF);
      env.reg_read(rw_addr[i], value);
      env.check(
          value == rw_mask[i], $sformatf(
          "register %03h reads %08h after all ones, expected %08h", rw_addr[i], value, rw_mask[i]));
      env.reg_write(rw_addr[i], 32'hA5A5_5A5A);
      env.reg_read(rw_addr[i], value);
      env.check(value == (32'hA5A5_5A5A & rw_mask[i]), $sformatf(
                "register %03h reads %08h after A5A55A5A", rw_addr[i], value));
    end

    // read-only registers ignore writes
    env.reg_write(`CFX_REG_ID, 32'h0);
    env.reg_read(`CFX_REG_ID, value);
    env.check(value == `CFX_REG_ID_VALUE, "ID changed by a write");

    // unmapped addresses
    foreach (unmapped[i]) begin
      env.reg_access(1'b0, unmapped[i], 32'h0, value, slverr);
      env.check(slverr && value == 0, $sformatf(
                "read of unmapped %03h: PSLVERR %0b data %08h", unmapped[i], slverr, value));
      env.reg_access(1'b1, unmapped[i], 32'hFFFF_FFFF, value, slverr);
      env.check(slverr, $sformatf("write to unmapped %03h without PSLVERR", unmapped[i]));
    end

    // counters, interrupt and FCP_TYPE
    env.start();
    env.reg_write(`CFX_REG_IRQ_MASK, 32'h0);
    f = env.firmware_frame(RCTL_ELS_REQUEST, TYPE_ELS, 24'hFFFFFE, env.port_id, 64);
    env.send_wait(f);
    nobody = new();
    nobody.s_id = 24'h777777;
    stray = new(nobody, 16'h0001, POLICY_PROCESS);
    f = env.data(stray, 0, 0, 0, 32, 1, 1);
    f.d_id = env.port_id ^ 24'h1;
    env.send_wait(f);
    env.expect_drop(f, 1, "D_ID mismatch");
    env.wait_quiet();
    env.check_counters();
    env.reg_read(`CFX_REG_IRQ_STATUS, value);
    env.check(value[`CFX_IRQ_UNSOLICITED], $sformatf(
              "IRQ_STATUS %08h lacks the unsolicited bit", value));
    env.check(env.apb_if.irq == 1'b0, "irq high with IRQ_MASK zero");
    env.reg_write(`CFX_REG_IRQ_MASK, 32'h1 << `CFX_IRQ_UNSOLICITED);
    repeat (2) @(negedge env.ctrl.clk);
    env.check(env.apb_if.irq == 1'b1, "irq low with an enabled status bit set");
    env.reg_write(`CFX_REG_IRQ_STATUS, 32'h1 << `CFX_IRQ_UNSOLICITED);
    env.reg_read(`CFX_REG_IRQ_STATUS, value);
    env.check(!value[`CFX_IRQ_UNSOLICITED], "IRQ_STATUS bit not cleared by writing one");
    repeat (2) @(negedge env.ctrl.clk);
    env.check(env.apb_if.irq == 1'b0, "irq stays high after the status bit was cleared");
    env.reg_write(12'(`CFX_REG_DROP_BASE + 4), 32'h1234);
    ref_dpi_clear_drop_count(1);
    env.reg_write(`CFX_REG_RX_FRAMES, 32'h0);
    ref_dpi_clear_rx_frames();
    env.check_counters();
  endtask

  // ---- init -------------------------------------------------------------------------
  // Frames, login commands and the command ring wait for initialisation.
  static task init(Env env);
    Frame f;
    Login l;
    longint none[$];
    int result;
    bit installed;
    env.reset_block(16);
    env.setup(.enable(1));
    f = env.firmware_frame(RCTL_ELS_REQUEST, TYPE_ELS, 24'hFFFFFE, env.port_id, 96);
    env.send(f);
    env.host.submit(`CFX_CMD_CLOSE_EXCHANGE, 12, 32'h7777, 0, 0, 0, 0, none);
    fork
      begin
        env.install(3, 24'h030303, env.param(), l);
        installed = 1'b1;
      end
    join_none
    env.wait_init();
    env.wait_done(f);
    env.check(f.header_cycle > env.status_zero_cycle, $sformatf(
              "frame taken at cycle %0d, STATUS read INIT_DONE clear at cycle %0d",
              f.header_cycle,
              env.status_zero_cycle
              ));
    env.wait_command(32'h7777, result);
    env.check(env.mem.first_read_cycle > env.status_zero_cycle, $sformatf(
              "command ring read at cycle %0d, STATUS read INIT_DONE clear at cycle %0d",
              env.mem.first_read_cycle,
              env.status_zero_cycle
              ));
    while (!installed) @(negedge env.ctrl.clk);
    env.wait_quiet();
  endtask

  // ---- filters ------------------------------------------------------------------------
  static task filters(Env env);
    Login l;
    Login other;
    Xchg  x;
    Xchg  ghost;
    Frame f;
    env.start();
    env.install(1, 24'h020202, env.param(), l);
    env.install(2, 24'h020203, env.param(), other);
    open_posted(env, l, 16'h0010, POLICY_PROCESS, 8192, x);

    f = env.data(x, 1, 0, 0, 64, 1, 1);
    f.d_id = env.port_id ^ 24'h010000;
    env.send(f);
    env.wait_done(f);
    env.expect_drop(f, 1, "D_ID");
    f = env.data(x, 1, 0, 0, 64, 1, 1);
    f.ox_id = 16'hFFFF;
    env.send_wait(f);
    env.expect_drop(f, 2, "OX_ID");
    f = env.data(x, 1, 0, 0, 64, 1, 1);
    f.s_id = 24'h0F0F0F;
    env.send_wait(f);
    env.expect_drop(f, 3, "unknown S_ID");
    f = env.data(x, 1, 0, 0, 64, 1, 1);
    f.rx_id = 16'(env.exch_count);
    env.send_wait(f);
    env.expect_drop(f, 4, "RX_ID past the exchange count");
    f = env.data(x, 1, 0, 0, 64, 1, 1);
    f.rx_id = 16'((x.rx_id + 1) % env.exch_count);
    env.send_wait(f);
    env.expect_drop(f, 4, "RX_ID of no exchange");
    f = env.data(x, 1, 0, 0, 64, 1, 1);
    f.ox_id = x.ox_id + 1;
    env.send_wait(f);
    env.expect_drop(f, 4, "RX_ID with another OX_ID");
    f = env.data(x, 1, 0, 0, 64, 1, 1);
    f.s_id = other.s_id;
    env.send_wait(f);
    env.expect_drop(f, 4, "RX_ID with another S_ID");
    ghost = new(l, 16'h0999, POLICY_PROCESS);
    f = env.data(ghost, 1, 0, 0, 64, 1, 1, 0);
    env.send_wait(f);
    env.expect_drop(f, 5, "key miss without the first sequence flag");
    f = abts(env, x);
    f.d_id = 24'h0;
    env.send_wait(f);
    env.expect_drop(f, 1, "ABTS with D_ID mismatch");
    f = env.firmware_frame(RCTL_ELS_REQUEST, TYPE_ELS, 24'hFFFFFE, 24'h123456, 48);
    env.send_wait(f);
    env.expect_drop(f, 0, "firmware frame with another D_ID");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // ---- firmware frames and the fourth case of the second review ------------------------
  // Name-server replies and fabric login accepts reach firmware even before the
  // port ID is programmed.
  static task firmware_common(Env env, bit before_port_id);
    Frame f;
    Login l;
    Xchg x;
    bit [23:0] assigned = 24'h0A0B0C;
    env.port_id = before_port_id ? 24'h0 : assigned;
    env.start();
    f = env.firmware_frame(RCTL_ELS_REPLY, TYPE_ELS, 24'hFFFFFE, assigned, 116);
    f.note = "FLOGI accept to the assigned port ID";
    env.send(f);
    f = env.firmware_frame(RCTL_SOLICITED_CONTROL, TYPE_NAME_SERVER, 24'hFFFFFC, env.port_id, 256);
    f.flags[FL_EXCH_CTX] = 1'b1;
    f.note = "name-server reply";
    env.send(f);
    f = env.firmware_frame(RCTL_SOLICITED_CONTROL, TYPE_NAME_SERVER, 24'hFFFFFC, env.port_id, 64);
    f.note = "solicited control, name-server TYPE, exchange context 0";
    env.send(f);
    f = env.firmware_frame(8'h07, TYPE_FCP, 24'h010101, env.port_id, 32, 1);
    f.note = "FCP response of an exchange this port originated";
    env.send(f);
    f = env.firmware_frame(8'h84, 8'h00, 24'h010101, env.port_id, 12);
    f.note = "BA_ACC";
    env.send(f);
    f = env.firmware_frame(RCTL_ELS_REQUEST, TYPE_ELS, 24'h010101, env.port_id, 2112);
    f.note = "maximum ELS";
    env.send(f);
    env.wait_quiet();
    env.check_counters();
    if (before_port_id) begin
      env.port_id = assigned;
      env.reg_write(`CFX_REG_PORT_ID, 32'(assigned));
      ref_dpi_set_port_id(int'(assigned));
    end
    env.install(1, 24'h010101, env.param(), l);
    open_posted(env, l, 16'h0042, POLICY_PROCESS, 4096, x);
    env.reg_write(`CFX_REG_FCP_TYPE, 32'h09);
    ref_dpi_set_fcp_type(8'h09);
    f = env.data(x, 1, 0, 0, 100, 1, 1);
    f.note = "TYPE 08h after FCP_TYPE moved to 09h";
    env.send(f);
    f = env.data(x, 2, 0, 0, 100, 1, 1);
    f.type_ = 8'h09;
    env.send(f);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  static task firmware_frames(Env env);
    firmware_common(env, 1'b0);
  endtask

  static task c4_firmware_frames(Env env);
    firmware_common(env, 1'b1);
  endtask

  // ---- policy_refused ------------------------------------------------------------------
  static task policy_refused(Env env);
    Login l;
    Xchg  x;
    Frame f;
    env.start();
    env.install(1, 24'h040404, env.param(.mask(1)), l);
    env.open_exchange(l, 16'h0001, POLICY_PROCESS, x, 32, 0);
    env.check(x.exch < 0, "exchange with an unsupported policy opened in the model");
    f = env.command_frame(l, 16'h0002, 3);
    env.send_wait(f);
    env.expect_drop(f, 6, "reserved abort sequence condition");
    env.open_exchange(l, 16'h0003, POLICY_DISCARD_EXCH, x);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // ---- losses under each policy --------------------------------------------------------
  static task losses(Env env, int policy);
    Login normal;
    Login ci;
    Xchg  x;
    Frame frames [$];
    env.start();
    env.install(1, 24'h050501, env.param(), normal);
    env.install(2, 24'h050502, env.param(.ci(1)), ci);
    for (int mode = 0; mode < 2; mode++) begin
      Login l = mode == 0 ? normal : ci;
      bit [15:0] ox = 16'h0100 * (mode + 1);

      // a middle frame lost, then a clean sequence
      open_posted(env, l, ox, policy, 65536, x);
      env.send_sequence(x, 6 * 512, 512, frames, 1, 1, 0);
      frames.delete(2);
      send_all(env, frames);
      env.send_sequence(x, 2048, 512, frames);
      env.wait_quiet();
      env.check_counters();
      env.close_exchange(x);

      // the first frame lost
      open_posted(env, l, ox + 1, policy, 65536, x);
      env.send_sequence(x, 4 * 512, 512, frames, 1, 1, 0);
      frames.delete(0);
      send_all(env, frames);
      env.send_sequence(x, 1024, 512, frames);
      env.wait_quiet();
      env.check_counters();
      env.close_exchange(x);

      // the last frame lost, then the next sequence
      open_posted(env, l, ox + 2, policy, 65536, x);
      env.send_sequence(x, 4 * 512, 512, frames, 1, 1, 0);
      frames.delete(3);
      send_all(env, frames);
      env.send_sequence(x, 1024, 512, frames);
      env.send_sequence(x, 512, 512, frames);
      env.wait_quiet();
      env.check_counters();
      env.close_exchange(x);
    end
  endtask

  static task loss_process(Env env);
    losses(env, POLICY_PROCESS);
  endtask

  static task loss_discard_seq(Env env);
    losses(env, POLICY_DISCARD_SEQ);
  endtask

  static task loss_discard_exch(Env env);
    losses(env, POLICY_DISCARD_EXCH);
  endtask

  // ---- duplicates ---------------------------------------------------------------------
  static task duplicates(Env env);
    Login normal;
    Login ci;
    Xchg  x;
    Frame frames [$];
    env.start();
    env.install(1, 24'h060601, env.param(), normal);
    env.install(2, 24'h060602, env.param(.ci(1)), ci);
    for (int mode = 0; mode < 2; mode++) begin
      Login l = mode == 0 ? normal : ci;
      open_posted(env, l, 16'h0200 + 16'(mode), POLICY_DISCARD_EXCH, 65536, x);
      env.send_sequence(x, 5 * 256, 256, frames, 1, 1, 0);
      env.send(frames[0]);
      env.send(frames[1]);
      env.send(frames[0].copy());
      env.send(frames[2]);
      env.send(frames[3]);
      env.send(frames[2].copy());
      env.send(frames[1].copy());
      env.send(frames[4]);
      env.send(frames[4].copy());
      env.send(frames[3].copy());
      env.send_sequence(x, 512, 256, frames);
      env.wait_quiet();
      env.check_counters();
      env.close_exchange(x);
    end
  endtask

  // ---- crc_bad ------------------------------------------------------------------------
  static task crc_bad(Env env);
    Login ci;
    Login random;
    Xchg  x;
    Frame frames [$];
    Frame f;
    env.start();
    env.install(1, 24'h070701, env.param(), ci);
    env.install(2, 24'h070702, env.param(.random(1)), random);

    // continuously increasing offsets: each field corrupted once
    open_posted(env, ci, 16'h0300, POLICY_PROCESS, 65536, x);
    env.send_sequence(x, 8 * 1024, 1024, frames, 1, 1, 0);
    for (int i = 0; i < 8; i++) begin
      if (i > 0) env.send(corrupt(frames[i], i - 1));
      env.send(frames[i]);
    end
    env.wait_quiet();
    env.check_counters();

    // a CRC-bad frame that is not repeated is found by the next good frame
    env.send_sequence(x, 4 * 1024, 1024, frames, 1, 1, 0);
    frames[1].crc_good = 1'b0;
    send_all(env, frames);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);

    // random offsets, reverse order, corrupt Parameter onto accepted bytes
    open_posted(env, random, 16'h0301, POLICY_DISCARD_SEQ, 65536, x);
    env.send_sequence(x, 8 * 512, 512, frames, 1, 1, 0);
    for (int i = 0; i < 8; i++) begin
      frames[i].parameter_ = 32'((7 - i) * 512);
      frames[i].sof = (i == 0);
    end
    for (int i = 0; i < 8; i++) begin
      env.send(frames[i]);
      if (i > 0 && i < 7) begin
        f = corrupt(frames[i], 0);
        f.parameter_ = frames[i-1].parameter_;
        env.send(f);
      end
    end
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);

    // a CRC-bad command opens nothing
    f = env.command_frame(ci, 16'h0302, POLICY_PROCESS);
    f.crc_good = 1'b0;
    env.send_wait(f);
    env.expect_drop(f, 7, "CRC-bad command");
    env.open_exchange(ci, 16'h0302, POLICY_PROCESS, x);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // ---- seqcnt_wrap ---------------------------------------------------------------------
  // Continuously increasing SEQ_CNT: gaps under Process bring the count near
  // FFFFh, then sequences run across the wrap.
  static task seqcnt_wrap(Env env);
    Login l;
    Xchg x;
    Frame frames[$];
    Frame f;
    bit [15:0] steps[$] = '{16'h0001, 16'h7000, 16'hE000, 16'hFFF0};
    env.start();
    env.install(1, 24'h080801, env.param(.ci(1)), l);
    open_posted(env, l, 16'h0400, POLICY_PROCESS, 65536, x);
    foreach (steps[i]) begin
      f = env.data(x, 1, steps[i], 0, 128, i == steps.size() - 1, i == 0, 1, 0);
      env.send(f);
    end
    x.next_seq_id = 2;
    x.next_cnt = 16'hFFF1;
    x.next_offset = 0;
    env.send_sequence(x, 20 * 128, 128, frames);
    f = frames[13].copy();
    env.send(f);
    env.send_sequence(x, 8 * 128, 128, frames);
    env.wait_quiet();
    env.check_counters();
    env.check(x.next_cnt < 16'h0100, $sformatf("SEQ_CNT did not wrap, next %04h", x.next_cnt));
    env.close_exchange(x);
  endtask

  // ---- offset_modes --------------------------------------------------------------------
  static task offset_modes(Env env);
    Login ci;
    Login random;
    Xchg  x;
    Frame frames [$];
    int   order  [$];
    env.start();
    env.install(1, 24'h090901, env.param(), ci);
    env.install(2, 24'h090902, env.param(.random(1)), random);

    // continuously increasing: one frame with the wrong offset
    open_posted(env, ci, 16'h0500, POLICY_PROCESS, 65536, x);
    env.send_sequence(x, 4096, 512, frames);
    env.send_sequence(x, 6 * 512, 512, frames, 1, 1, 0);
    frames[3].parameter_ += 32'd100;
    send_all(env, frames);
    env.wait_quiet();
    env.check_counters();

    // no offset present: running byte count
    env.send_sequence(x, 3 * 700, 700, frames, 1, 0);
    env.wait_quiet();

    // past the end of the buffer
    env.send_sequence(x, 2 * 1024, 1024, frames, 1, 1, 0);
    frames[1].parameter_ = 32'(65536 - 512);
    send_all(env, frames);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);

    // random offsets in a shuffled order
    open_posted(env, random, 16'h0501, POLICY_PROCESS, 65536, x);
    env.send_sequence(x, 10 * 1024, 1024, frames, 1, 1, 0);
    for (int i = 0; i < 10; i++) order.push_back(i);
    order.shuffle();
    for (int i = 0; i < 10; i++) frames[i].parameter_ = 32'(order[i] * 1024);
    send_all(env, frames);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // ---- random_reverse --------------------------------------------------------------------
  static task random_reverse(Env env);
    Login random;
    Xchg  x;
    Frame frames [$];
    env.start();
    env.mem.backpressure(30);
    env.install(1, 24'h0A0A01, env.param(.random(1)), random);
    for (int e = 0; e < 3; e++) begin
      open_posted(env, random, 16'h0600 + 16'(e), POLICY_DISCARD_EXCH, 65536, x, 12, e * 40);
      env.send_sequence(x, 16 * 1000, 1000, frames, 1, 1, 0);
      foreach (frames[i]) frames[i].parameter_ = 32'((15 - i) * 1000);
      send_all(env, frames);
    end
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- fill_bytes ----------------------------------------------------------------------
  static task fill_bytes(Env env);
    Login l;
    Xchg  x;
    Xchg  ring;
    Frame frames[$];
    env.start();
    env.install(1, 24'h0B0B01, env.param(), l);
    open_posted(env, l, 16'h0700, POLICY_PROCESS, 65536, x, 12, 5);
    for (int fill = 1; fill < 4; fill++) begin
      env.send_sequence(x, 3 * 512, 512, frames, 1, 1, 0);
      frames[2].flags[10:9] = 2'(fill);
      send_all(env, frames);
      x.next_offset -= fill;
    end
    env.send_sequence(x, 2 * 300, 300, frames, 1, 0, 0);
    frames[0].flags[10:9] = 2'd0;
    frames[1].flags[10:9] = 2'd3;
    send_all(env, frames);
    env.open_exchange(l, 16'h0701, POLICY_PROCESS, ring);
    env.send_sequence(ring, 2 * 257, 257, frames, 0, 1, 0);
    frames[1].flags[10:9] = 2'd1;
    send_all(env, frames);
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- oversize --------------------------------------------------------------------------
  static task oversize(Env env);
    Login limited;
    Xchg  x;
    Xchg  ring;
    Frame frames  [$];
    Frame f;
    env.start();
    env.install(1, 24'h0C0C01, env.param(.rx_size(512)), limited);
    open_posted(env, limited, 16'h0800, POLICY_PROCESS, 65536, x);
    env.send_sequence(x, 4 * 512, 512, frames, 1, 1, 0);
    frames[1].payload = new[544] (frames[1].payload);
    send_all(env, frames);
    env.wait_quiet();
    env.check_counters();
    env.send_sequence(x, 3 * 512, 512, frames, 1, 1, 0);
    frames[1].payload = new[env.max_payload + 32] (frames[1].payload);
    send_all(env, frames);
    env.open_exchange(limited, 16'h0801, POLICY_PROCESS, ring);
    env.send_sequence(ring, 2 * 512, 512, frames, 0, 1, 0);
    frames[0].payload = new[516] (frames[0].payload);
    send_all(env, frames);
    f = env.command_frame(limited, 16'h0802, POLICY_PROCESS, 600);
    env.send_wait(f);
    env.expect_drop(f, 8, "oversize command");
    env.check(f.opened != 0, "an oversize command opens no exchange in the model");
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- limits -----------------------------------------------------------------------------
  static task limits(Env env);
    Login one;
    Login two;
    Xchg x;
    Xchg y[3];
    Frame a[$];
    Frame b[$];
    Frame f;
    env.start();
    env.install(1, 24'h0D0D01, env.param(.per_exch(1)), one);
    env.install(2, 24'h0D0D02, env.param(.concurrent(2)), two);

    // one open sequence per exchange
    open_posted(env, one, 16'h0900, POLICY_PROCESS, 65536, x);
    env.send_sequence(x, 3 * 512, 512, a, 1, 1, 0);
    env.send_sequence(x, 512, 512, b, 1, 1, 0);
    env.send(a[0]);
    env.send(b[0]);
    env.send(a[1]);
    env.send(a[2]);
    env.wait_quiet();
    env.check_counters();

    // two open sequences across the login
    for (int i = 0; i < 3; i++)
      open_posted(env, two, 16'h0910 + 16'(i), POLICY_PROCESS, 65536, y[i]);
    env.send_sequence(y[0], 2 * 512, 512, a, 1, 1, 0);
    env.send(a[0]);
    env.send_sequence(y[1], 2 * 512, 512, b, 1, 1, 0);
    env.send(b[0]);
    env.send_sequence(y[2], 512, 512, a, 1, 1, 0);
    env.send(a[0]);
    f = env.command_frame(two, 16'h0920, POLICY_PROCESS);
    env.send(f);
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- tag_full -----------------------------------------------------------------------------
  // A hash set and the CAM both full; keys chosen with the set formula.
  static task tag_full(Env env);
    Login l;
    Xchg x[$];
    Xchg more;
    bit [15:0] ox_ids[$];
    Frame f;
    env.start();
    env.install(1, 24'h0E0E01, env.param(), l);
    colliding(env, l.s_id, 16'h1000, 24, ox_ids);
    env.check(ox_ids.size() == 24, "fewer than 24 colliding OX_IDs found");
    for (int i = 0; i < 20; i++) begin
      env.open_exchange(l, ox_ids[i], POLICY_PROCESS, more);
      env.check(more.exch >= 0, $sformatf("colliding key %0d not opened in the model", i));
      x.push_back(more);
    end
    f = env.command_frame(l, ox_ids[20], POLICY_PROCESS);
    env.send_wait(f);
    env.expect_drop(f, 6, "set and CAM full");
    env.wait_quiet();
    env.check_counters();

    // a CAM entry and a way come free
    env.close_exchange(x[10]);
    env.open_exchange(l, ox_ids[21], POLICY_PROCESS, more);
    f = env.command_frame(l, ox_ids[22], POLICY_PROCESS);
    env.send_wait(f);
    env.expect_drop(f, 6, "full again");
    env.close_exchange(x[1]);
    env.open_exchange(l, ox_ids[22], POLICY_PROCESS, more);
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- login_remove ------------------------------------------------------------------------
  static task login_remove(Env env);
    Login l;
    Xchg  posted;
    Xchg  ring;
    Xchg  fresh;
    Frame frames [$];
    Frame f;
    int   code;
    int   result;
    env.reclaim_built = 1;
    env.start();
    env.install(1, 24'h0F0F01, env.param(), l);
    open_posted(env, l, 16'h0A00, POLICY_PROCESS, 65536, posted);
    env.open_exchange(l, 16'h0A01, POLICY_PROCESS, ring);
    env.send_sequence(posted, 4 * 512, 512, frames, 1, 1, 0);
    env.send(frames[0]);
    env.send(frames[1]);
    env.wait_quiet();

    env.login_command(`CFX_LOGIN_OP_REMOVE, 1, l.s_id, 0, code);
    env.send(frames[2]);
    f = env.data(ring, 1, 0, 0, 64, 1, 1, 0);
    env.send(f);
    f = env.command_frame(l, 16'h0A02, POLICY_PROCESS);
    env.send(f);
    env.wait_quiet();
    env.check_counters();

    // reinstalled: old exchanges are stale, a new command with an old OX_ID replaces its tag
    env.login_command(`CFX_LOGIN_OP_INSTALL, 1, l.s_id, l.param, code);
    env.send(frames[3]);
    env.open_exchange(l, 16'h0A01, POLICY_PROCESS, fresh);
    env.post_buffer(ring, 4096, result);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(posted);
    env.close_exchange(ring);
    env.close_exchange(fresh);
  endtask

  // ---- login_commands ----------------------------------------------------------------------
  static task login_commands(Env env);
    Login l;
    Login staged;
    Xchg first_login;
    Xchg second_login;
    Frame frames[$];
    int code;
    int set;
    int slot;
    bit [23:0] s_id;
    env.reclaim_built = 1;
    env.start();
    env.login_command(`CFX_LOGIN_OP_INSTALL, env.login_count, 24'h101010, env.param(), code);
    env.login_command(`CFX_LOGIN_OP_INSTALL, 0, 24'h101010, env.param(), code);
    env.login_command(`CFX_LOGIN_OP_INSTALL, 0, 24'h101011, env.param(), code);
    env.login_command(`CFX_LOGIN_OP_INSTALL, 1, 24'h101010, env.param(), code);
    env.login_command(`CFX_LOGIN_OP_STAGE, 5, 24'h0, env.param(), code);
    env.login_command(`CFX_LOGIN_OP_RELOGIN, 5, 24'h0, env.param(), code);
    env.login_command(`CFX_LOGIN_OP_REMOVE, 5, 24'h0, env.param(), code);

    // login index set and CAM full
    set  = ref_dpi_login_set(24'h200000, env.login_log2);
    slot = 2;
    s_id = 24'h200000;
    while (slot < 16 && slot < env.login_count) begin
      if (ref_dpi_login_set(int'(s_id), env.login_log2) == set) begin
        env.login_command(`CFX_LOGIN_OP_INSTALL, slot, s_id, env.param(), code);
        slot++;
      end
      s_id++;
    end

    // staged parameters take effect only at re-login
    env.install(0, 24'h101010, env.param(), l);
    env.login_command(`CFX_LOGIN_OP_REMOVE, 0, 24'h101010, env.param(), code);
    env.install(0, 24'h101010, env.param(), l);
    open_posted(env, l, 16'h0B00, POLICY_PROCESS, 65536, first_login);
    env.login_command(`CFX_LOGIN_OP_STAGE, 0, 24'h0, env.param(.rx_size(256)), code);
    env.send_sequence(first_login, 2 * 1024, 1024, frames);
    env.wait_quiet();
    env.login_command(`CFX_LOGIN_OP_RELOGIN, 0, 24'h0, 0, code);
    l.param = env.param(.rx_size(256));
    open_posted(env, l, 16'h0B01, POLICY_PROCESS, 65536, second_login);
    env.send_sequence(second_login, 2 * 1024, 1024, frames);
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- commands -------------------------------------------------------------------------
  static task commands(Env env);
    Login l;
    Xchg x;
    Xchg ghost;
    Xchg fresh;
    longint pages[$];
    longint two_pages[$];
    bit [7:0] ops[6] = '{8'h00, 8'h06, 8'h07, 8'h7F, 8'h80, 8'hFF};
    int result;
    int code;
    int tag;
    env.start();
    env.install(1, 24'h111101, env.param(), l);
    env.open_exchange(l, 16'h0C00, POLICY_PROCESS, x);
    ghost = new(l, 16'h0C99, POLICY_PROCESS);
    ghost.rx_id = (x.rx_id + 3) % env.exch_count;
    env.post_buffer(ghost, 4096, result);
    env.post_buffer(x, 4096, result);
    env.post_buffer(x, 4096, result);
    ghost.rx_id = 16'hFFFF;
    env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, ghost, result);
    env.exchange_command(`CFX_CMD_CLOSE_EXCHANGE, ghost, result);
    for (int i = 0; i < 6; i++) begin
      tag = env.tag_next++;
      env.host.submit(int'(ops[i]), x.rx_id, tag, 0, 0, 0, 0, pages);
      env.wait_command(tag, result);
    end

    // range errors
    env.open_exchange(l, 16'h0C01, POLICY_PROCESS, fresh);
    env.host.alloc_pages(1, 12, pages);
    tag = env.tag_next++;
    env.host.submit(`CFX_CMD_POST_BUFFER, fresh.rx_id, tag, 4096, 12, 8, 0, pages);
    env.wait_command(tag, result);
    tag = env.tag_next++;
    two_pages.push_back(pages[0]);
    two_pages.push_back(pages[0]);
    env.host.submit(`CFX_CMD_POST_BUFFER, fresh.rx_id, tag, 1024, 12, 0, 8191, two_pages);
    env.wait_command(tag, result);
    tag = env.tag_next++;
    env.host.submit(`CFX_CMD_POST_BUFFER, fresh.rx_id, tag, 1024, 11, 0, 0, pages);
    env.wait_command(tag, result);

    // a terminated exchange: re-login, then a new command replaces its tag
    env.login_command(`CFX_LOGIN_OP_RELOGIN, 1, 24'h0, 0, code);
    env.open_exchange(l, 16'h0C01, POLICY_PROCESS, x);
    env.post_buffer(fresh, 4096, result);
    env.close_exchange(fresh);
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- abort --------------------------------------------------------------------------------
  // ABTS right behind frames of the sequence, ABORT_EXCHANGE, and ABTS for no exchange.
  static task abort(Env env);
    Login l;
    Xchg  x;
    Xchg  y;
    Xchg  ghost;
    Frame frames [$];
    int   result;
    env.start();
    env.install(1, 24'h121201, env.param(), l);
    open_posted(env, l, 16'h0D00, POLICY_PROCESS, 65536, x);
    env.send_sequence(x, 2048, 1024, frames);
    env.send_sequence(x, 8 * 2048, 2048, frames, 1, 1, 0);
    for (int i = 0; i < 4; i++) env.send(frames[i]);
    env.send(abts(env, x));
    for (int i = 4; i < 8; i++) env.send(frames[i]);
    env.wait_quiet();
    env.check_counters();

    open_posted(env, l, 16'h0D01, POLICY_DISCARD_SEQ, 65536, y);
    env.send_sequence(y, 4 * 1024, 1024, frames, 1, 1, 0);
    env.send(frames[0]);
    env.send(frames[1]);
    env.wait_quiet();
    env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, y, result);
    env.send(frames[2]);
    env.send(frames[3]);
    ghost = new(l, 16'h0DFF, POLICY_PROCESS);
    env.send(abts(env, ghost, 0));
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
    env.close_exchange(y);
  endtask

  // ---- close ---------------------------------------------------------------------------------
  static task close(Env env);
    Login l;
    Xchg  x;
    Xchg  again;
    Frame frames[$];
    Frame f;
    env.start();
    env.install(1, 24'h131301, env.param(), l);
    open_posted(env, l, 16'h0E00, POLICY_PROCESS, 65536, x);
    env.send_sequence(x, 4 * 512, 512, frames, 1, 1, 0);
    env.send(frames[0]);
    env.send(frames[1]);
    env.wait_quiet();
    env.close_exchange(x);
    env.send(frames[2]);
    f = frames[3].copy();
    f.rx_id = 16'hFFFF;
    env.send(f);
    env.open_exchange(l, 16'h0E00, POLICY_PROCESS, again);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(again);
  endtask

  // ---- ring_full and the first case of the second review -----------------------------------
  // First-burst frames find the unsolicited ring full: the frame is lost and
  // reported. A command that finds the ring full still opens its exchange, with
  // the loss recorded in its sequence.
  static task c1_ring_full_loss(Env env);
    Login l;
    Xchg  x;
    Frame frames[$];
    Frame f;
    env.start(.uns_log2(2));
    env.install(1, 24'h141401, env.param(), l);
    env.host.uns_pause = 1'b1;
    env.open_exchange(l, 16'h0F00, POLICY_PROCESS, x);
    env.send_sequence(x, 4 * 256, 256, frames, 0, 1, 0);
    env.send(frames[0]);
    env.send(frames[1]);
    env.send(frames[2]);
    env.wait_quiet();
    env.expect_drop(frames[2], 14, "frame that finds the ring full");
    f = env.firmware_frame(RCTL_ELS_REQUEST, TYPE_ELS, 24'hFFFFFE, env.port_id, 64);
    env.send_wait(f);
    env.expect_drop(f, 14, "firmware frame that finds the ring full");
    f = env.command_frame(l, 16'h0F01, POLICY_PROCESS);
    env.send_wait(f);
    env.expect_drop(f, 14, "command that finds the ring full");
    env.check(f.opened != 0, "a command that finds the ring full opens no exchange in the model");
    env.wait_quiet();
    env.check_counters();
    env.host.uns_pause = 1'b0;
    env.wait_quiet();
    env.send(frames[3]);
    env.wait_quiet();
    env.check_counters();
  endtask

  static task ring_full(Env env);
    Login l;
    Xchg  x;
    Frame frames[$];
    env.start(.uns_log2(3));
    env.install(1, 24'h141402, env.param(), l);
    env.host.uns_pause = 1'b1;
    for (int i = 0; i < 10; i++)
      env.send(env.firmware_frame(RCTL_ELS_REQUEST, TYPE_ELS, 24'hFFFFFE, env.port_id, 100 + i));
    env.wait_quiet();
    env.check_counters();
    env.host.uns_pause = 1'b0;
    env.wait_quiet();
    env.open_exchange(l, 16'h0F10, POLICY_DISCARD_SEQ, x);
    env.host.uns_pause = 1'b1;
    env.send_sequence(x, 10 * 128, 128, frames);
    env.wait_quiet();
    env.check_counters();
    env.host.uns_pause = 1'b0;
    env.wait_quiet();
  endtask

  // ---- cpl_ring_full ---------------------------------------------------------------------
  // A two-entry completion ring and a slow host: the engine stalls, nothing is lost.
  static task cpl_ring_full(Env env);
    Login l;
    Xchg x[4];
    Frame frames[$];
    env.host.poll_interval = 300;
    env.start(.cpl_log2(1));
    env.install(1, 24'h151501, env.param(), l);
    for (int i = 0; i < 4; i++) open_posted(env, l, 16'h1000 + 16'(i), POLICY_PROCESS, 65536, x[i]);
    for (int round = 0; round < 6; round++)
      for (int i = 0; i < 4; i++) env.send_sequence(x[i], 512, 256, frames);
    env.wait_quiet(800000);
    env.check_counters();
  endtask

  // ---- axi_errors -------------------------------------------------------------------------
  static task axi_errors(Env env);
    Login l;
    Xchg x;
    Xchg ring;
    Frame frames[$];
    longint pages[$];
    int result;
    int tag;
    bit [31:0] status;
    env.start();
    env.install(1, 24'h161601, env.param(), l);
    open_posted(env, l, 16'h1100, POLICY_PROCESS, 65536, x);
    env.mem.add_error(x.pages[0] + 1024, x.pages[0] + 1024, 1'b1);
    env.send_sequence(x, 4 * 1024, 1024, frames);
    env.send_sequence(x, 1024, 1024, frames);
    env.wait_quiet();

    // ring slot payload
    env.open_exchange(l, 16'h1101, POLICY_PROCESS, ring);
    env.mem.add_error(UNS_BASE + 4096 * ((env.host.uns_consumer + 1) % 256) + 64,
                      UNS_BASE + 4096 * ((env.host.uns_consumer + 1) % 256) + 64, 1'b1);
    env.send_sequence(ring, 512, 512, frames, 0);
    env.wait_quiet();
    env.reg_read(`CFX_REG_IRQ_STATUS, status);
    env.check(status[`CFX_IRQ_AXI_ERROR], "IRQ_STATUS.AXI_ERROR not set after a ring write error");

    // command entry and page list reads
    env.mem.add_error(CMD_BASE + 64 * env.host.cmd_producer, CMD_BASE + 64 * env.host.cmd_producer,
                      1'b0);
    tag = env.tag_next++;
    env.host.submit(`CFX_CMD_CLOSE_EXCHANGE, ring.rx_id, tag, 0, 0, 0, 0, pages, 1);
    repeat (2000) @(negedge env.ctrl.clk);
    env.host.alloc_pages(1, 12, pages);
    env.mem.add_error(env.host.list_next, env.host.list_next, 1'b0);
    tag = env.tag_next++;
    env.host.submit(`CFX_CMD_POST_BUFFER, ring.rx_id, tag, 4096, 12, 0, 100, pages, 0, 1);
    env.wait_command(tag, result);
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- backpressure -------------------------------------------------------------------------
  static task backpressure(Env env);
    Login l[2];
    Xchg x[8];
    Frame frames[$];
    Frame all[$];
    env.mac.gap_percent = 20;
    env.start();
    env.mem.backpressure(40);
    env.mem.b_latency_min = 20;
    env.mem.b_latency_max = 150;
    env.mem.r_latency_max = 60;
    env.install(1, 24'h171701, env.param(), l[0]);
    env.install(2, 24'h171702, env.param(.random(1), .ci(1)), l[1]);
    for (int i = 0; i < 8; i++)
      open_posted(env, l[i%2], 16'h1200 + 16'(i), i % 3, 65536, x[i], 12 + i % 3, i * 100);
    for (int round = 0; round < 4; round++) begin
      all.delete();
      for (int i = 0; i < 8; i++) begin
        env.send_sequence(x[i], 1000 + 700 * i, 512 + 200 * (i % 4), frames, 1, 1, 0);
        foreach (frames[k]) all.push_back(frames[k]);
      end
      foreach (all[k]) env.send(all[k]);
    end
    env.wait_quiet(1000000);
    env.check_counters();
  endtask

  // ---- Rate ----------------------------------------------------------------------------------
  // Back-to-back 128-byte frames across every exchange: single-frame sequences
  // on seven of eight exchanges, 4-frame sequences interleaved one frame per
  // round on the eighth, so an eighth of the exchanges have a sequence open.
  static task rate_phase(Env env, Xchg x[$], string label, output real measured);
    Frame frames[$];
    Frame multi[$];
    Frame all[$];
    for (int round = 0; round < 4; round++) begin
      if (round == 0) begin
        multi.delete();
        foreach (x[i]) begin
          if (i % 8 == 0) begin
            env.send_sequence(x[i], 4 * 128, 128, frames, 1, 1, 0);
            foreach (frames[k]) multi.push_back(frames[k]);
          end
        end
      end
      foreach (x[i]) begin
        if (i % 8 == 0) begin
          all.push_back(multi[(i/8)*4+round]);
        end else begin
          env.send_sequence(x[i], 128, 128, frames, 1, 1, 0);
          all.push_back(frames[0]);
        end
      end
    end
    TbStats::rx_offered = 0;
    TbStats::rx_taken   = 0;
    TbStats::rx_window  = 1'b1;
    foreach (all[i]) env.send(all[i]);
    env.wait_done(all[all.size()-1], 8000000);
    TbStats::rx_window = 1'b0;
    measured = TbStats::rx_offered == 0 ? 0.0 : real'(TbStats::rx_taken) / real'(TbStats::rx_offered);
    $display("RESULT %s: receive rate %0.4f transfers per offered cycle (%0d of %0d), %0d frames",
             label, measured, TbStats::rx_taken, TbStats::rx_offered, all.size());
  endtask

  // Opens every exchange, in batches so the unsolicited ring never fills
  static task open_all(Env env, Login l[$], ref Xchg x[$], input int ox_base);
    Xchg more;
    int  per_set[int];
    int  next_ox[int];
    x.delete();
    foreach (l[i]) next_ox[i] = ox_base;
    for (int e = 0; e < env.exch_count; e++) begin
      int who_index = e % l.size();
      Login who = l[who_index];
      bit [15:0] ox;
      int set;
      Frame f;
      do begin
        set = ref_dpi_tag_set(int'(who.s_id), next_ox[who_index], env.exch_log2);
        next_ox[who_index]++;
      end while (per_set.exists(
          set
      ) && per_set[set] >= 3);
      per_set[set] = per_set.exists(set) ? per_set[set] + 1 : 1;
      ox = 16'(next_ox[who_index] - 1);
      f = env.command_frame(who, ox, POLICY_PROCESS, 32);
      more = new(who, ox, POLICY_PROCESS);
      env.send(f);
      env.wait_modeled(f);
      more.exch = f.exch;
      more.next_seq_id = 1;
      if (f.drop != 0)
        env.error($sformatf("exchange %0d refused by the model, reason %0d", e, f.drop));
      x.push_back(more);
      if (e % 1024 == 1023) env.wait_quiet(4000000);
    end
    env.wait_quiet(4000000);
    foreach (x[i]) env.wait_bound(x[i]);
  endtask

  static task rate_run(Env env, int b_latency, bit aligned_only);
    Login l[$];
    Login one;
    Xchg x[$];
    real measured;
    int result;
    TbStats::watchdog = 40_000_000;
    env.start(.cmd_log2(12), .cpl_log2(15), .uns_log2(12));
    env.mem.b_latency_min = b_latency;
    env.mem.b_latency_max = b_latency;
    env.mac.keep_history  = 1'b0;
    for (int i = 0; i < 8; i++) begin
      env.install(i, 24'h180000 + 24'(i), env.param(), one);
      l.push_back(one);
    end
    for (int pass = 0; pass < (aligned_only ? 1 : 2); pass++) begin
      bit unaligned = pass == 1;
      open_all(env, l, x, 16'h0100 + pass * 16'h4000);
      foreach (x[i]) env.post_buffer(x[i], 4096 - 64, result, 12, unaligned ? 13 : 0, 0);
      env.wait_quiet(4000000);
      rate_phase(env, x, unaligned ? "unaligned" : "aligned", measured);
      env.wait_quiet(4000000);
      if (!unaligned)
        env.check(measured >= 0.99, $sformatf(
                  "receive rate %0.4f with aligned buffers, target one transfer per cycle", measured
                  ));
      foreach (x[i]) env.exchange_command(`CFX_CMD_CLOSE_EXCHANGE, x[i], result, 0);
      env.wait_quiet(4000000);
    end
    $display("RESULT data bursts in flight at most %0d, write-response latency %0d cycles",
             env.mem.data_in_flight_max, b_latency);
    env.check_counters();
  endtask

  static task rate(Env env);
    rate_run(env, 100, 1'b0);
  endtask

  static task r8_axi_headroom(Env env);
    rate_run(env, 100, 1'b1);
  endtask

  static task r11_write_latency(Env env);
    rate_run(env, 128, 1'b1);
  endtask

  // ---- latency --------------------------------------------------------------------------------
  // In-order frames of every size with AWREADY and WREADY always high.
  static task latency(Env env);
    Login l;
    Login random;
    Xchg  x;
    Xchg  y;
    Frame frames [$];
    env.start();
    env.mem.b_latency_min = 4;
    env.mem.b_latency_max = 4;
    env.install(1, 24'h191901, env.param(), l);
    env.install(2, 24'h191902, env.param(.random(1)), random);
    open_posted(env, l, 16'h1300, POLICY_PROCESS, 1 << 20, x, 15);
    open_posted(env, random, 16'h1301, POLICY_PROCESS, 1 << 20, y, 15);
    TbStats::clear_latency();
    for (int size = 128; size <= env.max_payload; size += 256) begin
      env.send_sequence(x, 4 * size, size, frames);
      env.wait_quiet();
    end
    env.send_sequence(x, 4 * env.max_payload, env.max_payload, frames);
    env.send_sequence(y, 4 * 512, 512, frames);
    env.send_sequence(y, 4 * env.max_payload, env.max_payload, frames);
    env.wait_quiet();
    $display("RESULT latency: %0d cut-through frames, at most %0d cycles, mean %0.1f",
             TbStats::latency_count, TbStats::latency_max,
             TbStats::latency_count ? real'(TbStats::latency_sum) / TbStats::latency_count : 0.0);
    $display("RESULT latency: %0d held frames, at most %0d cycles (known miss past 320 bytes)",
             TbStats::latency_held_count, TbStats::latency_held_max);
    env.check(TbStats::latency_count > 0, "no cut-through frame was measured");
    env.check(TbStats::latency_max <= 40, $sformatf(
              "latency %0d cycles from last beat to last W beat, target 40", TbStats::latency_max));
  endtask

  // ---- idle ---------------------------------------------------------------------------------
  static task wait_idle_check(Env env, string label);
    longint since;
    env.wait_quiet();
    if (!TbStats::enables_observed) begin
      env.error(
          "cfx_top.unit_clock_enable is not present in this build, the idle target cannot be checked");
      return;
    end
    while (TbStats::cycle - TbStats::last_activity < 1000) @(negedge env.ctrl.clk);
    since = TbStats::cycle;
    repeat (64) begin
      @(negedge env.ctrl.clk);
      if ((TbStats::enables & ~(UNIT_ENABLES'(1) << TIMER_ENABLE_BIT)) != 0) begin
        env.error($sformatf(
                  "%s: unit clock enables %b after %0d idle cycles",
                  label,
                  TbStats::enables,
                  TbStats::cycle - TbStats::last_activity
                  ));
        return;
      end
    end
    $display("RESULT idle %s: enables %b after %0d cycles without a transfer", label,
             TbStats::enables, TbStats::cycle - TbStats::last_activity);
  endtask

  static task idle(Env env);
    Login l;
    Xchg  x;
    Frame frames[$];
    env.start();
    wait_idle_check(env, "after initialisation");
    env.install(1, 24'h1A1A01, env.param(), l);
    open_posted(env, l, 16'h1400, POLICY_PROCESS, 65536, x);
    env.send_sequence(x, 8192, 2048, frames);
    wait_idle_check(env, "after traffic");
    env.send_sequence(x, 3 * 512, 512, frames, 1, 1, 0);
    env.send(frames[0]);
    wait_idle_check(env, "with a sequence open");
  endtask

  static task r12_reclaim_idle(Env env);
    Login l;
    Xchg  x;
    Frame frames[$];
    int   code;
    env.reclaim_built = 1;
    env.start();
    env.install(1, 24'h1A1A02, env.param(), l);
    env.login_command(`CFX_LOGIN_OP_REMOVE, 1, 24'h0, 0, code);
    wait_idle_check(env, "after a removal with no exchange open");
    env.install(1, 24'h1A1A02, env.param(), l);
    for (int i = 0; i < 16; i++) begin
      open_posted(env, l, 16'h1410 + 16'(i), POLICY_PROCESS, 8192, x);
      env.send_sequence(x, 3 * 512, 512, frames, 1, 1, 0);
      env.send(frames[0]);
    end
    env.wait_quiet();
    env.login_command(`CFX_LOGIN_OP_REMOVE, 1, 24'h0, 0, code);
    wait_idle_check(env, "after a removal with 16 exchanges open");
  endtask

  // ---- Context accesses ------------------------------------------------------------------------
  // Accesses of a frame class: ESB read, ESB write, SSB read, SSB write, login read
  static function int access_table(int frame_class, int access);
    int counts[11][5] = '{
        '{0, 0, 0, 0, 0},
        '{1, 0, 1, 1, 0},
        '{1, 1, 0, 1, 0},
        '{1, 1, 1, 0, 0},
        '{1, 1, 0, 0, 0},
        '{0, 1, 0, 0, 1},
        '{0, 1, 0, 1, 1},
        '{1, 1, 1, 0, 0},
        '{1, 1, 0, 0, 0},
        '{1, 1, 0, 1, 0},
        '{1, 1, 0, 0, 0}
    };
    return counts[frame_class][access];
  endfunction

  // Counted accesses of one frame against the table
  static function void check_accesses(Env env, Frame f, string what);
    int n = f.number;
    int got[5];
    if (n < 0 || f.frame_class <= 0) return;
    for (int r = 0; r < 5; r++) got[r] = 0;
    if (TbStats::context_access.exists(n)) begin
      got[0] = TbStats::context_access[n][0][0];
      got[1] = TbStats::context_access[n][0][1];
      got[2] = TbStats::context_access[n][1][0];
      got[3] = TbStats::context_access[n][1][1];
      got[4] = TbStats::context_access[n][2][0];
    end
    // the monitor gives FFFFh for accesses of no frame
    if ((n & 16'hFFFF) == 16'hFFFF) return;
    for (int r = 0; r < 5; r++)
    env.check(got[r] == access_table(f.frame_class, r), $sformatf(
              "%s, frame %0d (class %0d): access %0d counted %0d, table gives %0d",
              what,
              n,
              f.frame_class,
              r,
              got[r],
              access_table(
                  f.frame_class, r
              )
              ));
  endfunction

  // Per frame class, as the context access table of the interface specification gives them.
  static task ctx_access(Env env);
    Login l;
    Login ci;
    Xchg x;
    Xchg y;
    Frame frames[$];
    Frame sample[$];
    string names[11] = '{
        "other",
        "middle",
        "opens a sequence",
        "closes a sequence",
        "single frame",
        "opens an exchange, single",
        "opens an exchange, continues",
        "starts a sequence and ends another",
        "starts a sequence and ends a parked one",
        "next frame of a parked sequence, continues",
        "next frame of a parked sequence, closes it"
    };
    env.start();
    env.install(1, 24'h1B1B01, env.param(), l);
    open_posted(env, l, 16'h1500, POLICY_PROCESS, 1 << 20, x, 15);
    env.send_sequence(x, 6 * 512, 512, frames);
    foreach (frames[i]) sample.push_back(frames[i]);
    env.send_sequence(x, 512, 512, frames);
    sample.push_back(frames[0]);
    begin
      Frame f = env.command_frame(l, 16'h1501, POLICY_PROCESS);
      Frame g;
      Xchg  y = new(l, 16'h1502, POLICY_PROCESS);
      env.send(f);
      sample.push_back(f);
      g = env.command_frame(l, 16'h1502, POLICY_PROCESS);
      g.flags[FL_END_SEQ] = 1'b0;
      env.send(g);
      sample.push_back(g);
    end

    // continuously increasing SEQ_CNT, the frame after each boundary lost:
    // SEQ_ID 1 at 1 and 2, 2 at 4 and 5, 3 at 7, 4 at 9 and 10
    env.install(2, 24'h1B1B02, env.param(.ci(1)), ci);
    open_posted(env, ci, 16'h1510, POLICY_PROCESS, 1 << 20, y);
    begin
      Frame boundary[$];
      boundary.push_back(env.data(y, 1, 1, 0, 512, 0, 1));
      boundary.push_back(env.data(y, 1, 2, 512, 512));
      boundary.push_back(env.data(y, 2, 4, 4096, 512, 0, 1));
      boundary.push_back(env.data(y, 2, 5, 4608, 512));
      boundary.push_back(env.data(y, 3, 7, 8192, 512, 0, 1));
      boundary.push_back(env.data(y, 4, 9, 12288, 512, 0, 1));
      boundary.push_back(env.data(y, 4, 10, 12800, 512, 1));
      foreach (boundary[i]) begin
        env.send(boundary[i]);
        if (i >= 2) sample.push_back(boundary[i]);
      end
    end
    env.wait_quiet();
    if (!TbStats::tracker_observed) begin
      env.error(
          "the sequence tracker monitor is not present in this build, context accesses cannot be counted");
      return;
    end
    foreach (sample[i]) begin
      int n = sample[i].number;
      int c = sample[i].frame_class;
      int got[5];
      if (n < 0 || c <= 0) continue;
      for (int r = 0; r < 5; r++) got[r] = 0;
      if (TbStats::context_access.exists(n)) begin
        got[0] = TbStats::context_access[n][0][0];
        got[1] = TbStats::context_access[n][0][1];
        got[2] = TbStats::context_access[n][1][0];
        got[3] = TbStats::context_access[n][1][1];
        got[4] = TbStats::context_access[n][2][0];
      end
      $display("RESULT context accesses, %s: ESB r%0d w%0d, SSB r%0d w%0d, login r%0d", names[c],
               got[0], got[1], got[2], got[3], got[4]);
      for (int r = 0; r < 5; r++)
      env.check(got[r] == access_table(c, r), $sformatf(
                "frame %0d (%s): access %0d counted %0d, table gives %0d",
                n,
                names[c],
                r,
                got[r],
                access_table(
                    c, r
                )
                ));
    end
    for (int c = 1; c < 11; c++) begin
      bit seen = 1'b0;
      foreach (sample[i]) if (sample[i].frame_class == c) seen = 1'b1;
      env.check(seen, $sformatf("no frame of the class \"%s\" was sampled", names[c]));
    end
  endtask

  static task r10_ram_access(Env env);
    ctx_access(env);
    if (TbStats::ram_reads.num() == 0 && TbStats::ram_writes.num() == 0)
      env.error("no cfx_ram_sp access observed, the per-RAM counts cannot be reported");
    foreach (TbStats::ram_reads[path])
      $display(
          "RESULT RAM %s: %0d reads, %0d writes",
          path,
          TbStats::ram_reads[path],
          TbStats::ram_writes.exists(
              path
          ) ? TbStats::ram_writes[path] : 0
      );
  endtask

  // ---- reset ---------------------------------------------------------------------------------
  // Reset in mid-traffic, then an access on every port in the first cycle after reset.
  static task reset(Env env);
    Login l;
    Xchg x;
    Frame frames[$];
    Frame f;
    bit [31:0] value;
    longint none[$];
    env.start();
    env.mem.backpressure(20);
    env.install(1, 24'h1C1C01, env.param(), l);
    open_posted(env, l, 16'h1600, POLICY_PROCESS, 65536, x);
    env.send_sequence(x, 16 * 2048, 2048, frames);
    repeat (150) @(negedge env.ctrl.clk);
    env.reset_block(5);

    // first cycle after reset: a frame is offered, APB is read, AXI is ready
    f = env.firmware_frame(RCTL_ELS_REQUEST, TYPE_ELS, 24'hFFFFFE, env.port_id, 200);
    f.model_at_accept = 1'b1;
    env.send(f);
    env.reg_read(`CFX_REG_ID, value);
    env.check(value == `CFX_REG_ID_VALUE, $sformatf("ID reads %08h right after reset", value));
    env.wait_init();
    env.setup();
    env.wait_done(f);
    env.install(1, 24'h1C1C01, env.param(), l);
    open_posted(env, l, 16'h1600, POLICY_PROCESS, 65536, x);
    env.send_sequence(x, 4 * 2048, 2048, frames);
    env.wait_quiet();
    env.check_counters();

    // a second reset while commands are queued
    env.host.submit(`CFX_CMD_CLOSE_EXCHANGE, x.rx_id, env.tag_next, 0, 0, 0, 0, none);
    env.tag_next++;
    env.reset_block(3);
    env.wait_init();
    env.setup();
    env.install(2, 24'h1C1C02, env.param(), l);
    open_posted(env, l, 16'h1601, POLICY_PROCESS, 65536, x);
    env.send_sequence(x, 2 * 2048, 2048, frames);
  endtask

  // ---- sizes ---------------------------------------------------------------------------------
  // Exchange, login and sequence counts and the largest frame of this build.
  static task sizes(Env env);
    Login l[$];
    Login one;
    Frame f;
    int code;
    int per_set[int];
    int next_ox[int];
    env.start(.cmd_log2(8), .cpl_log2(13), .uns_log2(12));
    for (int i = 0; i < env.login_count; i++) begin
      env.install(i, 24'h400000 + 24'(i), env.param(.rx_size(2112), .concurrent(255)), one);
      l.push_back(one);
      next_ox[i] = 16;
    end
    env.login_command(`CFX_LOGIN_OP_INSTALL, env.login_count, 24'h4F0000, env.param(), code);

    // every ESB index, with at most three keys in a tag set
    for (int e = 0; e < env.exch_count; e++) begin
      int who = e % l.size();
      int set;
      do begin
        set = ref_dpi_tag_set(int'(l[who].s_id), next_ox[who], env.exch_log2);
        next_ox[who]++;
      end while (per_set.exists(
          set
      ) && per_set[set] >= 3);
      per_set[set] = per_set.exists(set) ? per_set[set] + 1 : 1;
      f = env.command_frame(l[who], 16'(next_ox[who] - 1), POLICY_PROCESS, 16);
      env.send(f);
      if (e % 1024 == 1023) env.wait_quiet(4000000);
    end
    env.wait_quiet(4000000);
    f = env.command_frame(l[0], 16'hFFF0, POLICY_PROCESS, 16);
    env.send_wait(f);
    env.expect_drop(f, 6, "no free ESB index");
    env.wait_quiet();
    env.check_counters();
  endtask

  static task sizes_payload(Env env);
    Login l[$];
    Login one;
    Xchg x[$];
    Xchg more;
    Frame frames[$];
    int logins_needed;
    env.start(.uns_log2(12));
    logins_needed = env.seq_count / 200 + 1;
    for (int i = 0; i < logins_needed; i++) begin
      env.install(i, 24'h410000 + 24'(i), env.param(.rx_size(2112), .concurrent(200)), one);
      l.push_back(one);
    end

    // largest frame and one past it
    open_posted(env, l[0], 16'h0001, POLICY_PROCESS, 65536, more);
    env.send_sequence(more, 2 * env.max_payload, env.max_payload, frames);
    env.send_sequence(more, 2 * env.max_payload, env.max_payload, frames, 1, 1, 0);
    frames[0].payload = new[env.max_payload + 4] (frames[0].payload);
    send_all(env, frames);
    env.wait_quiet();
    env.check_counters();

    // every sequence status block in use, then one more
    for (int i = 0; i < env.seq_count + 1; i++) begin
      Frame f = env.command_frame(l[i/200], 16'h1000 + 16'(i), POLICY_PROCESS, 16);
      f.flags[FL_END_SEQ] = 1'b0;
      env.send(f);
      if (i % 1024 == 1023) env.wait_quiet(4000000);
    end
    env.wait_quiet(4000000);
    env.check_counters();
  endtask

  // ---- random ----------------------------------------------------------------------------------
  // Random logins, policies, sizes and faults on a fixed seed. With gaps, the
  // timer runs and some exchanges pause past their timeouts before their
  // remaining frames.
  static task random_traffic(Env env, bit gaps);
    Login l[$];
    Login one;
    Xchg x[$];
    Xchg more;
    Frame frames[$];
    Frame flat[$];
    int first[$];
    int last[$];
    int next[$];
    int cut[$];
    int left;
    int result;
    int paused;
    int rx_sizes[3] = '{512, 1024, 2112};
    env.mac.gap_percent = 10;
    if (gaps) env.timing_slack = 4000;
    env.start(.cmd_log2(8), .cpl_log2(13), .uns_log2(12));
    // without gaps the model keeps every sequence open, so the tick stops
    if (gaps) env.set_tick(64);
    else env.set_tick(0);
    env.mem.backpressure(15);
    env.mem.b_latency_max = 60;
    for (int i = 0; i < 6; i++) begin
      bit [23:0] s_id = 24'h500000 + 24'($urandom_range(255) << 8) + 24'(i);
      bit [63:0] p = env.param(
          .rx_size(rx_sizes[$urandom_range(2)]),
          .concurrent($urandom_range(255, 4)),
          .per_exch($urandom_range(2, 1)),
          .mask($urandom_range(7, 1)),
          .random($urandom_range(1)),
          .ci($urandom_range(1))
      );
      if (gaps) p[`CFX_LP_E_D_TOV] = 16'($urandom_range(600, 300));
      env.install(i, s_id, p, one);
      l.push_back(one);
    end
    for (int round = 0; round < 3; round++) begin
      x.delete();
      flat.delete();
      first.delete();
      last.delete();
      next.delete();
      cut.delete();
      for (int i = 0; i < 24; i++) begin
        Login who = l[$urandom_range(l.size()-1)];
        env.open_exchange(who, 16'h0100 * (round + 1) + 16'(i), $urandom_range(2), more);
        if (more.exch < 0) continue;
        if ($urandom_range(3) != 0)
          env.post_buffer(more, 65536, result, $urandom_range(14, 12), $urandom_range(300));
        x.push_back(more);
      end
      env.wait_quiet();

      // per exchange a run of frames with faults, then interleaved
      foreach (x[i]) begin
        int sequences = $urandom_range(3, 1);
        first.push_back(flat.size());
        for (int s = 0; s < sequences; s++) begin
          int frame_bytes = $urandom_range(x[i].login.rx_size(), 16);
          int total = frame_bytes * $urandom_range(6, 1) - $urandom_range(frame_bytes - 1);
          env.send_sequence(x[i], total, frame_bytes, frames, $urandom_range(3) != 0, 1, 0);
          if (x[i].login.random_offset() && $urandom_range(1)) begin
            int n = frames.size();
            longint offsets[$];
            foreach (frames[k]) offsets.push_back(frames[k].parameter_);
            for (int k = 0; k < n; k++) frames[k].parameter_ = 32'(offsets[n-1-k]);
          end
          foreach (frames[k]) begin
            int roll = $urandom_range(99);
            if (roll < 4) continue;
            if (roll < 8) flat.push_back(corrupt(frames[k], $urandom_range(7)));
            flat.push_back(frames[k]);
            if (roll >= 95) flat.push_back(frames[k].copy());
          end
        end
        last.push_back(flat.size());
        next.push_back(first[first.size()-1]);
        cut.push_back(flat.size());
        if (gaps && $urandom_range(3) == 0 && last[i] - first[i] >= 2)
          cut[i] = $urandom_range(last[i] - 1, first[i] + 1);
      end
      left = 0;
      foreach (cut[i]) left += cut[i] - first[i];
      while (left > 0) begin
        foreach (next[i]) begin
          int burst = $urandom_range(3, 1);
          while (burst > 0 && next[i] < cut[i]) begin
            env.send(flat[next[i]]);
            next[i]++;
            burst--;
            left--;
          end
        end
      end

      // paused exchanges wait longer than E_D_TOV, and until every open
      // sequence of theirs has timed out
      paused = 0;
      foreach (x[i]) if (cut[i] != last[i]) paused++;
      if (paused > 0) begin
        while (!env.mac.idle_now()) @(negedge env.ctrl.clk);
        wait_cycles(env, 64 * 601);
        foreach (x[i]) if (cut[i] != last[i]) wait_expired(env, x[i]);
      end
      if (paused > 0) begin
        env.note($sformatf("round %0d: %0d exchanges paused past their timeouts", round, paused));
        foreach (x[i])
        while (next[i] < last[i]) begin
          env.send(flat[next[i]]);
          next[i]++;
        end
      end
      env.wait_quiet(2000000);
      env.check_counters();
      foreach (x[i]) env.close_exchange(x[i]);
      env.wait_quiet();
    end
  endtask

  // ---- Review findings ----------------------------------------------------------------------------
  // Post buffer, abort and close in the window of a maximum-size frame, and a
  // timer check under a frame that is arriving.
  static task r1_stale_writeback(Env env);
    Login l;
    Xchg  ring;
    Xchg  data;
    Xchg  closing;
    Frame frames  [$];
    Frame f;
    int   result;
    int   beats;
    env.timer_built = 1;
    env.start();
    env.set_tick(8);
    env.install(1, 24'h1D1D01, env.param(.edtov(25)), l);
    beats = (env.max_payload + 31) / 32;

    // post buffer during a frame of a sequence that started in the ring
    env.open_exchange(l, 16'h1700, POLICY_PROCESS, ring);
    env.send_sequence(ring, 3 * env.max_payload, env.max_payload, frames, 0, 1, 0);
    env.send(frames[0]);
    frames[1].stall_after = beats / 2;
    env.send(frames[1]);
    while (!frames[1].stalled) @(negedge env.ctrl.clk);
    env.post_buffer(ring, 65536, result);
    repeat (200) @(negedge env.ctrl.clk);
    frames[1].resume = 1'b1;
    env.send(frames[2]);
    env.send_sequence(ring, 2 * 1024, 1024, frames);
    env.wait_quiet();

    // abort during a frame of a data sequence: the frame is dropped at its end pass
    open_posted(env, l, 16'h1701, POLICY_PROCESS, 65536, data);
    env.send_sequence(data, 3 * env.max_payload, env.max_payload, frames, 1, 1, 0);
    env.send(frames[0]);
    frames[1].stall_after = beats - 2;
    env.send(frames[1]);
    while (!frames[1].stalled) @(negedge env.ctrl.clk);
    env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, data, result);
    frames[1].resume = 1'b1;
    env.send(frames[2]);
    env.wait_quiet();

    // close during a frame: dropped at its end pass
    open_posted(env, l, 16'h1702, POLICY_PROCESS, 65536, closing);
    env.send_sequence(closing, 2 * env.max_payload, env.max_payload, frames, 1, 1, 0);
    frames[0].stall_after = 3;
    env.send(frames[0]);
    while (!frames[0].stalled) @(negedge env.ctrl.clk);
    env.close_exchange(closing);
    frames[0].resume = 1'b1;
    env.wait_quiet();

    // a frame stalled well past E_D_TOV in its window keeps its sequence alive,
    // while an idle sequence times out
    open_posted(env, l, 16'h1703, POLICY_DISCARD_SEQ, 65536, data);
    env.send_sequence(data, 3 * 1024, 1024, frames, 1, 1, 0);
    env.send(frames[0]);
    frames[1].stall_after = 2;
    env.send(frames[1]);
    while (!frames[1].stalled) @(negedge env.ctrl.clk);
    repeat (1500) @(negedge env.ctrl.clk);
    frames[1].resume = 1'b1;
    env.send(frames[2]);
    open_posted(env, l, 16'h1704, POLICY_DISCARD_SEQ, 65536, closing);
    env.send_sequence(closing, 3 * 1024, 1024, frames, 1, 1, 0);
    env.send(frames[0]);
    env.wait_done(frames[0]);
    repeat (1500) @(negedge env.ctrl.clk);
    env.send(frames[1]);
    env.wait_quiet();
    env.check_counters();
  endtask

  // Timeout followed by the late frame, and a lost last frame before the next
  // sequence in continuously increasing SEQ_CNT mode.
  static task r2_late_frame(Env env);
    Login normal;
    Login ci;
    Xchg  x;
    Frame frames [$];
    Frame late;
    env.timer_built = 1;
    env.start();
    env.set_tick(16);
    env.install(1, 24'h1E1E01, env.param(.edtov(50)), normal);
    env.install(2, 24'h1E1E02, env.param(.ci(1), .edtov(50)), ci);
    for (int policy = 0; policy < 3; policy++) begin
      open_posted(env, ci, 16'h1800 + 16'(policy), policy, 65536, x);
      env.send_sequence(x, 4 * 512, 512, frames, 1, 1, 0);
      late = frames[3];
      frames.delete(3);
      send_all(env, frames);
      env.send_sequence(x, 2 * 512, 512, frames);
      env.wait_quiet();
      env.check_counters();
    end
    for (int policy = 0; policy < 3; policy++) begin
      open_posted(env, normal, 16'h1810 + 16'(policy), policy, 65536, x);
      env.send_sequence(x, 4 * 512, 512, frames, 1, 1, 0);
      late = frames[3];
      frames.delete(3);
      send_all(env, frames);
      env.wait_quiet();
      repeat (3000) @(negedge env.ctrl.clk);
      env.send(late);
      env.wait_quiet();
      env.check_counters();
    end
  endtask

  // CRC-bad frames with corrupt Parameter and SEQ_CNT in both offset modes.
  static task r3_crc_header(Env env);
    Login ci;
    Login random;
    Xchg  x;
    Frame frames [$];
    Frame f;
    env.start();
    env.install(1, 24'h1F1F01, env.param(.ci(1)), ci);
    env.install(2, 24'h1F1F02, env.param(.random(1)), random);

    open_posted(env, ci, 16'h1900, POLICY_DISCARD_EXCH, 65536, x);
    env.send_sequence(x, 6 * 2048, 2048, frames, 1, 1, 0);
    env.send(frames[0]);
    env.send(frames[1]);
    f = corrupt(frames[2], 0);
    env.send(f);
    env.send(frames[2]);
    f = corrupt(frames[3], 1);
    env.send(f);
    env.send(frames[3]);
    env.send(frames[4]);
    env.send(frames[5]);
    env.wait_quiet();
    env.check_counters();

    open_posted(env, random, 16'h1901, POLICY_DISCARD_EXCH, 65536, x);
    env.send_sequence(x, 6 * 2048, 2048, frames, 1, 1, 0);
    foreach (frames[i]) frames[i].parameter_ = 32'((5 - i) * 2048);
    for (int i = 0; i < 6; i++) begin
      if (i > 0) begin
        f = corrupt(frames[i], 0);
        f.parameter_ = frames[0].parameter_;
        env.send(f);
        f = corrupt(frames[i], 1);
        env.send(f);
      end
      env.send(frames[i]);
    end
    env.wait_quiet();
    env.check_counters();
  endtask

  // Discard Exchange with a lost last frame, then a stream of one-frame sequences.
  static task r4_held_bound(Env env);
    Login l;
    Xchg  x;
    Frame frames[$];
    env.timer_built = 1;
    env.start();
    env.set_tick(8);
    env.install(1, 24'h202001, env.param(.edtov(100)), l);
    open_posted(env, l, 16'h1A00, POLICY_DISCARD_EXCH, 65536, x);
    env.send_sequence(x, 3 * 512, 512, frames, 1, 1, 0);
    env.send(frames[0]);
    env.send(frames[1]);
    for (int i = 0; i < 6; i++) env.send_sequence(x, 256, 256, frames);
    env.wait_quiet();
    env.check_counters();
    repeat (2000) @(negedge env.ctrl.clk);
    env.wait_quiet();
    env.check_counters();
  endtask

  // Slot reuse before reclaim and an OX_ID reused at once after re-login.
  static task r5_slot_reuse(Env env);
    Login a;
    Login b;
    Xchg  old_x [3];
    Xchg  fresh;
    Frame frames[$];
    Frame f;
    int   code;
    env.start();
    env.install(7, 24'h212101, env.param(), a);
    for (int i = 0; i < 3; i++)
      open_posted(env, a, 16'h1B00 + 16'(i), POLICY_PROCESS, 8192, old_x[i]);
    env.login_command(`CFX_LOGIN_OP_REMOVE, 7, 24'h0, 0, code);
    env.install(7, 24'h212102, env.param(), b);
    env.send_sequence(old_x[0], 512, 512, frames);
    f = env.data(old_x[1], 1, 0, 0, 64, 1, 1, 0);
    env.send(f);
    for (int i = 0; i < 3; i++) env.open_exchange(b, 16'h1B00 + 16'(i), POLICY_PROCESS, fresh);
    env.wait_quiet();
    env.check_counters();

    // re-login and reuse of an OX_ID at once
    env.login_command(`CFX_LOGIN_OP_RELOGIN, 7, 24'h0, 0, code);
    env.open_exchange(b, 16'h1B01, POLICY_PROCESS, fresh);
    env.wait_quiet();
    env.check_counters();
    for (int i = 0; i < 3; i++) env.close_exchange(old_x[i]);
  endtask

  // Tag forwarding: a command with first-burst data right behind it, two
  // commands to one set back to back, a close racing an insert, set and CAM full.
  static task r6_tag_forwarding(Env env);
    Login l;
    Xchg x[$];
    Xchg more;
    Xchg burst;
    bit [15:0] ox_ids[$];
    Frame f;
    Frame frames[$];
    int tag;
    longint none[$];
    env.start();
    env.install(1, 24'h222201, env.param(), l);
    colliding(env, l.s_id, 16'h2000, 26, ox_ids);

    // command and first-burst data back to back
    burst = new(l, 16'h2FFF, POLICY_PROCESS);
    f = env.command_frame(l, 16'h2FFF, POLICY_PROCESS);
    env.send(f);
    burst.next_seq_id = 1;
    env.send_sequence(burst, 2 * 256, 256, frames, 0);
    env.wait_modeled(f);
    burst.exch = f.exch;
    env.wait_bound(burst);

    // two commands to one set back to back
    for (int i = 0; i < 2; i++) begin
      f = env.command_frame(l, ox_ids[i], POLICY_PROCESS);
      env.send(f);
    end
    env.wait_quiet();
    for (int i = 0; i < 2; i++) begin
      more = new(l, ox_ids[i], POLICY_PROCESS);
      more.exch = ref_dpi_exchange_find(int'(l.s_id), int'(ox_ids[i]));
      env.wait_bound(more);
      x.push_back(more);
    end

    // a close racing an open in the same set
    tag = env.tag_next++;
    env.host.submit(`CFX_CMD_CLOSE_EXCHANGE, x[0].rx_id, tag, 0, 0, 0, 0, none);
    f = env.command_frame(l, ox_ids[2], POLICY_PROCESS);
    env.send(f);
    env.wait_quiet();

    // fill the set and the CAM: 4 ways and 16 entries hold 20 keys
    for (int i = 3; i < 26; i++) begin
      f = env.command_frame(l, ox_ids[i], POLICY_PROCESS);
      env.send(f);
    end
    env.wait_quiet();
    env.check_counters();
  endtask

  // A last-sequence sequence ends the exchange; the OX_ID is reused at once.
  static task r9_oxid_reuse(Env env);
    Login l;
    Xchg  x;
    Xchg  again;
    Frame frames[$];
    Frame f;
    env.start();
    env.install(1, 24'h242401, env.param(), l);
    open_posted(env, l, 16'h1D00, POLICY_PROCESS, 65536, x);
    env.send_sequence(x, 2 * 1024, 1024, frames, 1, 1, 0);
    frames[1].flags[FL_LAST_SEQ] = 1'b1;
    send_all(env, frames);
    f = env.command_frame(l, 16'h1D00, POLICY_PROCESS);
    env.send(f);
    again = new(l, 16'h1D00, POLICY_PROCESS);
    again.next_seq_id = 1;
    env.send_sequence(again, 2 * 1024, 1024, frames, 0);
    env.wait_modeled(f);
    again.exch = f.exch;
    env.wait_bound(again);
    env.check(again.rx_id != x.rx_id, $sformatf(
              "new exchange got RX_ID %04h of the ended one", again.rx_id));
    env.wait_quiet();
    env.close_exchange(x);
    env.send_sequence(again, 1024, 1024, frames);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(again);
  endtask

  // ---- Second review cases ----------------------------------------------------------------------
  // A queued command for an exchange whose login is removed acts only on that exchange.
  static task c2_command_reuse(Env env);
    Login a;
    Login b;
    Xchg old_x;
    Xchg new_x;
    Frame frames[$];
    longint pages[$];
    int code;
    int tag_post;
    int tag_close;
    int result;
    env.start();
    env.install(1, 24'h252501, env.param(), a);
    env.install(2, 24'h252502, env.param(), b);
    env.open_exchange(a, 16'h1E00, POLICY_PROCESS, old_x);
    env.wait_quiet();
    env.reg_write(`CFX_REG_CONTROL, 32'h1);
    env.host.alloc_pages(2, 12, pages);
    tag_post = env.tag_next++;
    // The post waits in the ring until commands are enabled, after the remove
    // has terminated its exchange, so the model takes it only then.
    env.host.submit(`CFX_CMD_POST_BUFFER, old_x.rx_id, tag_post, 8192, 12, 0,
                    env.host.alloc_scatter(2), pages, 0, 0, -1, 1);
    env.login_command(`CFX_LOGIN_OP_REMOVE, 1, 24'h0, 0, code);
    env.open_exchange(b, 16'h1E00, POLICY_PROCESS, new_x);
    env.check(new_x.rx_id != old_x.rx_id,
              "a new exchange got the RX_ID of an exchange not yet closed");
    env.host.model_deferred();
    env.reg_write(`CFX_REG_CONTROL, 32'h3);
    env.wait_command(tag_post, result);
    env.send_sequence(new_x, 2 * 512, 512, frames, 0);
    env.wait_quiet();
    tag_close = env.tag_next++;
    env.host.submit(`CFX_CMD_CLOSE_EXCHANGE, old_x.rx_id, tag_close, 0, 0, 0, 0, pages);
    env.wait_command(tag_close, result);
    env.send_sequence(new_x, 512, 512, frames, 0);
    env.wait_quiet();
    env.check_counters();
  endtask

  // Two frames lost at a sequence boundary in continuously increasing mode.
  static task c3_boundary_loss(Env env);
    Login ci;
    Xchg  x;
    Frame a  [$];
    Frame b  [$];
    env.timer_built = 1;
    env.start();
    env.set_tick(16);
    env.install(1, 24'h262601, env.param(.ci(1), .edtov(40)), ci);
    open_posted(env, ci, 16'h1F00, POLICY_DISCARD_SEQ, 65536, x);
    env.send_sequence(x, 10 * 256, 256, a, 1, 1, 0);
    env.send_sequence(x, 10 * 256, 256, b, 1, 1, 0);
    a.delete(9);
    b.delete(0);
    send_all(env, a);
    send_all(env, b);
    env.wait_quiet();
    env.check_counters();

    // only the last frame of A lost, A times out before B starts: B is whole
    open_posted(env, ci, 16'h1F01, POLICY_DISCARD_SEQ, 65536, x);
    env.send_sequence(x, 10 * 256, 256, a, 1, 1, 0);
    env.send_sequence(x, 10 * 256, 256, b, 1, 1, 0);
    a.delete(9);
    send_all(env, a);
    env.wait_quiet();
    repeat (2500) @(negedge env.ctrl.clk);
    send_all(env, b);
    env.wait_quiet();
    env.check_counters();
  endtask

  // The first frame of a later sequence, CRC-bad with offset 0, must not
  // overwrite accepted bytes; an in-order first frame still meets the latency.
  static task c5_first_frame_offset(Env env);
    Login l;
    Xchg  x;
    Frame frames[$];
    Frame f;
    env.start();
    env.mem.b_latency_min = 4;
    env.mem.b_latency_max = 4;
    env.install(1, 24'h272701, env.param(), l);
    open_posted(env, l, 16'h2000, POLICY_PROCESS, 1 << 20, x, 15);
    env.send_sequence(x, 32768, 2048, frames);
    env.wait_quiet();
    env.send_sequence(x, 4 * 2048, 2048, frames, 1, 1, 0);
    f = corrupt(frames[0], 0);
    env.send(f);
    send_all(env, frames);
    env.wait_quiet();
    TbStats::clear_latency();
    env.send_sequence(x, 2 * env.max_payload, env.max_payload, frames);
    env.wait_quiet();
    env.check_counters();
    $display("RESULT first-frame latency: %0d cut-through frames, at most %0d cycles",
             TbStats::latency_count, TbStats::latency_max);
    env.check(TbStats::latency_count >= 2, $sformatf(
              "only %0d of 2 in-order frames were cut through", TbStats::latency_count));
    env.check(TbStats::latency_max <= 40, $sformatf(
              "first-frame latency %0d cycles, target 40", TbStats::latency_max));
  endtask

  // ---- Counterexample notation -------------------------------------------------------------
  // A frame as the model counterexamples write it. First-sequence frames carry
  // RX_ID FFFFh, the others the RX_ID of the exchange.
  static function Frame cx(Env env, Xchg x, int seq_id, int cnt, bit sof, bit fs, bit ls, bit es,
                           longint ro, int length);
    Frame f = env.data(x, 8'(seq_id), 16'(cnt), ro, length, es, sof, !fs, 1);
    f.flags[FL_FIRST_SEQ] = fs;
    f.flags[FL_LAST_SEQ]  = ls;
    return f;
  endfunction

  // Sends the frame that opens x and waits for the RX_ID of the new exchange
  static task opener(Env env, Xchg x, Frame f);
    env.send(f);
    env.wait_modeled(f);
    env.check(f.opened != 0, $sformatf("%s opens no exchange in the model", f.describe()));
    if (f.opened == 0) return;
    x.exch = f.exch;
    env.wait_bound(x);
  endtask

  static task expect_frame(Env env, Frame f, int reason, string what);
    env.send_wait(f);
    env.expect_drop(f, reason, what);
  endtask

  // Opens exchanges of filler logins, each with one open sequence, until
  // free_left sequence status blocks are free. The first is returned bound.
  static task fill_sequences(Env env, int free_left, output Xchg first);
    Login filler;
    int slot = 100;
    int left = 0;
    bit [15:0] ox = 16'h4000;
    first = null;
    while (ref_dpi_open_sequences() < env.seq_count - free_left) begin
      Frame f;
      if (left == 0) begin
        env.install(slot, 24'h6A0000 + 24'(slot), env.param(.concurrent(200)), filler);
        slot++;
        left = 200;
      end
      f = env.command_frame(filler, ox, POLICY_PROCESS, 16);
      f.flags[FL_END_SEQ] = 1'b0;
      ox++;
      left--;
      if (first == null) begin
        first = new(filler, f.ox_id, POLICY_PROCESS);
        opener(env, first, f);
        first.next_seq_id = 8'h00;
      end else begin
        env.send(f);
        env.wait_modeled(f);
      end
      if (ox[9:0] == 0) env.wait_quiet(4000000);
    end
    env.wait_quiet(4000000);
  endtask

  // Ends the open sequence of a filler exchange, which frees its block
  static task release_sequence(Env env, Xchg filler);
    Frame f = env.data(filler, 8'h00, 16'h1, 0, 16, 1, 0, 1, 0);
    env.send_wait(f);
    env.expect_drop(f, 0, "end frame of a filler sequence");
  endtask

  static task timed_start(Env env);
    env.timer_built = 1;
    env.start();
    env.set_tick(8);
  endtask

  // E_D_TOV of 25 ticks of 8 cycles, with margin for the wheel
  static task wait_timeout(Env env);
    env.wait_quiet();
    repeat (3000) @(negedge env.ctrl.clk);
  endtask

  // ---- Sequence rules model counterexamples ------------------------------------------------
  // Oversize first frame opens the exchange with the loss.
  static task model_s1(Env env);
    Login l;
    Xchg  x;
    Frame f1;
    Frame f2;
    Frame copy;
    env.start();
    env.install(1, 24'h310001, env.param(), l);
    x  = new(l, 16'h0100, POLICY_PROCESS);
    f1 = cx(env, x, 1, 0, 1, 1, 0, 0, 0, 2200);
    opener(env, x, f1);
    env.expect_drop(f1, 8, "first frame over the size");
    copy = f1.copy();
    expect_frame(env, copy, 9, "copy of the oversize first frame");
    f2 = cx(env, x, 1, 1, 0, 1, 0, 1, 2200, 256);
    expect_frame(env, f2, 0, "second frame of the sequence");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // Refused sequence reported once.
  static task model_s2(Env env);
    Login l;
    Xchg  x;
    Frame f;
    timed_start(env);
    env.install(1, 24'h310002, env.param(.per_exch(1), .edtov(25)), l);
    x = new(l, 16'h0100, POLICY_DISCARD_SEQ);
    opener(env, x, cx(env, x, 1, 0, 1, 1, 0, 0, 0, 256));
    expect_frame(env, cx(env, x, 2, 0, 1, 0, 0, 0, 0, 256), 11, "F3 over the limit");
    wait_timeout(env);
    expect_frame(env, cx(env, x, 2, 1, 0, 0, 0, 1, 256, 256), 12, "F4 opens SEQ_ID 2 discarding");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // Refused frame advances the exchange SEQ_CNT.
  static task model_s3(Env env);
    Login l;
    Xchg  x;
    Xchg  y;
    Frame f2;
    Frame g;
    env.start();
    env.install(1, 24'h310003, env.param(.concurrent(1), .per_exch(1), .ci(1)), l);
    x = new(l, 16'h0100, POLICY_DISCARD_SEQ);
    opener(env, x, cx(env, x, 1, 0, 1, 1, 0, 1, 0, 256));
    y = new(l, 16'h0200, POLICY_PROCESS);
    g = env.command_frame(l, 16'h0200, POLICY_PROCESS);
    g.flags[FL_END_SEQ] = 1'b0;
    opener(env, y, g);
    f2 = cx(env, x, 2, 1, 1, 0, 0, 0, 256, 256);
    expect_frame(env, f2, 11, "F2 over the concurrent-sequence limit");
    expect_frame(env, env.data(y, 8'h00, 16'h1, 0, 16, 1, 0, 1, 0), 0, "second exchange ends");
    expect_frame(env, f2.copy(), 10, "copy of F2 behind the exchange SEQ_CNT");
    expect_frame(env, cx(env, x, 2, 2, 0, 0, 0, 1, 512, 256), 12, "F3 opens SEQ_ID 2 discarding");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
    env.close_exchange(y);
  endtask

  // Refusal applies Discard Exchange.
  static task model_s4(Env env);
    Login l;
    Xchg  x;
    Xchg  filler;
    env.start(.uns_log2(12));
    env.install(1, 24'h310004, env.param(), l);
    x = new(l, 16'h0100, POLICY_DISCARD_EXCH);
    opener(env, x, cx(env, x, 1, 0, 1, 1, 0, 1, 0, 256));
    fill_sequences(env, 0, filler);
    expect_frame(env, cx(env, x, 2, 0, 1, 0, 0, 1, 0, 256), 11, "F2 with no free block");
    release_sequence(env, filler);
    expect_frame(env, cx(env, x, 3, 0, 1, 0, 1, 1, 0, 256), 12, "F3 of the discarded exchange");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // Both sequence places keep their ended records.
  static task model_s5(Env env);
    Login l;
    Xchg  x;
    Frame f4;
    timed_start(env);
    env.install(1, 24'h310005, env.param(.edtov(25)), l);
    x = new(l, 16'h0100, POLICY_DISCARD_SEQ);
    opener(env, x, cx(env, x, 1, 0, 1, 1, 0, 0, 0, 256));
    expect_frame(env, cx(env, x, 2, 0, 1, 0, 0, 0, 0, 256), 0, "F3");
    f4 = cx(env, x, 2, 1, 0, 0, 0, 1, 256, 256);
    expect_frame(env, f4, 0, "F4");
    wait_timeout(env);
    expect_frame(env, f4.copy(), 10, "copy of F4 after the timeout");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // Gap reported before the limit check.
  static task model_s6(Env env);
    Login l;
    Xchg  x;
    Xchg  filler;
    env.start(.uns_log2(12));
    env.install(1, 24'h310006, env.param(.per_exch(1), .ci(1)), l);
    x = new(l, 16'h0100, POLICY_DISCARD_SEQ);
    opener(env, x, cx(env, x, 1, 0, 1, 1, 0, 1, 0, 256));
    fill_sequences(env, 0, filler);
    expect_frame(env, cx(env, x, 3, 3, 0, 0, 0, 1, 768, 256), 11, "F4 with no free block");
    release_sequence(env, filler);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // Held last sequence hides the exchange end.
  static task model_s7(Env env);
    Login l;
    Xchg  x;
    timed_start(env);
    env.install(1, 24'h310007, env.param(.edtov(25)), l);
    x = new(l, 16'h0100, POLICY_DISCARD_EXCH);
    opener(env, x, cx(env, x, 1, 0, 1, 1, 0, 1, 0, 256));
    expect_frame(env, cx(env, x, 2, 0, 1, 0, 0, 0, 0, 256), 0, "F2");
    expect_frame(env, cx(env, x, 3, 0, 1, 0, 1, 1, 0, 256), 0, "F4 completes and is held");
    env.wait_quiet();
    env.check(env.host.count_entries(`CFX_CPL_SEQ_DELIVERED, x.rx_id) == 1,
              "a sequence was delivered while the older one is open");
    wait_timeout(env);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // Whole sequence lost under Discard Exchange, in both SEQ_CNT modes.
  static task model_s8(Env env);
    Login normal;
    Login ci;
    Xchg  x;
    env.start();
    env.install(1, 24'h310008, env.param(.per_exch(1)), normal);
    env.install(2, 24'h310018, env.param(.per_exch(1), .ci(1)), ci);
    x = new(normal, 16'h0100, POLICY_DISCARD_EXCH);
    opener(env, x, cx(env, x, 1, 0, 1, 1, 0, 1, 0, 256));
    expect_frame(env, cx(env, x, 3, 0, 1, 0, 1, 1, 0, 256), 0, "F3, normal mode");
    env.wait_quiet();
    env.close_exchange(x);
    x = new(ci, 16'h0101, POLICY_DISCARD_EXCH);
    opener(env, x, cx(env, x, 1, 0, 1, 1, 0, 1, 0, 256));
    expect_frame(env, cx(env, x, 3, 2, 1, 0, 1, 1, 0, 256), 12, "F3, continuously increasing");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // SEQ_ID reused while the earlier sequence is open (outside the initiator rule).
  static task model_s9(Env env);
    Login l;
    Xchg  x;
    env.start();
    env.install(1, 24'h310009, env.param(), l);
    x = new(l, 16'h0100, POLICY_DISCARD_SEQ);
    opener(env, x, cx(env, x, 1, 0, 1, 1, 0, 0, 0, 256));
    expect_frame(env, cx(env, x, 1, 0, 1, 0, 0, 0, 0, 256), 9, "F4 taken for a copy of F1");
    expect_frame(env, cx(env, x, 1, 1, 0, 0, 0, 1, 256, 256), 0, "F5 completes SEQ_ID 1");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // Late frame in normal mode (outside the in-order assumption) and in
  // continuously increasing mode.
  static task model_s10(Env env);
    Login normal;
    Login ci;
    Xchg  x;
    Frame f1;
    env.start();
    env.install(1, 24'h31000A, env.param(.per_exch(1)), normal);
    env.install(2, 24'h31001A, env.param(.per_exch(1), .ci(1)), ci);
    for (int mode = 0; mode < 2; mode++) begin
      x  = new(mode == 0 ? normal : ci, 16'h0100 + 16'(mode), POLICY_DISCARD_SEQ);
      f1 = cx(env, x, 1, 0, 1, 1, 0, 1, 0, 256);
      opener(env, x, f1);
      expect_frame(env, cx(env, x, 2, mode, 1, 0, 0, 1, 0, 256), 0, "F2");
      expect_frame(env, cx(env, x, 3, 2 * mode, 1, 0, 0, 0, 0, 256), 0, "F3");
      expect_frame(env, f1.copy(), mode == 0 ? 11 : 10, "late copy of F1");
      expect_frame(env, cx(env, x, 3, 3 * mode + (1 - mode), 0, 0, 0, 1, 256, 256), 0, "F4");
      env.wait_quiet();
      env.close_exchange(x);
    end
    env.check_counters();
  endtask

  // Copy of a first frame after the exchange was closed.
  static task model_s11(Env env);
    Login l;
    Xchg  x;
    Xchg  again;
    Frame f1;
    Frame copy;
    env.start();
    env.install(1, 24'h31000B, env.param(), l);
    x  = new(l, 16'h0100, POLICY_PROCESS);
    f1 = cx(env, x, 1, 0, 1, 1, 1, 1, 0, 256);
    opener(env, x, f1);
    env.wait_quiet();
    env.close_exchange(x);
    again = new(l, 16'h0100, POLICY_PROCESS);
    copy  = f1.copy();
    opener(env, again, copy);
    env.expect_drop(copy, 0, "copy of F1 after the close");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(again);
  endtask

  // SEQ_CNT wrap in continuously increasing mode, then the same with a frame lost.
  static task model_s12(Env env);
    Login l;
    Xchg  x;
    Frame f;
    Frame boundary[$];
    env.start();
    env.mac.keep_history = 1'b0;
    env.install(1, 24'h31000C, env.param(.ci(1)), l);
    for (int lost = 0; lost < 2; lost++) begin
      open_posted(env, l, 16'h0100 + 16'(lost), POLICY_DISCARD_EXCH, 65536, x);

      // one long sequence of empty frames brings the exchange to FFFDh
      for (int cnt = 1; cnt <= 'hFFFD; cnt++) begin
        f = cx(env, x, 9, cnt, cnt == 1, 0, 0, cnt == 'hFFFD, 0, 0);
        env.send(f);
        if (cnt >= 'hFFFA) boundary.push_back(f);
      end
      env.wait_quiet(4000000);
      f = cx(env, x, 1, 'hFFFE, 1, 0, 0, 0, 0, 256);
      expect_frame(env, f, 0, "F1");
      boundary.push_back(f);
      if (lost == 0) begin
        f = cx(env, x, 1, 'hFFFF, 0, 0, 0, 0, 256, 256);
        expect_frame(env, f, 0, "F2");
        boundary.push_back(f);
      end
      f = cx(env, x, 1, 'h0000, 0, 0, 0, 1, 512, 256);
      expect_frame(env, f, lost == 0 ? 0 : 12, "F3");
      boundary.push_back(f);
      f = cx(env, x, 2, 'h0001, 1, 0, 1, 1, 1024, 256);
      expect_frame(env, f, lost == 0 ? 0 : 12, "F4");
      boundary.push_back(f);
      env.wait_quiet();
      env.check_counters();
      env.close_exchange(x);

      // frames past 65,536 in the test keep their own counts
      if (!TbStats::tracker_observed)
        env.error("the sequence tracker monitor is not present in this build");
      foreach (boundary[i]) check_accesses(env, boundary[i], $sformatf("pass %0d", lost));
      boundary.delete();
    end
  endtask

  // ---- Context pipeline model counterexamples ----------------------------------------------
  // Back-to-back first-sequence frames of one key, then with another key between.
  static task model_p1(Env env);
    Login l;
    Xchg a;
    Xchg b;
    Frame f1;
    Frame f2;
    Frame g;
    bit [15:0] ox_ids[$];
    env.start();
    env.install(1, 24'h320001, env.param(), l);
    colliding(env, l.s_id, 16'h0200, 3, ox_ids);
    a  = new(l, ox_ids[0], POLICY_PROCESS);
    f1 = cx(env, a, 1, 0, 1, 1, 0, 0, 0, 32);
    f2 = cx(env, a, 1, 1, 0, 1, 0, 0, 32, 32);
    env.send(f1);
    env.send(f2);
    env.wait_done(f2);
    env.check(f1.opened != 0 && f2.opened == 0 && f2.exch == f1.exch,
              "the second frame of key A is not in the exchange its first frame opened");
    env.expect_drop(f2, 0, "F2 as SEQ_CNT 1 of sequence 1");
    a.exch = f1.exch;
    env.wait_bound(a);
    expect_frame(env, cx(env, a, 1, 2, 0, 0, 0, 1, 64, 32), 0, "end of sequence 1");

    // key B between the two frames of key A, all in one tag set
    a  = new(l, ox_ids[1], POLICY_PROCESS);
    b  = new(l, ox_ids[2], POLICY_PROCESS);
    f1 = cx(env, a, 1, 0, 1, 1, 0, 0, 0, 32);
    g  = cx(env, b, 1, 0, 1, 1, 0, 1, 0, 32);
    f2 = cx(env, a, 1, 1, 0, 1, 0, 1, 32, 32);
    env.send(f1);
    env.send(g);
    env.send(f2);
    env.wait_done(f2);
    env.check(f1.opened != 0 && g.opened != 0 && f2.exch == f1.exch && g.exch != f1.exch,
              "keys A and B do not have one exchange each");
    a.exch = f1.exch;
    b.exch = g.exch;
    env.wait_bound(a);
    env.wait_bound(b);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(a);
    env.close_exchange(b);
  endtask

  // A new sequence followed at once by its second frame; then after a timeout.
  static task model_p2(Env env);
    Login l;
    Xchg  x;
    Frame frames[$];
    for (int variant = 0; variant < 2; variant++) begin
      if (variant == 0) env.start();
      else timed_start(env);
      env.install(1, 24'h320002, env.param(.edtov(25)), l);
      open_posted(env, l, 16'h0100, POLICY_PROCESS, 65536, x);
      expect_frame(env, cx(env, x, 1, 0, 1, 0, 0, 0, 0, 256), 0, "sequence 1 open");
      frames.delete();
      if (variant == 0) frames.push_back(cx(env, x, 1, 1, 0, 0, 0, 1, 256, 256));
      else wait_timeout(env);
      frames.push_back(cx(env, x, 2, 0, 1, 0, 0, 0, 1024, 32));
      frames.push_back(cx(env, x, 2, 1, 0, 0, 0, 0, 1056, 32));
      send_all(env, frames);
      foreach (frames[i]) begin
        env.wait_done(frames[i]);
        env.expect_drop(frames[i], 0, $sformatf("frame %0d of the back-to-back run", i));
      end
      expect_frame(env, cx(env, x, 2, 2, 0, 0, 0, 1, 1088, 32), 0, "end of sequence 2");
      env.wait_quiet();
      env.check_counters();
      env.close_exchange(x);
    end
  endtask

  // Reclaim of one key during the opening frame of another key in its set.
  static task model_p3(Env env);
    Login l1;
    Login l2;
    Xchg  a;
    Xchg  b;
    Frame f;
    int   code;
    int   set;
    int   ox;
    env.reclaim_built = 1;
    env.start();
    env.install(1, 24'h320031, env.param(), l1);
    env.install(2, 24'h320032, env.param(), l2);
    env.open_exchange(l1, 16'h0100, POLICY_PROCESS, a);
    set = ref_dpi_tag_set(int'(l1.s_id), 'h0100, env.exch_log2);
    ox  = 0;
    while (ref_dpi_tag_set(int'(l2.s_id), ox, env.exch_log2) != set) ox++;
    b = new(l2, 16'(ox), POLICY_PROCESS);
    f = cx(env, b, 1, 0, 1, 1, 0, 0, 0, env.max_payload);
    f.stall_after = 4;
    env.send(f);
    while (!f.stalled) @(negedge env.ctrl.clk);
    env.login_command(`CFX_LOGIN_OP_REMOVE, 1, 24'h0, 0, code);
    f.resume = 1'b1;
    env.wait_done(f);
    env.check(f.opened != 0, "key B did not open its exchange");
    b.exch = f.exch;
    env.wait_bound(b);
    expect_frame(env, env.data(a, 8'h01, 16'h0, 0, 64, 1, 1), 3, "frame of key A by RX_ID");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(a);
    env.close_exchange(b);
  endtask

  // First frame with a bad CRC, then its retransmission after 0, 1 and 2 idle cycles.
  static task model_p4(Env env);
    Login l;
    Xchg  x;
    Frame bad;
    Frame good;
    env.start();
    env.install(1, 24'h320004, env.param(), l);
    for (int idle = 0; idle < 3; idle++) begin
      x = new(l, 16'h0100 + 16'(idle), POLICY_PROCESS);
      bad = cx(env, x, 1, 0, 1, 1, 0, 0, 0, 32);
      bad.crc_good = 1'b0;
      good = bad.copy();
      good.crc_good = 1'b1;
      good.idle_before = idle;
      env.send(bad);
      opener(env, x, good);
      env.expect_drop(bad, 7, "first frame with a bad CRC");
      env.expect_drop(good, 0, "retransmitted first frame");
      expect_frame(env, cx(env, x, 1, 1, 0, 0, 0, 1, 32, 32), 0, "end of the sequence");
      env.wait_quiet();
      env.close_exchange(x);
    end
    env.check_counters();
  endtask

  // Login removed and installed again during an opening frame.
  static task model_p5(Env env);
    Login l;
    Xchg  x;
    Frame f;
    int   code;
    env.start();
    env.install(1, 24'h320005, env.param(), l);
    x = new(l, 16'h0100, POLICY_PROCESS);
    f = cx(env, x, 1, 0, 1, 1, 0, 0, 0, env.max_payload);
    f.stall_after = 9;
    env.send(f);
    while (!f.stalled) @(negedge env.ctrl.clk);
    env.login_command(`CFX_LOGIN_OP_REMOVE, 1, 24'h0, 0, code);
    env.login_command(`CFX_LOGIN_OP_INSTALL, 1, l.s_id, l.param, code);
    f.resume = 1'b1;
    env.wait_done(f);
    env.expect_drop(f, 3, "opening frame whose login was removed in its window");
    env.check(f.opened == 0, "the frame opened an exchange in the model");
    opener(env, x, cx(env, x, 1, 0, 1, 1, 0, 1, 0, 256));
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // ---- Page sizes --------------------------------------------------------------------------
  // Every page shift from 12 to 16 with frames across a page boundary, and the
  // range checks of POST_BUFFER.
  static task page_shift(Env env);
    Login l;
    Xchg x;
    Frame frames[$];
    longint pages[$];
    int result;
    int tag;
    env.start();
    env.install(1, 24'h330001, env.param(), l);
    for (int shift = 12; shift <= 16; shift++) begin
      int first = (1 << shift) - 700;
      env.open_exchange(l, 16'h0100 + 16'(shift), POLICY_PROCESS, x);
      env.post_buffer(x, 4 * 2048, result, shift, first);
      env.check(result == 0, $sformatf(
                "POST_BUFFER with S = %0d failed with reason %0d", shift, result));
      env.send_sequence(x, 4 * 2048, 2048, frames);
      env.wait_quiet();
      env.close_exchange(x);
    end

    // range errors: S above 16 and below 12, F not below the page, N zero
    env.open_exchange(l, 16'h0120, POLICY_PROCESS, x);
    env.host.alloc_pages(2, 16, pages);
    tag = env.tag_next++;
    env.host.submit(`CFX_CMD_POST_BUFFER, x.rx_id, tag, 4096, 17, 0, 0, pages);
    env.wait_command(tag, result);
    env.check(result == 4, $sformatf("S = 17 gives reason %0d, expected RANGE", result));
    tag = env.tag_next++;
    env.host.submit(`CFX_CMD_POST_BUFFER, x.rx_id, tag, 4096, 11, 0, 0, pages);
    env.wait_command(tag, result);
    env.check(result == 4, $sformatf("S = 11 gives reason %0d, expected RANGE", result));
    tag = env.tag_next++;
    env.host.submit(`CFX_CMD_POST_BUFFER, x.rx_id, tag, 4096, 12, 4096, 0, pages);
    env.wait_command(tag, result);
    env.check(result == 4, $sformatf("F = 2^12 with S = 12 gives reason %0d, expected RANGE", result
              ));
    pages.delete();
    tag = env.tag_next++;
    env.host.submit(`CFX_CMD_POST_BUFFER, x.rx_id, tag, 0, 16, 0, 0, pages);
    env.wait_command(tag, result);
    env.check(result == 4, $sformatf("N = 0 gives reason %0d, expected RANGE", result));
    env.post_buffer(x, 200000, result, 16, 100);
    env.check(result == 0, $sformatf("POST_BUFFER of three 64 KB pages failed, reason %0d", result
              ));
    env.send_sequence(x, 70000, 2048, frames);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // ---- Command error precedence ------------------------------------------------------------
  static task cmd_precedence(Env env);
    Login l;
    Xchg x;
    Xchg y;
    Xchg fresh;
    Xchg ghost;
    longint pages[$];
    longint none[$];
    int result;
    int tag;
    int code;
    env.start();
    env.install(1, 24'h330002, env.param(), l);
    open_posted(env, l, 16'h0100, POLICY_PROCESS, 8192, x);
    env.host.alloc_pages(1, 12, pages);

    // entry read error before a bad opcode; the tag is whatever the read returned
    env.mem.add_error(CMD_BASE + 64 * env.host.cmd_producer, CMD_BASE + 64 * env.host.cmd_producer,
                      1'b0);
    tag = env.tag_next++;
    env.host.submit(8'h7E, 16'hFFFF, tag, 0, 0, 0, 0, none, 1);
    repeat (2000) @(negedge env.ctrl.clk);

    // opcode before RX_ID
    tag = env.tag_next++;
    env.host.submit(8'h06, 16'hFFFF, tag, 0, 0, 0, 0, none);
    env.wait_command(tag, result);
    env.check(result == 1, $sformatf("opcode and RX_ID faults give reason %0d", result));

    // RX_ID out of range before range
    tag = env.tag_next++;
    env.host.submit(`CFX_CMD_POST_BUFFER, env.exch_count, tag, 4096, 20, 0, 0, pages);
    env.wait_command(tag, result);
    env.check(result == 2, $sformatf("RX_ID and range faults give reason %0d", result));

    // range before a page list read error and an ESB that is not valid
    ghost = new(l, 16'h0999, POLICY_PROCESS);
    ghost.rx_id = (x.rx_id + 3) % env.exch_count;
    env.mem.add_error(env.host.list_next, env.host.list_next, 1'b0);
    tag = env.tag_next++;
    env.host.submit(`CFX_CMD_POST_BUFFER, ghost.rx_id, tag, 4096, 17, 0, 0, pages, 0, 1);
    env.wait_command(tag, result);
    env.check(result == 4, $sformatf("range, list and ESB faults give reason %0d", result));

    // page list read error before an ESB that is not valid
    env.mem.add_error(env.host.list_next, env.host.list_next, 1'b0);
    tag = env.tag_next++;
    env.host.submit(`CFX_CMD_POST_BUFFER, ghost.rx_id, tag, 4096, 12, 0, 0, pages, 0, 1);
    env.wait_command(tag, result);
    env.check(result == 5, $sformatf("list and ESB faults give reason %0d", result));
    tag = env.tag_next++;
    env.host.submit(`CFX_CMD_POST_BUFFER, ghost.rx_id, tag, 4096, 12, 0, 0, pages);
    env.wait_command(tag, result);
    env.check(result == 2, $sformatf("an ESB that is not valid gives reason %0d", result));

    // TERMINATED before BUSY: re-login, then a new command replaces the tag
    env.login_command(`CFX_LOGIN_OP_RELOGIN, 1, 24'h0, 0, code);
    env.open_exchange(l, 16'h0100, POLICY_PROCESS, fresh);
    env.post_buffer(x, 4096, result);
    env.check(result == 6, $sformatf("terminated exchange with a buffer gives reason %0d", result));

    // a command the host queues reject follows the entry of the one before it
    env.open_exchange(l, 16'h0101, POLICY_PROCESS, y);
    env.post_buffer(y, 8192, result, 12, 0, 0);
    tag = env.tag_next++;
    env.host.submit(8'h06, y.rx_id, tag, 0, 0, 0, 0, none);
    env.wait_command(tag, result);
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
    env.close_exchange(y);
    env.close_exchange(fresh);
  endtask

  // ---- Drop precedence ---------------------------------------------------------------------
  // Frames with two faults are counted for the first in the order of the
  // specification.
  // Software has taken every filled unsolicited slot
  static task wait_uns_consumed(Env env, int limit = 20000);
    bit [31:0] producer;
    bit [31:0] consumer;
    longint started = TbStats::cycle;
    forever begin
      env.reg_read(`CFX_REG_UNS_PRODUCER, producer);
      env.reg_read(`CFX_REG_UNS_CONSUMER, consumer);
      if (producer == consumer) break;
      if (TbStats::cycle - started > limit) begin
        env.error($sformatf(
                  "unsolicited ring not consumed within %0d cycles (producer %0d, consumer %0d)",
                  limit,
                  producer,
                  consumer
                  ));
        break;
      end
      repeat (16) @(negedge env.ctrl.clk);
    end
  endtask

  static task drop_precedence(Env env);
    Login l;
    Login other;
    Login strict;
    Xchg  x;
    Xchg  z;
    Xchg  w;
    Xchg  q;
    Xchg  ring;
    Frame f;
    int   code;
    env.start(.uns_log2(3));
    env.install(1, 24'h330003, env.param(), l);
    env.install(2, 24'h330013, env.param(), other);
    env.install(3, 24'h330023, env.param(.concurrent(1), .mask(1)), strict);
    open_posted(env, l, 16'h0100, POLICY_PROCESS, 8192, x);

    // header faults
    f = env.data(x, 1, 0, 0, 64, 1, 1);
    f.d_id = env.port_id ^ 24'h1;
    f.crc_good = 1'b0;
    expect_frame(env, f, 7, "bad CRC and D_ID");
    f = env.data(x, 1, 0, 0, 64, 1, 1);
    f.d_id = env.port_id ^ 24'h1;
    f.ox_id = 16'hFFFF;
    expect_frame(env, f, 1, "D_ID and OX_ID");
    f = env.data(x, 1, 0, 0, 64, 1, 1);
    f.ox_id = 16'hFFFF;
    f.s_id = 24'h7F7F7F;
    expect_frame(env, f, 2, "OX_ID and S_ID");
    f = env.data(x, 1, 0, 0, 64, 1, 1);
    f.s_id = 24'h7F7F7F;
    f.rx_id = 16'(env.exch_count);
    expect_frame(env, f, 3, "S_ID and RX_ID");
    f = env.data(x, 1, 0, 0, 3000, 1, 1);
    f.rx_id = 16'(env.exch_count);
    expect_frame(env, f, 4, "RX_ID and size");
    f = env.data(x, 1, 0, 0, 3000, 1, 1, 0);
    f.ox_id = 16'h0DDD;
    expect_frame(env, f, 5, "key miss and size");

    // sequence faults
    expect_frame(env, env.data(x, 1, 0, 0, 256, 0, 1), 0, "sequence 1 opens");
    expect_frame(env, env.data(x, 1, 0, 0, 3000, 0, 0), 9, "duplicate and size");
    expect_frame(env, env.data(x, 1, 1, 256, 256, 1, 0), 0, "sequence 1 ends");
    expect_frame(env, env.data(x, 1, 2, 512, 3000, 0, 0), 10, "stale and size");
    expect_frame(env, env.data(x, 2, 0, 0, 256, 0, 1), 0, "sequence 2 opens");
    expect_frame(env, env.data(x, 3, 0, 0, 256, 0, 1), 0, "sequence 3 opens");
    expect_frame(env, env.data(x, 4, 0, 0, 3000, 0, 1), 11, "limit and size");
    expect_frame(env, env.data(x, 2, 1, 8000, 300, 0, 0), 8, "past the buffer and offset");
    expect_frame(env, env.data(x, 2, 2, 1000, 256, 0, 0), 15, "offset");

    // offset before a full ring; the ring is full from 7 filled slots of 8
    env.open_exchange(l, 16'h0101, POLICY_PROCESS, ring);
    expect_frame(env, env.data(ring, 1, 0, 0, 64, 0, 1, 1), 0, "ring sequence opens");
    env.wait_quiet();
    wait_uns_consumed(env);
    env.host.uns_pause = 1'b1;
    for (int i = 0; i < 8; i++) begin
      f = env.firmware_frame(RCTL_ELS_REQUEST, TYPE_ELS, 24'hFFFFFE, env.port_id, 64);
      env.send(f);
    end
    env.wait_quiet();
    env.expect_drop(f, 14, "eighth firmware frame");
    expect_frame(env, env.data(ring, 1, 1, 4000, 64, 0, 0, 1), 15, "offset and ring full");
    expect_frame(env, env.data(ring, 1, 2, 4064, 64, 0, 0, 1), 14, "ring full");

    // an ABTS that finds the ring full aborts nothing. The model decides a
    // frame's fate before it is driven, so the ring stays full until these
    // frames have passed their end pass, and is empty again before the next.
    expect_frame(env, abts(env, ring), 14, "ABTS with the ring full");
    env.wait_quiet();
    env.host.uns_pause = 1'b0;
    wait_uns_consumed(env);
    expect_frame(env, env.data(ring, 1, 3, 4128, 64, 1, 0, 1), 0, "ring exchange still open");

    // state of the exchange before the sequence checks
    env.exchange_command(`CFX_CMD_ABORT_EXCHANGE, x, code);
    expect_frame(env, env.data(x, 2, 0, 0, 256, 0, 0), 13, "aborting and duplicate");
    open_posted(env, l, 16'h0102, POLICY_DISCARD_SEQ, 8192, z);
    expect_frame(env, env.data(z, 1, 0, 0, 256, 0, 1), 0, "Discard Sequence opens");
    expect_frame(env, env.data(z, 1, 2, 512, 256, 0, 0), 12, "frame that reveals a gap");
    expect_frame(env, env.data(z, 1, 3, 9999, 3000, 0, 0), 12, "discarding and size");
    open_posted(env, l, 16'h0103, POLICY_DISCARD_EXCH, 8192, w);
    expect_frame(env, env.data(w, 1, 0, 0, 256, 0, 1), 0, "Discard Exchange opens");
    expect_frame(env, env.data(w, 1, 2, 512, 256, 1, 0), 12, "gap under Discard Exchange");
    expect_frame(env, env.data(w, 1, 0, 0, 256, 0, 0), 12, "discarding exchange and duplicate");

    // two ABTS: one ABORTED
    env.open_exchange(l, 16'h0104, POLICY_PROCESS, q);
    env.send(abts(env, q));
    env.send(abts(env, q));

    // stale login through RX_ID and by key
    env.open_exchange(other, 16'h0105, POLICY_PROCESS, z);
    env.login_command(`CFX_LOGIN_OP_REMOVE, 2, 24'h0, 0, code);
    env.login_command(`CFX_LOGIN_OP_INSTALL, 2, other.s_id, other.param, code);
    expect_frame(env, env.data(z, 1, 0, 0, 64, 1, 1), 3, "stale login through RX_ID");
    expect_frame(env, abts(env, z), 3, "ABTS of a stale login through RX_ID");
    // the remove's reclaim pass has terminated the exchange and deleted its tag
    expect_frame(env, env.data(z, 1, 0, 0, 64, 1, 1, 0), 5, "key of a reclaimed exchange");

    // refusal reasons: policy before no sequence
    f = env.command_frame(strict, 16'h0107, POLICY_DISCARD_EXCH);
    f.flags[FL_END_SEQ] = 1'b0;
    expect_frame(env, f, 0, "strict login's sequence opens");
    expect_frame(env, env.command_frame(strict, 16'h0109, 3, 3000), 6, "policy and no sequence");
    expect_frame(env, env.command_frame(strict, 16'h010A, POLICY_DISCARD_EXCH), 6, "no sequence");
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- Register details --------------------------------------------------------------------
  static task reg_details(Env env);
    bit [31:0] value;
    bit [31:0] old_value;
    bit slverr;
    longint none[$];
    int tag;
    int result;
    bit [11:0] read_only[$] = '{
        `CFX_REG_ID,
        `CFX_REG_BUILD,
        `CFX_REG_CMD_CONSUMER,
        `CFX_REG_CPL_PRODUCER,
        `CFX_REG_UNS_PRODUCER,
        `CFX_REG_LOGIN_STATUS
    };
    env.reset_block(16);
    env.wait_init();

    // alignment bits of the ring bases
    env.reg_write(`CFX_REG_CMD_BASE_LO, 32'hFFFF_FFFF);
    env.reg_read(`CFX_REG_CMD_BASE_LO, value);
    env.check(value == 32'hFFFF_FFC0, $sformatf("CMD_BASE_LO reads %08h", value));
    env.reg_write(`CFX_REG_CPL_BASE_LO, 32'hFFFF_FFFF);
    env.reg_read(`CFX_REG_CPL_BASE_LO, value);
    env.check(value == 32'hFFFF_FFE0, $sformatf("CPL_BASE_LO reads %08h", value));
    env.reg_write(`CFX_REG_UNS_BASE_LO, 32'hFFFF_FFFF);
    env.reg_read(`CFX_REG_UNS_BASE_LO, value);
    env.check(value == 32'hFFFF_F000, $sformatf("UNS_BASE_LO reads %08h", value));
    env.reg_write(`CFX_REG_UNS_BASE_HI, 32'hFFFF_FFFF);
    env.reg_read(`CFX_REG_UNS_BASE_HI, value);
    env.check(value == 32'hFFFF_FFFF, $sformatf("UNS_BASE_HI reads %08h", value));

    // index bits above the ring size and reserved bits; the rings are off
    env.reg_write(`CFX_REG_CMD_SIZE, 32'd3);
    env.reg_write(`CFX_REG_CMD_PRODUCER, 32'hFFFF_FFFF);
    env.reg_read(`CFX_REG_CMD_PRODUCER, value);
    env.check(value == 32'd7, $sformatf("CMD_PRODUCER of an 8-entry ring reads %08h", value));
    env.reg_write(`CFX_REG_CPL_SIZE, 32'd2);
    env.reg_write(`CFX_REG_CPL_CONSUMER, 32'hFFFF_FFFF);
    env.reg_read(`CFX_REG_CPL_CONSUMER, value);
    env.check(value == 32'd3, $sformatf("CPL_CONSUMER of a 4-entry ring reads %08h", value));
    env.reg_write(`CFX_REG_UNS_SIZE, 32'd1);
    env.reg_write(`CFX_REG_UNS_CONSUMER, 32'hFFFF_FFFF);
    env.reg_read(`CFX_REG_UNS_CONSUMER, value);
    env.check(value == 32'd1, $sformatf("UNS_CONSUMER of a 2-slot ring reads %08h", value));
    env.reg_write(`CFX_REG_CONTROL, 32'hFFFF_FFFC);
    env.reg_read(`CFX_REG_CONTROL, value);
    env.check(value == 32'h0, $sformatf("CONTROL reserved bits read %08h", value));

    // word alignment
    for (int offset = 1; offset < 4; offset++) begin
      env.reg_access(1'b0, 12'(`CFX_REG_PORT_ID + offset), 32'h0, value, slverr);
      env.check(slverr, $sformatf("read of %03h without PSLVERR", `CFX_REG_PORT_ID + offset));
      env.reg_access(1'b1, 12'(`CFX_REG_TICK_PERIOD + offset), 32'h5, value, slverr);
      env.check(slverr, $sformatf("write to %03h without PSLVERR", `CFX_REG_TICK_PERIOD + offset));
    end

    // read-only registers ignore writes without an error
    foreach (read_only[i]) begin
      env.reg_read(read_only[i], old_value);
      env.reg_write(read_only[i], ~old_value);
      env.reg_read(read_only[i], value);
      env.check(
          value == old_value, $sformatf(
          "read-only %03h changed from %08h to %08h by a write", read_only[i], old_value, value));
    end
    env.reg_write(`CFX_REG_STATUS, 32'hFFFF_FFFF);

    // LOGIN_CMD reads as zero; without GO nothing starts
    env.reg_write(`CFX_REG_LOGIN_CMD, 32'h00FF_0003);
    env.reg_read(`CFX_REG_LOGIN_CMD, value);
    env.check(value == 0, $sformatf("LOGIN_CMD reads %08h", value));
    env.reg_read(`CFX_REG_LOGIN_STATUS, value);
    env.check(!value[`CFX_LOGIN_STATUS_BUSY], "a LOGIN_CMD write without GO started a command");

    // a size below its range acts as the lower limit: two-entry rings
    env.reset_block(16);
    env.wait_init();
    env.setup(.cpl_log2(1), .uns_log2(1), .enable(0));
    env.reg_write(`CFX_REG_CPL_SIZE, 32'd0);
    env.reg_write(`CFX_REG_UNS_SIZE, 32'd0);
    env.reg_write(`CFX_REG_CONTROL, 32'h3);
    for (int i = 0; i < 5; i++) begin
      tag = env.tag_next++;
      env.host.submit(`CFX_CMD_CLOSE_EXCHANGE, 16'h0001 + 16'(i), tag, 0, 0, 0, 0, none);
      env.wait_command(tag, result);
      env.send_wait(env.firmware_frame(RCTL_ELS_REQUEST, TYPE_ELS, 24'hFFFFFE, env.port_id, 40));
    end
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- Close with open sequences -----------------------------------------------------------
  // The close reports the loss of every open sequence and applies the policy.
  static task close_open(Env env);
    Login l;
    Xchg  x;
    Frame frames[$];
    env.start();
    env.install(1, 24'h330004, env.param(), l);
    for (int policy = 0; policy < 3; policy++) begin
      open_posted(env, l, 16'h0100 + 16'(policy), policy, 65536, x);
      env.send_sequence(x, 4 * 512, 512, frames, 1, 1, 0);
      env.send(frames[0]);
      env.send(frames[1]);
      env.send_sequence(x, 2 * 512, 512, frames, 1, 1, 0);
      env.send(frames[0]);
      env.wait_quiet();
      env.close_exchange(x);
      env.wait_quiet();
    end

    // Discard Exchange: the last sequence held behind an older one ends the
    // exchange; the close then reports the older one and discards both
    open_posted(env, l, 16'h0110, POLICY_DISCARD_EXCH, 65536, x);
    env.send_sequence(x, 2 * 512, 512, frames, 1, 1, 0);
    env.send(frames[0]);
    env.send_sequence(x, 512, 512, frames, 1, 1, 0);
    frames[0].flags[FL_LAST_SEQ] = 1'b1;
    expect_frame(env, frames[0], 0, "last sequence completes and is held");
    expect_frame(env, env.data(x, 1, 1, 512, 512, 1, 0), 12, "older sequence after the end");
    env.wait_quiet();
    env.check(env.host.count_entries(`CFX_CPL_SEQ_DELIVERED, x.rx_id) == 1,
              "a sequence was delivered while the older one is open");
    env.close_exchange(x);
    env.wait_quiet();
    env.check_counters();
  endtask

  // ---- Sequence start and policy rules -------------------------------------------------------
  static task seq_rules(Env env);
    Login ci;
    Login one;
    Login normal;
    Xchg  x;
    env.start();
    env.install(1, 24'h330005, env.param(.ci(1)), ci);
    env.install(2, 24'h330015, env.param(.per_exch(1)), one);
    env.install(3, 24'h330025, env.param(), normal);

    // flagged frames of an open SEQ_ID: a copy of the first, or a tail lost
    open_posted(env, ci, 16'h0100, POLICY_DISCARD_SEQ, 65536, x);
    expect_frame(env, env.data(x, 1, 1, 0, 256, 0, 1), 0, "sequence 1 opens");
    expect_frame(env, env.data(x, 1, 2, 256, 256, 0, 0), 0, "sequence 1 continues");
    expect_frame(env, env.data(x, 1, 1, 0, 256, 0, 1), 9, "copy of the first frame");
    expect_frame(env, env.data(x, 1, 5, 4096, 256, 1, 1), 0, "new start after a lost tail");
    env.wait_quiet();
    env.close_exchange(x);

    // a start ends the open sequence, with no SEQ_CNT missing or after a gap
    for (int policy = 0; policy < 3; policy++) begin
      open_posted(env, ci, 16'h0110 + 16'(policy), policy, 65536, x);
      expect_frame(env, env.data(x, 1, 1, 0, 256, 0, 1), 0, "older sequence opens");
      expect_frame(env, env.data(x, 2, 2, 4096, 256, 0, 1), policy == 0 ? 12 : 0,
                   "start with no SEQ_CNT missing");
      expect_frame(env, env.data(x, 3, 6, 8192, 256, 1, 1), policy == 0 ? 12 : 0,
                   "start after a gap");
      env.wait_quiet();
      env.close_exchange(x);
    end

    // start check with no open sequence: a whole sequence lost
    for (int policy = 0; policy < 3; policy += 2) begin
      open_posted(env, ci, 16'h0120 + 16'(policy), policy, 65536, x);
      expect_frame(env, env.data(x, 2, 3, 0, 256, 1, 1), policy == 0 ? 12 : 0,
                   "start after a whole sequence");
      env.wait_quiet();
      env.close_exchange(x);
    end

    // Discard Sequence: the sequence stays open and counts against the limit
    open_posted(env, one, 16'h0130, POLICY_DISCARD_SEQ, 65536, x);
    expect_frame(env, env.data(x, 1, 0, 0, 256, 0, 1), 0, "sequence 1 opens");
    expect_frame(env, env.data(x, 1, 2, 512, 256, 0, 0), 12, "gap");
    expect_frame(env, env.data(x, 2, 0, 0, 256, 1, 1), 11, "limit while discarding");
    expect_frame(env, env.data(x, 1, 3, 768, 256, 1, 0), 12, "end of the discarding sequence");
    expect_frame(env, env.data(x, 2, 0, 4096, 256, 1, 1), 0, "flagged frame of the refused SEQ_ID");
    env.wait_quiet();
    env.close_exchange(x);

    // Process: a refused SEQ_ID is reported once and opens with its loss
    open_posted(env, one, 16'h0131, POLICY_PROCESS, 65536, x);
    expect_frame(env, env.data(x, 1, 0, 0, 256, 0, 1), 0, "sequence 1 opens");
    expect_frame(env, env.data(x, 2, 0, 4096, 256, 0, 1), 11, "SEQ_ID 2 refused");
    expect_frame(env, env.data(x, 2, 1, 4352, 256, 0, 0), 11, "SEQ_ID 2 refused again");
    expect_frame(env, env.data(x, 1, 1, 256, 256, 1, 0), 0, "sequence 1 ends");
    expect_frame(env, env.data(x, 2, 2, 4608, 256, 1, 0), 0, "SEQ_ID 2 opens with its loss");
    env.wait_quiet();
    env.close_exchange(x);

    // first frames missing, normal mode
    open_posted(env, normal, 16'h0140, POLICY_PROCESS, 65536, x);
    expect_frame(env, env.data(x, 1, 2, 512, 256, 1, 0), 0, "sequence without its first frames");
    env.wait_quiet();
    env.close_exchange(x);

    // normal mode: a flagged frame of an open SEQ_ID is a copy, whatever its SEQ_CNT
    open_posted(env, normal, 16'h0141, POLICY_PROCESS, 65536, x);
    expect_frame(env, env.data(x, 1, 0, 0, 256, 0, 1), 0, "sequence 1 opens");
    expect_frame(env, env.data(x, 1, 1, 256, 256, 0, 0), 0, "sequence 1 continues");
    expect_frame(env, env.data(x, 1, 5, 4096, 256, 1, 1), 9, "flagged frame ahead");
    expect_frame(env, env.data(x, 1, 2, 4096, 256, 0, 1), 9,
                 "flagged frame at the expected SEQ_CNT");
    expect_frame(env, env.data(x, 1, 2, 512, 256, 1, 0), 0, "sequence 1 ends");
    env.wait_quiet();
    env.check_counters();
    env.close_exchange(x);
  endtask

  // ---- Dispatch -------------------------------------------------------------------------
  // ---- Timeouts --------------------------------------------------------------------------------
  static task timeout_start(Env env, int tick, int cmd_log2 = 8, int cpl_log2 = 12,
                            int uns_log2 = 8);
    env.timer_built = 1;
    env.start(cmd_log2, cpl_log2, uns_log2);
    env.set_tick(tick);
  endtask

  // TIMER_NOW where the register map has it; a check that needs it fails without it
  static task read_timer_now(Env env, output int value, output bit present);
`ifdef CFX_REG_TIMER_NOW
    bit [31:0] data;
    env.reg_read(`CFX_REG_TIMER_NOW, data);
    value   = int'(data[15:0]);
    present = 1'b1;
`else
    value   = 0;
    present = 1'b0;
`endif
  endtask

  // Until the model has no open sequence left in x: every one timed out by its bound
  static task wait_expired(Env env, Xchg x, int limit = 4000000);
    longint first;
    longint last;
    longint started = TbStats::cycle;
    while (!env.mac.idle_now()) @(negedge env.ctrl.clk);
    while (ref_dpi_timeout_window(
        x.exch, first, last
    ) != 0) begin
      @(negedge env.ctrl.clk);
      if (TbStats::cycle - started > limit) begin
        env.error($sformatf("OX_ID %04h: a sequence still open after %0d cycles", x.ox_id, limit));
        return;
      end
    end
  endtask

  static task wait_cycles(Env env, longint count);
    longint target = TbStats::cycle + count;
    while (TbStats::cycle < target) @(negedge env.ctrl.clk);
  endtask

  // Policies at a timeout, the late frame, the freed sequence block and the
  // frame in its window that keeps its sequence alive.
  static task timeout_policies(Env env);
    Login l;
    Login one;
    Login wide;
    Xchg x;
    Frame frames[$];
    Frame late;
    int late_drop[3] = '{12, 10, 10};
    int open_before;
    timeout_start(env, 64);
    env.install(1, 24'h3A0001, env.param(.edtov(10)), l);
    env.install(2, 24'h3A0002, env.param(.concurrent(1), .edtov(10)), one);

    for (int policy = 0; policy < 3; policy++) begin
      open_posted(env, l, 16'h0A00 + 16'(policy), policy, 65536, x);
      env.send_sequence(x, 3 * 512, 512, frames, 1, 1, 0);
      late = frames[2];
      frames.delete(2);
      send_all(env, frames);
      wait_expired(env, x);
      env.wait_quiet();
      expect_frame(env, late, late_drop[policy], "last frame after its sequence timed out");
      env.send_sequence(x, 2 * 512, 512, frames);
      env.wait_quiet();
      env.check_counters();
      env.close_exchange(x);
    end

    // bit 15 of E_D_TOV is ignored
    env.install(3, 24'h3A0003, env.param(.edtov('h800A)), wide);
    open_posted(env, wide, 16'h0A08, POLICY_PROCESS, 65536, x);
    env.send_sequence(x, 2 * 512, 512, frames, 1, 1, 0);
    expect_frame(env, frames[0], 0, "sequence of a login with E_D_TOV bit 15 set");
    wait_expired(env, x);
    env.wait_quiet();
    env.close_exchange(x);

    // the block and the login's count are free again after the timeout
    open_before = ref_dpi_open_sequences();
    open_posted(env, one, 16'h0A10, POLICY_DISCARD_SEQ, 65536, x);
    env.send_sequence(x, 2 * 512, 512, frames, 1, 1, 0);
    expect_frame(env, frames[0], 0, "only sequence of the login opens");
    env.check(ref_dpi_open_sequences() == open_before + 1, "the model holds no new sequence");
    wait_expired(env, x);
    env.wait_quiet();
    env.send_sequence(x, 2 * 512, 512, frames, 1, 1, 0);
    foreach (frames[i]) expect_frame(env, frames[i], 0, "sequence after the timeout");
    env.wait_quiet();
    env.close_exchange(x);

    // a frame held in its window for twice E_D_TOV keeps its sequence
    open_posted(env, l, 16'h0A20, POLICY_DISCARD_SEQ, 65536, x);
    env.send_sequence(x, 3 * 1024, 1024, frames, 1, 1, 0);
    env.send(frames[0]);
    frames[1].stall_after = 2;
    env.send(frames[1]);
    while (!frames[1].stalled) @(negedge env.ctrl.clk);
    wait_cycles(env, 20 * 64);
    frames[1].resume = 1'b1;
    env.send(frames[2]);
    env.wait_done(frames[2]);
    env.wait_quiet();
    foreach (frames[i]) env.expect_drop(frames[i], 0, "frame of the sequence held in a window");

    // an exchange with no open sequence has no timer
    wait_cycles(env, 30 * 64);
    env.wait_quiet();
    env.check(env.host.count_entries(`CFX_CPL_LOSS, x.rx_id) == 0,
              "an exchange with no open sequence reported a loss");
    env.check_counters();
    env.close_exchange(x);
  endtask

  // The end frame of a sequence sent at every cycle around its expiry: the
  // block may take it first or time the sequence out first, never both.
  static task timeout_edge(Env env);
    Login l;
    Xchg  x;
    Frame a;
    Frame b;
    int   edtov = 3;
    int   tick = 64;
    int   timed_out;
    int   drop;
    int   seq_id;
    int   step;
    int   first_timed[3];
    int   last_taken [3];
    int   taken_count[3];
    int   timed_count[3];
    timeout_start(env, tick);
    // random offset mode holds every frame until it is accepted
    env.install(1, 24'h3B0001, env.param(.random(1), .edtov(edtov)), l);
    for (int policy = 0; policy < 3; policy++) begin
      first_timed[policy] = -1;
      last_taken[policy] = -1;
      taken_count[policy] = 0;
      timed_count[policy] = 0;
      x = null;
      seq_id = 1;
      step = policy == POLICY_DISCARD_SEQ ? 1 : 4;
      for (int delay = edtov * tick - 8; delay <= (edtov + 1) * tick + 72; delay += step) begin
        longint started;
        if (x == null) begin
          open_posted(env, l, 16'h0B00 + 16'(policy * 256 + delay), policy, 1 << 20, x, 16);
          seq_id = 1;
        end
        a = env.data(x, 8'(seq_id), 0, 0, 64, 0, 1);
        b = env.data(x, 8'(seq_id), 1, 64, 32, 1, 0);
        env.send_wait(a);
        while (TbStats::cycle < a.last_cycle + delay) @(negedge env.ctrl.clk);
        b.race = 1'b1;
        env.send_wait(b);
        started = TbStats::cycle;
        do begin
          @(negedge env.ctrl.clk);
          drop = tb_sb_race_result(timed_out);
          if (TbStats::cycle - started > 100000) begin
            env.error($sformatf("delay %0d: the block shows no result for the end frame", delay));
            return;
          end
        end while (drop < 0);
        if (timed_out != 0) begin
          timed_count[policy]++;
          if (first_timed[policy] < 0) first_timed[policy] = delay;
          env.check(drop != 0, $sformatf(
                    "delay %0d: end frame accepted after its sequence timed out", delay));
        end else begin
          taken_count[policy]++;
          last_taken[policy] = delay;
          env.check(drop == 0, $sformatf(
                    "delay %0d: end frame dropped (%0d) although its sequence was open", delay, drop
                    ));
        end
        env.wait_quiet();
        seq_id++;
        if (policy == POLICY_DISCARD_EXCH && timed_out != 0) begin
          env.close_exchange(x);
          x = null;
        end
      end
      $display(
          "RESULT timeout edge, policy %0d: %0d end frames taken (last at %0d cycles), %0d timed out (first at %0d cycles), E_D_TOV %0d ticks of %0d cycles",
          policy, taken_count[policy], last_taken[policy], timed_count[policy],
          first_timed[policy], edtov, tick);
      env.check(taken_count[policy] > 0 && timed_count[policy] > 0, $sformatf(
                "policy %0d: the sweep did not cross the expiry", policy));
      if (x != null) env.close_exchange(x);
    end
    env.wait_quiet();
    env.check_counters();
  endtask

  // TICK_PERIOD 1, where an arm can miss its slot by one revolution
  static task timeout_tick1(Env env);
    Login l[$];
    Login one;
    Xchg x[$];
    Xchg more;
    Frame frames[$];
    int edtov[6] = '{1, 2, 5, 63, 64, 100};
    timeout_start(env, 1);
    foreach (edtov[i]) begin
      env.install(i + 1, 24'h3C0001 + 24'(i), env.param(.edtov(edtov[i])), one);
      l.push_back(one);
    end
    for (int policy = 0; policy < 3; policy++) begin
      x.delete();
      foreach (l[i]) begin
        open_posted(env, l[i], 16'h0C00 + 16'(policy * 16 + i), policy, 65536, more);
        x.push_back(more);
      end
      foreach (x[i]) begin
        env.send_sequence(x[i], 3 * 256, 256, frames, 1, 1, 0);
        frames.delete(2);
        send_all(env, frames);
      end
      foreach (x[i]) wait_expired(env, x[i]);
      env.wait_quiet();
      env.check_counters();
      foreach (x[i]) env.close_exchange(x[i]);
    end
  endtask

  // TICK_PERIOD FFFFFFh: no timeout, and TIMER_NOW advances once over a
  // period; TICK_PERIOD 0 stops it.
  static task timeout_tick_max(Env env);
    Login l;
    Xchg x;
    Frame frames[$];
    int tick_before;
    int tick_after;
    bit present;
    longint window;
    timeout_start(env, 24'hFFFFFF);
    TbStats::watchdog = TbStats::cycle + 64'd40_000_000;
    env.install(1, 24'h3D0001, env.param(.edtov(2)), l);
    open_posted(env, l, 16'h0D00, POLICY_DISCARD_SEQ, 65536, x);
    env.send_sequence(x, 2 * 512, 512, frames, 1, 1, 0);
    expect_frame(env, frames[0], 0, "sequence opens");
    read_timer_now(env, tick_before, present);
    if (!present) begin
      env.error("TIMER_NOW is not in the register map, the tick cannot be observed");
      return;
    end
    window = 64'hFFFFFF + 4096;
    wait_cycles(env, window);
    read_timer_now(env, tick_after, present);
    $display("RESULT TICK_PERIOD FFFFFFh: TIMER_NOW %0d to %0d over %0d cycles", tick_before,
             tick_after, window);
    env.check(((tick_after - tick_before) & 16'hFFFF) inside {1, 2}, $sformatf(
              "TIMER_NOW advanced by %0d over %0d cycles of ticks of 16,777,215 cycles",
              (tick_after - tick_before) & 16'hFFFF,
              window
              ));
    env.wait_quiet();
    env.check(env.host.count_entries(`CFX_CPL_LOSS, x.rx_id) == 0,
              "a sequence timed out before two ticks of 16,777,215 cycles");
    env.close_exchange(x);

    // a stopped tick times nothing out
    env.set_tick(0);
    env.install(2, 24'h3D0002, env.param(.edtov(1)), l);
    open_posted(env, l, 16'h0D01, POLICY_DISCARD_SEQ, 65536, x);
    env.send_sequence(x, 2 * 512, 512, frames, 1, 1, 0);
    expect_frame(env, frames[0], 0, "sequence opens with the tick stopped");
    read_timer_now(env, tick_before, present);
    wait_cycles(env, 20000);
    read_timer_now(env, tick_after, present);
    env.check(tick_after == tick_before, $sformatf(
              "TIMER_NOW moved from %0d to %0d with TICK_PERIOD 0", tick_before, tick_after));
    env.wait_quiet();
    env.close_exchange(x);
    env.check_counters();
  endtask

  // E_D_TOV past one revolution of the wheel, and deadlines across the wrap of
  // the 16-bit tick count.
  static task timeout_wrap(Env env);
    Login long_login;
    Login wrap_login;
    Login one;
    Xchg x[$];
    Xchg more;
    Frame frames[$];
    int edtov[6] = '{63, 64, 65, 127, 128, 300};
    int next;
    int started_now;
    int ended_now;
    bit present;
    longint started;
    int opened;
    timeout_start(env, 64);
    foreach (edtov[i]) begin
      env.install(i + 1, 24'h3E0001 + 24'(i), env.param(.edtov(edtov[i])), one);
      open_posted(env, one, 16'h0E00 + 16'(i), POLICY_DISCARD_SEQ, 65536, more);
      x.push_back(more);
    end
    foreach (x[i]) begin
      env.send_sequence(x[i], 2 * 256, 256, frames, 1, 1, 0);
      env.send(frames[0]);
    end
    foreach (x[i]) wait_expired(env, x[i]);
    env.wait_quiet();
    foreach (x[i]) env.close_exchange(x[i]);

    // one tick per cycle; sequences of eight exchanges open in turn until the
    // tick count has passed 65,535
    env.set_tick(1);
    TbStats::watchdog = TbStats::cycle + 64'd4_000_000;
    env.install(8, 24'h3E0010, env.param(.edtov(1000)), wrap_login);
    x.delete();
    for (int i = 0; i < 8; i++) begin
      open_posted(env, wrap_login, 16'h0E10 + 16'(i), POLICY_DISCARD_SEQ, 1 << 20, more, 16);
      more.next_seq_id = 8'h01;
      x.push_back(more);
    end
    read_timer_now(env, started_now, present);
    started = TbStats::cycle;
    next = 0;
    opened = 0;
    while (TbStats::cycle - started < 65536 + 4000) begin
      longint first;
      longint last;
      if (ref_dpi_timeout_window(x[next].exch, first, last) == 0) begin
        env.send_sequence(x[next], 2 * 64, 64, frames, 1, 1, 0);
        env.send(frames[0]);
        env.wait_done(frames[0]);
        opened++;
      end
      next = (next + 1) % 8;
      wait_cycles(env, 250);
    end
    foreach (x[i]) wait_expired(env, x[i]);
    env.wait_quiet();
    read_timer_now(env, ended_now, present);
    $display("RESULT wheel wrap: %0d sequences opened and timed out over %0d cycles%s", opened,
             TbStats::cycle - started, present ? $sformatf(", TIMER_NOW %0d to %0d", started_now,
                                                           ended_now) : "");
    // one tick per cycle: the count passed 65,535 and kept pace with the cycles
    if (present) begin
      longint elapsed = TbStats::cycle - started;
      int drift = ((ended_now - started_now) - int'(elapsed)) & 16'hFFFF;
      env.check(started_now + elapsed > 65535, "the tick count did not pass 65,535");
      env.check(drift <= 8 || drift >= 16'hFFF8, $sformatf(
                "TIMER_NOW moved %0d ticks over %0d cycles of one tick each",
                (ended_now - started_now) & 16'hFFFF,
                elapsed
                ));
    end
    env.check_counters();
    foreach (x[i]) env.close_exchange(x[i]);
  endtask

  // Opens count exchanges of filler logins, each with one open sequence
  static task fill_open(Env env, int count, int edtov, int policy, bit [15:0] ox_base,
                        ref Xchg fillers[$]);
    Login filler;
    int   left = 0;
    int   slot = 100;
    for (int i = 0; i < count; i++) begin
      Frame f;
      Xchg  more;
      if (left == 0) begin
        env.install(slot, 24'h6B0000 + 24'(slot), env.param(.concurrent(200), .edtov(edtov)),
                    filler);
        slot++;
        left = 200;
      end
      f = env.command_frame(filler, ox_base + 16'(i), policy, 16);
      f.flags[FL_END_SEQ] = 1'b0;
      more = new(filler, f.ox_id, policy);
      env.send(f);
      fillers.push_back(more);
      left--;
    end
  endtask

  // A slot of 1,023 expiries in one tick beside one sequence received at full rate
  static task timeout_full_slot(Env env);
    Login active_login;
    Xchg active;
    Xchg fillers[$];
    Frame frames[$];
    Frame f;
    int tick = 16384;
    int edtov = 2;
    int fill_count;
    int seen;
    int count;
    int phase;
    int now_tick;
    bit present;
    longint first;
    longint last;
    longint fill_started;
    longint fill_ended;
    longint offset;
    real rate;
    env.timing_slack = 16384;
    timeout_start(env, tick, 8, 13, 12);
    TbStats::watchdog = TbStats::cycle + 64'd8_000_000;
    env.install(1, 24'h3F0001, env.param(.edtov(1000)), active_login);
    open_posted(env, active_login, 16'h0F00, POLICY_PROCESS, 1 << 22, active, 16);
    fill_count = env.seq_count - ref_dpi_open_sequences() - 1;

    // start just after a tick where TIMER_NOW shows it
    read_timer_now(env, phase, present);
    if (present) begin
      do read_timer_now(env, now_tick, present); while (now_tick == phase);
    end
    env.send_sequence(active, 1024 * 2048, 2048, frames, 1, 1, 0);
    env.send(frames[0]);
    fill_started = TbStats::cycle;
    fill_open(env, fill_count, edtov, POLICY_DISCARD_SEQ, 16'h1000, fillers);
    while (!env.mac.idle_now()) @(negedge env.ctrl.clk);
    fill_ended = TbStats::cycle;
    $display("RESULT full slot: %0d sequences opened in %0d cycles (tick %0d cycles)", fill_count,
             fill_ended - fill_started, tick);
    env.check(fill_ended - fill_started < tick, "the sequences were not opened within one tick");
    count = tb_sb_timeout_stats(first, last);

    // full-rate frames of the active sequence from before the earliest expiry
    // to the end of the drain; the rate is measured from the earliest expiry
    while (TbStats::cycle < fill_started + edtov * tick - 2000) @(negedge env.ctrl.clk);
    TbStats::rx_offered = 0;
    TbStats::rx_taken = 0;
    seen = 0;
    for (int k = 1; k < frames.size() - 1 && seen < fill_count; k++) begin
      env.send(frames[k]);
      if (k >= 2) env.wait_done(frames[k-1]);
      if (TbStats::cycle >= fill_started + edtov * tick) TbStats::rx_window = 1'b1;
      count = tb_sb_timeout_stats(first, last);
      seen += count;
      if (TbStats::cycle > fill_started + (edtov + 2) * tick + 8 * fill_count + env.timing_slack)
        break;
    end
    TbStats::rx_window = 1'b0;
    rate = TbStats::rx_offered == 0 ? 0.0 : real'(TbStats::rx_taken) / real'(TbStats::rx_offered);
    foreach (fillers[i]) begin
      fillers[i].exch = ref_dpi_exchange_find(int'(fillers[i].login.s_id), int'(fillers[i].ox_id));
      wait_expired(env, fillers[i]);
    end
    env.wait_quiet(400000);
    count = tb_sb_timeout_stats(first, last);
    seen += count;
    if (seen > 0)
      $display(
          "RESULT full slot: %0d timeouts, last one %0d cycles after the opening of the first sequence, receive rate %0.4f (%0d of %0d) while they drained",
          seen,
          last - fill_started,
          rate,
          TbStats::rx_taken,
          TbStats::rx_offered
      );
    env.check(seen == fill_count, $sformatf(
              "%0d timeouts seen, %0d sequences opened", seen, fill_count));
    env.check(rate >= 0.75, $sformatf(
              "receive rate %0.4f while the slot drained, checks take at most one issue slot in four",
              rate
              ));
    env.check_counters();
    env.close_exchange(active);
  endtask

  // A timeout that lands on an exchange being aborted or closed does nothing.
  static task timeout_abort_close(Env env);
    Login l;
    Xchg x;
    Frame frames[$];
    longint first;
    longint last;
    int result;
    timeout_start(env, 64);
    env.install(1, 24'h400001, env.param(.edtov(10)), l);
    for (int variant = 0; variant < 4; variant++) begin
      int opcode = variant % 2 == 0 ? `CFX_CMD_ABORT_EXCHANGE : `CFX_CMD_CLOSE_EXCHANGE;
      open_posted(env, l, 16'h1000 + 16'(variant), POLICY_PROCESS, 65536, x);
      // slow write responses keep the abort waiting over the expiry
      env.mem.b_latency_min = variant < 2 ? 1500 : 2;
      env.mem.b_latency_max = variant < 2 ? 2000 : 8;
      env.send_sequence(x, 3 * 1024, 1024, frames, 1, 1, 0);
      env.send(frames[0]);
      env.wait_done(frames[0]);
      void'(ref_dpi_timeout_window(x.exch, first, last));
      if (variant < 2) begin
        // before the earliest expiry, with room for the command fetch
        while (TbStats::cycle < first - 300) @(negedge env.ctrl.clk);
      end else begin
        // after the sequence has timed out
        wait_expired(env, x);
        env.wait_quiet();
      end
      env.exchange_command(opcode, x, result, 0);
      wait_cycles(env, last - first + 2000);
      env.mem.b_latency_min = 2;
      env.mem.b_latency_max = 8;
      env.wait_quiet();
      if (opcode == `CFX_CMD_ABORT_EXCHANGE) env.close_exchange(x);
      env.check_counters();
    end
  endtask

  // Discard Exchange: the older sequence times out with a completed one held
  // behind it, and both are discarded.
  static task timeout_held(Env env);
    Login l;
    Xchg x;
    Frame older[$];
    Frame younger[$];
    int delivered;
    timeout_start(env, 64);
    env.install(1, 24'h410001, env.param(.edtov(10)), l);
    for (int variant = 0; variant < 2; variant++) begin
      open_posted(env, l, 16'h1100 + 16'(variant), POLICY_DISCARD_EXCH, 65536, x);
      env.wait_quiet();
      delivered = env.host.count_entries(`CFX_CPL_SEQ_DELIVERED, x.rx_id);
      env.send_sequence(x, 3 * 512, 512, older, 1, 1, 0);
      env.send_sequence(x, 2 * 512, 512, younger, 1, 1, 0);
      if (variant == 1) foreach (younger[i]) younger[i].flags[FL_LAST_SEQ] = 1'b1;
      env.send(older[0]);
      env.send(older[1]);
      send_all(env, younger);
      env.wait_quiet();
      env.check(env.host.count_entries(`CFX_CPL_SEQ_DELIVERED, x.rx_id) == delivered,
                "a sequence was delivered while the older one is open");
      wait_expired(env, x);
      env.wait_quiet();
      expect_frame(env, older[2], 12, "last frame of the timed-out sequence");
      env.wait_quiet();
      env.check(env.host.count_entries(`CFX_CPL_SEQ_DISCARDED, x.rx_id) == 2,
                "the timed-out sequence and the held one are not both discarded");
      env.check(env.host.count_entries(`CFX_CPL_SEQ_DELIVERED, x.rx_id) == delivered,
                "a held sequence was delivered after the older one timed out");
      env.check_counters();
      env.close_exchange(x);
    end
  endtask

  static task run(Env env, string name);
    case (name)
      "smoke": smoke(env);
      "registers": registers(env);
      "init": init(env);
      "filters": filters(env);
      "firmware_frames": firmware_frames(env);
      "policy_refused": policy_refused(env);
      "loss_process": loss_process(env);
      "loss_discard_seq": loss_discard_seq(env);
      "loss_discard_exch": loss_discard_exch(env);
      "duplicates": duplicates(env);
      "crc_bad": crc_bad(env);
      "seqcnt_wrap": seqcnt_wrap(env);
      "offset_modes": offset_modes(env);
      "random_reverse": random_reverse(env);
      "fill_bytes": fill_bytes(env);
      "oversize": oversize(env);
      "limits": limits(env);
      "tag_full": tag_full(env);
      "login_remove": login_remove(env);
      "login_commands": login_commands(env);
      "commands": commands(env);
      "abort": abort(env);
      "close": close(env);
      "ring_full": ring_full(env);
      "cpl_ring_full": cpl_ring_full(env);
      "axi_errors": axi_errors(env);
      "backpressure": backpressure(env);
      "rate": rate(env);
      "latency": latency(env);
      "idle": idle(env);
      "ctx_access": ctx_access(env);
      "reset": reset(env);
      "sizes": sizes(env);
      "sizes_payload": sizes_payload(env);
      "random": random_traffic(env, 0);
      "r1_stale_writeback": r1_stale_writeback(env);
      "r2_late_frame": r2_late_frame(env);
      "r3_crc_header": r3_crc_header(env);
      "r4_held_bound": r4_held_bound(env);
      "r5_slot_reuse": r5_slot_reuse(env);
      "r6_tag_forwarding": r6_tag_forwarding(env);
      "r8_axi_headroom": r8_axi_headroom(env);
      "r9_oxid_reuse": r9_oxid_reuse(env);
      "r10_ram_access": r10_ram_access(env);
      "r11_write_latency": r11_write_latency(env);
      "r12_reclaim_idle": r12_reclaim_idle(env);
      "c1_ring_full_loss": c1_ring_full_loss(env);
      "c2_command_reuse": c2_command_reuse(env);
      "c3_boundary_loss": c3_boundary_loss(env);
      "c4_firmware_frames": c4_firmware_frames(env);
      "c5_first_frame_offset": c5_first_frame_offset(env);
      "page_shift": page_shift(env);
      "cmd_precedence": cmd_precedence(env);
      "drop_precedence": drop_precedence(env);
      "reg_details": reg_details(env);
      "close_open": close_open(env);
      "seq_rules": seq_rules(env);
      "model_s1": model_s1(env);
      "model_s2": model_s2(env);
      "model_s3": model_s3(env);
      "model_s4": model_s4(env);
      "model_s5": model_s5(env);
      "model_s6": model_s6(env);
      "model_s7": model_s7(env);
      "model_s8": model_s8(env);
      "model_s9": model_s9(env);
      "model_s10": model_s10(env);
      "model_s11": model_s11(env);
      "model_s12": model_s12(env);
      "model_p1": model_p1(env);
      "model_p2": model_p2(env);
      "model_p3": model_p3(env);
      "model_p4": model_p4(env);
      "model_p5": model_p5(env);
      "timeout_policies": timeout_policies(env);
      "timeout_edge": timeout_edge(env);
      "timeout_tick1": timeout_tick1(env);
      "timeout_tick_max": timeout_tick_max(env);
      "timeout_wrap": timeout_wrap(env);
      "timeout_full_slot": timeout_full_slot(env);
      "timeout_abort_close": timeout_abort_close(env);
      "timeout_held": timeout_held(env);
      "random_gaps": random_traffic(env, 1);
      default: env.fatal($sformatf("no test named %s", name));
    endcase
  endtask

endclass
