/* ============================================================================
 * cfx_ref_model.c : exchange, sequence and placement reference model
 * ============================================================================
 */
#include "cfx_ref_model.h"

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cfx_ref_pagemap.h"

/* ---- Sizes -------------------------------------------------------------- */
#define TAG_WAYS 4
#define TAG_CAM 16
#define LOGIN_WAYS 4
#define LOGIN_CAM 8
#define SCATTER_ENTRIES 8192
#define OPEN_PER_EXCH_MAX 2
#define UNS_DESC_BYTES 64
#define UNS_SLOT_BYTES 4096
#define NO_ID (-1)
#define REF_CMD_PAGE_SHIFT_MASK 0x1F

/* ---- Field positions ---------------------------------------------------- */
#define CPL_TYPE 0
#define CPL_FLAGS 9
#define CPL_REASON 16
#define CPL_RX_ID 32
#define CPL_OX_ID 48
#define CPL_S_ID 64
#define CPL_SEQ_ID 88
#define CPL_SEQ_CNT_FIRST 96
#define CPL_SEQ_CNT_LAST 112
#define CPL_BYTES 128
#define CPL_SLOT 160
#define CPL_LOGIN_SLOT 176
#define CPL_CMD_TAG 192
#define CPL_CMD_OPCODE 224
#define CPL_HEADER 64

#define DESC_HEADER 0
#define DESC_LENGTH 192
#define DESC_RX_ID 208
#define DESC_FLAGS 224
#define DESC_STATUS 236
#define DESC_CLASS 240

#define LP_RX_SIZE(p) ((unsigned)((p) & 0xFFF))
#define LP_CONCURRENT(p) ((unsigned)(((p) >> 12) & 0xFF))
#define LP_OPEN_PER_EXCH(p) ((unsigned)(((p) >> 20) & 0xF))
#define LP_POLICY_MASK(p) ((unsigned)(((p) >> 24) & 0x7))
#define LP_RANDOM_OFFSET(p) ((unsigned)(((p) >> 27) & 1))
#define LP_SEQCNT_CI(p) ((unsigned)(((p) >> 28) & 1))
#define LP_E_D_TOV(p) ((unsigned)(((p) >> 32) & 0x7FFF))

enum frame_kind { KIND_CONTEXT = 0, KIND_ABTS = 1, KIND_FIRMWARE = 2 };
enum lookup_kind { LU_NONE, LU_EXCH, LU_OPEN, LU_REPLACE };
enum exch_state {
  EX_OPEN,
  EX_DISCARDING,
  EX_ABORTING,
  EX_ENDED,
  EX_TERMINATED,
  EX_CLOSED
};
enum ended_how { ENDED_DELIVERED, ENDED_DISCARDED, ENDED_TIMEOUT };

/* ---- Records ------------------------------------------------------------ */
typedef struct {
  int used;
  int discarding;
  uint8_t seq_id;
  uint16_t first_cnt;
  int first_care;
  uint16_t exp_cnt;
  uint16_t last_cnt;
  uint32_t exp_offset;
  int offset_set;
  uint32_t running;
  uint32_t bytes;
  int loss;
  int dest;
  int serial;
  uint64_t order;
  uint64_t time_low;  /* last accepted frame, no later than its end pass */
  uint64_t time_high; /* last frame of it, no earlier than its end pass */
  int in_flight;      /* that frame is still being received */
  int peers;          /* most other sequences open beside it */
  uint16_t end_flags;
  int last_slot;
  int parked;         /* opened by a start that ended another, no frame since */
  uint32_t span_start; /* accepted buffer bytes not yet in the exchange's */
  uint32_t span_end;   /* record, empty while the end is zero */
  int above;           /* its first bytes started the record's island */
} seq_t;

/* Sequence that ended in a sequence place, kept until a new one takes it */
typedef struct {
  int valid;
  uint8_t seq_id;
  uint16_t next_cnt;
  int how;
  uint64_t age;
} record_t;

/* One loss as the LOSS entry reports it */
typedef struct {
  int reason;
  int reason_care;
  int seq_id;
  int seq_id_care;
  uint16_t first;
  uint16_t last;
  int range_care;
  int report;
} loss_t;

typedef struct {
  int live;
  int state;
  uint32_t s_id;
  uint16_t ox_id;
  unsigned slot;
  unsigned gen;
  uint64_t param;
  int policy;
  int rx_id;
  int tag_live;
  unsigned tag_set;
  int tag_way; /* way in the set, or TAG_WAYS + CAM entry */
  int buf_valid;
  uint32_t buf_length;
  unsigned page_shift;
  uint32_t first_offset;
  unsigned scatter_base;
  unsigned page_count;
  uint64_t *buf_pages; /* page addresses as posted */
  int cnt_started;
  uint16_t next_cnt;
  uint32_t next_offset;
  seq_t seq[OPEN_PER_EXCH_MAX];
  record_t rec[OPEN_PER_EXCH_MAX];
  seq_t held;
  int refused_valid;
  uint8_t refused_seq_id;
  int delivered_valid;
  uint8_t delivered_seq_id;
  uint16_t delivered_next_cnt;
  int highest_valid;
  uint16_t highest_cnt;
  int kept_ssbs; /* SSBs of sequences a discard ended unread */
  int window;
  int timeout_valid;
  uint8_t timeout_seq_id;
  uint64_t close_serial;
  /* accepted buffer bytes: [0, low_end) and the island [isle_start,
   * isle_end), empty while isle_end is zero */
  uint32_t low_end;
  uint32_t isle_start;
  uint32_t isle_end;
  ref_range_t *ranges;
  int range_count;
  int range_cap;
} exch_t;

typedef struct {
  int valid;
  unsigned gen;
  uint32_t s_id;
  uint64_t active;
  uint64_t staged;
  int staged_valid;
  int open;
  int index_set;
  int index_way; /* way, or LOGIN_WAYS + CAM entry */
} login_t;

typedef struct {
  int valid;
  uint32_t s_id;
  unsigned slot;
} login_way_t;

typedef struct {
  int valid;
  unsigned slot;
  unsigned gen;
  uint16_t ox_id;
  int exch;
} tag_way_t;

typedef struct {
  uint8_t value[REF_PAGE_BYTES];
  uint8_t count[REF_PAGE_BYTES];
  uint8_t tolerated[REF_PAGE_BYTES];
  int16_t tolerated_seq_id[REF_PAGE_BYTES]; /* SEQ_ID + 1 of the frame */
  uint8_t fenced[REF_PAGE_BYTES];
  int exch;
} expect_page_t;

typedef struct {
  ref_range_t *ranges;
  int count;
  int cap;
  int exch;
} range_list_t;

typedef struct {
  ref_uns_slot_t slot;
  uint8_t *payload;
} uns_entry_t;

/* Frame between its header pass and its end pass */
typedef struct {
  int open;
  ref_header_t hdr;
  uint64_t serial;
  int kind;
  int pre_drop;
  int lookup;
  int exch;
  int old_exch;
  unsigned slot;
  unsigned gen;
  unsigned tag_set;
  int tag_way;
  int refuse;
  int buf_valid;
  int cut;
  uint32_t cut_offset;
  int forwarded;
  int lifted_exch;
  int lifted_login;
  int lifted_total;
  unsigned length;
} window_t;

/* ---- State -------------------------------------------------------------- */
static ref_config_t cfg;
static unsigned exch_count;
static unsigned login_count;
static unsigned seq_count;
static unsigned tag_sets;
static unsigned login_sets;
static uint32_t port_id;
static uint8_t fcp_type;
static uint32_t tick_period;
static uint64_t uns_base;
static unsigned uns_log2;
static uint64_t uns_produced;
static unsigned uns_consumer;
static uint64_t op_serial;
static uint64_t order_serial;
static uint64_t now_cycle;
static int open_sequences;
static int kept_ssbs;
static uint32_t drop_counts[REF_DROP_COUNTERS];
static uint32_t rx_frames;
static char last_error[512];
static int quiet;

/* Timeout bounds */
#define WHEEL_SLOTS 64
#define CHECK_SERVICE 8
static uint32_t report_slack;
static int frames_reported;
static int touched_exch;
static int touched_serial;
static uint64_t timing_not_before;
static uint64_t timing_not_after;
static int timing_pending;
static int timing_conflicts;
static char conflict_text[512];
static int race_frame;

static login_t logins[1 << 9];
static login_way_t *login_ways;
static login_way_t login_cam[LOGIN_CAM];
static tag_way_t *tag_ways;
static tag_way_t tag_cam[TAG_CAM];
static uint64_t scatter[SCATTER_ENTRIES];

static exch_t *exchs;
static int exch_ids;
static int exch_cap;

static range_list_t *seq_ranges;
static int seq_serials;
static int seq_cap;

static ref_completion_t *cpl_queue;
static size_t cpl_head;
static size_t cpl_tail;
static size_t cpl_cap;

static uns_entry_t *uns_queue;
static size_t uns_head;
static size_t uns_tail;
static size_t uns_cap;
static uint8_t *uns_popped_payload;

static ref_pagemap_t expect_map;
static window_t win;
/* Host ranges a cut-through frame may write while its window is open */
static range_list_t win_ranges;

/* ---- Small helpers ------------------------------------------------------ */
static void set_error(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(last_error, sizeof(last_error), format, args);
  va_end(args);
}

static void set_bits(uint8_t *bytes, unsigned lo, unsigned width,
                     uint64_t value) {
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned bit = lo + i;
    if ((value >> i) & 1)
      bytes[bit >> 3] |= (uint8_t)(1u << (bit & 7));
    else
      bytes[bit >> 3] &= (uint8_t) ~(1u << (bit & 7));
  }
}

static void set_field(uint8_t *bytes, uint8_t *care, unsigned lo,
                      unsigned width, uint64_t value) {
  set_bits(bytes, lo, width, value);
  set_bits(care, lo, width, width >= 64 ? ~0ULL : ((1ULL << width) - 1));
}

static uint64_t get_bits(const uint8_t *bytes, unsigned lo, unsigned width) {
  uint64_t value = 0;
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned bit = lo + i;
    value |= (uint64_t)((bytes[bit >> 3] >> (bit & 7)) & 1) << i;
  }
  return value;
}

static int cnt_ahead(uint16_t a, uint16_t b) {
  uint16_t d = (uint16_t)(a - b);
  return d >= 1 && d <= 32767;
}

static unsigned min_u(unsigned a, unsigned b) { return a < b ? a : b; }

static unsigned chunk_xor(uint64_t key, unsigned key_bits, unsigned chunk) {
  unsigned result = 0;
  unsigned lo;
  for (lo = 0; lo < key_bits; lo += chunk)
    result ^= (unsigned)((key >> lo) & ((1ULL << chunk) - 1));
  return result;
}

unsigned ref_tag_set(uint32_t s_id, uint16_t ox_id, unsigned exch_log2) {
  uint64_t key = ((uint64_t)(s_id & 0xFFFFFF) << 16) | ox_id;
  return chunk_xor(key, 40, exch_log2 - 1);
}

unsigned ref_login_set(uint32_t s_id, unsigned login_log2) {
  return chunk_xor(s_id & 0xFFFFFF, 24, login_log2 - 1);
}

const char *ref_last_error(void) { return last_error; }

/* ---- Queues ------------------------------------------------------------- */
static ref_completion_t *cpl_push(int type, int stream, int exch) {
  ref_completion_t *entry;
  if (quiet) {
    static ref_completion_t scratch;
    memset(&scratch, 0, sizeof(scratch));
    return &scratch;
  }
  if (cpl_tail == cpl_cap) {
    if (cpl_head > 0) {
      memmove(cpl_queue, cpl_queue + cpl_head,
              (cpl_tail - cpl_head) * sizeof(*cpl_queue));
      cpl_tail -= cpl_head;
      cpl_head = 0;
    }
    if (cpl_tail == cpl_cap) {
      cpl_cap = cpl_cap ? cpl_cap * 2 : 256;
      cpl_queue = (ref_completion_t *)realloc(cpl_queue,
                                              cpl_cap * sizeof(*cpl_queue));
    }
  }
  entry = &cpl_queue[cpl_tail++];
  memset(entry, 0, sizeof(*entry));
  entry->stream = stream;
  entry->exch = exch;
  entry->sequence = NO_ID;
  entry->buffer_exch = NO_ID;
  if (timing_pending) {
    entry->timed = 1;
    entry->not_before = timing_not_before;
    entry->not_after = timing_not_after;
    timing_pending = 0;
  }
  set_field(entry->bytes, entry->care, CPL_TYPE, 8, (uint64_t)type);
  return entry;
}

