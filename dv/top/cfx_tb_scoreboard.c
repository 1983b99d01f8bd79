/* ============================================================================
 * cfx_tb_scoreboard.c : host memory and top-level scoreboard
 * ============================================================================
 */
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cfx_ref_model.h"
#include "cfx_ref_pagemap.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ---- Regions and limits ------------------------------------------------- */
enum region_kind {
  REGION_NONE = 0,
  REGION_COMMAND = 1,
  REGION_LIST = 2,
  REGION_COMPLETION = 3,
  REGION_UNSOLICITED = 4,
  REGION_DATA = 5,
  REGION_TRANSMIT = 6
};

#define MEM_HOST 0x01
#define MEM_ACKED 0x02
#define MEM_ERROR 0x04
#define MAX_REGIONS 64
#define MAX_MESSAGES 60
#define BURST_SLOTS 4096
#define CPL_BYTES 32
#define UNS_DESC 64
#define UNS_SLOT 4096
#define AXI_ID_DATA 0
#define AXI_ID_RING 1
#define AXI_ID_COMPLETION 2

/* count and acked are the writes of a byte and their responses, which
 * return in order per AXI ID; error_at is the response count of the latest
 * error response, and error_mask has bit n - 1 set when response n failed
 * (the eighth bit stands for every later one). */
typedef struct {
  uint8_t value[REF_PAGE_BYTES];
  uint8_t count[REF_PAGE_BYTES];
  uint8_t acked[REF_PAGE_BYTES];
  uint8_t error_at[REF_PAGE_BYTES];
  uint8_t error_mask[REF_PAGE_BYTES];
  uint8_t flags[REF_PAGE_BYTES];
} mem_page_t;

typedef struct {
  uint64_t base;
  uint64_t size;
  int kind;
} region_t;

typedef struct {
  int serial;
  int used;
  uint64_t *addrs;
  int count;
  int cap;
} burst_t;

typedef struct {
  ref_completion_t entry;
  int matched;
} pending_t;

typedef struct {
  uint32_t tag;
  int result;
} command_result_t;

/* ---- State -------------------------------------------------------------- */
static ref_pagemap_t memory;
static region_t regions[MAX_REGIONS];
static int region_count;
static burst_t bursts[BURST_SLOTS];
static long long now;
static int error_count;
static int message_count;

static uint64_t cpl_base;
static unsigned cpl_log2;
static uint64_t cpl_produced;
static unsigned cpl_consumer;
static uint32_t *cpl_written;

static uint64_t uns_base;
static unsigned uns_log2;
static uint64_t uns_filled;
static unsigned uns_consumer;
static uint64_t *uns_desc_written;
static uint8_t *uns_slot_filled;

static pending_t *pending;
static int pending_count;
static int pending_cap;
static int pending_unmatched;

static command_result_t *commands;
static int command_count;
static int command_cap;

static uint8_t *exch_flags;
static int exch_flags_cap;
#define EXCH_LOSS_SEEN 0x02
#define EXCH_LOOSE_ERROR 0x04
#define EXCH_RETURNED 0x08
#define EXCH_LATE_WRITE 0x10
#define EXCH_FENCED_WRITE 0x20

/* Strobed writes over bytes accepted before a rejected cut-through frame
 * whose expected range held them. The first of an exchange is reported and
 * the later ones are counted. */
static int fenced_writes;

/* Host ranges of buffers handed back by a close, ABORTED or TERMINATED entry
 * in the ring, sorted by address. A strobed data write into one is an error,
 * because the host may reuse the buffer from that entry on. The first such
 * beat of an exchange is reported and the later ones are counted. */
typedef struct {
  uint64_t lo;
  uint64_t hi;
  int exch;
  int type;
  long long since;
  int late_beats;
  long long late_last;
} returned_t;
static returned_t *returned;
static int returned_count;
static int returned_cap;

/* Write errors by sequence serial. A failed write of a dropped cut-through
 * frame is kept by the SEQ_ID of that frame (loose), because the result of
 * its sequence need not wait for its response. */
#define SEQ_RESULT_SEEN 0x01
#define SEQ_RESULT_FLAG 0x02
#define SEQ_RESULT_EARLY 0x04
#define SEQ_LATE_FAILED 0x08
static uint8_t *seq_state;
static int seq_state_cap;

typedef struct {
  int exch;
  int seq_id;
} loose_error_t;
static loose_error_t *loose_errors;
static int loose_count;
static int loose_cap;

static int completions_seen;
static int slots_seen;

/* A frame sent where it may meet its sequence's timeout. The model takes it
 * once the block has shown which came first: a TIMEOUT entry of its
 * sequence, or anything else of its exchange. */
typedef struct {
  int active;
  ref_header_t header;
  uint8_t *payload;
  unsigned length;
  int crc_good;
  int exch;
  int drop;
  int timed_out;
} race_t;

static race_t race;

/* TIMEOUT loss entries seen */
static int timeouts_seen;
static long long timeout_first;
static long long timeout_last;

const uint8_t *ref_dpi_staged_payload(unsigned length);

/* ---- Messages ----------------------------------------------------------- */
static void fail(const char *format, ...) {
  va_list args;
  error_count++;
  if (message_count++ >= MAX_MESSAGES) {
    if (message_count == MAX_MESSAGES + 1)
      printf("ERROR [%lld] further errors are counted but not printed\n", now);
    return;
  }
  printf("ERROR [%lld] ", now);
  va_start(args, format);
  vprintf(format, args);
  va_end(args);
  printf("\n");
  fflush(stdout);
}

void tb_sb_fail(const char *message) { fail("%s", message); }
void tb_sb_set_cycle(long long cycle) { now = cycle; }
int tb_sb_errors(void) { return error_count; }

/* ---- Memory ------------------------------------------------------------- */
static uint8_t noise(uint64_t addr) {
  uint64_t x = addr * 0x9E3779B97F4A7C15ULL;
  x ^= x >> 29;
  return (uint8_t)(x >> 17);
}

static mem_page_t *page_of(uint64_t addr) {
  return (mem_page_t *)ref_pagemap_get(&memory, addr >> REF_PAGE_SHIFT);
}

static mem_page_t *page_find(uint64_t addr) {
  return (mem_page_t *)ref_pagemap_find(&memory, addr >> REF_PAGE_SHIFT);
}

static uint8_t mem_value(uint64_t addr) {
  mem_page_t *page = page_find(addr);
  unsigned k = (unsigned)(addr & (REF_PAGE_BYTES - 1));
  if (page == NULL || (page->count[k] == 0 && !(page->flags[k] & MEM_HOST)))
    return noise(addr);
  return page->value[k];
}

static int region_of(uint64_t addr) {
  int i;
  for (i = 0; i < region_count; i++)
    if (addr >= regions[i].base && addr < regions[i].base + regions[i].size)
      return regions[i].kind;
  return REGION_NONE;
}

void tb_mem_host_write(long long addr, int value) {
  mem_page_t *page = page_of((uint64_t)addr);
  unsigned k = (unsigned)((uint64_t)addr & (REF_PAGE_BYTES - 1));
  page->value[k] = (uint8_t)value;
  page->flags[k] |= MEM_HOST;
}

int tb_mem_host_read(long long addr) { return mem_value((uint64_t)addr); }

