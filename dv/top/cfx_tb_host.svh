// ============================================================================
// cfx_tb_host.svh : host software model for the three rings
// ============================================================================

typedef class Env;

// One command entry as the model takes it
class HostCommand;
  int     opcode;
  int     rx_id;
  int     tag;
  int     length;
  int     shift;
  int     first;
  int     base;
  longint pages       [$];
  longint list;
  bit     entry_error;
  bit     list_error;
endclass

class HostDriver;
  Env                 env;

  // ---- Rings ----------------------------------------------------------------
  int                 cmd_log2;
  int                 cmd_producer;
  int                 cmd_consumer;
  int                 cpl_log2;
  int                 cpl_consumer;
  bit                 cpl_phase;
  int                 uns_log2;
  int                 uns_consumer;
  bit                 uns_phase;

  // ---- Behaviour ------------------------------------------------------------
  bit                 cpl_pause;
  bit                 uns_pause;
  int                 poll_interval;
  bit                 polling;

  // ---- Record ---------------------------------------------------------------
  bit         [255:0] completions   [$];
  int                 slots_taken;

  // ---- Commands the model takes later ---------------------------------------
  HostCommand         deferred      [$];

  // ---- Allocators -----------------------------------------------------------
  longint             list_next;
  longint             data_next;
  int                 scatter_next;

  function new(Env env);
    this.env = env;
    poll_interval = 4;
  endfunction

  function void reset_state();
    cmd_producer = 0;
    cmd_consumer = 0;
    cpl_consumer = 0;
    cpl_phase = 1'b1;
    uns_consumer = 0;
    uns_phase = 1'b1;
    completions.delete();
    slots_taken = 0;
    deferred.delete();
    list_next = LIST_BASE;
    data_next = DATA_BASE;
    scatter_next = 0;
  endfunction

  // ---- Memory ---------------------------------------------------------------
  function void write_bytes(longint addr, longint value, int count);
    for (int i = 0; i < count; i++) tb_mem_host_write(addr + i, int'((value >> (8 * i)) & 8'hFF));
  endfunction

  function longint alloc_list(int entries);
    longint addr = list_next;
    list_next += ((entries * 8 + 63) / 64) * 64 + 64;
    if (list_next >= LIST_BASE + LIST_SIZE) begin
      list_next = LIST_BASE;
      addr = list_next;
      list_next += ((entries * 8 + 63) / 64) * 64 + 64;
    end
    return addr;
  endfunction

  // Pages of 2^shift bytes, aligned to their size
  function void alloc_pages(int count, int shift, ref longint pages[$]);
    longint size = longint'(1) << shift;
    data_next = (data_next + size - 1) & ~(size - 1);
    for (int i = 0; i < count; i++) begin
      pages.push_back(data_next);
      data_next += size;
    end
    if (data_next >= DATA_BASE + DATA_SIZE) data_next = DATA_BASE;
  endfunction

  function int alloc_scatter(int count);
    int base;
    if (scatter_next + count > `CFX_SCATTER_ENTRIES) scatter_next = 0;
    base = scatter_next;
    scatter_next += count;
    return base;
  endfunction

  // ---- Command ring ---------------------------------------------------------
  // Writes one entry and its page list, tells the model, moves the producer.
  // A deferred command reaches the model only at model_deferred, for entries
  // that wait in the ring while CONTROL.CMD_ENABLE is clear.
  task submit(int opcode, int rx_id, int tag, int length, int shift, int first, int base,
              longint pages[$], bit entry_error = 0, bit list_error = 0, longint list_override = -1,
              bit defer_model = 0);
    int size = 1 << cmd_log2;
    longint entry = CMD_BASE + 64 * cmd_producer;
    longint list = list_override >= 0 ? list_override : alloc_list(pages.size());
    int wait_cycles = 0;
    while (((cmd_producer + 1) % size) == cmd_consumer) begin
      bit [31:0] consumer;
      env.reg_read(`CFX_REG_CMD_CONSUMER, consumer);
      cmd_consumer = int'(consumer);
      if (((cmd_producer + 1) % size) == cmd_consumer) begin
        repeat (16) @(negedge env.ctrl.clk);
        wait_cycles += 16;
        if (wait_cycles > 200000) begin
          env.fatal("command ring stays full, CMD_CONSUMER does not advance");
          return;
        end
      end
    end
    foreach (pages[i]) write_bytes(list + 8 * i, pages[i], 8);
    for (int i = 0; i < 64; i++) tb_mem_host_write(entry + i, 0);
    write_bytes(entry + 0, opcode, 1);
    write_bytes(entry + 2, rx_id, 2);
    write_bytes(entry + 4, tag, 4);
    write_bytes(entry + 8, length, 4);
    write_bytes(entry + 12, shift, 1);
    write_bytes(entry + 14, first, 2);
    write_bytes(entry + 16, base, 2);
    write_bytes(entry + 18, pages.size(), 2);
    write_bytes(entry + 20, list, 8);
    if (defer_model) begin
      HostCommand c = new();
      c.opcode = opcode;
      c.rx_id = rx_id;
      c.tag = tag;
      c.length = length;
      c.shift = shift;
      c.first = first;
      c.base = base;
      c.pages = pages;
      c.list = list;
      c.entry_error = entry_error;
      c.list_error = list_error;
      deferred.push_back(c);
    end else begin
      model_command(opcode, rx_id, tag, length, shift, first, base, pages, list, entry_error,
                    list_error);
    end
    cmd_producer = (cmd_producer + 1) % size;
    env.reg_write(`CFX_REG_CMD_PRODUCER, 32'(cmd_producer));
  endtask

  // One SEND_SEQUENCE or SEND_FRAME entry. SEND_FRAME leaves bytes 28 to 35
  // zero and SEND_SEQUENCE leaves the header words zero.
  task submit_tx(int opcode, int rx_id, int tag, int length, longint addr, int r_ctl, int type_,
                 int df_ctl, int flags, int parameter_, bit [31:0] words[6], bit entry_error = 0);
    int size = 1 << cmd_log2;
    longint entry = CMD_BASE + 64 * cmd_producer;
    int wait_cycles = 0;
    while (((cmd_producer + 1) % size) == cmd_consumer) begin
      bit [31:0] consumer;
      env.reg_read(`CFX_REG_CMD_CONSUMER, consumer);
      cmd_consumer = int'(consumer);
      if (((cmd_producer + 1) % size) == cmd_consumer) begin
        repeat (16) @(negedge env.ctrl.clk);
        wait_cycles += 16;
        if (wait_cycles > 200000) begin
          env.fatal("command ring stays full, CMD_CONSUMER does not advance");
          return;
        end
      end
    end
    for (int i = 0; i < 64; i++) tb_mem_host_write(entry + i, 0);
    write_bytes(entry + 0, opcode, 1);
    write_bytes(entry + 4, tag, 4);
    write_bytes(entry + 8, length, 4);
    write_bytes(entry + 20, addr, 8);
    if (opcode == `CFX_CMD_SEND_SEQUENCE) begin
      write_bytes(entry + 2, rx_id, 2);
      write_bytes(entry + 28, r_ctl, 1);
      write_bytes(entry + 29, type_, 1);
      write_bytes(entry + 30, df_ctl, 1);
      write_bytes(entry + 31, flags, 1);
      write_bytes(entry + 32, parameter_, 4);
    end else begin
      foreach (words[i]) write_bytes(entry + 40 + 4 * i, words[i], 4);
    end
    void'(ref_dpi_tx_command(
        opcode,
        rx_id,
        tag,
        length,
        addr,
        r_ctl,
        type_,
        df_ctl,
        flags,
        parameter_,
        int'(words[0]),
        int'(words[1]),
        int'(words[2]),
        int'(words[3]),
        int'(words[4]),
        int'(words[5]),
        int'(entry_error)
    ));
    cmd_producer = (cmd_producer + 1) % size;
    env.reg_write(`CFX_REG_CMD_PRODUCER, 32'(cmd_producer));
  endtask

  function void model_command(int opcode, int rx_id, int tag, int length, int shift, int first,
                              int base, longint pages[$], longint list, bit entry_error,
                              bit list_error);
    foreach (pages[i]) ref_dpi_stage_page(i, pages[i]);
    void'(ref_dpi_command(
        opcode,
        rx_id,
        tag,
        length,
        shift,
        first,
        base,
        pages.size(),
        list,
        int'(entry_error),
        int'(list_error)
    ));
  endfunction

  // Deferred commands, in ring order
  function void model_deferred();
    while (deferred.size() != 0) begin
      HostCommand c = deferred.pop_front();
      model_command(c.opcode, c.rx_id, c.tag, c.length, c.shift, c.first, c.base, c.pages, c.list,
                    c.entry_error, c.list_error);
    end
  endfunction

  // ---- Completion and unsolicited polling -----------------------------------
  task poll_once();
    int taken = 0;
    if (!cpl_pause && cpl_log2 > 0) begin
      forever begin
        longint addr = CPL_BASE + 32 * cpl_consumer;
        bit [255:0] entry;
        tb_mem_peek_beat(addr, entry);
        if (entry[`CFX_CPL_PHASE] != cpl_phase) break;
        completions.push_back(entry);
        cpl_consumer = (cpl_consumer + 1) % (1 << cpl_log2);
        if (cpl_consumer == 0) cpl_phase = !cpl_phase;
        taken++;
        if (taken >= (1 << cpl_log2)) break;
      end
      if (taken != 0) begin
        env.reg_write(`CFX_REG_CPL_CONSUMER, 32'(cpl_consumer));
        tb_sb_cpl_consume(cpl_consumer);
      end
    end
    taken = 0;
    if (!uns_pause && uns_log2 > 0) begin
      forever begin
        longint addr = UNS_BASE + 4096 * longint'(uns_consumer);
        bit [255:0] desc;
        tb_mem_peek_beat(addr, desc);
        if (desc[`CFX_UNS_DESC_PHASE] != uns_phase) break;
        uns_consumer = (uns_consumer + 1) % (1 << uns_log2);
        if (uns_consumer == 0) uns_phase = !uns_phase;
        slots_taken++;
        taken++;
        if (taken >= (1 << uns_log2)) break;
      end
      if (taken != 0) begin
        env.reg_write(`CFX_REG_UNS_CONSUMER, 32'(uns_consumer));
        tb_sb_uns_consume(uns_consumer);
      end
    end
  endtask

  task poll();
    forever begin
      repeat (poll_interval) @(negedge env.ctrl.clk);
      if (polling && !env.ctrl.rst) poll_once();
    end
  endtask

  // ---- Completion lookups ---------------------------------------------------
  function int count_type(int kind);
    int count = 0;
    foreach (completions[i]) if (completions[i][`CFX_CPL_TYPE] == kind) count++;
    return count;
  endfunction

  function int count_entries(int kind, int rx_id);
    int count = 0;
    foreach (completions[i])
    if (completions[i][`CFX_CPL_TYPE] == kind && completions[i][`CFX_CPL_RX_ID] == rx_id) count++;
    return count;
  endfunction
endclass
