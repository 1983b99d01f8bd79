// ============================================================================
// xlookup_env.svh : exchange lookup reference model and tracker role
// ============================================================================
// Included inside tb_cfx_xlookup. The model is written from the interface
// specification: tag table sets and CAM, ESB index ownership and login
// liveness, with the results of the exchange lookup table.

// ---- Types ---------------------------------------------------------------------
typedef struct packed {
  bit        valid;
  bit [8:0]  slot;
  bit [3:0]  gen;
  bit [15:0] ox_id;
  bit [11:0] esb;
} tag_t;

typedef struct {
  tag_t     row[WAYS];
  bit       row_reserved[WAYS];
  tag_t     cam[CAM_ENTRIES];
  bit       cam_reserved[CAM_ENTRIES];
  bit       live_valid;
  bit [3:0] live_gen;
  int       free_count;
} view_t;

typedef struct {
  bit [2:0]  result;
  bit [3:0]  drop;
  bit        no_esb;
  bit [11:0] esb;
  bit [11:0] old_esb;
  bit        in_cam;
  bit [3:0]  place;
  bit [10:0] set;
  bit        new_esb;
} expect_t;

typedef enum int {
  ESB_FREE,
  ESB_PROVISIONAL,
  ESB_ACTIVE,
  ESB_GONE
} esb_state_t;

typedef enum int {
  UNDO_WAY,
  UNDO_CAM,
  UNDO_LIVE,
  UNDO_FREE
} undo_kind_t;

// One reversible update, for the results of header passes that were in the
// unit while it happened.
typedef struct {
  int         cycle;
  undo_kind_t kind;
  int         set;
  int         place;
  tag_t       old_tag;
  tag_t       new_tag;
  int         slot;
  bit         old_valid;
  bit         new_valid;
  bit [3:0]   old_gen;
  bit [3:0]   new_gen;
} undo_t;

typedef struct {
  bit [`CFX_RXOP_W-1:0] op;
  bit [`CFX_LKL_W-1:0]  login;
  int                   accept_cycle;
} sent_t;

typedef struct {
  bit [11:0] esb;
  int        set;
  int        place;
  bit        in_cam;
  tag_t      tag;
  bit [15:0] frame;
  bit        end_seen;
  int        age;
  int        delay;
} pending_t;

// End pass out of the unit, to be reported back from the due cycle on
typedef struct {
  bit [15:0] frame;
  int        due;
} end_report_t;

// ---- Model state -------------------------------------------------------------
tag_t way_tag[SETS][WAYS];
bit way_reserved[SETS][WAYS];
tag_t cam_tag[CAM_ENTRIES];
bit cam_reserved[CAM_ENTRIES];
bit model_live_valid[LOGINS];
bit [3:0] model_live_gen[LOGINS];
esb_state_t esb_state[EXCHANGES];
int esb_set[EXCHANGES];
int esb_place[EXCHANGES];
bit esb_in_cam[EXCHANGES];
int in_use_count;
int key_esb[bit [24:0]];
int active_list[$];
int gone_list[$];
undo_t undo_log[$];
sent_t in_flight[$];
pending_t tracker_pending[$];
end_report_t end_reports[$];
int end_hold_frame = -1;
bit [`CFX_XLU_W-1:0] header_result[int];
int header_emit_cycle[int];
int end_emit_cycle[int];
int commit_cycle_of_frame[int];

// ---- Statistics --------------------------------------------------------------
int result_count[8];
int refused_table;
int refused_esb;
int replace_in_cam;
int open_in_cam;
int undo_matches;
int commits_keep;
int commits_abandon;
int deletes_done;
int deletes_stale;
int frees_done;
int live_changes;
int records_checked;
int errors;

function automatic void fail(string message);
  errors++;
  $display("FAIL tb_cfx_xlookup: cycle %0d: %s", cycle, message);
endfunction

// ---- Keys --------------------------------------------------------------------
// Set of a key: XOR fold of {S_ID, OX_ID} in chunks of EXCH_LOG2-1 bits.
function automatic int tag_set_of(bit [23:0] s_id, bit [15:0] ox_id);
  bit [39:0] key;
  int        chunk;
  int        set;
  key   = {s_id, ox_id};
  chunk = EXCH_LOG2 - 1;
  set   = 0;
  for (int lsb = 0; lsb < 40; lsb += chunk) begin
    set ^= int'((key >> lsb) & ((40'd1 << chunk) - 1));
  end
  return set;
endfunction

// An OX_ID that puts the key of this S_ID into the given set
function automatic bit [15:0] ox_id_for_set(bit [23:0] s_id, int set);
  bit [15:0] ox_id;
  int        chunk;
  chunk = EXCH_LOG2 - 1;
  do begin
    ox_id = 16'($urandom());
    ox_id = ox_id & ~16'((1 << chunk) - 1);
    ox_id = ox_id | 16'(tag_set_of(s_id, ox_id) ^ set);
  end while (ox_id == `CFX_OX_ID_NONE);
  return ox_id;