void tb_mem_peek_beat(long long addr, svBitVecVal *data) {
  int i;
  for (i = 0; i < 8; i++) data[i] = 0;
  for (i = 0; i < 32; i++)
    data[i / 4] |= (svBitVecVal)mem_value((uint64_t)addr + i) << (8 * (i % 4));
}

/* Last values written, also once software owns the slot that holds them */
void tb_mem_written_beat(long long addr, svBitVecVal *data) {
  int i;
  for (i = 0; i < 8; i++) data[i] = 0;
  for (i = 0; i < 32; i++) {
    mem_page_t *page = page_find((uint64_t)addr + i);
    unsigned k = (unsigned)(((uint64_t)addr + i) & (REF_PAGE_BYTES - 1));
    if (page != NULL) data[i / 4] |= (svBitVecVal)page->value[k] << (8 * (i % 4));
  }
}

/* Strobed writes of a byte since reset, or since its slot was filled */
int tb_mem_writes(long long addr) {
  mem_page_t *page = page_find((uint64_t)addr);
  return page == NULL ? 0 : page->count[(uint64_t)addr & (REF_PAGE_BYTES - 1)];
}

/* ---- Reset and configuration -------------------------------------------- */
static void clear_bursts(void) {
  int i;
  for (i = 0; i < BURST_SLOTS; i++) {
    free(bursts[i].addrs);
    memset(&bursts[i], 0, sizeof(bursts[i]));
  }
}

static uint8_t transmit_read(uint64_t addr) { return mem_value(addr); }

void tb_sb_reset(int exch_log2, int login_log2, int max_payload, int timer,
                 int reclaim) {
  ref_config_t config;
  config.exch_log2 = (unsigned)exch_log2;
  config.login_log2 = (unsigned)login_log2;
  config.max_payload = (unsigned)max_payload;
  config.timer_built = timer;
  config.reclaim_built = reclaim;
  ref_reset(&config);
  ref_tx_set_reader(transmit_read);
  ref_pagemap_clear(&memory);
  ref_pagemap_init(&memory, sizeof(mem_page_t));
  clear_bursts();
  region_count = 0;
  cpl_base = 0;
  cpl_log2 = 0;
  cpl_produced = 0;
  cpl_consumer = 0;
  free(cpl_written);
  cpl_written = (uint32_t *)calloc(1u << 15, sizeof(uint32_t));
  uns_base = 0;
  uns_log2 = 0;
  uns_filled = 0;
  uns_consumer = 0;
  free(uns_desc_written);
  uns_desc_written = (uint64_t *)calloc(1u << 12, sizeof(uint64_t));
  free(uns_slot_filled);
  uns_slot_filled = (uint8_t *)calloc(1u << 12, 1);
  free(pending);
  pending = NULL;
  pending_count = pending_cap = pending_unmatched = 0;
  free(commands);
  commands = NULL;
  command_count = command_cap = 0;
  free(exch_flags);
  exch_flags = NULL;
  exch_flags_cap = 0;
  free(seq_state);
  seq_state = NULL;
  seq_state_cap = 0;
  loose_count = 0;
  returned_count = 0;
  fenced_writes = 0;
  completions_seen = 0;
  slots_seen = 0;
  race.active = 0;
  race.drop = -1;
  timeouts_seen = 0;
}

/* Block reset in mid-test: expectations restart, host memory stays. */
void tb_sb_block_reset(int exch_log2, int login_log2, int max_payload,
                       int timer, int reclaim) {
  ref_config_t config;
  uint64_t i;
  config.exch_log2 = (unsigned)exch_log2;
  config.login_log2 = (unsigned)login_log2;
  config.max_payload = (unsigned)max_payload;
  config.timer_built = timer;
  config.reclaim_built = reclaim;
  ref_reset(&config);
  clear_bursts();
  region_count = 0;
  cpl_produced = 0;
  cpl_consumer = 0;
  memset(cpl_written, 0, (1u << 15) * sizeof(uint32_t));
  uns_filled = 0;
  uns_consumer = 0;
  memset(uns_desc_written, 0, (1u << 12) * sizeof(uint64_t));
  memset(uns_slot_filled, 0, 1u << 12);
  pending_count = pending_unmatched = 0;
  command_count = 0;
  race.active = 0;
  race.drop = -1;
  memset(exch_flags, 0, (size_t)exch_flags_cap);
  memset(seq_state, 0, (size_t)seq_state_cap);
  loose_count = 0;
  returned_count = 0;
  for (i = 0; i < memory.slots; i++) {
    mem_page_t *page = (mem_page_t *)memory.pages[i];
    if (page != NULL) {
      memset(page->count, 0, sizeof(page->count));
      memset(page->acked, 0, sizeof(page->acked));
      memset(page->error_at, 0, sizeof(page->error_at));
      memset(page->error_mask, 0, sizeof(page->error_mask));
      memset(page->flags, 0, sizeof(page->flags));
    }
  }
}

void tb_sb_region(long long base, long long size, int kind) {
  if (region_count == MAX_REGIONS) {
    fail("testbench: more than %d memory regions", MAX_REGIONS);
    return;
  }
  regions[region_count].base = (uint64_t)base;
  regions[region_count].size = (uint64_t)size;
  regions[region_count].kind = kind;
  region_count++;
}

void tb_sb_cpl_ring(long long base, int size_log2) {
  cpl_base = (uint64_t)base;
  cpl_log2 = (unsigned)size_log2;
  cpl_produced = 0;
  cpl_consumer = 0;
}

void tb_sb_cpl_consume(int consumer) { cpl_consumer = (unsigned)consumer; }

void tb_sb_uns_ring(long long base, int size_log2) {
  uns_base = (uint64_t)base;
  uns_log2 = (unsigned)size_log2;
  uns_filled = 0;
  uns_consumer = 0;
  ref_set_uns_ring((uint64_t)base, (unsigned)size_log2);
}

void tb_sb_uns_consume(int consumer) {
  unsigned mask = (1u << uns_log2) - 1;
  while (uns_consumer != ((unsigned)consumer & mask)) {
    uns_slot_filled[uns_consumer] = 0;
    uns_consumer = (uns_consumer + 1) & mask;
  }
  ref_uns_consume((unsigned)consumer);
}

/* ---- Exchange flags ----------------------------------------------------- */
static uint8_t *exch_flag(int exch) {
  static uint8_t none;
  if (exch < 0) {
    none = 0;
    return &none;
  }
  if (exch >= exch_flags_cap) {
    int old = exch_flags_cap;
    exch_flags_cap = exch + 1024;
    exch_flags = (uint8_t *)realloc(exch_flags, (size_t)exch_flags_cap);
    memset(exch_flags + old, 0, (size_t)(exch_flags_cap - old));
  }
  return &exch_flags[exch];
}

static uint8_t *seq_flag(int sequence) {
  static uint8_t none;
  if (sequence < 0) {
    none = 0;
    return &none;
  }
  if (sequence >= seq_state_cap) {
    int old = seq_state_cap;
    seq_state_cap = sequence + 4096;
    seq_state = (uint8_t *)realloc(seq_state, (size_t)seq_state_cap);
    memset(seq_state + old, 0, (size_t)(seq_state_cap - old));
  }
  return &seq_state[sequence];
}