static void range_add(range_list_t *list, uint64_t addr, uint32_t length,
                      uint32_t writes) {
  if (list->count > 0) {
    ref_range_t *last = &list->ranges[list->count - 1];
    if (last->addr + last->length == addr && last->writes == writes) {
      last->length += length;
      return;
    }
  }
  if (list->count == list->cap) {
    list->cap = list->cap ? list->cap * 2 : 4;
    list->ranges =
        (ref_range_t *)realloc(list->ranges, list->cap * sizeof(ref_range_t));
  }
  list->ranges[list->count].addr = addr;
  list->ranges[list->count].length = length;
  list->ranges[list->count].writes = writes;
  list->count++;
}

static int new_serial(void) {
  if (seq_serials == seq_cap) {
    seq_cap = seq_cap ? seq_cap * 2 : 1024;
    seq_ranges =
        (range_list_t *)realloc(seq_ranges, seq_cap * sizeof(range_list_t));
  }
  memset(&seq_ranges[seq_serials], 0, sizeof(range_list_t));
  seq_ranges[seq_serials].exch = NO_ID;
  return seq_serials++;
}

/* ---- Expected host bytes ------------------------------------------------ */
static expect_page_t *expect_page(uint64_t addr, int exch) {
  expect_page_t *page =
      (expect_page_t *)ref_pagemap_get(&expect_map, addr >> REF_PAGE_SHIFT);
  if (page->exch == 0 && exch >= 0) page->exch = exch + 1;
  return page;
}

static uint64_t buffer_addr(const exch_t *e, uint32_t offset) {
  uint64_t position = (uint64_t)e->first_offset + offset;
  unsigned entry =
      (e->scatter_base + (unsigned)(position >> e->page_shift)) &
      (SCATTER_ENTRIES - 1);
  return scatter[entry] + (position & ((1ULL << e->page_shift) - 1));
}

static void expect_write(int exch_id, exch_t *e, seq_t *s, uint32_t offset,
                         const uint8_t *data, uint32_t length) {
  uint32_t i;
  for (i = 0; i < length; i++) {
    uint64_t addr = buffer_addr(e, offset + i);
    expect_page_t *page = expect_page(addr, exch_id);
    unsigned k = (unsigned)(addr & (REF_PAGE_BYTES - 1));
    page->value[k] = data[i];
    if (page->count[k] < 255) page->count[k]++;
    if (s != NULL) range_add(&seq_ranges[s->serial], addr, 1, page->count[k]);
    {
      range_list_t list;
      list.ranges = e->ranges;
      list.count = e->range_count;
      list.cap = e->range_cap;
      range_add(&list, addr, 1, page->count[k]);
      e->ranges = list.ranges;
      e->range_count = list.count;
      e->range_cap = list.cap;
    }
  }
}

static void tolerate(int exch_id, exch_t *e, uint8_t seq_id, uint32_t offset,
                     uint32_t length) {
  uint32_t i;
  if (!e->buf_valid) return;
  if (offset >= e->buf_length) return;
  if ((uint64_t)offset + length > e->buf_length)
    length = e->buf_length - offset;
  for (i = 0; i < length; i++) {
    uint64_t addr = buffer_addr(e, offset + i);
    expect_page_t *page = expect_page(addr, exch_id);
    unsigned k = (unsigned)(addr & (REF_PAGE_BYTES - 1));
    page->exch = exch_id + 1;
    /* a byte accepted before the frame is outside its expected range */
    if (page->count[k] > 0) {
      page->fenced[k] = 1;
      continue;
    }
    page->tolerated[k] = 1;
    page->tolerated_seq_id[k] = (int16_t)(seq_id + 1);
  }
}

void ref_expected_byte(uint64_t addr, ref_byte_t *out) {
  expect_page_t *page =
      (expect_page_t *)ref_pagemap_find(&expect_map, addr >> REF_PAGE_SHIFT);
  unsigned k = (unsigned)(addr & (REF_PAGE_BYTES - 1));
  int in_window = 0;
  int i;
  memset(out, 0, sizeof(*out));
  out->exch = NO_ID;
  out->tolerated_seq_id = NO_ID;
  /* a cut-through frame between its header and end pass writes as it
   * arrives, but never over a byte accepted before it */
  if (win.open && win.cut && (page == NULL || page->count[k] == 0)) {
    for (i = 0; i < win_ranges.count; i++) {
      if (addr >= win_ranges.ranges[i].addr &&
          addr < win_ranges.ranges[i].addr + win_ranges.ranges[i].length) {
        out->tolerated = 1;
        out->exch = win.exch;
        out->tolerated_seq_id = win.hdr.seq_id;
        in_window = 1;
      }
    }
  }
  if (page == NULL) return;
  out->expected = page->count[k];
  out->tolerated |= page->tolerated[k];
  out->fenced = page->fenced[k];
  if (!in_window && page->tolerated_seq_id[k])
    out->tolerated_seq_id = page->tolerated_seq_id[k] - 1;
  out->value = page->value[k];
  if (!in_window) out->exch = page->exch - 1;
}

int ref_sequence_count(void) { return seq_serials; }

int ref_sequence_exchange(int sequence) {
  if (sequence < 0 || sequence >= seq_serials) return NO_ID;
  return seq_ranges[sequence].exch;
}

int ref_sequence_ranges(int sequence, const ref_range_t **ranges) {
  if (sequence < 0 || sequence >= seq_serials) {
    *ranges = NULL;
    return 0;
  }
  *ranges = seq_ranges[sequence].ranges;
  return seq_ranges[sequence].count;
}

void ref_exchange_ranges(int exch, void (*visit)(const ref_range_t *, void *),
                         void *context) {
  int i;
  if (exch < 0 || exch >= exch_ids) return;
  for (i = 0; i < exchs[exch].range_count; i++)
    visit(&exchs[exch].ranges[i], context);
}

void ref_exchange_buffer(int exch,
                         void (*visit)(uint64_t, uint32_t, int, void *),
                         void *context) {
  exch_t *e;
  uint64_t position;
  uint64_t end;
  if (exch < 0 || exch >= exch_ids) return;
  e = &exchs[exch];
  if (!e->buf_valid || e->buf_pages == NULL) return;
  position = e->first_offset;
  end = position + e->buf_length;
  while (position < end) {
    uint64_t page = position >> e->page_shift;
    uint64_t stop = (page + 1) << e->page_shift;
    if (stop > end) stop = end;
    visit(e->buf_pages[page] + (position & ((1ULL << e->page_shift) - 1)),
          (uint32_t)(stop - position), exch, context);
    position = stop;
  }
}

/* ---- Reset and configuration -------------------------------------------- */
static void free_state(void) {
  int i;
  for (i = 0; i < exch_ids; i++) {
    free(exchs[i].ranges);
    free(exchs[i].buf_pages);
  }
  free(exchs);
  exchs = NULL;
  exch_ids = 0;
  exch_cap = 0;
  for (i = 0; i < seq_serials; i++) free(seq_ranges[i].ranges);
  free(seq_ranges);
  seq_ranges = NULL;
  seq_serials = 0;
  seq_cap = 0;
  free(cpl_queue);
  cpl_queue = NULL;
  cpl_head = cpl_tail = cpl_cap = 0;
  while (uns_head < uns_tail) free(uns_queue[uns_head++].payload);
  free(uns_queue);
  uns_queue = NULL;
  uns_head = uns_tail = uns_cap = 0;
  free(uns_popped_payload);
  uns_popped_payload = NULL;
  free(login_ways);
  login_ways = NULL;
  free(tag_ways);
  tag_ways = NULL;
  ref_pagemap_clear(&expect_map);
}

void ref_reset(const ref_config_t *config) {
  free_state();
  cfg = *config;
  exch_count = 1u << cfg.exch_log2;
  login_count = 1u << cfg.login_log2;
  seq_count = exch_count / 4 < 64 ? 64 : exch_count / 4;
  tag_sets = exch_count / 2;
  login_sets = login_count / 2;
  port_id = 0;
  fcp_type = 0x08;
  tick_period = 320;
  uns_base = 0;
  uns_log2 = 0;
  uns_produced = 0;
  uns_consumer = 0;
  op_serial = 1;
  order_serial = 0;
  now_cycle = 0;
  open_sequences = 0;
  kept_ssbs = 0;
  rx_frames = 0;
  quiet = 0;
  report_slack = 0;
  frames_reported = 0;
  touched_exch = NO_ID;
  touched_serial = NO_ID;
  timing_pending = 0;
  timing_conflicts = 0;
  conflict_text[0] = 0;
  race_frame = 0;
  memset(drop_counts, 0, sizeof(drop_counts));
  memset(logins, 0, sizeof(logins));
  memset(login_cam, 0, sizeof(login_cam));
  memset(tag_cam, 0, sizeof(tag_cam));
  memset(scatter, 0, sizeof(scatter));
  memset(&win, 0, sizeof(win));
  login_ways = (login_way_t *)calloc(login_sets * LOGIN_WAYS,
                                     sizeof(login_way_t));
  tag_ways = (tag_way_t *)calloc(tag_sets * TAG_WAYS, sizeof(tag_way_t));
  ref_pagemap_init(&expect_map, sizeof(expect_page_t));
  last_error[0] = 0;
  ref_tx_reset();
}

void ref_set_port_id(uint32_t value) { port_id = value & 0xFFFFFF; }
void ref_set_fcp_type(uint8_t value) { fcp_type = value; }
void ref_set_tick_period(uint32_t cycles) { tick_period = cycles & 0xFFFFFF; }

void ref_set_uns_ring(uint64_t base, unsigned size_log2) {
  uns_base = base;
  uns_log2 = size_log2;
  uns_produced = 0;
  uns_consumer = 0;
}

void ref_uns_consume(unsigned consumer) {
  uns_consumer = consumer & ((1u << uns_log2) - 1);
}

static int uns_full(void) {
  unsigned mask = (1u << uns_log2) - 1;
  unsigned producer = (unsigned)(uns_produced & mask);
  return ((producer + 1) & mask) == uns_consumer;
}

/* ---- Logins ------------------------------------------------------------- */
int ref_login_slot(uint32_t s_id) {
  unsigned set = ref_login_set(s_id, cfg.login_log2);
  int i;
  for (i = 0; i < LOGIN_WAYS; i++) {
    login_way_t *way = &login_ways[set * LOGIN_WAYS + i];
    if (way->valid && way->s_id == (s_id & 0xFFFFFF)) return (int)way->slot;
  }
  for (i = 0; i < LOGIN_CAM; i++)
    if (login_cam[i].valid && login_cam[i].s_id == (s_id & 0xFFFFFF))
      return (int)login_cam[i].slot;
  return NO_ID;
}

static void terminate_exchange(int id);
static void check_conflict(int id, const char *what);

static void login_stale(unsigned slot) {
  int i;
  if (!cfg.reclaim_built) return;
  for (i = 0; i < exch_ids; i++) {
    exch_t *e = &exchs[i];
    if (e->live && e->slot == slot && e->state != EX_TERMINATED &&
        e->state != EX_CLOSED)
      terminate_exchange(i);
  }
}