endfunction

function automatic bit [24:0] key_of(bit [8:0] slot, bit [15:0] ox_id);
  return {slot, ox_id};
endfunction

// ---- Model reset -------------------------------------------------------------
function automatic void model_reset();
  foreach (way_tag[s, w]) begin
    way_tag[s][w]      = '0;
    way_reserved[s][w] = 1'b0;
  end
  foreach (cam_tag[e]) begin
    cam_tag[e]      = '0;
    cam_reserved[e] = 1'b0;
  end
  foreach (esb_state[i]) esb_state[i] = ESB_FREE;
  in_use_count = 0;
  key_esb.delete();
  active_list.delete();
  gone_list.delete();
  undo_log.delete();
  in_flight.delete();
  tracker_pending.delete();
  end_reports.delete();
endfunction

function automatic void list_remove(ref int list[$], input int value);
  foreach (list[i]) begin
    if (list[i] == value) begin
      list.delete(i);
      return;
    end
  end
endfunction

// ---- Views -------------------------------------------------------------------
function automatic view_t view_of(int set, int slot);
  view_t view;
  for (int w = 0; w < WAYS; w++) begin
    view.row[w]          = way_tag[set][w];
    view.row_reserved[w] = way_reserved[set][w];
  end
  for (int e = 0; e < CAM_ENTRIES; e++) begin
    view.cam[e]          = cam_tag[e];
    view.cam_reserved[e] = cam_reserved[e];
  end
  view.live_valid = model_live_valid[slot];
  view.live_gen   = model_live_gen[slot];
  view.free_count = EXCHANGES - in_use_count;
  return view;
endfunction

// Undo one update on a view, unless a later update has changed the same place.
function automatic void undo_on_view(ref view_t view, input undo_t undo, input int set,
                                     input int slot);
  case (undo.kind)
    UNDO_WAY: begin
      if (undo.set == set && view.row[undo.place] == undo.new_tag) begin
        view.row[undo.place] = undo.old_tag;
      end
    end
    UNDO_CAM: begin
      if (view.cam[undo.place] == undo.new_tag) begin
        view.cam[undo.place] = undo.old_tag;
      end
    end
    UNDO_LIVE: begin
      if (undo.slot == slot && view.live_valid == undo.new_valid && view.live_gen == undo.new_gen) begin
        view.live_valid = undo.old_valid;
        view.live_gen   = undo.old_gen;
      end
    end
    default: view.free_count--;
  endcase
endfunction