static void loose_add(int exch, int seq_id) {
  int i;
  for (i = 0; i < loose_count; i++)
    if (loose_errors[i].exch == exch && loose_errors[i].seq_id == seq_id) return;
  if (loose_count == loose_cap) {
    loose_cap = loose_cap ? loose_cap * 2 : 64;
    loose_errors =
        (loose_error_t *)realloc(loose_errors, loose_cap * sizeof(*loose_errors));
  }
  loose_errors[loose_count].exch = exch;
  loose_errors[loose_count].seq_id = seq_id;
  loose_count++;
  *exch_flag(exch) |= EXCH_LOOSE_ERROR;
}

static int loose_of(int exch, int seq_id) {
  int i;
  for (i = 0; i < loose_count; i++)
    if (loose_errors[i].exch == exch &&
        (seq_id < 0 || loose_errors[i].seq_id == seq_id ||
         loose_errors[i].seq_id < 0))
      return 1;
  return 0;
}

/* ---- Returned buffers --------------------------------------------------- */
static void returned_add(uint64_t addr, uint32_t length, int exch,
                         void *context) {
  int type = *(const int *)context;
  int at = returned_count;
  if (returned_count == returned_cap) {
    returned_cap = returned_cap ? returned_cap * 2 : 256;
    returned = (returned_t *)realloc(returned, returned_cap * sizeof(*returned));
  }
  while (at > 0 && returned[at - 1].lo > addr) at--;
  memmove(&returned[at + 1], &returned[at],
          (size_t)(returned_count - at) * sizeof(*returned));
  returned[at].lo = addr;
  returned[at].hi = addr + length;
  returned[at].exch = exch;
  returned[at].type = type;
  returned[at].since = now;
  returned[at].late_beats = 0;
  returned[at].late_last = 0;
  returned_count++;
}

static void buffer_returned(int exch, int type) {
  uint8_t *flags = exch_flag(exch);
  if (exch < 0 || (*flags & EXCH_RETURNED)) return;
  *flags |= EXCH_RETURNED;
  ref_exchange_buffer(exch, returned_add, &type);
}

static returned_t *returned_find(uint64_t addr) {
  int lo = 0;
  int hi = returned_count - 1;
  int found = -1;
  while (lo <= hi) {
    int mid = (lo + hi) / 2;
    if (returned[mid].lo <= addr) {
      found = mid;
      lo = mid + 1;
    } else {
      hi = mid - 1;
    }
  }
  if (found >= 0 && addr < returned[found].hi) return &returned[found];
  return NULL;
}

static const char *entry_name(int type) {
  switch (type) {
    case REF_CPL_ABORTED: return "ABORTED";
    case REF_CPL_TERMINATED: return "TERMINATED";
    default: return "close COMMAND_DONE";
  }
}

/* Cycle in which the entry that handed back the exchange's buffer was
 * written, or -1 */
long long tb_sb_returned_at(int exch) {
  int i;
  for (i = 0; i < returned_count; i++)
    if (returned[i].exch == exch) return returned[i].since;
  return -1;
}

/* Strobed data beats into the exchange's buffer after that entry, and the
 * cycles from the entry to the last of them */
int tb_sb_returned_writes(int exch, long long *last) {
  int i;
  int beats = 0;
  *last = 0;
  for (i = 0; i < returned_count; i++) {
    if (returned[i].exch != exch) continue;
    beats += returned[i].late_beats;
    if (returned[i].late_last > *last) *last = returned[i].late_last;
  }
  return beats;
}

static void check_returned(uint64_t base, const svBitVecVal *data,
                           const svBitVecVal *strb) {
  int i;
  for (i = 0; i < 32 && returned_count > 0; i++) {
    returned_t *r;
    uint8_t *flags;
    if (!((strb[0] >> i) & 1)) continue;
    r = returned_find(base + (uint64_t)i);
    if (r == NULL) continue;
    r->late_beats++;
    r->late_last = now - r->since;
    flags = exch_flag(r->exch);
    if (!(*flags & EXCH_LATE_WRITE)) {
      *flags |= EXCH_LATE_WRITE;
      fail("data write of %02x at %016llx (strobes %08x) into the buffer of "
           "exchange %d (RX_ID %d) %lld cycles after the %s entry that "
           "handed it back",
           (unsigned)((data[i / 4] >> (8 * (i % 4))) & 0xFF),
           (unsigned long long)(base + (uint64_t)i), (unsigned)strb[0],
           r->exch, ref_exchange_rx_id(r->exch), now - r->since,
           entry_name(r->type));
    }
    return;
  }
}

/* ---- Entry fields ------------------------------------------------------- */
static uint64_t bits_of(const uint8_t *bytes, unsigned lo, unsigned width) {
  uint64_t value = 0;
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned bit = lo + i;
    value |= (uint64_t)((bytes[bit >> 3] >> (bit & 7)) & 1) << i;
  }
  return value;
}