int ref_login_command(int op, unsigned slot, uint32_t s_id, uint64_t param) {
  login_t *l;
  op_serial++;
  if (op == REF_LOGIN_INSTALL) {
    unsigned set;
    int i;
    if (slot >= login_count || logins[slot].valid) return REF_LOGIN_ERR_SLOT;
    if (ref_login_slot(s_id) >= 0) return REF_LOGIN_ERR_DUPLICATE;
    set = ref_login_set(s_id, cfg.login_log2);
    l = &logins[slot];
    l->index_way = NO_ID;
    for (i = 0; i < LOGIN_WAYS; i++) {
      login_way_t *way = &login_ways[set * LOGIN_WAYS + i];
      if (!way->valid) {
        way->valid = 1;
        way->s_id = s_id & 0xFFFFFF;
        way->slot = slot;
        l->index_way = i;
        break;
      }
    }
    if (l->index_way < 0) {
      for (i = 0; i < LOGIN_CAM; i++) {
        if (!login_cam[i].valid) {
          login_cam[i].valid = 1;
          login_cam[i].s_id = s_id & 0xFFFFFF;
          login_cam[i].slot = slot;
          l->index_way = LOGIN_WAYS + i;
          break;
        }
      }
    }
    if (l->index_way < 0) return REF_LOGIN_ERR_FULL;
    l->index_set = (int)set;
    l->valid = 1;
    l->gen = (l->gen + 1) & 0xF;
    l->s_id = s_id & 0xFFFFFF;
    l->active = param;
    l->staged_valid = 0;
    l->open = 0;
    return REF_LOGIN_OK;
  }
  if (slot >= login_count || !logins[slot].valid)
    return REF_LOGIN_ERR_NOT_VALID;
  l = &logins[slot];
  if (op == REF_LOGIN_STAGE) {
    l->staged = param;
    l->staged_valid = 1;
    return REF_LOGIN_OK;
  }
  if (op == REF_LOGIN_RELOGIN) {
    if (l->staged_valid) l->active = l->staged;
    l->staged_valid = 0;
    l->gen = (l->gen + 1) & 0xF;
    login_stale(slot);
    l->open = 0;
    return REF_LOGIN_OK;
  }
  if (l->index_way < LOGIN_WAYS)
    login_ways[l->index_set * LOGIN_WAYS + l->index_way].valid = 0;
  else
    login_cam[l->index_way - LOGIN_WAYS].valid = 0;
  l->valid = 0;
  l->gen = (l->gen + 1) & 0xF;
  login_stale(slot);
  l->open = 0;
  return REF_LOGIN_OK;
}

static int login_current(unsigned slot, unsigned gen) {
  return slot < login_count && logins[slot].valid && logins[slot].gen == gen;
}

/* ---- Tags --------------------------------------------------------------- */
static tag_way_t *tag_at(unsigned set, int way) {
  if (way < TAG_WAYS) return &tag_ways[set * TAG_WAYS + way];
  return &tag_cam[way - TAG_WAYS];
}

static int tag_find(unsigned set, unsigned slot, uint16_t ox_id) {
  int i;
  for (i = 0; i < TAG_WAYS; i++) {
    tag_way_t *way = &tag_ways[set * TAG_WAYS + i];
    if (way->valid && way->slot == slot && way->ox_id == ox_id) return i;
  }
  for (i = 0; i < TAG_CAM; i++)
    if (tag_cam[i].valid && tag_cam[i].slot == slot &&
        tag_cam[i].ox_id == ox_id)
      return TAG_WAYS + i;
  return NO_ID;
}

static int tag_free_place(unsigned set) {
  int i;
  for (i = 0; i < TAG_WAYS; i++)
    if (!tag_ways[set * TAG_WAYS + i].valid) return i;
  for (i = 0; i < TAG_CAM; i++)
    if (!tag_cam[i].valid) return TAG_WAYS + i;
  return NO_ID;
}

static void tag_delete(exch_t *e) {
  if (!e->tag_live) return;
  tag_at(e->tag_set, e->tag_way)->valid = 0;
  e->tag_live = 0;
}

/* ---- Exchanges ---------------------------------------------------------- */
int ref_exchange_count(void) { return exch_ids; }

int ref_live_exchanges(void) {
  int i;
  int count = 0;
  for (i = 0; i < exch_ids; i++) count += exchs[i].live;
  return count;
}

int ref_open_sequences(void) { return open_sequences; }

int ref_exchange_find(uint32_t s_id, uint16_t ox_id) {
  int slot = ref_login_slot(s_id);
  int way;
  unsigned set;
  if (slot < 0) return NO_ID;
  set = ref_tag_set(s_id, ox_id, cfg.exch_log2);
  way = tag_find(set, (unsigned)slot, ox_id);
  if (way < 0) return NO_ID;
  return tag_at(set, way)->exch;
}

int ref_exchange_rx_id(int exch) {
  if (exch < 0 || exch >= exch_ids) return NO_ID;
  return exchs[exch].rx_id;
}

int ref_exchange_live(int exch) {
  if (exch < 0 || exch >= exch_ids) return 0;
  return exchs[exch].live;
}

int ref_exchange_policy(int exch) {
  if (exch < 0 || exch >= exch_ids) return NO_ID;
  return exchs[exch].policy;
}

int ref_exchange_by_rx_id(uint16_t rx_id) {
  int i;
  int found = NO_ID;
  for (i = 0; i < exch_ids; i++) {
    if (exchs[i].rx_id == rx_id) {
      if (exchs[i].live) return i;
      found = i;
    }
  }
  return found;
}

int ref_bind_rx_id(int exch, uint16_t rx_id) {
  int i;
  if (exch < 0 || exch >= exch_ids) {
    set_error("exchange %d does not exist", exch);
    return -1;
  }
  if (exchs[exch].rx_id >= 0) {
    if (exchs[exch].rx_id == rx_id) return 0;
    set_error("exchange %d already has RX_ID %04x, block gave %04x", exch,
              exchs[exch].rx_id, rx_id);
    return -1;
  }
  if (rx_id >= exch_count) {
    set_error("RX_ID %04x is outside the %u exchanges", rx_id, exch_count);
    return -1;
  }
  for (i = 0; i < exch_ids; i++) {
    if (i != exch && exchs[i].live && exchs[i].rx_id == rx_id) {
      set_error("RX_ID %04x given to exchange %d is held by live exchange %d",
                rx_id, exch, i);
      return -1;
    }
  }
  exchs[exch].rx_id = rx_id;
  return 0;
}

static int new_exchange(void) {
  exch_t *e;
  if (exch_ids == exch_cap) {
    exch_cap = exch_cap ? exch_cap * 2 : 256;
    exchs = (exch_t *)realloc(exchs, exch_cap * sizeof(exch_t));
  }
  e = &exchs[exch_ids];
  memset(e, 0, sizeof(*e));
  e->rx_id = NO_ID;
  return exch_ids++;
}

static int exch_active(const exch_t *e) {
  return e->state == EX_OPEN || e->state == EX_ENDED;
}

/* Open sequences, with the held delivery, as the limits count them */
static int exch_open_count(const exch_t *e) {
  int i;
  int count = e->held.used;
  for (i = 0; i < OPEN_PER_EXCH_MAX; i++) count += e->seq[i].used;
  return count;
}

/* Common fields of exchange entries */
static ref_completion_t *exch_entry(int type, int id) {
  exch_t *e = &exchs[id];
  ref_completion_t *entry = cpl_push(type, REF_STREAM_EXCH, id);
  set_field(entry->bytes, entry->care, CPL_OX_ID, 16, e->ox_id);
  set_field(entry->bytes, entry->care, CPL_S_ID, 24, e->s_id);
  set_field(entry->bytes, entry->care, CPL_LOGIN_SLOT, 16, e->slot);
  return entry;
}

static void seq_entry_fields(ref_completion_t *entry, const seq_t *s) {
  set_field(entry->bytes, entry->care, CPL_SEQ_ID, 8, s->seq_id);
}

static seq_t *oldest_open(exch_t *e) {
  seq_t *best = NULL;
  int i;
  for (i = 0; i < OPEN_PER_EXCH_MAX; i++) {
    seq_t *s = &e->seq[i];
    if (s->used && (best == NULL || s->order < best->order)) best = s;
  }
  return best;
}

static seq_t *youngest_open(exch_t *e) {
  seq_t *best = NULL;
  int i;
  for (i = 0; i < OPEN_PER_EXCH_MAX; i++) {
    seq_t *s = &e->seq[i];
    if (s->used && (best == NULL || s->order > best->order)) best = s;
  }
  return best;
}

/* ---- Sequence ends ------------------------------------------------------ */
/* A place keeps the SEQ_ID and next SEQ_CNT of the sequence that ended in
 * it. The held delivery wrote its record when it was held. */
static void end_record(exch_t *e, const seq_t *s, int how) {
  record_t *r;
  if (s == &e->held) return;
  r = &e->rec[s - e->seq];
  r->valid = 1;
  r->seq_id = s->seq_id;
  r->next_cnt = s->exp_cnt;
  r->how = how;
  r->age = ++order_serial;
}

/* A sequence that ends while a frame is in its window does not lift a
 * limit that the frame met at its header pass */
static void release_ssb(exch_t *e, seq_t *s) {
  if (!s->used) return;
  if (!quiet) {
    open_sequences--;
    if (logins[e->slot].open > 0) logins[e->slot].open--;
    if (win.open) {
      win.lifted_total++;
      if (e->slot == win.slot) win.lifted_login++;
      if (win.exch >= 0 && e == &exchs[win.exch]) win.lifted_exch++;
    }
  }
  s->used = 0;
}

/* The exchange's next offset starts at zero and moves only when a sequence
 * whose frames carry a relative offset ends */
static void finish_seq(exch_t *e, seq_t *s, int how) {
  if (!s->used) return;
  if (s->offset_set) e->next_offset = s->exp_offset;
  end_record(e, s, how);
  release_ssb(e, s);
}

/* A span that reaches the low span joins it, and the island too once they
 * meet; any other span widens the island. A join leaves no sequence above
 * an island. */
static void take_span(exch_t *e, uint32_t start, uint32_t stop) {
  int i;
  if (start <= e->low_end) {
    if (stop > e->low_end) e->low_end = stop;
    if (e->isle_end != 0 && e->low_end >= e->isle_start) {
      if (e->isle_end > e->low_end) e->low_end = e->isle_end;
      e->isle_start = 0;
      e->isle_end = 0;
      for (i = 0; i < OPEN_PER_EXCH_MAX; i++) e->seq[i].above = 0;
    }
  } else if (e->isle_end == 0) {
    e->isle_start = start;
    e->isle_end = stop;
  } else {
    if (start < e->isle_start) e->isle_start = start;
    if (stop > e->isle_end) e->isle_end = stop;
  }
}

/* A sequence that ends hands the span of its later frames to the record */
static void take_pending(exch_t *e, seq_t *s) {
  if (s == NULL || s->span_end == 0) return;
  take_span(e, s->span_start, s->span_end);
  s->span_start = 0;
  s->span_end = 0;
}

static int record_match(const exch_t *e, uint8_t seq_id) {
  int i;
  for (i = 0; i < OPEN_PER_EXCH_MAX; i++)
    if (e->rec[i].valid && e->rec[i].seq_id == seq_id) return 1;
  return 0;
}

/* The sequence that ended last timed out, and nothing came after it */
static int after_timeout(const exch_t *e) {
  const record_t *youngest = NULL;
  int i;
  for (i = 0; i < OPEN_PER_EXCH_MAX; i++) {
    const record_t *r = &e->rec[i];
    if (r->valid && (youngest == NULL || r->age > youngest->age)) youngest = r;
  }
  return youngest != NULL && youngest->how == ENDED_TIMEOUT &&
         youngest->next_cnt == e->next_cnt;
}

/* Place a new sequence takes: a clean one, else beside the open one, else
 * the older record */
static seq_t *free_place(exch_t *e) {
  int i;
  for (i = 0; i < OPEN_PER_EXCH_MAX; i++)
    if (!e->seq[i].used && !e->rec[i].valid) return &e->seq[i];
  if (e->seq[0].used) return &e->seq[1];
  if (e->seq[1].used) return &e->seq[0];
  return e->rec[0].age < e->rec[1].age ? &e->seq[0] : &e->seq[1];
}

static void close_all_silently(exch_t *e) {
  int i;
  for (i = 0; i < OPEN_PER_EXCH_MAX; i++)
    finish_seq(e, &e->seq[i], ENDED_DISCARDED);
  release_ssb(e, &e->held);
}

/* The exchange ends at the completion of its last sequence. Other open
 * sequences stay open and end by timeout or close. */
static void end_exchange(exch_t *e) {
  if (e->state != EX_OPEN) return;
  e->state = EX_ENDED;
  /* a frame replayed after an abort must not touch a reused tag way */
  if (!quiet) tag_delete(e);
}