// ---- Expected lookup result ----------------------------------------------------
function automatic expect_t expect_key(bit [`CFX_RXOP_W-1:0] op, bit [`CFX_LKL_W-1:0] login,
                                       view_t view);
  expect_t                      result;
  bit      [    `CFX_HDR_W-1:0] hdr;
  bit      [               8:0] slot;
  bit      [              15:0] ox_id;
  bit                           alloc;
  bit                           hit;
  tag_t                         hit_tag;
  int                           hit_place;
  bit                           hit_in_cam;
  int                           free_place;
  bit                           free_in_cam;
  bit      [`CFX_TAG_SET_W-1:0] set_field;
  bit      [  `CFX_FLAGS_W-1:0] flags;

  result     = '{default: '0};
  hdr        = op[`CFX_RXOP_HDR];
  slot       = login[`CFX_LKL_SLOT];
  ox_id      = hdr[`CFX_HDR_OX_ID];
  set_field  = op[`CFX_RXOP_TAG_SET];
  flags      = op[`CFX_RXOP_FLAGS];
  alloc      = op[`CFX_RXOP_CLASS] == `CFX_CLASS_CONTEXT && flags[`CFX_FLAG_FIRST_SEQ];
  hit        = 1'b0;
  hit_tag    = '0;
  hit_place  = 0;
  hit_in_cam = 1'b0;

  for (int w = 0; w < WAYS; w++) begin
    if (view.row[w].valid && view.row[w].slot == slot && view.row[w].ox_id == ox_id) begin
      hit       = 1'b1;
      hit_tag   = view.row[w];
      hit_place = w;
    end
  end
  for (int e = 0; e < CAM_ENTRIES; e++) begin
    if (view.cam[e].valid && view.cam[e].slot == slot && view.cam[e].ox_id == ox_id) begin
      hit        = 1'b1;
      hit_tag    = view.cam[e];
      hit_place  = e;
      hit_in_cam = 1'b1;
    end
  end

  if (hit && view.live_valid && view.live_gen == hit_tag.gen) begin
    result.result = `CFX_XLU_HIT;
    result.esb    = hit_tag.esb;
    result.in_cam = hit_in_cam;
    result.place  = 4'(hit_place);
    result.set    = 11'(set_field & 11'((1 << (EXCH_LOG2 - 1)) - 1));
    return result;
  end
  if (hit && !alloc) begin
    result.drop = `CFX_DROP_NO_LOGIN;
    return result;
  end
  if (!alloc) begin
    result.drop = `CFX_DROP_NO_EXCHANGE;
    return result;
  end

  free_place  = -1;
  free_in_cam = 1'b0;
  if (hit) begin
    free_place  = hit_place;
    free_in_cam = hit_in_cam;
  end else begin
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!view.row[w].valid && !view.row_reserved[w]) free_place = w;
    end
    if (free_place < 0) begin
      for (int e = CAM_ENTRIES - 1; e >= 0; e--) begin
        if (!view.cam[e].valid && !view.cam_reserved[e]) begin
          free_place  = e;
          free_in_cam = 1'b1;
        end
      end
    end
  end

  if (free_place < 0) begin
    result.drop = `CFX_DROP_REFUSED;
    return result;
  end
  if (view.free_count <= 0) begin
    result.drop   = `CFX_DROP_REFUSED;
    result.no_esb = 1'b1;
    return result;
  end

  result.result  = hit ? `CFX_XLU_REPLACE : `CFX_XLU_OPEN;
  result.old_esb = hit ? hit_tag.esb : 12'd0;
  result.in_cam  = free_in_cam;
  result.place   = 4'(free_place);
  result.set     = 11'(set_field & 11'((1 << (EXCH_LOG2 - 1)) - 1));
  result.new_esb = 1'b1;
  return result;
endfunction