static void put_bits(uint8_t *bytes, unsigned lo, unsigned width,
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

static int masked_equal(const uint8_t *a, const uint8_t *b, const uint8_t *care,
                        unsigned count) {
  unsigned i;
  for (i = 0; i < count; i++)
    if ((a[i] ^ b[i]) & care[i]) return 0;
  return 1;
}

/* ---- Completions -------------------------------------------------------- */
static void pull_expected(void) {
  ref_completion_t entry;
  char text[512];
  if (ref_timing_conflicts(text, sizeof(text)))
    fail("testbench: %s; the outcome is not predictable", text);
  while (ref_next_completion(&entry)) {
    if (pending_count == pending_cap) {
      int i;
      int kept = 0;
      for (i = 0; i < pending_count; i++)
        if (!pending[i].matched) pending[kept++] = pending[i];
      pending_count = kept;
      if (pending_count * 2 >= pending_cap) {
        pending_cap = pending_cap ? pending_cap * 2 : 1024;
        pending = (pending_t *)realloc(pending, pending_cap * sizeof(pending_t));
      }
    }
    pending[pending_count].entry = entry;
    pending[pending_count].matched = 0;
    pending_count++;
    pending_unmatched++;
  }
}

static int first_pending_of_exch(int exch) {
  int i;
  for (i = 0; i < pending_count; i++)
    if (!pending[i].matched && pending[i].entry.stream == REF_STREAM_EXCH &&
        pending[i].entry.exch == exch)
      return i;
  return -1;
}

/* Result of a transmit command that ended with TX_DONE: this plus the reason */
#define TX_DONE_RESULT 0x100

static int tx_pending_of(uint32_t tag) {
  int i;
  for (i = 0; i < pending_count; i++)
    if (!pending[i].matched && pending[i].entry.stream == REF_STREAM_TX &&
        pending[i].entry.tag == tag)
      return i;
  return -1;
}

/* A start the transmit model took back: its start error is no longer
 * expected */
static void drop_revived(void) {
  uint32_t tag;
  int i;
  if (!ref_tx_revived(&tag)) return;
  pull_expected();
  for (i = 0; i < pending_count; i++) {
    if (pending[i].matched || pending[i].entry.stream != REF_STREAM_TX ||
        pending[i].entry.tag != tag || pending[i].entry.bytes[0] != REF_CPL_COMMAND_ERROR)
      continue;
    pending[i].matched = 1;
    pending_unmatched--;
    return;
  }
}

static int tx_done_written(uint32_t tag) {
  int i;
  for (i = command_count - 1; i >= 0; i--)
    if (commands[i].tag == tag && commands[i].result >= TX_DONE_RESULT) return 1;
  return 0;
}

static void record_command(uint32_t tag, int result) {
  if (command_count == command_cap) {
    command_cap = command_cap ? command_cap * 2 : 256;
    commands = (command_result_t *)realloc(commands,
                                           command_cap * sizeof(*commands));
  }
  commands[command_count].tag = tag;
  commands[command_count].result = result;
  command_count++;
}

int tb_sb_command_result(int tag) {
  int i;
  for (i = command_count - 1; i >= 0; i--)
    if (commands[i].tag == (uint32_t)tag) return commands[i].result;
  return -1;
}

/* ---- Race frames -------------------------------------------------------- */
static void race_resolve(int timed_out) {
  ref_verdict_t verdict;
  race.active = 0;
  race.timed_out = timed_out;
  if (timed_out &&
      ref_expire(race.exch, race.header.seq_id, (uint64_t)now) != 0)
    fail("TIMEOUT of SEQ_ID %02x of exchange %d: %s", race.header.seq_id,
         race.exch, ref_last_error());
  ref_race_frame(1);
  ref_rx_begin(&race.header);
  race.drop = ref_rx_end(race.payload, race.length, race.crc_good, &verdict);
  ref_race_frame(0);
  free(race.payload);
  race.payload = NULL;
}

void tb_sb_race_frame(int r_ctl, int d_id, int s_id, int type, int f_ctl,
                      int seq_id, int seq_cnt, int ox_id, int rx_id,
                      int parameter, int flags, int sof, int length,
                      int crc_good) {
  ref_header_t *h = &race.header;
  uint64_t first;
  uint64_t last;
  if (race.active) {
    fail("testbench: a race frame is sent while another one waits");
    return;
  }
  memset(h, 0, sizeof(*h));
  h->r_ctl = (uint8_t)r_ctl;
  h->d_id = (uint32_t)d_id & 0xFFFFFF;
  h->s_id = (uint32_t)s_id & 0xFFFFFF;
  h->type = (uint8_t)type;
  h->f_ctl = (uint32_t)f_ctl & 0xFFFFFF;
  h->seq_id = (uint8_t)seq_id;
  h->seq_cnt = (uint16_t)seq_cnt;
  h->ox_id = (uint16_t)ox_id;
  h->rx_id = (uint16_t)rx_id;
  h->parameter = (uint32_t)parameter;
  h->flags = (uint16_t)(flags & 0x7FF);
  h->sof_initiate = sof != 0;
  race.length = (unsigned)length;
  race.crc_good = crc_good;
  race.payload = (uint8_t *)malloc(race.length + 1);
  memcpy(race.payload, ref_dpi_staged_payload(race.length), race.length);
  race.exch = ref_exchange_by_rx_id(h->rx_id);
  race.drop = -1;
  race.timed_out = 0;
  race.active = 1;
  /* its sequence already ended in the model: nothing left to learn, and a
   * timeout reported before the frame was sent counts as the block's order */
  if (race.exch < 0 || !ref_timeout_window(race.exch, &first, &last)) {
    int early = race.exch >= 0 && ref_last_timeout(race.exch) == h->seq_id;
    race_resolve(0);
    race.timed_out = early;
  }
}

/* Drop reason of the last race frame, -1 while it waits; timed_out tells
 * whether the block timed its sequence out first */
int tb_sb_race_result(int *timed_out) {
  *timed_out = race.timed_out;
  return race.active ? -1 : race.drop;
}

typedef struct {
  const char *what;
  int missing;
  int unacked;
  int errored;
  int loose;
} data_check_t;

/* The placement is the range's own write of each byte, not the latest one.
 * A byte written more often than placed (a dropped cut-through frame wrote
 * it too) cannot be told apart, so its failed write is loose. */
static void check_range(const ref_range_t *range, void *context) {
  data_check_t *check = (data_check_t *)context;
  uint32_t i;
  for (i = 0; i < range->length; i++) {
    uint64_t addr = range->addr + i;
    mem_page_t *page = page_find(addr);
    unsigned k = (unsigned)(addr & (REF_PAGE_BYTES - 1));
    unsigned writes = range->writes ? range->writes : 1;
    unsigned bit = writes > 8 ? 7 : writes - 1;
    if (page == NULL || page->count[k] < writes) {
      check->missing++;
    } else {
      ref_byte_t b;
      if (page->acked[k] < writes) check->unacked++;
      ref_expected_byte(addr, &b);
      if (b.tolerated && page->count[k] > (unsigned)b.expected) {
        if (page->error_mask[k]) check->loose++;
      } else if ((page->error_mask[k] >> bit) & 1) {
        check->errored++;
      }
    }
  }
}

static void sequence_data(int sequence, data_check_t *check) {
  const ref_range_t *ranges;
  int count = ref_sequence_ranges(sequence, &ranges);
  int i;
  memset(check, 0, sizeof(*check));
  for (i = 0; i < count; i++) check_range(&ranges[i], check);
}

/* A result written while writes of its sequence were unanswered, one of
 * which then failed, reported nothing of it */
static void late_failures(int exch) {
  int q;
  int count = ref_sequence_count();
  for (q = 0; q < count && q < seq_state_cap; q++) {
    uint8_t *state = &seq_state[q];
    data_check_t check;
    if ((*state & (SEQ_RESULT_EARLY | SEQ_RESULT_FLAG | SEQ_LATE_FAILED)) !=
        SEQ_RESULT_EARLY)
      continue;
    if (exch >= 0 && ref_sequence_exchange(q) != exch) continue;
    sequence_data(q, &check);
    if (check.errored) {
      *state |= SEQ_LATE_FAILED;
      fail("the result of sequence %d (exchange %d RX_ID %d) was written "
           "before a failed write response of its data, so it has no "
           "WRITE_ERROR",
           q, ref_sequence_exchange(q),
           ref_exchange_rx_id(ref_sequence_exchange(q)));
    }
  }
}

/* Failed writes of the exchange that no result has reported */
static int unreported_errors(int exch) {
  int q;
  int count = ref_sequence_count();
  for (q = 0; q < count; q++) {
    uint8_t state;
    data_check_t check;
    if (ref_sequence_exchange(q) != exch) continue;
    state = *seq_flag(q);
    if ((state & SEQ_RESULT_SEEN) && (state & SEQ_RESULT_FLAG)) continue;
    sequence_data(q, &check);
    if (check.errored) return 1;
  }
  return 0;
}

/* SEQ_DISCARDED reports no data, so it may come before the responses of its
 * sequence's writes; one of them that fails later is then a finding */
static void check_data_before(const pending_t *p, const char *text,
                              data_check_t *check) {
  memset(check, 0, sizeof(*check));
  if (p->entry.sequence >= 0) sequence_data(p->entry.sequence, check);
  if (p->entry.whole_exch) ref_exchange_ranges(p->entry.exch, check_range, check);
  if ((check->missing || check->unacked) &&
      p->entry.bytes[0] != REF_CPL_SEQ_DISCARDED)
    fail("completion %s written before its data: %d bytes not written, %d "
         "bytes without write response",
         text, check->missing, check->unacked);
}

static void match_completion(const uint8_t *bytes, unsigned index) {
  unsigned type = bytes[0];
  char text[400];
  char want[400];
  int chosen = -1;
  int i;
  ref_format_completion(bytes, text, sizeof(text));
  completions_seen++;
  pull_expected();
  if (type == REF_CPL_LOSS && bytes[2] == REF_LOSS_TIMEOUT) {
    if (timeouts_seen++ == 0) timeout_first = now;
    timeout_last = now;
  }

  if (type == REF_CPL_TX_DONE) {
    /* transmit entries keep no ring order; the tag names the command */
    uint32_t tag = (uint32_t)bits_of(bytes, 192, 32);
    ref_tx_done_seen(tag);
    drop_revived();
    pull_expected();
    chosen = tx_pending_of(tag);
    if (chosen >= 0) record_command(tag, TX_DONE_RESULT + bytes[2]);
  } else if (type == REF_CPL_COMMAND_ERROR &&
             tx_pending_of((uint32_t)bits_of(bytes, 192, 32)) < 0 &&
             ref_tx_unstart((uint32_t)bits_of(bytes, 192, 32))) {
    /* a start that came after a stop in the block */
    uint32_t tag = (uint32_t)bits_of(bytes, 192, 32);
    pull_expected();
    chosen = tx_pending_of(tag);
    record_command(tag, bytes[2]);
  } else if ((type == REF_CPL_COMMAND_DONE || type == REF_CPL_COMMAND_ERROR) &&
             tx_pending_of((uint32_t)bits_of(bytes, 192, 32)) >= 0) {
    uint32_t tag = (uint32_t)bits_of(bytes, 192, 32);
    chosen = tx_pending_of(tag);
    if (type == REF_CPL_COMMAND_ERROR) ref_tx_error_seen(tag);
    record_command(tag, type == REF_CPL_COMMAND_DONE ? 0 : bytes[2]);
  } else if (type == REF_CPL_COMMAND_DONE || type == REF_CPL_COMMAND_ERROR) {
    /* one entry per command, in ring order */
    uint32_t tag = (uint32_t)bits_of(bytes, 192, 32);
    for (i = 0; i < pending_count && chosen < 0; i++)
      if (!pending[i].matched && pending[i].entry.stream == REF_STREAM_COMMAND)
        chosen = i;
    if (chosen >= 0 && pending[chosen].entry.tag_care &&
        pending[chosen].entry.tag != tag) {
      int later = -1;
      for (i = chosen + 1; i < pending_count && later < 0; i++)
        if (!pending[i].matched &&
            pending[i].entry.stream == REF_STREAM_COMMAND &&
            pending[i].entry.tag_care && pending[i].entry.tag == tag)
          later = i;
      fail("command entry for tag %08x written before the entry of the "
           "earlier command with tag %08x",
           tag, pending[chosen].entry.tag);
      if (later >= 0) chosen = later;
    }
    if (chosen >= 0)
      record_command(tag, type == REF_CPL_COMMAND_DONE ? 0 : bytes[2]);
  } else if (type == REF_CPL_REFUSED) {
    for (i = 0; i < pending_count && chosen < 0; i++)
      if (!pending[i].matched && pending[i].entry.stream == REF_STREAM_REFUSED)
        chosen = i;
  } else if (type == REF_CPL_NEW_EXCHANGE) {
    for (i = 0; i < pending_count && chosen < 0; i++) {
      pending_t *p = &pending[i];
      if (!p->matched && p->entry.stream == REF_STREAM_EXCH &&
          p->entry.bytes[0] == REF_CPL_NEW_EXCHANGE &&
          first_pending_of_exch(p->entry.exch) == i &&
          masked_equal(bytes, p->entry.bytes, p->entry.care, 32))
        chosen = i;
    }
    if (chosen >= 0) {
      uint16_t rx_id = (uint16_t)bits_of(bytes, 32, 16);
      if (ref_bind_rx_id(pending[chosen].entry.exch, rx_id) != 0)
        fail("invariant: %s: %s", text, ref_last_error());
    }
  } else {
    uint16_t rx_id = (uint16_t)bits_of(bytes, 32, 16);
    uint8_t seq_id = (uint8_t)bits_of(bytes, 88, 8);
    int timeout = (type == REF_CPL_LOSS && bytes[2] == REF_LOSS_TIMEOUT) ||
                  type == REF_CPL_SEQ_DISCARDED;
    int exch_ids = ref_exchange_count();
    int e;
    if (race.active && ref_exchange_rx_id(race.exch) == rx_id)
      race_resolve(type == REF_CPL_LOSS && bytes[2] == REF_LOSS_TIMEOUT &&
                   seq_id == race.header.seq_id);
    pull_expected();
    for (e = 0; e < exch_ids && chosen < 0; e++) {
      if (ref_exchange_rx_id(e) == rx_id) {
        int first = first_pending_of_exch(e);
        if (first >= 0) chosen = first;
      }
    }
    /* an abort or termination that came before a start the model took */
    for (e = 0; e < exch_ids && chosen < 0 &&
                (type == REF_CPL_ABORTED || type == REF_CPL_TERMINATED);
         e++) {
      if (ref_exchange_rx_id(e) == rx_id && ref_tx_unstart_exch(e)) {
        pull_expected();
        chosen = first_pending_of_exch(e);
      }
    }
    /* TERMINATED in place of an ABORTED held behind a TX_DONE. The model
     * ends a sequence at its last frame, earlier than the block, so a
     * termination in between can still replace the ABORTED. */
    if (chosen >= 0 && type == REF_CPL_TERMINATED &&
        pending[chosen].entry.bytes[0] == REF_CPL_ABORTED &&
        pending[chosen].entry.after_tag_care) {
      for (i = chosen + 1; i < pending_count; i++) {
        pending_t *p = &pending[i];
        if (p->matched || p->entry.stream != REF_STREAM_EXCH ||
            p->entry.exch != pending[chosen].entry.exch)
          continue;
        if (p->entry.bytes[0] == REF_CPL_TERMINATED) {
          pending[chosen].matched = 1;
          pending_unmatched--;
          chosen = i;
        }
        break;
      }
    }
    /* a timeout the model leaves open until its last bound */
    for (e = 0; e < exch_ids && chosen < 0 && timeout; e++) {
      if (ref_exchange_rx_id(e) == rx_id && ref_exchange_live(e)) {
        if (ref_expire(e, seq_id, (uint64_t)now) == 0) {
          pull_expected();
          chosen = first_pending_of_exch(e);
        } else {
          fail("completion at entry %u: %s: %s", index, text, ref_last_error());
          return;
        }
      }
    }
  }

  if (chosen < 0) {
    fail("unexpected completion at entry %u: %s", index, text);
    return;
  }
  {
    pending_t *p = &pending[chosen];
    uint8_t expected[32];
    uint8_t care[32];
    data_check_t data;
    memcpy(expected, p->entry.bytes, 32);
    memcpy(care, p->entry.care, 32);
    if (p->entry.stream == REF_STREAM_EXCH && p->entry.exch >= 0) {
      int rx_id = ref_exchange_rx_id(p->entry.exch);
      if (rx_id >= 0) {
        put_bits(expected, 32, 16, (uint64_t)rx_id);
        put_bits(care, 32, 16, 0xFFFF);
      }
    }
    check_data_before(p, text, &data);
    if (p->entry.after_tag_care && !tx_done_written(p->entry.after_tag))
      fail("completion %s written before the TX_DONE of tag %08x", text,
           p->entry.after_tag);
    if (p->entry.timed && (uint64_t)now > p->entry.not_after &&
        masked_equal(bytes, expected, care, 32))
      fail("timeout reported late: %s at cycle %lld, bound cycle %llu", text,
           now, (unsigned long long)p->entry.not_after);
    if (p->entry.stream == REF_STREAM_EXCH && p->entry.exch >= 0) {
      uint8_t *flags = exch_flag(p->entry.exch);
      int written = (bytes[1] >> 4) & 1;
      /* WRITE_ERROR exactly on the result of the sequence whose write
       * failed, else on ABORTED or TERMINATED; loose errors allow both */
      put_bits(expected, 12, 1, 0);
      put_bits(care, 12, 1, 1);
      if (type == REF_CPL_SEQ_DELIVERED || type == REF_CPL_SEQ_DISCARDED) {
        int exch = p->entry.exch;
        int seq_id = (int)p->entry.bytes[11];
        uint8_t *state = seq_flag(p->entry.sequence);
        if (data.errored)
          put_bits(expected, 12, 1, 1);
        else if (data.loose || loose_of(exch, seq_id))
          put_bits(care, 12, 1, 0);
        if (p->entry.sequence >= 0) {
          *state |= SEQ_RESULT_SEEN;
          if (written) *state |= SEQ_RESULT_FLAG;
          if (data.missing || data.unacked) *state |= SEQ_RESULT_EARLY;
        }
      } else if (type == REF_CPL_ABORTED || type == REF_CPL_TERMINATED) {
        late_failures(p->entry.exch);
        if (unreported_errors(p->entry.exch))
          put_bits(expected, 12, 1, 1);
        else if (*flags & EXCH_LOOSE_ERROR)
          put_bits(care, 12, 1, 0);
      }
      if (type == REF_CPL_SEQ_DELIVERED && (*flags & EXCH_LOSS_SEEN) &&
          ref_exchange_policy(p->entry.exch) == REF_POLICY_DISCARD_EXCH)
        fail("invariant: %s delivered after a loss under Discard Exchange",
             text);
      if (type == REF_CPL_LOSS || type == REF_CPL_LIMIT) *flags |= EXCH_LOSS_SEEN;
    }
    if (!masked_equal(bytes, expected, care, 32) &&
        ((bytes[1] ^ expected[1]) & care[1] & 0x10) &&
        p->entry.stream == REF_STREAM_EXCH) {
      int i;
      printf("  WRITE_ERROR of exchange %d, sequence %d: %d failed placement "
             "bytes, %d loose, %d not written, %d unanswered; loose SEQ_IDs:",
             p->entry.exch, p->entry.sequence, data.errored, data.loose,
             data.missing, data.unacked);
      for (i = 0; i < loose_count; i++)
        if (loose_errors[i].exch == p->entry.exch)
          printf(" %d", loose_errors[i].seq_id);
      printf("\n");
    }
    if (!masked_equal(bytes, expected, care, 32)) {
      ref_format_completion(expected, want, sizeof(want));
      fail("completion at entry %u differs\n    got      %s\n    expected "
           "%s (care %02x%02x%02x%02x...)",
           index, text, want, care[3], care[2], care[1], care[0]);
    }
    p->matched = 1;
    pending_unmatched--;
    if (p->entry.buffer_exch >= 0) buffer_returned(p->entry.buffer_exch, type);
  }
}

static void completion_bytes(uint64_t addr) {
  unsigned size = 1u << cpl_log2;
  unsigned index = (unsigned)((addr - cpl_base) / CPL_BYTES);
  unsigned byte = (unsigned)((addr - cpl_base) % CPL_BYTES);
  cpl_written[index] |= 1u << byte;
  if (cpl_written[index] != 0xFFFFFFFFu) return;
  cpl_written[index] = 0;
  {
    uint8_t bytes[CPL_BYTES];
    unsigned expected_index = (unsigned)(cpl_produced & (size - 1));
    unsigned phase = (unsigned)(((cpl_produced >> cpl_log2) & 1) ^ 1);
    unsigned i;
    for (i = 0; i < CPL_BYTES; i++)
      bytes[i] = mem_value(cpl_base + (uint64_t)index * CPL_BYTES + i);
    if (index != expected_index)
      fail("completion written at entry %u, the producer index is %u", index,
           expected_index);
    if (((expected_index + 1) & (size - 1)) == cpl_consumer)
      fail("completion entry %u written while the ring is full (consumer %u)",
           index, cpl_consumer);
    if (((bytes[1]) & 1) != phase)
      fail("completion entry %u has phase %u, expected %u", index,
           bytes[1] & 1, phase);
    cpl_produced++;
    match_completion(bytes, index);
  }
}

/* ---- Unsolicited slots -------------------------------------------------- */
static void slot_complete(unsigned slot) {
  ref_uns_slot_t want;
  uint64_t base = uns_base + (uint64_t)slot * UNS_SLOT;
  uint8_t desc[UNS_DESC];
  uint8_t expected[UNS_DESC];
  uint8_t care[UNS_DESC];
  unsigned i;
  unsigned length;
  int errored = 0;
  int bad_count = 0;
  int unacked = 0;
  int mismatched = 0;
  slots_seen++;
  for (i = 0; i < UNS_DESC; i++) desc[i] = mem_value(base + i);
  length = (unsigned)bits_of(desc, 192, 16);
  if (!ref_next_uns_slot(&want)) {
    fail("unexpected unsolicited slot %u: class %u length %u S_ID %06x OX_ID "
         "%04x",
         slot, (unsigned)bits_of(desc, 240, 2), length,
         (unsigned)bits_of(desc, 128, 24), (unsigned)bits_of(desc, 48, 16));
    return;
  }
  if (want.slot != slot)
    fail("unsolicited slot %u filled, expected slot %u", slot, want.slot);
  if (uns_slot_filled[slot])
    fail("unsolicited slot %u written while software owns it", slot);
  memcpy(expected, want.desc, UNS_DESC);
  memcpy(care, want.desc_care, UNS_DESC);
  if (want.exch >= 0) {
    int rx_id = ref_exchange_rx_id(want.exch);
    uint16_t got = (uint16_t)bits_of(desc, 208, 16);
    if (rx_id < 0) {
      if (ref_bind_rx_id(want.exch, got) != 0)
        fail("invariant: unsolicited slot %u: %s", slot, ref_last_error());
    } else {
      put_bits(expected, 208, 16, (uint64_t)rx_id);
      put_bits(care, 208, 16, 0xFFFF);
    }
  }
  put_bits(expected, 255, 1, ((want.pass & 1) ^ 1));
  put_bits(care, 255, 1, 1);
  for (i = 0; i < want.length; i++) {
    uint64_t addr = base + UNS_DESC + i;
    mem_page_t *page = page_find(addr);
    unsigned k = (unsigned)(addr & (REF_PAGE_BYTES - 1));
    if (page == NULL || page->count[k] != 1) bad_count++;
    if (page != NULL && !(page->flags[k] & MEM_ACKED) && page->count[k]) unacked++;
    if (page != NULL && (page->flags[k] & MEM_ERROR)) errored = 1;
    if (mem_value(addr) != want.payload[i]) mismatched++;
  }
  for (i = UNS_DESC + want.length; i < UNS_SLOT; i++) {
    uint64_t addr = base + i;
    mem_page_t *page = page_find(addr);
    unsigned k = (unsigned)(addr & (REF_PAGE_BYTES - 1));
    if (page != NULL && page->count[k] != 0) {
      fail("unsolicited slot %u: byte %u past the payload was written", slot,
           i);
      break;
    }
  }
  if (errored) put_bits(expected, 236, 4, 1);
  if (!masked_equal(desc, expected, care, UNS_DESC)) {
    fail("unsolicited slot %u descriptor differs: got class %u length %u "
         "RX_ID %04x flags %03x status %u phase %u SEQ_CNT %04x; expected "
         "class %u length %u RX_ID %04x flags %03x status %u phase %u SEQ_CNT "
         "%04x",
         slot, (unsigned)bits_of(desc, 240, 2), length,
         (unsigned)bits_of(desc, 208, 16), (unsigned)bits_of(desc, 224, 12),
         (unsigned)bits_of(desc, 236, 4), (unsigned)bits_of(desc, 255, 1),
         (unsigned)bits_of(desc, 64, 16),
         (unsigned)bits_of(expected, 240, 2), want.length,
         (unsigned)bits_of(expected, 208, 16),
         (unsigned)bits_of(expected, 224, 12),
         (unsigned)bits_of(expected, 236, 4),
         (unsigned)bits_of(expected, 255, 1),
         (unsigned)bits_of(expected, 64, 16));
  }
  if (bad_count || unacked || mismatched)
    fail("unsolicited slot %u payload: %d bytes not written exactly once, %d "
         "without write response before the descriptor, %d differ",
         slot, bad_count, unacked, mismatched);
  for (i = 0; i < UNS_SLOT; i++) {
    mem_page_t *page = page_find(base + i);
    unsigned k = (unsigned)((base + i) & (REF_PAGE_BYTES - 1));
    if (page != NULL) {
      page->count[k] = 0;
      page->acked[k] = 0;
      page->error_at[k] = 0;
      page->error_mask[k] = 0;
    }
  }
  uns_slot_filled[slot] = 1;
  uns_filled++;
}

/* ---- AXI ---------------------------------------------------------------- */
void tb_axi_read_beat(int id, long long addr, svBitVecVal *data) {
  int kind = region_of((uint64_t)addr);
  if (!((id == 0 && kind == REGION_COMMAND) || (id == 1 && kind == REGION_LIST) ||
        (id == 2 && kind == REGION_TRANSMIT)))
    fail("AXI read with ID %d at %016llx outside the %s", id,
         (unsigned long long)addr,
         id == 0   ? "command ring"
         : id == 1 ? "page lists"
         : id == 2 ? "transmit buffers"
                   : "readable regions");
  tb_mem_peek_beat(addr, data);
}

static void burst_add(int serial, uint64_t addr) {
  burst_t *b = &bursts[serial & (BURST_SLOTS - 1)];
  if (!b->used || b->serial != serial) {
    if (b->used) fail("testbench: more than %d write bursts outstanding", BURST_SLOTS);
    b->used = 1;
    b->serial = serial;
    b->count = 0;
  }
  if (b->count == b->cap) {
    b->cap = b->cap ? b->cap * 2 : 64;
    b->addrs = (uint64_t *)realloc(b->addrs, b->cap * sizeof(uint64_t));
  }
  b->addrs[b->count++] = addr;
}

static void write_byte(int id, uint64_t addr, uint8_t value, int serial) {
  int kind = region_of(addr);
  mem_page_t *page = page_of(addr);
  unsigned k = (unsigned)(addr & (REF_PAGE_BYTES - 1));
  page->value[k] = value;
  if (page->count[k] < 255) page->count[k]++;
  page->flags[k] &= (uint8_t) ~(MEM_ACKED | MEM_ERROR);
  burst_add(serial, addr);

  switch (kind) {
    case REGION_DATA: {
      ref_byte_t b;
      if (id != AXI_ID_DATA)
        fail("write to data buffer %016llx with AXI ID %d",
             (unsigned long long)addr, id);
      ref_expected_byte(addr, &b);
      if (race.active && b.exch == race.exch) {
        race_resolve(0);
        ref_expected_byte(addr, &b);
      }
      if (!b.tolerated && b.fenced &&
          (page->count[k] > b.expected ||
           (b.expected == 1 && value != b.value))) {
        uint8_t *flags = exch_flag(b.exch);
        fenced_writes++;
        if (!(*flags & EXCH_FENCED_WRITE)) {
          *flags |= EXCH_FENCED_WRITE;
          fail("invariant: write of %02x at %016llx over a byte accepted "
               "before a rejected cut-through frame (write %u of %d "
               "expected, exchange %d RX_ID %d)",
               value, (unsigned long long)addr, page->count[k], b.expected,
               b.exch, ref_exchange_rx_id(b.exch));
        }
      } else if (b.expected == 0 && !b.tolerated) {
        fail("invariant: write of %02x at %016llx, which no accepted byte "
             "occupies (exchange %d RX_ID %d)",
             value, (unsigned long long)addr, b.exch,
             ref_exchange_rx_id(b.exch));
      } else if (!b.tolerated && page->count[k] > b.expected) {
        fail("invariant: byte at %016llx written %u times, expected %d "
             "(exchange %d)",
             (unsigned long long)addr, page->count[k], b.expected, b.exch);
      } else if (!b.tolerated && b.expected == 1 && value != b.value) {
        fail("byte at %016llx written %02x, expected %02x (exchange %d RX_ID "
             "%d)",
             (unsigned long long)addr, value, b.value, b.exch,
             ref_exchange_rx_id(b.exch));
      }
      break;
    }
    case REGION_COMPLETION:
      if (id != AXI_ID_COMPLETION)
        fail("completion entry write at %016llx with AXI ID %d",
             (unsigned long long)addr, id);
      break;
    case REGION_UNSOLICITED:
      if (id != AXI_ID_RING)
        fail("unsolicited slot write at %016llx with AXI ID %d",
             (unsigned long long)addr, id);
      break;
    case REGION_COMMAND:
    case REGION_LIST:
    case REGION_TRANSMIT:
      fail("write at %016llx into host-owned %s", (unsigned long long)addr,
           kind == REGION_COMMAND ? "command ring"
           : kind == REGION_LIST  ? "page list"
                                  : "transmit buffer");
      break;
    default:
      fail("invariant: write at %016llx outside every host structure",
           (unsigned long long)addr);
      break;
  }
}

void tb_axi_write_beat(int id, int serial, long long beat_addr,
                       const svBitVecVal *data, const svBitVecVal *strb) {
  int i;
  uint64_t base = (uint64_t)beat_addr & ~31ULL;
  int uns_touched = 0;
  unsigned uns_slot = 0;
  if (id == AXI_ID_DATA) check_returned(base, data, strb);
  for (i = 0; i < 32; i++) {
    if ((strb[0] >> i) & 1) {
      uint64_t addr = base + (uint64_t)i;
      uint8_t value = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
      write_byte(id, addr, value, serial);
      if (region_of(addr) == REGION_COMPLETION) {
        completion_bytes(addr);
      }
      if (region_of(addr) == REGION_UNSOLICITED) {
        uint64_t offset = addr - uns_base;
        unsigned slot = (unsigned)(offset / UNS_SLOT);
        unsigned within = (unsigned)(offset % UNS_SLOT);
        if (within < UNS_DESC) {
          uns_desc_written[slot] |= 1ULL << within;
          uns_slot = slot;
          uns_touched = 1;
        }
      }
    }
  }
  /* The defined fields are in the first 32 bytes of the descriptor */
  if (uns_touched && (uns_desc_written[uns_slot] & 0xFFFFFFFFULL) == 0xFFFFFFFFULL) {
    uns_desc_written[uns_slot] = 0;
    slot_complete(uns_slot);
  }
}

void tb_axi_write_resp(int serial, int resp) {
  burst_t *b = &bursts[serial & (BURST_SLOTS - 1)];
  int i;
  if (!b->used || b->serial != serial) return;
  for (i = 0; i < b->count; i++) {
    mem_page_t *page = page_of(b->addrs[i]);
    unsigned k = (unsigned)(b->addrs[i] & (REF_PAGE_BYTES - 1));
    page->flags[k] |= MEM_ACKED;
    if (page->acked[k] < 255) page->acked[k]++;
    if (resp != 0) {
      ref_byte_t e;
      unsigned n = page->acked[k] > 8 ? 8 : page->acked[k];
      page->flags[k] |= MEM_ERROR;
      page->error_at[k] = page->acked[k];
      if (n > 0) page->error_mask[k] |= (uint8_t)(1u << (n - 1));
      ref_expected_byte(b->addrs[i], &e);
      if (e.exch >= 0 && e.tolerated) loose_add(e.exch, e.tolerated_seq_id);
    }
  }
  b->used = 0;
  b->count = 0;
}

/* ---- Transmit frames ---------------------------------------------------- */
/* One frame seen at the MAC transmit port, payload staged beat by beat */
void tb_sb_tx_frame(int r_ctl, int d_id, int cs_ctl, int s_id, int type,
                    int f_ctl, int seq_id, int df_ctl, int seq_cnt, int ox_id,
                    int rx_id, int parameter, int flags, int sof, int length) {
  ref_header_t h;
  memset(&h, 0, sizeof(h));
  h.r_ctl = (uint8_t)r_ctl;
  h.d_id = (uint32_t)d_id & 0xFFFFFF;
  h.cs_ctl = (uint8_t)cs_ctl;
  h.s_id = (uint32_t)s_id & 0xFFFFFF;
  h.type = (uint8_t)type;
  h.f_ctl = (uint32_t)f_ctl & 0xFFFFFF;
  h.seq_id = (uint8_t)seq_id;
  h.df_ctl = (uint8_t)df_ctl;
  h.seq_cnt = (uint16_t)seq_cnt;
  h.ox_id = (uint16_t)ox_id;
  h.rx_id = (uint16_t)rx_id;
  h.parameter = (uint32_t)parameter;
  h.flags = (uint16_t)(flags & 0x7FF);
  pull_expected();
  if (ref_tx_frame(&h, sof, ref_dpi_staged_payload((unsigned)length),
                   (unsigned)length) != 0)
    fail("transmit %s", ref_tx_message());
  drop_revived();
}

/* ---- Status and final checks -------------------------------------------- */
/* Completions and unsolicited slots still expected */
int tb_sb_pending(void) {
  pull_expected();
  return pending_unmatched + ref_pending_uns_slots() + race.active +
         ref_tx_pending();
}

int tb_sb_completions(void) { return completions_seen; }

/* TIMEOUT losses since the last call, with the cycles of the first and last */
int tb_sb_timeout_stats(long long *first, long long *last) {
  int count = timeouts_seen;
  *first = timeout_first;
  *last = timeout_last;
  timeouts_seen = 0;
  return count;
}
int tb_sb_slots(void) { return slots_seen; }

void tb_sb_report_pending(void) {
  int i;
  int shown = 0;
  char text[400];
  pull_expected();
  for (i = 0; i < pending_count; i++) {
    if (pending[i].matched) continue;
    if (shown++ < 20) {
      ref_format_completion(pending[i].entry.bytes, text, sizeof(text));
      printf("  pending completion (exchange %d RX_ID %d): %s\n",
             pending[i].entry.exch, ref_exchange_rx_id(pending[i].entry.exch),
             text);
    }
  }
  if (shown > 20) printf("  ... %d pending completions in all\n", shown);
  ref_tx_report();
}

typedef struct {
  int missing;
  int twice;
  int wrong;
  int reported;
} final_check_t;

static void final_range(const ref_range_t *range, void *context) {
  final_check_t *check = (final_check_t *)context;
  uint32_t i;
  for (i = 0; i < range->length; i++) {
    uint64_t addr = range->addr + i;
    ref_byte_t b;
    mem_page_t *page = page_find(addr);
    unsigned k = (unsigned)(addr & (REF_PAGE_BYTES - 1));
    unsigned count = page ? page->count[k] : 0;
    ref_expected_byte(addr, &b);
    if (b.expected == 0) continue;
    if (count == 0) {
      if (check->reported++ < 10)
        fail("invariant: accepted byte at %016llx (exchange %d) never written",
             (unsigned long long)addr, b.exch);
      check->missing++;
    } else if (!b.tolerated && (int)count != b.expected) {
      if (check->reported++ < 10)
        fail("invariant: accepted byte at %016llx written %u times, expected "
             "%d",
             (unsigned long long)addr, count, b.expected);
      check->twice++;
    } else if (page->value[k] != b.value) {
      if (check->reported++ < 10)
        fail("byte at %016llx holds %02x, expected %02x",
             (unsigned long long)addr, page->value[k], b.value);
      check->wrong++;
    }
  }
}

/* Each byte once: the range lists repeat a byte per placement */
int tb_sb_final_check(void) {
  final_check_t check;
  int e;
  int exch_ids = ref_exchange_count();
  ref_uns_slot_t slot;
  memset(&check, 0, sizeof(check));
  for (e = 0; e < exch_ids; e++) ref_exchange_ranges(e, final_range, &check);
  if (check.missing || check.twice || check.wrong)
    printf("  host bytes: %d never written, %d written the wrong number of "
           "times, %d wrong\n",
           check.missing, check.twice, check.wrong);
  if (fenced_writes > 0)
    fail("invariant: %d byte writes in all over bytes accepted before a "
         "rejected cut-through frame",
         fenced_writes);
  late_failures(-1);
  pull_expected();
  if (pending_unmatched > 0 || ref_tx_pending() > 0) {
    fail("%d expected completions never written, %d transmit commands not "
         "ended",
         pending_unmatched, ref_tx_pending());
    tb_sb_report_pending();
  }
  if (ref_next_uns_slot(&slot)) {
    unsigned first = slot.slot;
    int more = 1;
    while (ref_next_uns_slot(&slot)) more++;
    fail("%d expected unsolicited slots never filled (first slot %u)", more,
         first);
  }
  return error_count;
}

#ifdef __cplusplus
}
#endif