static void deliver(int id, seq_t *s, int how) {
  exch_t *e = &exchs[id];
  ref_completion_t *entry = exch_entry(REF_CPL_SEQ_DELIVERED, id);
  unsigned flags = 0;
  int ends = (s->end_flags & REF_RXF_LAST_SEQ) != 0;
  seq_entry_fields(entry, s);
  if (s->loss) flags |= REF_FLAG_LOSS;
  if (ends) flags |= REF_FLAG_LAST_SEQ | REF_FLAG_EXCH_ENDED;
  if (s->end_flags & REF_RXF_SEQ_INIT) flags |= REF_FLAG_SEQ_INIT;
  if (s->dest == REF_DEST_RING) flags |= REF_FLAG_RING;
  set_field(entry->bytes, entry->care, CPL_FLAGS, 6, flags);
  if (s->first_care)
    set_field(entry->bytes, entry->care, CPL_SEQ_CNT_FIRST, 16, s->first_cnt);
  set_field(entry->bytes, entry->care, CPL_SEQ_CNT_LAST, 16, s->last_cnt);
  set_field(entry->bytes, entry->care, CPL_BYTES, 32, s->bytes);
  if (s->dest == REF_DEST_RING && s->last_slot >= 0)
    set_field(entry->bytes, entry->care, CPL_SLOT, 16, (unsigned)s->last_slot);
  entry->sequence = s->serial;
  e->delivered_valid = 1;
  e->delivered_seq_id = s->seq_id;
  e->delivered_next_cnt = s->exp_cnt;
  finish_seq(e, s, how);
}

/* The held delivery goes out once no earlier sequence is open */
static void release_held(int id) {
  exch_t *e = &exchs[id];
  int i;
  if (!e->held.used || !exch_active(e)) return;
  for (i = 0; i < OPEN_PER_EXCH_MAX; i++)
    if (e->seq[i].used && e->seq[i].order < e->held.order) return;
  deliver(id, &e->held, ENDED_DELIVERED);
}

static void discard_seq(int id, seq_t *s, int how) {
  ref_completion_t *entry = exch_entry(REF_CPL_SEQ_DISCARDED, id);
  seq_entry_fields(entry, s);
  entry->sequence = s->serial;
  finish_seq(&exchs[id], s, how);
}

/* Discard Exchange: every open and held sequence goes, oldest first. The
 * open sequences still here are not the one whose loss discards the
 * exchange, so each keeps its SSB until the abort, close or termination,
 * and its end frees no SSB for a frame in its window. */
static void discard_exchange(int id) {
  exch_t *e = &exchs[id];
  e->state = EX_DISCARDING;
  for (;;) {
    seq_t *next = oldest_open(e);
    if (e->held.used && (next == NULL || e->held.order < next->order))
      next = &e->held;
    if (next == NULL) return;
    discard_seq(id, next, ENDED_DISCARDED);
    if (next != &e->held && !quiet) {
      e->kept_ssbs++;
      kept_ssbs++;
      if (win.open) win.lifted_total--;
    }
  }
}

/* The abort, close or termination returns the kept SSBs */
static void release_kept(exch_t *e) {
  if (e->kept_ssbs == 0) return;
  kept_ssbs -= e->kept_ssbs;
  if (win.open) win.lifted_total += e->kept_ssbs;
  e->kept_ssbs = 0;
}

static void loss_entry(int id, const loss_t *l) {
  ref_completion_t *entry = exch_entry(REF_CPL_LOSS, id);
  if (l->reason_care)
    set_field(entry->bytes, entry->care, CPL_REASON, 8, (unsigned)l->reason);
  if (l->seq_id_care)
    set_field(entry->bytes, entry->care, CPL_SEQ_ID, 8, (unsigned)l->seq_id);
  if (l->range_care) {
    set_field(entry->bytes, entry->care, CPL_SEQ_CNT_FIRST, 16, l->first);
    set_field(entry->bytes, entry->care, CPL_SEQ_CNT_LAST, 16, l->last);
  }
}

static loss_t loss_of(int reason, const seq_t *s, uint16_t first,
                      uint16_t last, int range_care) {
  loss_t l;
  memset(&l, 0, sizeof(l));
  l.reason = reason;
  l.reason_care = 1;
  l.seq_id = s != NULL ? s->seq_id : 0;
  l.seq_id_care = s != NULL;
  l.first = first;
  l.last = last;
  l.range_care = range_care;
  l.report = 1;
  return l;
}

/* A loss of sequence s (NULL for a loss no open sequence owns): reported
 * once, then the policy. Under Process every loss is reported; a discarding
 * sequence and a discarding exchange report nothing more. */
static void loss_found(int id, seq_t *s, const loss_t *l) {
  exch_t *e = &exchs[id];
  if (!exch_active(e)) return;
  if (e->policy == REF_POLICY_DISCARD_SEQ && s != NULL && s->discarding)
    return;
  if (l->report) loss_entry(id, l);
  if (s != NULL) s->loss = 1;
  if (e->policy == REF_POLICY_DISCARD_SEQ) {
    if (s != NULL) s->discarding = 1;
  } else if (e->policy == REF_POLICY_DISCARD_EXCH) {
    if (s != NULL) discard_seq(id, s, ENDED_DISCARDED);
    discard_exchange(id);
  }
}

/* Sequence s ends with its tail missing (timeout, later start, close) */
static void end_with_loss(int id, seq_t *s, const loss_t *l, int how) {
  exch_t *e = &exchs[id];
  loss_found(id, s, l);
  if (!exch_active(e) || !s->used) return;
  if (e->policy == REF_POLICY_PROCESS)
    deliver(id, s, how);
  else
    discard_seq(id, s, how);
  release_held(id);
}

/* Continuously increasing mode: a frame that starts a sequence ends the open
 * one with the range before it, reported also when it is discarding */
static void end_by_start(int id, seq_t *s, uint16_t last) {
  loss_t l = loss_of(REF_LOSS_GAP, s, s->exp_cnt, last, 1);
  if (s->discarding) {
    loss_entry(id, &l);
    discard_seq(id, s, ENDED_DISCARDED);
    return;
  }
  end_with_loss(id, s, &l, ENDED_DISCARDED);
}

/* End of sequence s at its end-of-sequence frame */
static void complete(int id, seq_t *s) {
  exch_t *e = &exchs[id];
  seq_t *older = oldest_open(e);
  int ends = (s->end_flags & REF_RXF_LAST_SEQ) != 0;
  if (s->loss) {
    if (e->policy == REF_POLICY_PROCESS)
      deliver(id, s, ENDED_DELIVERED);
    else
      discard_seq(id, s, ENDED_DISCARDED);
  } else if (e->policy == REF_POLICY_DISCARD_EXCH && older != NULL &&
             older != s && older->order < s->order) {
    end_record(e, s, ENDED_DELIVERED);
    e->held = *s;
    s->used = 0;
  } else {
    deliver(id, s, ENDED_DELIVERED);
    release_held(id);
  }
  if (ends) end_exchange(e);
}

/* Quiesced as for an abort, so the entry follows every accepted byte. The
 * ABORTED entry of an aborting exchange was issued at the abort and stays
 * ahead of this one. Only an ABORTED held behind an active transmit sequence
 * is replaced, by the transmit model. */
static void terminate_exchange(int id) {
  exch_t *e = &exchs[id];
  ref_completion_t *entry;
  e->state = EX_TERMINATED;
  tag_delete(e);
  close_all_silently(e);
  release_kept(e);
  entry = exch_entry(REF_CPL_TERMINATED, id);
  entry->whole_exch = 1;
  if (e->buf_valid) entry->buffer_exch = id;
  if (!quiet) ref_tx_quiesce(id);
}

static void abort_exchange(int id) {
  exch_t *e = &exchs[id];
  ref_completion_t *entry;
  if (e->state == EX_ABORTING || e->state == EX_TERMINATED ||
      e->state == EX_CLOSED)
    return;
  e->state = EX_ABORTING;
  tag_delete(e);
  close_all_silently(e);
  release_kept(e);
  entry = exch_entry(REF_CPL_ABORTED, id);
  entry->whole_exch = 1;
  if (e->buf_valid) entry->buffer_exch = id;
  set_field(entry->bytes, entry->care, CPL_FLAGS + 6, 1,
            (uint64_t)e->delivered_valid);
  if (e->delivered_valid) {
    set_field(entry->bytes, entry->care, CPL_SEQ_ID, 8, e->delivered_seq_id);
    set_field(entry->bytes, entry->care, CPL_SEQ_CNT_FIRST, 16,
              e->delivered_next_cnt);
  }
  if (e->highest_valid)
    set_field(entry->bytes, entry->care, CPL_SEQ_CNT_LAST, 16,
              e->highest_cnt);
  if (!quiet) ref_tx_quiesce(id);
}

/* ---- Unsolicited ring --------------------------------------------------- */
static int uns_fill(const ref_header_t *h, int kind, int exch,
                    const uint8_t *payload, unsigned length) {
  uns_entry_t *item;
  ref_uns_slot_t *slot;
  unsigned mask = (1u << uns_log2) - 1;
  unsigned index = (unsigned)(uns_produced & mask);
  uint8_t *desc;
  uint8_t *care;
  uint16_t flags = (uint16_t)((h->flags & 0x7FF) | (h->sof_initiate ? 0x800 : 0));
  if (uns_tail == uns_cap) {
    if (uns_head > 0) {
      memmove(uns_queue, uns_queue + uns_head,
              (uns_tail - uns_head) * sizeof(*uns_queue));
      uns_tail -= uns_head;
      uns_head = 0;
    }
    if (uns_tail == uns_cap) {
      uns_cap = uns_cap ? uns_cap * 2 : 64;
      uns_queue = (uns_entry_t *)realloc(uns_queue, uns_cap * sizeof(*uns_queue));
    }
  }
  item = &uns_queue[uns_tail++];
  memset(item, 0, sizeof(*item));
  slot = &item->slot;
  slot->slot = index;
  slot->pass = (unsigned)(uns_produced >> uns_log2);
  slot->exch = exch;
  slot->length = length;
  item->payload = (uint8_t *)malloc(length ? length : 1);
  if (length) memcpy(item->payload, payload, length);
  desc = slot->desc;
  care = slot->desc_care;
  set_field(desc, care, DESC_HEADER + 184, 8, h->r_ctl);
  set_field(desc, care, DESC_HEADER + 160, 24, h->d_id);
  set_field(desc, care, DESC_HEADER + 152, 8, h->cs_ctl);
  set_field(desc, care, DESC_HEADER + 128, 24, h->s_id);
  set_field(desc, care, DESC_HEADER + 120, 8, h->type);
  set_field(desc, care, DESC_HEADER + 96, 24, h->f_ctl);
  set_field(desc, care, DESC_HEADER + 88, 8, h->seq_id);
  set_field(desc, care, DESC_HEADER + 80, 8, h->df_ctl);
  set_field(desc, care, DESC_HEADER + 64, 16, h->seq_cnt);
  set_field(desc, care, DESC_HEADER + 48, 16, h->ox_id);
  set_field(desc, care, DESC_HEADER + 32, 16, h->rx_id);
  set_field(desc, care, DESC_HEADER + 0, 32, h->parameter);
  set_field(desc, care, DESC_LENGTH, 16, length);
  if (exch < 0) set_field(desc, care, DESC_RX_ID, 16, 0xFFFF);
  set_field(desc, care, DESC_FLAGS, 12, flags);
  set_field(desc, care, DESC_STATUS, 4, 0);
  set_field(desc, care, DESC_CLASS, 2, (unsigned)kind);
  uns_produced++;
  return (int)index;
}

int ref_next_uns_slot(ref_uns_slot_t *slot) {
  if (uns_head == uns_tail) return 0;
  free(uns_popped_payload);
  uns_popped_payload = uns_queue[uns_head].payload;
  *slot = uns_queue[uns_head].slot;
  slot->payload = uns_popped_payload;
  uns_head++;
  return 1;
}

int ref_pending_uns_slots(void) { return (int)(uns_tail - uns_head); }

int ref_next_completion(ref_completion_t *entry) {
  if (cpl_head == cpl_tail) return 0;
  *entry = cpl_queue[cpl_head++];
  return 1;
}

/* ---- Host commands ------------------------------------------------------ */
static int exch_by_index(uint16_t rx_id) {
  int i;
  if (rx_id >= exch_count) return NO_ID;
  for (i = 0; i < exch_ids; i++)
    if (exchs[i].live && exchs[i].rx_id == rx_id) return i;
  return NO_ID;
}

static ref_completion_t *command_entry(const ref_command_t *c, int error) {
  ref_completion_t *entry = cpl_push(
      error ? REF_CPL_COMMAND_ERROR : REF_CPL_COMMAND_DONE, REF_STREAM_COMMAND,
      NO_ID);
  if (!c->entry_read_error) {
    set_field(entry->bytes, entry->care, CPL_CMD_TAG, 32, c->tag);
    set_field(entry->bytes, entry->care, CPL_CMD_OPCODE, 8, c->opcode);
    entry->tag = c->tag;
    entry->tag_care = 1;
  }
  if (error) set_field(entry->bytes, entry->care, CPL_REASON, 8, (unsigned)error);
  return entry;
}

