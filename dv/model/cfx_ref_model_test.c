/* ============================================================================
 * cfx_ref_model_test.c : self-test of the reference model
 * ============================================================================
 */
#include "cfx_ref_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static int errors;
static const char *scenario;
static uint8_t payload[4096];

#define CHECK(condition)                                              \
  do {                                                                \
    if (!(condition)) {                                               \
      printf("cfx_ref_model_test %s, line %d failed: %s\n", scenario, \
             __LINE__, #condition);                                   \
      errors++;                                                       \
    }                                                                 \
  } while (0)

/* ---- Stimulus helpers --------------------------------------------------- */
#define PORT 0x0A0B0C
#define SID 0x010203
#define SID_OTHER 0x010204
#define FLAGS_CMD (REF_RXF_FIRST_SEQ | REF_RXF_END_SEQ | REF_RXF_SEQ_INIT)
#define FS REF_RXF_FIRST_SEQ
#define LS REF_RXF_LAST_SEQ
#define ES REF_RXF_END_SEQ
#define RO REF_RXF_REL_OFF
#define ANY (-1)

#define PROCESS REF_POLICY_PROCESS
#define DISCARD_SEQ REF_POLICY_DISCARD_SEQ
#define DISCARD_EXCH REF_POLICY_DISCARD_EXCH

static uint64_t login_param(unsigned rx_size, unsigned concurrent,
                            unsigned per_exch, unsigned mask, int random,
                            int ci) {
  return (uint64_t)rx_size | ((uint64_t)concurrent << 12) |
         ((uint64_t)per_exch << 20) | ((uint64_t)mask << 24) |
         ((uint64_t)random << 27) | ((uint64_t)ci << 28) | (10ULL << 32);
}

static ref_header_t header(uint32_t s_id, uint16_t ox_id, uint16_t rx_id,
                           uint8_t seq_id, uint16_t cnt, uint16_t flags,
                           int sof, uint32_t parameter, int policy) {
  ref_header_t h;
  memset(&h, 0, sizeof(h));
  h.r_ctl = (flags & REF_RXF_FIRST_SEQ) ? 0x06 : 0x01;
  h.d_id = PORT;
  h.s_id = s_id;
  h.type = 0x08;
  h.seq_id = seq_id;
  h.seq_cnt = cnt;
  h.ox_id = ox_id;
  h.rx_id = rx_id;
  h.parameter = parameter;
  h.flags = (uint16_t)(flags | ((unsigned)policy << REF_RXF_ABORT_COND_SHIFT));
  h.sof_initiate = sof;
  return h;
}

/* Verdict of the last frame sent through frame() */
static ref_verdict_t verdict;
static int crc_good = 1;

static int frame(uint32_t s_id, uint16_t ox_id, uint16_t rx_id, uint8_t seq_id,
                 uint16_t cnt, uint16_t flags, int sof, uint32_t parameter,
                 unsigned length, int policy) {
  ref_header_t h =
      header(s_id, ox_id, rx_id, seq_id, cnt, flags, sof, parameter, policy);
  return ref_rx_frame(&h, payload, length, crc_good, &verdict);
}

/* Frame of the exchange under test: key (SID, ox), RX_ID rx */
static uint16_t cur_ox;
static uint16_t cur_rx;
static int cur_policy;

static int fx(uint8_t seq_id, uint16_t cnt, uint16_t flags, int sof,
              uint32_t parameter, unsigned length) {
  uint16_t rx_id = (flags & FS) ? 0xFFFF : cur_rx;
  return frame(SID, cur_ox, rx_id, seq_id, cnt, flags | RO, sof, parameter,
               length, cur_policy);
}

static uint64_t field(const ref_completion_t *e, unsigned lo, unsigned width) {
  uint64_t value = 0;
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned bit = lo + i;
    value |= (uint64_t)((e->bytes[bit >> 3] >> (bit & 7)) & 1) << i;
  }
  return value;
}

static int cared(const ref_completion_t *e, unsigned lo, unsigned width) {
  unsigned i;
  for (i = 0; i < width; i++) {
    unsigned bit = lo + i;
    if (!((e->care[bit >> 3] >> (bit & 7)) & 1)) return 0;
  }
  return 1;
}

/* Expected entry: ANY leaves a field unchecked; NONE requires it uncared */
#define NONE (-2)
typedef struct {
  int type;
  int reason;
  int seq_id;
  int first;
  int last;
  int flags_set;   /* flag bits (ref_cpl_flag) that must be set */
  int flags_clear; /* flag bits that must be clear */
} want_t;

static int check_field(const ref_completion_t *e, unsigned lo, unsigned width,
                       int want, const char *name, int index) {
  if (want == ANY) return 1;
  if (want == NONE) {
    if (cared(e, lo, width)) {
      printf("  entry %d: %s is checked, expected unchecked\n", index, name);
      return 0;
    }
    return 1;
  }
  if (!cared(e, lo, width) || field(e, lo, width) != (uint64_t)want) {
    printf("  entry %d: %s %s%llx, expected %x\n", index, name,
           cared(e, lo, width) ? "" : "unchecked ",
           (unsigned long long)field(e, lo, width), want);
    return 0;
  }
  return 1;
}

static int expect(const want_t *list, int count) {
  ref_completion_t entry;
  char text[400];
  int i;
  int ok = 1;
  for (i = 0; i < count; i++) {
    const want_t *w = &list[i];
    unsigned flags;
    if (!ref_next_completion(&entry)) {
      printf("  entry %d missing, expected type %02x\n", i, w->type);
      return 0;
    }
    ref_format_completion(entry.bytes, text, sizeof(text));
    if (entry.bytes[0] != w->type) {
      printf("  entry %d: %s, expected type %02x\n", i, text, w->type);
      ok = 0;
      continue;
    }
    ok &= check_field(&entry, 16, 8, w->reason, "reason", i);
    ok &= check_field(&entry, 88, 8, w->seq_id, "SEQ_ID", i);
    ok &= check_field(&entry, 96, 16, w->first, "first SEQ_CNT", i);
    ok &= check_field(&entry, 112, 16, w->last, "last SEQ_CNT", i);
    flags = (unsigned)field(&entry, 9, 7);
    if ((w->flags_set || w->flags_clear) &&
        (!cared(&entry, 9, 6) ||
         (flags & (unsigned)w->flags_set) != (unsigned)w->flags_set ||
         (flags & (unsigned)w->flags_clear) != 0)) {
      printf("  entry %d: flags %02x, expected set %02x clear %02x\n", i, flags,
             w->flags_set, w->flags_clear);
      ok = 0;
    }
  }
  while (ref_next_completion(&entry)) {
    ref_format_completion(entry.bytes, text, sizeof(text));
    printf("  extra entry %s\n", text);
    ok = 0;
  }
  return ok;
}

/* Entry shorthands */
#define W_NEW \
  { REF_CPL_NEW_EXCHANGE, ANY, ANY, ANY, ANY, 0, 0 }
#define W_DONE \
  { REF_CPL_COMMAND_DONE, ANY, ANY, ANY, ANY, 0, 0 }
#define W_ERR(r) \
  { REF_CPL_COMMAND_ERROR, r, ANY, ANY, ANY, 0, 0 }
#define W_DELIV(id) \
  { REF_CPL_SEQ_DELIVERED, ANY, id, ANY, ANY, 0, REF_FLAG_LOSS }
#define W_DELIV_LOSS(id) \
  { REF_CPL_SEQ_DELIVERED, ANY, id, ANY, ANY, REF_FLAG_LOSS, 0 }
#define W_DISC(id) \
  { REF_CPL_SEQ_DISCARDED, ANY, id, ANY, ANY, 0, 0 }
#define W_LOSS(r, id, f, l) \
  { REF_CPL_LOSS, r, id, f, l, 0, 0 }
#define W_LIMIT(id) \
  { REF_CPL_LIMIT, ANY, id, ANY, ANY, 0, 0 }
#define W_REFUSED(r) \
  { REF_CPL_REFUSED, r, ANY, ANY, ANY, 0, 0 }
#define W_ABORTED \
  { REF_CPL_ABORTED, ANY, ANY, ANY, ANY, 0, 0 }
#define W_TERM \
  { REF_CPL_TERMINATED, ANY, ANY, ANY, ANY, 0, 0 }
#define EXPECT(...)                                                \
  do {                                                             \
    static const want_t list_[] = {__VA_ARGS__};                   \
    CHECK(expect(list_, (int)(sizeof(list_) / sizeof(list_[0])))); \
  } while (0)
#define EXPECT_NONE() CHECK(expect(NULL, 0))

static int reclaim_on;

static void reset_model(int timer) {
  ref_config_t config;
  int i;
  config.exch_log2 = 12;
  config.login_log2 = 9;
  config.max_payload = 2112;
  config.timer_built = timer;
  config.reclaim_built = reclaim_on;
  ref_reset(&config);
  ref_set_port_id(PORT);
  ref_set_uns_ring(0x80000000ULL, 6);
  ref_set_tick_period(8);
  for (i = 0; i < (int)sizeof(payload); i++) payload[i] = (uint8_t)(i * 7 + 1);
}

static void setup_login(unsigned concurrent, unsigned per_exch, int random,
                        int ci, int timer) {
  reset_model(timer);
  CHECK(ref_login_command(REF_LOGIN_INSTALL, 3, SID,
                          login_param(2112, concurrent, per_exch, 7, random,
                                      ci)) == REF_LOGIN_OK);
}

static void setup(int random, int ci) { setup_login(16, 2, random, ci, 0); }

/* Opens an exchange with a command frame and binds RX_ID rx_id */
static int open_exchange(uint16_t ox_id, uint16_t rx_id, int policy) {
  int id;
  CHECK(frame(SID, ox_id, 0xFFFF, 0, 0, FLAGS_CMD, 1, 0, 32, policy) ==
        REF_ACCEPT);
  id = ref_exchange_find(SID, ox_id);
  CHECK(id >= 0);
  CHECK(ref_bind_rx_id(id, rx_id) == 0);
  cur_ox = ox_id;
  cur_rx = rx_id;
  cur_policy = policy;
  return id;
}

/* Binds the exchange under test after its first frame arrived */
static int bind_current(uint16_t ox_id, uint16_t rx_id, int policy) {
  int id = ref_exchange_find(SID, ox_id);
  if (id < 0) id = ref_exchange_count() - 1;
  CHECK(id >= 0 && ref_bind_rx_id(id, rx_id) == 0);
  cur_ox = ox_id;
  cur_rx = rx_id;
  cur_policy = policy;
  return id;
}

static void post(uint16_t rx_id, unsigned base) {
  uint64_t pages[2] = {0x100000ULL + base * 0x2000ULL,
                       0x101000ULL + base * 0x2000ULL};
  CHECK(ref_post_buffer(rx_id, 0x77, 8192, 12, 0, base, 2, pages) ==
        REF_CMDERR_NONE);
}

static void skip_entries(int count) {
  ref_completion_t entry;
  while (count-- > 0) CHECK(ref_next_completion(&entry));
}

static void begin(const char *name) { scenario = name; }

/* ---- Basic flow --------------------------------------------------------- */
static void test_smoke(void) {
  ref_byte_t b;
  int i;
  begin("smoke");
  setup(0, 0);
  open_exchange(0x100, 5, PROCESS);
  post(5, 0);
  for (i = 0; i < 4; i++)
    CHECK(fx(1, (uint16_t)i, i == 3 ? ES : 0, i == 0, (uint32_t)i * 512, 512) ==
          REF_ACCEPT);
  ref_expected_byte(0x100000 + 1000, &b);
  CHECK(b.expected == 1 && b.value == payload[1000 - 512]);
  ref_expected_byte(0x100000 + 2048, &b);
  CHECK(b.expected == 0);
  CHECK(ref_close(5, 0x78) == REF_CMDERR_NONE);
  EXPECT(W_NEW, W_DELIV(0), W_DONE, W_DELIV(1), W_DONE);
  CHECK(ref_rx_frames() == 5);
  CHECK(ref_live_exchanges() == 0);
  CHECK(ref_open_sequences() == 0);
  CHECK(frame(SID, 0x100, 5, 2, 0, ES, 1, 0, 32, 0) == REF_DROP_RX_ID);
  CHECK(frame(SID, 0x100, 0xFFFF, 2, 0, ES, 1, 0, 32, 0) ==
        REF_DROP_NO_EXCHANGE);
}

/* Discard Sequence keeps the sequence open and discarding until its end
 * frame; Process accepts the frame that reveals a gap. */