function automatic bit [`CFX_XLU_W-1:0] pack_expect(expect_t e);
  bit [`CFX_XLU_W-1:0] lookup;
  lookup                   = '0;
  lookup[`CFX_XLU_DROP]    = e.drop;
  lookup[`CFX_XLU_RESULT]  = e.result;
  lookup[`CFX_XLU_ESB]     = e.esb;
  lookup[`CFX_XLU_OLD_ESB] = e.old_esb;
  lookup[`CFX_XLU_IN_CAM]  = e.in_cam;
  lookup[`CFX_XLU_WAY]     = e.place;
  lookup[`CFX_XLU_SET]     = e.set;
  lookup[`CFX_XLU_SPARE]   = {1'b0, e.no_esb};
  return lookup;
endfunction

function automatic bit lookup_matches(expect_t e, bit [`CFX_XLU_W-1:0] lookup);
  bit [`CFX_XLU_W-1:0] expected;
  expected = pack_expect(e);
  if (!e.new_esb) return lookup == expected;
  expected[`CFX_XLU_ESB] = lookup[`CFX_XLU_ESB];
  return lookup == expected && int'(lookup[`CFX_XLU_ESB]) < EXCHANGES &&
      esb_state[int'(lookup[`CFX_XLU_ESB])] == ESB_FREE;
endfunction

// Results of records with no key lookup follow from the record alone.
function automatic bit [`CFX_XLU_W-1:0] expect_direct(bit [`CFX_RXOP_W-1:0] op,
                                                      bit [`CFX_LKL_W-1:0] login);
  bit [`CFX_XLU_W-1:0] lookup;
  bit [`CFX_HDR_W-1:0] hdr;
  bit [          15:0] rx_id;
  hdr    = op[`CFX_RXOP_HDR];
  lookup = '0;
  if (op[`CFX_RXOP_KIND] != `CFX_OP_HEADER || op[`CFX_RXOP_CLASS] == `CFX_CLASS_FIRMWARE ||
      login[`CFX_LKL_DROP] != `CFX_DROP_NONE) begin
    lookup[`CFX_XLU_DROP] = login[`CFX_LKL_DROP];
  end else begin
    lookup[`CFX_XLU_RESULT] = `CFX_XLU_BY_RX_ID;
    rx_id                   = hdr[`CFX_HDR_RX_ID];
    lookup[`CFX_XLU_ESB]    = rx_id[11:0];
    if (int'(hdr[`CFX_HDR_RX_ID]) >= EXCHANGES) lookup[`CFX_XLU_DROP] = `CFX_DROP_RX_ID;
  end
  return lookup;
endfunction

function automatic bit is_key_lookup(bit [`CFX_RXOP_W-1:0] op, bit [`CFX_LKL_W-1:0] login);
  bit [`CFX_HDR_W-1:0] hdr;
  hdr = op[`CFX_RXOP_HDR];
  return op[`CFX_RXOP_KIND] == `CFX_OP_HEADER && op[`CFX_RXOP_CLASS] != `CFX_CLASS_FIRMWARE &&
      login[`CFX_LKL_DROP] == `CFX_DROP_NONE && hdr[`CFX_HDR_RX_ID] == `CFX_RX_ID_NONE;
endfunction

// ---- Output check ------------------------------------------------------------
function automatic void check_output(bit [`CFX_RXOP_W-1:0] op, bit [`CFX_LKL_W-1:0] login,
                                     bit [`CFX_XLU_W-1:0] lookup);
  sent_t                  sent;
  bit    [`CFX_HDR_W-1:0] hdr;
  int                     frame;

  if (in_flight.size() == 0) begin
    fail("record out with none in flight");
    return;
  end
  sent = in_flight.pop_front();
  records_checked++;
  frame = int'(op[`CFX_RXOP_FRAME]);
  if (op != sent.op || login != sent.login) begin
    fail($sformatf("record of frame %0d out of order or changed", sent.op[`CFX_RXOP_FRAME]));
    return;
  end

  hdr = op[`CFX_RXOP_HDR];
  if (op[`CFX_RXOP_KIND] == `CFX_OP_END) begin
    end_report_t report;
    report.frame = op[`CFX_RXOP_FRAME];
    report.due   = cycle + $urandom_range(end_delay_max, end_delay_min);
    end_reports.push_back(report);
    end_emit_cycle[frame] = cycle;
    foreach (tracker_pending[i]) begin
      if (tracker_pending[i].frame == op[`CFX_RXOP_FRAME]) tracker_pending[i].end_seen = 1'b1;
    end
  end else begin
    header_result[frame]     = lookup;
    header_emit_cycle[frame] = cycle;
  end

  if (!is_key_lookup(op, login)) begin
    if (lookup != expect_direct(op, login)) begin
      fail($sformatf(
           "frame %0d kind %0d: lookup %h, expected %h",
           frame,
           op[`CFX_RXOP_KIND],
           lookup,
           expect_direct(
               op, login
           )
           ));
    end
  end else begin
    view_t   view;
    expect_t e;
    int      set;
    int      slot;
    bit      matched;
    set     = int'(op[`CFX_RXOP_TAG_SET]) & (SETS - 1);
    slot    = int'(login[`CFX_LKL_SLOT]) & (LOGINS - 1);
    view    = view_of(set, slot);
    e       = expect_key(op, login, view);
    matched = lookup_matches(e, lookup);
    for (int i = undo_log.size() - 1; i >= 0 && !matched; i--) begin
      if (undo_log[i].cycle <= sent.accept_cycle) break;
      undo_on_view(view, undo_log[i], set, slot);
      if (lookup_matches(expect_key(op, login, view), lookup)) begin
        matched = 1'b1;
        undo_matches++;
      end
    end
    if (!matched) begin
      fail($sformatf(
           "frame %0d set %0d ox %h slot %0d: lookup %h, expected %h%s",
           frame,
           set,
           hdr[`CFX_HDR_OX_ID],
           slot,
           lookup,
           pack_expect(
               e
           ),
           e.new_esb ? " with a free ESB" : ""
           ));
    end
  end

  result_count[lookup[`CFX_XLU_RESULT]]++;
  if (lookup[`CFX_XLU_DROP] == `CFX_DROP_REFUSED) begin
    if (lookup[`CFX_XLU_SPARE] == 2'b01) refused_esb++;
    else refused_table++;
  end

  // a provisional open takes its place and index
  if (lookup[`CFX_XLU_RESULT] == `CFX_XLU_OPEN || lookup[`CFX_XLU_RESULT] == `CFX_XLU_REPLACE) begin
    pending_t p;
    int       esb;
    esb         = int'(lookup[`CFX_XLU_ESB]);
    p.esb       = lookup[`CFX_XLU_ESB];
    p.set       = int'(lookup[`CFX_XLU_SET]);
    p.place     = int'(lookup[`CFX_XLU_WAY]);
    p.in_cam    = lookup[`CFX_XLU_IN_CAM];
    p.tag.valid = 1'b1;
    p.tag.slot  = login[`CFX_LKL_SLOT];
    p.tag.gen   = login[`CFX_LKL_GEN];
    p.tag.ox_id = hdr[`CFX_HDR_OX_ID];
    p.tag.esb   = lookup[`CFX_XLU_ESB];
    p.frame     = op[`CFX_RXOP_FRAME];
    p.end_seen  = 1'b0;
    p.age       = 0;
    p.delay     = $urandom_range(commit_delay_max, commit_delay_min);
    if (p.in_cam) begin
      cam_reserved[p.place] = 1'b1;
      if (lookup[`CFX_XLU_RESULT] == `CFX_XLU_REPLACE) replace_in_cam++;
      else open_in_cam++;
    end else begin
      way_reserved[p.set][p.place] = 1'b1;
    end
    if (esb < EXCHANGES) begin
      esb_state[esb] = ESB_PROVISIONAL;
    end
    in_use_count++;
    tracker_pending.push_back(p);
  end
endfunction

// ---- Updates -----------------------------------------------------------------
function automatic undo_t new_undo(undo_kind_t kind);
  undo_t undo;
  undo.cycle     = cycle;
  undo.kind      = kind;
  undo.set       = 0;
  undo.place     = 0;
  undo.old_tag   = '0;
  undo.new_tag   = '0;
  undo.slot      = 0;
  undo.old_valid = 1'b0;
  undo.new_valid = 1'b0;
  undo.old_gen   = 4'd0;
  undo.new_gen   = 4'd0;
  return undo;
endfunction

// A tag leaves the table: its exchange keeps the index until it is freed.
function automatic void tag_gone(tag_t old_tag, int set, int place, bit in_cam);
  int esb;
  esb = int'(old_tag.esb);
  if (!old_tag.valid || esb >= EXCHANGES) return;
  if (esb_state[esb] == ESB_ACTIVE) begin
    esb_state[esb] = ESB_GONE;
    list_remove(active_list, esb);
    gone_list.push_back(esb);
  end
  if (key_esb.exists(
          key_of(old_tag.slot, old_tag.ox_id)
      ) && key_esb[key_of(
          old_tag.slot, old_tag.ox_id
      )] == esb) begin
    key_esb.delete(key_of(old_tag.slot, old_tag.ox_id));
  end
endfunction

function automatic void apply_commit(bit keep);
  pending_t p;
  tag_t     old_tag;
  int       esb;
  if (tracker_pending.size() == 0) begin
    fail("commit with nothing pending");
    return;
  end
  p = tracker_pending.pop_front();
  esb = int'(p.esb);
  commit_cycle_of_frame[int'(p.frame)] = cycle;
  if (p.in_cam) begin
    cam_reserved[p.place] = 1'b0;
    old_tag = cam_tag[p.place];
  end else begin
    way_reserved[p.set][p.place] = 1'b0;
    old_tag = way_tag[p.set][p.place];
  end
  if (keep) begin
    commits_keep++;
    tag_gone(old_tag, p.set, p.place, p.in_cam);
    if (p.in_cam) cam_tag[p.place] = p.tag;
    else way_tag[p.set][p.place] = p.tag;
    esb_state[esb]  = ESB_ACTIVE;
    esb_set[esb]    = p.set;
    esb_place[esb]  = p.place;
    esb_in_cam[esb] = p.in_cam;
    active_list.push_back(esb);
    key_esb[key_of(p.tag.slot, p.tag.ox_id)] = esb;
  end else begin
    commits_abandon++;
    esb_state[esb] = ESB_FREE;
    in_use_count--;
  end
endfunction

function automatic void apply_delete(int set, int place, bit in_cam, bit [11:0] esb);
  tag_t  old_tag;
  undo_t undo;
  old_tag = in_cam ? cam_tag[place] : way_tag[set][place];
  if (!old_tag.valid || old_tag.esb != esb) begin
    deletes_stale++;
    return;
  end
  deletes_done++;
  undo         = new_undo(in_cam ? UNDO_CAM : UNDO_WAY);
  undo.set     = set;
  undo.place   = place;
  undo.old_tag = old_tag;
  undo.new_tag = '0;
  undo_log.push_back(undo);
  if (in_cam) cam_tag[place] = '0;
  else way_tag[set][place] = '0;
  tag_gone(old_tag, set, place, in_cam);
endfunction

function automatic void apply_live(int slot, bit valid, bit [3:0] gen);
  undo_t undo;
  live_changes++;
  undo           = new_undo(UNDO_LIVE);
  undo.slot      = slot;
  undo.old_valid = model_live_valid[slot];
  undo.old_gen   = model_live_gen[slot];
  undo.new_valid = valid;
  undo.new_gen   = gen;
  undo_log.push_back(undo);
  model_live_valid[slot] = valid;
  model_live_gen[slot]   = gen;
endfunction

function automatic void apply_free(bit [11:0] esb);
  undo_t undo;
  if (int'(esb) >= EXCHANGES || esb_state[int'(esb)] != ESB_GONE) begin
    fail($sformatf("testbench freed ESB %0d that is not released", esb));
    return;
  end
  frees_done++;
  esb_state[int'(esb)] = ESB_FREE;
  list_remove(gone_list, int'(esb));
  in_use_count--;
  undo = new_undo(UNDO_FREE);
  undo_log.push_back(undo);
endfunction

// Updates older than every record in flight can no longer be undone.
function automatic void trim_undo_log();
  int oldest;
  if (in_flight.size() == 0) begin
    undo_log.delete();
    return;
  end
  oldest = in_flight[0].accept_cycle;
  while (undo_log.size() != 0 && undo_log[0].cycle <= oldest) void'(undo_log.pop_front());
endfunction