int ref_command(const ref_command_t *c) {
  int id;
  int error = REF_CMDERR_NONE;
  op_serial++;
  if (c->entry_read_error) {
    command_entry(c, REF_CMDERR_READ);
    return REF_CMDERR_READ;
  }
  if (c->opcode != REF_CMD_POST_BUFFER && c->opcode != REF_CMD_ABORT_EXCHANGE &&
      c->opcode != REF_CMD_CLOSE_EXCHANGE) {
    command_entry(c, REF_CMDERR_OPCODE);
    return REF_CMDERR_OPCODE;
  }

  /* faults in the order of the command ring rules */
  if (c->rx_id >= exch_count) error = REF_CMDERR_RX_ID;
  if (!error && c->opcode == REF_CMD_POST_BUFFER) {
    unsigned shift = c->page_shift & REF_CMD_PAGE_SHIFT_MASK;
    if (shift < 12 || shift > 16 || c->page_count == 0 ||
        c->first_offset >= (1u << shift) ||
        (uint64_t)c->first_offset + c->length >
            ((uint64_t)c->page_count << shift) ||
        (unsigned)c->scatter_base + c->page_count > SCATTER_ENTRIES)
      error = REF_CMDERR_RANGE;
    else if (c->list_read_error)
      error = REF_CMDERR_READ;
  }
  id = exch_by_index(c->rx_id);
  if (!error && id < 0) {
    error = REF_CMDERR_RX_ID;
    {
      int k;
      for (k = 0; k < exch_ids; k++)
        if (exchs[k].live && exchs[k].rx_id < 0)
          fprintf(stderr,
                  "cfx_ref_model: command names RX_ID %04x while exchange %d "
                  "has no RX_ID bound yet\n",
                  c->rx_id, k);
    }
  }
  if (!error && c->opcode == REF_CMD_POST_BUFFER) {
    exch_t *e = &exchs[id];
    unsigned i;
    if (e->state == EX_TERMINATED) {
      error = REF_CMDERR_TERMINATED;
    } else if (e->buf_valid) {
      error = REF_CMDERR_BUSY;
    } else {
      for (i = 0; i < c->page_count; i++)
        scatter[(c->scatter_base + i) & (SCATTER_ENTRIES - 1)] = c->pages[i];
      e->buf_valid = 1;
      e->buf_length = c->length;
      e->page_shift = c->page_shift & REF_CMD_PAGE_SHIFT_MASK;
      e->first_offset = c->first_offset;
      e->scatter_base = c->scatter_base;
      e->page_count = c->page_count;
      free(e->buf_pages);
      e->buf_pages = (uint64_t *)malloc(c->page_count * sizeof(uint64_t));
      memcpy(e->buf_pages, c->pages, c->page_count * sizeof(uint64_t));
    }
  }
  if (!error && c->opcode == REF_CMD_ABORT_EXCHANGE) {
    check_conflict(id, "ABORT_EXCHANGE");
    abort_exchange(id);
  }
  if (!error && c->opcode == REF_CMD_CLOSE_EXCHANGE && ref_tx_close(id))
    error = REF_CMDERR_BUSY;
  if (!error && c->opcode == REF_CMD_CLOSE_EXCHANGE) {
    exch_t *e = &exchs[id];
    loss_t l;
    seq_t *s;

    /* an open sequence found by the close is a loss, then its policy */
    while (exch_active(e) && (s = oldest_open(e)) != NULL) {
      l = loss_of(REF_LOSS_TIMEOUT, s, s->exp_cnt, s->exp_cnt, 1);
      end_with_loss(id, s, &l, ENDED_DISCARDED);
    }
    tag_delete(e);
    close_all_silently(e);
    release_kept(e);
    e->state = EX_CLOSED;
    e->live = 0;
    e->close_serial = op_serial;
    if (e->buf_valid) command_entry(c, error)->buffer_exch = id;
    else command_entry(c, error);
    return error;
  }
  command_entry(c, error);
  return error;
}

int ref_post_buffer(uint16_t rx_id, uint32_t tag, uint32_t length,
                    unsigned page_shift, uint32_t first_offset,
                    unsigned scatter_base, unsigned page_count,
                    const uint64_t *pages) {
  ref_command_t c;
  memset(&c, 0, sizeof(c));
  c.opcode = REF_CMD_POST_BUFFER;
  c.rx_id = rx_id;
  c.tag = tag;
  c.length = length;
  c.page_shift = (uint8_t)page_shift;
  c.first_offset = (uint16_t)first_offset;
  c.scatter_base = (uint16_t)scatter_base;
  c.page_count = (uint16_t)page_count;
  c.pages = pages;
  return ref_command(&c);
}

int ref_abort(uint16_t rx_id, uint32_t tag) {
  ref_command_t c;
  memset(&c, 0, sizeof(c));
  c.opcode = REF_CMD_ABORT_EXCHANGE;
  c.rx_id = rx_id;
  c.tag = tag;
  return ref_command(&c);
}

int ref_close(uint16_t rx_id, uint32_t tag) {
  ref_command_t c;
  memset(&c, 0, sizeof(c));
  c.opcode = REF_CMD_CLOSE_EXCHANGE;
  c.rx_id = rx_id;
  c.tag = tag;
  return ref_command(&c);
}

/* ---- Time --------------------------------------------------------------- */
uint32_t ref_tick_period(void) { return tick_period; }

void ref_race_frame(int on) { race_frame = on; }

void ref_set_timing(uint32_t slack, int reported) {
  report_slack = slack;
  frames_reported = reported;
}

static unsigned e_d_tov(const exch_t *e) { return LP_E_D_TOV(e->param); }

/* No timeout is reported at or before this cycle */
static uint64_t bound_low(const exch_t *e, const seq_t *s) {
  return s->time_low + (uint64_t)e_d_tov(e) * tick_period;
}

/* The timeout is reported by this cycle: E_D_TOV + 2 ticks, the service of
 * every other open sequence in the same slot, one more revolution when an
 * arm can miss its slot, and the completion write */
static uint64_t bound_high(const exch_t *e, const seq_t *s) {
  uint64_t others = open_sequences > 0 ? (uint64_t)open_sequences - 1 : 0;
  if ((uint64_t)s->peers > others) others = (uint64_t)s->peers;
  uint64_t limit = (uint64_t)(e_d_tov(e) + 2) * tick_period + WHEEL_SLOTS +
                   CHECK_SERVICE * others;
  if (tick_period < WHEEL_SLOTS) limit += (uint64_t)WHEEL_SLOTS * tick_period;
  return s->time_high + limit + report_slack;
}

static seq_t *find_seq(exch_t *e, uint8_t seq_id);

/* The frame between its header and end pass keeps its sequence alive. In
 * continuously increasing mode a frame that would start a sequence reads the
 * open one, so it counts for that one too. */
static int seq_active(int id, const seq_t *s) {
  exch_t *e = &exchs[id];
  if (s->in_flight) return 1;
  if (!win.open || win.exch != id) return 0;
  if (win.hdr.seq_id == s->seq_id) return 1;
  return win.kind == KIND_CONTEXT && !win.pre_drop && LP_SEQCNT_CI(e->param) &&
         find_seq(e, win.hdr.seq_id) == NULL;
}

static int timer_running(void) { return cfg.timer_built && tick_period != 0; }

/* A frame or command on an exchange whose sequence may or may not have timed
 * out by now: the block may take either order, so the test must avoid it */
static void check_conflict(int id, const char *what) {
  exch_t *e = &exchs[id];
  int i;
  if (!timer_running() || !exch_active(e)) return;
  for (i = 0; i < OPEN_PER_EXCH_MAX; i++) {
    seq_t *s = &e->seq[i];
    if (!s->used || seq_active(id, s)) continue;
    if (now_cycle > bound_low(e, s) && now_cycle <= bound_high(e, s)) {
      if (timing_conflicts++ == 0)
        snprintf(conflict_text, sizeof(conflict_text),
                 "%s of exchange %d at cycle %llu lands while SEQ_ID %02x may "
                 "time out (cycles %llu to %llu)",
                 what, id, (unsigned long long)now_cycle, s->seq_id,
                 (unsigned long long)bound_low(e, s) + 1,
                 (unsigned long long)bound_high(e, s));
    }
  }
}

int ref_timing_conflicts(char *text, size_t size) {
  int count = timing_conflicts;
  if (count && text != NULL) snprintf(text, size, "%s", conflict_text);
  timing_conflicts = 0;
  return count;
}

static void time_out(int id, seq_t *s) {
  exch_t *e = &exchs[id];
  loss_t l = loss_of(REF_LOSS_TIMEOUT, s, s->exp_cnt, s->exp_cnt, 1);
  timing_pending = 1;
  timing_not_before = bound_low(e, s);
  timing_not_after = bound_high(e, s);
  e->timeout_valid = 1;
  e->timeout_seq_id = s->seq_id;
  /* a transmit end can have set the next SEQ_CNT behind the sequence, and
   * the timeout moves it forward past the sequence again */
  if (LP_SEQCNT_CI(e->param) && e->cnt_started && cnt_ahead(s->exp_cnt, e->next_cnt))
    e->next_cnt = s->exp_cnt;
  take_pending(e, s);
  /* under Discard Sequence a discarding sequence still reports its timeout,
   * which covers the SEQ_CNTs up to the next flagged frame */
  if (e->policy == REF_POLICY_DISCARD_SEQ && s->discarding) loss_entry(id, &l);
  end_with_loss(id, s, &l, ENDED_TIMEOUT);
  timing_pending = 0;
}

void ref_advance_time(uint64_t cycle) {
  int id;
  if (cycle > now_cycle) now_cycle = cycle;
  if (!timer_running()) return;
  for (id = 0; id < exch_ids; id++) {
    exch_t *e = &exchs[id];
    int i;
    if (!e->live || !exch_active(e)) continue;
    for (i = 0; i < OPEN_PER_EXCH_MAX; i++)
      if (e->seq[i].used && e->seq[i].peers < open_sequences - 1)
        e->seq[i].peers = open_sequences - 1;
    /* oldest overdue sequence first */
    for (;;) {
      seq_t *due = NULL;
      for (i = 0; i < OPEN_PER_EXCH_MAX; i++) {
        seq_t *s = &e->seq[i];
        if (s->used && !seq_active(id, s) && now_cycle > bound_high(e, s) &&
            (due == NULL || s->order < due->order))
          due = s;
      }
      if (due == NULL || !exch_active(e)) break;
      time_out(id, due);
    }
  }
}

int ref_expire(int id, uint8_t seq_id, uint64_t cycle) {
  exch_t *e;
  int i;
  if (cycle > now_cycle) now_cycle = cycle;
  if (id < 0 || id >= exch_ids) {
    set_error("no exchange %d", id);
    return -1;
  }
  e = &exchs[id];
  if (!timer_running()) {
    set_error("no sequence times out while %s",
              cfg.timer_built ? "TICK_PERIOD is 0" : "the timer is not modeled");
    return -1;
  }
  for (i = 0; i < OPEN_PER_EXCH_MAX; i++) {
    seq_t *s = &e->seq[i];
    if (!s->used || s->seq_id != seq_id) continue;
    if (seq_active(id, s)) {
      set_error("SEQ_ID %02x timed out under a frame that is arriving", seq_id);
      return -1;
    }
    if (now_cycle <= bound_low(e, s)) {
      set_error("SEQ_ID %02x timed out at cycle %llu, before the bound %llu "
                "(E_D_TOV %u ticks of %u cycles after cycle %llu)",
                seq_id, (unsigned long long)now_cycle,
                (unsigned long long)bound_low(e, s) + 1, e_d_tov(e),
                tick_period, (unsigned long long)s->time_low);
      return -1;
    }
    time_out(id, s);
    return 0;
  }
  set_error("SEQ_ID %02x has no open sequence to time out", seq_id);
  return -1;
}