static void test_policies(void) {
  begin("policies, Discard Sequence");
  setup(0, 0);
  open_exchange(0x200, 9, DISCARD_SEQ);
  post(9, 0);
  skip_entries(3);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 1, 0, 0, 256, 256) == REF_ACCEPT);
  CHECK(fx(1, 1, 0, 0, 256, 256) == REF_DROP_DUPLICATE);
  CHECK(fx(1, 3, 0, 0, 768, 256) == REF_DROP_DISCARD);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 2, 2));
  CHECK(ref_open_sequences() == 1);
  CHECK(fx(1, 5, 0, 0, 1280, 256) == REF_DROP_DISCARD);
  CHECK(fx(1, 4, 0, 0, 1024, 256) == REF_DROP_DUPLICATE);
  EXPECT_NONE();
  CHECK(fx(1, 6, ES, 0, 1536, 256) == REF_DROP_DISCARD);
  EXPECT(W_DISC(1));
  CHECK(ref_open_sequences() == 0);
  CHECK(fx(1, 7, 0, 0, 1536, 256) == REF_DROP_STALE);
  CHECK(ref_drop_count(REF_DROP_DUPLICATE) == 2);
  CHECK(ref_drop_count(REF_DROP_DISCARD) == 3);
  CHECK(ref_drop_count(REF_DROP_STALE) == 1);

  begin("policies, Process");
  setup(0, 0);
  open_exchange(0x200, 9, PROCESS);
  post(9, 0);
  skip_entries(3);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 2, ES, 0, 512, 256) == REF_ACCEPT);
  {
    static const want_t list[] = {
        W_LOSS(REF_LOSS_GAP, 1, 1, 1),
        {REF_CPL_SEQ_DELIVERED, ANY, 1, 0, 2, REF_FLAG_LOSS, 0}};
    CHECK(expect(list, 2));
  }

  begin("policies, Discard Exchange");
  setup(0, 0);
  open_exchange(0x200, 9, DISCARD_EXCH);
  post(9, 0);
  skip_entries(3);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 2, 0, 0, 512, 256) == REF_DROP_DISCARD);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 1, 1), W_DISC(1));
  CHECK(fx(1, 4, ES, 0, 1024, 256) == REF_DROP_DISCARD);
  CHECK(fx(2, 0, ES, 1, 0, 256) == REF_DROP_DISCARD);
  EXPECT_NONE();
  CHECK(ref_close(9, 1) == REF_CMDERR_NONE);
  EXPECT(W_DONE);
}

static void test_tag_full(void) {
  unsigned target = ref_tag_set(SID, 0x1000, 12);
  unsigned opened = 0;
  uint16_t ox;
  int result = 0;
  ref_completion_t entry;
  begin("tag set and CAM full");
  setup(0, 0);
  ref_set_uns_ring(0x80000000ULL, 12);
  for (ox = 0x1000; ox != 0xFFFF && opened <= 20; ox++) {
    if (ref_tag_set(SID, ox, 12) != target) continue;
    result = frame(SID, ox, 0xFFFF, 0, 0, FLAGS_CMD, 1, 0x12345678, 32, 2);
    if (result != REF_ACCEPT) break;
    opened++;
  }
  CHECK(opened == 20);
  CHECK(result == REF_DROP_REFUSED);
  while (ref_next_completion(&entry) && entry.bytes[0] != REF_CPL_REFUSED) {
  }
  /* header in the unsolicited descriptor layout, word 0 in bits 255:224 */
  CHECK(entry.bytes[0] == REF_CPL_REFUSED &&
        entry.bytes[2] == REF_REFUSE_TABLE_FULL);
  CHECK(field(&entry, 248, 8) == 0x06 && field(&entry, 224, 24) == PORT);
  CHECK(field(&entry, 192, 24) == SID && field(&entry, 64, 32) == 0x12345678);
  CHECK(field(&entry, 112, 16) == ox && field(&entry, 96, 16) == 0xFFFF);
  CHECK(cared(&entry, 64, 192));
}

static void test_crc_and_oversize(void) {
  ref_header_t h;
  ref_byte_t b;
  begin("CRC and oversize");
  setup(0, 0);
  open_exchange(0x400, 12, PROCESS);
  post(12, 0);
  h = header(SID, 0x400, 12, 1, 0, RO, 1, 0, 2);
  CHECK(ref_rx_frame(&h, payload, 512, 0, NULL) == REF_DROP_CRC);
  ref_expected_byte(0x100000 + 100, &b);
  CHECK(b.tolerated && b.expected == 0);
  CHECK(ref_rx_frame(&h, payload, 512, 1, NULL) == REF_ACCEPT);
  h = header(SID, 0x400, 12, 1, 1, RO, 0, 512, 2);
  CHECK(ref_rx_frame(&h, payload, 2144, 1, NULL) == REF_DROP_OVERSIZE);
  h = header(SID, 0x400, 12, 1, 2, RO | ES, 0, 512 + 2144, 2);
  CHECK(ref_rx_frame(&h, payload, 256, 1, NULL) == REF_ACCEPT);
  CHECK(ref_drop_count(REF_DROP_CRC) == 1);
  CHECK(ref_drop_count(REF_DROP_OVERSIZE) == 1);
  skip_entries(3);
  EXPECT(W_LOSS(REF_LOSS_REJECTED, 1, 1, 1), W_DELIV_LOSS(1));
}

/* A rejected end-of-sequence frame still ends its sequence */
static void test_rejected_end(void) {
  begin("rejected end frame, Process");
  setup(0, 0);
  open_exchange(0x100, 4, PROCESS);
  post(4, 0);
  skip_entries(3);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 1, LS | ES, 0, 256, 2200) == REF_DROP_OVERSIZE);
  {
    static const want_t list[] = {
        W_LOSS(REF_LOSS_REJECTED, 1, 1, 1),
        {REF_CPL_SEQ_DELIVERED, ANY, 1, 0, 1,
         REF_FLAG_LOSS | REF_FLAG_LAST_SEQ | REF_FLAG_EXCH_ENDED, 0}};
    CHECK(expect(list, 2));
  }
  CHECK(ref_exchange_find(SID, 0x100) < 0);

  begin("rejected end frame, Discard Sequence");
  setup(0, 0);
  open_exchange(0x100, 4, DISCARD_SEQ);
  post(4, 0);
  skip_entries(3);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 1, ES, 0, 9000, 256) == REF_DROP_OVERSIZE);
  EXPECT(W_LOSS(REF_LOSS_REJECTED, 1, 1, 1), W_DISC(1));
  CHECK(ref_open_sequences() == 0);
}

static void test_timeout(void) {
  begin("timeout");
  setup_login(16, 2, 0, 0, 1);
  ref_advance_time(100);
  open_exchange(0x500, 20, DISCARD_SEQ);
  post(20, 0);
  CHECK(fx(1, 0, 0, 1, 0, 256) == 0);
  ref_advance_time(100 + 10 * 8);
  CHECK(ref_expire(ref_exchange_find(SID, 0x500), 1, 100 + 10 * 8) != 0);
  CHECK(ref_open_sequences() == 1);
  ref_advance_time(100 + 10 * 8 + 200);
  CHECK(ref_open_sequences() == 1);
  ref_advance_time(100 + 2000);
  CHECK(ref_open_sequences() == 0);
  CHECK(fx(1, 1, 0, 0, 256, 256) == REF_DROP_STALE);
  skip_entries(3);
  EXPECT(W_LOSS(REF_LOSS_TIMEOUT, 1, ANY, ANY), W_DISC(1));

  begin("timeout named by the block inside its window");
  setup_login(16, 2, 0, 0, 1);
  ref_advance_time(100);
  open_exchange(0x501, 21, PROCESS);
  post(21, 0);
  CHECK(fx(1, 0, 0, 1, 0, 256) == 0);
  CHECK(ref_expire(ref_exchange_find(SID, 0x501), 1, 100 + 10 * 8 + 1) == 0);
  CHECK(ref_open_sequences() == 0);
  skip_entries(3);
  EXPECT(W_LOSS(REF_LOSS_TIMEOUT, 1, ANY, ANY), W_DELIV_LOSS(1));

  begin("no timeout while TICK_PERIOD is 0");
  setup_login(16, 2, 0, 0, 1);
  ref_set_tick_period(0);
  ref_advance_time(100);
  open_exchange(0x502, 22, DISCARD_SEQ);
  post(22, 0);
  CHECK(fx(1, 0, 0, 1, 0, 256) == 0);
  ref_advance_time(1000000);
  CHECK(ref_open_sequences() == 1);
}

/* ---- Counterexamples of the sequence rules model ------------------------ */
static void test_s1(void) {
  int id;
  begin("S1 oversize first frame opens the exchange");
  setup(0, 0);
  cur_ox = 0x100;
  cur_policy = PROCESS;
  CHECK(fx(1, 0, FS, 1, 0, 2200) == REF_DROP_OVERSIZE);
  id = bind_current(0x100, 7, PROCESS);
  CHECK(ref_exchange_live(id));
  CHECK(fx(1, 0, FS, 1, 0, 2200) == REF_DROP_DUPLICATE);
  CHECK(fx(1, 1, FS | ES, 0, 2200, 256) == REF_ACCEPT);
  EXPECT(W_NEW, W_LOSS(REF_LOSS_REJECTED, 1, 0, 0), W_DELIV_LOSS(1));
  CHECK(ref_drop_count(REF_DROP_OVERSIZE) == 1);
  CHECK(ref_drop_count(REF_DROP_DUPLICATE) == 1);

  begin("S1 ring-full first frame opens the exchange");
  setup(0, 0);
  ref_set_uns_ring(0x80000000ULL, 1);
  CHECK(frame(SID, 0x300, 0xFFFF, 0, 0, FLAGS_CMD, 1, 0, 32, PROCESS) == 0);
  cur_ox = 0x301;
  cur_policy = DISCARD_SEQ;
  CHECK(fx(0, 0, FLAGS_CMD, 1, 0, 32) == REF_DROP_RING_FULL);
  bind_current(0x301, 9, DISCARD_SEQ);
  EXPECT(W_NEW, W_DELIV(0), W_NEW, W_LOSS(REF_LOSS_RING_FULL, 0, 0, 0),
         W_DISC(0));
  CHECK(ref_open_sequences() == 0);
}

static void test_s2(void) {
  begin("S2 refused sequence reported once");
  setup_login(16, 1, 0, 0, 1);
  ref_advance_time(10);
  cur_ox = 0x100;
  cur_policy = DISCARD_SEQ;
  CHECK(fx(1, 0, FS, 1, 0, 256) == REF_ACCEPT);
  bind_current(0x100, 4, DISCARD_SEQ);
  CHECK(fx(2, 0, 0, 1, 0, 256) == REF_DROP_LIMIT);
  EXPECT(W_NEW, W_LIMIT(2));
  ref_advance_time(10 + 2000);
  EXPECT(W_LOSS(REF_LOSS_TIMEOUT, 1, ANY, ANY), W_DISC(1));
  CHECK(fx(2, 1, ES, 0, 256, 256) == REF_DROP_DISCARD);
  EXPECT(W_DISC(2));
  CHECK(ref_open_sequences() == 0);
}

static void test_s3(void) {
  begin("S3 refused frame advances the exchange SEQ_CNT");
  setup_login(1, 1, 0, 1, 0);
  cur_ox = 0x100;
  cur_policy = DISCARD_SEQ;
  CHECK(fx(1, 0, FS | ES, 1, 0, 256) == REF_ACCEPT);
  bind_current(0x100, 4, DISCARD_SEQ);
  /* a second exchange holds the login's one sequence */
  CHECK(frame(SID, 0x200, 0xFFFF, 0, 0, FS, 1, 0, 32, PROCESS) == REF_ACCEPT);
  CHECK(fx(2, 1, 0, 1, 256, 256) == REF_DROP_LIMIT);
  CHECK(frame(SID, 0x200, 0xFFFF, 0, 1, FS | ES, 0, 32, 32, PROCESS) ==
        REF_ACCEPT);
  CHECK(fx(2, 1, 0, 1, 256, 256) == REF_DROP_STALE);
  CHECK(fx(2, 2, ES, 0, 512, 256) == REF_DROP_DISCARD);
  EXPECT(W_NEW, W_DELIV(1), W_NEW, W_LIMIT(2), W_DELIV(0), W_DISC(2));
  CHECK(ref_open_sequences() == 0);
}

/* Uses up every sequence status block with open sequences of other
 * exchanges, leaving free ones; returns the first OX_ID not used */
