// ============================================================================
// cfx_xlookup.v : exchange lookup by RX_ID and by key
// ============================================================================
`include "cfx_defs.vh"

module cfx_xlookup #(
    parameter EXCH_LOG2  = 12,
    parameter LOGIN_LOG2 = 9
) (
    input wire clk,
    input wire rst,

    // ---- Records from the login table --------------------------------------
    input  wire                   s_op_valid,
    output wire                   s_op_ready,
    input  wire [`CFX_RXOP_W-1:0] s_op_data,
    input  wire [ `CFX_LKL_W-1:0] s_op_login,

    // ---- Records to the sequence tracker -----------------------------------
    output wire                   m_op_valid,
    input  wire                   m_op_ready,
    output wire [`CFX_RXOP_W-1:0] m_op_data,
    output wire [ `CFX_LKL_W-1:0] m_op_login,
    output wire [ `CFX_XLU_W-1:0] m_op_lookup,

    // ---- Login liveness ----------------------------------------------------
    input wire [           (1<<LOGIN_LOG2)-1:0] live_valid,
    input wire [(1<<LOGIN_LOG2)*`CFX_GEN_W-1:0] live_gen,

    // ---- Resolution, deletes, frees and end passes from the tracker ---------
    output wire                      s_update_ready,
    input  wire                      s_commit_valid,
    input  wire                      s_commit_keep,
    input  wire                      s_delete_valid,
    input  wire [    `CFX_ESB_W-1:0] s_delete_esb,
    // Set bits above EXCH_LOG2-1 are unused in smaller builds.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`CFX_TAG_SET_W-1:0] s_delete_set,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               3:0] s_delete_way,
    input  wire                      s_delete_in_cam,
    input  wire                      s_free_valid,
    input  wire [    `CFX_ESB_W-1:0] s_free_esb,
    input  wire                      s_end_valid,
    input  wire [              15:0] s_end_frame,
    input  wire                      s_close_ahead,

    // ---- Transmit ends of last sequences listed by the tracker ---------------
    input  wire [`CFX_TX_END_SLOTS-1:0] s_tx_end_valid,
    input  wire [`CFX_TX_END_ESB_W-1:0] s_tx_end_esb,
    // Set bits above EXCH_LOG2-2 are unused in smaller builds.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`CFX_TX_END_SET_W-1:0] s_tx_end_set,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                         meet_ahead,

    output wire init_done,
    output wire busy
);

  // ---- Checker observation points ----------------------------------------
  // Read only by the bound checker: a pass waiting for a resolution, a push
  // onto the output queue when it is full, and buffer overflows.
  /* verilator lint_off UNUSEDSIGNAL */
  wire wait_resolution;
  wire out_ready;
  wire write_buffer_alloc_overflow;
  wire write_buffer_delete_overflow;
  wire esb_stage_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  // ---- Sizes -----------------------------------------------------------------
  localparam SET_W = EXCH_LOG2 - 1;
  localparam SETS = 1 << SET_W;
  localparam WAYS = `CFX_TAG_WAYS;
  localparam CAM_ENTRIES = `CFX_TAG_CAM_ENTRIES;
  localparam PENDING_W = 2;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = $clog2(OUT_DEPTH) + 1;
  localparam OUT_W = `CFX_RXOP_W + `CFX_LKL_W + `CFX_XLU_W;
  localparam WRITE_BUFFER_ENTRIES = 8;
  localparam WRITE_BUFFER_HIGH_WATER = 2;
  localparam WRITE_BUFFER_AGE_LIMIT = 8;
  localparam TX_ENDS = `CFX_TX_END_SLOTS;
  localparam FLIGHT_W = $clog2(OUT_DEPTH);

  // ---- Tag way ---------------------------------------------------------------
  // valid, login slot, login generation, OX_ID and ESB index
  localparam WAY_W = 42;
  localparam ROW_W = WAYS * WAY_W;
  localparam TAG_W = WAY_W - 1;
  localparam WAY_VALID = 41;
  localparam WAY_SLOT_LSB = 32;
  localparam WAY_GEN_LSB = 28;
  localparam WAY_OX_ID_LSB = 12;

  // ---- Initialisation --------------------------------------------------------
  // Every tag row is cleared after reset, one row a cycle.
  reg [SET_W-1:0] init_row_reg;
  reg             init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      init_row_reg  <= {SET_W{1'b0}};
      init_done_reg <= 1'b0;
    end else if (!init_done_reg) begin
      init_row_reg <= init_row_reg + 1'b1;
      if (&init_row_reg) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // ---- Input stage -----------------------------------------------------------
  reg                       input_valid_reg;
  reg  [   `CFX_RXOP_W-1:0] input_op_reg;
  reg  [    `CFX_LKL_W-1:0] input_login_reg;

  // Only RX_ID, OX_ID and the first-sequence flag are read from a record.
  // Smaller builds use only the low bits of the set and the login slot.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    `CFX_HDR_W-1:0] input_header;
  wire [  `CFX_FLAGS_W-1:0] input_flags;
  wire [   `CFX_SLOT_W-1:0] input_slot;
  wire [`CFX_TAG_SET_W-1:0] input_tag_set;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         SET_W-1:0] input_set;
  wire                      input_pass;
  wire                      input_key;
  wire                      input_alloc;
  wire                      issue;
  wire                      accept;

  assign input_header = input_op_reg[`CFX_RXOP_HDR];
  assign input_flags = input_op_reg[`CFX_RXOP_FLAGS];
  assign input_slot = input_login_reg[`CFX_LKL_SLOT];
  assign input_tag_set = input_op_reg[`CFX_RXOP_TAG_SET];
  assign input_set = input_tag_set[SET_W-1:0];

  // Records other than a context or ABTS header pass that its login found
  // leave with no lookup. Only a context first-sequence frame may open.
  assign input_pass  = input_op_reg[`CFX_RXOP_KIND] != `CFX_OP_HEADER ||
      input_op_reg[`CFX_RXOP_CLASS] == `CFX_CLASS_FIRMWARE ||
      input_login_reg[`CFX_LKL_DROP] != `CFX_DROP_NONE;
  assign input_key = !input_pass && input_header[`CFX_HDR_RX_ID] == `CFX_RX_ID_NONE;
  assign input_alloc = input_key && input_op_reg[`CFX_RXOP_CLASS] == `CFX_CLASS_CONTEXT &&
      input_flags[`CFX_FLAG_FIRST_SEQ];

  assign accept = s_op_valid && s_op_ready;

  always @(posedge clk) begin
    if (rst) begin
      input_valid_reg <= 1'b0;
    end else if (accept) begin
      input_valid_reg <= 1'b1;
    end else if (issue) begin
      input_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      input_op_reg    <= s_op_data;
      input_login_reg <= s_op_login;
    end
  end

  // ---- Liveness of the frame's slot ------------------------------------------
  wire                  input_live_valid;
  wire [`CFX_GEN_W-1:0] input_live_gen;

  assign input_live_valid = live_valid[input_slot[LOGIN_LOG2-1:0]];
  assign input_live_gen   = live_gen[input_slot[LOGIN_LOG2-1:0]*`CFX_GEN_W+:`CFX_GEN_W];

  // ---- Provisional opens -----------------------------------------------------
  // Opens and replaces wait here, oldest first, until the tracker keeps or
  // abandons them.
  wire               pending_push;
  wire [  SET_W-1:0] pending_push_set;
  wire [        3:0] pending_push_place;
  wire               pending_push_in_cam;
  wire [  TAG_W-1:0] pending_push_tag;
  wire               pending_head_valid;
  wire               commit;
  wire [  SET_W-1:0] head_set;
  wire [        3:0] head_place;
  wire               head_in_cam;
  wire [  TAG_W-1:0] head_tag;
  wire [PENDING_W:0] pending_count;
  wire               pending_full;
  wire               pending_set_match;

  assign commit = s_commit_valid && s_update_ready && pending_head_valid;

  cfx_xlookup_pending #(
      .SET_W       (SET_W),
      .TAG_W       (TAG_W),
      .ENTRIES_LOG2(PENDING_W)
  ) pending (
      .clk        (clk),
      .rst        (rst),
      .push_valid (pending_push),
      .push_set   (pending_push_set),
      .push_place (pending_push_place),
      .push_in_cam(pending_push_in_cam),
      .push_tag   (pending_push_tag),
      .resolve    (commit),
      .head_valid (pending_head_valid),
      .head_set   (head_set),
      .head_place (head_place),
      .head_in_cam(head_in_cam),
      .head_tag   (head_tag),
      .query_set  (input_set),
      .query_match(pending_set_match),
      .count      (pending_count),
      .full       (pending_full)
  );

  // ---- Free list and CAM wiring ----------------------------------------------
  wire                  esb_room;
  wire                  esb_ready_valid;
  wire [`CFX_ESB_W-1:0] esb_ready;
  wire                  esb_take;
  wire [   EXCH_LOG2:0] esb_free_count;
  wire                  free_busy;
  wire                  cam_reserved_any;

  // ---- Delete watch ----------------------------------------------------------
  // Key header passes of a set wait while a frame that deletes one of its
  // tags has not had its end pass reported by the tracker.
  wire                  input_deleter;
  wire                  watch_full;
  wire                  watch_push;
  wire                  watch_set_match;
  wire                  watch_busy;

  // Context frames ending the last sequence, and ABTS frames
  assign input_deleter = !input_pass &&
      ((input_op_reg[`CFX_RXOP_CLASS] == `CFX_CLASS_CONTEXT &&
        input_flags[`CFX_FLAG_END_SEQ] && input_flags[`CFX_FLAG_LAST_SEQ]) ||
       input_op_reg[`CFX_RXOP_CLASS] == `CFX_CLASS_ABTS);
  assign watch_push = issue && input_deleter;

  cfx_xlookup_watch #(
      .SET_W(SET_W)
  ) watch (
      .clk       (clk),
      .rst       (rst),
      .push_valid(watch_push),
      .pass_set  (input_set),
      .pass_frame(input_op_reg[`CFX_RXOP_FRAME]),
      .set_match (watch_set_match),
      .full      (watch_full),
      .end_valid (s_end_valid && s_update_ready),
      .end_frame (s_end_frame),
      .busy      (watch_busy)
  );

  // ---- Transmit ends ahead ---------------------------------------------------
  // A header pass can meet a listed transmit end when it looks up the end's
  // tag set by key or names the end's ESB index by RX_ID. Only the low bits
  // are compared, which can only hold a pass that needed no wait.
  wire [         15:0] input_rx_id;
  wire                 input_by_key;
  wire [EXCH_LOG2-1:0] input_index;
  wire                 input_meets_end;

  function automatic meets_end;
    input by_key;
    input [SET_W-1:0] set;
    input [EXCH_LOG2-1:0] index;
    integer slot;
    begin
      meets_end = 1'b0;
      for (slot = 0; slot < TX_ENDS; slot = slot + 1) begin
        if (s_tx_end_valid[slot] &&
            (by_key ? set == s_tx_end_set[slot*`CFX_TAG_SET_W+:SET_W] :
                      index == s_tx_end_esb[slot*`CFX_ESB_W+:EXCH_LOG2]))
          meets_end = 1'b1;
      end
    end
  endfunction

  assign input_rx_id = input_header[`CFX_HDR_RX_ID];
  assign input_by_key = input_rx_id == `CFX_RX_ID_NONE;
  assign input_index = input_rx_id[EXCH_LOG2-1:0];
  assign input_meets_end = meets_end(input_by_key, input_set, input_index);

  // ---- Issue -----------------------------------------------------------------
  // A header pass waits while its set has an unresolved open, so it sees the
  // outcome of that open. A key header pass also waits while a close or abort
  // command is offered to the tracker or has not left its write stage, since
  // the command came first and may delete the tag the pass would find. An
  // allocating pass also waits for any unresolved CAM entry or last ESB
  // index, because the lowest free entry and the refusal depend on them. The
  // opening frame's end pass is always ahead of the waiting pass, so the
  // tracker can resolve it.
  //
  // A header pass that can meet a transmit end listed by the tracker waits
  // until the end has left the tracker's write stage with its delete. The
  // tracker holds a listed end until no pass issued here before the listing
  // and able to meet it is still on its way (meet_ahead), so such a frame is
  // looked up and handled in the pipeline on the same side of the end.
  reg                    compare_valid_reg;
  reg                    compare_key_reg;
  reg                    compare_alloc_reg;
  reg  [      SET_W-1:0] compare_set_reg;
  reg                    decide_valid_reg;
  reg                    decide_key_reg;
  reg                    decide_alloc_reg;
  reg  [      SET_W-1:0] decide_set_reg;

  wire [OUT_COUNT_W-1:0] out_count;
  wire [  OUT_COUNT_W:0] in_flight;
  wire                   out_space;
  wire                   set_in_flight;
  wire                   alloc_in_flight;
  wire                   esb_known;
  wire                   alloc_wait;
  wire                   drain_priority;
  wire                   input_header_pass;

  assign input_header_pass = input_op_reg[`CFX_RXOP_KIND] == `CFX_OP_HEADER;

  assign in_flight = {1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, compare_valid_reg} +
      {{OUT_COUNT_W{1'b0}}, decide_valid_reg};
  assign out_space = in_flight < OUT_DEPTH;

  assign set_in_flight = (compare_valid_reg && compare_alloc_reg && compare_set_reg == input_set) ||
      (decide_valid_reg && decide_alloc_reg && decide_set_reg == input_set);
  assign alloc_in_flight = (compare_valid_reg && compare_alloc_reg) || (decide_valid_reg && decide_alloc_reg);
  assign esb_known = esb_ready_valid || (esb_free_count == 0 && pending_count == 0);
  assign alloc_wait = alloc_in_flight || cam_reserved_any || pending_full || !esb_known;

  assign issue = input_valid_reg && init_done_reg && out_space &&
      !(input_deleter && watch_full) && !(input_header_pass && input_meets_end) &&
      (!input_key || (!drain_priority && !pending_set_match && !set_in_flight &&
                   !watch_set_match && !s_close_ahead && !(input_alloc && alloc_wait)));

  assign wait_resolution = input_valid_reg && input_key && (pending_set_match ||
      (input_alloc && (cam_reserved_any || pending_full ||
                    (esb_free_count == 0 && pending_count != 0))));

  assign s_op_ready = init_done_reg && (!input_valid_reg || issue);

  // ---- Tag RAM port ----------------------------------------------------------
  // Initialisation, then lookups, then the write buffer. The buffer raises
  // drain_priority to hold lookups back when it must have the port.
  wire             lookup_read;
  wire             drain_valid;
  wire             drain_write;
  wire [SET_W-1:0] drain_set;
  wire [ROW_W-1:0] drain_row;
  wire             drain_grant;
  wire             tag_ram_en;
  wire             tag_ram_we;
  wire [SET_W-1:0] tag_ram_addr;
  wire [ROW_W-1:0] tag_ram_wdata;
  wire [ROW_W-1:0] tag_ram_rdata;

  assign lookup_read   = issue && input_key;
  assign drain_grant   = init_done_reg && !lookup_read && drain_valid;
  assign tag_ram_en    = !init_done_reg || lookup_read || drain_grant;
  assign tag_ram_we    = !init_done_reg || (drain_grant && drain_write);
  assign tag_ram_addr  = !init_done_reg ? init_row_reg : lookup_read ? input_set : drain_set;
  assign tag_ram_wdata = init_done_reg ? drain_row : {ROW_W{1'b0}};

  cfx_ram_sp #(
      .DEPTH(SETS),
      .WIDTH(ROW_W)
  ) tag_ram (
      .clk  (clk),
      .en   (tag_ram_en),
      .we   (tag_ram_we),
      .addr (tag_ram_addr),
      .wdata(tag_ram_wdata),
      .rdata(tag_ram_rdata)
  );

  // ---- Write buffer ----------------------------------------------------------
  wire                            write_buffer_room;
  wire                            write_buffer_insert;
  wire                            write_buffer_delete;
  wire [WRITE_BUFFER_ENTRIES-1:0] query_match;
  wire [               ROW_W-1:0] overlay_row;
  wire                            write_buffer_busy;
  reg  [WRITE_BUFFER_ENTRIES-1:0] compare_select_reg;

  assign write_buffer_insert = commit && s_commit_keep && !head_in_cam;
  assign write_buffer_delete = s_update_ready && s_delete_valid && !s_delete_in_cam;

  cfx_xlookup_wbuf #(
      .SET_W     (SET_W),
      .ENTRIES   (WRITE_BUFFER_ENTRIES),
      .HIGH_WATER(WRITE_BUFFER_HIGH_WATER),
      .AGE_LIMIT (WRITE_BUFFER_AGE_LIMIT)
  ) write_buffer (
      .clk           (clk),
      .rst           (rst),
      .insert_valid  (write_buffer_insert),
      .insert_set    (head_set),
      .insert_way    (head_place[1:0]),
      .insert_tag    ({1'b1, head_tag}),
      .delete_valid  (write_buffer_delete),
      .delete_set    (s_delete_set[SET_W-1:0]),
      .delete_way    (s_delete_way[1:0]),
      .delete_esb    (s_delete_esb),
      .query_set     (input_set),
      .query_match   (query_match),
      .overlay_select(compare_select_reg),
      .row_rdata     (tag_ram_rdata),
      .overlay_row   (overlay_row),
      .drain_valid   (drain_valid),
      .drain_write   (drain_write),
      .drain_set     (drain_set),
      .drain_row     (drain_row),
      .drain_grant   (drain_grant),
      .drain_priority(drain_priority),
      .room          (write_buffer_room),
      .alloc_overflow(write_buffer_alloc_overflow),
      .cond_overflow (write_buffer_delete_overflow),
      .busy          (write_buffer_busy)
  );

  // ---- Compare stage ---------------------------------------------------------
  reg [`CFX_RXOP_W-1:0] compare_op_reg;
  reg [ `CFX_LKL_W-1:0] compare_login_reg;
  reg                   compare_pass_reg;
  reg                   compare_live_valid_reg;
  reg [ `CFX_GEN_W-1:0] compare_live_gen_reg;
  reg                   compare_esb_available_reg;

  always @(posedge clk) begin
    if (rst) begin
      compare_valid_reg <= 1'b0;
    end else begin
      compare_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      compare_op_reg            <= input_op_reg;
      compare_login_reg         <= input_login_reg;
      compare_pass_reg          <= input_pass;
      compare_key_reg           <= input_key;
      compare_alloc_reg         <= input_alloc;
      compare_set_reg           <= input_set;
      compare_select_reg        <= query_match;
      compare_live_valid_reg    <= input_live_valid;
      compare_live_gen_reg      <= input_live_gen;
      compare_esb_available_reg <= esb_ready_valid;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire [ `CFX_HDR_W-1:0] compare_header;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`CFX_SLOT_W-1:0] compare_slot;
  wire [           15:0] compare_ox_id;
  wire [CAM_ENTRIES-1:0] cam_hit;
  wire [ `CFX_GEN_W-1:0] cam_hit_gen;
  wire [ `CFX_ESB_W-1:0] cam_hit_esb;
  wire [CAM_ENTRIES-1:0] cam_free;
  wire [       WAYS-1:0] way_hit;
  wire [       WAYS-1:0] way_free;
  wire [ `CFX_GEN_W-1:0] hit_gen;
  wire [ `CFX_ESB_W-1:0] hit_esb;
  wire [            3:0] hit_place;

  assign compare_header = compare_op_reg[`CFX_RXOP_HDR];
  assign compare_slot   = compare_login_reg[`CFX_LKL_SLOT];
  assign compare_ox_id  = compare_header[`CFX_HDR_OX_ID];

  cfx_xlookup_compare #(
      .WAYS         (WAYS),
      .CAM_ENTRIES  (CAM_ENTRIES),
      .WAY_W        (WAY_W),
      .WAY_VALID    (WAY_VALID),
      .WAY_SLOT_LSB (WAY_SLOT_LSB),
      .WAY_GEN_LSB  (WAY_GEN_LSB),
      .WAY_OX_ID_LSB(WAY_OX_ID_LSB)
  ) compare (
      .row        (overlay_row),
      .key_slot   (compare_slot),
      .key_ox_id  (compare_ox_id),
      .cam_hit    (cam_hit),
      .cam_hit_gen(cam_hit_gen),
      .cam_hit_esb(cam_hit_esb),
      .way_hit    (way_hit),
      .way_free   (way_free),
      .hit_gen    (hit_gen),
      .hit_esb    (hit_esb),
      .hit_place  (hit_place)
  );

  // ---- Decide stage ----------------------------------------------------------
  reg [`CFX_RXOP_W-1:0] decide_op_reg;
  reg [ `CFX_LKL_W-1:0] decide_login_reg;
  reg                   decide_pass_reg;
  reg                   decide_hit_reg;
  reg                   decide_hit_in_cam_reg;
  reg [            3:0] decide_hit_place_reg;
  reg [ `CFX_ESB_W-1:0] decide_hit_esb_reg;
  reg                   decide_stale_reg;
  reg [       WAYS-1:0] decide_way_free_reg;
  reg [CAM_ENTRIES-1:0] decide_cam_free_reg;
  reg                   decide_esb_available_reg;

  always @(posedge clk) begin
    if (rst) begin
      decide_valid_reg <= 1'b0;
    end else begin
      decide_valid_reg <= compare_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (compare_valid_reg) begin
      decide_op_reg            <= compare_op_reg;
      decide_login_reg         <= compare_login_reg;
      decide_pass_reg          <= compare_pass_reg;
      decide_key_reg           <= compare_key_reg;
      decide_alloc_reg         <= compare_alloc_reg;
      decide_set_reg           <= compare_set_reg;
      decide_hit_reg           <= (|way_hit) || (|cam_hit);
      decide_hit_in_cam_reg    <= |cam_hit;
      decide_hit_place_reg     <= hit_place;
      decide_hit_esb_reg       <= hit_esb;
      decide_stale_reg         <= !compare_live_valid_reg || hit_gen != compare_live_gen_reg;
      decide_way_free_reg      <= way_free;
      decide_cam_free_reg      <= cam_free;
      decide_esb_available_reg <= compare_esb_available_reg;
    end
  end

  // Only RX_ID and OX_ID are read from the header.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CFX_HDR_W-1:0] decide_header;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`CFX_XLU_W-1:0] lookup;
  wire                  allocate;
  wire                  allocate_in_cam;
  wire [           3:0] allocate_place;

  assign decide_header = decide_op_reg[`CFX_RXOP_HDR];

  cfx_xlookup_decide #(
      .EXCH_LOG2  (EXCH_LOG2),
      .WAYS       (WAYS),
      .CAM_ENTRIES(CAM_ENTRIES)
  ) decide (
      .pass           (decide_pass_reg),
      .key            (decide_key_reg),
      .alloc          (decide_alloc_reg),
      .login_drop     (decide_login_reg[`CFX_LKL_DROP]),
      .rx_id          (decide_header[`CFX_HDR_RX_ID]),
      .set            (decide_set_reg),
      .hit            (decide_hit_reg),
      .hit_in_cam     (decide_hit_in_cam_reg),
      .hit_place      (decide_hit_place_reg),
      .hit_esb        (decide_hit_esb_reg),
      .stale          (decide_stale_reg),
      .way_free       (decide_way_free_reg),
      .cam_free       (decide_cam_free_reg),
      .esb_available  (decide_esb_available_reg),
      .esb_ready      (esb_ready),
      .lookup         (lookup),
      .allocate       (allocate),
      .allocate_in_cam(allocate_in_cam),
      .allocate_place (allocate_place)
  );

  assign esb_take = decide_valid_reg && allocate;
  assign pending_push = esb_take;
  assign pending_push_set = decide_set_reg;
  assign pending_push_place = allocate_place;
  assign pending_push_in_cam = allocate_in_cam;
  assign pending_push_tag = {
    decide_login_reg[`CFX_LKL_SLOT],
    decide_login_reg[`CFX_LKL_GEN],
    decide_header[`CFX_HDR_OX_ID],
    esb_ready
  };

  // ---- Output queue ----------------------------------------------------------
  // Records issue only while the queue can hold every record in flight, so
  // the compare and decide stages never stall.
  wire [OUT_W-1:0] out_data;

  cfx_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W)
  ) out_queue (
      .clk    (clk),
      .rst    (rst),
      .s_valid(decide_valid_reg),
      .s_ready(out_ready),
      .s_data ({decide_op_reg, decide_login_reg, lookup}),
      .m_valid(m_op_valid),
      .m_ready(m_op_ready),
      .m_data (out_data),
      .count  (out_count)
  );

  assign m_op_data   = out_data[OUT_W-1-:`CFX_RXOP_W];
  assign m_op_login  = out_data[`CFX_XLU_W+:`CFX_LKL_W];
  assign m_op_lookup = out_data[`CFX_XLU_W-1:0];

  // ---- Header passes in flight ------------------------------------------------
  // One row per record issued here and not yet taken by the tracker, in issue
  // order, at most OUT_DEPTH. The report is registered, so it lags by a cycle.
  // That is safe because a pass that can meet a listed end no longer issues,
  // and the tracker does not read the report in the cycle after a listing.
  reg     [           FLIGHT_W-1:0] flight_write_reg;
  reg     [           FLIGHT_W-1:0] flight_read_reg;
  reg     [          OUT_DEPTH-1:0] flight_header_reg;
  reg     [          OUT_DEPTH-1:0] flight_key_reg;
  reg     [    OUT_DEPTH*SET_W-1:0] flight_set_reg;
  reg     [OUT_DEPTH*EXCH_LOG2-1:0] flight_index_reg;
  reg                               meet_ahead_reg;
  wire                              record_out;
  reg                               flight_meets;
  integer                           row;

  assign record_out = m_op_valid && m_op_ready;

  always @(*) begin
    flight_meets = 1'b0;
    for (row = 0; row < OUT_DEPTH; row = row + 1) begin
      if (flight_header_reg[row] && meets_end(
              flight_key_reg[row],
              flight_set_reg[row*SET_W+:SET_W],
              flight_index_reg[row*EXCH_LOG2+:EXCH_LOG2]
          ))
        flight_meets = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      flight_write_reg  <= {FLIGHT_W{1'b0}};
      flight_read_reg   <= {FLIGHT_W{1'b0}};
      flight_header_reg <= {OUT_DEPTH{1'b0}};
      meet_ahead_reg    <= 1'b0;
    end else begin
      if (record_out) begin
        flight_read_reg                    <= flight_read_reg + 1'b1;
        flight_header_reg[flight_read_reg] <= 1'b0;
      end
      if (issue) begin
        flight_write_reg                    <= flight_write_reg + 1'b1;
        flight_header_reg[flight_write_reg] <= input_header_pass;
      end
      meet_ahead_reg <= flight_meets;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      flight_key_reg[flight_write_reg]                        <= input_by_key;
      flight_set_reg[flight_write_reg*SET_W+:SET_W]           <= input_set;
      flight_index_reg[flight_write_reg*EXCH_LOG2+:EXCH_LOG2] <= input_index;
    end
  end

  assign meet_ahead = meet_ahead_reg;

  // ---- CAM -------------------------------------------------------------------
  cfx_xlookup_cam #(
      .ENTRIES(CAM_ENTRIES)
  ) cam (
      .clk          (clk),
      .rst          (rst),
      .key_slot     (compare_slot),
      .key_ox_id    (compare_ox_id),
      .hit          (cam_hit),
      .hit_gen      (cam_hit_gen),
      .hit_esb      (cam_hit_esb),
      .free         (cam_free),
      .reserved_any (cam_reserved_any),
      .reserve_valid(esb_take && allocate_in_cam),
      .reserve_entry(allocate_place),
      .commit_valid (commit && head_in_cam),
      .commit_keep  (s_commit_keep),
      .commit_entry (head_place),
      .commit_slot  (head_tag[WAY_SLOT_LSB+:`CFX_SLOT_W]),
      .commit_gen   (head_tag[WAY_GEN_LSB+:`CFX_GEN_W]),
      .commit_ox_id (head_tag[WAY_OX_ID_LSB+:16]),
      .commit_esb   (head_tag[`CFX_ESB_W-1:0]),
      .delete_valid (s_update_ready && s_delete_valid && s_delete_in_cam),
      .delete_entry (s_delete_way),
      .delete_esb   (s_delete_esb)
  );

  // ---- ESB free list ---------------------------------------------------------
  cfx_xlookup_free #(
      .EXCH_LOG2(EXCH_LOG2)
  ) free_list (
      .clk           (clk),
      .rst           (rst),
      .free_valid    (s_update_ready && s_free_valid),
      .free_esb      (s_free_esb),
      .return_valid  (commit && !s_commit_keep),
      .return_esb    (head_tag[`CFX_ESB_W-1:0]),
      .room          (esb_room),
      .ready_valid   (esb_ready_valid),
      .ready_esb     (esb_ready),
      .take          (esb_take),
      .free_count    (esb_free_count),
      .stage_overflow(esb_stage_overflow),
      .busy          (free_busy)
  );

  // ---- Update flow control --------------------------------------------------
  // Commits, deletes, frees and end passes are taken together, only after
  // initialisation and while the write buffer and the free list staging can
  // hold the most that one cycle brings. The ready stalls the tracker's write
  // stage, so it is kept to an AND of three registers.
  assign s_update_ready = init_done_reg && write_buffer_room && esb_room;

  assign busy = !init_done_reg || input_valid_reg || compare_valid_reg || decide_valid_reg ||
      out_count != 0 || write_buffer_busy || free_busy || watch_busy;

endmodule
