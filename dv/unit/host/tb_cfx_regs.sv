// ============================================================================
// tb_cfx_regs.sv : register file, counters, interrupt and login command test
// ============================================================================
`include "cfx_defs.vh"

// Models update their state and check it within one clocked process, every
// model counts into one error total, and some task outputs are not needed.
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
/* verilator lint_off UNUSEDSIGNAL */
module tb_cfx_regs #(
    parameter int EXCH_LOG2   = 12,
    parameter int LOGIN_LOG2  = 9,
    parameter int MAX_PAYLOAD = 2112
);

  localparam int RANDOM_CYCLES = 30000;
  localparam int WATCHDOG = 200000;
  localparam int HISTORY = 4;
  localparam int COUNTERS = 18;

  logic        clk;
  logic        rst;
  int          cycle;
  int          errors;

  // ---- DUT ports -------------------------------------------------------------------
  logic [11:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        cfg_rx_enable;
  logic        cfg_cmd_enable;
  logic [23:0] cfg_port_id;
  logic [ 7:0] cfg_fcp_type;
  logic [23:0] cfg_tick_period;
  logic [63:0] cfg_cmd_base;
  logic [ 3:0] cfg_cmd_size;
  logic [11:0] cfg_cmd_producer;
  logic [63:0] cfg_cpl_base;
  logic [ 3:0] cfg_cpl_size;
  logic [14:0] cfg_cpl_consumer;
  logic [63:0] cfg_uns_base;
  logic [ 3:0] cfg_uns_size;
  logic [11:0] cfg_uns_consumer;
  logic        init_done;
  logic        idle;
  logic [11:0] cmd_consumer;
  logic [14:0] cpl_producer;
  logic [11:0] uns_producer;
  logic        event_completion;
  logic        event_unsolicited;
  logic        event_axi_error;
  logic        rx_drop_valid;
  logic [ 3:0] rx_drop_reason;
  logic        tracker_drop_valid;
  logic [ 3:0] tracker_drop_reason;
  logic        tracker_accept_valid;
  logic [15:0] timer_now;
  logic        timer_check_valid;
  logic        tx_frame;
  logic [ 4:0] tx_active_count;
  logic [ 5:0] tx_waiting_count;
  logic [ 5:0] tx_started_count;
  logic        m_cmd_valid;
  logic        m_cmd_ready;
  logic [ 1:0] m_cmd_op;
  logic [ 8:0] m_cmd_slot;
  logic [23:0] m_cmd_s_id;
  logic [63:0] m_cmd_param;
  logic        s_cmd_done;
  logic [ 2:0] s_cmd_error;
  logic        irq;
  logic        busy;

  cfx_regs #(
      .EXCH_LOG2  (EXCH_LOG2),
      .LOGIN_LOG2 (LOGIN_LOG2),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) dut (
      .clk                   (clk),
      .rst                   (rst),
      .s_apb_paddr           (paddr),
      .s_apb_psel            (psel),
      .s_apb_penable         (penable),
      .s_apb_pwrite          (pwrite),
      .s_apb_pwdata          (pwdata),
      .s_apb_prdata          (prdata),
      .s_apb_pready          (pready),
      .s_apb_pslverr         (pslverr),
      .cfg_rx_enable         (cfg_rx_enable),
      .cfg_cmd_enable        (cfg_cmd_enable),
      .cfg_port_id           (cfg_port_id),
      .cfg_fcp_type          (cfg_fcp_type),
      .cfg_tick_period       (cfg_tick_period),
      .cfg_cmd_base          (cfg_cmd_base),
      .cfg_cmd_size          (cfg_cmd_size),
      .cfg_cmd_producer      (cfg_cmd_producer),
      .cfg_cpl_base          (cfg_cpl_base),
      .cfg_cpl_size          (cfg_cpl_size),
      .cfg_cpl_consumer      (cfg_cpl_consumer),
      .cfg_uns_base          (cfg_uns_base),
      .cfg_uns_size          (cfg_uns_size),
      .cfg_uns_consumer      (cfg_uns_consumer),
      .init_done             (init_done),
      .idle                  (idle),
      .cmd_consumer          (cmd_consumer),
      .cpl_producer          (cpl_producer),
      .uns_producer          (uns_producer),
      .event_completion      (event_completion),
      .event_unsolicited     (event_unsolicited),
      .event_axi_error       (event_axi_error),
      .s_rx_drop_valid       (rx_drop_valid),
      .s_rx_drop_reason      (rx_drop_reason),
      .s_tracker_drop_valid  (tracker_drop_valid),
      .s_tracker_drop_reason (tracker_drop_reason),
      .s_tracker_accept_valid(tracker_accept_valid),
      .timer_now             (timer_now),
      .s_timer_check_valid   (timer_check_valid),
      .tx_frame              (tx_frame),
      .tx_active_count       (tx_active_count),
      .tx_waiting_count      (tx_waiting_count),
      .tx_started_count      (tx_started_count),
      .m_cmd_valid           (m_cmd_valid),
      .m_cmd_ready           (m_cmd_ready),
      .m_cmd_op              (m_cmd_op),
      .m_cmd_slot            (m_cmd_slot),
      .m_cmd_s_id            (m_cmd_s_id),
      .m_cmd_param           (m_cmd_param),
      .s_cmd_done            (s_cmd_done),
      .s_cmd_error           (s_cmd_error),
      .irq                   (irq),
      .busy                  (busy)
  );

  // ---- Register map, from the interface specification ------------------------------
  typedef enum int {
    CONSTANT,
    READ_WRITE,
    READ_ONLY,
    CLEAR_ON_ONE,
    WRITE_ONLY,
    COUNTER,
    WRAPPING
  } kind_t;

  typedef struct {
    logic [11:0] addr;
    kind_t       kind;
    logic [31:0] mask;
    logic [31:0] reset;
  } register_t;

  register_t registers[$];

  function automatic void add(logic [11:0] addr, kind_t kind, logic [31:0] mask,
                              logic [31:0] reset);
    register_t r;
    r.addr  = addr;
    r.kind  = kind;
    r.mask  = mask;
    r.reset = reset;
    registers.push_back(r);
  endfunction

  function automatic int find(logic [11:0] addr);
    foreach (registers[i]) begin
      if (registers[i].addr == addr) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic logic [31:0] build_value();
    int seq_log2;
    seq_log2 = (EXCH_LOG2 - 2 < 6) ? 6 : EXCH_LOG2 - 2;
    return 32'(EXCH_LOG2) | (32'(LOGIN_LOG2) << 4) | (32'(seq_log2) << 8) |
        (32'(MAX_PAYLOAD) << 16);
  endfunction

  initial begin
    add(12'h000, CONSTANT, '1, 32'h4346_5832);
    add(12'h004, CONSTANT, '1, build_value());
    add(12'h008, READ_WRITE, 32'h0000_0003, 0);
    add(12'h00C, READ_ONLY, 32'h0000_0007, 0);
    add(12'h010, READ_WRITE, 32'h00FF_FFFF, 0);
    add(12'h014, READ_WRITE, 32'h0000_00FF, 32'h08);
    add(12'h018, READ_WRITE, 32'h00FF_FFFF, 320);
    add(12'h020, CLEAR_ON_ONE, 32'h0000_000F, 0);
    add(12'h024, READ_WRITE, 32'h0000_000F, 0);
    add(12'h030, READ_WRITE, 32'hFFFF_FFC0, 0);
    add(12'h034, READ_WRITE, 32'hFFFF_FFFF, 0);
    add(12'h038, READ_WRITE, 32'h0000_000F, 0);
    add(12'h03C, READ_WRITE, 32'h0000_0FFF, 0);
    add(12'h040, READ_ONLY, 32'h0000_0FFF, 0);
    add(12'h050, READ_WRITE, 32'hFFFF_FFE0, 0);
    add(12'h054, READ_WRITE, 32'hFFFF_FFFF, 0);
    add(12'h058, READ_WRITE, 32'h0000_000F, 0);
    add(12'h05C, READ_ONLY, 32'h0000_7FFF, 0);
    add(12'h060, READ_WRITE, 32'h0000_7FFF, 0);
    add(12'h070, READ_WRITE, 32'hFFFF_F000, 0);
    add(12'h074, READ_WRITE, 32'hFFFF_FFFF, 0);
    add(12'h078, READ_WRITE, 32'h0000_000F, 0);
    add(12'h07C, READ_ONLY, 32'h0000_0FFF, 0);
    add(12'h080, READ_WRITE, 32'h0000_0FFF, 0);
    add(12'h090, WRITE_ONLY, 32'h0000_0000, 0);
    add(12'h094, READ_WRITE, 32'h00FF_FFFF, 0);
    add(12'h098, READ_WRITE, 32'hFFFF_FFFF, 0);
    add(12'h09C, READ_WRITE, 32'hFFFF_FFFF, 0);
    add(12'h0A0, READ_ONLY, 32'h0000_0073, 0);
    add(12'h0B0, READ_ONLY, 32'h0000_FFFF, 0);
    add(12'h0B4, COUNTER, '1, 0);
    add(12'h0C0, WRAPPING, '1, 0);
    add(12'h0C4, READ_ONLY, 32'h003F_3F1F, 0);
    for (int i = 0; i < 16; i++) begin
      add(12'(12'h100 + 4 * i), COUNTER, '1, 0);
    end
    add(12'h140, COUNTER, '1, 0);
  end

  // ---- Model -----------------------------------------------------------------------
  // The model watches the APB bus and the event inputs at every clock edge.
  logic   [31:0] model_rw          [logic      [11:0]];
  logic   [ 3:0] model_irq_status;
  bit            model_login_busy;
  bit            model_login_done;
  logic   [ 2:0] model_login_error;
  longint        model_count       [COUNTERS];
  longint        history           [ HISTORY]          [COUNTERS];
  int            increment         [COUNTERS];
  int            previous_increment[COUNTERS];
  logic   [98:0] expected_command  [       $];
  int            commands_started;
  logic   [31:0] model_tx_frames;
  logic   [31:0] tx_history        [ HISTORY];
  int            commands_done;

  function automatic int counter_index(logic [11:0] addr);
    case (addr)
      12'h140: return 16;
      12'h0B4: return 17;
      default: return (int'(addr) - 'h100) / 4;
    endcase
  endfunction

  function automatic logic [11:0] counter_addr(int index);
    case (index)
      16: return 12'h140;
      17: return 12'h0B4;
      default: return 12'(12'h100 + 4 * index);
    endcase
  endfunction

  function automatic void model_reset();
    foreach (registers[i]) begin
      if (registers[i].kind == READ_WRITE) begin
        model_rw[registers[i].addr] = registers[i].reset;
      end
    end
    model_irq_status  = '0;
    model_login_busy  = 1'b0;
    model_login_done  = 1'b0;
    model_login_error = '0;
    for (int i = 0; i < COUNTERS; i++) begin
      model_count[i] = 0;
      increment[i] = 0;
      previous_increment[i] = 0;
      for (int h = 0; h < HISTORY; h++) begin
        history[h][i] = 0;
      end
    end
    expected_command.delete();
    model_tx_frames = '0;
    for (int h = 0; h < HISTORY; h++) begin
      tx_history[h] = '0;
    end
  endfunction

  function automatic longint saturate(longint value);
    return (value > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : value;
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      model_reset();
    end else begin
      logic [3:0] events;
      int slot;
      bit busy_at_edge;

      busy_at_edge = model_login_busy;

      for (int h = HISTORY - 1; h > 0; h--) begin
        history[h] = history[h-1];
      end
      history[0] = model_count;
      for (int h = HISTORY - 1; h > 0; h--) begin
        tx_history[h] = tx_history[h-1];
      end
      tx_history[0] = model_tx_frames;
      // TX_FRAMES is read-only and wraps
      if (tx_frame) begin
        model_tx_frames = model_tx_frames + 32'd1;
      end

      // counters
      previous_increment = increment;
      for (int i = 0; i < COUNTERS; i++) begin
        increment[i] = 0;
      end
      if (rx_drop_valid) begin
        increment[int'(rx_drop_reason)]++;
      end
      if (tracker_drop_valid) begin
        increment[int'(tracker_drop_reason)]++;
      end
      if (tracker_accept_valid) begin
        increment[16]++;
      end
      if (timer_check_valid) begin
        increment[17]++;
      end
      for (int i = 0; i < COUNTERS; i++) begin
        model_count[i] = saturate(model_count[i] + longint'(increment[i]));
      end

      // login table side
      events = {
        event_axi_error, s_cmd_done && model_login_busy, event_unsolicited, event_completion
      };
      if (m_cmd_valid && m_cmd_ready) begin
        if (expected_command.size() == 0 ||
            {m_cmd_op, m_cmd_slot, m_cmd_s_id, m_cmd_param} != expected_command[0]) begin
          $display("FAIL tb_cfx_regs: login command %h not the one written", {
                   m_cmd_op, m_cmd_slot, m_cmd_s_id, m_cmd_param});
          errors++;
        end
        if (expected_command.size() != 0) begin
          void'(expected_command.pop_front());
        end
      end
      if (s_cmd_done && model_login_busy) begin
        model_login_busy  = 1'b0;
        model_login_done  = 1'b1;
        model_login_error = s_cmd_error;
        commands_done++;
      end

      // register writes
      model_irq_status = model_irq_status | events;
      if (psel && penable && pready && pwrite) begin
        slot = find(paddr);
        if (slot >= 0) begin
          case (registers[slot].kind)
            READ_WRITE: model_rw[paddr] = pwdata & registers[slot].mask;
            CLEAR_ON_ONE: model_irq_status = (model_irq_status & ~pwdata[3:0]) | events;
            WRITE_ONLY: begin
              // BUSY as it was before this edge decides, even if done arrives now
              if (pwdata[31] && !busy_at_edge) begin
                model_login_busy  = 1'b1;
                model_login_done  = 1'b0;
                model_login_error = '0;
                expected_command.push_back({
                                           pwdata[1:0],
                                           pwdata[24:16],
                                           model_rw[12'h094][23:0],
                                           model_rw[12'h09C],
                                           model_rw[12'h098]
                                           });
                commands_started++;
              end
            end
            // events of the setup and access cycles are counted after the clear
            COUNTER:
            model_count[counter_index(paddr)] = longint
                '(previous_increment[counter_index(paddr)] + increment[counter_index(paddr)]);
            default: ;
          endcase
        end
      end
    end
  end

  // Ring index bits at or above the ring size read as zero; a size outside
  // 1 to the index width acts as the nearest limit.
  function automatic logic [31:0] ring_mask(logic [31:0] size, int index_bits);
    int bits;
    bits = int'(size[3:0]);
    if (bits < 1) bits = 1;
    if (bits > index_bits) bits = index_bits;
    return (32'd1 << bits) - 32'd1;
  endfunction

  function automatic logic [31:0] expected_read(logic [11:0] addr);
    int slot;
    slot = find(addr);
    if (slot < 0) begin
      return '0;
    end
    case (registers[slot].kind)
      CONSTANT: return registers[slot].reset;
      READ_WRITE: begin
        case (addr)
          12'h03C: return model_rw[addr] & ring_mask(model_rw[12'h038], 12);
          12'h060: return model_rw[addr] & ring_mask(model_rw[12'h058], 15);
          12'h080: return model_rw[addr] & ring_mask(model_rw[12'h078], 12);
          default: return model_rw[addr];
        endcase
      end
      CLEAR_ON_ONE: return 32'(model_irq_status);
      WRITE_ONLY: return '0;
      READ_ONLY: begin
        case (addr)
          12'h00C: return {29'd0, model_login_busy, idle, init_done};
          12'h040: return 32'(cmd_consumer) & ring_mask(model_rw[12'h038], 12);
          12'h05C: return 32'(cpl_producer) & ring_mask(model_rw[12'h058], 15);
          12'h07C: return 32'(uns_producer) & ring_mask(model_rw[12'h078], 12);
          12'h0B0: return 32'(timer_now);
          12'h0C4: return {10'd0, tx_started_count, 2'd0, tx_waiting_count, 3'd0, tx_active_count};
          default: return {25'd0, model_login_error, 2'd0, model_login_done, model_login_busy};
        endcase
      end
      default: return 32'(model_count[counter_index(addr)]);
    endcase
  endfunction

  // ---- Continuous checks -------------------------------------------------------------
  always @(negedge clk) begin
    if (!rst && cycle > 2) begin
      if (irq !== |(model_irq_status & model_rw[12'h024][3:0])) begin
        $display("FAIL tb_cfx_regs: cycle %0d irq %0b, status %h mask %h", cycle, irq,
                 model_irq_status, model_rw[12'h024]);
        errors++;
      end
      if ({cfg_cmd_enable, cfg_rx_enable} !== model_rw[12'h008][1:0] ||
          cfg_port_id !== model_rw[12'h010][23:0] || cfg_fcp_type !== model_rw[12'h014][7:0] ||
          cfg_tick_period !== model_rw[12'h018][23:0] ||
          cfg_cmd_base !== {model_rw[12'h034], model_rw[12'h030]} ||
          cfg_cmd_size !== model_rw[12'h038][3:0] ||
          cfg_cmd_producer !== model_rw[12'h03C][11:0] ||
          cfg_cpl_base !== {model_rw[12'h054], model_rw[12'h050]} ||
          cfg_cpl_size !== model_rw[12'h058][3:0] ||
          cfg_cpl_consumer !== model_rw[12'h060][14:0] ||
          cfg_uns_base !== {model_rw[12'h074], model_rw[12'h070]} ||
          cfg_uns_size !== model_rw[12'h078][3:0] ||
          cfg_uns_consumer !== model_rw[12'h080][11:0]) begin
        $display("FAIL tb_cfx_regs: cycle %0d configuration outputs differ from the registers",
                 cycle);
        errors++;
      end
    end
  end

  // ---- Login table stand-in ----------------------------------------------------------
  int done_countdown;
  int done_delay_max;

  always @(posedge clk) begin
    if (rst) begin
      m_cmd_ready <= 1'b0;
      s_cmd_done  <= 1'b0;
      done_countdown = -1;
    end else begin
      s_cmd_done <= 1'b0;
      if (m_cmd_valid && m_cmd_ready) begin
        done_countdown = $urandom_range(done_delay_max);
      end
      if (done_countdown == 0) begin
        s_cmd_done  <= 1'b1;
        s_cmd_error <= 3'($urandom_range(5));
      end
      if (done_countdown >= 0) begin
        done_countdown--;
      end
      m_cmd_ready <= $urandom_range(99) < 40;
    end
  end

  // ---- Event sources -----------------------------------------------------------------
  int event_percent;
  int drop_percent;
  bit same_reason;
  int fixed_reason;

  always @(negedge clk) begin
    event_completion <= ($urandom_range(99) < event_percent);
    event_unsolicited <= ($urandom_range(99) < event_percent);
    event_axi_error <= ($urandom_range(999) < event_percent);
    rx_drop_valid <= ($urandom_range(99) < drop_percent);
    tracker_drop_valid <= ($urandom_range(99) < drop_percent);
    tracker_accept_valid <= ($urandom_range(99) < drop_percent);
    timer_check_valid <= ($urandom_range(99) < drop_percent);
    tx_frame <= ($urandom_range(99) < drop_percent);
    rx_drop_reason <= (fixed_reason >= 0) ? 4'(fixed_reason) : 4'($urandom_range(15));
    tracker_drop_reason  <= (fixed_reason >= 0) ? 4'(fixed_reason) :
        (same_reason ? rx_drop_reason : 4'($urandom_range(
        15
    )));
  end

  // ---- APB manager -------------------------------------------------------------------
  int accesses;
  int error_responses;
  int wait_allowed;

  task automatic apb(input logic [11:0] addr, input bit write, input logic [31:0] data,
                     output logic [31:0] read_data, output bit error);
    int waits;
    int slot;
    logic [31:0] expected;
    bit is_counter;

    paddr = addr;
    pwrite = write;
    pwdata = data;
    psel = 1'b1;
    penable = 1'b0;
    expected = expected_read(addr);
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    while (!pready) begin
      @(negedge clk);
      waits++;
      if (waits > 4) begin
        $display("FAIL tb_cfx_regs: access to %h has no PREADY", addr);
        errors++;
        break;
      end
    end
    if (waits > wait_allowed) begin
      $display("FAIL tb_cfx_regs: access to %h took %0d wait states", addr, waits);
      errors++;
    end
    wait_allowed = 0;

    read_data = prdata;
    error = pslverr;
    slot = find(addr);
    is_counter = slot >= 0 && (registers[slot].kind == COUNTER || registers[slot].kind == WRAPPING);
    if (error != (slot < 0)) begin
      $display("FAIL tb_cfx_regs: access to %h PSLVERR %0b", addr, error);
      errors++;
    end
    if (!write && is_counter) begin
      bit found;
      found = 1'b0;
      if (registers[slot].kind == WRAPPING) begin
        for (int h = 0; h < HISTORY; h++) begin
          found |= read_data == tx_history[h];
        end
        found |= read_data == model_tx_frames;
      end else begin
        for (int h = 0; h < HISTORY; h++) begin
          found |= longint'(read_data) == history[h][counter_index(addr)];
        end
        found |= longint'(read_data) == model_count[counter_index(addr)];
      end
      if (!found) begin
        $display("FAIL tb_cfx_regs: counter %h read %h, model %h", addr, read_data,
                 model_count[counter_index(addr)]);
        errors++;
      end
    end else if (!write && read_data !== expected) begin
      $display("FAIL tb_cfx_regs: read %h gave %h, expected %h", addr, read_data, expected);
      errors++;
    end
    if (error) begin
      error_responses++;
    end
    accesses++;
    // A following access starts in this same cycle, so PSEL stays high
    // back to back unless an idle gap is drawn.
    @(negedge clk);
    penable = 1'b0;
    psel = 1'b0;
    if ($urandom_range(1) == 0) begin
      repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data);
    logic [31:0] ignored;
    bit error;
    apb(addr, 1'b1, data, ignored, error);
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb(addr, 1'b0, '0, data, error);
  endtask

  task automatic read_check(logic [11:0] addr, logic [31:0] expected);
    logic [31:0] data;
    read_reg(addr, data);
    if (data !== expected) begin
      $display("FAIL tb_cfx_regs: %h reads %h, expected %h", addr, data, expected);
      errors++;
    end
  endtask

  task automatic read_all();
    logic [31:0] data;
    foreach (registers[i]) begin
      read_reg(registers[i].addr, data);
    end
  endtask

  task automatic quiet(int cycles);
    event_percent = 0;
    drop_percent  = 0;
    repeat (cycles) @(negedge clk);
  endtask

  task automatic wait_login_idle();
    int guard;
    guard = 0;
    while (model_login_busy && guard < 1000) begin
      @(negedge clk);
      guard++;
    end
  endtask

  // ---- Clock, reset and watchdog -----------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $display("FAIL tb_cfx_regs: watchdog at cycle %0d", cycle);
      $finish;
    end
  end

  // Reset with an access whose setup phase falls into the last reset cycle
  task automatic reset_with_access(int cycles);
    logic [31:0] data;
    bit error;
    rst = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    repeat (cycles) @(negedge clk);
    paddr  = 12'h000;
    pwrite = 1'b0;
    psel   = 1'b1;
    @(negedge clk);
    rst = 1'b0;
    penable = 1'b1;
    while (!pready) begin
      @(negedge clk);
    end
    if (prdata !== 32'h4346_5832 || pslverr) begin
      $display("FAIL tb_cfx_regs: access across reset read %h", prdata);
      errors++;
    end
    @(negedge clk);
    penable = 1'b0;
    psel = 1'b0;
    // a second access right behind it
    wait_allowed = 0;
    apb(12'h014, 1'b0, '0, data, error);
  endtask

  // ---- Sequence ----------------------------------------------------------------------
  initial begin
    logic [31:0] data;
    bit error;
    int slot;

    cycle = 0;
    errors = 0;
    accesses = 0;
    error_responses = 0;
    commands_started = 0;
    commands_done = 0;
    wait_allowed = 0;
    done_delay_max = 20;
    same_reason = 1'b0;
    fixed_reason = -1;
    event_percent = 0;
    drop_percent = 0;
    init_done = 1'b0;
    idle = 1'b1;
    cmd_consumer = 12'h123;
    timer_now = 16'hBEEF;
    tx_active_count = 5'd16;
    tx_waiting_count = 6'd32;
    tx_started_count = 6'd48;
    cpl_producer = 15'h4567;
    uns_producer = 12'h89A;
    psel = 1'b0;
    penable = 1'b0;
    rst = 1'b1;
    repeat (3) @(negedge clk);

    // reset values, with an access in the first cycle after reset
    wait_allowed = 1;
    reset_with_access(2);
    foreach (registers[i]) begin
      if (registers[i].kind != READ_ONLY) begin
        read_check(registers[i].addr, registers[i].reset);
      end
    end
    read_check(12'h00C, 32'h2);
    init_done = 1'b1;
    read_check(12'h00C, 32'h3);
    read_check(12'h040, 32'h1);
    read_check(12'h05C, 32'h1);
    read_check(12'h07C, 32'h0);
    read_check(12'h0B0, 32'hBEEF);
    read_check(12'h0C4, 32'h0030_2010);
    write_reg(12'h038, 32'd12);
    write_reg(12'h058, 32'd15);
    write_reg(12'h078, 32'd12);
    read_check(12'h040, 32'h123);
    read_check(12'h05C, 32'h4567);
    read_check(12'h07C, 32'h89A);

    // ring index bits above the size read as zero, sizes out of range clamp
    write_reg(12'h038, 32'd3);
    write_reg(12'h03C, 32'hFFFF_FFFF);
    read_check(12'h03C, 32'h7);
    read_check(12'h040, 32'h3);
    write_reg(12'h058, 32'd2);
    write_reg(12'h060, 32'hFFFF_FFFF);
    read_check(12'h060, 32'h3);
    read_check(12'h05C, 32'h3);
    write_reg(12'h078, 32'd1);
    write_reg(12'h080, 32'hFFFF_FFFF);
    read_check(12'h080, 32'h1);
    read_check(12'h07C, 32'h0);
    write_reg(12'h038, 32'd15);
    read_check(12'h03C, 32'hFFF);
    write_reg(12'h058, 32'd0);
    read_check(12'h060, 32'h1);

    // read, write and read-only behaviour
    for (int round = 0; round < 4; round++) begin
      foreach (registers[i]) begin
        if (registers[i].kind != COUNTER && registers[i].kind != WRITE_ONLY &&
            registers[i].kind != CLEAR_ON_ONE) begin
          write_reg(registers[i].addr, $urandom());
        end
      end
      cmd_consumer = 12'($urandom());
      timer_now = 16'($urandom());
      tx_active_count = 5'($urandom_range(16));
      tx_waiting_count = 6'($urandom_range(32));
      tx_started_count = 6'($urandom_range(48));
      cpl_producer = 15'($urandom());
      uns_producer = 12'($urandom());
      idle = 1'($urandom());
      read_all();
    end

    // unmapped addresses and unaligned accesses
    for (int addr = 0; addr < 4096; addr += 4) begin
      if (find(12'(addr)) < 0) begin
        apb(12'(addr), 1'($urandom()), $urandom(), data, error);
      end
    end
    for (int i = 0; i < 64; i++) begin
      apb(registers[$urandom_range(registers.size()-1)].addr + 12'($urandom_range(1, 3)),
          1'($urandom()), $urandom(), data, error);
    end
    read_all();

    // interrupt: status, mask and clearing, with an event in the clearing cycle
    event_percent = 30;
    for (int i = 0; i < 200; i++) begin
      case ($urandom_range(
          2
      ))
        0: write_reg(12'h024, $urandom());
        1: write_reg(12'h020, $urandom());
        default: read_reg(12'h020, data);
      endcase
    end
    quiet(2);

    // drop counters: clear, simultaneous increments of one reason, saturation
    for (int i = 0; i < COUNTERS; i++) begin
      write_reg(counter_addr(i), $urandom());
    end
    same_reason  = 1'b1;
    drop_percent = 70;
    repeat (2000) @(negedge clk);
    quiet(4);
    same_reason = 1'b0;
    for (int i = 0; i < COUNTERS; i++) begin
      read_reg(counter_addr(i), data);
    end
    for (int i = 0; i < COUNTERS; i++) begin
      if (i == 16) begin
        dut.rx_frames_reg = 32'hFFFF_FFFA;
      end else if (i == 17) begin
        dut.timer_checks_reg = 32'hFFFF_FFFA;
      end else begin
        dut.drop_count_reg[i] = 32'hFFFF_FFFA;
      end
      model_count[i] = 64'hFFFF_FFFA;
      history[0][i]  = 64'hFFFF_FFFA;
    end
    same_reason  = 1'b1;
    drop_percent = 90;
    repeat (200) @(negedge clk);
    quiet(4);
    for (int i = 0; i < COUNTERS; i++) begin
      read_check(counter_addr(i), 32'hFFFF_FFFF);
    end

    // TX_FRAMES wraps at 32 bits and ignores writes
    drop_percent = 0;
    quiet(4);
    dut.tx_frames_reg = 32'hFFFF_FFFD;
    model_tx_frames   = 32'hFFFF_FFFD;
    for (int h = 0; h < HISTORY; h++) begin
      tx_history[h] = 32'hFFFF_FFFD;
    end
    drop_percent = 100;
    repeat (5) @(negedge clk);
    drop_percent = 0;
    quiet(4);
    write_reg(12'h0C0, 32'h1234_5678);
    read_reg(12'h0C0, data);
    if (data > 32'd8) begin
      $display("FAIL tb_cfx_regs: TX_FRAMES read %h after its wrap", data);
      errors++;
    end

    // a clearing write with events in its own cycles, which count after it
    fixed_reason = 7;
    drop_percent = 100;
    write_reg(12'h11C, 0);
    quiet(4);
    read_reg(12'h11C, data);
    fixed_reason = -1;

    // login commands: handshake, busy, ignored writes
    for (int i = 0; i < 40; i++) begin
      write_reg(12'h094, $urandom());
      write_reg(12'h098, $urandom());
      write_reg(12'h09C, $urandom());
      write_reg(12'h090, {1'b1, 6'($urandom()), 9'($urandom()), 14'($urandom()), 2'($urandom())});
      read_reg(12'h0A0, data);
      read_reg(12'h00C, data);
      write_reg(12'h090, {1'b1, 31'($urandom())});
      write_reg(12'h090, {1'b0, 31'($urandom())});
      read_reg(12'h0A0, data);
      wait_login_idle();
      read_reg(12'h0A0, data);
    end
    done_delay_max = 0;
    write_reg(12'h090, 32'h8000_0000);
    write_reg(12'h090, 32'h8001_0001);
    wait_login_idle();
    read_reg(12'h0A0, data);

    // random traffic with resets in mid-traffic
    done_delay_max = 30;
    event_percent  = 10;
    drop_percent   = 40;
    while (cycle < RANDOM_CYCLES) begin
      logic [11:0] addr;
      slot = $urandom_range(registers.size() - 1);
      addr = ($urandom_range(9) == 0) ? 12'($urandom()) & 12'hFFC : registers[slot].addr;
      if (registers[slot].kind == COUNTER && find(addr) == slot) begin
        apb(addr, 1'b0, '0, data, error);
      end else if (addr == 12'h090) begin
        apb(addr, 1'b1, {1'($urandom()), 31'($urandom())}, data, error);
      end else if (find(addr) >= 0 && registers[find(addr)].kind == COUNTER) begin
        apb(addr, 1'b0, '0, data, error);
      end else begin
        apb(addr, 1'($urandom()), $urandom(), data, error);
      end
      if ($urandom_range(499) == 0) begin
        @(negedge clk);
        wait_allowed = 1;
        reset_with_access($urandom_range(1, 4));
        read_all();
      end
    end

    quiet(50);
    wait_login_idle();
    if (commands_started < 40 || commands_done < 40 || error_responses < 100) begin
      $display("FAIL tb_cfx_regs: only %0d login commands, %0d error responses", commands_started,
               error_responses);
      errors++;
    end
    if (errors == 0) begin
      $display("PASS tb_cfx_regs: %0d accesses, %0d login commands, %0d cycles", accesses,
               commands_started, cycle);
    end else begin
      $display("FAIL tb_cfx_regs: %0d errors", errors);
    end
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on MULTIDRIVENPROC */
/* verilator lint_on BLKSEQ */

bind cfx_regs cfx_regs_checker regs_checker (
    .clk          (clk),
    .rst          (rst),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .m_cmd_valid  (m_cmd_valid),
    .m_cmd_ready  (m_cmd_ready),
    .m_cmd_op     (m_cmd_op),
    .m_cmd_slot   (m_cmd_slot),
    .m_cmd_s_id   (m_cmd_s_id),
    .m_cmd_param  (m_cmd_param),
    .s_cmd_done   (s_cmd_done),
    .login_busy   (login_busy_reg),
    .irq_status   (irq_status_reg),
    .irq_mask     (irq_mask_reg),
    .irq          (irq),
    .busy         (busy)
);