static uint16_t fill_ssbs(int free_left) {
  uint16_t ox = 0x4000;
  unsigned filler = 0x0A0000;
  int installed = 0;
  int slot = 10;
  ref_set_uns_ring(0x80000000ULL, 12);
  while (ref_open_sequences() < 1024 - free_left) {
    if (installed == 0) {
      CHECK(ref_login_command(REF_LOGIN_INSTALL, (unsigned)slot++, filler,
                              login_param(2112, 255, 2, 7, 0, 0)) ==
            REF_LOGIN_OK);
      installed = 255;
    }
    CHECK(frame(filler, ox++, 0xFFFF, 0, 0, FS, 1, 0, 16, PROCESS) ==
          REF_ACCEPT);
    if (--installed == 0) filler++;
  }
  {
    ref_completion_t entry;
    while (ref_next_completion(&entry)) {
    }
  }
  return ox;
}

static void test_s4(void) {
  uint16_t ox;
  begin("S4 refusal applies Discard Exchange");
  setup(0, 0);
  cur_ox = 0x100;
  cur_policy = DISCARD_EXCH;
  CHECK(fx(1, 0, FS | ES, 1, 0, 256) == REF_ACCEPT);
  bind_current(0x100, 4, DISCARD_EXCH);
  EXPECT(W_NEW, W_DELIV(1));
  ox = fill_ssbs(0);
  CHECK(fx(2, 0, ES, 1, 0, 256) == REF_DROP_LIMIT);
  EXPECT(W_LIMIT(2));
  CHECK(frame(0x0A0000, 0x4000, 0xFFFF, 0, 1, FS | ES, 0, 16, 16, PROCESS) ==
        REF_ACCEPT);
  skip_entries(1);
  CHECK(fx(3, 0, LS | ES, 1, 0, 256) == REF_DROP_DISCARD);
  CHECK(ref_close(4, 1) == REF_CMDERR_NONE);
  EXPECT(W_DONE);
  (void)ox;
}

static void test_s5(void) {
  begin("S5 both sequence places keep their ended records");
  setup_login(16, 2, 0, 0, 1);
  ref_advance_time(10);
  cur_ox = 0x100;
  cur_policy = DISCARD_SEQ;
  CHECK(fx(1, 0, FS, 1, 0, 256) == REF_ACCEPT);
  bind_current(0x100, 4, DISCARD_SEQ);
  CHECK(fx(2, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(2, 1, ES, 0, 256, 256) == REF_ACCEPT);
  ref_advance_time(10 + 2000);
  CHECK(fx(2, 1, ES, 0, 256, 256) == REF_DROP_STALE);
  EXPECT(W_NEW, W_DELIV(2), W_LOSS(REF_LOSS_TIMEOUT, 1, ANY, ANY), W_DISC(1));
}

static void test_s6(void) {
  begin("S6 gap reported before the limit check");
  setup_login(16, 1, 0, 1, 0);
  cur_ox = 0x100;
  cur_policy = DISCARD_SEQ;
  CHECK(fx(1, 0, FS | ES, 1, 0, 256) == REF_ACCEPT);
  bind_current(0x100, 4, DISCARD_SEQ);
  EXPECT(W_NEW, W_DELIV(1));
  fill_ssbs(0);
  CHECK(fx(3, 3, ES, 0, 768, 256) == REF_DROP_LIMIT);
  EXPECT(W_LOSS(REF_LOSS_FIRST_MISSING, 3, 1, 2), W_LIMIT(3));
}

static void test_s7(void) {
  begin("S7 held last sequence hides the exchange end");
  setup_login(16, 2, 0, 0, 1);
  ref_advance_time(10);
  cur_ox = 0x100;
  cur_policy = DISCARD_EXCH;
  CHECK(fx(1, 0, FS | ES, 1, 0, 256) == REF_ACCEPT);
  bind_current(0x100, 4, DISCARD_EXCH);
  CHECK(fx(2, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(3, 0, LS | ES, 1, 0, 256) == REF_ACCEPT);
  EXPECT(W_NEW, W_DELIV(1));
  CHECK(ref_open_sequences() == 2);
  CHECK(ref_exchange_find(SID, 0x100) < 0);
  CHECK(fx(2, 1, ES, 0, 256, 256) == REF_DROP_DISCARD);
  ref_advance_time(10 + 2000);
  EXPECT(W_LOSS(REF_LOSS_TIMEOUT, 2, ANY, ANY), W_DISC(2), W_DISC(3));
  CHECK(ref_open_sequences() == 0);
  CHECK(ref_close(4, 1) == REF_CMDERR_NONE);
  EXPECT(W_DONE);

  begin("S7 close finds the older open sequence");
  setup_login(16, 2, 0, 0, 0);
  cur_ox = 0x100;
  cur_policy = DISCARD_EXCH;
  CHECK(fx(1, 0, FS | ES, 1, 0, 256) == REF_ACCEPT);
  bind_current(0x100, 4, DISCARD_EXCH);
  CHECK(fx(2, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(3, 0, LS | ES, 1, 0, 256) == REF_ACCEPT);
  CHECK(ref_close(4, 1) == REF_CMDERR_NONE);
  {
    static const want_t list[] = {
        W_NEW,     W_DELIV(1), W_LOSS(REF_LOSS_TIMEOUT, 2, 1, 1),
        W_DISC(2), W_DISC(3),  W_DONE};
    CHECK(expect(list, 6));
  }
}

static void test_s8(void) {
  begin("S8 whole sequence lost, normal SEQ_CNT");
  setup_login(16, 1, 0, 0, 0);
  cur_ox = 0x100;
  cur_policy = DISCARD_EXCH;
  CHECK(fx(1, 0, FS | ES, 1, 0, 256) == REF_ACCEPT);
  bind_current(0x100, 4, DISCARD_EXCH);
  CHECK(fx(3, 0, LS | ES, 1, 0, 256) == REF_ACCEPT);
  EXPECT(W_NEW, W_DELIV(1), W_DELIV(3));

  begin("S8 whole sequence lost, continuously increasing SEQ_CNT");
  setup_login(16, 1, 0, 1, 0);
  cur_ox = 0x100;
  cur_policy = DISCARD_EXCH;
  CHECK(fx(1, 0, FS | ES, 1, 0, 256) == REF_ACCEPT);
  bind_current(0x100, 4, DISCARD_EXCH);
  CHECK(fx(3, 2, LS | ES, 1, 0, 256) == REF_DROP_DISCARD);
  {
    static const want_t list[] = {
        W_NEW, W_DELIV(1), {REF_CPL_LOSS, REF_LOSS_GAP, NONE, 1, 1, 0, 0}};
    CHECK(expect(list, 3));
  }
}

static void test_s9(void) {
  begin("S9 SEQ_ID reused while the earlier sequence is open");
  setup_login(16, 2, 0, 0, 0);
  cur_ox = 0x100;
  cur_policy = DISCARD_SEQ;
  CHECK(fx(1, 0, FS, 1, 0, 256) == REF_ACCEPT);
  bind_current(0x100, 4, DISCARD_SEQ);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_DROP_DUPLICATE);
  CHECK(fx(1, 1, ES, 0, 256, 256) == REF_ACCEPT);
  EXPECT(W_NEW, W_DELIV(1));
}

static void test_s10(void) {
  begin("S10 late frame in normal mode");
  setup_login(16, 1, 0, 0, 0);
  cur_ox = 0x100;
  cur_policy = DISCARD_SEQ;
  CHECK(fx(1, 0, FS | ES, 1, 0, 256) == REF_ACCEPT);
  bind_current(0x100, 4, DISCARD_SEQ);
  CHECK(fx(2, 0, ES, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(3, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 0, FS | ES, 1, 0, 256) == REF_DROP_LIMIT);
  CHECK(fx(3, 1, ES, 0, 256, 256) == REF_ACCEPT);
  EXPECT(W_NEW, W_DELIV(1), W_DELIV(2), W_LIMIT(1), W_DELIV(3));

  begin("S10 late frame in continuously increasing mode");
  setup_login(16, 1, 0, 1, 0);
  cur_ox = 0x100;
  cur_policy = DISCARD_SEQ;
  CHECK(fx(1, 0, FS | ES, 1, 0, 256) == REF_ACCEPT);
  bind_current(0x100, 4, DISCARD_SEQ);
  CHECK(fx(2, 1, ES, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(3, 2, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 0, FS | ES, 1, 0, 256) == REF_DROP_STALE);
  CHECK(fx(3, 3, ES, 0, 256, 256) == REF_ACCEPT);
  EXPECT(W_NEW, W_DELIV(1), W_DELIV(2), W_DELIV(3));
}

static void test_s11(void) {
  int first;
  begin("S11 copy of a first frame after the exchange was closed");
  setup(0, 0);
  cur_ox = 0x100;
  cur_policy = PROCESS;
  CHECK(fx(1, 0, FS | LS | ES, 1, 0, 256) == REF_ACCEPT);
  first = bind_current(0x100, 4, PROCESS);
  CHECK(ref_exchange_find(SID, 0x100) < 0);
  CHECK(ref_close(4, 1) == REF_CMDERR_NONE);
  CHECK(fx(1, 0, FS | LS | ES, 1, 0, 256) == REF_ACCEPT);
  CHECK(ref_exchange_count() == 2 && first == 0);
  {
    static const want_t list[] = {
        W_NEW,
        {REF_CPL_SEQ_DELIVERED, ANY, 1, 0, 0,
         REF_FLAG_LAST_SEQ | REF_FLAG_EXCH_ENDED, REF_FLAG_LOSS},
        W_DONE,
        W_NEW,
        W_DELIV(1)};
    CHECK(expect(list, 5));
  }
}

/* Brings a continuously increasing exchange to next SEQ_CNT FFFEh */
static void to_fffe(void) {
  uint32_t cnt;
  setup_login(16, 2, 0, 1, 0);
  open_exchange(0x100, 4, DISCARD_EXCH);
  post(4, 0);
  CHECK(fx(9, 1, 0, 1, 0, 0) == REF_ACCEPT);
  for (cnt = 2; cnt < 0xFFFD; cnt++)
    CHECK(fx(9, (uint16_t)cnt, 0, 0, 0, 0) == REF_ACCEPT);
  CHECK(fx(9, 0xFFFD, ES, 0, 0, 0) == REF_ACCEPT);
}

static void test_s12(void) {
  begin("S12 SEQ_CNT wrap in continuously increasing mode");
  to_fffe();
  CHECK(fx(1, 0xFFFE, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 0xFFFF, 0, 0, 256, 256) == REF_ACCEPT);
  CHECK(fx(1, 0x0000, ES, 0, 512, 256) == REF_ACCEPT);
  CHECK(fx(2, 0x0001, LS | ES, 1, 0, 256) == REF_ACCEPT);
  {
    static const want_t list[] = {
        W_NEW,
        W_DELIV(0),
        W_DONE,
        W_DELIV(9),
        {REF_CPL_SEQ_DELIVERED, ANY, 1, 0xFFFE, 0, 0, REF_FLAG_LOSS},
        W_DELIV(2)};
    CHECK(expect(list, 6));
  }

  begin("S12 SEQ_CNT wrap with a lost frame");
  to_fffe();
  CHECK(fx(1, 0xFFFE, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 0x0000, ES, 0, 512, 256) == REF_DROP_DISCARD);
  CHECK(fx(2, 0x0001, LS | ES, 1, 0, 256) == REF_DROP_DISCARD);
  EXPECT(W_NEW, W_DELIV(0), W_DONE, W_DELIV(9),
         W_LOSS(REF_LOSS_GAP, 1, 0xFFFF, 0xFFFF), W_DISC(1));
}

/* ---- Counterexamples of the context pipeline model ---------------------- */
static void test_p4(void) {
  ref_header_t h;
  begin("P4 first frame with bad CRC, then its retransmission");
  setup(0, 0);
  h = header(SID, 0x100, 0xFFFF, 1, 0, FS, 1, 0, PROCESS);
  CHECK(ref_rx_frame(&h, payload, 32, 0, NULL) == REF_DROP_CRC);
  CHECK(ref_exchange_count() == 0 && ref_open_sequences() == 0);
  CHECK(ref_rx_frame(&h, payload, 32, 1, NULL) == REF_ACCEPT);
  CHECK(ref_exchange_count() == 1);
  EXPECT(W_NEW);
}

static void test_p5(void) {
  ref_header_t h;
  begin("P5 login removed during an opening frame");
  setup(0, 0);
  h = header(SID, 0x100, 0xFFFF, 1, 0, FS, 1, 0, PROCESS);
  ref_rx_begin(&h);
  CHECK(ref_login_command(REF_LOGIN_REMOVE, 3, 0, 0) == REF_LOGIN_OK);
  CHECK(ref_login_command(REF_LOGIN_INSTALL, 3, SID,
                          login_param(2112, 16, 2, 7, 0, 0)) == REF_LOGIN_OK);
  CHECK(ref_rx_end(payload, 2112, 1, NULL) == REF_DROP_NO_LOGIN);
  CHECK(ref_exchange_count() == 0 && ref_open_sequences() == 0);
  EXPECT_NONE();
  CHECK(ref_rx_frame(&h, payload, 32, 1, NULL) == REF_ACCEPT);
  EXPECT(W_NEW);
}

/* ---- Sequence start rules ----------------------------------------------- */
static void test_flagged_frames(void) {
  begin("flagged frame with an open SEQ_ID, continuously increasing");
  setup_login(16, 2, 0, 1, 0);
  open_exchange(0x100, 4, DISCARD_SEQ);
  skip_entries(2);
  CHECK(fx(1, 1, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 2, 0, 0, 256, 256) == REF_ACCEPT);
  CHECK(fx(1, 1, 0, 1, 0, 256) == REF_DROP_DUPLICATE);
  CHECK(fx(1, 5, ES, 1, 0, 256) == REF_ACCEPT);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 4), W_DISC(1), W_DELIV(1));

  begin("CI start ends the open sequence, Process");
  setup_login(16, 2, 0, 1, 0);
  open_exchange(0x100, 4, PROCESS);
  skip_entries(2);
  CHECK(fx(1, 1, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(2, 2, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(3, 6, ES, 1, 0, 256) == REF_ACCEPT);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 2, 1), W_DELIV_LOSS(1),
         W_LOSS(REF_LOSS_GAP, 2, 3, 5), W_DELIV_LOSS(2), W_DELIV(3));
  CHECK(ref_open_sequences() == 0);

  begin("CI start check with no open sequence, Process");
  setup_login(16, 2, 0, 1, 0);
  open_exchange(0x100, 4, PROCESS);
  skip_entries(2);
  CHECK(fx(2, 3, ES, 1, 0, 256) == REF_ACCEPT);
  {
    static const want_t list[] = {
        {REF_CPL_LOSS, REF_LOSS_GAP, NONE, 1, 2, 0, 0}, W_DELIV(2)};
    CHECK(expect(list, 2));
  }

  begin("CI start check after a timeout reports nothing again");
  setup_login(16, 2, 0, 1, 1);
  ref_advance_time(10);
  open_exchange(0x100, 4, DISCARD_SEQ);
  skip_entries(2);
  CHECK(fx(1, 1, 0, 1, 0, 256) == REF_ACCEPT);
  ref_advance_time(10 + 2000);
  EXPECT(W_LOSS(REF_LOSS_TIMEOUT, 1, ANY, ANY), W_DISC(1));
  CHECK(fx(2, 3, ES, 1, 0, 256) == REF_ACCEPT);
  EXPECT(W_DELIV(2));

  begin("discarding sequence times out, Discard Sequence");
  setup_login(16, 2, 0, 0, 1);
  ref_advance_time(10);
  open_exchange(0x100, 4, DISCARD_SEQ);
  skip_entries(2);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 2, 0, 0, 512, 256) == REF_DROP_DISCARD);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 1, 1));
  ref_advance_time(10 + 2000);
  EXPECT(W_LOSS(REF_LOSS_TIMEOUT, 1, 3, 3), W_DISC(1));
  CHECK(fx(1, 3, ES, 0, 768, 256) == REF_DROP_STALE);
  EXPECT_NONE();

  begin("CI discarding sequence times out, a sequence lost whole after it");
  setup_login(16, 2, 0, 1, 1);
  ref_advance_time(10);
  open_exchange(0x100, 4, DISCARD_SEQ);
  skip_entries(2);
  CHECK(fx(1, 1, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 3, 0, 0, 512, 256) == REF_DROP_DISCARD);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 2, 2));
  ref_advance_time(10 + 2000);
  EXPECT(W_LOSS(REF_LOSS_TIMEOUT, 1, 4, 4), W_DISC(1));
  CHECK(fx(3, 8, ES, 1, 0, 256) == REF_ACCEPT);
  EXPECT(W_DELIV(3));
  CHECK(fx(4, 10, ES, 1, 0, 256) == REF_ACCEPT);
  {
    static const want_t list[] = {
        {REF_CPL_LOSS, REF_LOSS_GAP, NONE, 9, 9, 0, 0}, W_DELIV(4)};
    CHECK(expect(list, 2));
  }

  begin("re-login terminates an aborting exchange");
  reclaim_on = 1;
  setup_login(16, 2, 0, 0, 0);
  open_exchange(0x100, 4, PROCESS);
  skip_entries(2);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(ref_abort(4, 1) == REF_CMDERR_NONE);
  CHECK(ref_login_command(REF_LOGIN_RELOGIN, 3, 0, 0) == REF_LOGIN_OK);
  EXPECT(W_ABORTED, W_DONE, W_TERM);
  CHECK(ref_open_sequences() == 0);
  reclaim_on = 0;

  begin("unflagged frame opens with its first frames missing");
  setup_login(16, 2, 0, 0, 0);
  open_exchange(0x100, 4, PROCESS);
  skip_entries(2);
  CHECK(fx(1, 2, ES, 0, 512, 256) == REF_ACCEPT);
  {
    static const want_t list[] = {
        W_LOSS(REF_LOSS_FIRST_MISSING, 1, 0, 1),
        {REF_CPL_SEQ_DELIVERED, ANY, 1, 0, 2, REF_FLAG_LOSS, 0}};
    CHECK(expect(list, 2));
  }
}