int ref_timeout_window(int id, uint64_t *first, uint64_t *last) {
  exch_t *e;
  int i;
  int found = 0;
  *first = 0;
  *last = 0;
  if (id < 0 || id >= exch_ids || !timer_running()) return 0;
  e = &exchs[id];
  if (!exch_active(e)) return 0;
  for (i = 0; i < OPEN_PER_EXCH_MAX; i++) {
    seq_t *s = &e->seq[i];
    if (!s->used) continue;
    if (!found || bound_low(e, s) + 1 < *first) *first = bound_low(e, s) + 1;
    if (!found || bound_high(e, s) > *last) *last = bound_high(e, s);
    found = 1;
  }
  return found;
}

int ref_last_timeout(int id) {
  if (id < 0 || id >= exch_ids || !exchs[id].timeout_valid) return -1;
  return exchs[id].timeout_seq_id;
}

/* The last transfer of the frame modeled last was taken */
void ref_frame_taken(uint64_t cycle) {
  exch_t *e;
  int i;
  if (cycle > now_cycle) now_cycle = cycle;
  if (touched_exch < 0) return;
  e = &exchs[touched_exch];
  for (i = 0; i < OPEN_PER_EXCH_MAX; i++) {
    seq_t *s = &e->seq[i];
    if (s->used && s->serial == touched_serial) {
      s->time_high = now_cycle;
      s->in_flight = 0;
    }
  }
  if (e->held.used && e->held.serial == touched_serial) e->held.in_flight = 0;
  touched_exch = NO_ID;
}

/* A frame reached sequence s. A race frame has been received whole. */
static void touch(int id, seq_t *s) {
  s->time_high = now_cycle;
  s->in_flight = frames_reported && !race_frame;
  if (!s->in_flight) return;
  touched_exch = id;
  touched_serial = s->serial;
}

/* ---- Received frames ---------------------------------------------------- */
static int frame_kind(const ref_header_t *h) {
  int exch_ctx = h->flags & REF_RXF_EXCH_CTX;
  if (h->r_ctl == 0x81 && !exch_ctx) return KIND_ABTS;
  if ((h->r_ctl >> 4) == 0 && h->type == fcp_type && !exch_ctx)
    return KIND_CONTEXT;
  return KIND_FIRMWARE;
}

static seq_t *find_seq(exch_t *e, uint8_t seq_id) {
  int i;
  for (i = 0; i < OPEN_PER_EXCH_MAX; i++)
    if (e->seq[i].used && e->seq[i].seq_id == seq_id) return &e->seq[i];
  return NULL;
}

static uint16_t first_expected(const exch_t *e) {
  if (LP_SEQCNT_CI(e->param) && e->cnt_started) return e->next_cnt;
  return 0;
}

/* The range from offset, up to the smaller of RX_SIZE and MAX_PAYLOAD,
 * holds no recorded byte. With another sequence open, whose later bytes the
 * record does not hold, the range must lie below the island and that
 * sequence above it. */
static int range_clear(const exch_t *e, uint32_t offset, uint32_t own_end,
                       const seq_t *other) {
  uint64_t end = (uint64_t)offset + min_u(LP_RX_SIZE(e->param), cfg.max_payload);
  int below = e->isle_end != 0 && end <= e->isle_start;
  if (offset < e->low_end || own_end > offset) return 0;
  if (other != NULL) return other->above && below;
  return e->isle_end == 0 || offset >= e->isle_end || below;
}

/* Cut-through at the header pass: the frame matches what is expected and
 * its range holds no byte accepted before it */
static void decide_cut(window_t *w) {
  const ref_header_t *h = &w->hdr;
  exch_t *e;
  seq_t *s;
  int rel = (h->flags & REF_RXF_REL_OFF) != 0;
  seq_t *other = NULL;
  int i;
  w->cut = 0;
  if (w->kind != KIND_CONTEXT || w->pre_drop || w->lookup != LU_EXCH) return;
  e = &exchs[w->exch];
  if (e->state != EX_OPEN || !e->buf_valid || LP_RANDOM_OFFSET(e->param))
    return;
  s = find_seq(e, h->seq_id);
  if (s != NULL) {
    if (s->discarding || s->dest != REF_DEST_DATA || h->sof_initiate ||
        h->seq_cnt != s->exp_cnt)
      return;
    if (rel && s->offset_set && h->parameter != s->exp_offset) return;
    for (i = 0; i < OPEN_PER_EXCH_MAX; i++)
      if (&e->seq[i] != s && e->seq[i].used) other = &e->seq[i];
    if (!range_clear(e, rel ? h->parameter : s->running, s->span_end, other))
      return;
    w->cut = 1;
    w->cut_offset = rel ? h->parameter : s->running;
    return;
  }
  if (!h->sof_initiate || exch_open_count(e) != 0 ||
      h->seq_cnt != first_expected(e))
    return;
  if (rel ? h->parameter != e->next_offset : e->next_offset != 0) return;
  if (!range_clear(e, rel ? h->parameter : 0, 0, NULL)) return;
  w->cut = 1;
  w->cut_offset = rel ? h->parameter : 0;
}

void ref_rx_begin(const ref_header_t *header) {
  window_t *w = &win;
  const ref_header_t *h;
  int slot;
  memset(w, 0, sizeof(*w));
  w->open = 1;
  w->hdr = *header;
  h = &w->hdr;
  w->serial = ++op_serial;
  w->kind = frame_kind(h);
  w->exch = NO_ID;
  w->old_exch = NO_ID;
  w->forwarded = 1;
  if (w->kind == KIND_FIRMWARE) return;
  if ((h->d_id & 0xFFFFFF) != port_id) {
    w->pre_drop = REF_DROP_D_ID;
    w->forwarded = 0;
    return;
  }
  if (h->ox_id == 0xFFFF) {
    w->pre_drop = REF_DROP_OX_ID;
    w->forwarded = 0;
    return;
  }
  slot = ref_login_slot(h->s_id);
  if (slot < 0) {
    w->pre_drop = REF_DROP_NO_LOGIN;
    return;
  }
  w->slot = (unsigned)slot;
  w->gen = logins[slot].gen;
  if (h->rx_id != 0xFFFF) {
    int id = exch_by_index(h->rx_id);
    if (id >= 0 && exchs[id].s_id == (h->s_id & 0xFFFFFF) &&
        exchs[id].ox_id == h->ox_id &&
        !login_current(exchs[id].slot, exchs[id].gen)) {
      /* the exchange of a stale login: every frame of it, ABTS included */
      w->lookup = LU_NONE;
      w->pre_drop = REF_DROP_NO_LOGIN;
    } else if (id < 0 || exchs[id].s_id != (h->s_id & 0xFFFFFF) ||
               exchs[id].ox_id != h->ox_id) {
      if (id < 0 && h->rx_id < exch_count) {
        int k;
        for (k = 0; k < exch_ids; k++)
          if (exchs[k].live && exchs[k].rx_id < 0)
            fprintf(stderr,
                    "cfx_ref_model: frame names RX_ID %04x while exchange %d "
                    "has no RX_ID bound yet\n",
                    h->rx_id, k);
      }
      w->lookup = LU_NONE;
      if (w->kind == KIND_CONTEXT) w->pre_drop = REF_DROP_RX_ID;
    } else {
      w->lookup = LU_EXCH;
      w->exch = id;
    }
  } else {
    unsigned set = ref_tag_set(h->s_id, h->ox_id, cfg.exch_log2);
    int way = tag_find(set, (unsigned)slot, h->ox_id);
    int first = (h->flags & REF_RXF_FIRST_SEQ) != 0;
    w->tag_set = set;
    if (way >= 0) {
      tag_way_t *tag = tag_at(set, way);
      if (login_current(tag->slot, tag->gen)) {
        w->lookup = LU_EXCH;
        w->exch = tag->exch;
      } else if (first && w->kind == KIND_CONTEXT) {
        w->lookup = LU_REPLACE;
        w->old_exch = tag->exch;
        w->tag_way = way;
      } else {
        w->lookup = LU_NONE;
        w->pre_drop = REF_DROP_NO_LOGIN;
      }
    } else if (first && w->kind == KIND_CONTEXT) {
      w->lookup = LU_OPEN;
      w->tag_way = tag_free_place(set);
      if (w->tag_way < 0) w->refuse = REF_REFUSE_TABLE_FULL;
    } else {
      w->lookup = LU_NONE;
      if (w->kind == KIND_CONTEXT) w->pre_drop = REF_DROP_NO_EXCHANGE;
    }
    if ((w->lookup == LU_OPEN || w->lookup == LU_REPLACE) && !w->refuse &&
        (unsigned)ref_live_exchanges() >= exch_count)
      w->refuse = REF_REFUSE_NO_ESB;
  }
  if (w->lookup == LU_EXCH) {
    exch_t *e = &exchs[w->exch];
    if (!race_frame) check_conflict(w->exch, "frame");
    e->window++;
    w->buf_valid = e->buf_valid;
  }
  decide_cut(w);
  win_ranges.count = 0;
  if (w->cut) {
    exch_t *e = &exchs[w->exch];
    uint32_t limit = min_u(LP_RX_SIZE(e->param), cfg.max_payload);
    uint32_t i;
    if ((uint64_t)w->cut_offset + limit > e->buf_length)
      limit = e->buf_length > w->cut_offset ? e->buf_length - w->cut_offset : 0;
    for (i = 0; i < limit; i++)
      range_add(&win_ranges, buffer_addr(e, w->cut_offset + i), 1, 0);
  }
}

static int finish_drop(ref_verdict_t *v, int reason) {
  drop_counts[reason]++;
  v->drop = reason;
  return reason;
}

/* A rejected cut-through frame may have written from its expected offset at
 * most the smallest of its payload length, RX_SIZE and MAX_PAYLOAD */
static void apply_tolerance(const window_t *w, unsigned limit) {
  exch_t *e;
  if (!w->cut || w->exch < 0) return;
  e = &exchs[w->exch];
  limit = min_u(limit, w->length);
  limit = min_u(limit, min_u(LP_RX_SIZE(e->param), cfg.max_payload));
  tolerate(w->exch, e, w->hdr.seq_id, w->cut_offset, limit);
}

static int cnt_behind(uint16_t a, uint16_t b) {
  return a != b && !cnt_ahead(a, b);
}

/* The exchange's next SEQ_CNT and the highest SEQ_CNT received */
static void advance(exch_t *e, uint16_t cnt) {
  if (!e->cnt_started || !cnt_behind(cnt, e->next_cnt))
    e->next_cnt = (uint16_t)(cnt + 1);
  e->cnt_started = 1;
  if (!e->highest_valid || cnt_ahead(cnt, e->highest_cnt))
    e->highest_cnt = cnt;
  e->highest_valid = 1;
}

/* Frame of a discarding sequence: dropped, counted as received */
static int discard_frame(int id, seq_t *s, ref_verdict_t *v) {
  const ref_header_t *h = &win.hdr;
  exch_t *e = &exchs[id];
  s->exp_cnt = (uint16_t)(h->seq_cnt + 1);
  s->parked = 0;
  touch(id, s);
  advance(e, h->seq_cnt);
  apply_tolerance(&win, min_u(LP_RX_SIZE(e->param), cfg.max_payload));
  finish_drop(v, REF_DROP_DISCARD);
  if (h->flags & REF_RXF_END_SEQ) {
    s->end_flags = h->flags;
    take_pending(e, s);
    discard_seq(id, s, ENDED_DISCARDED);
    if (h->flags & REF_RXF_LAST_SEQ) end_exchange(e);
  }
  return REF_DROP_DISCARD;
}

static int discard_exchange_frame(int id, ref_verdict_t *v) {
  exch_t *e = &exchs[id];
  apply_tolerance(&win, min_u(LP_RX_SIZE(e->param), cfg.max_payload));
  return finish_drop(v, REF_DROP_DISCARD);
}

/* The frame whose loss discarded the exchange: counted as received, so the
 * highest SEQ_CNT of ABORTED includes it */
static int discarded_by_frame(int id, ref_verdict_t *v) {
  advance(&exchs[id], win.hdr.seq_cnt);
  return discard_exchange_frame(id, v);
}

