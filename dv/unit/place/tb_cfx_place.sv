// ============================================================================
// tb_cfx_place.sv : placement engine unit testbench
// ============================================================================
`include "cfx_defs.vh"

module tb_cfx_place;

  parameter int MAX_PAYLOAD = 2112;
  parameter int EXCH_LOG2 = 12;
  parameter int SEED = 1;

  localparam int EXCHANGES = 1 << EXCH_LOG2;
  localparam int FRAME_DELAY = 6;
  localparam int VERDICT_DELAY = 8;
  localparam int INGRESS_DELAY = 2;
  localparam int LATENCY_TARGET = 40;
  localparam int STALL_LIMIT = 20000;
  localparam int CYCLE_LIMIT = 3000000;
  localparam int UNS_SIZE = 3;
  localparam int UNS_SLOTS = 1 << UNS_SIZE;
  localparam int ACTIVE_BUFFERS = 6;
  localparam int DATA_REQ = 0;
  localparam int RING_REQ = 1;

  // ---- Random numbers --------------------------------------------------------
  // A private generator keeps every run identical for a given seed.
  longint unsigned rng_state;

  function automatic longint unsigned rnd64();
    rng_state = rng_state ^ (rng_state >> 12);
    rng_state = rng_state ^ (rng_state << 25);
    rng_state = rng_state ^ (rng_state >> 27);
    return rng_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic int rnd(int n);
    if (n <= 1) return 0;
    return int'(rnd64() % longint'(n));
  endfunction

  function automatic bit chance(int percent);
    return rnd(100) < percent;
  endfunction

  function automatic byte unsigned payload_byte(int uid, int k);
    longint unsigned h;
    h = (longint'(uid) * 64'h9E37_79B9_7F4A_7C15) ^ (longint'(k) * 64'hC2B2_AE3D_27D4_EB4F);
    h = h ^ (h >> 29);
    return byte'(h[7:0] ^ h[23:16]);
  endfunction

  // ---- Clock, reset, watchdog ------------------------------------------------
  logic clk;
  logic rst;
  longint cycle;
  int errors;
  longint last_progress;
  bit trace;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  task automatic fail(string text);
    errors++;
    if (errors <= 40) begin
      $display("FAIL tb_cfx_place: cycle %0d: %s", cycle, text);
    end
  endtask

  // ---- DUT -------------------------------------------------------------------
  logic                           s_plop_valid;
  logic                           s_plop_ready;
  logic [        `CFX_PLOP_W-1:0] s_plop_data;
  logic                           m_pbuf_rd_valid;
  logic                           m_pbuf_rd_ready;
  logic [   `CFX_PBUF_SLOT_W-1:0] m_pbuf_rd_row;
  logic                           s_pbuf_rd_valid;
  logic [      2*`CFX_BEAT_W-1:0] s_pbuf_rd_data;
  logic [      `CFX_HANDLE_W-1:0] pbuf_write_row;
  logic [`CFX_FRAME_NUMBER_W-1:0] pbuf_write_frame;
  logic [      `CFX_HANDLE_W-1:0] m_pbuf_release_row;
  logic                           m_free_valid;
  logic                           free_room;
  logic [      `CFX_HANDLE_W-1:0] m_free_start;
  logic [      `CFX_HANDLE_W-1:0] m_free_end;
  logic                           free_go;
  logic [      `CFX_PBUF_ROW_W:0] rows_in_use;
  logic                           s_load_valid;
  logic                           s_load_ready;
  logic [                   63:0] s_load_list_addr;
  logic [                   15:0] s_load_count;
  logic [                   12:0] s_load_base;
  logic                           m_load_done;
  logic                           m_load_error;
  logic                           aw_valid           [2];
  logic                           aw_ready           [2];
  logic [                   63:0] aw_addr            [2];
  logic [                    7:0] aw_len             [2];
  logic                           w_valid            [2];
  logic                           w_ready            [2];
  logic [                  255:0] w_data             [2];
  logic [                   31:0] w_strb             [2];
  logic                           w_last             [2];
  logic                           b_valid            [2];
  logic                           b_ready            [2];
  logic [                    1:0] b_resp             [2];
  logic                           m_sr_ar_valid;
  logic                           m_sr_ar_ready;
  logic [                   63:0] m_sr_ar_addr;
  logic [                    7:0] m_sr_ar_len;
  logic                           m_sr_r_valid;
  logic                           m_sr_r_ready;
  logic [                  255:0] m_sr_r_data;
  logic [                    1:0] m_sr_r_resp;
  logic                           m_sr_r_last;
  logic                           m_event_valid;
  logic                           m_event_ready;
  logic [                  255:0] m_event_data;
  logic                           m_uns_filled_valid;
  logic                           m_uns_filled_error;
  logic [                   63:0] cfg_uns_base;
  logic                           busy;

  cfx_place #(
      .MAX_PAYLOAD(MAX_PAYLOAD),
      .EXCH_LOG2  (EXCH_LOG2)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .check_room        (),
      .s_plop_valid      (s_plop_valid),
      .s_plop_ready      (s_plop_ready),
      .s_plop_data       (s_plop_data),
      .m_pbuf_rd_valid   (m_pbuf_rd_valid),
      .m_pbuf_rd_ready   (m_pbuf_rd_ready),
      .m_pbuf_rd_row     (m_pbuf_rd_row),
      .s_pbuf_rd_valid   (s_pbuf_rd_valid),
      .s_pbuf_rd_data    (s_pbuf_rd_data),
      .pbuf_write_row    (pbuf_write_row),
      .pbuf_write_frame  (pbuf_write_frame),
      .m_pbuf_release_row(m_pbuf_release_row),
      .m_free_valid      (m_free_valid),
      .free_room         (free_room),
      .m_free_start      (m_free_start),
      .m_free_end        (m_free_end),
      .free_go           (free_go),
      .rows_in_use       (rows_in_use),
      .s_load_valid      (s_load_valid),
      .s_load_ready      (s_load_ready),
      .s_load_list_addr  (s_load_list_addr),
      .s_load_count      (s_load_count),
      .s_load_base       (s_load_base),
      .m_load_done       (m_load_done),
      .m_load_error      (m_load_error),
      .m_dw_aw_valid     (aw_valid[DATA_REQ]),
      .m_dw_aw_ready     (aw_ready[DATA_REQ]),
      .m_dw_aw_addr      (aw_addr[DATA_REQ]),
      .m_dw_aw_len       (aw_len[DATA_REQ]),
      .m_dw_w_valid      (w_valid[DATA_REQ]),
      .m_dw_w_ready      (w_ready[DATA_REQ]),
      .m_dw_w_data       (w_data[DATA_REQ]),
      .m_dw_w_strb       (w_strb[DATA_REQ]),
      .m_dw_w_last       (w_last[DATA_REQ]),
      .m_dw_b_valid      (b_valid[DATA_REQ]),
      .m_dw_b_ready      (b_ready[DATA_REQ]),
      .m_dw_b_resp       (b_resp[DATA_REQ]),
      .m_rw_aw_valid     (aw_valid[RING_REQ]),
      .m_rw_aw_ready     (aw_ready[RING_REQ]),
      .m_rw_aw_addr      (aw_addr[RING_REQ]),
      .m_rw_aw_len       (aw_len[RING_REQ]),
      .m_rw_w_valid      (w_valid[RING_REQ]),
      .m_rw_w_ready      (w_ready[RING_REQ]),
      .m_rw_w_data       (w_data[RING_REQ]),
      .m_rw_w_strb       (w_strb[RING_REQ]),
      .m_rw_w_last       (w_last[RING_REQ]),
      .m_rw_b_valid      (b_valid[RING_REQ]),
      .m_rw_b_ready      (b_ready[RING_REQ]),
      .m_rw_b_resp       (b_resp[RING_REQ]),
      .m_sr_ar_valid     (m_sr_ar_valid),
      .m_sr_ar_ready     (m_sr_ar_ready),
      .m_sr_ar_addr      (m_sr_ar_addr),
      .m_sr_ar_len       (m_sr_ar_len),
      .m_sr_r_valid      (m_sr_r_valid),
      .m_sr_r_ready      (m_sr_r_ready),
      .m_sr_r_data       (m_sr_r_data),
      .m_sr_r_resp       (m_sr_r_resp),
      .m_sr_r_last       (m_sr_r_last),
      .m_event_valid     (m_event_valid),
      .m_event_ready     (m_event_ready),
      .m_event_data      (m_event_data),
      .m_uns_filled_valid(m_uns_filled_valid),
      .m_uns_filled_error(m_uns_filled_error),
      .cfg_uns_base      (cfg_uns_base),
      .busy              (busy)
  );

  // ---- Traffic settings ------------------------------------------------------
  // Percentages; each phase sets them at a falling edge.
  int generate_on;
  int mac_rate;
  int plop_rate;
  int read_rate;
  int aw_rate;
  int w_rate;
  int event_rate;
  int r_rate;
  int b_latency_min;
  int b_latency_max;
  int b_error_percent;
  int empty_errors;
  int weight_cut;
  int weight_hold;
  int weight_ring;
  int weight_drop;
  int discard_percent;
  int limit_cut_percent;
  int size_mode;
  int latency_probe;
  int align_rotate;
  int align_length;
  int align_on;
  int frame_gap;
  int frame_delay;
  int verdict_delay;

  // ---- Buffers -----------------------------------------------------------------
  typedef struct {
    int esb;
    int shift;
    longint first;
    int base;
    int count;
    longint length;
    longint unsigned list_addr;
    longint unsigned pages[16];
    bit loaded;
    bit failed;
    bit inject;
    bit retired;
    longint next_offset;
    int seq_ids[2];
  } buffer_t;

  buffer_t buffers[$];
  int active[$];
  int scatter_cursor;
  longint unsigned list_mem[longint unsigned];
  bit esb_used[int];

  // ---- Frames ----------------------------------------------------------------
  typedef struct {
    int uid;
    int number;
    int index;
    int dest;
    bit hold;
    int esb;
    int seq_id;
    bit inject_error;
    int buffer;
    longint offset;
    int limit;
    int len;
    int fill;
    bit write;
    int handle;
    int slot;
    bit phase;
    logic [191:0] header;
    logic [11:0] flags;
    logic [15:0] rx_id;
    logic [1:0] frame_class;
    longint header_cycle;
    longint last_cycle;
    longint last_w_cycle;
    int expected;
    int written;
    int acked;
    int pending;
    bit optional;
    bit data_error;
    bit payload_error;
    bit descriptor_error;
    bit descriptor_written;
    bit filled;
    bit abandoned;
    bit probe;
    bit crosses;
    longint verdict_cycle;
    bit stopped;
    longint stop_cycle;
  } frame_t;

  frame_t frames[$];
  int reset_base;
  int frames_since_reset;
  int verdicts_pushed;

  typedef struct {
    int frame;
    int k;
    bit descriptor;
    bit written;
  } owner_t;

  owner_t owner[longint unsigned];
  longint row_visible[longint];
  byte unsigned mem[longint unsigned];

  // ---- Expected events and slots ---------------------------------------------
  typedef struct {
    logic [255:0] data;
    int tag;
    int esb;
    int want;
    int stops;
  } event_t;

  // Write error marks of the model: the SEQ_IDs of each exchange with a
  // failed data write, at most two, then an overflow flag.
  typedef struct {
    int seq_ids[$];
    bit overflow;
  } mark_t;

  event_t expected_events[$];
  int ring_order[$];
  mark_t marks[int];
  int applied_frames;
  int uns_producer;
  bit uns_phase;
  int ring_in_flight;

  // ---- Records to the engine ---------------------------------------------------
  typedef struct {
    logic [`CFX_PLOP_W-1:0] data;
    longint ready;
    int verdict_of;
  } record_t;

  record_t records[$];

  // ---- Coverage --------------------------------------------------------------
  bit cover_rotate[32];
  int cover_full_bursts;
  int cover_split_4k;
  int cover_page_cross;
  int cover_partial_discard;
  int cover_flagged;
  int cover_other_sequence;
  int cover_overflow;
  int cover_load_errors;
  int cover_write_errors;
  int cover_empty_errors;
  int cover_descriptor_errors;
  int cover_phase0;
  int cover_limit_cut;
  int cover_fill_cut;
  int cover_resets;
  int cover_hold;
  int cover_cut;
  int cover_ring;
  int cover_early_events;
  int cover_stops;
  int cover_shift[5];
  int outstanding_now;
  int outstanding_max;
  int mac_stalls;
  int records_max;

  // ---- Frame and buffer generation -------------------------------------------
  function automatic int new_esb();
    int esb;
    if (force_esb >= 0) begin
      esb_used[force_esb] = 1'b1;
      return force_esb;
    end
    do begin
      esb = rnd(EXCHANGES);
    end while (esb_used.exists(
        esb
    ));
    esb_used[esb] = 1'b1;
    return esb;
  endfunction

  // pages, page size and first byte of the next buffer, random when negative
  int force_pages = -1;
  int force_shift = -1;
  int force_first = -1;

  function automatic void new_buffer(bit inject);
    buffer_t b;
    int i;
    longint unsigned page;
    b.esb   = new_esb();
    b.shift = 12 + rnd(5);
    b.count = 2 + rnd(15);
    if (force_pages > 0) b.count = force_pages;
    if (force_shift > 0) b.shift = force_shift;
    if (scatter_cursor + b.count > `CFX_SCATTER_ENTRIES) begin
      scatter_cursor = 0;
    end
    b.base = scatter_cursor;
    scatter_cursor += b.count;
    b.first = longint'(rnd(1 << b.shift));
    if (chance(30)) begin
      b.first = longint'((1 << b.shift) - 1 - rnd(64));
    end
    if (force_first >= 0) b.first = longint'(force_first);
    b.length = longint'(b.count) * (longint'(1) << b.shift) - b.first;
    for (i = 0; i < 16; i++) begin
      do begin
        page = rnd64() & ~((64'd1 << b.shift) - 1);
      end while (page > 64'hFFFF_FFFF_FFFE_0000);
      b.pages[i] = page;
    end
    b.list_addr = (rnd64() & 64'h7FFF_FFFF_FFFF_FFF8);
    if (chance(40)) begin
      b.list_addr = (b.list_addr & ~64'hFFF) + 64'd4096 - 64'(8 * rnd(b.count + 1));
    end
    for (i = 0; i < b.count; i++) begin
      list_mem[b.list_addr+64'(8*i)] = b.pages[i];
    end
    b.loaded      = 1'b0;
    b.failed      = 1'b0;
    b.inject      = inject;
    b.retired     = 1'b0;
    b.next_offset = longint'(rnd(64));
    b.seq_ids[0]  = rnd(256);
    b.seq_ids[1]  = rnd(256);
    if (trace) begin
      $display(
          "TRACE buffer %0d esb %0d shift %0d count %0d base %0d first %0d length %0d inject %0b page0 %h page1 %h",
          buffers.size(), b.esb, b.shift, b.count, b.base, b.first, b.length, inject, b.pages[0],
          b.pages[1]);
    end
    buffers.push_back(b);
    load_queue.push_back(buffers.size() - 1);
    if (!inject) begin
      active.push_back(buffers.size() - 1);
    end else begin
      esb_used.delete(b.esb);
    end
  endfunction

  function automatic longint unsigned byte_address(int buffer, longint r);
    longint position;
    longint unsigned mask;
    position = buffers[buffer].first + r;
    mask = (64'd1 << buffers[buffer].shift) - 1;
    return buffers[buffer].pages[int'(position >> buffers[buffer].shift)] + (longint'(position) & mask);
  endfunction

  function automatic int payload_length();
    case (size_mode)
      1: return MAX_PAYLOAD;
      2: return 32 + rnd(128);
      3: return align_length;
      4: return 128;
      5: begin
        if (MAX_PAYLOAD >= 700) return (chance(50) ? 548 : 644) + rnd(29);
        return MAX_PAYLOAD / 2 + rnd(MAX_PAYLOAD / 2 + 1);
      end
      default: begin
        case (rnd(
            4
        ))
          0: return MAX_PAYLOAD;
          1: return rnd(160);
          default: return rnd(MAX_PAYLOAD + 1);
        endcase
      end
    endcase
  endfunction

  function automatic int pick_buffer();
    int i;
    int candidates[$];
    foreach (active[i]) begin
      if (buffers[active[i]].loaded && !buffers[active[i]].retired) begin
        candidates.push_back(active[i]);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[rnd(candidates.size())];
  endfunction

  function automatic logic [255:0] random_event(int esb);
    logic [255:0] data;
    int pick;
    data = {rnd64(), rnd64(), rnd64(), rnd64()};
    pick = rnd(10);
    case (pick)
      0:       data[`CFX_CPL_TYPE] = `CFX_CPL_NEW_EXCHANGE;
      1, 2:    data[`CFX_CPL_TYPE] = `CFX_CPL_SEQ_DELIVERED;
      3:       data[`CFX_CPL_TYPE] = `CFX_CPL_SEQ_DISCARDED;
      4:       data[`CFX_CPL_TYPE] = `CFX_CPL_LOSS;
      5:       data[`CFX_CPL_TYPE] = `CFX_CPL_ABORTED;
      6:       data[`CFX_CPL_TYPE] = `CFX_CPL_TERMINATED;
      7: begin
        data[`CFX_CPL_TYPE]       = `CFX_CPL_COMMAND_DONE;
        data[`CFX_CPL_CMD_OPCODE] = `CFX_CMD_CLOSE_EXCHANGE;
      end
      8: begin
        data[`CFX_CPL_TYPE]       = `CFX_CPL_COMMAND_DONE;
        data[`CFX_CPL_CMD_OPCODE] = `CFX_CMD_POST_BUFFER;
      end
      default: data[`CFX_CPL_TYPE] = `CFX_CPL_LIMIT;
    endcase
    data[`CFX_CPL_FLAG_WRITE_ERROR] = 1'b0;
    data[`CFX_CPL_RX_ID] = 16'(esb);
    return data;
  endfunction

  function automatic bit event_of_sequence(logic [255:0] data);
    logic [7:0] kind;
    kind = data[`CFX_CPL_TYPE];
    return (kind == `CFX_CPL_SEQ_DELIVERED) || (kind == `CFX_CPL_SEQ_DISCARDED);
  endfunction

  function automatic bit event_of_exchange(logic [255:0] data);
    logic [7:0] kind;
    kind = data[`CFX_CPL_TYPE];
    return (kind == `CFX_CPL_ABORTED) || (kind == `CFX_CPL_TERMINATED);
  endfunction

  function automatic bit event_closes(logic [255:0] data);
    return (data[`CFX_CPL_TYPE] == `CFX_CPL_COMMAND_DONE) && (data[`CFX_CPL_CMD_OPCODE] == `CFX_CMD_CLOSE_EXCHANGE);
  endfunction

  // Events name the exchange of the frame they follow more often than not,
  // so that write errors meet the completions of their own exchange.
  function automatic void push_event(int frame, bit open);
    int esb;
    logic [255:0] data;
    esb  = chance(60) ? frames[frame].esb : rnd(EXCHANGES);
    data = random_event(esb);
    if (esb == frames[frame].esb && chance(70)) data[`CFX_CPL_SEQ_ID] = 8'(frames[frame].seq_id);
    add_event(data, esb, open ? frame : -1, cycle + VERDICT_DELAY);
  endfunction

  // A close, abort or termination of the exchange of a cut-through data frame
  // between its header and end pass drops that frame at its end pass, and the
  // frame counts as resolved ahead of the entry.
  function automatic bit event_stops(logic [255:0] data);
    return event_of_exchange(data) || event_closes(data);
  endfunction

  function automatic void add_event(logic [255:0] data, int esb, int open_frame, longint ready);
    event_t e;
    e.data  = data;
    e.esb   = esb;
    e.want  = -1;
    e.stops = -1;
    if (open_frame >= 0 && event_stops(data) && esb == frames[open_frame].esb &&
        frames[open_frame].dest == `CFX_DEST_DATA && !frames[open_frame].hold &&
        !frames[open_frame].stopped) begin
      frames[open_frame].stopped  = 1'b1;
      frames[open_frame].write    = 1'b0;
      frames[open_frame].expected = 0;
      frames[open_frame].optional = 1'b1;
      verdicts_pushed++;
      e.stops = open_frame;
      cover_stops++;
    end
    e.tag = verdicts_pushed;
    expected_events.push_back(e);
    push_record({`CFX_PL_EVENT, {(`CFX_PLOP_W - 2 - 256) {1'b0}}, e.data}, ready);
  endfunction

  function automatic void push_record(logic [`CFX_PLOP_W-1:0] data, longint ready,
                                      int verdict_of = -1);
    record_t r;
    r.data       = data;
    r.ready      = ready;
    r.verdict_of = verdict_of;
    records.push_back(r);
  endfunction

  function automatic void set_owner(longint unsigned address, int frame, int k, bit descriptor);
    owner_t o;
    o.frame = frame;
    o.k = k;
    o.descriptor = descriptor;
    o.written = 1'b0;
    if (owner.exists(
            address
        ) && !descriptor && !frames[owner[address].frame].abandoned &&
            frames[owner[address].frame].write && frames[owner[address].frame].dest ==
            `CFX_DEST_DATA && !frames[owner[address].frame].optional) begin
      $display("FAIL tb_cfx_place: two frames own address %h", address);
      errors++;
    end
    owner[address] = o;
  endfunction

  // A frame is fully described here, including its expected host bytes.
  function automatic void generate_frame();
    frame_t f;
    int weight;
    int pick;
    int b;
    int r;
    longint room;
    f               = '{default: 0};
    f.uid           = frames.size();
    f.buffer        = -1;
    f.slot          = -1;
    f.last_w_cycle  = -1;
    f.verdict_cycle = -1;
    f.stop_cycle    = -1;
    f.len           = (force_length >= 0) ? force_length : payload_length();
    f.fill          = (f.len == 0) ? 0 : rnd((f.len < 4) ? f.len + 1 : 4);
    if (force_length >= 0) f.fill = 0;
    f.header        = {rnd64(), rnd64(), rnd64()};
    f.flags         = 12'(rnd64());
    f.rx_id         = 16'(rnd64());
    f.frame_class   = 2'(rnd(3));
    f.probe         = latency_probe[0];
    weight          = weight_cut + weight_hold + weight_ring + weight_drop;
    pick            = rnd(weight);
    f.dest          = `CFX_DEST_DROP;
    f.seq_id        = rnd(256);
    f.inject_error  = force_error;
    if (force_buffer >= 0 || pick < weight_cut + weight_hold) begin
      b = (force_buffer >= 0) ? force_buffer : pick_buffer();
      if (b >= 0) begin
        f.dest   = `CFX_DEST_DATA;
        f.hold   = (force_hold >= 0) ? force_hold[0] : (pick >= weight_cut);
        f.buffer = b;
        f.esb    = buffers[b].esb;
        if (chance(10)) buffers[b].seq_ids[rnd(2)] = rnd(256);
        f.seq_id = (force_seq_id >= 0) ? force_seq_id : buffers[b].seq_ids[rnd(2)];
        if (size_mode == 3 || align_on != 0) begin
          buffers[b].next_offset += longint'((align_rotate - int'((buffers[b].first + buffers[b].next_offset) % 32) + 32) % 32);
        end
        f.offset = buffers[b].next_offset;
        room     = buffers[b].length - f.offset;
        f.limit  = (room < MAX_PAYLOAD) ? int'(room) : MAX_PAYLOAD;
        if (chance(limit_cut_percent)) begin
          f.limit = rnd(f.limit + 1);
        end
        buffers[b].next_offset = f.offset + longint'(f.limit) + longint'(rnd(48));
        if (force_length >= 0) buffers[b].next_offset = f.offset + longint'(f.len);
        if (buffers[b].length - buffers[b].next_offset < 256) begin
          buffers[b].retired = 1'b1;
          esb_used.delete(buffers[b].esb);
        end
      end
    end else if (pick < weight_cut + weight_hold + weight_ring) begin
      if (ring_in_flight < UNS_SLOTS - 1) begin
        f.dest = `CFX_DEST_RING;
        f.hold = 1'b1;
      end
    end
    f.write = !chance(discard_percent);
    if (force_write >= 0) f.write = force_write[0];
    if (f.dest == `CFX_DEST_DROP) begin
      f.esb   = rnd(EXCHANGES);
      f.write = chance(50);
    end
    if (f.dest == `CFX_DEST_RING && f.write) begin
      f.slot = uns_producer;
      f.phase = uns_phase;
      uns_producer = (uns_producer + 1) % UNS_SLOTS;
      if (uns_producer == 0) begin
        uns_phase = !uns_phase;
      end
      ring_in_flight++;
    end
    if (f.dest == `CFX_DEST_RING) begin
      f.limit = 0;
    end

    // expected bytes
    if (f.dest == `CFX_DEST_DATA) begin
      int data_bytes;
      data_bytes = f.len - f.fill;
      if (f.limit < data_bytes) data_bytes = f.limit;
      if (data_bytes < 0) data_bytes = 0;
      f.crosses = ((buffers[f.buffer].first + f.offset) >> buffers[f.buffer].shift) !=
                  ((buffers[f.buffer].first + f.offset + longint'(data_bytes) - 1) >> buffers[f.buffer].shift) &&
                  data_bytes > 0;
      if (f.limit < f.len - f.fill) cover_limit_cut++;
      if (f.fill != 0 && f.limit >= f.len) cover_fill_cut++;
      if (f.write || !f.hold) begin
        for (r = 0; r < data_bytes; r++) begin
          set_owner(byte_address(f.buffer, f.offset + longint'(r)), f.uid, r, 1'b0);
        end
      end
      f.expected = f.write ? data_bytes : 0;
      f.optional = !f.write;
      if (f.crosses && f.write) cover_page_cross++;
      if (f.write && data_bytes > 0) cover_shift[buffers[f.buffer].shift-12]++;
      if (f.hold) cover_hold++;
      else cover_cut++;
    end else if (f.dest == `CFX_DEST_RING && f.write) begin
      longint unsigned slot_base;
      slot_base = cfg_uns_base + 64'(f.slot) * 64'd4096;
      for (r = 0; r < f.len; r++) begin
        set_owner(slot_base + 64'd64 + 64'(r), f.uid, r, 1'b0);
      end
      for (r = 0; r < 64; r++) begin
        set_owner(slot_base + 64'(r), f.uid, r, 1'b1);
      end
      f.expected = f.len;
      ring_order.push_back(f.uid);
      cover_ring++;
    end
    if (trace) begin
      $display(
          "TRACE frame %0d dest %0d hold %0b buffer %0d offset %0d limit %0d len %0d fill %0d write %0b first %h",
          f.uid, f.dest, f.hold, f.buffer, f.offset, f.limit, f.len, f.fill, f.write,
          (f.buffer >= 0) ? byte_address(f.buffer, f.offset) : 64'd0);
    end
    frames.push_back(f);
    mac_queue.push_back(f.uid);
  endfunction

  function automatic logic [`CFX_PLOP_W-1:0] frame_record(int id);
    logic [`CFX_PLOP_W-1:0] rec;
    frame_t f;
    logic [`CFX_BUFD_W-1:0] bufd;
    f = frames[id];
    rec = {`CFX_PLOP_W{1'b0}};
    rec[`CFX_PLOP_KIND] = `CFX_PL_FRAME;
    rec[`CFX_PLOP_HANDLE] = 11'(f.handle);
    rec[`CFX_PLOP_DEST] = 2'(f.dest);
    rec[`CFX_PLOP_MODE] = f.hold;
    rec[`CFX_PLOP_ESB] = 12'(f.esb);
    rec[`CFX_PLOP_WRITE_LIMIT] = 13'(f.limit);
    rec[`CFX_PLOP_FILL] = 2'(f.fill);
    rec[`CFX_PLOP_FRAME] = 16'(f.number);
    rec[`CFX_PLOP_SEQ_ID] = 8'(f.seq_id);
    bufd = {`CFX_BUFD_W{1'b0}};
    if (f.buffer >= 0) begin
      bufd[`CFX_BUFD_VALID] = 1'b1;
      bufd[`CFX_BUFD_LENGTH] = 32'(buffers[f.buffer].length);
      bufd[`CFX_BUFD_PAGE_SHIFT] = 5'(buffers[f.buffer].shift);
      bufd[`CFX_BUFD_FIRST_OFFSET] = 16'(buffers[f.buffer].first);
      bufd[`CFX_BUFD_SCATTER_BASE] = 13'(buffers[f.buffer].base);
      rec[`CFX_PLOP_OFFSET] = 32'(f.offset);
    end else begin
      bufd = `CFX_BUFD_W'({rnd64(), rnd64()});
      rec[`CFX_PLOP_OFFSET] = 32'(rnd64());
    end
    rec[`CFX_PLOP_BUFD] = bufd;
    return rec;
  endfunction

  function automatic logic [`CFX_PLOP_W-1:0] verdict_record(int id);
    logic [`CFX_PLOP_W-1:0] rec;
    frame_t f;
    f = frames[id];
    rec = {`CFX_PLOP_W{1'b0}};
    rec[`CFX_PLOP_KIND] = `CFX_PL_VERDICT;
    rec[`CFX_PLOP_HANDLE] = 11'(f.handle);
    rec[`CFX_PLOP_WRITE] = f.write;
    rec[`CFX_PLOP_LENGTH] = 12'(f.len);
    rec[`CFX_PLOP_RING_SLOT] = {f.phase, 12'((f.slot < 0) ? rnd(4096) : f.slot)};
    rec[`CFX_PLOP_RING_HDR] = f.header;
    rec[`CFX_PLOP_RING_FLAGS] = f.flags;
    rec[`CFX_PLOP_RING_RX_ID] = f.rx_id;
    rec[`CFX_PLOP_RING_CLASS] = f.frame_class;
    return rec;
  endfunction

  // ---- MAC and payload buffer ------------------------------------------------
  // Ingress is modelled at the boundary the engine sees: a row becomes
  // visible two cycles after its last beat is accepted, and the frame count
  // moves with the frame's final row.
  typedef struct {
    longint due;
    int row;
    int stored;
  } commit_t;

  localparam int SLOTS = `CFX_PBUF_SLOTS;
  localparam int POINTERS = 2 * SLOTS;
  localparam int BUFFER_ROWS = `CFX_PBUF_ROWS;
  localparam int FREE_RANGES = 32;

  typedef struct {
    int start;
    int stop;
  } free_range_t;

  free_range_t free_ranges[$];
  int free_ranges_went;
  int free_room_rate = 95;
  int cover_free_ranges;
  bit slot_returned[SLOTS];

  int mac_queue[$];
  commit_t commits[$];
  logic [511:0] pbuf_mem[SLOTS];
  int mac_frame;
  int mac_beat;
  longint mac_idle_until;
  int alloc_row;
  int stored_frames;
  int numbered_frames;

  task automatic mac_step();
    frame_t f;
    int beats;
    int row;
    int i;
    logic [255:0] beat;
    if (!chance(mac_rate)) return;
    if (mac_frame < 0) begin
      if (mac_queue.size() == 0 || cycle < mac_idle_until) return;
      mac_frame = mac_queue.pop_front();
      mac_beat = 0;
      frames[mac_frame].handle = alloc_row;
      frames[mac_frame].number = numbered_frames & 16'hFFFF;
      frames[mac_frame].index = numbered_frames;
      frames[mac_frame].header_cycle = cycle;
      numbered_frames++;
      push_record(frame_record(mac_frame), cycle + longint'(frame_delay));
      if (chance(event_rate / 4)) begin
        push_event(mac_frame, 1'b1);
        cover_early_events++;
      end
      if (mac_frame == stop_frame && stop_beat == 0) push_stop();
      if (frames[mac_frame].len == 0) begin
        finish_frame();
      end
      return;
    end
    f = frames[mac_frame];
    if (mac_frame == stop_frame && stop_hold &&
        (f.stop_cycle < 0 || cycle < f.stop_cycle + longint'(stop_hold_after))) begin
      return;
    end
    beats = (f.len + 31) / 32;
    row = (f.handle + mac_beat / 2) % POINTERS;
    if (((row - int'(m_pbuf_release_row)) & (POINTERS - 1)) >= BUFFER_ROWS) begin
      mac_stalls++;
      return;
    end
    for (i = 0; i < 32; i++) begin
      beat[8*i+:8] = (32 * mac_beat + i < f.len) ? payload_byte(f.uid, 32 * mac_beat + i) :
          8'(rnd64());
    end
    pbuf_mem[row%SLOTS][256*(mac_beat%2)+:256] = beat;
    slot_returned[row%SLOTS] = 1'b0;
    if (mac_beat % 2 == 1 || mac_beat == beats - 1) begin
      if (mac_beat == beats - 1) begin
        stored_frames++;
        alloc_row = (row + 1) % POINTERS;
      end
      commits.push_back('{cycle + INGRESS_DELAY, (row + 1) % POINTERS, stored_frames});
      row_visible[longint'(f.uid)*64+longint'(mac_beat/2)] = cycle + INGRESS_DELAY;
    end
    mac_beat++;
    if (mac_frame == stop_frame && mac_beat == stop_beat) push_stop();
    if (mac_beat == beats) begin
      finish_frame();
    end
  endtask

  // the directed stop of the frame the MAC is sending
  function automatic void push_stop();
    logic [255:0] data;
    data = random_event(frames[mac_frame].esb);
    data[`CFX_CPL_TYPE] = stop_kind;
    if (stop_kind == `CFX_CPL_COMMAND_DONE) data[`CFX_CPL_CMD_OPCODE] = `CFX_CMD_CLOSE_EXCHANGE;
    add_event(data, frames[mac_frame].esb, mac_frame, cycle + 2);
  endfunction

  task automatic finish_frame();
    int k;
    frames[mac_frame].last_cycle = cycle;
    mac_idle_until = cycle + longint'(frame_gap);
    if (gap_queue.size() != 0) mac_idle_until = cycle + longint'(gap_queue.pop_front());
    if (frames[mac_frame].len == 0) begin
      stored_frames++;
      commits.push_back('{cycle + INGRESS_DELAY, alloc_row, stored_frames});
    end
    push_record(verdict_record(mac_frame), cycle + longint'(verdict_delay), mac_frame);
    if (!frames[mac_frame].stopped) verdicts_pushed++;
    if (mac_frame == after_frame) begin
      add_event(after_data, int'(after_data[`CFX_CPL_RX_ID]), -1, cycle + longint'(verdict_delay));
      expected_events[$].want = after_want;
    end
    frames_since_reset++;
    for (k = 0; k < 2; k++) begin
      if (chance(event_rate)) begin
        push_event(mac_frame, 1'b0);
      end
    end
    mac_frame = -1;
  endtask

  // ---- Loads -----------------------------------------------------------------
  int load_queue[$];
  int load_current;
  bit load_waiting;
  bit sr_inject;

  // ---- AXI write subordinate with a manager stand-in -------------------------
  // The stand-in grants at most one address per requester per cycle and takes
  // W beats only in the order of granted addresses, as the manager does.
  typedef struct {
    longint unsigned addr;
    int len;
    int beat;
    int frame;
    int bytes;
    bit descriptor;
    bit error;
    longint due;
    longint aw_cycle;
  } wburst_t;

  wburst_t address_queue[2][$];
  wburst_t response_queue[2][$];
  int grant_order[$];
  longint last_response_time[2];

  typedef struct {
    longint unsigned addr;
    int len;
    int beat;
    longint due;
    int error_beat;
  } rburst_t;

  rburst_t read_queue[$];

  task automatic write_byte(int req, longint unsigned address, byte unsigned value,
                            ref wburst_t burst);
    owner_t o;
    if (!owner.exists(address)) begin
      fail($sformatf("requester %0d wrote %h, outside every frame", req, address));
      return;
    end
    o = owner[address];
    if (o.written) begin
      fail($sformatf("byte %h written twice (frame %0d byte %0d)", address, o.frame, o.k));
    end
    if (!o.descriptor && value != payload_byte(o.frame, o.k)) begin
      fail($sformatf(
           "byte %h of frame %0d index %0d is %h, expected %h",
           address,
           o.frame,
           o.k,
           value,
           payload_byte(
               o.frame, o.k
           )
           ));
    end
    if (frames[o.frame].dest == `CFX_DEST_DATA && req != DATA_REQ)
      fail("data byte on the ring requester");
    if (frames[o.frame].dest == `CFX_DEST_RING && req != RING_REQ)
      fail("ring byte on the data requester");
    if (frames[o.frame].optional && !frames[o.frame].hold) begin
      cover_partial_discard++;
    end
    if (burst.frame >= 0 && burst.frame != o.frame) begin
      fail($sformatf("burst mixes frames %0d and %0d", burst.frame, o.frame));
    end
    if (frames[o.frame].hold && (frames[o.frame].verdict_cycle < 0 || cycle <= frames[o.frame].verdict_cycle)) begin
      fail($sformatf("held frame %0d written before its verdict", o.frame));
    end
    if (frames[o.frame].optional && !frames[o.frame].hold && w_rate == 100 && frames[o.frame].verdict_cycle >= 0 &&
        cycle > frames[o.frame].verdict_cycle + 4) begin
      fail($sformatf(
           "frame %0d written %0d cycles after its discard verdict",
           o.frame,
           cycle - frames[o.frame].verdict_cycle
           ));
    end
    if (frames[o.frame].stopped && frames[o.frame].stop_cycle >= 0 &&
        cycle > frames[o.frame].stop_cycle) begin
      fail($sformatf(
           "frame %0d byte %0d written %0d cycles after the entry that stopped it",
           o.frame,
           o.k,
           cycle - frames[o.frame].stop_cycle
           ));
    end
    if (!o.descriptor && row_visible[longint'(o.frame)*64+longint'(o.k/64)] > burst.aw_cycle) begin
      fail($sformatf(
           "address of frame %0d byte %0d issued before the byte was in the buffer", o.frame, o.k));
    end
    burst.frame = o.frame;
    burst.descriptor = o.descriptor;
    burst.bytes++;
    o.written = 1'b1;
    owner[address] = o;
    mem[address] = value;
    if (o.descriptor) begin
      frames[o.frame].descriptor_written = 1'b1;
    end else begin
      frames[o.frame].written++;
    end
    frames[o.frame].pending++;
    frames[o.frame].last_w_cycle = cycle;
  endtask

  task automatic write_beat(int req);
    wburst_t burst;
    int lane;
    if (grant_order.size() == 0 || grant_order[0] != req || address_queue[req].size() == 0) begin
      fail($sformatf("W beat on requester %0d out of grant order", req));
      return;
    end
    burst = address_queue[req][0];
    if (w_last[req] != (burst.beat == burst.len)) begin
      fail($sformatf("WLAST %0b on beat %0d of %0d", w_last[req], burst.beat, burst.len + 1));
    end
    for (lane = 0; lane < 32; lane++) begin
      if (w_strb[req][lane]) begin
        write_byte(req, burst.addr + 64'(32 * burst.beat + lane), w_data[req][8*lane+:8], burst);
      end
    end
    burst.beat++;
    address_queue[req][0] = burst;
    if (w_last[req]) begin
      void'(address_queue[req].pop_front());
      void'(grant_order.pop_front());
      burst.error = (burst.bytes != 0) &&
          (chance(b_error_percent) || frames[burst.frame].inject_error);
      // a burst with every strobe off writes nothing and marks no sequence
      if (burst.bytes == 0 && req == DATA_REQ && chance(empty_errors)) begin
        burst.error = 1'b1;
        cover_empty_errors++;
      end
      burst.due = cycle + longint'(b_latency_min + rnd(b_latency_max - b_latency_min + 1));
      if (burst.frame >= 0 && burst.frame == held_frame) burst.due = cycle + longint'(held_cycles);
      if (burst.due < last_response_time[req]) burst.due = last_response_time[req];
      last_response_time[req] = burst.due;
      response_queue[req].push_back(burst);
    end
  endtask

  task automatic take_response(int req);
    wburst_t burst;
    burst = response_queue[req].pop_front();
    if (burst.frame >= 0 && burst.frame == held_frame) begin
      held_response_cycle = cycle;
      held_frames_passed  = numbered_frames - frames[held_frame].index - 1;
    end
    if (req == DATA_REQ) outstanding_now--;
    if (burst.frame >= 0) begin
      if (!burst.descriptor) frames[burst.frame].acked += burst.bytes;
      frames[burst.frame].pending -= burst.bytes;
      if (burst.error) begin
        if (req == DATA_REQ) begin
          frames[burst.frame].data_error = 1'b1;
          cover_write_errors++;
        end else if (burst.descriptor) begin
          frames[burst.frame].descriptor_error = 1'b1;
          cover_descriptor_errors++;
        end else begin
          frames[burst.frame].payload_error = 1'b1;
          cover_write_errors++;
        end
      end
    end
  endtask

  // ---- Completion checks -----------------------------------------------------
  function automatic bit frame_done(int id);
    frame_t f;
    f = frames[id];
    if (f.abandoned) return 1'b1;
    if (f.dest == `CFX_DEST_DATA) begin
      return f.write ? (f.acked == f.expected && f.pending == 0) : (f.pending == 0);
    end
    if (f.dest == `CFX_DEST_RING && f.write) return f.filled;
    return 1'b1;
  endfunction

  function automatic void mark_sequence(int esb, int seq_id);
    mark_t m;
    int found[$];
    if (marks.exists(esb)) m = marks[esb];
    else m.overflow = 1'b0;
    found = m.seq_ids.find_first_index(x) with (x == seq_id);
    if (found.size() == 0 && !m.overflow) begin
      if (m.seq_ids.size() < 2) m.seq_ids.push_back(seq_id);
      else m.overflow = 1'b1;
    end
    marks[esb] = m;
  endfunction

  task automatic check_event();
    event_t e;
    logic [255:0] expected;
    int i;
    int esb;
    bit flag;
    if (expected_events.size() == 0) begin
      fail("event released with none expected");
      return;
    end
    e = expected_events.pop_front();
    if (e.stops >= 0) frames[e.stops].stop_cycle = cycle;
    for (i = 0; i < e.tag; i++) begin
      if (!frame_done(reset_base + i)) begin
        fail($sformatf(
             "event released before frame %0d was written and acknowledged", reset_base + i));
        break;
      end
    end
    while (applied_frames < e.tag) begin
      if (frames[reset_base+applied_frames].dest == `CFX_DEST_DATA && frames[reset_base+applied_frames].data_error) begin
        mark_sequence(frames[reset_base+applied_frames].esb,
                      frames[reset_base+applied_frames].seq_id);
      end
      applied_frames++;
    end
    flag = 1'b0;
    esb  = e.esb % EXCHANGES;
    if (marks.exists(esb)) begin
      mark_t m;
      int found[$];
      m = marks[esb];
      if (event_of_sequence(e.data)) begin
        found = m.seq_ids.find_first_index(x) with (x == int'(e.data[`CFX_CPL_SEQ_ID]));
        flag  = m.overflow || found.size() != 0;
        if (found.size() != 0) m.seq_ids.delete(found[0]);
        if (found.size() == 0 && m.seq_ids.size() != 0) cover_other_sequence++;
        if (m.overflow) cover_overflow++;
        marks[esb] = m;
      end else if (event_of_exchange(e.data)) begin
        flag = m.overflow || m.seq_ids.size() != 0;
        marks.delete(esb);
      end else if (event_closes(e.data)) begin
        marks.delete(esb);
      end
    end
    if (e.want >= 0 && m_event_data[`CFX_CPL_FLAG_WRITE_ERROR] !== 1'(e.want)) begin
      fail($sformatf(
           "event type %h of exchange %0d SEQ_ID %h: write error %0b, the scenario expects %0d",
           e.data[`CFX_CPL_TYPE],
           esb,
           e.data[`CFX_CPL_SEQ_ID],
           m_event_data[`CFX_CPL_FLAG_WRITE_ERROR],
           e.want
           ));
    end
    expected = e.data;
    expected[`CFX_CPL_FLAG_WRITE_ERROR] = flag;
    if (flag) cover_flagged++;
    if (m_event_data !== expected) begin
      fail($sformatf("event %h, expected %h", m_event_data, expected));
    end
  endtask

  task automatic check_filled();
    int id;
    frame_t f;
    logic [255:0] descriptor;
    longint unsigned slot_base;
    int i;
    if (ring_order.size() == 0) begin
      fail("slot filled with none expected");
      return;
    end
    id = ring_order.pop_front();
    f  = frames[id];
    ring_in_flight--;
    frames[id].filled = 1'b1;
    if (f.written != f.expected || f.acked != f.expected || !f.descriptor_written) begin
      fail($sformatf(
           "slot %0d filled with %0d of %0d payload bytes written", f.slot, f.written, f.expected));
    end
    if (m_uns_filled_error != (f.payload_error || f.descriptor_error)) begin
      fail($sformatf("slot %0d error %0b", f.slot, m_uns_filled_error));
    end
    if (!f.descriptor_error) begin
      descriptor = 256'd0;
      descriptor[`CFX_UNS_DESC_HEADER] = f.header;
      descriptor[`CFX_UNS_DESC_LENGTH] = 16'(f.len);
      descriptor[`CFX_UNS_DESC_RX_ID] = f.rx_id;
      descriptor[`CFX_UNS_DESC_FLAGS] = f.flags;
      descriptor[`CFX_UNS_DESC_STATUS] = f.payload_error ? `CFX_UNS_STATUS_WRITE_ERROR : `CFX_UNS_STATUS_GOOD;
      descriptor[`CFX_UNS_DESC_CLASS] = f.frame_class;
      descriptor[`CFX_UNS_DESC_PHASE] = f.phase;
      slot_base = cfg_uns_base + 64'(f.slot) * 64'd4096;
      for (i = 0; i < 64; i++) begin
        if (mem[slot_base+64'(i)] != ((i < 32) ? descriptor[8*i+:8] : 8'd0)) begin
          fail($sformatf("slot %0d descriptor byte %0d is %h", f.slot, i, mem[slot_base+64'(i)]));
          break;
        end
      end
    end
    if (!f.phase) cover_phase0++;
  endtask

  // ---- Model reset -----------------------------------------------------------
  task automatic model_reset();
    int i;
    for (i = reset_base; i < frames.size(); i++) begin
      if (!frame_done(
              i
          ) || (frames[i].dest == `CFX_DEST_RING && frames[i].write && !frames[i].filled)) begin
        frames[i].abandoned = 1'b1;
      end
    end
    for (i = 0; i < mac_queue.size(); i++) frames[mac_queue[i]].abandoned = 1'b1;
    if (mac_frame >= 0) frames[mac_frame].abandoned = 1'b1;
    reset_base         = frames.size();
    frames_since_reset = 0;
    verdicts_pushed    = 0;
    applied_frames     = 0;
    mac_queue.delete();
    commits.delete();
    records.delete();
    expected_events.delete();
    ring_order.delete();
    marks.delete();
    grant_order.delete();
    read_queue.delete();
    for (i = 0; i < 2; i++) begin
      address_queue[i].delete();
      response_queue[i].delete();
      last_response_time[i] = 0;
    end
    foreach (buffers[i]) begin
      buffers[i].loaded  = 1'b0;
      buffers[i].retired = 1'b1;
    end
    active.delete();
    esb_used.delete();
    load_queue.delete();
    load_waiting    = 1'b0;
    mac_frame       = -1;
    mac_idle_until  = 0;
    alloc_row       = 0;
    stored_frames   = 0;
    numbered_frames = 0;
    uns_producer    = 0;
    uns_phase       = 1'b1;
    ring_in_flight  = 0;
    outstanding_now = 0;
  endtask

  // ---- Clocked models --------------------------------------------------------
  bit plop_hold;
  bit load_hold;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      s_plop_valid    <= 1'b0;
      s_load_valid    <= 1'b0;
      s_pbuf_rd_valid <= 1'b0;
      m_pbuf_rd_ready <= 1'b0;
      m_sr_ar_ready   <= 1'b0;
      m_sr_r_valid    <= 1'b0;
      m_event_ready   <= 1'b0;
      pbuf_write_row  <= 11'd0;
      free_room       <= 1'b0;
      rows_in_use     <= '0;
      free_ranges.delete();
      free_ranges_went = 0;
      foreach (slot_returned[slot]) slot_returned[slot] = 1'b0;
      pbuf_write_frame <= 16'd0;
      plop_hold = 1'b0;
      load_hold = 1'b0;
      for (int r = 0; r < 2; r++) begin
        aw_ready[r] <= 1'b0;
        w_ready[r]  <= 1'b0;
        b_valid[r]  <= 1'b0;
      end
    end else begin
      // payload buffer reads, before any write of this edge
      s_pbuf_rd_valid <= m_pbuf_rd_valid && m_pbuf_rd_ready;
      s_pbuf_rd_data  <= pbuf_mem[m_pbuf_rd_row];
      if (m_pbuf_rd_valid && m_pbuf_rd_ready) last_progress = cycle;
      if (m_pbuf_rd_valid && m_pbuf_rd_ready && slot_returned[m_pbuf_rd_row]) begin
        fail($sformatf("read of slot %0d after its rows were returned", m_pbuf_rd_row));
      end

      // rows returned ahead of the release row
      if (m_free_valid) begin
        if (free_ranges.size() >= FREE_RANGES) fail("range returned with no room");
        free_ranges.push_back('{int'(m_free_start), int'(m_free_end)});
        cover_free_ranges++;
      end
      if (free_go) begin
        if (free_ranges_went >= free_ranges.size()) begin
          fail("range return allowed with no range waiting");
        end else begin
          for (int slot = free_ranges[free_ranges_went].start;
               slot != free_ranges[free_ranges_went].stop; slot = (slot + 1) % POINTERS) begin
            slot_returned[slot%SLOTS] = 1'b1;
          end
          free_ranges_went++;
        end
      end
      while (free_ranges.size() != 0 && free_ranges_went != 0 &&
             ((free_ranges[0].start - int'(m_pbuf_release_row)) & (POINTERS - 1)) >= SLOTS) begin
        void'(free_ranges.pop_front());
        free_ranges_went--;
      end
      free_room   <= (free_ranges.size() < FREE_RANGES - 2) && chance(free_room_rate);
      rows_in_use <= 9'((int'(pbuf_write_row) - int'(m_pbuf_release_row)) & (POINTERS - 1));

      // records
      if (s_plop_valid && s_plop_ready) begin
        if (trace)
          $display(
              "TRACE %0d record kind %0d handle %0d offset %0d bufd %h limit %0d",
              cycle,
              s_plop_data[`CFX_PLOP_KIND],
              s_plop_data[`CFX_PLOP_HANDLE],
              s_plop_data[`CFX_PLOP_OFFSET],
              s_plop_data[`CFX_PLOP_BUFD],
              s_plop_data[`CFX_PLOP_WRITE_LIMIT]
          );
        if (records[0].verdict_of >= 0) frames[records[0].verdict_of].verdict_cycle = cycle;
        void'(records.pop_front());
        plop_hold = 1'b0;
        last_progress = cycle;
      end
      if (!plop_hold && records.size() != 0 && records[0].ready <= cycle && chance(plop_rate)) begin
        plop_hold = 1'b1;
      end
      s_plop_valid <= plop_hold;
      if (records.size() > records_max) records_max = records.size();
      if (records.size() != 0) s_plop_data <= records[0].data;

      // ingress
      while (commits.size() != 0 && commits[0].due <= cycle) begin
        pbuf_write_row   <= 11'(commits[0].row);
        pbuf_write_frame <= 16'(commits[0].stored);
        void'(commits.pop_front());
      end
      mac_step();
      m_pbuf_rd_ready <= chance(read_rate) && !(commits.size() != 0 && commits[0].due == cycle + 1);

      // write addresses
      begin
        bit take[2];
        for (int r = 0; r < 2; r++) begin
          take[r] = aw_valid[r] && aw_ready[r];
        end
        if (take[0] && take[1] && chance(50)) begin
          grant_order.push_back(1);
          grant_order.push_back(0);
        end else begin
          for (int r = 0; r < 2; r++) if (take[r]) grant_order.push_back(r);
        end
        for (int r = 0; r < 2; r++) begin
          if (take[r]) begin
            wburst_t burst;
            burst = '{default: 0};
            burst.addr = aw_addr[r];
            burst.len = int'(aw_len[r]);
            burst.frame = -1;
            burst.aw_cycle = cycle;
            address_queue[r].push_back(burst);
            if (trace)
              $display("TRACE %0d aw %0d addr %h len %0d", cycle, r, burst.addr, burst.len);
            last_progress = cycle;
            if (r == DATA_REQ) begin
              outstanding_now++;
              if (outstanding_now > outstanding_max) outstanding_max = outstanding_now;
              if (burst.len == 15) cover_full_bursts++;
              if (burst.len < 15 && ((aw_addr[r] + 64'(32 * (burst.len + 1))) & 64'hFFF) == 0)
                cover_split_4k++;
            end
          end
        end
      end

      // write data
      for (int r = 0; r < 2; r++) begin
        if (w_valid[r] && w_ready[r]) begin
          write_beat(r);
          last_progress = cycle;
        end
      end

      // write responses, then the slot filled pulse that one of them raises
      for (int r = 0; r < 2; r++) begin
        if (b_valid[r] && b_ready[r]) begin
          take_response(r);
          last_progress = cycle;
        end
      end
      if (m_uns_filled_valid) begin
        check_filled();
      end
      if (m_event_valid && m_event_ready) begin
        check_event();
        last_progress = cycle;
      end

      for (int r = 0; r < 2; r++) begin
        b_valid[r] <= (response_queue[r].size() != 0) && (response_queue[r][0].due <= cycle);
        if (response_queue[r].size() != 0) begin
          b_resp[r] <= response_queue[r][0].error ? 2'b10 : 2'b00;
        end
        w_ready[r]  <= (grant_order.size() != 0) && (grant_order[0] == r) && chance(w_rate);
        aw_ready[r] <= chance(aw_rate);
      end
      m_event_ready <= !ring_hold && chance(w_rate);

      // page list reads
      if (m_sr_ar_valid && m_sr_ar_ready) begin
        rburst_t rb;
        rb.addr = m_sr_ar_addr;
        rb.len = int'(m_sr_ar_len);
        rb.beat = 0;
        rb.due = cycle + 4 + rnd(30);
        rb.error_beat = sr_inject ? rnd(rb.len + 1) : -1;
        sr_inject = 1'b0;
        read_queue.push_back(rb);
        last_progress = cycle;
      end
      if (m_sr_r_valid && m_sr_r_ready) begin
        read_queue[0].beat++;
        if (read_queue[0].beat > read_queue[0].len) void'(read_queue.pop_front());
        last_progress = cycle;
      end
      m_sr_ar_ready <= chance(aw_rate);
      if (read_queue.size() != 0 && read_queue[0].due <= cycle && chance(r_rate)) begin
        rburst_t rb;
        logic [255:0] data;
        longint unsigned a;
        rb = read_queue[0];
        for (int e = 0; e < 4; e++) begin
          a = rb.addr + 64'(32 * rb.beat + 8 * e);
          data[64*e+:64] = list_mem.exists(a) ? list_mem[a] : (a * 64'h9E37_79B9_7F4A_7C15);
        end
        m_sr_r_valid <= 1'b1;
        m_sr_r_data  <= data;
        m_sr_r_resp  <= (rb.beat == rb.error_beat) ? 2'b10 : 2'b00;
        m_sr_r_last  <= (rb.beat == rb.len);
      end else if (!(m_sr_r_valid && !m_sr_r_ready)) begin
        m_sr_r_valid <= 1'b0;
      end

      // loads
      if (s_load_valid && s_load_ready) begin
        load_hold     = 1'b0;
        load_waiting  = 1'b1;
        sr_inject     = buffers[load_current].inject;
        last_progress = cycle;
      end
      if (m_load_done) begin
        if (!load_waiting) begin
          fail("load done with no load running");
        end else begin
          if (m_load_error != buffers[load_current].inject) begin
            fail($sformatf("load of buffer %0d error %0b", load_current, m_load_error));
          end
          buffers[load_current].loaded = !m_load_error;
          buffers[load_current].failed = m_load_error;
          if (m_load_error) cover_load_errors++;
        end
        load_waiting  = 1'b0;
        last_progress = cycle;
      end
      if (!load_hold && !load_waiting && load_queue.size() != 0) begin
        load_current = load_queue.pop_front();
        load_hold    = 1'b1;
      end
      s_load_valid     <= load_hold;
      s_load_list_addr <= buffers.size() != 0 ? buffers[load_current].list_addr : 64'd0;
      s_load_count     <= buffers.size() != 0 ? 16'(buffers[load_current].count) : 16'd0;
      s_load_base      <= buffers.size() != 0 ? 13'(buffers[load_current].base) : 13'd0;

      // frame generation
      if (generate_on != 0 && mac_queue.size() < 3) begin
        generate_frame();
      end
      if (generate_on != 0) begin
        int live;
        live = 0;
        foreach (active[i]) if (!buffers[active[i]].retired) live++;
        if (live < ACTIVE_BUFFERS) new_buffer(chance(3));
      end

      if (cycle - last_progress > STALL_LIMIT) begin
        fail("no progress");
        $finish;
      end
    end
    if (cycle > CYCLE_LIMIT) begin
      fail("cycle limit");
      $finish;
    end
  end

  // ---- Directed frames -------------------------------------------------------
  int force_buffer = -1;
  int force_seq_id = -1;
  bit force_error;
  int force_esb = -1;
  int force_hold = -1;
  int force_length = -1;
  int force_write = -1;
  int gap_queue[$];
  bit ring_hold = 1'b0;

  // ---- Directed stop of a frame in its window ---------------------------------
  int stop_frame = -1;
  int stop_beat;
  bit stop_hold;
  int stop_hold_after;
  logic [7:0] stop_kind;

  // ---- Directed event right after a frame's verdict ---------------------------
  int after_frame = -1;
  logic [255:0] after_data;
  int after_want;

  // ---- Held data response -----------------------------------------------------
  int held_frame = -1;
  int held_cycles;
  longint held_response_cycle;
  int held_frames_passed;

  // ---- Phases ----------------------------------------------------------------
  task automatic settings_default();
    generate_on       = 0;
    mac_rate          = 80;
    plop_rate         = 80;
    read_rate         = 80;
    aw_rate           = 70;
    w_rate            = 80;
    event_rate        = 30;
    r_rate            = 70;
    b_latency_min     = 4;
    b_latency_max     = 60;
    b_error_percent   = 0;
    empty_errors      = 0;
    weight_cut        = 50;
    weight_hold       = 20;
    weight_ring       = 15;
    weight_drop       = 5;
    discard_percent   = 10;
    limit_cut_percent = 15;
    size_mode         = 0;
    latency_probe     = 0;
    align_on          = 0;
    align_rotate      = 0;
    frame_gap         = 0;
    frame_delay       = FRAME_DELAY;
    verdict_delay     = VERDICT_DELAY;
  endtask

  // full rates, no ring, drop or discard, write responses of 20 to 128 cycles
  task automatic settings_held_two();
    settings_default();
    weight_ring       = 0;
    weight_drop       = 0;
    discard_percent   = 0;
    limit_cut_percent = 0;
    event_rate        = 0;
    aw_rate           = 100;
    w_rate            = 100;
    mac_rate          = 100;
    plop_rate         = 100;
    read_rate         = 100;
    verdict_delay     = 16;
    b_latency_min     = 20;
    b_latency_max     = 128;
  endtask

  task automatic do_reset(int length);
    @(negedge clk);
    rst = 1'b1;
    model_reset();
    repeat (length) @(negedge clk);
    rst = 1'b0;
  endtask

  task automatic wait_loads();
    int guard;
    guard = 0;
    while ((load_queue.size() != 0 || load_waiting || load_hold) && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
  endtask

  task automatic ensure_buffers();
    int live;
    live = 0;
    foreach (active[i]) if (buffers[active[i]].loaded && !buffers[active[i]].retired) live++;
    if (live < 3) fill_buffers(ACTIVE_BUFFERS - live);
  endtask

  task automatic fill_buffers(int count);
    for (int i = 0; i < count; i++) new_buffer(1'b0);
    wait_loads();
  endtask

  task automatic drain(string name);
    int guard;
    @(negedge clk);
    generate_on = 0;
    guard = 0;
    while ((mac_queue.size() != 0 || mac_frame >= 0 || records.size() != 0 || expected_events.size() != 0 ||
            ring_order.size() != 0 || busy || load_waiting || load_hold || load_queue.size() != 0) &&
           guard < 400000) begin
      @(negedge clk);
      guard++;
    end
    repeat (20) @(negedge clk);
    if (busy || records.size() != 0 || expected_events.size() != 0 || ring_order.size() != 0) begin
      fail($sformatf(
           "phase %s did not drain (busy %0b records %0d events %0d slots %0d)",
           name,
           busy,
           records.size(),
           expected_events.size(),
           ring_order.size()
           ));
    end
    if (m_pbuf_release_row != pbuf_write_row) begin
      fail($sformatf(
           "phase %s: release row %0d, write row %0d", name, m_pbuf_release_row, pbuf_write_row));
    end
    for (int i = reset_base; i < frames.size(); i++) begin
      if (frames[i].abandoned) continue;
      if (frames[i].written != frames[i].expected && frames[i].write) begin
        fail($sformatf("frame %0d wrote %0d of %0d bytes", i, frames[i].written, frames[i].expected
             ));
      end
      if (!frame_done(i)) fail($sformatf("frame %0d not acknowledged", i));
    end
    $display("INFO tb_cfx_place: phase %s done at cycle %0d, %0d frames so far", name, cycle,
             frames.size());
  endtask

  task automatic run_for(int cycles);
    generate_on = 1;
    repeat (cycles) @(negedge clk);
  endtask

  // The engine's own share runs from the acceptance of the verdict to the
  // last W beat; the rest is the verdict delay of the model.
  task automatic report_latency(int first, string name, bit enforce);
    int worst;
    int worst_own;
    int count;
    longint total;
    worst     = 0;
    worst_own = 0;
    count     = 0;
    total     = 0;
    for (int i = first; i < frames.size(); i++) begin
      int latency;
      int own;
      if (!frames[i].probe || frames[i].expected == 0 || frames[i].abandoned) continue;
      latency = int'(frames[i].last_w_cycle - frames[i].last_cycle);
      own     = int'(frames[i].last_w_cycle - frames[i].verdict_cycle);
      total += latency;
      count++;
      if (latency > worst) worst = latency;
      if (own > worst_own) worst_own = own;
      if (enforce && latency > LATENCY_TARGET) begin
        fail($sformatf(
             "frame %0d of %0d bytes: %0d cycles from last beat to last W beat",
             i,
             frames[i].len,
             latency
             ));
      end
    end
    if (count == 0) begin
      fail("no latency samples");
    end else begin
      $display(
          "INFO tb_cfx_place: cut-through latency, %s, %0d frames: worst %0d, mean %0.1f cycles",
          name, count, worst, real'(total) / real'(count));
      $display("INFO tb_cfx_place:   target %0d; verdict accepted to last W beat: worst %0d cycles",
               LATENCY_TARGET, worst_own);
    end
  endtask

  // The data response of one frame is held for 8,000 cycles while 600 frames
  // with no data bursts follow it, then a second data frame and a
  // SEQ_DELIVERED entry of the first frame's exchange. The entry must wait for
  // the write responses of both data frames.
  task automatic index_span();
    int first;
    int second;
    int guard;
    event_t e;
    settings_default();
    size_mode         = 2;
    weight_hold       = 0;
    weight_ring       = 0;
    weight_drop       = 0;
    discard_percent   = 0;
    limit_cut_percent = 0;
    event_rate        = 0;
    aw_rate           = 100;
    w_rate            = 100;
    mac_rate          = 100;
    plop_rate         = 100;
    read_rate         = 100;
    ensure_buffers();

    // first data frame, its response held
    @(negedge clk);
    generate_frame();
    first = frames.size() - 1;
    if (frames[first].dest != `CFX_DEST_DATA || frames[first].expected == 0)
      fail("first frame of the span test places no data");
    held_frame      = first;
    held_cycles     = 8000;

    // dropped, discarded and ring frames
    weight_cut      = 0;
    weight_hold     = 2;
    weight_ring     = 1;
    weight_drop     = 3;
    discard_percent = 100;
    for (int i = 0; i < 600; i++) generate_frame();
    for (int i = first + 1; i < frames.size(); i++) begin
      if (frames[i].dest == `CFX_DEST_DATA && frames[i].write) fail("data frame among the spacers");
    end

    // second data frame, then the completion
    weight_cut      = 1;
    weight_hold     = 0;
    weight_ring     = 0;
    weight_drop     = 0;
    discard_percent = 0;
    generate_frame();
    second = frames.size() - 1;
    if (frames[second].dest != `CFX_DEST_DATA || frames[second].expected == 0)
      fail("second frame of the span test places no data");
    guard = 0;
    while (verdicts_pushed < frames.size() - reset_base && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    e.esb = frames[first].esb;
    e.data = random_event(e.esb);
    e.data[`CFX_CPL_TYPE] = `CFX_CPL_SEQ_DELIVERED;
    e.tag = verdicts_pushed;
    e.want = -1;
    e.stops = -1;
    expected_events.push_back(e);
    push_record({`CFX_PL_EVENT, {(`CFX_PLOP_W - 2 - 256) {1'b0}}, e.data}, cycle + VERDICT_DELAY);

    // the completion leaves after both responses
    guard = 0;
    while (expected_events.size() != 0 && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    if (expected_events.size() != 0) begin
      fail("completion after the held response never released");
    end else begin
      if (!frame_done(first) || !frame_done(second))
        fail("completion released before the data responses of its sequence");
      if (held_response_cycle == 0 || cycle < held_response_cycle)
        fail($sformatf("completion at cycle %0d, held response at %0d", cycle, held_response_cycle
             ));
    end
    if (held_frames_passed < 512)
      fail($sformatf("only %0d frames passed while the response was held", held_frames_passed));
    $display(
        "INFO tb_cfx_place: %0d frames passed a response held until cycle %0d, completion at cycle %0d",
        held_frames_passed, held_response_cycle, cycle);
    held_frame = -1;
    drain("index span");
  endtask


  // ---- Write errors of two open sequences ------------------------------------
  // Each scenario runs on a fresh exchange. A frame step places data of one
  // SEQ_ID, optionally with failed write responses. An event step follows
  // the verdicts of every earlier frame, as the tracker sends it, and names
  // the write error flag that the interface specification gives its entry.
  localparam logic [7:0] DELIVERED = `CFX_CPL_SEQ_DELIVERED;
  localparam logic [7:0] DISCARDED = `CFX_CPL_SEQ_DISCARDED;
  localparam logic [7:0] ABORTED = `CFX_CPL_ABORTED;
  localparam logic [7:0] CLOSED = `CFX_CPL_COMMAND_DONE;
  localparam logic [7:0] TERMINATED = `CFX_CPL_TERMINATED;

  int scenario_buffer;

  task automatic scenario_start(string name, int esb = -1);
    if (trace) $display("TRACE scenario %s", name);
    // Sixteen pages hold every frame of a scenario at any page size.
    force_esb = esb;
    force_pages = 16;
    new_buffer(1'b0);
    force_pages = -1;
    force_esb = -1;
    scenario_buffer = buffers.size() - 1;
    wait_loads();
    if (!buffers[scenario_buffer].loaded) fail($sformatf("scenario %s: buffer not loaded", name));
  endtask

  task automatic scenario_frame(int seq_id, bit error);
    force_buffer = scenario_buffer;
    force_seq_id = seq_id;
    force_error  = error;
    @(negedge clk);
    generate_frame();
    force_buffer = -1;
    force_seq_id = -1;
    force_error  = 1'b0;
    if (frames[frames.size()-1].expected == 0) fail("scenario frame places no data");
  endtask

  task automatic scenario_event(logic [7:0] kind, int seq_id, int want, int esb = -1);
    event_t e;
    int guard;
    guard = 0;
    while (verdicts_pushed < frames.size() - reset_base && guard < 200000) begin
      @(negedge clk);
      guard++;
    end
    e.esb = (esb >= 0) ? esb : buffers[scenario_buffer].esb;
    e.data = random_event(e.esb);
    e.data[`CFX_CPL_TYPE] = kind;
    if (kind == CLOSED) e.data[`CFX_CPL_CMD_OPCODE] = `CFX_CMD_CLOSE_EXCHANGE;
    e.data[`CFX_CPL_SEQ_ID] = 8'(seq_id);
    e.tag = verdicts_pushed;
    e.want = want;
    e.stops = -1;
    expected_events.push_back(e);
    push_record({`CFX_PL_EVENT, {(`CFX_PLOP_W - 2 - 256) {1'b0}}, e.data}, cycle + VERDICT_DELAY);
  endtask

  task automatic sequence_errors(string timing);
    int a;
    int b;
    int c;
    int d;
    int esb;
    a = 8'h11;
    b = 8'h22;
    c = 8'h33;
    d = 8'h44;

    // a failed write of A, B completes first (Process)
    scenario_start("first sequence fails, second completes first");
    scenario_frame(a, 1'b1);
    scenario_frame(b, 1'b0);
    scenario_frame(b, 1'b0);
    scenario_event(DELIVERED, b, 0);
    scenario_frame(a, 1'b0);
    scenario_event(DELIVERED, a, 1);

    // the failed write of A after B's completion
    scenario_start("first sequence fails between the completions");
    scenario_frame(a, 1'b0);
    scenario_frame(b, 1'b0);
    scenario_event(DELIVERED, b, 0);
    scenario_frame(a, 1'b1);
    scenario_event(DELIVERED, a, 1);

    // the sequence that completes first fails
    scenario_start("second sequence fails and completes first");
    scenario_frame(a, 1'b0);
    scenario_frame(b, 1'b1);
    scenario_frame(a, 1'b0);
    scenario_event(DISCARDED, b, 1);
    scenario_frame(a, 1'b0);
    scenario_event(DELIVERED, a, 0);

    // a SEQ_ID used again after its completion (Discard Sequence)
    scenario_start("SEQ_ID used again");
    scenario_frame(a, 1'b1);
    scenario_frame(b, 1'b0);
    scenario_event(DISCARDED, a, 1);
    scenario_frame(a, 1'b0);
    scenario_event(DELIVERED, b, 0);
    scenario_event(DELIVERED, a, 0);
    scenario_frame(b, 1'b1);
    scenario_event(DELIVERED, b, 1);

    // Discard Exchange: B held until A completes, A failed
    scenario_start("held delivery, earlier sequence fails");
    scenario_frame(a, 1'b1);
    scenario_frame(b, 1'b0);
    scenario_frame(b, 1'b0);
    scenario_frame(a, 1'b0);
    scenario_event(DELIVERED, a, 1);
    scenario_event(DELIVERED, b, 0);

    // Discard Exchange: the held sequence failed
    scenario_start("held delivery, held sequence fails");
    scenario_frame(a, 1'b0);
    scenario_frame(b, 1'b1);
    scenario_frame(a, 1'b0);
    scenario_event(DELIVERED, a, 0);
    scenario_event(DELIVERED, b, 1);

    // Discard Exchange: a loss of A discards A and the held B
    scenario_start("held delivery discarded");
    scenario_frame(b, 1'b1);
    scenario_frame(a, 1'b0);
    scenario_event(DISCARDED, a, 0);
    scenario_event(DISCARDED, b, 1);
    scenario_event(CLOSED, 0, -1);

    // an abort ends the open sequences, then the exchange is closed and its
    // index is used again
    scenario_start("abort with an open sequence");
    scenario_frame(a, 1'b1);
    scenario_frame(b, 1'b0);
    scenario_event(DELIVERED, b, 0);
    scenario_event(ABORTED, 0, 1);
    scenario_event(CLOSED, 0, -1);
    scenario_frame(a, 1'b0);
    scenario_event(DELIVERED, a, 0);

    // the neighbour in the same mark row keeps its own entry
    scenario_start("neighbouring exchange");
    esb = buffers[scenario_buffer].esb ^ 1;
    scenario_frame(a, 1'b1);
    scenario_event(DELIVERED, a, 0, esb);
    scenario_event(DELIVERED, b, 0);
    scenario_event(DELIVERED, a, 1);
    scenario_frame(b, 1'b0);
    scenario_event(DELIVERED, b, 0);

    // a third failed SEQ_ID, which needs a frame dropped after it was cut
    // through, flags every later result until the exchange is emptied
    scenario_start("third failed SEQ_ID");
    scenario_frame(c, 1'b1);
    scenario_frame(a, 1'b1);
    scenario_frame(b, 1'b1);
    scenario_event(DELIVERED, a, 1);
    scenario_event(DELIVERED, b, 1);
    scenario_frame(d, 1'b0);
    scenario_event(DELIVERED, d, 1);
    scenario_event(CLOSED, 0, -1);
    scenario_frame(d, 1'b0);
    scenario_event(DELIVERED, d, 0);

    drain($sformatf("sequence errors, %s responses", timing));
  endtask

  // Hold the completion ring full across a scenario, so its results wait at
  // the head while later bursts of the same row return their responses.
  task automatic ring_hold_release(int cycles);
    repeat (cycles) @(negedge clk);
    ring_hold = 1'b0;
  endtask

  task automatic ring_full_errors(string timing);
    int a;
    int b;
    int c;
    int d;
    int esb;
    a = 8'h01;
    b = 8'h02;
    c = 8'h03;
    d = 8'h04;

    // A good and waiting, B, then C takes A's SEQ_ID and fails
    scenario_start("SEQ_ID used again behind a full ring");
    ring_hold = 1'b1;
    scenario_frame(a, 1'b0);
    scenario_event(DELIVERED, a, 0);
    scenario_frame(b, 1'b0);
    scenario_event(DELIVERED, b, 0);
    scenario_frame(a, 1'b1);
    scenario_event(DELIVERED, a, 1);
    ring_hold_release(1200);

    // three failed sequences in turn, then a good one
    scenario_start("failed results waiting behind a full ring");
    ring_hold = 1'b1;
    scenario_frame(a, 1'b1);
    scenario_event(DELIVERED, a, 1);
    scenario_frame(b, 1'b1);
    scenario_event(DELIVERED, b, 1);
    scenario_frame(c, 1'b1);
    scenario_event(DELIVERED, c, 1);
    scenario_frame(d, 1'b0);
    scenario_event(DELIVERED, d, 0);
    scenario_frame(a, 1'b0);
    scenario_event(DISCARDED, a, 0);
    ring_hold_release(1200);

    // a waiting result of one exchange, then a failed burst of the other
    // exchange of its row and of its own exchange
    scenario_start("shared row behind a full ring");
    esb = buffers[scenario_buffer].esb ^ 1;
    ring_hold = 1'b1;
    scenario_event(DELIVERED, a, 0, esb);
    scenario_frame(b, 1'b1);
    scenario_event(DELIVERED, b, 1);
    scenario_event(DELIVERED, c, 0, esb);
    scenario_frame(c, 1'b1);
    scenario_event(DELIVERED, a, 0, esb);
    scenario_frame(d, 1'b0);
    scenario_event(DELIVERED, c, 1);
    scenario_event(DELIVERED, d, 0);
    ring_hold_release(1200);

    drain($sformatf("full ring errors, %s responses", timing));
  endtask

  // ---- Stops of a frame in its window ----------------------------------------
  // A cut-through frame of a fresh exchange follows an accepted one, and a
  // close, abort or termination of the exchange arrives between its header
  // and end pass: in mid-payload at full rate, or right after the header
  // while the MAC holds the payload until the entry has left. No byte of the
  // frame may be written after the entry, and the entry may not wait for the
  // held payload.
  task automatic stop_window(logic [7:0] kind, bit hold);
    string name;
    int uid;
    int beats;
    string stop_name;
    string timing;
    stop_name = "termination";
    if (kind == ABORTED) stop_name = "abort";
    if (kind == CLOSED) stop_name = "close";
    timing = hold ? "payload held" : "full rate";
    name = {stop_name, ", ", timing};
    // the marks are cleared after reset before any entry leaves
    while (dut.events.state_reg == 2'd0) @(negedge clk);
    scenario_start(name);
    scenario_frame(rnd(256), 1'b0);
    uid             = frames.size();
    beats           = (MAX_PAYLOAD + 31) / 32;
    stop_frame      = uid;
    stop_kind       = kind;
    stop_hold       = hold;
    stop_hold_after = 40;
    stop_beat       = hold ? 0 : beats / 2;
    scenario_frame(frames[uid-1].seq_id, 1'b0);
    drain(name);
    stop_frame = -1;
    if (!frames[uid].stopped) fail($sformatf("%s: frame %0d was not stopped", name, uid));
    if (frames[uid].stop_cycle < 0) fail($sformatf("%s: no entry stopped frame %0d", name, uid));
    if (hold && frames[uid].last_cycle <= frames[uid].stop_cycle)
      fail($sformatf("%s: the entry waited for the held payload", name));
    $display("INFO tb_cfx_place: stop by %s: entry at cycle %0d, %0d bytes of the frame written, last beat at cycle %0d",
             name, frames[uid].stop_cycle, frames[uid].written, frames[uid].last_cycle);
  endtask

  // ---- Cut-through frames behind a held frame --------------------------------
  // Two frames of the maximum size, then a held frame and three cut-through
  // frames, back to back on aligned buffers. The held frame is written only
  // after its last beat, so the cut-through frames behind it meet the latency
  // target only if they are written ahead of it. The frames of a round form
  // one sequence, or the three behind the held frame belong to another
  // exchange.
  task automatic held_buffer(string name, int frames_needed);
    scenario_start(name);
    while (buffers[scenario_buffer].length - buffers[scenario_buffer].next_offset <
           longint'(frames_needed * MAX_PAYLOAD + 512)) begin
      scenario_start(name);
    end
  endtask

  task automatic held_ahead(int round, bit other_exchange);
    int first;
    int seq_id;
    int buffer_a;
    int buffer_b;
    string name;
    name = $sformatf("held ahead %0d", round);
    if (other_exchange) name = {name, ", another exchange behind"};
    held_buffer(name, 7);
    buffer_a = scenario_buffer;
    buffer_b = buffer_a;
    if (other_exchange) begin
      held_buffer(name, 4);
      buffer_b = scenario_buffer;
    end
    seq_id = rnd(256);
    first  = frames.size();
    for (int k = 0; k < 6; k++) begin
      scenario_buffer = (k < 3) ? buffer_a : buffer_b;
      force_hold = (k == 2) ? 1 : 0;
      scenario_frame(seq_id, 1'b0);
    end
    force_hold = -1;
    drain(name);
    for (int k = first; k < first + 6; k++) frames[k].probe = !frames[k].hold;
    report_latency(first, $sformatf("cut-through frames behind a held frame, %s", name), 1'b1);
  endtask

  // ---- Cut-through frames of a held frame's own sequence ---------------------
  // The first frame of a sequence is held and the next three follow it
  // contiguously in a buffer of one 64 KB page, after the given idle cycles.
  // Only the cut-through frames are measured against the latency target.
  int tail_worst;

  task automatic held_tail(int bytes, int lane, int gaps[3], string name);
    int first;
    int buffer;
    int seq_id;
    int worst;
    force_pages = 1;
    force_shift = 16;
    force_first = 0;
    new_buffer(1'b0);
    force_pages = -1;
    force_shift = -1;
    force_first = -1;
    buffer = buffers.size() - 1;
    wait_loads();
    if (!buffers[buffer].loaded) fail($sformatf("%s: buffer not loaded", name));
    buffers[buffer].next_offset = longint'(4096 + lane);
    seq_id = rnd(256);
    first = frames.size();
    for (int k = 0; k < 3; k++) gap_queue.push_back(gaps[k]);
    @(negedge clk);
    force_buffer = buffer;
    force_seq_id = seq_id;
    force_length = bytes;
    for (int k = 0; k < 4; k++) begin
      force_hold = (k == 0) ? 1 : 0;
      generate_frame();
    end
    force_buffer = -1;
    force_seq_id = -1;
    force_length = -1;
    force_hold   = -1;
    drain(name);
    gap_queue.delete();
    worst = 0;
    for (int k = first; k < first + 4; k++) begin
      frames[k].probe = !frames[k].hold;
      if (frames[k].probe && frames[k].last_w_cycle - frames[k].last_cycle > worst)
        worst = int'(frames[k].last_w_cycle - frames[k].last_cycle);
    end
    if (worst > tail_worst) tail_worst = worst;
    if (trace || worst > LATENCY_TARGET)
      report_latency(first, $sformatf("cut-through frames behind a held first frame, %s", name),
                     1'b1);
  endtask

  // ---- Cut-through frames behind two held frames -------------------------------
  // Two held frames in a row, then three short cut-through frames, contiguous
  // in a buffer of one 64 KB page and back to back at the MAC. The second held
  // frame waits for the held slot while the cut-through frames are measured
  // against the latency target.
  task automatic held_two(int held_first, int held_second, int bytes, bit first_discarded = 1'b0);
    int first;
    int buffer;
    int seq_id;
    int lengths[5];
    string name;
    name = $sformatf("held frames of %0d and %0d bytes, cut-through frames of %0d bytes%s",
                     held_first, held_second, bytes, first_discarded ? ", first discarded" : "");
    lengths = '{held_first, held_second, bytes, bytes, bytes};
    force_pages = 1;
    force_shift = 16;
    force_first = 0;
    new_buffer(1'b0);
    force_pages = -1;
    force_shift = -1;
    force_first = -1;
    buffer = buffers.size() - 1;
    wait_loads();
    if (!buffers[buffer].loaded) fail($sformatf("%s: buffer not loaded", name));
    buffers[buffer].next_offset = 64'd4096;
    seq_id = rnd(256);
    first = frames.size();
    @(negedge clk);
    force_buffer = buffer;
    force_seq_id = seq_id;
    for (int k = 0; k < 5; k++) begin
      force_length = lengths[k];
      force_hold   = (k < 2) ? 1 : 0;
      if (first_discarded) force_write = (k == 0) ? 0 : 1;
      generate_frame();
    end
    force_buffer = -1;
    force_seq_id = -1;
    force_length = -1;
    force_hold   = -1;
    force_write  = -1;
    drain(name);
    for (int k = first; k < first + 5; k++) frames[k].probe = !frames[k].hold;
    report_latency(first, $sformatf("cut-through frames behind two held frames, %s", name), 1'b1);
  endtask

  // ---- Held frame hazards ------------------------------------------------------
  // A held frame of one exchange followed at full rate by cut-through frames of
  // another exchange, which are planned and written ahead of it.

  // Write errors on either side, with a result of the held frame's sequence
  // right after its verdict, ahead of the verdicts of the frames behind it.
  // The flags come from the model's marks and from the scenario.
  task automatic held_errors(bit held_fails, int behind);
    int buffer_a;
    int buffer_b;
    int a;
    int b;
    string name;
    name = $sformatf("held frame errors, %0d frames behind", behind);
    name = {name, held_fails ? ", held frame fails" : ", later frames fail"};
    held_buffer(name, 2);
    buffer_a = scenario_buffer;
    held_buffer(name, behind + 1);
    buffer_b = scenario_buffer;
    a = rnd(256);
    b = rnd(256);
    scenario_buffer = buffer_a;
    force_hold = 1;
    after_frame = frames.size();
    after_data = random_event(buffers[buffer_a].esb);
    after_data[`CFX_CPL_TYPE] = DELIVERED;
    after_data[`CFX_CPL_SEQ_ID] = 8'(a);
    after_data[`CFX_CPL_FLAG_WRITE_ERROR] = 1'b0;
    after_want = held_fails;
    scenario_frame(a, held_fails);
    force_hold = 0;
    scenario_buffer = buffer_b;
    for (int k = 0; k < behind; k++) scenario_frame(b, !held_fails);
    force_hold = -1;
    scenario_event(DELIVERED, b, !held_fails, buffers[buffer_b].esb);
    drain(name);
    after_frame = -1;
  endtask

  // A cut-through frame planned ahead of the held frame is stopped by a close,
  // abort or termination of its exchange in mid-payload, and one more
  // cut-through frame of a third exchange follows.
  task automatic held_stop(logic [7:0] kind);
    int buffer_a;
    int buffer_b;
    int buffer_c;
    int uid;
    string name;
    name = $sformatf("stop ahead of a held frame, entry type %h", kind);
    held_buffer(name, 2);
    buffer_a = scenario_buffer;
    held_buffer(name, 2);
    buffer_b = scenario_buffer;
    held_buffer(name, 2);
    buffer_c = scenario_buffer;
    scenario_buffer = buffer_a;
    force_hold = 1;
    scenario_frame(rnd(256), 1'b0);
    force_hold = 0;
    scenario_buffer = buffer_b;
    uid = frames.size();
    stop_frame = uid;
    stop_kind = kind;
    stop_hold = 1'b0;
    stop_beat = (MAX_PAYLOAD + 31) / 64;
    scenario_frame(rnd(256), 1'b0);
    scenario_buffer = buffer_c;
    scenario_frame(rnd(256), 1'b0);
    force_hold = -1;
    drain(name);
    stop_frame = -1;
    if (!frames[uid].stopped) fail($sformatf("%s: frame %0d was not stopped", name, uid));
    if (frames[uid].stop_cycle < 0) fail($sformatf("%s: no entry stopped frame %0d", name, uid));
    if (frames[uid].verdict_cycle >= 0 && frames[uid-1].last_w_cycle >= 0 &&
        frames[uid].stop_cycle > frames[uid-1].last_w_cycle)
      $display("INFO tb_cfx_place: %s: entry after the held frame's last write", name);
    $display("INFO tb_cfx_place: %s: entry at cycle %0d, held frame's last W beat at cycle %0d",
             name, frames[uid].stop_cycle, frames[uid-1].last_w_cycle);
  endtask

  // Cut-through frames at full rate behind a held frame of the maximum size
  // fill the payload buffer, whose rows are released in frame order. The link
  // stalls until the held frame is written, and nothing may wait forever.
  // Frames of 256 bytes fill no more than 64 rows before the planner's count
  // of frames waiting behind the held frame holds them, which is reported.
  int cover_waiting_full;

  always @(posedge clk) if (!rst && dut.plan.waiting_full) cover_waiting_full++;

  task automatic held_full(int behind);
    int buffer_a;
    int buffer_b;
    int first;
    int stalls;
    string name;
    name = $sformatf("buffer full behind a held frame, %0d frames", behind);
    held_buffer(name, 2);
    buffer_a = scenario_buffer;
    held_buffer(name, behind + 1);
    buffer_b = scenario_buffer;
    stalls = mac_stalls;
    cover_waiting_full = 0;
    first = frames.size();
    scenario_buffer = buffer_a;
    force_hold = 1;
    scenario_frame(rnd(256), 1'b0);
    force_hold = 0;
    scenario_buffer = buffer_b;
    for (int k = 0; k < behind; k++) scenario_frame(rnd(256), 1'b0);
    force_hold = -1;
    drain(name);
    if (MAX_PAYLOAD >= 1024 && mac_stalls == stalls)
      fail($sformatf("%s: the payload buffer never filled", name));
    if (MAX_PAYLOAD < 1024)
      $display("INFO tb_cfx_place: %s: count of waiting frames full in %0d cycles", name,
               cover_waiting_full);
    for (int k = first; k < frames.size(); k++) frames[k].probe = !frames[k].hold;
    report_latency(first, name, 1'b0);
    $display("INFO tb_cfx_place: %s: %0d link stalls", name, mac_stalls - stalls);
  endtask

  int phase_first;
  int seed;

  initial begin
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    trace = $test$plusargs("trace");
    rng_state = 64'h853C_49E6_748F_EA9B ^ (longint'(seed) * 64'h9E37_79B9_7F4A_7C15);
    errors = 0;
    cycle = 0;
    last_progress = 0;
    reset_base = 0;
    scatter_cursor = 0;
    mac_frame = -1;
    settings_default();
    cfg_uns_base = (rnd64() & 64'h3FFF_FFFF_FFFF_F000) | 64'h8000_0000_0000_0000;
    rst = 1'b1;
    model_reset();
    repeat (5) @(negedge clk);
    rst = 1'b0;

    // scatter loads, two of them failing
    new_buffer(1'b1);
    fill_buffers(ACTIVE_BUFFERS);
    new_buffer(1'b1);
    wait_loads();

    if ($test$plusargs("index_span")) begin
      index_span();
      if (errors == 0) begin
        $display("PASS tb_cfx_place: index span, %0d cycles, seed %0d", cycle, seed);
      end else begin
        $display("FAIL tb_cfx_place: %0d errors", errors);
      end
      $finish;
    end

    if ($test$plusargs("ring_full_errors")) begin
      settings_default();
      size_mode         = 2;
      weight_ring       = 0;
      weight_drop       = 0;
      discard_percent   = 0;
      limit_cut_percent = 0;
      event_rate        = 0;
      b_latency_min     = 4;
      b_latency_max     = 8;
      ring_full_errors("early");
      b_latency_min = 300;
      b_latency_max = 400;
      ring_full_errors("late");
      b_latency_min = 4;
      b_latency_max = 400;
      aw_rate       = 40;
      w_rate        = 50;
      plop_rate     = 50;
      ring_full_errors("mixed");
      if (errors == 0) begin
        $display("PASS tb_cfx_place: full ring errors, %0d cycles, seed %0d", cycle, seed);
      end else begin
        $display("FAIL tb_cfx_place: %0d errors", errors);
      end
      $finish;
    end

    // error responses to bursts that a discarded cut-through frame sent with
    // every strobe off
    if ($test$plusargs("empty_errors")) begin
      settings_default();
      aw_rate         = 30;
      w_rate          = 60;
      weight_hold     = 5;
      weight_ring     = 5;
      discard_percent = 50;
      b_error_percent = 5;
      empty_errors    = 100;
      event_rate      = 80;
      run_for(100000);
      drain("empty bursts");
      if (cover_empty_errors == 0) fail("no error response to a burst with every strobe off");
      $display(
          "INFO tb_cfx_place: %0d error responses to bursts with every strobe off, %0d flagged events",
          cover_empty_errors, cover_flagged);
      if (errors == 0) begin
        $display("PASS tb_cfx_place: empty bursts, %0d cycles, seed %0d", cycle, seed);
      end else begin
        $display("FAIL tb_cfx_place: %0d errors", errors);
      end
      $finish;
    end

    // Back-to-back cut-through frames whose context reaches planning at every
    // distance from the write of their final row, which includes the cycle in
    // which the closed-frame register does not yet name the frame. Records
    // later than 20 cycles after the header would reach planning after the
    // frame's last beat, later than the context pipeline sends them. Verdicts
    // come 16 cycles after the last beat, as the context pipeline sends them
    // at full rate, so a frame left waiting for its verdict misses the target.
    if ($test$plusargs("rows_race")) begin
      settings_default();
      size_mode         = 5;
      weight_hold       = 0;
      weight_ring       = 0;
      weight_drop       = 0;
      discard_percent   = 0;
      limit_cut_percent = 0;
      event_rate        = 0;
      aw_rate           = 100;
      w_rate            = 100;
      mac_rate          = 100;
      plop_rate         = 100;
      read_rate         = 100;
      b_latency_min     = 2;
      b_latency_max     = 128;
      latency_probe     = 1;
      align_on          = 1;
      align_rotate      = 0;
      verdict_delay     = 16;
      for (int delay = 4; delay <= 20; delay++) begin
        frame_delay = delay;
        phase_first = frames.size();
        run_for(1500);
        drain($sformatf("rows race, frame records %0d cycles after the header", delay));
        report_latency(phase_first, $sformatf("frame records %0d cycles after the header", delay),
                       1'b1);
      end
      if (errors == 0) begin
        $display("PASS tb_cfx_place: rows race, %0d cycles, seed %0d", cycle, seed);
      end else begin
        $display("FAIL tb_cfx_place: %0d errors", errors);
      end
      $finish;
    end

    // held frames with cut-through frames of other exchanges planned ahead
    if ($test$plusargs("held_hazards")) begin
      settings_default();
      size_mode         = 1;
      weight_ring       = 0;
      weight_drop       = 0;
      discard_percent   = 0;
      limit_cut_percent = 0;
      event_rate        = 0;
      aw_rate           = 100;
      w_rate            = 100;
      mac_rate          = 100;
      plop_rate         = 100;
      read_rate         = 100;
      b_latency_min     = 20;
      b_latency_max     = 128;
      while (dut.events.state_reg == 2'd0) @(negedge clk);
      for (int behind = 1; behind <= 3; behind++) begin
        held_errors(1'b1, behind);
        held_errors(1'b0, behind);
      end
      held_stop(CLOSED);
      held_stop(ABORTED);
      held_stop(TERMINATED);
      held_full(320 * 64 / MAX_PAYLOAD + 2);
      // mixed traffic with many held frames, events and write errors
      settings_default();
      weight_cut      = 50;
      weight_hold     = 30;
      weight_ring     = 10;
      weight_drop     = 5;
      event_rate      = 60;
      b_error_percent = 10;
      aw_rate         = 100;
      w_rate          = 100;
      mac_rate        = 100;
      plop_rate       = 100;
      read_rate       = 100;
      run_for(20000);
      drain("held mix at full rate");
      settings_default();
      weight_hold     = 40;
      event_rate      = 60;
      b_error_percent = 10;
      run_for(20000);
      drain("held mix with backpressure");
      if (errors == 0) begin
        $display("PASS tb_cfx_place: held hazards, %0d cycles, seed %0d", cycle, seed);
      end else begin
        $display("FAIL tb_cfx_place: %0d errors", errors);
      end
      $finish;
    end

    if ($test$plusargs("held_tail")) begin
      int sizes[3] = '{1700, 1884, 2000};
      int gaps[3];
      settings_default();
      weight_ring       = 0;
      weight_drop       = 0;
      discard_percent   = 0;
      limit_cut_percent = 0;
      event_rate        = 0;
      aw_rate           = 100;
      w_rate            = 100;
      mac_rate          = 100;
      plop_rate         = 100;
      read_rate         = 100;
      verdict_delay     = 16;
      b_latency_min     = 64;
      b_latency_max     = 64;
      tail_worst        = 0;
      gaps              = '{1, 0, 0};
      held_tail(1884, 4, gaps, "1884 bytes, held frame at lane 4, idle cycles 1 0 0");
      $display("INFO tb_cfx_place: held first frame of 1884 bytes at lane 4: worst %0d cycles",
               tail_worst);
      b_latency_min = 20;
      b_latency_max = 128;
      foreach (sizes[k]) begin
        tail_worst = 0;
        for (int lane = 0; lane < 32; lane += 4) begin
          // every idle count at every frame, in 16 of the 64 patterns
          for (int pattern = 0; pattern < 16; pattern++) begin
            gaps = '{pattern % 4, pattern / 4, (pattern + pattern / 4) % 4};
            held_tail(sizes[k], lane, gaps, $sformatf(
                      "%0d bytes, held frame at lane %0d, idle cycles %0d %0d %0d",
                      sizes[k], lane, gaps[0], gaps[1], gaps[2]));
          end
        end
        $display(
            "INFO tb_cfx_place: held first frame of %0d bytes, 8 lanes, 16 idle patterns: worst %0d cycles",
            sizes[k], tail_worst);
      end
      if (errors == 0) begin
        $display("PASS tb_cfx_place: held tail, %0d cycles, seed %0d", cycle, seed);
      end else begin
        $display("FAIL tb_cfx_place: %0d errors", errors);
      end
      $finish;
    end

    if ($test$plusargs("held_two")) begin
      settings_held_two();
      held_two(1416, 320, 816);
      held_two(1724, 584, 816);
      held_two(2024, 1380, 224);
      held_two(2112, 2112, 64);
      if (errors == 0) begin
        $display("PASS tb_cfx_place: held two, %0d cycles, seed %0d", cycle, seed);
      end else begin
        $display("FAIL tb_cfx_place: %0d errors", errors);
      end
      $finish;
    end

    // Two held frames in a row, the first discarded by its verdict. The second
    // and the cut-through frames behind it must each take their own verdict.
    if ($test$plusargs("verdicts_held_two")) begin
      settings_held_two();
      held_two(1416, 320, 816, 1'b1);
      held_two(1724, 584, 816, 1'b1);
      held_two(2112, 2112, 64, 1'b1);
      if (errors == 0) begin
        $display("PASS tb_cfx_place: held two, first discarded, %0d cycles, seed %0d", cycle, seed);
      end else begin
        $display("FAIL tb_cfx_place: %0d errors", errors);
      end
      $finish;
    end

    if ($test$plusargs("held_ahead")) begin
      settings_default();
      size_mode         = 1;
      weight_ring       = 0;
      weight_drop       = 0;
      discard_percent   = 0;
      limit_cut_percent = 0;
      event_rate        = 0;
      aw_rate           = 100;
      w_rate            = 100;
      mac_rate          = 100;
      plop_rate         = 100;
      read_rate         = 100;
      b_latency_min     = 2;
      b_latency_max     = 128;
      align_on          = 1;
      align_rotate      = 0;
      for (int round = 0; round < 3; round++) held_ahead(round, round == 1);
      if (errors == 0) begin
        $display("PASS tb_cfx_place: held ahead, %0d cycles, seed %0d", cycle, seed);
      end else begin
        $display("FAIL tb_cfx_place: %0d errors", errors);
      end
      $finish;
    end

    if ($test$plusargs("stop_window")) begin
      settings_default();
      size_mode         = 1;
      weight_hold       = 0;
      weight_ring       = 0;
      weight_drop       = 0;
      discard_percent   = 0;
      limit_cut_percent = 0;
      event_rate        = 0;
      aw_rate           = 100;
      w_rate            = 100;
      mac_rate          = 100;
      plop_rate         = 100;
      read_rate         = 100;
      b_latency_min     = 20;
      b_latency_max     = 40;
      for (int hold = 0; hold < 2; hold++) begin
        stop_window(CLOSED, hold[0]);
        stop_window(ABORTED, hold[0]);
        stop_window(TERMINATED, hold[0]);
      end
      if (errors == 0) begin
        $display("PASS tb_cfx_place: stops in the window, %0d cycles, seed %0d", cycle, seed);
      end else begin
        $display("FAIL tb_cfx_place: %0d errors", errors);
      end
      $finish;
    end

    if ($test$plusargs("sequence_errors")) begin
      settings_default();
      size_mode         = 2;
      weight_ring       = 0;
      weight_drop       = 0;
      discard_percent   = 0;
      limit_cut_percent = 0;
      event_rate        = 0;
      b_latency_min     = 4;
      b_latency_max     = 8;
      sequence_errors("early");
      b_latency_min = 300;
      b_latency_max = 400;
      sequence_errors("late");
      b_latency_min = 4;
      b_latency_max = 400;
      aw_rate       = 40;
      w_rate        = 50;
      plop_rate     = 50;
      sequence_errors("mixed");
      if (errors == 0) begin
        $display("PASS tb_cfx_place: sequence errors, %0d cycles, seed %0d", cycle, seed);
      end else begin
        $display("FAIL tb_cfx_place: %0d errors", errors);
      end
      $finish;
    end

    // every host alignment against the payload, short frames at both ends
    settings_default();
    weight_ring = 0;
    weight_drop = 0;
    discard_percent = 0;
    limit_cut_percent = 0;
    size_mode = 3;
    for (int rotate = 0; rotate < 32; rotate++) begin
      align_rotate = rotate;
      ensure_buffers();
      for (int l = 0; l < 4; l++) begin
        align_length = (l == 0) ?
            1 + rnd(31) : (l == 1) ? 33 + rnd(96) : (l == 2) ? 200 + rnd(400) : MAX_PAYLOAD;
        @(negedge clk);
        generate_frame();
        generate_frame();
      end
      for (int i = frames.size() - 8; i < frames.size(); i++) begin
        if (frames[i].dest == `CFX_DEST_DATA) begin
          cover_rotate[int'((buffers[frames[i].buffer].first+frames[i].offset)%32)] = 1'b1;
        end
      end
    end
    drain("alignment");

    // random traffic, moderate backpressure and write errors
    settings_default();
    b_error_percent = 5;
    run_for(30000);
    drain("random");

    // long write responses with short frames fill the 32 bursts in flight
    settings_default();
    size_mode = 2;
    weight_ring = 0;
    weight_drop = 0;
    aw_rate = 100;
    w_rate = 100;
    mac_rate = 100;
    plop_rate = 100;
    read_rate = 100;
    b_latency_min = 300;
    b_latency_max = 400;
    run_for(6000);
    drain("outstanding");
    if (outstanding_max != 32)
      fail($sformatf("at most %0d data bursts were in flight", outstanding_max));

    // cut-through latency with the subordinate always ready: single frames,
    // then back-to-back frames on 32-byte aligned buffers, which the W channel
    // sustains; back-to-back unaligned frames need one more W beat per frame
    // than the link delivers, so they are only reported
    settings_default();
    size_mode = 1;
    weight_hold = 0;
    weight_ring = 0;
    weight_drop = 0;
    discard_percent = 0;
    limit_cut_percent = 0;
    event_rate = 0;
    aw_rate = 100;
    w_rate = 100;
    mac_rate = 100;
    plop_rate = 100;
    read_rate = 100;
    b_latency_min = 10;
    b_latency_max = 20;
    latency_probe = 1;
    frame_gap = 60;
    phase_first = frames.size();
    run_for(6000);
    drain("latency single full size");
    report_latency(phase_first, "single frames of the maximum size", 1'b1);
    size_mode   = 0;
    frame_gap   = 60;
    phase_first = frames.size();
    run_for(6000);
    drain("latency single mixed size");
    report_latency(phase_first, "single frames of mixed size", 1'b1);
    size_mode = 1;
    frame_gap = 0;
    align_on = 1;
    phase_first = frames.size();
    run_for(8000);
    drain("latency aligned");
    discard_percent = 20;
    report_latency(phase_first, "back-to-back aligned frames of the maximum size", 1'b1);
    size_mode   = 0;
    phase_first = frames.size();
    run_for(8000);
    drain("latency aligned mixed");
    report_latency(phase_first, "back-to-back aligned frames of mixed size", 1'b1);
    align_on = 0;
    size_mode = 1;
    discard_percent = 0;
    phase_first = frames.size();
    run_for(3000);
    drain("latency unaligned");
    report_latency(phase_first, "back-to-back unaligned frames of the maximum size", 1'b0);

    // receive rate: back-to-back 128-byte frames on aligned buffers with
    // 128-cycle write responses never stall the link after the start
    settings_default();
    size_mode = 4;
    weight_hold = 10;
    weight_ring = 8;
    weight_drop = 2;
    discard_percent = 5;
    limit_cut_percent = 0;
    event_rate = 50;
    aw_rate = 100;
    w_rate = 100;
    mac_rate = 100;
    plop_rate = 100;
    read_rate = 100;
    b_latency_min = 128;
    b_latency_max = 128;
    align_on = 1;
    run_for(2000);
    mac_stalls  = 0;
    records_max = 0;
    phase_first = frames.size();
    run_for(20000);
    generate_on = 0;
    $display(
        "INFO tb_cfx_place: 128-byte frames at full rate: %0d frames in 20000 cycles, %0d link stalls, %0d records queued at most",
        frames.size() - phase_first, mac_stalls, records_max);
    if (mac_stalls != 0) fail($sformatf("%0d link stalls at 128-byte frames", mac_stalls));
    if (records_max > 16) fail($sformatf("%0d records waited for the engine", records_max));
    drain("rate");

    // heavy backpressure, ring wraps, discards and errors
    settings_default();
    aw_rate = 30;
    w_rate = 40;
    read_rate = 50;
    plop_rate = 50;
    weight_ring = 30;
    discard_percent = 25;
    b_error_percent = 15;
    limit_cut_percent = 30;
    event_rate = 60;
    run_for(30000);
    drain("backpressure");

    // reset in mid-traffic, then traffic again on freshly loaded buffers
    settings_default();
    b_error_percent = 5;
    for (int n = 0; n < 3; n++) begin
      run_for(3000 + rnd(3000));
      generate_on = 0;
      do_reset(3 + rnd(5));
      cover_resets++;
      settings_default();
      b_error_percent = 5;
      fill_buffers(ACTIVE_BUFFERS);
    end
    run_for(15000);
    drain("after reset");

    // coverage
    for (int i = 0; i < 32; i++)
    if (!cover_rotate[i]) fail($sformatf("host alignment %0d not covered", i));
    if (cover_full_bursts == 0 && MAX_PAYLOAD >= 512) fail("no 16-beat burst");
    if (cover_split_4k == 0) fail("no burst cut at a 4 KB boundary");
    if (cover_page_cross == 0) fail("no frame crossing a page");
    if (cover_partial_discard == 0 && MAX_PAYLOAD >= 1024)
      fail("no discarded cut-through frame with bytes written");
    if (cover_flagged == 0) fail("no event flagged with a write error");
    if (cover_other_sequence == 0)
      fail("no result of an exchange with another sequence's write error");
    if (cover_load_errors == 0) fail("no scatter load with a read error");
    if (cover_write_errors == 0) fail("no write error response");
    if (cover_phase0 == 0) fail("no slot written on the second ring pass");
    if (cover_limit_cut == 0) fail("no frame cut by its write limit");
    if (cover_early_events == 0) fail("no event between a frame and its verdict");
    if (cover_stops == 0) fail("no cut-through frame stopped in its window");
    if (cover_free_ranges == 0) fail("no rows returned ahead of the release row");
    for (int i = 0; i < 5; i++)
    if (cover_shift[i] == 0) fail($sformatf("no frame in pages of %0d bytes", 4096 << i));
    $display(
        "INFO tb_cfx_place: %0d frames (%0d cut-through, %0d held, %0d ring), %0d full bursts, %0d cut at 4 KB,",
        frames.size(), cover_cut, cover_hold, cover_ring, cover_full_bursts, cover_split_4k);
    $display(
        "INFO tb_cfx_place: %0d page crossings, %0d partial discards, %0d flagged events, %0d write errors,",
        cover_page_cross, cover_partial_discard, cover_flagged, cover_write_errors);
    $display(
        "INFO tb_cfx_place: %0d descriptor errors, %0d load errors, %0d resets, %0d bursts in flight at most",
        cover_descriptor_errors, cover_load_errors, cover_resets, outstanding_max);
    $display(
        "INFO tb_cfx_place: %0d results beside another sequence's write error, %0d after a mark overflow",
        cover_other_sequence, cover_overflow);
    if (errors == 0) begin
      $display("PASS tb_cfx_place: %0d cycles, seed %0d", cycle, seed);
    end else begin
      $display("FAIL tb_cfx_place: %0d errors", errors);
    end
    $finish;
  end

endmodule

bind cfx_place cfx_place_checker place_checker (
    .clk               (clk),
    .rst               (rst),
    .s_plop_valid      (s_plop_valid),
    .s_plop_ready      (s_plop_ready),
    .s_load_valid      (s_load_valid),
    .s_load_ready      (s_load_ready),
    .m_load_done       (m_load_done),
    .m_load_error      (m_load_error),
    .m_pbuf_rd_valid   (m_pbuf_rd_valid),
    .m_pbuf_rd_ready   (m_pbuf_rd_ready),
    .m_pbuf_rd_row     (m_pbuf_rd_row),
    .pbuf_write_row    (pbuf_write_row),
    .m_pbuf_release_row(m_pbuf_release_row),
    .m_dw_aw_valid     (m_dw_aw_valid),
    .m_dw_aw_ready     (m_dw_aw_ready),
    .m_dw_aw_addr      (m_dw_aw_addr),
    .m_dw_aw_len       (m_dw_aw_len),
    .m_dw_w_valid      (m_dw_w_valid),
    .m_dw_w_ready      (m_dw_w_ready),
    .m_dw_w_data       (m_dw_w_data),
    .m_dw_w_strb       (m_dw_w_strb),
    .m_dw_w_last       (m_dw_w_last),
    .m_dw_b_valid      (m_dw_b_valid),
    .m_dw_b_ready      (m_dw_b_ready),
    .m_rw_aw_valid     (m_rw_aw_valid),
    .m_rw_aw_ready     (m_rw_aw_ready),
    .m_rw_aw_addr      (m_rw_aw_addr),
    .m_rw_aw_len       (m_rw_aw_len),
    .m_rw_w_valid      (m_rw_w_valid),
    .m_rw_w_ready      (m_rw_w_ready),
    .m_rw_w_data       (m_rw_w_data),
    .m_rw_w_strb       (m_rw_w_strb),
    .m_rw_w_last       (m_rw_w_last),
    .m_rw_b_valid      (m_rw_b_valid),
    .m_rw_b_ready      (m_rw_b_ready),
    .m_sr_ar_valid     (m_sr_ar_valid),
    .m_sr_ar_ready     (m_sr_ar_ready),
    .m_sr_ar_addr      (m_sr_ar_addr),
    .m_sr_ar_len       (m_sr_ar_len),
    .m_sr_r_ready      (m_sr_r_ready),
    .m_event_valid     (m_event_valid),
    .m_event_ready     (m_event_ready),
    .m_event_data      (m_event_data),
    .m_uns_filled_valid(m_uns_filled_valid),
    .context_push      (address.s5_valid_reg),
    .context_room      (address.context_in_ready),
    .row_push          (writer.s_pbuf_rd_valid),
    .row_room          (writer.row_in_ready),
    .window_active     (writer.produce),
    .window_low_beat   (writer.beat_low),
    .window_need_low   (writer.need_low_reg),
    .window_popped     (writer.popped_after),
    .next_index        (events.next_index),
    .frames_completed  (events.frames_completed),
    .owner_push        (events.owner_push),
    .owner_frame       (events.s_owner_frame),
    .owner_apply       (events.apply_step),
    .owner_apply_frame (events.lane_frame[events.apply_lane]),
    .event_push        (events.event_write),
    .event_tag         (events.s_event_tag),
    .event_pop         (events.out_accept),
    .slot_pending      (events.slot_pending),
    .slot_frame        (events.slot_frame),
    .plan_write_burst  (plan.m_burst_valid && plan.m_burst_ready && plan.m_burst_write),
    .plan_held_lane    (!plan.m_burst_lane),
    .plan_throttle     (plan.throttle),
    .plan_settle_only  (!plan.cut_valid && !plan.cut_coming && !plan.queued_needs),
    .writer_burst_done (writer.data_w_done || writer.ring_w_done),
    .plan_held_valid   (plan.held_valid),
    .plan_held_index   (plan.held_index),
    .plan_queued_valid (plan.queued_valid_reg),
    .plan_queued_index (plan.queued_index_reg)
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