static void test_discard_exchange_hold(void) {
  begin("Discard Exchange hold and release");
  setup(0, 0);
  open_exchange(0x300, 11, DISCARD_EXCH);
  post(11, 0);
  skip_entries(3);
  CHECK(fx(1, 0, 0, 1, 0, 128) == 0);
  CHECK(fx(2, 0, ES, 1, 1024, 128) == 0);
  EXPECT_NONE();
  CHECK(fx(1, 1, ES, 0, 128, 128) == 0);
  EXPECT(W_DELIV(1), W_DELIV(2));
  CHECK(ref_open_sequences() == 0);

  begin("Discard Exchange refusal discards the held sequence");
  setup(0, 0);
  open_exchange(0x300, 11, DISCARD_EXCH);
  post(11, 0);
  skip_entries(3);
  CHECK(fx(1, 0, 0, 1, 0, 128) == 0);
  CHECK(fx(2, 0, ES, 1, 1024, 128) == 0);
  CHECK(fx(3, 0, ES, 1, 2048, 128) == REF_DROP_LIMIT);
  CHECK(fx(1, 1, ES, 0, 128, 128) == REF_DROP_DISCARD);
  EXPECT(W_LIMIT(3), W_DISC(1), W_DISC(2));
  CHECK(ref_open_sequences() == 0);
}

static void test_close(void) {
  begin("close with an open sequence, Process");
  setup(0, 0);
  open_exchange(0x100, 4, PROCESS);
  skip_entries(2);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(ref_close(4, 1) == REF_CMDERR_NONE);
  {
    static const want_t list[] = {W_LOSS(REF_LOSS_TIMEOUT, 1, 1, 1),
                                  W_DELIV_LOSS(1), W_DONE};
    CHECK(expect(list, 3));
  }
  CHECK(ref_open_sequences() == 0);

  begin("close with a discarding sequence, Discard Sequence");
  setup(0, 0);
  open_exchange(0x100, 4, DISCARD_SEQ);
  skip_entries(2);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 2, 0, 0, 512, 256) == REF_DROP_DISCARD);
  CHECK(fx(2, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(ref_close(4, 1) == REF_CMDERR_NONE);
  {
    static const want_t list[] = {W_LOSS(REF_LOSS_GAP, 1, 1, 1), W_DISC(1),
                                  W_LOSS(REF_LOSS_TIMEOUT, 2, 1, 1), W_DISC(2),
                                  W_DONE};
    CHECK(expect(list, 5));
  }

  begin("abort closes sequences without entries");
  setup(0, 0);
  open_exchange(0x100, 4, PROCESS);
  skip_entries(2);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(ref_abort(4, 1) == REF_CMDERR_NONE);
  CHECK(fx(1, 1, ES, 0, 256, 256) == REF_DROP_ABORTING);
  CHECK(ref_close(4, 2) == REF_CMDERR_NONE);
  EXPECT(W_ABORTED, W_DONE, W_DONE);
}

static void test_exchange_end(void) {
  begin("exchange ends with another sequence open");
  setup_login(16, 2, 0, 0, 1);
  ref_advance_time(10);
  open_exchange(0x100, 4, PROCESS);
  skip_entries(2);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(2, 0, LS | ES, 1, 0, 256) == REF_ACCEPT);
  {
    static const want_t list[] = {{REF_CPL_SEQ_DELIVERED, ANY, 2, ANY, ANY,
                                   REF_FLAG_LAST_SEQ | REF_FLAG_EXCH_ENDED, 0}};
    CHECK(expect(list, 1));
  }
  CHECK(fx(1, 1, ES, 0, 256, 256) == REF_DROP_DISCARD);
  CHECK(ref_open_sequences() == 1);
  ref_advance_time(10 + 2000);
  EXPECT(W_LOSS(REF_LOSS_TIMEOUT, 1, ANY, ANY), W_DELIV_LOSS(1));
}

/* ---- Refused SEQ_ID record ---------------------------------------------- */
static void test_refused_record(void) {
  begin("refused SEQ_ID, Process");
  setup_login(16, 1, 0, 0, 0);
  open_exchange(0x100, 4, PROCESS);
  skip_entries(2);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(2, 0, 0, 1, 0, 256) == REF_DROP_LIMIT);
  CHECK(fx(2, 1, 0, 0, 256, 256) == REF_DROP_LIMIT);
  CHECK(fx(1, 1, ES, 0, 256, 256) == REF_ACCEPT);
  CHECK(fx(2, 2, ES, 0, 512, 256) == REF_ACCEPT);
  {
    static const want_t list[] = {
        W_LIMIT(2),
        W_DELIV(1),
        {REF_CPL_SEQ_DELIVERED, ANY, 2, 0, 2, REF_FLAG_LOSS, 0}};
    CHECK(expect(list, 3));
  }
  CHECK(ref_drop_count(REF_DROP_LIMIT) == 2);

  begin("refused SEQ_ID cleared by a flagged frame");
  setup_login(16, 1, 0, 0, 0);
  open_exchange(0x100, 4, PROCESS);
  skip_entries(2);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(2, 0, 0, 1, 0, 256) == REF_DROP_LIMIT);
  CHECK(fx(1, 1, ES, 0, 256, 256) == REF_ACCEPT);
  CHECK(fx(2, 0, ES, 1, 0, 256) == REF_ACCEPT);
  EXPECT(W_LIMIT(2), W_DELIV(1), W_DELIV(2));

  /* a refused SEQ_ID that also has the record of an ended sequence: a later
   * frame of it is the refused sequence, not a stale frame, so at the limit
   * it is LIMIT again with no second report */
  begin("refused SEQ_ID with an ended record, at the limit");
  setup_login(16, 1, 0, 0, 0);
  open_exchange(0x100, 4, PROCESS);
  skip_entries(2);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(0, 0, 0, 1, 4096, 256) == REF_DROP_LIMIT);
  CHECK(fx(0, 1, 0, 0, 4352, 256) == REF_DROP_LIMIT);
  CHECK(ref_drop_count(REF_DROP_STALE) == 0);
  CHECK(ref_drop_count(REF_DROP_LIMIT) == 2);
  CHECK(fx(1, 1, ES, 0, 256, 256) == REF_ACCEPT);
  CHECK(fx(0, 2, ES, 0, 4608, 256) == REF_ACCEPT);
  {
    static const want_t list[] = {
        W_LIMIT(0),
        W_DELIV(1),
        {REF_CPL_SEQ_DELIVERED, ANY, 0, 0, 2, REF_FLAG_LOSS, 0}};
    CHECK(expect(list, 3));
  }
}