/* Sequence rules for a frame of exchange id; the frame is the one in win */
static int sequence_frame(int id, const uint8_t *payload, unsigned length,
                          int opens_exchange, ref_verdict_t *v) {
  window_t *w = &win;
  const ref_header_t *h = &w->hdr;
  exch_t *e = &exchs[id];
  uint64_t p = e->param;
  int ci = LP_SEQCNT_CI(p);
  int random = LP_RANDOM_OFFSET(p);
  int rel = (h->flags & REF_RXF_REL_OFF) != 0;
  int sof = h->sof_initiate != 0;
  unsigned fill = (h->flags >> REF_RXF_FILL_SHIFT) & 3;
  unsigned data_length = length > fill ? length - fill : 0;
  unsigned limit = min_u(LP_RX_SIZE(p), cfg.max_payload);
  uint16_t cnt = h->seq_cnt;
  seq_t *s = find_seq(e, h->seq_id);
  int was_parked = s != NULL && s->parked;
  int ended_open = 0;
  int ended_parked = 0;
  int opening = 0;
  int restart = 0;
  int gap = 0;
  int reject = 0;
  int loss_reason = 0;
  uint32_t offset;
  loss_t l;

  /* ---- frame of an open sequence ---- */
  if (s != NULL) {
    if (cnt_behind(cnt, s->exp_cnt)) return finish_drop(v, REF_DROP_DUPLICATE);

    /* normal mode: every first frame has SEQ_CNT 0, so this is a copy */
    if (sof && !ci) return finish_drop(v, REF_DROP_DUPLICATE);
    if (sof) {
      /* the open sequence lost its tail */
      ended_parked = s->parked;
      take_pending(e, s);
      end_by_start(id, s, (uint16_t)(cnt - 1));
      ended_open = 1;
      if (!exch_active(e)) return discarded_by_frame(id, v);
      s = NULL;
      restart = 1;
    } else if (s->discarding) {
      return discard_frame(id, s, v);
    } else if (cnt != s->exp_cnt) {
      l = loss_of(REF_LOSS_GAP, s, s->exp_cnt, (uint16_t)(cnt - 1), 1);
      loss_found(id, s, &l);
      if (!exch_active(e)) return discarded_by_frame(id, v);
      if (s->discarding) return discard_frame(id, s, v);
      gap = 1;
    }
  }

  /* ---- frame that opens a sequence ---- */
  if (s == NULL) {
    uint16_t first = first_expected(e);
    int refused_match =
        !sof && e->refused_valid && e->refused_seq_id == h->seq_id;
    int reported = 0;
    int split_known = 0;
    uint16_t split = cnt;
    int limit_hit;

    /* stale frames of ended sequences; a later frame of the refused SEQ_ID
     * is that sequence, so it opens when it can and meets the limit again */
    if (!restart && !refused_match) {
      if (!sof && record_match(e, h->seq_id))
        return finish_drop(v, REF_DROP_STALE);
      if (ci && e->cnt_started && cnt_behind(cnt, e->next_cnt))
        return finish_drop(v, REF_DROP_STALE);
      if (!ci && cnt_behind(cnt, first))
        return finish_drop(v, REF_DROP_DUPLICATE);
    }

    /* continuously increasing mode: the start ends the open sequence; an
     * unflagged one splits the missing range, its own sequence taking the
     * last SEQ_CNT. Under Discard Exchange an unflagged start opens beside
     * it and discards the exchange with its own loss. */
    if (!restart && ci && (sof || e->policy != REF_POLICY_DISCARD_EXCH)) {
      seq_t *open = youngest_open(e);
      if (open != NULL) {
        if (!sof && cnt_ahead(cnt, open->exp_cnt)) {
          split = (uint16_t)(cnt - 1);
          split_known = 1;
        } else if (!sof) {
          split = open->exp_cnt;
        }
        ended_parked = open->parked;
        take_pending(e, open);
        end_by_start(id, open, (uint16_t)(split - 1));
        ended_open = 1;
        if (!exch_active(e)) return discarded_by_frame(id, v);
        if (!sof && !refused_match) {
          l = loss_of(REF_LOSS_FIRST_MISSING, NULL, split, (uint16_t)(cnt - 1),
                      1);
          l.seq_id = h->seq_id;
          l.seq_id_care = 1;
          loss_entry(id, &l);
          reported = 1;
        }
      }
    }

    /* gaps against the exchange's next SEQ_CNT, before the limits; an
     * unflagged frame at the next SEQ_CNT reports an empty range */
    if (!restart && !ended_open && ci &&
        (cnt != first || (!sof && !refused_match))) {
      if (sof) {
        seq_t *youngest = youngest_open(e);
        if (youngest != NULL) {
          l = loss_of(REF_LOSS_GAP, youngest, youngest->exp_cnt,
                      (uint16_t)(cnt - 1), 1);
          take_pending(e, youngest);
          end_with_loss(id, youngest, &l, ENDED_DISCARDED);
        } else if (!after_timeout(e)) {
          l = loss_of(REF_LOSS_GAP, NULL, first, (uint16_t)(cnt - 1), 1);
          loss_found(id, NULL, &l);
        }
      } else if (!refused_match) {
        l = loss_of(REF_LOSS_FIRST_MISSING, NULL, first, (uint16_t)(cnt - 1),
                    1);
        l.seq_id = h->seq_id;
        l.seq_id_care = 1;
        loss_entry(id, &l);
        reported = 1;
      }
      if (!exch_active(e)) return discarded_by_frame(id, v);
    }

    /* limits; a refused sequence is a loss reported once */
    limit_hit = exch_open_count(e) + w->lifted_exch >=
                    (int)min_u(OPEN_PER_EXCH_MAX, LP_OPEN_PER_EXCH(p)) ||
                logins[e->slot].open + w->lifted_login >=
                    (int)LP_CONCURRENT(p) ||
                open_sequences + kept_ssbs + w->lifted_total >= (int)seq_count;

    /* Discard Exchange after first frames missing, in either SEQ_CNT mode: a
     * sequence that can open opens with the loss and is discarded at once
     * (SEQ_DISCARDED, below); one that cannot open reports its loss, leaves
     * the exchange discarding and writes no LIMIT */
    if (e->policy == REF_POLICY_DISCARD_EXCH && limit_hit && !sof &&
        !refused_match) {
      if (!reported) {
        l = loss_of(REF_LOSS_FIRST_MISSING, NULL, first, (uint16_t)(cnt - 1),
                    cnt != first);
        l.seq_id = h->seq_id;
        l.seq_id_care = 1;
        loss_entry(id, &l);
      }
      discard_exchange(id);
      return discarded_by_frame(id, v);
    }
    if (limit_hit) {
      if (!(e->refused_valid && e->refused_seq_id == h->seq_id)) {
        ref_completion_t *entry = exch_entry(REF_CPL_LIMIT, id);
        set_field(entry->bytes, entry->care, CPL_SEQ_ID, 8, h->seq_id);
      }
      e->refused_valid = 1;
      e->refused_seq_id = h->seq_id;
      advance(e, cnt);
      if (e->policy == REF_POLICY_DISCARD_EXCH) discard_exchange(id);
      return finish_drop(v, REF_DROP_LIMIT);
    }

    /* open it */
    s = free_place(e);
    if (e->rec[s - e->seq].valid) e->rec[s - e->seq].valid = 0;
    memset(s, 0, sizeof(*s));
    s->used = 1;
    s->seq_id = h->seq_id;
    s->first_cnt = sof && (ci || cnt == first) ? cnt : first;
    s->first_care = sof || !ci;
    if (split_known) {
      s->first_cnt = split;
      s->first_care = 1;
    }
    s->exp_cnt = cnt;
    s->dest = w->buf_valid ? REF_DEST_DATA : REF_DEST_RING;
    s->serial = new_serial();
    seq_ranges[s->serial].exch = id;
    s->order = ++order_serial;
    s->last_slot = NO_ID;
    s->time_low = now_cycle;
    if (!quiet) {
      open_sequences++;
      logins[e->slot].open++;
    }
    opening = 1;
    if (e->refused_valid && e->refused_seq_id == h->seq_id)
      e->refused_valid = 0;

    /* first frames missing, or a normal-mode start past zero */
    if (!sof) {
      l = loss_of(REF_LOSS_FIRST_MISSING, s, first, (uint16_t)(cnt - 1),
                  cnt != first);
      l.report = !refused_match && !reported;
      loss_found(id, s, &l);
    } else if (!ci && cnt != first) {
      l = loss_of(REF_LOSS_GAP, s, first, (uint16_t)(cnt - 1), 1);
      loss_found(id, s, &l);
    }
    if (!exch_active(e)) return discarded_by_frame(id, v);
    if (s->discarding) {
      int result = discard_frame(id, s, v);
      if (s->used) s->parked = ended_open;
      return result;
    }
  }
  touch(id, s);

  /* ---- acceptance ---- */
  offset = rel ? h->parameter : s->running;
  if (length > limit ||
      (s->dest == REF_DEST_DATA &&
       (uint64_t)offset + data_length > e->buf_length)) {
    reject = REF_DROP_OVERSIZE;
    loss_reason = REF_LOSS_REJECTED;
  } else if (rel && !random && !opening && !gap && s->offset_set &&
             h->parameter != s->exp_offset) {
    reject = REF_DROP_OFFSET;
    loss_reason = REF_LOSS_OFFSET;
  } else if (s->dest == REF_DEST_RING && uns_full()) {
    reject = REF_DROP_RING_FULL;
    loss_reason = REF_LOSS_RING_FULL;
  }
  advance(e, cnt);
  s->exp_cnt = (uint16_t)(cnt + 1);
  s->last_cnt = cnt;
  if (rel && !random) {
    s->exp_offset = h->parameter + data_length;
    s->offset_set = 1;
  }
  s->parked = ended_open;
  if (reject) {
    if (!opening && (h->flags & REF_RXF_END_SEQ)) take_pending(e, s);
    apply_tolerance(w, limit);
    finish_drop(v, reject);
    l = loss_of(loss_reason, s, cnt, cnt, 1);
    loss_found(id, s, &l);
    if (exch_active(e) && s->used && (h->flags & REF_RXF_END_SEQ)) {
      s->end_flags = h->flags;
      complete(id, s);
    }
    return reject;
  }

  /* ---- placement ---- */
  v->dest = s->dest;
  v->data_bytes = data_length;
  if (s->dest == REF_DEST_DATA) {
    expect_write(id, e, s, offset, payload, data_length);
    if (data_length) v->last_byte_addr = buffer_addr(e, offset + data_length - 1);
    /* the record takes the bytes of a frame that opens or ends its
     * sequence, and a middle frame's stay with its sequence */
    if (!opening && (h->flags & REF_RXF_END_SEQ)) take_pending(e, s);
    if (data_length && opening) {
      int above = offset > e->low_end;
      take_span(e, offset, offset + data_length);
      s->above = above;
    } else if (data_length && (h->flags & REF_RXF_END_SEQ)) {
      take_span(e, offset, offset + data_length);
    } else if (data_length) {
      if (s->span_end == 0 || offset < s->span_start) s->span_start = offset;
      if (offset + data_length > s->span_end) s->span_end = offset + data_length;
    }
    v->cut_through = w->cut;
  } else {
    if (!opening && (h->flags & REF_RXF_END_SEQ)) take_pending(e, s);
    s->last_slot = uns_fill(h, KIND_CONTEXT, id, payload, length);
    v->ring_slot = s->last_slot;
  }
  s->bytes += data_length;
  s->running += data_length;
  s->time_low = now_cycle;

  /* frame class of the context access table */
  if (ended_open)
    v->frame_class =
        ended_parked ? REF_FC_START_ENDS_PARKED : REF_FC_START_ENDS;
  else if (was_parked)
    v->frame_class = (h->flags & REF_RXF_END_SEQ) ? REF_FC_PARKED_CLOSE
                                                  : REF_FC_PARKED_MIDDLE;
  else if (h->flags & REF_RXF_END_SEQ)
    v->frame_class = opens_exchange ? REF_FC_OPEN_EXCH_SINGLE
                     : opening      ? REF_FC_SINGLE
                                    : REF_FC_CLOSE_SEQ;
  else
    v->frame_class = opens_exchange ? REF_FC_OPEN_EXCH_CONT
                     : opening      ? REF_FC_OPEN_SEQ
                                    : REF_FC_MIDDLE;

  /* ---- completion ---- */
  if ((h->flags & REF_RXF_END_SEQ) && (h->flags & REF_RXF_SEQ_INIT))
    ref_tx_take_initiative(id);
  if (h->flags & REF_RXF_END_SEQ) {
    s->end_flags = h->flags;
    complete(id, s);
  }
  rx_frames++;
  v->drop = REF_ACCEPT;
  return REF_ACCEPT;
}

