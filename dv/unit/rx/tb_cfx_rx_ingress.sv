// ============================================================================
// tb_cfx_rx_ingress.sv : RX ingress unit testbench
// ============================================================================
`include "cfx_defs.vh"

module tb_cfx_rx_ingress #(
    parameter int EXCH_LOG2   = 12,
    parameter int LOGIN_LOG2  = 9,
    parameter int MAX_PAYLOAD = 2112
);

  localparam int MAX_BEATS = (MAX_PAYLOAD + 31) / 32;
  localparam int ROWS = 256;
  localparam int SLOTS = `CFX_PBUF_SLOTS;
  localparam int POINTERS = 2 * SLOTS;
  // Released rows return to the free list one per cycle, the first of them
  // at most this many cycles after the release row moves.
  localparam int RETURN_LAG = 4;
  localparam int WATCHDOG = 2_000_000;
  localparam int STALL_LIMIT = 20_000;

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
      $display("FAIL tb_cfx_rx_ingress: watchdog at cycle %0d in phase %s", cycle, phase);
      $finish;
    end
    if (cycle - last_progress > STALL_LIMIT) begin
      $display("FAIL tb_cfx_rx_ingress: no progress for %0d cycles in phase %s", STALL_LIMIT,
               phase);
      $finish;
    end
  end

  // ---- DUT ------------------------------------------------------------------
  logic                       s_rx_valid;
  logic                       s_rx_ready;
  logic                       s_rx_header;
  logic [                7:0] s_rx_r_ctl;
  logic [               23:0] s_rx_d_id;
  logic [                7:0] s_rx_cs_ctl;
  logic [               23:0] s_rx_s_id;
  logic [                7:0] s_rx_type;
  logic [               23:0] s_rx_f_ctl;
  logic [                7:0] s_rx_seq_id;
  logic [                7:0] s_rx_df_ctl;
  logic [               15:0] s_rx_seq_cnt;
  logic [               15:0] s_rx_ox_id;
  logic [               15:0] s_rx_rx_id;
  logic [               31:0] s_rx_parameter;
  logic [               10:0] s_rx_flags;
  logic                       s_rx_sof_initiate;
  logic [              255:0] s_rx_data;
  logic [                5:0] s_rx_bytes;
  logic                       s_rx_last;
  logic                       s_rx_crc_good;
  logic                       cfg_rx_enable;
  logic [               23:0] cfg_port_id;
  logic [                7:0] cfg_fcp_type;
  logic                       init_done;
  logic                       m_op_valid;
  logic                       m_op_ready;
  logic [    `CFX_RXOP_W-1:0] m_op_data;
  logic                       s_pbuf_rd_valid;
  logic                       s_pbuf_rd_ready;
  logic [`CFX_PBUF_SLOT_W-1:0] s_pbuf_rd_row;
  logic                       m_pbuf_rd_valid;
  logic [              511:0] m_pbuf_rd_data;
  logic [  `CFX_HANDLE_W-1:0] pbuf_write_row;
  logic [`CFX_FRAME_NUMBER_W-1:0] pbuf_write_frame;
  logic [  `CFX_HANDLE_W-1:0] s_pbuf_release_row;
  logic                       s_free_valid;
  logic                       free_room;
  logic [  `CFX_HANDLE_W-1:0] s_free_start;
  logic [  `CFX_HANDLE_W-1:0] s_free_end;
  logic                       free_go;
  logic [  `CFX_PBUF_ROW_W:0] rows_in_use;
  logic                       m_drop_valid;
  logic [    `CFX_DROP_W-1:0] m_drop_reason;
  logic                       busy;
  logic                       unit_clk;

  // Configuration the next frames are built for; the DUT inputs follow with
  // a non-blocking write.
  logic [               23:0] port_id;
  logic [                7:0] fcp_type;

  // The unit runs on a gated clock enabled as the top enables it, so a busy
  // flag that drops early loses work and fails the scoreboard.
`ifdef CFX_ASAP7
  // The clock gate cell has no simulation model, so the macro view of the
  // RAMs runs on the free clock.
  assign unit_clk = clk;
`else
  cfx_clock_gate gate (
      .clk        (clk),
      .enable     (busy || s_rx_valid || s_pbuf_rd_valid || rst),
      .test_enable(1'b0),
      .gated_clk  (unit_clk)
  );
`endif

  cfx_rx_ingress #(
      .EXCH_LOG2  (EXCH_LOG2),
      .LOGIN_LOG2 (LOGIN_LOG2),
      .MAX_PAYLOAD(MAX_PAYLOAD)
  ) dut (
      .clk               (unit_clk),
      .rst               (rst),
      .s_rx_valid        (s_rx_valid),
      .s_rx_ready        (s_rx_ready),
      .s_rx_header       (s_rx_header),
      .s_rx_r_ctl        (s_rx_r_ctl),
      .s_rx_d_id         (s_rx_d_id),
      .s_rx_cs_ctl       (s_rx_cs_ctl),
      .s_rx_s_id         (s_rx_s_id),
      .s_rx_type         (s_rx_type),
      .s_rx_f_ctl        (s_rx_f_ctl),
      .s_rx_seq_id       (s_rx_seq_id),
      .s_rx_df_ctl       (s_rx_df_ctl),
      .s_rx_seq_cnt      (s_rx_seq_cnt),
      .s_rx_ox_id        (s_rx_ox_id),
      .s_rx_rx_id        (s_rx_rx_id),
      .s_rx_parameter    (s_rx_parameter),
      .s_rx_flags        (s_rx_flags),
      .s_rx_sof_initiate (s_rx_sof_initiate),
      .s_rx_data         (s_rx_data),
      .s_rx_bytes        (s_rx_bytes),
      .s_rx_last         (s_rx_last),
      .s_rx_crc_good     (s_rx_crc_good),
      .cfg_rx_enable     (cfg_rx_enable),
      .cfg_port_id       (cfg_port_id),
      .cfg_fcp_type      (cfg_fcp_type),
      .init_done         (init_done),
      .m_op_valid        (m_op_valid),
      .m_op_ready        (m_op_ready),
      .m_op_data         (m_op_data),
      .s_pbuf_rd_valid   (s_pbuf_rd_valid),
      .s_pbuf_rd_ready   (s_pbuf_rd_ready),
      .s_pbuf_rd_row     (s_pbuf_rd_row),
      .m_pbuf_rd_valid   (m_pbuf_rd_valid),
      .m_pbuf_rd_data    (m_pbuf_rd_data),
      .pbuf_write_row    (pbuf_write_row),
      .pbuf_write_frame  (pbuf_write_frame),
      .s_pbuf_release_row(s_pbuf_release_row),
      .s_free_valid      (s_free_valid),
      .free_room         (free_room),
      .s_free_start      (s_free_start),
      .s_free_end        (s_free_end),
      .free_go           (free_go),
      .rows_in_use       (rows_in_use),
      .m_drop_valid      (m_drop_valid),
      .m_drop_reason     (m_drop_reason),
      .busy              (busy)
  );

  // ---- Frames ---------------------------------------------------------------
  typedef enum int {
    K_CONTEXT,
    K_ABTS,
    K_ELS,
    K_BLS,
    K_LINK_CONTROL,
    K_OTHER_TYPE,
    K_RESPONDER,
    K_ABTS_RESPONDER,
    K_DROP_D_ID,
    K_DROP_D_ID_ABTS,
    K_DROP_OX_ID,
    K_DROP_OX_ID_ABTS,
    K_DROP_BOTH,
    K_FIRMWARE_D_ID,
    K_FIRMWARE_OX_ID,
    K_KINDS
  } frame_kind_e;

  class rx_frame;
    logic [7:0] r_ctl;
    logic [23:0] d_id;
    logic [7:0] cs_ctl;
    logic [23:0] s_id;
    logic [7:0] frame_type;
    logic [23:0] f_ctl;
    logic [7:0] seq_id;
    logic [7:0] df_ctl;
    logic [15:0] seq_cnt;
    logic [15:0] ox_id;
    logic [15:0] rx_id;
    logic [31:0] parameter_value;
    logic [10:0] flags;
    logic sof;
    logic crc_good;
    int payload_bytes;
    bit orphan;
    logic [255:0] beats[$];
  endclass

  function automatic logic [255:0] random_beat();
    logic [255:0] beat;
    for (int i = 0; i < 8; i++) begin
      beat[i*32+:32] = $urandom();
    end
    return beat;
  endfunction

  function automatic rx_frame make_frame(frame_kind_e kind, int payload_bytes);
    rx_frame frame = new();
    int beats = (payload_bytes + 31) / 32;
    frame.r_ctl = {4'h0, 4'($urandom_range(15))};
    frame.d_id = port_id;
    frame.cs_ctl = 8'($urandom());
    frame.s_id = 24'($urandom());
    frame.frame_type = fcp_type;
    frame.f_ctl = 24'($urandom());
    frame.seq_id = 8'($urandom());
    frame.df_ctl = 8'($urandom());
    frame.seq_cnt = 16'($urandom());
    frame.ox_id = 16'($urandom_range(16'hFFFE));
    frame.rx_id = 16'($urandom());
    frame.parameter_value = $urandom();
    frame.flags = 11'($urandom());
    frame.flags[`CFX_FLAG_EXCH_CTX] = 1'b0;
    frame.sof = 1'($urandom());
    frame.crc_good = ($urandom_range(9) != 0);
    frame.payload_bytes = payload_bytes;
    frame.orphan = 1'b0;
    for (int i = 0; i < beats; i++) begin
      frame.beats.push_back(random_beat());
    end
    case (kind)
      K_CONTEXT: ;
      K_ABTS: frame.r_ctl = `CFX_RCTL_ABTS;
      K_ELS: frame.r_ctl = {`CFX_ROUTING_ELS, 4'($urandom_range(3, 2))};
      K_BLS: frame.r_ctl = {`CFX_ROUTING_BLS, 4'($urandom_range(6, 2))};
      K_LINK_CONTROL: frame.r_ctl = {`CFX_ROUTING_LINK_CTL, 4'($urandom_range(15))};
      K_OTHER_TYPE: frame.frame_type = fcp_type ^ 8'($urandom_range(255, 1));
      K_RESPONDER: frame.flags[`CFX_FLAG_EXCH_CTX] = 1'b1;
      K_ABTS_RESPONDER: begin
        frame.r_ctl = `CFX_RCTL_ABTS;
        frame.flags[`CFX_FLAG_EXCH_CTX] = 1'b1;
      end
      K_DROP_D_ID: frame.d_id = port_id ^ 24'(1 << $urandom_range(23));
      K_DROP_D_ID_ABTS: begin
        frame.r_ctl = `CFX_RCTL_ABTS;
        frame.d_id  = port_id ^ 24'($urandom_range(24'hFFFFFF, 1));
      end
      K_DROP_OX_ID: frame.ox_id = `CFX_OX_ID_NONE;
      K_DROP_OX_ID_ABTS: begin
        frame.r_ctl = `CFX_RCTL_ABTS;
        frame.ox_id = `CFX_OX_ID_NONE;
      end
      K_DROP_BOTH: begin
        frame.d_id  = ~port_id;
        frame.ox_id = `CFX_OX_ID_NONE;
      end
      K_FIRMWARE_D_ID: begin
        frame.r_ctl = {`CFX_ROUTING_ELS, 4'h2};
        frame.d_id  = ~port_id;
      end
      K_FIRMWARE_OX_ID: begin
        frame.r_ctl = {`CFX_ROUTING_LINK_CTL, 4'h0};
        frame.ox_id = `CFX_OX_ID_NONE;
      end
      default: ;
    endcase
    return frame;
  endfunction

  // ---- Reference calculations -----------------------------------------------
  // Set hashes from the specification formula: XOR of the key in chunks of
  // log2 - 1 bits from bit 0, the last chunk padded with zeros.
  function automatic int fold(longint unsigned key, int key_bits, int chunk_bits);
    longint unsigned result = 0;
    for (int start = 0; start < key_bits; start += chunk_bits) begin
      result ^= (key >> start) & ((64'd1 << chunk_bits) - 1);
    end
    return int'(result);
  endfunction

  function automatic int tag_set_of(logic [23:0] s_id, logic [15:0] ox_id);
    return fold({24'd0, s_id, ox_id}, 40, EXCH_LOG2 - 1);
  endfunction

  function automatic int login_set_of(logic [23:0] s_id);
    return fold({40'd0, s_id}, 24, LOGIN_LOG2 - 1);
  endfunction

  function automatic logic [1:0] class_of(rx_frame frame);
    if (frame.r_ctl[7:4] == 4'h0 && frame.frame_type == cfg_fcp_type &&
        !frame.flags[`CFX_FLAG_EXCH_CTX]) begin
      return `CFX_CLASS_CONTEXT;
    end
    if (frame.r_ctl == 8'h81 && !frame.flags[`CFX_FLAG_EXCH_CTX]) begin
      return `CFX_CLASS_ABTS;
    end
    return `CFX_CLASS_FIRMWARE;
  endfunction

  // A frame that fails the D_ID or OX_ID filter is counted CRC instead when
  // its CRC is bad. A bad CRC alone is no reason to drop here.
  function automatic logic [3:0] drop_of(rx_frame frame);
    logic [3:0] reason = `CFX_DROP_NONE;
    if (class_of(frame) == `CFX_CLASS_FIRMWARE) begin
      return `CFX_DROP_NONE;
    end
    if (frame.d_id != cfg_port_id) begin
      reason = `CFX_DROP_D_ID;
    end else if (frame.ox_id == 16'hFFFF) begin
      reason = `CFX_DROP_OX_ID;
    end
    if (reason != `CFX_DROP_NONE && !frame.crc_good) begin
      reason = `CFX_DROP_CRC;
    end
    return reason;
  endfunction

  // ---- Scoreboard -----------------------------------------------------------
  logic [`CFX_RXOP_W-1:0] expected_records [ $];
  logic [            3:0] expected_drops   [ $];
  logic [          511:0] expected_rows    [ $];
  int                     model_frame;
  int                     model_handle;
  int                     class_seen       [ 3];
  int                     drop_seen        [16];
  int                     drop_counted     [16];
  int                     oversize_seen;
  int                     header_only_seen;
  int                     records_checked;
  int                     rows_checked;

  // Slots of each stored frame, for rows returned ahead of the release row
  typedef struct {
    int start;
    int stop;
  } span_t;
  span_t frame_spans[$];

  task automatic expect_frame(rx_frame frame);
    logic [`CFX_RXOP_W-1:0] record;
    logic [1:0] frame_class = class_of(frame);
    logic [3:0] drop = drop_of(frame);
    int beats = frame.beats.size();
    int stored = (beats < MAX_BEATS) ? beats : MAX_BEATS;
    int rows = (stored + 1) / 2;
    bit oversize = (frame.payload_bytes > MAX_PAYLOAD);

    // A dropped frame is expected once its last transfer has been taken.
    if (drop != `CFX_DROP_NONE) begin
      drop_seen[drop]++;
      return;
    end
    class_seen[frame_class]++;
    if (oversize) begin
      oversize_seen++;
    end
    if (beats == 0) begin
      header_only_seen++;
    end

    record = '0;
    record[`CFX_RXOP_KIND] = `CFX_OP_HEADER;
    record[`CFX_RXOP_CLASS] = frame_class;
    record[`CFX_RXOP_HANDLE] = 11'(model_handle);
    record[`CFX_RXOP_FRAME] = 16'(model_frame);
    record[`CFX_RXOP_TAG_SET] = 11'(tag_set_of(frame.s_id, frame.ox_id));
    record[`CFX_RXOP_LOGIN_SET] = 8'(login_set_of(frame.s_id));
    record[`CFX_RXOP_FLAGS] = {frame.sof, frame.flags};
    record[`CFX_RXOP_HDR] = {
      frame.r_ctl,
      frame.d_id,
      frame.cs_ctl,
      frame.s_id,
      frame.frame_type,
      frame.f_ctl,
      frame.seq_id,
      frame.df_ctl,
      frame.seq_cnt,
      frame.ox_id,
      frame.rx_id,
      frame.parameter_value
    };
    expected_records.push_back(record);

    record[`CFX_RXOP_KIND] = `CFX_OP_END;
    // the whole payload length, also past MAX_PAYLOAD, saturating at the field
    record[`CFX_RXOP_LENGTH] = 12'((frame.payload_bytes > 4095) ? 4095 : frame.payload_bytes);
    record[`CFX_RXOP_CRC_GOOD] = frame.crc_good;
    record[`CFX_RXOP_OVERSIZE] = oversize;
    expected_records.push_back(record);

    for (int row = 0; row < rows; row++) begin
      logic [511:0] data;
      data[255:0]   = frame.beats[2*row];
      data[511:256] = (2 * row + 1 < stored) ? frame.beats[2*row+1] : 256'd0;
      expected_rows.push_back(data);
    end

    if (rows != 0) begin
      frame_spans.push_back('{model_handle, (model_handle + rows) % POINTERS});
    end
    model_frame  = (model_frame + 1) % 65536;
    model_handle = (model_handle + rows) % POINTERS;
  endtask

  // ---- MAC driver -----------------------------------------------------------
  rx_frame       frame_queue          [$];
  rx_frame       current;
  logic    [3:0] current_drop;
  int            beat_index;
  bit            sending;
  int            gap_percent;
  int            transfers;
  int            first_transfer_cycle;
  int            last_transfer_cycle;
  int            stall_cycles;
  int            stall_not_full;
  int            rows_allocated;
  int            rows_taken_total;
  int            rows_released_total;
  int            rows_returned_model;
  int            released_history[RETURN_LAG];
  int            release_seen;
  int            max_rows_in_use;
  bit            check_full_stalls;

  task automatic drive_idle();
    s_rx_valid    <= 1'b0;
    s_rx_header   <= 1'($urandom());
    s_rx_last     <= 1'($urandom());
    s_rx_r_ctl    <= 8'($urandom());
    s_rx_d_id     <= 24'($urandom());
    s_rx_ox_id    <= 16'($urandom());
    s_rx_data     <= random_beat();
    s_rx_bytes    <= 6'($urandom());
    s_rx_crc_good <= 1'($urandom());
  endtask

  task automatic drive_transfer(rx_frame frame, int index);
    int beats = frame.beats.size();
    s_rx_valid <= 1'b1;
    if (index < 0) begin
      s_rx_header       <= 1'b1;
      s_rx_r_ctl        <= frame.r_ctl;
      s_rx_d_id         <= frame.d_id;
      s_rx_cs_ctl       <= frame.cs_ctl;
      s_rx_s_id         <= frame.s_id;
      s_rx_type         <= frame.frame_type;
      s_rx_f_ctl        <= frame.f_ctl;
      s_rx_seq_id       <= frame.seq_id;
      s_rx_df_ctl       <= frame.df_ctl;
      s_rx_seq_cnt      <= frame.seq_cnt;
      s_rx_ox_id        <= frame.ox_id;
      s_rx_rx_id        <= frame.rx_id;
      s_rx_parameter    <= frame.parameter_value;
      s_rx_flags        <= frame.flags;
      s_rx_sof_initiate <= frame.sof;
      s_rx_data         <= random_beat();
      s_rx_bytes        <= 6'($urandom());
      s_rx_last         <= (beats == 0);
      s_rx_crc_good     <= (beats == 0) ? frame.crc_good : 1'($urandom());
    end else begin
      s_rx_header <= 1'b0;
      s_rx_r_ctl  <= 8'($urandom());
      s_rx_d_id   <= 24'($urandom());
      s_rx_ox_id  <= 16'($urandom());
      s_rx_data   <= frame.beats[index];
      s_rx_last   <= (index == beats - 1);
      if (index == beats - 1) begin
        s_rx_bytes    <= 6'(frame.payload_bytes - 32 * (beats - 1));
        s_rx_crc_good <= frame.crc_good;
      end else begin
        s_rx_bytes    <= 6'd32;
        s_rx_crc_good <= 1'($urandom());
      end
    end
  endtask

  // Payload rows that the next beat of the current frame would start
  function automatic bit next_beat_takes_row();
    if (!sending || beat_index < 0 || current.orphan) begin
      return 1'b0;
    end
    return current_drop == `CFX_DROP_NONE && beat_index < MAX_BEATS && beat_index % 2 == 0;
  endfunction

  // During reset the driver offers reset_frame, so its header is waiting in
  // the first cycle after reset. The model restarts with the DUT.
  rx_frame reset_frame;

  always @(posedge clk) begin
    if (rst) begin
      expected_records.delete();
      expected_drops.delete();
      expected_rows.delete();
      frame_spans.delete();
      model_frame    = 0;
      model_handle   = 0;
      rows_allocated = 0;
      rows_taken_total    = 0;
      rows_released_total = 0;
      rows_returned_model = 0;
      release_seen        = 0;
      foreach (released_history[index]) released_history[index] = 0;
      sending        = 1'b0;
      if (reset_frame != null) begin
        current    = reset_frame;
        beat_index = -1;
        sending    = 1'b1;
        drive_transfer(current, beat_index);
      end else begin
        drive_idle();
      end
    end else begin
      // The slowest return of released rows that the design may show
      rows_released_total += (int'(s_pbuf_release_row) - release_seen + POINTERS) % POINTERS;
      release_seen = int'(s_pbuf_release_row);
      if (rows_returned_model < released_history[RETURN_LAG-1]) begin
        rows_returned_model++;
      end
      for (int index = RETURN_LAG - 1; index > 0; index--) begin
        released_history[index] = released_history[index-1];
      end
      released_history[0] = rows_released_total;

      if (s_rx_valid && !s_rx_ready && init_done && cfg_rx_enable) begin
        stall_cycles++;
        if (check_full_stalls && !(next_beat_takes_row() &&
            rows_taken_total - rows_returned_model >= ROWS)) begin
          stall_not_full++;
        end
      end
      if (s_rx_valid && s_rx_ready) begin
        transfers++;
        last_progress = cycle;
        if (first_transfer_cycle < 0) begin
          first_transfer_cycle = cycle;
        end
        last_transfer_cycle = cycle;
        // The filters see the configuration at the header transfer.
        if (beat_index < 0 && !current.orphan) begin
          expect_frame(current);
          current_drop = drop_of(current);
        end
        if (s_rx_last && !current.orphan && current_drop != `CFX_DROP_NONE) begin
          expected_drops.push_back(current_drop);
        end
        if (next_beat_takes_row()) begin
          rows_allocated = (rows_allocated + 1) % POINTERS;
          rows_taken_total++;
        end
        if (s_rx_last) begin
          sending = 1'b0;
        end else begin
          beat_index++;
        end
      end

      if (!(s_rx_valid && !s_rx_ready)) begin
        if (!sending && frame_queue.size() != 0) begin
          current    = frame_queue.pop_front();
          beat_index = current.orphan ? 0 : -1;
          sending    = 1'b1;
        end
        if (sending && $urandom_range(99) >= gap_percent) begin
          drive_transfer(current, beat_index);
        end else begin
          drive_idle();
        end
      end
    end
  end

  // ---- Record and drop monitors ---------------------------------------------
  int op_ready_percent;

  function automatic string record_text(logic [`CFX_RXOP_W-1:0] record);
    return $sformatf(
        "kind %0d class %0d handle %0d frame %0d tag %0h login %0h len %0d crc %0b over %0b flags %0h hdr %0h",
        record[`CFX_RXOP_KIND],
        record[`CFX_RXOP_CLASS],
        record[`CFX_RXOP_HANDLE],
        record[`CFX_RXOP_FRAME],
        record[`CFX_RXOP_TAG_SET],
        record[`CFX_RXOP_LOGIN_SET],
        record[`CFX_RXOP_LENGTH],
        record[`CFX_RXOP_CRC_GOOD],
        record[`CFX_RXOP_OVERSIZE],
        record[`CFX_RXOP_FLAGS],
        record[`CFX_RXOP_HDR]
    );
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      m_op_ready <= 1'b0;
    end else begin
      if (m_op_valid && m_op_ready) begin
        last_progress = cycle;
        checks++;
        records_checked++;
        // An end pass leaves only once its frame is wholly in the buffer.
        if (m_op_data[`CFX_RXOP_KIND] == `CFX_OP_END &&
            16'(pbuf_write_frame - m_op_data[`CFX_RXOP_FRAME]) == 16'd0) begin
          $display("FAIL tb_cfx_rx_ingress: cycle %0d end pass of frame %0d before its rows",
                   cycle, m_op_data[`CFX_RXOP_FRAME]);
          errors++;
        end
        if (expected_records.size() == 0) begin
          $display("FAIL tb_cfx_rx_ingress: cycle %0d unexpected record %s", cycle, record_text(
                   m_op_data));
          errors++;
        end else begin
          if (m_op_data !== expected_records[0]) begin
            $display(
                "FAIL tb_cfx_rx_ingress: cycle %0d phase %s record\n  got      %s\n  expected %s",
                cycle, phase, record_text(m_op_data), record_text(expected_records[0]));
            errors++;
          end
          void'(expected_records.pop_front());
        end
      end
      if (m_drop_valid) begin
        checks++;
        drop_counted[m_drop_reason]++;
        if (expected_drops.size() == 0 || m_drop_reason != expected_drops[0]) begin
          $display("FAIL tb_cfx_rx_ingress: cycle %0d unexpected drop %0d", cycle, m_drop_reason);
          errors++;
        end
        if (expected_drops.size() != 0) begin
          void'(expected_drops.pop_front());
        end
      end
      m_op_ready <= ($urandom_range(99) < op_ready_percent);
    end
  end

  // ---- Payload reader -------------------------------------------------------
  // Stands in for the placement engine: reads every written row in order,
  // checks it and releases it once its data has arrived.
  int read_pointer;
  int release_pointer;
  int reader_percent;
  bit release_hold;
  int reads_in_flight;
  int early_percent;
  int early_waiting;
  int early_returned;
  bit pushed;

  always @(posedge clk) begin
    if (rst) begin
      s_free_valid       <= 1'b0;
      s_free_start       <= '0;
      s_free_end         <= '0;
      free_go            <= 1'b0;
      early_waiting   = 0;
      s_pbuf_rd_valid    <= 1'b0;
      s_pbuf_rd_row      <= 10'($urandom());
      s_pbuf_release_row <= '0;
      read_pointer    = 0;
      release_pointer = 0;
      reads_in_flight = 0;
    end else begin
      if (m_pbuf_rd_valid) begin
        checks++;
        rows_checked++;
        last_progress = cycle;
        if (expected_rows.size() == 0) begin
          $display("FAIL tb_cfx_rx_ingress: cycle %0d unexpected row read", cycle);
          errors++;
        end else begin
          if (m_pbuf_rd_data !== expected_rows[0]) begin
            $display(
                "FAIL tb_cfx_rx_ingress: cycle %0d phase %s row %0d data\n  got      %h\n  expected %h",
                cycle, phase, (read_pointer - reads_in_flight + POINTERS) % POINTERS,
                m_pbuf_rd_data, expected_rows[0]);
            errors++;
          end
          void'(expected_rows.pop_front());
        end
        reads_in_flight--;
      end
      // Rows of a frame whose reads have all returned may go back ahead of
      // the release row, which passes them no earlier than the next cycle.
      pushed = 1'b0;
      s_free_valid <= 1'b0;
      free_go      <= 1'b0;
      if (early_waiting != 0 && $urandom_range(99) < 50) begin
        free_go <= 1'b1;
        early_waiting--;
      end
      while (frame_spans.size() != 0 &&
             ((frame_spans[0].start - release_pointer + POINTERS) % POINTERS) >= SLOTS) begin
        void'(frame_spans.pop_front());
      end
      if (frame_spans.size() != 0 && free_room && $urandom_range(99) < early_percent &&
          ((read_pointer - reads_in_flight - frame_spans[0].stop + 2 * POINTERS) % POINTERS) <
          SLOTS) begin
        s_free_valid <= 1'b1;
        s_free_start <= 11'(frame_spans[0].start);
        s_free_end   <= 11'(frame_spans[0].stop);
        void'(frame_spans.pop_front());
        early_waiting++;
        early_returned++;
        pushed = 1'b1;
      end
      if (!pushed && (!release_hold || (early_percent != 0 && cycle % 700 == 0))) begin
        release_pointer = (read_pointer - reads_in_flight + POINTERS) % POINTERS;
      end
      s_pbuf_release_row <= 11'(release_pointer);

      if (s_pbuf_rd_valid && s_pbuf_rd_ready) begin
        read_pointer = (read_pointer + 1) % POINTERS;
        reads_in_flight++;
      end
      if (!(s_pbuf_rd_valid && !s_pbuf_rd_ready)) begin
        if (read_pointer != int'(pbuf_write_row) && $urandom_range(99) < reader_percent) begin
          s_pbuf_rd_valid <= 1'b1;
          s_pbuf_rd_row   <= 10'(read_pointer);
        end else begin
          s_pbuf_rd_valid <= 1'b0;
          s_pbuf_rd_row   <= 10'($urandom());
        end
      end
    end
  end

  always @(posedge clk) begin
    int in_use;
    in_use = (rows_allocated - int'(s_pbuf_release_row) + POINTERS) % POINTERS;
    if (!rst && in_use > max_rows_in_use) begin
      max_rows_in_use = in_use;
    end
  end

  // ---- Phase helpers --------------------------------------------------------
  task automatic set_config(logic [23:0] new_port_id, logic [7:0] new_fcp_type);
    port_id  = new_port_id;
    fcp_type = new_fcp_type;
    cfg_port_id  <= new_port_id;
    cfg_fcp_type <= new_fcp_type;
  endtask

  task automatic set_traffic(int gap, int op_ready, int reader);
    gap_percent      = gap;
    op_ready_percent = op_ready;
    reader_percent   = reader;
  endtask

  // Waits until every frame is through and the scoreboard has been quiet for
  // a few cycles, then expects busy low.
  task automatic wait_drained();
    int quiet = 0;
    while (quiet < 4) begin
      @(posedge clk);
      if (frame_queue.size() == 0 && !sending && expected_records.size() == 0 &&
          expected_drops.size() == 0 && expected_rows.size() == 0 && reads_in_flight == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
    if (busy) begin
      $display("FAIL tb_cfx_rx_ingress: busy still high with nothing held, phase %s", phase);
      errors++;
    end
  endtask

  task automatic apply_reset(int cycles, bit first_frame);
    @(posedge clk);
    rst <= 1'b1;
    frame_queue.delete();
    reset_frame = first_frame ? make_frame(K_CONTEXT, $urandom_range(96, 0)) : null;
    repeat (cycles) @(posedge clk);
    rst <= 1'b0;
  endtask

  function automatic int random_length();
    case ($urandom_range(
        9
    ))
      0: return 0;
      1: return $urandom_range(32, 1);
      2: return MAX_PAYLOAD;
      3: return MAX_PAYLOAD + $urandom_range(100, 1);
      4: return 128;
      default: return $urandom_range(MAX_PAYLOAD, 1);
    endcase
  endfunction

  // ---- Phases ---------------------------------------------------------------
  task automatic phase_classes();
    phase = "classes";
    set_traffic(20, 70, 80);
    for (int round = 0; round < 6; round++) begin
      for (int kind = 0; kind < K_KINDS; kind++) begin
        frame_queue.push_back(make_frame(frame_kind_e'(kind), random_length()));
      end
    end
    wait_drained();

    // Another FCP_TYPE and port ID; frames built for the old ones now fall to
    // firmware or are dropped.
    for (int kind = 0; kind < K_KINDS; kind++) begin
      frame_queue.push_back(make_frame(frame_kind_e'(kind), random_length()));
    end
    set_config(24'h123456, 8'h05);
    for (int kind = 0; kind < K_KINDS; kind++) begin
      frame_queue.push_back(make_frame(frame_kind_e'(kind), random_length()));
    end
    wait_drained();
    set_config(24'h0A0B0C, `CFX_TYPE_FCP_DEFAULT);
  endtask

  task automatic phase_header_only();
    phase = "header-only";
    set_traffic(0, 100, 100);
    for (int i = 0; i < 200; i++) begin
      frame_queue.push_back(make_frame(frame_kind_e'($urandom_range(K_KINDS - 1)), 0));
    end
    wait_drained();
    set_traffic(30, 40, 50);
    for (int i = 0; i < 200; i++) begin
      frame_queue.push_back(make_frame(K_CONTEXT, ($urandom_range(1) != 0) ? 0 : 32));
    end
    wait_drained();
  endtask

  task automatic phase_oversize();
    phase = "oversize";
    set_traffic(10, 80, 90);
    for (int extra = -2; extra <= 70; extra++) begin
      frame_queue.push_back(make_frame(K_CONTEXT, MAX_PAYLOAD + extra));
      frame_queue.push_back(make_frame(K_ELS, 32 * MAX_BEATS + extra));
    end
    frame_queue.push_back(make_frame(K_CONTEXT, 2 * MAX_PAYLOAD + 100));
    // lengths at and past the largest value of the length field
    for (int extra = -33; extra <= 33; extra += 11) begin
      frame_queue.push_back(make_frame(K_CONTEXT, 4095 + extra));
    end
    frame_queue.push_back(make_frame(K_CONTEXT, 8200));
    frame_queue.push_back(make_frame(K_DROP_D_ID, 2 * MAX_PAYLOAD));
    wait_drained();
  endtask

  task automatic phase_rate(int payload, int frames, real target);
    real rate;
    phase = $sformatf("rate %0d", payload);
    set_traffic(0, 100, 100);
    wait_drained();
    transfers = 0;
    first_transfer_cycle = -1;
    for (int i = 0; i < frames; i++) begin
      rx_frame frame = make_frame(K_CONTEXT, payload);
      frame.crc_good = 1'b1;
      frame_queue.push_back(frame);
    end
    wait_drained();
    rate = real'(transfers) / real'(last_transfer_cycle - first_transfer_cycle + 1);
    $display(
        "RATE tb_cfx_rx_ingress: %0d-byte frames, %0d transfers in %0d cycles, %0.4f per cycle",
        payload, transfers, last_transfer_cycle - first_transfer_cycle + 1, rate);
    if (rate < target) begin
      $display("FAIL tb_cfx_rx_ingress: rate %0.4f below %0.4f for %0d-byte frames", rate, target,
               payload);
      errors++;
    end
  endtask

  task automatic phase_buffer_full();
    phase = "buffer full";
    set_traffic(0, 100, 0);
    wait_drained();
    release_hold      = 1'b1;
    check_full_stalls = 1'b1;
    stall_cycles      = 0;
    stall_not_full    = 0;
    max_rows_in_use   = 0;
    for (int rows = 0; rows < ROWS + 100;) begin
      int length = $urandom_range(MAX_PAYLOAD, 64);
      frame_queue.push_back(make_frame(K_CONTEXT, length));
      rows += (length + 63) / 64;
    end
    repeat (3000) @(posedge clk);
    last_progress = cycle;
    if (max_rows_in_use != ROWS || stall_cycles < 1000) begin
      $display("FAIL tb_cfx_rx_ingress: buffer reached %0d rows with %0d stall cycles",
               max_rows_in_use, stall_cycles);
      errors++;
    end
    if (stall_not_full != 0) begin
      $display("FAIL tb_cfx_rx_ingress: %0d stall cycles with the buffer not full", stall_not_full);
      errors++;
    end
    $display("INFO tb_cfx_rx_ingress: buffer full at %0d rows, %0d stall cycles", max_rows_in_use,
             stall_cycles);
    check_full_stalls = 1'b0;
    release_hold      = 1'b0;
    set_traffic(0, 100, 60);
    wait_drained();
  endtask

  // Frames go back ahead of a release row held for long stretches, so the
  // slot ring holds more frames than the buffer has rows.
  task automatic phase_early_return();
    int slots_reached;
    phase = "early return";
    set_traffic(0, 100, 100);
    wait_drained();
    early_returned = 0;
    early_percent  = 60;
    release_hold   = 1'b1;
    max_rows_in_use = 0;
    for (int i = 0; i < 300; i++) begin
      frame_queue.push_back(make_frame(K_CONTEXT, $urandom_range(MAX_PAYLOAD, 64)));
    end
    repeat (6000) @(posedge clk);
    slots_reached = max_rows_in_use;
    release_hold  = 1'b0;
    wait_drained();
    early_percent = 0;
    wait_drained();
    $display("INFO tb_cfx_rx_ingress: %0d frames returned early, %0d slots in use at most",
             early_returned, slots_reached);
    if (early_returned < 100 || slots_reached <= ROWS) begin
      $display("FAIL tb_cfx_rx_ingress: early return reached %0d frames and %0d slots",
               early_returned, slots_reached);
      errors++;
    end
  endtask

  task automatic phase_enables();
    int accepted;
    phase = "enables";
    set_traffic(0, 100, 100);
    wait_drained();
    cfg_rx_enable <= 1'b0;
    accepted = transfers;
    frame_queue.push_back(make_frame(K_CONTEXT, 100));
    repeat (50) @(posedge clk);
    last_progress = cycle;
    if (transfers != accepted) begin
      $display("FAIL tb_cfx_rx_ingress: transfer with RX_ENABLE low");
      errors++;
    end
    cfg_rx_enable <= 1'b1;
    wait_drained();
    init_done <= 1'b0;
    accepted = transfers;
    frame_queue.push_back(make_frame(K_ABTS, 0));
    repeat (50) @(posedge clk);
    last_progress = cycle;
    if (transfers != accepted) begin
      $display("FAIL tb_cfx_rx_ingress: transfer with init_done low");
      errors++;
    end
    init_done <= 1'b1;
    wait_drained();

    // Enable dropped in mid-frame stalls the frame, which then completes.
    for (int i = 0; i < 20; i++) begin
      frame_queue.push_back(make_frame(K_CONTEXT, 500));
      repeat ($urandom_range(12, 2)) @(posedge clk);
      cfg_rx_enable <= 1'b0;
      repeat ($urandom_range(10, 1)) @(posedge clk);
      cfg_rx_enable <= 1'b1;
    end
    wait_drained();
  endtask

  task automatic phase_orphans();
    phase = "orphan beats";
    set_traffic(10, 90, 90);
    for (int i = 0; i < 20; i++) begin
      rx_frame frame = make_frame(K_CONTEXT, $urandom_range(200, 1));
      frame.orphan = 1'b1;
      frame_queue.push_back(frame);
      frame_queue.push_back(make_frame(frame_kind_e'($urandom_range(K_KINDS - 1)), random_length()
                            ));
    end
    wait_drained();
  endtask

  function automatic rx_frame make_crc_frame(frame_kind_e kind, int payload_bytes, bit crc_good);
    rx_frame frame = make_frame(kind, payload_bytes);
    frame.crc_good = crc_good;
    return frame;
  endfunction

  task automatic clear_drop_counts();
    for (int reason = 0; reason < 16; reason++) begin
      drop_counted[reason] = 0;
    end
  endtask

  task automatic check_drop_counts(string name, int crc, int d_id, int ox_id);
    int others = 0;
    for (int reason = 0; reason < 16; reason++) begin
      if (4'(reason) != `CFX_DROP_CRC && 4'(reason) != `CFX_DROP_D_ID &&
          4'(reason) != `CFX_DROP_OX_ID) begin
        others += drop_counted[reason];
      end
    end
    checks++;
    if (drop_counted[`CFX_DROP_CRC] != crc || drop_counted[`CFX_DROP_D_ID] != d_id ||
        drop_counted[`CFX_DROP_OX_ID] != ox_id || others != 0) begin
      $display(
          "FAIL tb_cfx_rx_ingress: %s drops CRC %0d D_ID %0d OX_ID %0d other %0d, expected %0d %0d %0d 0",
          name, drop_counted[`CFX_DROP_CRC], drop_counted[`CFX_DROP_D_ID],
          drop_counted[`CFX_DROP_OX_ID], others, crc, d_id, ox_id);
      errors++;
    end
  endtask

  // A bad CRC outranks the D_ID and OX_ID filters, and the frame is counted
  // once, at its last transfer. Counts follow the drop precedence rule.
  task automatic phase_crc_precedence();
    logic [`CFX_HANDLE_W-1:0] write_row;
    logic [`CFX_HANDLE_W-1:0] alloc_row;
    int span;

    phase = "CRC precedence";
    set_traffic(30, 80, 80);
    wait_drained();
    clear_drop_counts();
    write_row = pbuf_write_row;
    alloc_row = dut.alloc_row_reg;

    // Dropped frames only, so no payload row may move
    frame_queue.push_back(make_crc_frame(K_DROP_D_ID, 200, 1'b0));
    frame_queue.push_back(make_crc_frame(K_DROP_D_ID, 0, 1'b0));
    frame_queue.push_back(make_crc_frame(K_DROP_D_ID_ABTS, 64, 1'b0));
    frame_queue.push_back(make_crc_frame(K_DROP_D_ID_ABTS, 0, 1'b0));
    frame_queue.push_back(make_crc_frame(K_DROP_OX_ID, 100, 1'b0));
    frame_queue.push_back(make_crc_frame(K_DROP_OX_ID, 0, 1'b0));
    frame_queue.push_back(make_crc_frame(K_DROP_OX_ID_ABTS, 0, 1'b0));
    frame_queue.push_back(make_crc_frame(K_DROP_BOTH, MAX_PAYLOAD, 1'b0));
    frame_queue.push_back(make_crc_frame(K_DROP_D_ID, 200, 1'b1));
    frame_queue.push_back(make_crc_frame(K_DROP_D_ID, 0, 1'b1));
    frame_queue.push_back(make_crc_frame(K_DROP_D_ID_ABTS, 33, 1'b1));
    frame_queue.push_back(make_crc_frame(K_DROP_OX_ID, 96, 1'b1));
    frame_queue.push_back(make_crc_frame(K_DROP_BOTH, 0, 1'b1));
    wait_drained();
    check_drop_counts("dropped frames", 8, 4, 1);
    checks++;
    if (pbuf_write_row != write_row || dut.alloc_row_reg != alloc_row) begin
      $display("FAIL tb_cfx_rx_ingress: dropped payload took rows %0d to %0d", write_row,
               pbuf_write_row);
      errors++;
    end

    // A bad CRC on a frame that passes the filters is not counted here.
    clear_drop_counts();
    frame_queue.push_back(make_crc_frame(K_CONTEXT, 150, 1'b0));
    frame_queue.push_back(make_crc_frame(K_ABTS, 0, 1'b0));
    frame_queue.push_back(make_crc_frame(K_ELS, 40, 1'b0));
    frame_queue.push_back(make_crc_frame(K_FIRMWARE_D_ID, 0, 1'b0));
    wait_drained();
    check_drop_counts("filtered frames", 0, 0, 0);

    // Back to back at full rate, dropped frames between good ones
    set_traffic(0, 100, 100);
    clear_drop_counts();
    stall_cycles = 0;
    transfers = 0;
    first_transfer_cycle = -1;
    for (int round = 0; round < 50; round++) begin
      frame_queue.push_back(make_crc_frame(K_CONTEXT, 128, 1'b1));
      frame_queue.push_back(make_crc_frame(K_DROP_D_ID, 128, 1'b0));
      frame_queue.push_back(make_crc_frame(K_CONTEXT, 160, 1'b1));
      frame_queue.push_back(make_crc_frame(K_DROP_D_ID, 0, 1'b0));
      frame_queue.push_back(make_crc_frame(K_DROP_D_ID, 128, 1'b1));
      frame_queue.push_back(make_crc_frame(K_ABTS, 128, 1'b1));
      frame_queue.push_back(make_crc_frame(K_DROP_OX_ID, 128, 1'b0));
      frame_queue.push_back(make_crc_frame(K_DROP_OX_ID, 0, 1'b1));
      frame_queue.push_back(make_crc_frame(K_CONTEXT, 128, 1'b0));
    end
    wait_drained();
    check_drop_counts("back to back", 150, 50, 50);
    span = last_transfer_cycle - first_transfer_cycle + 1;
    checks++;
    if (stall_cycles != 0 || transfers != span) begin
      $display("FAIL tb_cfx_rx_ingress: back to back, %0d transfers in %0d cycles, %0d stalls",
               transfers, span, stall_cycles);
      errors++;
    end
    $display("RATE tb_cfx_rx_ingress: drops between frames, %0d transfers in %0d cycles",
             transfers, span);
  endtask

  task automatic phase_random(int frames);
    phase = "random";
    for (int i = 0; i < frames; i++) begin
      if (i % 200 == 0) begin
        set_traffic($urandom_range(50), $urandom_range(100, 20), $urandom_range(100, 20));
        set_config(24'($urandom()), fcp_type);
      end
      while (frame_queue.size() > 20) begin
        @(posedge clk);
      end
      frame_queue.push_back(make_frame(frame_kind_e'($urandom_range(K_KINDS - 1)), random_length()
                            ));
    end
    wait_drained();
  endtask

  task automatic phase_resets();
    phase = "reset in traffic";
    for (int round = 0; round < 20; round++) begin
      set_traffic($urandom_range(30), $urandom_range(100, 30), $urandom_range(100, 30));
      for (int i = 0; i < 30; i++) begin
        frame_queue.push_back(make_frame(frame_kind_e'($urandom_range(K_KINDS - 1)), random_length()
                              ));
      end
      repeat ($urandom_range(400, 20)) @(posedge clk);

      // A header waits in the first cycle after reset. In odd rounds init_done
      // is low then, and the header must wait for it.
      if (round % 2 == 1) begin
        init_done <= 1'b0;
      end
      apply_reset($urandom_range(3, 1), 1'b1);
      if (round % 2 == 1) begin
        repeat ($urandom_range(5, 1)) @(posedge clk);
        init_done <= 1'b1;
      end
      last_progress = cycle;
      wait_drained();
    end
  endtask

  // ---- Main -----------------------------------------------------------------
  initial begin
    errors        = 0;
    checks        = 0;
    cycle         = 0;
    last_progress = 0;
    phase         = "reset";
    cfg_rx_enable = 1'b1;
    init_done     = 1'b1;
    reset_frame   = null;
    set_config(24'h0A0B0C, `CFX_TYPE_FCP_DEFAULT);
    release_hold         = 1'b0;
    check_full_stalls    = 1'b0;
    first_transfer_cycle = -1;
    set_traffic(0, 100, 100);
    rst = 1'b1;
    repeat (4) @(posedge clk);
    apply_reset(2, 1'b0);

    phase_classes();
    phase_header_only();
    phase_oversize();
    phase_crc_precedence();
    phase_rate(128, 2000, 0.999);
    phase_rate(MAX_PAYLOAD, 100, 0.999);
    phase_buffer_full();
    phase_early_return();
    phase_enables();
    phase_orphans();
    phase_random(4000);
    phase_resets();
    phase_random(500);

    for (int c = 0; c < 3; c++) begin
      if (class_seen[c] == 0) begin
        $display("FAIL tb_cfx_rx_ingress: class %0d never forwarded", c);
        errors++;
      end
    end
    if (drop_seen[`CFX_DROP_D_ID] == 0 || drop_seen[`CFX_DROP_OX_ID] == 0 ||
        drop_seen[`CFX_DROP_CRC] == 0 || oversize_seen == 0 || header_only_seen == 0) begin
      $display(
          "FAIL tb_cfx_rx_ingress: coverage hole: D_ID %0d OX_ID %0d CRC %0d oversize %0d header-only %0d",
          drop_seen[`CFX_DROP_D_ID], drop_seen[`CFX_DROP_OX_ID], drop_seen[`CFX_DROP_CRC],
          oversize_seen, header_only_seen);
      errors++;
    end
    $display(
        "INFO tb_cfx_rx_ingress: records %0d rows %0d context %0d ABTS %0d firmware %0d drops D_ID %0d OX_ID %0d CRC %0d oversize %0d header-only %0d",
        records_checked, rows_checked, class_seen[0], class_seen[1], class_seen[2],
        drop_seen[`CFX_DROP_D_ID], drop_seen[`CFX_DROP_OX_ID], drop_seen[`CFX_DROP_CRC],
        oversize_seen, header_only_seen);
    if (errors == 0) begin
      $display(
          "PASS tb_cfx_rx_ingress: EXCH_LOG2 %0d LOGIN_LOG2 %0d MAX_PAYLOAD %0d, %0d checks, %0d cycles",
          EXCH_LOG2, LOGIN_LOG2, MAX_PAYLOAD, checks, cycle);
    end else begin
      $display("FAIL tb_cfx_rx_ingress: %0d errors", errors);
    end
    $finish;
  end

endmodule

bind cfx_rx_ingress cfx_rx_ingress_checker #(
    .RX_BUNDLE_W(8 + 24 + 8 + 24 + 8 + 24 + 8 + 8 + 16 + 16 + 16 + 32 + 11 + 1 + 256 + 6 + 3)
) rx_ingress_checker (
    .clk(clk),
    .rst(rst),
    .s_rx_valid(s_rx_valid),
    .s_rx_ready(s_rx_ready),
    .s_rx_bundle({
      s_rx_r_ctl,
      s_rx_d_id,
      s_rx_cs_ctl,
      s_rx_s_id,
      s_rx_type,
      s_rx_f_ctl,
      s_rx_seq_id,
      s_rx_df_ctl,
      s_rx_seq_cnt,
      s_rx_ox_id,
      s_rx_rx_id,
      s_rx_parameter,
      s_rx_flags,
      s_rx_sof_initiate,
      s_rx_data,
      s_rx_bytes,
      s_rx_header,
      s_rx_last,
      s_rx_crc_good
    }),
    .s_rx_last(s_rx_last),
    .s_rx_crc_good(s_rx_crc_good),
    .cfg_rx_enable(cfg_rx_enable),
    .init_done(init_done),
    .m_op_valid(m_op_valid),
    .m_op_ready(m_op_ready),
    .m_op_data(m_op_data),
    .s_pbuf_rd_valid(s_pbuf_rd_valid),
    .s_pbuf_rd_ready(s_pbuf_rd_ready),
    .s_pbuf_rd_row(s_pbuf_rd_row),
    .m_pbuf_rd_valid(m_pbuf_rd_valid),
    .pbuf_write_row(pbuf_write_row),
    .s_pbuf_release_row(s_pbuf_release_row),
    .m_drop_valid(m_drop_valid),
    .m_drop_reason(m_drop_reason),
    .header_push(header_push),
    .end_push(end_push),
    .end_pending(end_pending_reg),
    .record_push(record_push),
    .fifo_ready(fifo_ready),
    .bubble(bubble),
    .alloc_row(alloc_row_reg)
);

bind cfx_rx_rows cfx_rx_rows_checker rows_checker (
    .clk         (clk),
    .rst         (rst),
    .alloc_take  (alloc_take),
    .alloc_slot  (alloc_slot),
    .alloc_row   (alloc_row),
    .row_available(row_available),
    .s_read_valid(s_read_valid),
    .s_read_ready(s_read_ready),
    .s_read_slot (s_read_slot),
    .m_read_valid(m_read_valid),
    .m_read_ready(m_read_ready),
    .m_read_row  (m_read_row),
    .return_valid(return_valid_reg),
    .return_row  (return_row),
    .exec_step   (exec_step),
    .walk_step   (walk_step),
    .return_slot (return_slot),
    .walk        (walk_reg),
    .release_row (release_row),
    .range_push  (range_push),
    .range_start (s_free_start),
    .range_end   (s_free_end),
    .range_room  (exec_in_ready && walk_in_ready),
    .list_ready  (list_ready),
    .list_valid  (list_valid),
    .list_pop    (list_pop),
    .rows_in_use (rows_in_use)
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