/* ---- Drop precedence ----------------------------------------------------- */
static void test_drop_precedence(void) {
  ref_header_t h;
  int code;
  begin("drop precedence");
  setup(0, 0);
  open_exchange(0x100, 4, PROCESS);
  post(4, 0);
  h = header(SID, 0x100, 4, 1, 0, ES, 1, 0, PROCESS);
  h.d_id = 0x123456;
  CHECK(ref_rx_frame(&h, payload, 32, 0, NULL) == REF_DROP_CRC);
  h.ox_id = 0xFFFF;
  CHECK(ref_rx_frame(&h, payload, 32, 1, NULL) == REF_DROP_D_ID);
  h = header(0x777777, 0xFFFF, 4, 1, 0, ES, 1, 0, PROCESS);
  CHECK(ref_rx_frame(&h, payload, 32, 1, NULL) == REF_DROP_OX_ID);
  h = header(0x777777, 0x100, 0x3FF, 1, 0, ES, 1, 0, PROCESS);
  CHECK(ref_rx_frame(&h, payload, 3000, 1, NULL) == REF_DROP_NO_LOGIN);
  h = header(SID, 0x100, 0x3FF, 1, 0, ES, 1, 0, PROCESS);
  CHECK(ref_rx_frame(&h, payload, 3000, 1, NULL) == REF_DROP_RX_ID);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 0, 0, 0, 100000, 3000) == REF_DROP_DUPLICATE);
  CHECK(fx(1, 1, ES, 0, 256, 256) == REF_ACCEPT);
  CHECK(fx(1, 2, 0, 0, 512, 3000) == REF_DROP_STALE);
  CHECK(fx(2, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(3, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(4, 0, 0, 1, 0, 3000) == REF_DROP_LIMIT);
  CHECK(fx(2, 1, 0, 0, 8000, 300) == REF_DROP_OVERSIZE);
  CHECK(fx(2, 2, 0, 0, 1000, 256) == REF_DROP_OFFSET);
  CHECK(ref_abort(4, 9) == REF_CMDERR_NONE);
  CHECK(fx(2, 2, 0, 0, 256, 256) == REF_DROP_ABORTING);

  begin("drop precedence, discarding");
  setup(0, 0);
  open_exchange(0x100, 4, DISCARD_SEQ);
  post(4, 0);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 2, 0, 0, 512, 256) == REF_DROP_DISCARD);
  CHECK(fx(1, 3, 0, 0, 9999, 3000) == REF_DROP_DISCARD);
  CHECK(fx(1, 3, 0, 0, 9999, 3000) == REF_DROP_DUPLICATE);
  open_exchange(0x101, 5, DISCARD_EXCH);
  post(5, 2);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 2, ES, 0, 512, 256) == REF_DROP_DISCARD);
  CHECK(fx(1, 1, 0, 0, 256, 256) == REF_DROP_DISCARD);

  begin("stale login through RX_ID");
  setup(0, 0);
  open_exchange(0x100, 4, PROCESS);
  code = ref_login_command(REF_LOGIN_REMOVE, 3, 0, 0);
  CHECK(code == REF_LOGIN_OK);
  CHECK(ref_login_command(REF_LOGIN_INSTALL, 3, SID,
                          login_param(2112, 16, 2, 7, 0, 0)) == REF_LOGIN_OK);
  CHECK(fx(1, 0, ES, 1, 0, 256) == REF_DROP_NO_LOGIN);
  h = header(SID, 0x100, 4, 1, 0, ES, 1, 0, PROCESS);
  h.r_ctl = 0x81;
  h.type = 0;
  CHECK(ref_rx_frame(&h, payload, 0, 1, NULL) == REF_DROP_NO_LOGIN);
  CHECK(frame(SID, 0x100, 0xFFFF, 1, 0, ES, 1, 0, 256, 0) == REF_DROP_NO_LOGIN);
  CHECK(ref_drop_count(REF_DROP_NO_LOGIN) == 3);
  CHECK(ref_drop_count(REF_DROP_RX_ID) == 0);

  begin("refusal reasons in order");
  setup(0, 0);
  CHECK(ref_login_command(REF_LOGIN_INSTALL, 4, SID_OTHER,
                          login_param(2112, 1, 2, 1, 0, 0)) == REF_LOGIN_OK);
  CHECK(frame(SID_OTHER, 0x10, 0xFFFF, 0, 0, FS, 1, 0, 32, DISCARD_EXCH) == 0);
  CHECK(frame(SID_OTHER, 0x11, 0xFFFF, 0, 0, FLAGS_CMD, 1, 0, 3000, 3) ==
        REF_DROP_REFUSED);
  CHECK(frame(SID_OTHER, 0x12, 0xFFFF, 0, 0, FLAGS_CMD, 1, 0, 32,
              DISCARD_EXCH) == REF_DROP_REFUSED);
  EXPECT(W_NEW, W_REFUSED(REF_REFUSE_POLICY),
         W_REFUSED(REF_REFUSE_NO_SEQUENCE));
}

/* ---- Commands ------------------------------------------------------------ */
static int command(uint8_t opcode, uint16_t rx_id, unsigned shift,
                   uint32_t first, uint32_t length, unsigned base,
                   unsigned count, int entry_error, int list_error) {
  static const uint64_t pages[4] = {0x200000, 0x210000, 0x220000, 0x230000};
  ref_command_t c;
  memset(&c, 0, sizeof(c));
  c.opcode = opcode;
  c.rx_id = rx_id;
  c.tag = 0x55;
  c.length = length;
  c.page_shift = (uint8_t)shift;
  c.first_offset = (uint16_t)first;
  c.scatter_base = (uint16_t)base;
  c.page_count = (uint16_t)count;
  c.pages = pages;
  c.entry_read_error = entry_error;
  c.list_read_error = list_error;
  return ref_command(&c);
}

static void test_commands(void) {
  ref_byte_t b;
  int code;
  begin("command error precedence");
  setup(0, 0);
  open_exchange(0x100, 4, PROCESS);
  CHECK(command(0x07, 0x9999, 20, 0, 0, 0, 0, 1, 1) == REF_CMDERR_READ);
  CHECK(command(0x07, 0x9999, 20, 0, 0, 0, 0, 0, 1) == REF_CMDERR_OPCODE);
  CHECK(command(0x01, 0x1000, 20, 0, 0, 0, 0, 0, 1) == REF_CMDERR_RX_ID);
  CHECK(command(0x01, 0x0005, 17, 0, 4096, 0, 1, 0, 1) == REF_CMDERR_RANGE);
  CHECK(command(0x01, 0x0005, 16, 0, 4096, 0, 1, 0, 1) == REF_CMDERR_READ);
  CHECK(command(0x01, 0x0005, 16, 0, 4096, 0, 1, 0, 0) == REF_CMDERR_RX_ID);
  CHECK(command(0x01, 0x0004, 12, 0, 0, 0, 0, 0, 0) == REF_CMDERR_RANGE);
  CHECK(command(0x01, 0x0004, 12, 4096, 4096, 0, 2, 0, 0) == REF_CMDERR_RANGE);
  CHECK(command(0x01, 0x0004, 11, 0, 2048, 0, 1, 0, 0) == REF_CMDERR_RANGE);
  CHECK(command(0x01, 0x0004, 12, 0, 8192, 8191, 2, 0, 0) == REF_CMDERR_RANGE);
  CHECK(command(0x01, 0x0004, 12, 0, 4097, 0, 1, 0, 0) == REF_CMDERR_RANGE);

  /* S = 16: 64 KB pages; reserved bits above the 5-bit field are ignored */
  code = command(0x01, 0x0004, 0xF0, 100, 150000, 40, 3, 0, 0);
  CHECK(code == REF_CMDERR_NONE);
  CHECK(command(0x01, 0x0004, 16, 0, 4096, 0, 1, 0, 0) == REF_CMDERR_BUSY);
  skip_entries(2);
  EXPECT({REF_CPL_COMMAND_ERROR, REF_CMDERR_READ, ANY, ANY, ANY, 0, 0},
         W_ERR(REF_CMDERR_OPCODE), W_ERR(REF_CMDERR_RX_ID),
         W_ERR(REF_CMDERR_RANGE), W_ERR(REF_CMDERR_READ),
         W_ERR(REF_CMDERR_RX_ID), W_ERR(REF_CMDERR_RANGE),
         W_ERR(REF_CMDERR_RANGE), W_ERR(REF_CMDERR_RANGE),
         W_ERR(REF_CMDERR_RANGE), W_ERR(REF_CMDERR_RANGE), W_DONE,
         W_ERR(REF_CMDERR_BUSY));

  /* a frame across the first 64 KB page boundary */
  CHECK(fx(1, 0, 0, 1, 65336, 200) == REF_ACCEPT);
  ref_expected_byte(0x200000 + 65535, &b);
  CHECK(b.expected == 1 && b.value == payload[99]);
  ref_expected_byte(0x210000 + 0, &b);
  CHECK(b.expected == 1 && b.value == payload[100]);
  ref_expected_byte(0x210000 + 99, &b);
  CHECK(b.expected == 1 && b.value == payload[199]);
  ref_expected_byte(0x210000 + 100, &b);
  CHECK(b.expected == 0);
}

/* ---- Abort in a frame's window ------------------------------------------- */
static void test_abort_window(void) {
  ref_header_t h;
  ref_byte_t b;
  begin("abort in a frame's window");
  setup(0, 0);
  open_exchange(0x100, 4, PROCESS);
  post(4, 0);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  h = header(SID, 0x100, 4, 1, 1, RO, 0, 256, PROCESS);
  ref_rx_begin(&h);
  CHECK(ref_abort(4, 3) == REF_CMDERR_NONE);
  /* a frame in its window when the abort arrives is dropped at its end pass */
  CHECK(ref_rx_end(payload, 256, 1, NULL) == REF_DROP_ABORTING);
  ref_expected_byte(0x100000 + 300, &b);
  CHECK(b.expected == 0);
  CHECK(fx(1, 2, ES, 0, 512, 256) == REF_DROP_ABORTING);
  CHECK(ref_drop_count(REF_DROP_ABORTING) == 2);
  skip_entries(3);
  EXPECT({REF_CPL_ABORTED, ANY, 0, 1, 0, 0, 0}, W_DONE);

  begin("abort of a discarding exchange in a frame's window");
  setup(0, 0);
  open_exchange(0x100, 4, DISCARD_EXCH);
  post(4, 0);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 2, 0, 0, 512, 256) == REF_DROP_DISCARD);
  h = header(SID, 0x100, 4, 1, 3, 0, 0, 768, DISCARD_EXCH);
  h.flags |= RO;
  ref_rx_begin(&h);
  CHECK(ref_abort(4, 3) == REF_CMDERR_NONE);
  CHECK(ref_rx_end(payload, 256, 1, NULL) == REF_DROP_ABORTING);
  CHECK(fx(1, 4, ES, 0, 1024, 256) == REF_DROP_ABORTING);
  CHECK(ref_drop_count(REF_DROP_ABORTING) == 2);
  CHECK(ref_drop_count(REF_DROP_DISCARD) == 1);
}

/* ---- Limits and timeouts against a frame's window ---------------------- */
static void test_limit_window(void) {
  ref_header_t h;
  begin("limit met at the header pass holds through an abort in the window");
  setup_login(2, 2, 0, 0, 0);
  open_exchange(0x600, 30, PROCESS);
  post(30, 0);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  open_exchange(0x601, 31, PROCESS);
  post(31, 1);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(ref_open_sequences() == 2);
  h = header(SID, 0x601, 31, 2, 0, RO, 1, 0, PROCESS);
  ref_rx_begin(&h);
  CHECK(ref_abort(30, 5) == REF_CMDERR_NONE);
  CHECK(ref_open_sequences() == 1);
  CHECK(ref_rx_end(payload, 256, 1, NULL) == REF_DROP_LIMIT);
  CHECK(ref_drop_count(REF_DROP_LIMIT) == 1);
  CHECK(fx(3, 0, 0, 1, 0, 256) == REF_ACCEPT);
}