static int open_exchange(const uint8_t *payload, unsigned length,
                         ref_verdict_t *v) {
  window_t *w = &win;
  const ref_header_t *h = &w->hdr;
  login_t *l = &logins[w->slot];
  uint64_t p = l->active;
  int policy = (h->flags >> REF_RXF_ABORT_COND_SHIFT) & 3;
  int refuse = w->refuse;
  int id;
  exch_t *e;
  tag_way_t *tag;
  if (!refuse && (policy == 3 || !(LP_POLICY_MASK(p) & (1u << policy))))
    refuse = REF_REFUSE_POLICY;
  if (!refuse && (l->open + w->lifted_login >= (int)LP_CONCURRENT(p) ||
                  open_sequences + kept_ssbs + w->lifted_total >= (int)seq_count ||
                  LP_OPEN_PER_EXCH(p) == 0))
    refuse = REF_REFUSE_NO_SEQUENCE;
  if (refuse) {
    ref_completion_t *entry =
        cpl_push(REF_CPL_REFUSED, REF_STREAM_REFUSED, NO_ID);
    set_field(entry->bytes, entry->care, CPL_REASON, 8, (unsigned)refuse);
    set_field(entry->bytes, entry->care, CPL_HEADER + 184, 8, h->r_ctl);
    set_field(entry->bytes, entry->care, CPL_HEADER + 160, 24, h->d_id);
    set_field(entry->bytes, entry->care, CPL_HEADER + 152, 8, h->cs_ctl);
    set_field(entry->bytes, entry->care, CPL_HEADER + 128, 24, h->s_id);
    set_field(entry->bytes, entry->care, CPL_HEADER + 120, 8, h->type);
    set_field(entry->bytes, entry->care, CPL_HEADER + 96, 24, h->f_ctl);
    set_field(entry->bytes, entry->care, CPL_HEADER + 88, 8, h->seq_id);
    set_field(entry->bytes, entry->care, CPL_HEADER + 80, 8, h->df_ctl);
    set_field(entry->bytes, entry->care, CPL_HEADER + 64, 16, h->seq_cnt);
    set_field(entry->bytes, entry->care, CPL_HEADER + 48, 16, h->ox_id);
    set_field(entry->bytes, entry->care, CPL_HEADER + 32, 16, h->rx_id);
    set_field(entry->bytes, entry->care, CPL_HEADER + 0, 32, h->parameter);
    return finish_drop(v, REF_DROP_REFUSED);
  }
  if (w->lookup == LU_REPLACE) terminate_exchange(w->old_exch);
  id = new_exchange();
  e = &exchs[id];
  e->live = 1;
  e->state = EX_OPEN;
  e->s_id = h->s_id & 0xFFFFFF;
  e->ox_id = h->ox_id;
  e->slot = w->slot;
  e->gen = w->gen;
  e->param = p;
  e->policy = policy;
  e->tag_live = 1;
  e->tag_set = w->tag_set;
  e->tag_way = w->tag_way;
  tag = tag_at(w->tag_set, w->tag_way);
  tag->valid = 1;
  tag->slot = w->slot;
  tag->gen = w->gen;
  tag->ox_id = h->ox_id;
  tag->exch = id;
  exch_entry(REF_CPL_NEW_EXCHANGE, id);
  v->exch = id;
  v->opened = 1;
  w->exch = id;
  w->buf_valid = 0;
  return sequence_frame(id, payload, length, 1, v);
}

/* A close reached the pipeline in the frame's window: at its end pass the
 * exchange is gone, so the frame fails the lookup as a later one would */
static int closed_drop(const window_t *w, unsigned length, ref_verdict_t *v) {
  apply_tolerance(w, min_u(length, cfg.max_payload));
  return finish_drop(v, w->hdr.rx_id != 0xFFFF ? REF_DROP_RX_ID
                                               : REF_DROP_NO_EXCHANGE);
}

/* Frame of an exchange found by the lookup, at its end pass. An abort or a
 * close that reached the pipeline in the frame's window drops it here. */
static int exchange_frame(int id, const uint8_t *payload, unsigned length,
                          ref_verdict_t *v) {
  exch_t *e = &exchs[id];
  if (e->state == EX_CLOSED) return closed_drop(&win, length, v);
  if (e->state == EX_ABORTING || e->state == EX_TERMINATED) {
    apply_tolerance(&win, min_u(length, cfg.max_payload));
    return finish_drop(v, REF_DROP_ABORTING);
  }
  if (e->state == EX_DISCARDING || e->state == EX_ENDED) {
    apply_tolerance(&win, min_u(length, cfg.max_payload));
    return finish_drop(v, REF_DROP_DISCARD);
  }
  return sequence_frame(id, payload, length, 0, v);
}

int ref_last_cut(void) { return win.cut; }

int ref_rx_end(const uint8_t *payload, unsigned length, int crc_good,
               ref_verdict_t *out) {
  window_t *w = &win;
  const ref_header_t *h = &w->hdr;
  ref_verdict_t local;
  ref_verdict_t *v = out ? out : &local;
  memset(v, 0, sizeof(*v));
  v->exch = w->exch;
  v->ring_slot = NO_ID;
  v->forwarded = w->forwarded;
  if (!w->open) {
    set_error("ref_rx_end without ref_rx_begin");
    return -1;
  }
  w->open = 0;
  w->length = length;
  if (w->lookup == LU_EXCH) exchs[w->exch].window--;
  op_serial++;

  if (!crc_good) {
    apply_tolerance(w, min_u(length, cfg.max_payload));
    return finish_drop(v, REF_DROP_CRC);
  }
  if (w->pre_drop) return finish_drop(v, w->pre_drop);

  /* login liveness again at the end pass; an open in progress is abandoned */
  if (w->kind != KIND_FIRMWARE && !login_current(w->slot, w->gen)) {
    apply_tolerance(w, min_u(length, cfg.max_payload));
    return finish_drop(v, REF_DROP_NO_LOGIN);
  }

  if (w->kind == KIND_FIRMWARE ||
      (w->kind == KIND_ABTS && w->lookup != LU_EXCH)) {
    if (length > cfg.max_payload) return finish_drop(v, REF_DROP_OVERSIZE);
    if (uns_full()) return finish_drop(v, REF_DROP_RING_FULL);
    v->ring_slot = uns_fill(h, w->kind, NO_ID, payload, length);
    v->dest = REF_DEST_RING;
    v->exch = NO_ID;
    rx_frames++;
    return REF_ACCEPT;
  }
  if (w->kind == KIND_ABTS) {
    exch_t *e = &exchs[w->exch];
    if (length > cfg.max_payload) return finish_drop(v, REF_DROP_OVERSIZE);
    if (uns_full()) return finish_drop(v, REF_DROP_RING_FULL);
    v->ring_slot = uns_fill(h, KIND_ABTS, e->state == EX_CLOSED ? NO_ID : w->exch,
                            payload, length);
    v->dest = REF_DEST_RING;
    if (e->live) abort_exchange(w->exch);
    rx_frames++;
    return REF_ACCEPT;
  }

  if (w->lookup == LU_OPEN || w->lookup == LU_REPLACE)
    return open_exchange(payload, length, v);

  {
    int id = w->exch;
    exch_t *e = &exchs[id];
    if (e->state == EX_CLOSED) return closed_drop(w, length, v);
    return exchange_frame(id, payload, length, v);
  }
}

int ref_rx_frame(const ref_header_t *header, const uint8_t *payload,
                 unsigned length, int crc_good, ref_verdict_t *out) {
  ref_rx_begin(header);
  return ref_rx_end(payload, length, crc_good, out);
}

/* ---- Counters ----------------------------------------------------------- */
uint32_t ref_drop_count(unsigned index) {
  return index < REF_DROP_COUNTERS ? drop_counts[index] : 0;
}

uint32_t ref_rx_frames(void) { return rx_frames; }

void ref_clear_drop_count(unsigned index) {
  if (index < REF_DROP_COUNTERS) drop_counts[index] = 0;
}

void ref_clear_rx_frames(void) { rx_frames = 0; }

/* ---- Messages ----------------------------------------------------------- */
void ref_format_completion(const uint8_t bytes[32], char *text, size_t size) {
  static const char *names[] = {"?",          "NEW_EXCHANGE", "SEQ_DELIVERED",
                                "SEQ_DISCARDED", "LOSS",      "REFUSED",
                                "LIMIT",      "ABORTED",      "TERMINATED",
                                "TX_DONE",    "COMMAND_DONE", "COMMAND_ERROR"};
  unsigned type = (unsigned)get_bits(bytes, CPL_TYPE, 8);
  const char *name = type < 12 ? names[type] : "?";
  if (type == REF_CPL_REFUSED) {
    snprintf(text, size,
             "%s(%02x) phase %u reason %u S_ID %06x OX_ID %04x SEQ_ID %02x "
             "SEQ_CNT %04x",
             name, type, (unsigned)get_bits(bytes, 8, 1),
             (unsigned)get_bits(bytes, CPL_REASON, 8),
             (unsigned)get_bits(bytes, CPL_HEADER + 128, 24),
             (unsigned)get_bits(bytes, CPL_HEADER + 48, 16),
             (unsigned)get_bits(bytes, CPL_HEADER + 88, 8),
             (unsigned)get_bits(bytes, CPL_HEADER + 64, 16));
    return;
  }
  snprintf(text, size,
           "%s(%02x) phase %u flags %02x reason %u RX_ID %04x OX_ID %04x S_ID "
           "%06x SEQ_ID %02x SEQ_CNT %04x-%04x bytes %u slot %u login %u tag "
           "%08x opcode %02x",
           name, type, (unsigned)get_bits(bytes, 8, 1),
           (unsigned)get_bits(bytes, CPL_FLAGS, 7),
           (unsigned)get_bits(bytes, CPL_REASON, 8),
           (unsigned)get_bits(bytes, CPL_RX_ID, 16),
           (unsigned)get_bits(bytes, CPL_OX_ID, 16),
           (unsigned)get_bits(bytes, CPL_S_ID, 24),
           (unsigned)get_bits(bytes, CPL_SEQ_ID, 8),
           (unsigned)get_bits(bytes, CPL_SEQ_CNT_FIRST, 16),
           (unsigned)get_bits(bytes, CPL_SEQ_CNT_LAST, 16),
           (unsigned)get_bits(bytes, CPL_BYTES, 32),
           (unsigned)get_bits(bytes, CPL_SLOT, 16),
           (unsigned)get_bits(bytes, CPL_LOGIN_SLOT, 16),
           (unsigned)get_bits(bytes, CPL_CMD_TAG, 32),
           (unsigned)get_bits(bytes, CPL_CMD_OPCODE, 8));
}

/* ---- Transmit hooks ----------------------------------------------------- */
int ref_exch_view(int id, ref_exch_view_t *view) {
  const exch_t *e;
  memset(view, 0, sizeof(*view));
  if (id < 0 || id >= exch_ids) return -1;
  e = &exchs[id];
  view->live = e->live;
  view->state = e->state;
  view->s_id = e->s_id;
  view->ox_id = e->ox_id;
  view->rx_id = e->rx_id;
  view->slot = e->slot;
  view->param = e->param;
  view->cnt_started = e->cnt_started;
  view->next_cnt = e->next_cnt;
  view->rx_open = exch_open_count(e);
  return 0;
}

int ref_exch_by_index(uint16_t rx_id) { return exch_by_index(rx_id); }
unsigned ref_exch_limit(void) { return exch_count; }
unsigned ref_max_payload(void) { return cfg.max_payload; }
uint32_t ref_port_id(void) { return port_id; }

void ref_exch_tx_end(int id, uint16_t next_cnt, int ends) {
  exch_t *e = &exchs[id];
  if (LP_SEQCNT_CI(e->param)) {
    e->next_cnt = next_cnt;
    e->cnt_started = 1;
  }
  if (ends) end_exchange(e);
}

int ref_cpl_pop_last(ref_completion_t *entry) {
  if (cpl_tail == cpl_head) return 0;
  *entry = cpl_queue[--cpl_tail];
  return 1;
}

ref_completion_t *ref_cpl_new(int type, int stream, int exch) {
  return cpl_push(type, stream, exch);
}

ref_completion_t *ref_cpl_push_copy(const ref_completion_t *entry) {
  ref_completion_t *copy = cpl_push(0, entry->stream, entry->exch);
  *copy = *entry;
  return copy;
}

void ref_cpl_field(ref_completion_t *entry, unsigned lo, unsigned width,
                   uint64_t value) {
  set_field(entry->bytes, entry->care, lo, width, value);
}
