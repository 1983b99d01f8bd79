// ============================================================================
// tracker_env.svh : models around the sequence tracker
// ============================================================================

// ---- Stimulus records -------------------------------------------------------------
typedef struct {
  bit [1:0]            cls;
  bit [23:0]           s_id;
  bit [15:0]           ox_id;
  bit [15:0]           rx_id;
  bit [7:0]            seq_id;
  bit [15:0]           seq_cnt;
  bit [31:0]           param;
  bit                  first_seq;
  bit                  last_seq;
  bit                  end_seq;
  bit                  seq_init;
  bit                  rel_off;
  bit                  sof;
  bit [1:0]            abort_cond;
  bit [1:0]            fill;
  int                  length;
  bit                  crc_good;
  bit                  oversize;
  int                  window;         // cycles between header and end pass
  bit                  corrupt_cnt;    // header pass sees a different SEQ_CNT (CRC bad)
  bit [15:0]           corrupt_value;
  bit                  force_xlu;
  bit [`CFX_XLU_W-1:0] xlu;
} frame_t;

typedef struct {
  bit header;
  int index;
  frame_t f;
} rxop_t;

typedef struct {
  bit [7:0] opcode;
  bit [11:0] rx_id;
  bit [31:0] tag;
  bit [`CFX_BUFD_W-1:0] bufd;
} host_t;

// ---- Login table model --------------------------------------------------------------
bit        login_valid[LOGINS];
bit [ 3:0] login_gen  [LOGINS];
bit [23:0] login_s_id [LOGINS];
bit [63:0] login_param[LOGINS];
int        seq_count  [LOGINS];

// the flops follow the model arrays every half cycle
initial
  forever begin
    for (int i = 0; i < LOGINS; i++) begin
      live_valid[i]    = login_valid[i];
      live_gen[4*i+:4] = login_gen[i];
    end
    #1;
  end