static void test_timeout_window(void) {
  ref_header_t h;
  begin("a frame of another sequence does not delay a timeout");
  setup_login(16, 2, 0, 0, 1);
  ref_advance_time(100);
  open_exchange(0x700, 40, DISCARD_SEQ);
  post(40, 0);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  ref_advance_time(150);
  h = header(SID, 0x700, 40, 2, 0, RO, 1, 4096, DISCARD_SEQ);
  ref_rx_begin(&h);
  ref_advance_time(100 + 2000);
  CHECK(ref_open_sequences() == 0);
  CHECK(ref_rx_end(payload, 256, 1, NULL) == REF_ACCEPT);
  CHECK(ref_open_sequences() == 1);
  skip_entries(3);
  EXPECT(W_LOSS(REF_LOSS_TIMEOUT, 1, ANY, ANY), W_DISC(1));

  begin("a frame of the sequence in its window is activity");
  setup_login(16, 2, 0, 0, 1);
  ref_advance_time(100);
  open_exchange(0x701, 41, DISCARD_SEQ);
  post(41, 0);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  ref_advance_time(150);
  h = header(SID, 0x701, 41, 1, 1, RO, 0, 256, DISCARD_SEQ);
  ref_rx_begin(&h);
  ref_advance_time(100 + 2000);
  CHECK(ref_open_sequences() == 1);
  CHECK(ref_rx_end(payload, 256, 1, NULL) == REF_ACCEPT);
}

/* ---- Next offset of an exchange ------------------------------------------ */
static void test_next_offset(void) {
  ref_header_t h;
  ref_verdict_t v;
  begin("next offset moves only with relative offsets");
  setup(0, 0);
  open_exchange(0x100, 4, PROCESS);
  /* a sequence without relative offsets leaves it at zero; it goes to the
   * ring, so that its bytes do not lie in the range of the next frame */
  CHECK(frame(SID, 0x100, 4, 1, 0, 0, 1, 0, 256, PROCESS) == REF_ACCEPT);
  CHECK(frame(SID, 0x100, 4, 1, 1, ES, 0, 0, 256, PROCESS) == REF_ACCEPT);
  post(4, 0);
  h = header(SID, 0x100, 4, 2, 0, RO, 1, 0, PROCESS);
  CHECK(ref_rx_frame(&h, payload, 256, 1, &v) == REF_ACCEPT);
  CHECK(v.cut_through == 1);
  h = header(SID, 0x100, 4, 2, 1, RO | ES, 0, 256, PROCESS);
  CHECK(ref_rx_frame(&h, payload, 256, 1, &v) == REF_ACCEPT);
  /* a sequence with relative offsets moves it past its last byte */
  h = header(SID, 0x100, 4, 3, 0, RO, 1, 0, PROCESS);
  CHECK(ref_rx_frame(&h, payload, 256, 1, &v) == REF_ACCEPT);
  CHECK(v.cut_through == 0);
  h = header(SID, 0x100, 4, 3, 1, RO | ES, 0, 256, PROCESS);
  CHECK(ref_rx_frame(&h, payload, 256, 1, &v) == REF_ACCEPT);
  h = header(SID, 0x100, 4, 4, 0, RO | ES, 1, 512, PROCESS);
  CHECK(ref_rx_frame(&h, payload, 256, 1, &v) == REF_ACCEPT);
  CHECK(v.cut_through == 1);
}

/* ---- First frames missing under Discard Exchange ------------------------ */
static void test_first_missing_discard(void) {
  begin("first frames missing, continuously increasing, Discard Exchange");
  setup(0, 1);
  open_exchange(0x100, 4, DISCARD_EXCH);
  post(4, 0);
  skip_entries(3);
  /* the sequence opens with its loss and is discarded at once */
  CHECK(fx(1, 3, 0, 0, 512, 256) == REF_DROP_DISCARD);
  CHECK(fx(1, 4, ES, 0, 768, 256) == REF_DROP_DISCARD);
  EXPECT(W_LOSS(REF_LOSS_FIRST_MISSING, 1, 1, 2), W_DISC(1));
  CHECK(ref_open_sequences() == 0);
}

/* ---- Close in a frame's window ------------------------------------------- */
static void test_close_window(void) {
  ref_header_t h;
  ref_byte_t b;
  begin("close in a frame's window, by RX_ID");
  setup(0, 0);
  open_exchange(0x100, 4, PROCESS);
  post(4, 0);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  h = header(SID, 0x100, 4, 1, 1, RO, 0, 256, PROCESS);
  ref_rx_begin(&h);
  CHECK(ref_close(4, 3) == REF_CMDERR_NONE);
  CHECK(ref_rx_end(payload, 256, 1, NULL) == REF_DROP_RX_ID);
  ref_expected_byte(0x100000 + 300, &b);
  CHECK(b.expected == 0);
  CHECK(fx(1, 2, ES, 0, 512, 256) == REF_DROP_RX_ID);
  CHECK(ref_drop_count(REF_DROP_RX_ID) == 2);
  CHECK(ref_drop_count(REF_DROP_DISCARD) == 0);

  begin("close in a frame's window, by key");
  setup(0, 0);
  open_exchange(0x100, 4, PROCESS);
  post(4, 0);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  h = header(SID, 0x100, 0xFFFF, 1, 1, RO, 0, 256, PROCESS);
  ref_rx_begin(&h);
  CHECK(ref_close(4, 3) == REF_CMDERR_NONE);
  CHECK(ref_rx_end(payload, 256, 1, NULL) == REF_DROP_NO_EXCHANGE);
  CHECK(frame(SID, 0x100, 0xFFFF, 1, 2, ES | RO, 0, 512, 256, PROCESS) ==
        REF_DROP_NO_EXCHANGE);
  CHECK(ref_drop_count(REF_DROP_NO_EXCHANGE) == 2);
  CHECK(ref_drop_count(REF_DROP_DISCARD) == 0);
}


/* ---- Parked opening, worked cases ---------------------------------------- */
/* One exchange in continuously increasing mode: A (SEQ_ID 1, SEQ_CNT 0 to 3),
 * B (2, 4 to 6), C (3, 7 to 8). Frames 0 to 2 of A have arrived. */
#define PARK_OX 0x180
#define PARK_RX 6
#define W_DELIV_RANGE(id, f, l, set, clear) \
  { REF_CPL_SEQ_DELIVERED, ANY, id, f, l, set, clear }

static void park_setup(int policy, int timer) {
  setup_login(16, 2, 0, 1, timer);
  if (timer) ref_advance_time(10);
  cur_ox = PARK_OX;
  cur_policy = policy;
  CHECK(fx(1, 0, FS, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 1, FS, 0, 256, 256) == REF_ACCEPT);
  CHECK(fx(1, 2, FS, 0, 512, 256) == REF_ACCEPT);
  bind_current(PARK_OX, PARK_RX, policy);
  EXPECT(W_NEW);
}

/* Frame of B or C at SEQ_CNT cnt; offset from the first SEQ_CNT of its
 * sequence */
static int park_frame(uint8_t seq_id, uint16_t cnt, uint16_t flags, int sof) {
  uint16_t base = seq_id == 2 ? 4 : 7;
  return fx(seq_id, cnt, flags, sof, (uint32_t)(cnt - base) * 256u, 256);
}

static void test_park_last_lost(void) {
  begin("parked opening, last frame of A lost");
  park_setup(PROCESS, 0);
  CHECK(park_frame(2, 4, 0, 1) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_START_ENDS);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3),
         W_DELIV_RANGE(1, 0, 2, REF_FLAG_LOSS, 0));
  CHECK(ref_open_sequences() == 1);
  CHECK(park_frame(2, 5, 0, 0) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_PARKED_MIDDLE);
  CHECK(park_frame(2, 6, ES, 0) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_CLOSE_SEQ);
  EXPECT(W_DELIV_RANGE(2, 4, 6, 0, REF_FLAG_LOSS));
  CHECK(ref_open_sequences() == 0);
  CHECK(fx(1, 3, FS | ES, 0, 768, 256) == REF_DROP_STALE);

  begin("parked opening, last frame of A lost, B a single frame");
  park_setup(PROCESS, 0);
  CHECK(park_frame(2, 4, ES, 1) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_START_ENDS);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3), W_DELIV_LOSS(1),
         W_DELIV_RANGE(2, 4, 4, 0, REF_FLAG_LOSS));
  CHECK(ref_open_sequences() == 0);

  begin("parked opening, last frame of A lost, Discard Sequence");
  park_setup(DISCARD_SEQ, 0);
  CHECK(park_frame(2, 4, 0, 1) == REF_ACCEPT);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3), W_DISC(1));
  CHECK(park_frame(2, 5, 0, 0) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_PARKED_MIDDLE);
  CHECK(park_frame(2, 6, ES, 0) == REF_ACCEPT);
  EXPECT(W_DELIV_RANGE(2, 4, 6, 0, REF_FLAG_LOSS));
}

static void test_park_boundary_lost(void) {
  begin("parked opening, frames 3 and 4 lost, Process");
  park_setup(PROCESS, 0);
  CHECK(park_frame(2, 5, 0, 0) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_START_ENDS);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3),
         W_DELIV_RANGE(1, 0, 2, REF_FLAG_LOSS, 0),
         W_LOSS(REF_LOSS_FIRST_MISSING, 2, 4, 4));
  CHECK(ref_open_sequences() == 1);
  CHECK(park_frame(2, 6, ES, 0) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_PARKED_CLOSE);
  EXPECT(W_DELIV_RANGE(2, 4, 6, REF_FLAG_LOSS, 0));
  CHECK(ref_open_sequences() == 0);

  begin("parked opening, frames 3 and 4 lost, Discard Sequence");
  park_setup(DISCARD_SEQ, 0);
  CHECK(park_frame(2, 5, 0, 0) == REF_DROP_DISCARD);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3), W_DISC(1),
         W_LOSS(REF_LOSS_FIRST_MISSING, 2, 4, 4));
  CHECK(ref_open_sequences() == 1);
  CHECK(park_frame(2, 6, ES, 0) == REF_DROP_DISCARD);
  EXPECT(W_DISC(2));
  CHECK(ref_open_sequences() == 0);

  begin("parked opening, frames 3 and 4 lost, Discard Exchange");
  park_setup(DISCARD_EXCH, 0);
  CHECK(park_frame(2, 5, 0, 0) == REF_DROP_DISCARD);
  EXPECT(W_LOSS(REF_LOSS_FIRST_MISSING, 2, 3, 4), W_DISC(2), W_DISC(1));
  CHECK(ref_open_sequences() == 0);
  CHECK(park_frame(2, 6, ES, 0) == REF_DROP_DISCARD);
  EXPECT_NONE();

  begin("gap charged to a discarding sequence is reported");
  setup_login(16, 2, 0, 1, 0);
  cur_ox = PARK_OX;
  cur_policy = DISCARD_SEQ;
  CHECK(fx(1, 0, FS, 1, 0, 256) == REF_ACCEPT);
  bind_current(PARK_OX, PARK_RX, DISCARD_SEQ);
  CHECK(fx(1, 1, FS, 0, 256, 2200) == REF_DROP_OVERSIZE);
  CHECK(fx(1, 2, FS, 0, 512, 256) == REF_DROP_DISCARD);
  CHECK(fx(3, 6, 0, 0, 0, 256) == REF_DROP_DISCARD);
  EXPECT(W_NEW, W_LOSS(REF_LOSS_REJECTED, 1, 1, 1),
         W_LOSS(REF_LOSS_GAP, 1, 3, 4), W_DISC(1),
         W_LOSS(REF_LOSS_FIRST_MISSING, 3, 5, 5));
  CHECK(fx(3, 7, ES, 0, 256, 256) == REF_DROP_DISCARD);
  EXPECT(W_DISC(3));
  CHECK(ref_open_sequences() == 0);

  begin("unflagged start with no SEQ_CNT missing");
  park_setup(PROCESS, 0);
  CHECK(fx(2, 3, 0, 0, 0, 256) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_START_ENDS);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 2), W_DELIV_LOSS(1),
         W_LOSS(REF_LOSS_FIRST_MISSING, 2, 3, 2));
  CHECK(ref_open_sequences() == 1);
}

static void test_park_timeout(void) {
  begin("parked opening, timeout of a parked sequence");
  park_setup(PROCESS, 1);
  CHECK(park_frame(2, 4, 0, 1) == REF_ACCEPT);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3), W_DELIV_LOSS(1));
  ref_advance_time(10 + 2000);
  EXPECT(W_LOSS(REF_LOSS_TIMEOUT, 2, 5, 5),
         W_DELIV_RANGE(2, 4, 4, REF_FLAG_LOSS, 0));
  CHECK(ref_open_sequences() == 0);
  CHECK(park_frame(2, 5, 0, 0) == REF_DROP_STALE);
  CHECK(park_frame(3, 7, 0, 1) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_OPEN_SEQ);
  EXPECT_NONE();

  begin("parked opening, timeout of a parked sequence, Discard Sequence");
  park_setup(DISCARD_SEQ, 1);
  CHECK(park_frame(2, 5, 0, 0) == REF_DROP_DISCARD);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3), W_DISC(1),
         W_LOSS(REF_LOSS_FIRST_MISSING, 2, 4, 4));
  ref_advance_time(10 + 2000);
  EXPECT(W_LOSS(REF_LOSS_TIMEOUT, 2, 6, 6), W_DISC(2));
  CHECK(ref_open_sequences() == 0);
}

static void test_park_held(void) {
  begin("parked opening, held delivery, normal mode, timeout");
  setup_login(16, 2, 0, 0, 1);
  ref_advance_time(10);
  cur_ox = PARK_OX;
  cur_policy = DISCARD_EXCH;
  CHECK(fx(1, 0, FS, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 1, FS, 0, 256, 256) == REF_ACCEPT);
  bind_current(PARK_OX, PARK_RX, DISCARD_EXCH);
  CHECK(fx(2, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_OPEN_SEQ);
  CHECK(fx(2, 1, ES, 0, 256, 256) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_CLOSE_SEQ);
  EXPECT(W_NEW);
  CHECK(ref_open_sequences() == 2);
  ref_advance_time(10 + 2000);
  EXPECT(W_LOSS(REF_LOSS_TIMEOUT, 1, 2, 2), W_DISC(1), W_DISC(2));
  CHECK(ref_open_sequences() == 0);

  begin("parked opening, held delivery, normal mode, third sequence refused");
  setup_login(16, 2, 0, 0, 0);
  cur_ox = PARK_OX;
  cur_policy = DISCARD_EXCH;
  CHECK(fx(1, 0, FS, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 1, FS, 0, 256, 256) == REF_ACCEPT);
  bind_current(PARK_OX, PARK_RX, DISCARD_EXCH);
  CHECK(fx(2, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(2, 1, ES, 0, 256, 256) == REF_ACCEPT);
  CHECK(fx(3, 0, 0, 1, 0, 256) == REF_DROP_LIMIT);
  EXPECT(W_NEW, W_LIMIT(3), W_DISC(1), W_DISC(2));

  begin("parked opening, continuously increasing, Discard Exchange");
  park_setup(DISCARD_EXCH, 0);
  CHECK(park_frame(2, 4, 0, 1) == REF_DROP_DISCARD);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3), W_DISC(1));
  CHECK(ref_open_sequences() == 0);
  CHECK(park_frame(2, 5, 0, 0) == REF_DROP_DISCARD);
  EXPECT_NONE();
}

static void test_park_close(void) {
  begin("parked opening, close that finds a parked sequence");
  park_setup(PROCESS, 0);
  CHECK(park_frame(2, 4, 0, 1) == REF_ACCEPT);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3), W_DELIV_LOSS(1));
  CHECK(ref_close(PARK_RX, 0x31) == REF_CMDERR_NONE);
  EXPECT(W_LOSS(REF_LOSS_TIMEOUT, 2, 5, 5),
         W_DELIV_RANGE(2, 4, 4, REF_FLAG_LOSS, 0), W_DONE);
  CHECK(ref_open_sequences() == 0);
  CHECK(ref_live_exchanges() == 0);

  begin("parked opening, abort that finds a parked sequence");
  park_setup(PROCESS, 0);
  CHECK(park_frame(2, 4, 0, 1) == REF_ACCEPT);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3), W_DELIV_LOSS(1));
  CHECK(ref_abort(PARK_RX, 0x32) == REF_CMDERR_NONE);
  CHECK(ref_open_sequences() == 0);
  CHECK(park_frame(2, 5, 0, 0) == REF_DROP_ABORTING);
  CHECK(ref_close(PARK_RX, 0x33) == REF_CMDERR_NONE);
  EXPECT({REF_CPL_ABORTED, ANY, 1, 3, 4, 0, 0}, W_DONE, W_DONE);
  CHECK(ref_open_sequences() == 0);

  begin("parked opening, terminate that finds a parked sequence");
  reclaim_on = 1;
  park_setup(PROCESS, 0);
  reclaim_on = 0;
  CHECK(park_frame(2, 4, 0, 1) == REF_ACCEPT);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3), W_DELIV_LOSS(1));
  CHECK(ref_login_command(REF_LOGIN_RELOGIN, 3, 0, 0) == REF_LOGIN_OK);
  EXPECT(W_TERM);
  CHECK(ref_open_sequences() == 0);
  CHECK(park_frame(2, 5, 0, 0) == REF_DROP_NO_LOGIN);
  CHECK(ref_close(PARK_RX, 0x34) == REF_CMDERR_NONE);
  EXPECT(W_DONE);
}

static void test_park_crc(void) {
  begin("parked opening, CRC-bad frame in the middle, Process");
  park_setup(PROCESS, 0);
  CHECK(park_frame(2, 4, 0, 1) == REF_ACCEPT);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3), W_DELIV_LOSS(1));
  crc_good = 0;
  CHECK(park_frame(2, 5, 0, 0) == REF_DROP_CRC);
  crc_good = 1;
  EXPECT_NONE();
  CHECK(park_frame(2, 6, ES, 0) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_PARKED_CLOSE);
  EXPECT(W_LOSS(REF_LOSS_GAP, 2, 5, 5),
         W_DELIV_RANGE(2, 4, 6, REF_FLAG_LOSS, 0));
  CHECK(ref_open_sequences() == 0);

  begin("parked opening, CRC-bad frame in the middle, Discard Sequence");
  park_setup(DISCARD_SEQ, 0);
  CHECK(park_frame(2, 4, 0, 1) == REF_ACCEPT);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3), W_DISC(1));
  crc_good = 0;
  CHECK(park_frame(2, 5, 0, 0) == REF_DROP_CRC);
  crc_good = 1;
  CHECK(park_frame(2, 6, ES, 0) == REF_DROP_DISCARD);
  EXPECT(W_LOSS(REF_LOSS_GAP, 2, 5, 5), W_DISC(2));
  CHECK(ref_open_sequences() == 0);
}

static void test_park_second_loss(void) {
  begin("parked opening, second boundary loss while parked");
  park_setup(PROCESS, 0);
  CHECK(park_frame(2, 4, 0, 1) == REF_ACCEPT);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3), W_DELIV_LOSS(1));
  CHECK(park_frame(3, 7, 0, 1) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_START_ENDS_PARKED);
  EXPECT(W_LOSS(REF_LOSS_GAP, 2, 5, 6),
         W_DELIV_RANGE(2, 4, 4, REF_FLAG_LOSS, 0));
  CHECK(ref_open_sequences() == 1);
  CHECK(park_frame(3, 8, ES, 0) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_PARKED_CLOSE);
  EXPECT(W_DELIV_RANGE(3, 7, 8, 0, REF_FLAG_LOSS));

  begin("parked opening, second boundary loss while parked, Discard Sequence");
  park_setup(DISCARD_SEQ, 0);
  CHECK(park_frame(2, 5, 0, 0) == REF_DROP_DISCARD);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 3), W_DISC(1),
         W_LOSS(REF_LOSS_FIRST_MISSING, 2, 4, 4));
  CHECK(park_frame(3, 7, 0, 1) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_START_ENDS_PARKED);
  EXPECT(W_LOSS(REF_LOSS_GAP, 2, 6, 6), W_DISC(2));
  CHECK(park_frame(3, 8, ES, 0) == REF_ACCEPT);
  EXPECT(W_DELIV_RANGE(3, 7, 8, 0, REF_FLAG_LOSS));
}

/* The changed outcomes away from the worked cases */
static void test_park_rules(void) {
  begin("flagged start with no SEQ_CNT missing ends the open sequence");
  park_setup(PROCESS, 0);
  CHECK(fx(2, 3, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_START_ENDS);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 2), W_DELIV_LOSS(1));
  CHECK(fx(2, 4, 0, 0, 256, 256) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_PARKED_MIDDLE);
  CHECK(fx(2, 5, 0, 0, 512, 256) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_MIDDLE);

  begin("flagged start with no SEQ_CNT missing, Discard Exchange");
  park_setup(DISCARD_EXCH, 0);
  CHECK(fx(2, 3, 0, 1, 0, 256) == REF_DROP_DISCARD);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 2), W_DISC(1));

  begin("flagged start of the open SEQ_ID ends it");
  park_setup(PROCESS, 0);
  CHECK(fx(1, 3, FS, 1, 0, 256) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_START_ENDS);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 3, 2), W_DELIV_LOSS(1));
  CHECK(ref_open_sequences() == 1);

  begin("flagged frame of an open SEQ_ID is a copy in normal mode");
  setup_login(16, 2, 0, 0, 0);
  open_exchange(PARK_OX, PARK_RX, PROCESS);
  skip_entries(2);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(fx(1, 1, 0, 0, 256, 256) == REF_ACCEPT);
  CHECK(fx(1, 5, 0, 1, 0, 256) == REF_DROP_DUPLICATE);
  CHECK(fx(1, 2, 0, 1, 0, 256) == REF_DROP_DUPLICATE);
  CHECK(fx(1, 2, ES, 0, 512, 256) == REF_ACCEPT);
  EXPECT(W_DELIV_RANGE(1, 0, 2, 0, REF_FLAG_LOSS));
  CHECK(ref_drop_count(REF_DROP_DUPLICATE) == 2);

  begin("parked opening is never refused at a limit");
  setup_login(1, 1, 0, 1, 0);
  cur_ox = PARK_OX;
  cur_policy = PROCESS;
  CHECK(fx(1, 0, FS, 1, 0, 256) == REF_ACCEPT);
  bind_current(PARK_OX, PARK_RX, PROCESS);
  CHECK(park_frame(2, 4, 0, 1) == REF_ACCEPT);
  CHECK(park_frame(3, 7, 0, 1) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_START_ENDS_PARKED);
  CHECK(park_frame(3, 8, 0, 0) == REF_ACCEPT);
  CHECK(fx(4, 9, 0, 0, 0, 256) == REF_ACCEPT);
  CHECK(ref_drop_count(REF_DROP_LIMIT) == 0);
  CHECK(ref_open_sequences() == 1);
  EXPECT(W_NEW, W_LOSS(REF_LOSS_GAP, 1, 1, 3), W_DELIV_LOSS(1),
         W_LOSS(REF_LOSS_GAP, 2, 5, 6), W_DELIV_LOSS(2),
         W_LOSS(REF_LOSS_GAP, 3, 9, 8), W_DELIV_LOSS(3),
         W_LOSS(REF_LOSS_FIRST_MISSING, 4, 9, 8));
}

/* ---- Transmit start against an open received sequence ------------------- */
static int tx_start(uint16_t rx_id, uint32_t tag) {
  ref_tx_command_t command;
  memset(&command, 0, sizeof(command));
  command.opcode = REF_CMD_SEND_SEQUENCE;
  command.rx_id = rx_id;
  command.tag = tag;
  command.length = 512;
  command.addr = 0x200000;
  command.r_ctl = 0x01;
  command.type = 0x08;
  return ref_tx_command(&command);
}