function automatic bit [63:0] make_param(int rx_size = 2112, int concurrent = 255, int per_exch = 2,
                                         int policy_mask = 7, bit random_offset = 0,
                                         bit seqcnt_ci = 0, int e_d_tov = 1000);
  bit [63:0] p;
  p = '0;
  p[`CFX_LP_RX_SIZE] = 12'(rx_size);
  p[`CFX_LP_CONCURRENT_SEQ] = 8'(concurrent);
  p[`CFX_LP_OPEN_PER_EXCH] = 4'(per_exch);
  p[`CFX_LP_POLICY_MASK] = 3'(policy_mask);
  p[`CFX_LP_RANDOM_OFFSET] = random_offset;
  p[`CFX_LP_SEQCNT_CI] = seqcnt_ci;
  p[`CFX_LP_E_D_TOV] = 16'(e_d_tov);
  return p;
endfunction

// ---- Reference model ------------------------------------------------------------------
// The C reference model sees every operation in the order the tracker issues
// it and predicts each frame's outcome and class.
bit use_ref;
typedef struct {
  int frame;
  int drop;
  int frame_class;
  bit [`CFX_HDR_W-1:0] hdr;
  bit [`CFX_FLAGS_W-1:0] flags;
} ref_expect_t;
bit [`CFX_HDR_W-1:0] ref_hdr;
bit [`CFX_FLAGS_W-1:0] ref_flags;
ref_expect_t ref_expect[$];
ref_expect_t ref_done[$];
int ref_open_esb;
int ref_mismatches;

// Every login update clears the slot's open-sequence count as its generation
// advances, so the sequences of the old login no longer count.
function automatic void install_login(int slot, bit [23:0] s_id, bit [63:0] param);
  if (use_ref)
    void'(ref_dpi_login_command(login_valid[slot] ? 2 : 0, slot, int'(s_id), longint'(param)));
  login_valid[slot] = 1'b1;
  login_gen[slot]   = login_gen[slot] + 4'd1;
  seq_count[slot]   = 0;
  login_s_id[slot]  = s_id;
  login_param[slot] = param;
endfunction

function automatic void remove_login(int slot);
  login_valid[slot] = 1'b0;
  login_gen[slot]   = login_gen[slot] + 4'd1;
  seq_count[slot]   = 0;
endfunction

function automatic bit [`CFX_LKL_W-1:0] login_lookup(bit [23:0] s_id);
  bit [`CFX_LKL_W-1:0] r;
  r = '0;
  for (int i = 0; i < LOGINS; i++) begin
    if (login_valid[i] && login_s_id[i] == s_id) begin
      r[`CFX_LKL_HIT]  = 1'b1;
      r[`CFX_LKL_SLOT] = 9'(i);
      r[`CFX_LKL_GEN]  = login_gen[i];
      return r;
    end
  end
  r[`CFX_LKL_DROP] = `CFX_DROP_NO_LOGIN;
  return r;
endfunction

// login RAM read and sequence counters; an update of another generation
// than the slot's current one is dropped, and the query result is held
// while the query is not valid
int stale_updates;
always @(posedge clk) begin
  if (m_param_rd_valid) s_param_rd_data <= login_param[int'(m_param_rd_slot)];
  else s_param_rd_data <= 64'hDEAD_BEEF_DEAD_BEEF;
end

always @(posedge clk) begin
  int next_count[LOGINS];
  if (rst) begin
    for (int i = 0; i < LOGINS; i++) seq_count[i] = 0;
  end else begin
    if (m_seq_inc_valid) begin
      if (int'(m_seq_inc_slot) >= LOGINS) fail("sequence increment slot out of range");
      else if (m_seq_inc_gen != login_gen[int'(m_seq_inc_slot)]) stale_updates++;
      else begin
        seq_count[int'(m_seq_inc_slot)]++;
        if (seq_count[int'(m_seq_inc_slot)] > 255)
          fail($sformatf("login %0d sequence count above 255", m_seq_inc_slot));
      end
    end
    if (m_seq_dec_valid) begin
      if (int'(m_seq_dec_slot) >= LOGINS) fail("sequence decrement slot out of range");
      else if (m_seq_dec_gen != login_gen[int'(m_seq_dec_slot)]) stale_updates++;
      else begin
        seq_count[int'(m_seq_dec_slot)]--;
        if (seq_count[int'(m_seq_dec_slot)] < 0)
          fail($sformatf("login %0d sequence count negative", m_seq_dec_slot));
      end
    end
  end
  if (m_seq_query_valid)
    s_seq_query_count <= (int'(m_seq_query_slot) < LOGINS) ? 8'(seq_count[int'(m_seq_query_slot)]) : 8'hFF;
end

// ---- Exchange lookup model -------------------------------------------------------------
typedef struct {
  bit [39:0] key;
  int esb;
  int old_esb;
  bit replace;
} pending_t;

int             tag_of_key                                                    [bit         [39:0]];
bit       [3:0] tag_gen                                                       [bit         [39:0]];
int             tag_slot                                                      [bit         [39:0]];
bit             esb_reserved                                                  [EXCHANGES];
int             esb_free                                                      [        $];
pending_t       pending                                                       [        $];
int             commits_keep;
int             commits_abandon;
int             deletes;
int             frees;
int             refuse_opens;  // directed: the next opens find the table full
bit             replace_armed;  // directed: the next first frame of replace_key replaces
bit       [39:0] replace_key;

function automatic int tag_set_of(bit [39:0] key);
  int set;
  set = 0;
  for (int b = 0; b < 40; b += EXCH_LOG2 - 1)
  set ^= int'((key >> b) & ((1 << (EXCH_LOG2 - 1)) - 1));
  return set;
endfunction

function automatic void lookup_reset();
  tag_of_key.delete();
  tag_gen.delete();
  tag_slot.delete();
  esb_free.delete();
  pending.delete();
  for (int i = 0; i < EXCHANGES; i++) begin
    esb_reserved[i] = 1'b0;
    esb_free.push_back(i);
  end
endfunction

function automatic bit key_pending(bit [39:0] key);
  foreach (pending[i]) if (pending[i].key == key) return 1'b1;
  return 1'b0;
endfunction

function automatic bit [`CFX_XLU_W-1:0] exchange_lookup(frame_t f, bit [`CFX_LKL_W-1:0] lkl);
  bit [`CFX_XLU_W-1:0] r;
  bit [39:0] key;
  pending_t p;
  r   = '0;
  key = {f.s_id, f.ox_id};
  if (!lkl[`CFX_LKL_HIT]) return r;
  if (f.rx_id != 16'hFFFF) begin
    r[`CFX_XLU_RESULT] = `CFX_XLU_BY_RX_ID;
    r[`CFX_XLU_ESB] = f.rx_id[11:0];
    if (int'(f.rx_id) >= EXCHANGES) r[`CFX_XLU_DROP] = `CFX_DROP_RX_ID;
    return r;
  end
  if (tag_of_key.exists(key)) begin
    int slot;
    slot = tag_slot[key];
    if (login_valid[slot] && login_gen[slot] == tag_gen[key] &&
        !(replace_armed && f.first_seq && key == replace_key)) begin
      r[`CFX_XLU_RESULT] = `CFX_XLU_HIT;
      r[`CFX_XLU_ESB] = 12'(tag_of_key[key]);
      return r;
    end
    if (!f.first_seq) begin
      r[`CFX_XLU_DROP] = `CFX_DROP_NO_LOGIN;
      return r;
    end
  end else if (!f.first_seq) begin
    r[`CFX_XLU_DROP] = `CFX_DROP_NO_EXCHANGE;
    return r;
  end
  if (esb_free.size() == 0 || refuse_opens > 0) begin
    if (refuse_opens > 0) refuse_opens--;
    r[`CFX_XLU_DROP] = `CFX_DROP_REFUSED;
    return r;
  end
  if (replace_armed && key == replace_key) replace_armed = 1'b0;
  p.key = key;
  p.esb = esb_free.pop_front();
  p.replace = tag_of_key.exists(key);
  p.old_esb = p.replace ? tag_of_key[key] : 0;
  esb_reserved[p.esb] = 1'b1;
  pending.push_back(p);
  r[`CFX_XLU_RESULT] = p.replace ? `CFX_XLU_REPLACE : `CFX_XLU_OPEN;
  r[`CFX_XLU_ESB] = 12'(p.esb);
  r[`CFX_XLU_OLD_ESB] = 12'(p.old_esb);
  r[`CFX_XLU_SET] = 11'(tag_set_of(key));
  r[`CFX_XLU_WAY] = 4'(p.esb % 4);
  r[`CFX_XLU_IN_CAM] = 1'b0;
  return r;
endfunction

always @(posedge clk) begin
  if (!rst && m_commit_valid) begin
    pending_t p;
    if (pending.size() == 0) fail("commit with no open or replace pending");
    else begin
      p = pending.pop_front();
      if (m_commit_keep) begin
        commits_keep++;
        tag_of_key[p.key] = p.esb;
        tag_gen[p.key] = login_gen[int'(login_lookup(p.key[39:16]) [`CFX_LKL_SLOT])];
        tag_slot[p.key] = int'(login_lookup(p.key[39:16]) [`CFX_LKL_SLOT]);
      end else begin
        commits_abandon++;
        esb_reserved[p.esb] = 1'b0;
        esb_free.push_back(p.esb);
      end
      commit_log.push_back(m_commit_keep);
    end
  end
  if (!rst && m_delete_valid) begin
    deletes++;
    delete_log.push_back(int'(m_delete_esb));
    foreach (tag_of_key[k]) begin
      if (tag_of_key[k] == int'(m_delete_esb)) begin
        if (m_delete_set != 11'(tag_set_of(k)) || m_delete_way != 4'(m_delete_esb % 4))
          fail($sformatf("delete of ESB %0d names the wrong place", m_delete_esb));
        tag_of_key.delete(k);
        break;
      end
    end
  end
  if (!rst && m_free_valid) begin
    frees++;
    free_log.push_back(int'(m_free_esb));
    if (!esb_reserved[int'(m_free_esb)])
      fail($sformatf("ESB %0d freed while not held", m_free_esb));
    esb_reserved[int'(m_free_esb)] = 1'b0;
    esb_free.push_back(int'(m_free_esb));
    foreach (tag_of_key[k])
    if (tag_of_key[k] == int'(m_free_esb)) fail("ESB freed with its tag present");
  end
end

// ---- Unsolicited ring model -------------------------------------------------------------
int uns_free;
int uns_producer;
bit uns_force_full;

assign s_uns_reserve_ready = !rst && (uns_free > 0) && !uns_force_full;
assign s_uns_slot = 13'(uns_producer);

always @(posedge clk) begin
  if (rst) begin
    uns_producer <= 0;
  end else if (m_uns_reserve_valid && s_uns_reserve_ready) begin
    uns_producer <= (uns_producer + 1) % 4096;
    uns_free <= uns_free - 1;
  end
end

// ---- Output capture ---------------------------------------------------------------------
bit [`CFX_PLOP_W-1:0] plop_log[$];
int drop_log[$];  // 0 accept, else drop reason
bit commit_log[$];
int delete_log[$];
int free_log[$];
int plop_ready_percent;
bit trace;
initial trace = $test$plusargs("trace");
int frames_out;
int verdicts_out;

always @(negedge clk) m_plop_ready <= ($urandom_range(99) < plop_ready_percent);

always @(posedge clk) begin
  if (!rst && m_plop_valid && m_plop_ready) begin
    plop_log.push_back(m_plop_data);
    if (trace)
      $display(
          "  [%0d] plop kind %0d handle %0d dest/write %0d type %0h",
          cycle,
          m_plop_data[`CFX_PLOP_KIND],
          m_plop_data[`CFX_PLOP_HANDLE],
          m_plop_data[288:287],
          m_plop_data[7:0]
      );
    if (m_plop_data[`CFX_PLOP_KIND] == `CFX_PL_FRAME) frames_out++;
    if (m_plop_data[`CFX_PLOP_KIND] == `CFX_PL_VERDICT) verdicts_out++;
  end
  if (!rst && m_drop_valid && m_accept_valid) fail("drop and accept in one cycle");
  if (!rst && m_drop_valid) drop_log.push_back(int'(m_drop_reason));
  if (!rst && m_accept_valid) drop_log.push_back(0);
  if (!rst && use_ref && (m_drop_valid || m_accept_valid)) begin
    ref_expect_t e;
    int got;
    got = m_accept_valid ? 0 : int'(m_drop_reason);
    if (ref_expect.size() == 0) fail("outcome without a reference prediction");
    else begin
      e = ref_expect.pop_front();
      ref_done.push_back(e);
      // A frame looked up before a close deleted its tag is dropped RX_ID by
      // the tracker; the specification allows RX_ID or NO_EXCHANGE there. The
      // lookup model answers by key when the frame is driven, so a frame
      // looked up before an abort deleted its tag is dropped ABORTING.
      if (e.drop != got && !(e.drop == `CFX_DROP_NO_EXCHANGE && got == `CFX_DROP_RX_ID) &&
          !(e.drop == `CFX_DROP_NO_EXCHANGE && got == `CFX_DROP_ABORTING &&
            e.hdr[`CFX_HDR_RX_ID] == 16'hFFFF)) begin
        ref_mismatches++;
        fail($sformatf(
             "frame %0d outcome %0d, reference model %0d (S_ID %h OX_ID %h RX_ID %h SEQ_ID %0d SEQ_CNT %0d flags %h)",
             e.frame,
             got,
             e.drop,
             e.hdr[`CFX_HDR_S_ID],
             e.hdr[`CFX_HDR_OX_ID],
             e.hdr[`CFX_HDR_RX_ID],
             e.hdr[`CFX_HDR_SEQ_ID],
             e.hdr[`CFX_HDR_SEQ_CNT],
             e.flags
             ));
      end
    end
  end
end

// ---- Context access monitor -------------------------------------------------------------
// index: ram * 2 + write
int access_count [int][6];
int access_other;

always @(posedge clk) begin
  if (!rst) begin
    for (int lane = 0; lane < 3; lane++) begin
      if (dut.monitor_valid[lane]) begin
        int frame;
        frame = int'(dut.monitor_frame[16*lane+:16]);
        if (frame == 16'hFFFF) access_other++;
        else begin
          if (!access_count.exists(frame)) for (int i = 0; i < 6; i++) access_count[frame][i] = 0;
          access_count[frame][lane*2+int'(dut.monitor_write[lane])]++;
        end
      end
    end
  end
end

always @(posedge clk) begin
  if (!rst && use_ref && s_op_valid && s_op_ready) begin
    bit [  `CFX_HDR_W-1:0] h;
    bit [`CFX_FLAGS_W-1:0] fl;
    h  = s_op_data[`CFX_RXOP_HDR];
    fl = s_op_data[`CFX_RXOP_FLAGS];
    if (s_op_data[`CFX_RXOP_KIND] == `CFX_OP_HEADER) begin
      ref_dpi_rx_begin(int'(h[`CFX_HDR_R_CTL]), int'(h[`CFX_HDR_D_ID]), int'(h[`CFX_HDR_CS_CTL]),
                       int'(h[`CFX_HDR_S_ID]), int'(h[`CFX_HDR_TYPE]), int'(h[`CFX_HDR_F_CTL]),
                       int'(h[`CFX_HDR_SEQ_ID]), int'(h[`CFX_HDR_DF_CTL]),
                       int'(h[`CFX_HDR_SEQ_CNT]), int'(h[`CFX_HDR_OX_ID]), int'(h[`CFX_HDR_RX_ID]),
                       int'(h[`CFX_HDR_PARAMETER]), int'(fl[10:0]), int'(fl[`CFX_FLAG_SOF_INIT]));
      ref_open_esb = int'(s_op_lookup[`CFX_XLU_ESB]);
      if (trace)
        $display(
            "  [%0d] header %0d key %h/%h rx %h seq %0d cnt %0d flags %h lookup %0d esb %0d drop %0d",
            cycle,
            s_op_data[`CFX_RXOP_FRAME],
            h[`CFX_HDR_S_ID],
            h[`CFX_HDR_OX_ID],
            h[`CFX_HDR_RX_ID],
            h[`CFX_HDR_SEQ_ID],
            h[`CFX_HDR_SEQ_CNT],
            fl,
            s_op_lookup[`CFX_XLU_RESULT],
            s_op_lookup[`CFX_XLU_ESB],
            s_op_lookup[`CFX_XLU_DROP]
        );
      ref_hdr   = h;
      ref_flags = fl;
    end else begin
      ref_expect_t e;
      int frame_class, dest, cut, exch, opened, forwarded, ring_slot;
      longint last_addr;
      e.frame = int'(s_op_data[`CFX_RXOP_FRAME]);
      e.drop = ref_dpi_rx_end(
        int'(s_op_data[`CFX_RXOP_LENGTH]),
        int'(s_op_data[`CFX_RXOP_CRC_GOOD]),
        frame_class,
        dest,
        cut,
        exch,
        opened,
        forwarded,
        ring_slot,
        last_addr
      );
      e.frame_class = frame_class;
      if (trace) $display("  [%0d] end %0d, reference outcome %0d", cycle, e.frame, e.drop);
      e.hdr = ref_hdr;
      e.flags = ref_flags;
      ref_expect.push_back(e);
      if (opened != 0 && ref_dpi_bind_rx_id(exch, ref_open_esb) != 0)
        fail($sformatf("reference model refused RX_ID %0d: %s", ref_open_esb, ref_dpi_last_error()
             ));
      if (ring_slot >= 0) ref_dpi_uns_consume((ring_slot + 1) % 4096);
    end
  end
  if (!rst && use_ref && s_host_valid && s_host_ready) begin
    int pages;
    if (trace) $display("  [%0d] host %0d RX_ID %0d", cycle, s_host_opcode, s_host_rx_id);
    pages = (int'(s_host_bufd[`CFX_BUFD_LENGTH]) + 4095) / 4096;
    if (pages == 0) pages = 1;
    for (int i = 0; i < pages; i++) ref_dpi_stage_page(i, 64'h1_0000_0000 + 64'(i) * 4096);
    void'(ref_dpi_command(
        int'(s_host_opcode),
        int'(s_host_rx_id),
        int'(s_host_tag),
        int'(s_host_bufd[`CFX_BUFD_LENGTH]),
        12,
        0,
        0,
        pages,
        64'h2000_0000,
        0,
        0
    ));
  end
end

int trace_esb;
initial if (!$value$plusargs("trace_esb=%d", trace_esb)) trace_esb = -1;
always @(posedge clk)
  if (!rst && trace_esb >= 0 && dut.esb_en && dut.esb_ram_we && int'(dut.store.esb_addr) == trace_esb)
    $display("  [%0d] ESB %0d written: valid %0d state %0d ox %h frame %0d", cycle, trace_esb,
             dut.store.esb_wdata[0], dut.store.esb_wdata[3:1], dut.store.esb_wdata[43:28], dut.esb_wb_frame_reg);

// ---- RX driver ---------------------------------------------------------------------------
rxop_t rx_queue[$];
int    rx_gap_percent;
int    frame_number;
int    handle_next;
int    ops_driven;

task automatic drive_rx();
  rxop_t op;
  bit [`CFX_RXOP_W-1:0] d;
  bit [`CFX_LKL_W-1:0] lkl;
  bit [`CFX_XLU_W-1:0] xlu;
  bit [39:0] key;
  bit [`CFX_HDR_W-1:0] hdr;
  forever begin
    @(negedge clk);
    s_op_valid = 1'b0;
    if (rst || rx_queue.size() == 0) continue;
    if ($urandom_range(99) < rx_gap_percent) continue;
    op  = rx_queue[0];
    key = {op.f.s_id, op.f.ox_id};
    if (op.header && op.f.cls != `CFX_CLASS_FIRMWARE && op.f.rx_id == 16'hFFFF && key_pending(key))
      continue;
    void'(rx_queue.pop_front());
    d = '0;
    lkl = '0;
    xlu = '0;
    d[`CFX_RXOP_KIND] = op.header ? `CFX_OP_HEADER : `CFX_OP_END;
    d[`CFX_RXOP_CLASS] = op.f.cls;
    d[`CFX_RXOP_HANDLE] = (`CFX_HANDLE_W)'(op.index);
    d[`CFX_RXOP_FRAME] = 16'(op.index);
    if (op.header) begin
      d[`CFX_RXOP_TAG_SET] = 11'(tag_set_of({op.f.s_id, op.f.ox_id}));
      d[`CFX_RXOP_FLAGS] = {
        op.f.sof,
        op.f.fill,
        op.f.abort_cond,
        op.f.rel_off,
        op.f.seq_init,
        op.f.end_seq,
        op.f.last_seq,
        op.f.first_seq,
        1'b0,
        1'b0
      };
      hdr = '0;
      hdr[`CFX_HDR_R_CTL] = (op.f.cls == `CFX_CLASS_ABTS) ? 8'h81 : 8'h01;
      hdr[`CFX_HDR_S_ID] = op.f.s_id;
      hdr[`CFX_HDR_TYPE] = 8'h08;
      hdr[`CFX_HDR_SEQ_ID] = op.f.seq_id;
      hdr[`CFX_HDR_SEQ_CNT] = op.f.corrupt_cnt ? op.f.corrupt_value : op.f.seq_cnt;
      hdr[`CFX_HDR_OX_ID] = op.f.ox_id;
      hdr[`CFX_HDR_RX_ID] = op.f.rx_id;
      hdr[`CFX_HDR_PARAMETER] = op.f.param;
      d[`CFX_RXOP_HDR] = hdr;
      if (op.f.cls != `CFX_CLASS_FIRMWARE) begin
        lkl = login_lookup(op.f.s_id);
        xlu = op.f.force_xlu ? op.f.xlu : exchange_lookup(op.f, lkl);
      end
    end else begin
      d[`CFX_RXOP_LENGTH]   = 12'(op.f.length);
      d[`CFX_RXOP_CRC_GOOD] = op.f.crc_good;
      d[`CFX_RXOP_OVERSIZE] = op.f.oversize;
    end    s_op_valid  = 1'b1;
    s_op_data   = d;
    s_op_login  = lkl;
    s_op_lookup = xlu;
    if (!op.header) end_present_cycle = cycle;
    // a reset in mid-handshake drops the operation
    do begin
      @(posedge clk);
      if (rst) break;
    end while (!s_op_ready);
    if (!rst) ops_driven++;
    if (!rst && op.header) header_accept_cycle = cycle;
    #1;
    s_op_valid = 1'b0;
    if (!rst && op.header && op.f.window > 0) repeat (op.f.window) @(negedge clk);
    #1;
  end
endtask

// ---- Host driver --------------------------------------------------------------------------
host_t host_queue[$];
int    host_done;
bit    host_hold;
int    host_wait_max;

task automatic drive_host();
  host_t h;
  int wait_cycles;
  forever begin
    @(negedge clk);
    s_host_valid = 1'b0;
    if (rst || host_queue.size() == 0) continue;
    if (host_hold) continue;
    h = host_queue.pop_front();
    s_host_valid  = 1'b1;
    s_host_opcode = h.opcode;
    s_host_rx_id  = h.rx_id;
    s_host_tag    = h.tag;
    s_host_bufd   = h.bufd;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      wait_cycles++;
      if (rst) break;
    end while (!s_host_ready);
    if (!rst) host_done++;
    if (!rst && wait_cycles > host_wait_max) host_wait_max = wait_cycles;
    #1;
    s_host_valid = 1'b0;
  end
endtask

initial begin
  s_op_valid   = 1'b0;
  s_host_valid = 1'b0;
  fork
    drive_rx();
    drive_host();
  join_none
end

// ---- Stimulus helpers -----------------------------------------------------------------------
function automatic frame_t data_frame(bit [23:0] s_id, bit [15:0] ox_id, bit [7:0] seq_id,
                                      bit [15:0] seq_cnt, int length, bit [31:0] param = 0);
  frame_t f;
  f = '{default: 0};
  f.cls = `CFX_CLASS_CONTEXT;
  f.s_id = s_id;
  f.ox_id = ox_id;
  f.rx_id = 16'hFFFF;
  f.seq_id = seq_id;
  f.seq_cnt = seq_cnt;
  f.param = param;
  f.rel_off = 1'b1;
  f.length = length;
  f.crc_good = 1'b1;
  f.abort_cond = `CFX_POLICY_PROCESS;
  return f;
endfunction

// Returns the frame number given to the frame.
function automatic int send(frame_t f);
  rxop_t op;
  int n;
  n = frame_number;
  frame_number++;
  op.header = 1'b1;
  op.index = n;
  op.f = f;
  rx_queue.push_back(op);
  op.header = 1'b0;
  rx_queue.push_back(op);
  return n;
endfunction

function automatic void host_op(bit [7:0] opcode, int rx_id, bit [31:0] tag,
                                bit [`CFX_BUFD_W-1:0] bufd = '0);
  host_t h;
  h.opcode = opcode;
  h.rx_id = 12'(rx_id);
  h.tag = tag;
  h.bufd = bufd;
  host_queue.push_back(h);
endfunction

function automatic bit [`CFX_BUFD_W-1:0] make_bufd(int length, int first_offset = 0, int base = 0);
  bit [`CFX_BUFD_W-1:0] b;
  b = '0;
  b[`CFX_BUFD_VALID] = 1'b1;
  b[`CFX_BUFD_LENGTH] = 32'(length);
  b[`CFX_BUFD_PAGE_SHIFT] = 4'd12;
  b[`CFX_BUFD_FIRST_OFFSET] = 16'(first_offset);
  b[`CFX_BUFD_SCATTER_BASE] = 13'(base);
  return b;
endfunction

function automatic int esb_of(bit [23:0] s_id, bit [15:0] ox_id);
  bit [39:0] key;
  key = {s_id, ox_id};
  if (tag_of_key.exists(key)) return tag_of_key[key];
  return -1;
endfunction

task automatic wait_idle(int quiet = 40);
  int still;
  still = 0;
  while (still < quiet) begin
    @(posedge clk);
    if (rx_queue.size() != 0 || host_queue.size() != 0 || s_op_valid || s_host_valid ||
        check_queue.size() != 0 || term_queue.size() != 0 || s_check_valid || s_term_valid ||
        busy || m_plop_valid || tx_busy())
      still = 0;
    else still++;
  end
endtask

// ---- Result checks ---------------------------------------------------------------------------
localparam int ANY = -1;

function automatic bit [`CFX_PLOP_W-1:0] next_plop(string what);
  if (plop_log.size() == 0) begin
    fail($sformatf("missing placement record: %s", what));
    return '0;
  end
  return plop_log.pop_front();
endfunction

function automatic void expect_frame(int handle, int dest, int mode = ANY, int esb = ANY,
                                     longint offset = ANY);
  bit [`CFX_PLOP_W-1:0] p;
  checks++;
  p = next_plop($sformatf("FRAME %0d", handle));
  if (p[`CFX_PLOP_KIND] != `CFX_PL_FRAME || p[`CFX_PLOP_HANDLE] != (`CFX_HANDLE_W)'(handle) ||
      p[`CFX_PLOP_DEST] != 2'(dest) || (mode != ANY && p[`CFX_PLOP_MODE] != 1'(mode)) ||
      (esb != ANY && dest != `CFX_DEST_DROP && p[`CFX_PLOP_ESB] != 12'(esb)) ||
      (offset != ANY && dest != `CFX_DEST_DROP && p[`CFX_PLOP_OFFSET] != 32'(offset)))
    fail($sformatf(
         "FRAME %0d dest %0d mode %0d esb %0d offset %0d: got kind %0d handle %0d dest %0d mode %0d esb %0d offset %0d type %0h",
         handle,
         dest,
         mode,
         esb,
         offset,
         p[`CFX_PLOP_KIND],
         p[`CFX_PLOP_HANDLE],
         p[`CFX_PLOP_DEST],
         p[`CFX_PLOP_MODE],
         p[`CFX_PLOP_ESB],
         p[`CFX_PLOP_OFFSET],
         p[7:0]
         ));
endfunction

function automatic void expect_verdict(int handle, bit write, int length = ANY);
  bit [`CFX_PLOP_W-1:0] p;
  checks++;
  p = next_plop($sformatf("VERDICT %0d", handle));
  if (p[`CFX_PLOP_KIND] != `CFX_PL_VERDICT || p[`CFX_PLOP_HANDLE] != (`CFX_HANDLE_W)'(handle) ||
      p[`CFX_PLOP_WRITE] != write || (length != ANY && p[`CFX_PLOP_LENGTH] != 12'(length)))
    fail($sformatf(
         "VERDICT %0d write %0d: got kind %0d handle %0d write %0d type %0h",
         handle,
         write,
         p[`CFX_PLOP_KIND],
         p[`CFX_PLOP_HANDLE],
         p[`CFX_PLOP_WRITE],
         p[7:0]
         ));
endfunction

// Event check; fields given as ANY are not compared.
function automatic bit [255:0] expect_event(int kind, int reason = ANY, int seq_id = ANY,
                                            int first = ANY, int last = ANY, longint bytes = ANY,
                                            int flag_mask = 0, int flag_value = 0, int rx_id = ANY);
  bit [`CFX_PLOP_W-1:0] p;
  bit [255:0] e;
  checks++;
  p = next_plop($sformatf("EVENT %0h", kind));
  e = p[`CFX_PLOP_EVENT];
  if (p[`CFX_PLOP_KIND] != `CFX_PL_EVENT || e[`CFX_CPL_TYPE] != 8'(kind) ||
      (reason != ANY && e[`CFX_CPL_REASON] != 8'(reason)) ||
      (seq_id != ANY && e[`CFX_CPL_SEQ_ID] != 8'(seq_id)) ||
      (first != ANY && e[`CFX_CPL_SEQ_CNT_FIRST] != 16'(first)) ||
      (last != ANY && e[`CFX_CPL_SEQ_CNT_LAST] != 16'(last)) ||
      (bytes != ANY && e[`CFX_CPL_BYTES] != 32'(bytes)) ||
      (rx_id != ANY && e[`CFX_CPL_RX_ID] != 16'(rx_id)) ||
      ((int'(e[`CFX_CPL_FLAGS]) & flag_mask) != flag_value))
    fail($sformatf(
         "EVENT %0h reason %0d seq %0d cnt %0d..%0d bytes %0d flags %0h/%0h: got kind %0d type %0h reason %0d seq %0d cnt %0d..%0d bytes %0d flags %0h",
         kind,
         reason,
         seq_id,
         first,
         last,
         bytes,
         flag_value,
         flag_mask,
         p[`CFX_PLOP_KIND],
         e[`CFX_CPL_TYPE],
         e[`CFX_CPL_REASON],
         e[`CFX_CPL_SEQ_ID],
         e[`CFX_CPL_SEQ_CNT_FIRST],
         e[`CFX_CPL_SEQ_CNT_LAST],
         e[`CFX_CPL_BYTES],
         e[`CFX_CPL_FLAGS]
         ));
  return e;
endfunction

// flag bits relative to bit 9 of the entry
localparam int F_LOSS = 1 << 0;
localparam int F_LAST_SEQ = 1 << 1;
localparam int F_SEQ_INIT = 1 << 2;
localparam int F_RING = 1 << 4;
localparam int F_ENDED = 1 << 5;
localparam int F_SEQ_ID_VALID = 1 << 6;

function automatic void expect_outcome(int reason);
  int got;
  checks++;
  if (drop_log.size() == 0) begin
    fail($sformatf("missing drop/accept, expected %0d", reason));
    return;
  end
  got = drop_log.pop_front();
  if (got != reason) fail($sformatf("drop reason %0d expected %0d", got, reason));
endfunction

function automatic void expect_commit(bit keep);
  checks++;
  if (commit_log.size() == 0) fail("missing commit");
  else if (commit_log.pop_front() != keep) fail($sformatf("commit keep %0d expected", keep));
endfunction

function automatic void expect_delete(int esb);
  checks++;
  if (delete_log.size() == 0) fail($sformatf("missing delete of %0d", esb));
  else if (delete_log.pop_front() != esb) fail($sformatf("delete of wrong ESB, expected %0d", esb));
endfunction

function automatic void expect_free(int esb);
  checks++;
  if (free_log.size() == 0) fail($sformatf("missing free of %0d", esb));
  else if (free_log.pop_front() != esb) fail($sformatf("free of wrong ESB, expected %0d", esb));
endfunction

function automatic void expect_access(int frame, int esb_read, int esb_write, int ssb_read,
                                      int ssb_write, int login_read);
  int got[6];
  checks++;
  for (int i = 0; i < 6; i++) got[i] = 0;
  if (access_count.exists(frame)) got = access_count[frame];
  // the table gives upper bounds: a row forwarded from a pending write needs no read
  if (got[0] > esb_read || got[1] != esb_write || got[2] > ssb_read || got[3] != ssb_write ||
      got[4] != login_read || got[5] != 0)
    fail($sformatf(
         "frame %0d accesses ESB %0d/%0d SSB %0d/%0d login %0d/%0d, expected %0d/%0d %0d/%0d %0d/0",
         frame,
         got[0],
         got[1],
         got[2],
         got[3],
         got[4],
         got[5],
         esb_read,
         esb_write,
         ssb_read,
         ssb_write,
         login_read
         ));
endfunction

function automatic void expect_quiet();
  checks++;
  if (plop_log.size() != 0) begin
    fail($sformatf(
         "%0d unexpected placement records, first kind %0d type %0h",
         plop_log.size(),
         plop_log[0][`CFX_PLOP_KIND],
         plop_log[0][7:0]
         ));
    plop_log.delete();
  end
  if (drop_log.size() != 0) begin
    fail($sformatf("%0d unexpected drop/accept events, first %0d", drop_log.size(), drop_log[0]));
    drop_log.delete();
  end
  if (commit_log.size() != 0) fail("unexpected commits");
  if (delete_log.size() != 0) fail($sformatf("unexpected delete of %0d", delete_log[0]));
  if (free_log.size() != 0) fail($sformatf("unexpected free of %0d", free_log[0]));
  commit_log.delete();
  delete_log.delete();
  free_log.delete();
endfunction

// ---- Timer wheel and reclaim ports ---------------------------------------------------------------
// Arm, disarm and map requests are logged; checks and terminations are
// driven from queues, as the wheel and the reclaim unit would send them.
typedef struct {
  bit set;
  int ssb;
  int slot;
} wheel_request_t;

typedef struct {
  bit set;
  int esb;
  int slot;
} map_request_t;

typedef struct {
  int ssb;
  int slot;
} check_t;

wheel_request_t wheel_log[$];
bit             wheel_bits[int][int];  // slot, SSB: bits the wheel holds
int             end_present_cycle;
int             check_present_cycle;
int             header_accept_cycle;
map_request_t   map_log  [$];
check_t         check_queue[$];
int             term_queue[$];
int             wheel_ready_percent;
int             checks_done;
int             terms_done;

// Backpressure comes from a local LFSR, so that the random traffic of the
// other tests draws the same numbers as it did without these ports.
logic [15:0] ready_lfsr = 16'hACE1;

always @(negedge clk) begin
  ready_lfsr  <= {ready_lfsr[14:0], ready_lfsr[15] ^ ready_lfsr[13] ^ ready_lfsr[12] ^ ready_lfsr[10]};
  m_arm_ready <= (int'(ready_lfsr[6:0]) % 100) < wheel_ready_percent;
  m_map_ready <= (int'(ready_lfsr[14:8]) % 100) < wheel_ready_percent;
end

always @(posedge clk) begin
  if (!rst && m_arm_valid && m_arm_ready) begin
    wheel_request_t r;
    r.set  = m_arm_set;
    r.ssb  = int'(m_arm_ssb);
    r.slot = int'(m_arm_slot);    wheel_log.push_back(r);
    if (r.set) wheel_bits[r.slot][r.ssb] = 1'b1;
    else if (wheel_bits.exists(r.slot) && wheel_bits[r.slot].exists(r.ssb))
      wheel_bits[r.slot].delete(r.ssb);
if (trace) $display("  [%0d] wheel set %0d ssb %0d slot %0d", cycle, r.set, r.ssb, r.slot);
  end
  if (!rst && m_map_valid && m_map_ready) begin
    map_request_t r;
    r.set  = m_map_set;
    r.esb  = int'(m_map_esb);
    r.slot = int'(m_map_slot);
    map_log.push_back(r);
  end
end

task automatic drive_check();
  check_t c;
  forever begin
    @(negedge clk);
    s_check_valid = 1'b0;
    if (rst || check_queue.size() == 0) continue;
    c = check_queue.pop_front();    s_check_valid = 1'b1;
    s_check_ssb   = 10'(c.ssb);
    s_check_slot  = 6'(c.slot);
    check_present_cycle = cycle;
    do begin
      @(posedge clk);
      if (rst) break;
    end while (!s_check_ready);
    if (!rst) checks_done++;
    #1;
    s_check_valid = 1'b0;
  end
endtask

task automatic drive_term();
  int esb;
  forever begin
    @(negedge clk);
    s_term_valid = 1'b0;
    if (rst || term_queue.size() == 0) continue;
    esb = term_queue.pop_front();
    s_term_valid = 1'b1;
    s_term_esb   = 12'(esb);
    do begin
      @(posedge clk);
      if (rst) break;
    end while (!s_term_ready);
    if (!rst) terms_done++;
    #1;
    s_term_valid = 1'b0;
  end
endtask

initial begin
  s_check_valid = 1'b0;
  s_term_valid  = 1'b0;
  if (!$value$plusargs("wheel_ready=%d", wheel_ready_percent)) wheel_ready_percent = 80;
  fork
    drive_check();
    drive_term();
  join_none
end

// The wheel clears a due slot's bit as it sends the check.
function automatic void send_check(int ssb, int slot);
  check_t c;
  if (wheel_bits.exists(slot) && wheel_bits[slot].exists(ssb)) wheel_bits[slot].delete(ssb);
  c.ssb  = ssb;
  c.slot = slot;
  check_queue.push_back(c);
endfunction

// The next wheel request; returns its SSB.
function automatic int expect_wheel(bit set, int ssb = ANY, int slot = ANY);
  wheel_request_t r;
  checks++;
  if (wheel_log.size() == 0) begin
    fail($sformatf("missing wheel request set %0d ssb %0d slot %0d", set, ssb, slot));
    return -1;
  end
  r = wheel_log.pop_front();
  if (r.set != set || (ssb != ANY && r.ssb != ssb) || (slot != ANY && r.slot != slot))
    fail($sformatf(
         "wheel request set %0d ssb %0d slot %0d, expected set %0d ssb %0d slot %0d",
         r.set,
         r.ssb,
         r.slot,
         set,
         ssb,
         slot
         ));
  return r.ssb;
endfunction

function automatic void expect_map(bit set, int esb, int slot = ANY);
  map_request_t r;
  checks++;
  if (map_log.size() == 0) begin
    fail($sformatf("missing map request set %0d esb %0d", set, esb));
    return;
  end
  r = map_log.pop_front();
  if (r.set != set || r.esb != esb || (slot != ANY && r.slot != slot))
    fail($sformatf(
         "map request set %0d esb %0d slot %0d, expected set %0d esb %0d slot %0d",
         r.set,
         r.esb,
         r.slot,
         set,
         esb,
         slot
         ));
endfunction

function automatic void expect_wheel_empty();
  checks++;
  foreach (wheel_bits[slot])
  foreach (wheel_bits[slot][ssb]) fail($sformatf("wheel bit left set: slot %0d SSB %0d", slot, ssb));
endfunction

function automatic void expect_no_wheel();
  checks++;
  if (wheel_log.size() != 0)
    fail($sformatf(
         "%0d unexpected wheel requests, first set %0d ssb %0d slot %0d",
         wheel_log.size(),
         wheel_log[0].set,
         wheel_log[0].ssb,
         wheel_log[0].slot
         ));
  wheel_log.delete();
endfunction

// ---- Test framing ------------------------------------------------------------------------------
task automatic reset_dut(int cycles = 4);  rst = 1'b1;
  rx_queue.delete();
  host_queue.delete();
  check_queue.delete();
  term_queue.delete();
  repeat (cycles) @(posedge clk);
  #1;
  rst = 1'b0;
  lookup_reset();
  plop_log.delete();
  drop_log.delete();
  commit_log.delete();
  delete_log.delete();  free_log.delete();  wheel_log.delete();
  wheel_bits.delete();
  map_log.delete();
  access_count.delete();
  for (int i = 0; i < LOGINS; i++) begin
    login_valid[i] = 1'b0;
    seq_count[i]   = 0;
  end
  uns_free = 1 << 20;
  ref_expect.delete();
  ref_done.delete();
  if (use_ref) begin
    ref_dpi_reset(EXCH_LOG2, LOGIN_LOG2, MAX_PAYLOAD, 0, 0);
    ref_dpi_set_port_id(0);
    ref_dpi_set_fcp_type(8);
    ref_dpi_set_uns_ring(64'h1000_0000, 12);
  end
  uns_force_full = 1'b0;
  refuse_opens = 0;
  replace_armed = 1'b0;
  host_hold = 1'b0;
  frame_number = 0;
  while (!init_done) @(posedge clk);
  #1;
endtask

task automatic begin_test(string name);
  test_name = name;
  reset_dut();
endtask

task automatic end_test();
  wait_idle();
  expect_quiet();
  $display("  %-40s done, %0d errors so far", test_name, errors);
endtask