static void test_tx_start_open(void) {
  begin("transmit start meets an open received sequence");
  setup(0, 1);
  open_exchange(0x300, 7, PROCESS);
  post(7, 0);
  CHECK(fx(1, 1, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(tx_start(7, 0x41) == 0);
  EXPECT(W_NEW, W_DELIV(0), W_DONE, W_ERR(REF_CMDERR_STATE));
  CHECK(ref_tx_active() == 0);

  begin("transmit start meets a parked received sequence");
  CHECK(fx(2, 2, 0, 1, 256, 256) == REF_ACCEPT);
  CHECK(verdict.frame_class == REF_FC_START_ENDS);
  CHECK(tx_start(7, 0x42) == 0);
  EXPECT(W_LOSS(REF_LOSS_GAP, 1, 2, 1), W_DELIV_LOSS(1),
         W_ERR(REF_CMDERR_STATE));
  CHECK(ref_tx_active() == 0);

  begin("transmit start after the received sequence ended");
  CHECK(fx(2, 3, ES, 0, 512, 256) == REF_ACCEPT);
  CHECK(tx_start(7, 0x43) == 0);
  EXPECT(W_DELIV(2));
  CHECK(ref_tx_active() == 1);

  begin("transmit start beside an open received sequence, normal mode");
  setup(0, 0);
  open_exchange(0x301, 8, PROCESS);
  post(8, 0);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(tx_start(8, 0x44) == 0);
  EXPECT(W_NEW, W_DELIV(0), W_DONE);
  CHECK(ref_tx_active() == 1);

  begin("open received sequence found before the initiative");
  setup(0, 1);
  CHECK(frame(SID, 0x302, 0xFFFF, 0, 0, FS | ES, 1, 0, 32, PROCESS) ==
        REF_ACCEPT);
  bind_current(0x302, 9, PROCESS);
  post(9, 0);
  CHECK(fx(1, 1, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(tx_start(9, 0x45) == 0);
  EXPECT(W_NEW, W_DELIV(0), W_DONE, W_ERR(REF_CMDERR_STATE));

  begin("no initiative beside an open received sequence, normal mode");
  setup(0, 0);
  CHECK(frame(SID, 0x303, 0xFFFF, 0, 0, FS | ES, 1, 0, 32, PROCESS) ==
        REF_ACCEPT);
  bind_current(0x303, 10, PROCESS);
  post(10, 0);
  CHECK(fx(1, 0, 0, 1, 0, 256) == REF_ACCEPT);
  CHECK(tx_start(10, 0x46) == 0);
  EXPECT(W_NEW, W_DELIV(0), W_DONE, W_ERR(REF_CMDERR_INITIATIVE));
}

/* ---- Exchange's next SEQ_CNT against frames behind it ------------------- */
static void use_exchange(uint16_t ox_id, uint16_t rx_id, int policy) {
  cur_ox = ox_id;
  cur_rx = rx_id;
  cur_policy = policy;
}

/* The login has room for one sequence, so the second exchange's sequence 1
 * is refused. A transmit end sets the next SEQ_CNT to 5 before the refused
 * sequence opens with its later frames 2 and 3, so a new sequence at 4 is
 * stale and one at 5 reports no gap. */
static void next_cnt_tx_end(int policy) {
  int x;
  int discard = policy == DISCARD_SEQ;
  begin(discard ? "refused sequence behind a transmit end, Discard Sequence"
                : "refused sequence behind a transmit end, Process");
  setup_login(1, 2, 0, 1, 0);
  open_exchange(0x400, 11, PROCESS);
  post(11, 0);
  x = open_exchange(0x401, 12, policy);
  post(12, 2);
  skip_entries(6);
  use_exchange(0x400, 11, PROCESS);
  CHECK(fx(2, 1, 0, 1, 0, 64) == REF_ACCEPT);
  use_exchange(0x401, 12, policy);
  CHECK(fx(1, 1, 0, 1, 0, 64) == REF_DROP_LIMIT);
  ref_exch_tx_end(x, 5, 0);
  use_exchange(0x400, 11, PROCESS);
  CHECK(fx(2, 2, ES, 0, 64, 64) == REF_ACCEPT);
  use_exchange(0x401, 12, policy);
  CHECK(fx(1, 2, 0, 0, 0, 64) == (discard ? REF_DROP_DISCARD : REF_ACCEPT));
  CHECK(fx(1, 3, ES, 0, 64, 64) == (discard ? REF_DROP_DISCARD : REF_ACCEPT));
  CHECK(fx(2, 4, ES, 1, 128, 64) == REF_DROP_STALE);
  CHECK(fx(3, 5, ES, 1, 128, 64) == REF_ACCEPT);
  if (discard)
    EXPECT(W_LIMIT(1), W_DELIV(2), W_DISC(1),
           {REF_CPL_SEQ_DELIVERED, ANY, 3, 5, 5, 0, REF_FLAG_LOSS});
  else
    EXPECT(W_LIMIT(1), W_DELIV(2),
           {REF_CPL_SEQ_DELIVERED, ANY, 1, ANY, 3, REF_FLAG_LOSS, 0},
           {REF_CPL_SEQ_DELIVERED, ANY, 3, 5, 5, 0, REF_FLAG_LOSS});
}

/* Sequence 3 holds the next SEQ_CNT at 5 when a later frame of the refused
 * sequence 2 at SEQ_CNT 2 ends it. Sequence 2 runs behind that value. */
static void next_cnt_charge(int policy) {
  int discard = policy == DISCARD_SEQ;
  begin(discard ? "refused sequence behind a charged one, Discard Sequence"
                : "refused sequence behind a charged one, Process");
  setup_login(1, 2, 0, 1, 0);
  open_exchange(0x410, 13, PROCESS);
  post(13, 0);
  open_exchange(0x411, 14, policy);
  post(14, 2);
  skip_entries(6);
  use_exchange(0x410, 13, PROCESS);
  CHECK(fx(2, 1, 0, 1, 0, 64) == REF_ACCEPT);
  use_exchange(0x411, 14, policy);
  CHECK(fx(2, 1, 0, 1, 0, 64) == REF_DROP_LIMIT);
  use_exchange(0x410, 13, PROCESS);
  CHECK(fx(2, 2, ES, 0, 64, 64) == REF_ACCEPT);
  use_exchange(0x411, 14, policy);
  CHECK(fx(3, 2, 0, 1, 0, 64) == REF_ACCEPT);
  CHECK(fx(3, 3, 0, 0, 64, 64) == REF_ACCEPT);
  CHECK(fx(3, 4, 0, 0, 128, 64) == REF_ACCEPT);
  CHECK(fx(2, 2, 0, 0, 192, 64) ==
        (discard ? REF_DROP_DISCARD : REF_ACCEPT));
  CHECK(fx(2, 3, ES, 0, 256, 64) ==
        (discard ? REF_DROP_DISCARD : REF_ACCEPT));
  CHECK(fx(4, 4, ES, 1, 320, 64) == REF_DROP_STALE);
  CHECK(fx(4, 5, ES, 1, 320, 64) == REF_ACCEPT);
  if (discard)
    EXPECT(W_LIMIT(2), W_DELIV(2), W_LOSS(REF_LOSS_GAP, 3, 5, 4), W_DISC(3),
           W_DISC(2), {REF_CPL_SEQ_DELIVERED, ANY, 4, 5, 5, 0, REF_FLAG_LOSS});
  else
    EXPECT(W_LIMIT(2), W_DELIV(2), W_LOSS(REF_LOSS_GAP, 3, 5, 4),
           {REF_CPL_SEQ_DELIVERED, ANY, 3, 2, 4, REF_FLAG_LOSS, 0},
           {REF_CPL_SEQ_DELIVERED, ANY, 2, ANY, 3, REF_FLAG_LOSS, 0},
           {REF_CPL_SEQ_DELIVERED, ANY, 4, 5, 5, 0, REF_FLAG_LOSS});
}

/* A transmit end sets the next SEQ_CNT to 13 while sequence 2 is open at 2.
 * Gaps carry sequence 2 past 13 and on for more than half the range. */
static void next_cnt_tx_end_open(void) {
  int x;
  ref_exch_view_t view;
  begin("received sequence passes a transmit end");
  setup(0, 1);
  x = open_exchange(0x420, 15, PROCESS);
  post(15, 0);
  skip_entries(3);
  CHECK(fx(2, 1, 0, 1, 0, 64) == REF_ACCEPT);
  ref_exch_tx_end(x, 13, 0);
  CHECK(fx(2, 20000, 0, 0, 64, 64) == REF_ACCEPT);
  CHECK(fx(2, 40000, 0, 0, 128, 64) == REF_ACCEPT);
  CHECK(fx(2, 40001, ES, 0, 192, 64) == REF_ACCEPT);
  CHECK(ref_exch_view(x, &view) == 0 && view.next_cnt == 40002);
  CHECK(fx(3, 40001, ES, 1, 256, 64) == REF_DROP_STALE);
  CHECK(fx(3, 40002, ES, 1, 256, 64) == REF_ACCEPT);
  EXPECT(W_LOSS(REF_LOSS_GAP, 2, 2, 19999),
         W_LOSS(REF_LOSS_GAP, 2, 20001, 39999),
         {REF_CPL_SEQ_DELIVERED, ANY, 2, 1, 40001, REF_FLAG_LOSS, 0},
         {REF_CPL_SEQ_DELIVERED, ANY, 3, 40002, 40002, 0, REF_FLAG_LOSS});
}

/* A transmit end sets the next SEQ_CNT to 13 while sequence 2 is open past
 * 20000. The timeout of sequence 2 moves it forward past the sequence again,
 * so a new sequence at 20002 reports no gap and one at 20001 is stale. */
static void next_cnt_tx_end_timeout(void) {
  int x;
  ref_exch_view_t view;
  begin("timeout of a received sequence after a transmit end");
  setup_login(16, 2, 0, 1, 1);
  ref_advance_time(10);
  x = open_exchange(0x430, 16, PROCESS);
  post(16, 0);
  skip_entries(3);
  CHECK(fx(2, 1, 0, 1, 0, 64) == REF_ACCEPT);
  CHECK(fx(2, 20000, 0, 0, 64, 64) == REF_ACCEPT);
  CHECK(fx(2, 20001, 0, 0, 128, 64) == REF_ACCEPT);
  ref_exch_tx_end(x, 13, 0);
  CHECK(ref_exch_view(x, &view) == 0 && view.next_cnt == 13);
  ref_advance_time(10 + 2000);
  CHECK(ref_exch_view(x, &view) == 0 && view.next_cnt == 20002);
  CHECK(fx(3, 20001, ES, 1, 256, 64) == REF_DROP_STALE);
  CHECK(fx(3, 20002, ES, 1, 256, 64) == REF_ACCEPT);
  EXPECT(W_LOSS(REF_LOSS_GAP, 2, 2, 19999),
         W_LOSS(REF_LOSS_TIMEOUT, 2, 20002, 20002),
         {REF_CPL_SEQ_DELIVERED, ANY, 2, 1, 20001, REF_FLAG_LOSS, 0},
         {REF_CPL_SEQ_DELIVERED, ANY, 3, 20002, 20002, 0, REF_FLAG_LOSS});
}

/* Gaps carry an open sequence over more than half the counter range, and a
 * flagged frame at its next SEQ_CNT ends it and opens. */
static void next_cnt_chain_open(void) {
  begin("new sequence after a chain of gaps");
  setup(0, 1);
  open_exchange(0x430, 16, PROCESS);
  post(16, 0);
  skip_entries(3);
  CHECK(fx(2, 1, 0, 1, 0, 64) == REF_ACCEPT);
  CHECK(fx(2, 20001, 0, 0, 64, 64) == REF_ACCEPT);
  CHECK(fx(2, 40001, 0, 0, 128, 64) == REF_ACCEPT);
  CHECK(fx(3, 40002, ES, 1, 192, 64) == REF_ACCEPT);
  EXPECT(W_LOSS(REF_LOSS_GAP, 2, 2, 20000),
         W_LOSS(REF_LOSS_GAP, 2, 20002, 40000),
         W_LOSS(REF_LOSS_GAP, 2, 40002, 40001),
         {REF_CPL_SEQ_DELIVERED, ANY, 2, 1, 40001, REF_FLAG_LOSS, 0},
         {REF_CPL_SEQ_DELIVERED, ANY, 3, 40002, 40002, 0, REF_FLAG_LOSS});
}

static void test_next_cnt_behind(void) {
  next_cnt_tx_end(PROCESS);
  next_cnt_tx_end(DISCARD_SEQ);
  next_cnt_charge(PROCESS);
  next_cnt_charge(DISCARD_SEQ);
  next_cnt_tx_end_open();
  next_cnt_tx_end_timeout();
  next_cnt_chain_open();
}

#ifdef __cplusplus
extern "C" int ref_model_self_test(void);
#endif

/* Returns the number of failed checks */
int ref_model_self_test(void) {
  errors = 0;
  test_smoke();
  test_policies();
  test_tag_full();
  test_crc_and_oversize();
  test_rejected_end();
  test_timeout();
  test_s1();
  test_s2();
  test_s3();
  test_s4();
  test_s5();
  test_s6();
  test_s7();
  test_s8();
  test_s9();
  test_s10();
  test_s11();
  test_s12();
  test_p4();
  test_p5();
  test_flagged_frames();
  test_discard_exchange_hold();
  test_close();
  test_exchange_end();
  test_refused_record();
  test_drop_precedence();
  test_commands();
  test_abort_window();
  test_close_window();
  test_limit_window();
  test_timeout_window();
  test_next_offset();
  test_first_missing_discard();
  test_park_last_lost();
  test_park_boundary_lost();
  test_park_timeout();
  test_park_held();
  test_park_close();
  test_park_crc();
  test_park_second_loss();
  test_park_rules();
  test_tx_start_open();
  test_next_cnt_behind();
  if (errors) printf("cfx_ref_model_test: %d failed checks\n", errors);
  return errors;
}

#ifdef CFX_REF_MODEL_TEST_MAIN
int main(void) { return ref_model_self_test() != 0; }
#endif
