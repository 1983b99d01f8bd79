/* ============================================================================
 * cfx_ref_dpi.c : DPI wrappers of the reference model
 * ============================================================================
 */
#include <stdlib.h>
#include <string.h>

#include "cfx_ref_model.h"
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ---- Helpers ------------------------------------------------------------ */
static void copy_bytes_out(svBitVecVal *out, const uint8_t *bytes,
                           unsigned count) {
  unsigned i;
  for (i = 0; i < count / 4; i++)
    out[i] = (svBitVecVal)bytes[4 * i] | ((svBitVecVal)bytes[4 * i + 1] << 8) |
             ((svBitVecVal)bytes[4 * i + 2] << 16) |
             ((svBitVecVal)bytes[4 * i + 3] << 24);
}

/* Payload and page lists are staged element by element, because dynamic
 * arrays cannot be passed as DPI open arrays. */
static uint8_t *staged_payload;
static unsigned staged_payload_size;
static uint64_t *staged_pages;
static unsigned staged_pages_size;

static void ensure_payload(unsigned need) {
  if (need > staged_payload_size) {
    staged_payload_size = need * 2;
    staged_payload = (uint8_t *)realloc(staged_payload, staged_payload_size);
  }
}

static void ensure_pages(unsigned need) {
  if (need > staged_pages_size) {
    staged_pages_size = need * 2 + 16;
    staged_pages =
        (uint64_t *)realloc(staged_pages, staged_pages_size * sizeof(uint64_t));
  }
}

void ref_dpi_stage_beat(int beat, const svBitVecVal *data) {
  unsigned i;
  ensure_payload((unsigned)(beat + 1) * 32);
  for (i = 0; i < 32; i++)
    staged_payload[beat * 32 + i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
}

void ref_dpi_stage_page(int index, long long addr) {
  ensure_pages((unsigned)index + 1);
  staged_pages[index] = (uint64_t)addr;
}

/* Payload staged for the frame being modeled, for the scoreboard */
const uint8_t *ref_dpi_staged_payload(unsigned length) {
  ensure_payload(length + 32);
  return staged_payload;
}

/* ---- Configuration ------------------------------------------------------ */
void ref_dpi_reset(int exch_log2, int login_log2, int max_payload,
                   int timer_built, int reclaim_built) {
  ref_config_t config;
  config.exch_log2 = (unsigned)exch_log2;
  config.login_log2 = (unsigned)login_log2;
  config.max_payload = (unsigned)max_payload;
  config.timer_built = timer_built;
  config.reclaim_built = reclaim_built;
  ref_reset(&config);
}

void ref_dpi_set_port_id(int value) { ref_set_port_id((uint32_t)value); }
void ref_dpi_set_fcp_type(int value) { ref_set_fcp_type((uint8_t)value); }
void ref_dpi_set_tick_period(int value) {
  ref_set_tick_period((uint32_t)value);
}
void ref_dpi_set_uns_ring(long long base, int size_log2) {
  ref_set_uns_ring((uint64_t)base, (unsigned)size_log2);
}
void ref_dpi_uns_consume(int consumer) { ref_uns_consume((unsigned)consumer); }

/* ---- Logins and commands ------------------------------------------------ */
int ref_dpi_login_command(int op, int slot, int s_id, long long param) {
  return ref_login_command(op, (unsigned)slot, (uint32_t)s_id,
                           (uint64_t)param);
}

int ref_dpi_login_slot(int s_id) { return ref_login_slot((uint32_t)s_id); }

int ref_dpi_command(int opcode, int rx_id, int tag, int length, int page_shift,
                    int first_offset, int scatter_base, int page_count,
                    long long list_addr, int entry_read_error,
                    int list_read_error) {
  ref_command_t c;
  memset(&c, 0, sizeof(c));
  c.opcode = (uint8_t)opcode;
  c.rx_id = (uint16_t)rx_id;
  c.tag = (uint32_t)tag;
  c.length = (uint32_t)length;
  c.page_shift = (uint8_t)page_shift;
  c.first_offset = (uint16_t)first_offset;
  c.scatter_base = (uint16_t)scatter_base;
  c.page_count = (uint16_t)page_count;
  c.list_addr = (uint64_t)list_addr;
  c.entry_read_error = entry_read_error;
  c.list_read_error = list_read_error;
  ensure_pages((unsigned)page_count + 1);
  c.pages = staged_pages;
  return ref_command(&c);
}

/* ---- Frames ------------------------------------------------------------- */
void ref_dpi_rx_begin(int r_ctl, int d_id, int cs_ctl, int s_id, int type,
                      int f_ctl, int seq_id, int df_ctl, int seq_cnt,
                      int ox_id, int rx_id, int parameter, int flags,
                      int sof_initiate) {
  ref_header_t h;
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
  h.sof_initiate = sof_initiate != 0;
  ref_rx_begin(&h);
}

int ref_dpi_rx_end(int length, int crc_good, int *frame_class, int *dest,
                   int *cut_through, int *exch, int *opened, int *forwarded,
                   int *ring_slot, long long *last_byte_addr) {
  ref_verdict_t v;
  int result;
  ensure_payload((unsigned)length + 32);
  result = ref_rx_end(staged_payload, (unsigned)length, crc_good, &v);
  *frame_class = v.frame_class;
  *dest = v.dest;
  *cut_through = v.cut_through;
  *exch = v.exch;
  *opened = v.opened;
  *forwarded = v.forwarded;
  *ring_slot = v.ring_slot;
  *last_byte_addr = (long long)v.last_byte_addr;
  return result;
}

void ref_dpi_advance_time(long long cycle) {
  ref_advance_time((uint64_t)cycle);
}

void ref_dpi_set_timing(int slack, int reported) {
  ref_set_timing((uint32_t)slack, reported);
}

void ref_dpi_frame_taken(long long cycle) { ref_frame_taken((uint64_t)cycle); }

int ref_dpi_timeout_window(int exch, long long *first, long long *last) {
  uint64_t low;
  uint64_t high;
  int found = ref_timeout_window(exch, &low, &high);
  *first = (long long)low;
  *last = (long long)high;
  return found;
}

/* ---- Exchanges and expectations ----------------------------------------- */
int ref_dpi_exchange_find(int s_id, int ox_id) {
  return ref_exchange_find((uint32_t)s_id, (uint16_t)ox_id);
}
int ref_dpi_exchange_rx_id(int exch) { return ref_exchange_rx_id(exch); }
int ref_dpi_exchange_live(int exch) { return ref_exchange_live(exch); }
int ref_dpi_last_cut(void) { return ref_last_cut(); }
/* The exchange's next SEQ_CNT, or -1 before its first counted SEQ_CNT */
int ref_dpi_exchange_next_cnt(int exch) {
  ref_exch_view_t view;
  if (ref_exch_view(exch, &view) != 0 || !view.cnt_started) return -1;
  return (int)view.next_cnt;
}
int ref_dpi_exchange_count(void) { return ref_exchange_count(); }
int ref_dpi_bind_rx_id(int exch, int rx_id) {
  return ref_bind_rx_id(exch, (uint16_t)rx_id);
}
int ref_dpi_drop_count(int index) { return (int)ref_drop_count((unsigned)index); }
int ref_dpi_rx_frames(void) { return (int)ref_rx_frames(); }
void ref_dpi_clear_drop_count(int index) { ref_clear_drop_count((unsigned)index); }
void ref_dpi_clear_rx_frames(void) { ref_clear_rx_frames(); }
int ref_dpi_exchange_policy(int exch) { return ref_exchange_policy(exch); }
int ref_dpi_open_sequences(void) { return ref_open_sequences(); }
int ref_dpi_live_exchanges(void) { return ref_live_exchanges(); }
int ref_dpi_tag_set(int s_id, int ox_id, int exch_log2) {
  return (int)ref_tag_set((uint32_t)s_id, (uint16_t)ox_id, (unsigned)exch_log2);
}
int ref_dpi_login_set(int s_id, int login_log2) {
  return (int)ref_login_set((uint32_t)s_id, (unsigned)login_log2);
}
const char *ref_dpi_last_error(void) { return ref_last_error(); }

int ref_dpi_next_completion(svBitVecVal *bytes, svBitVecVal *care, int *stream,
                            int *exch, int *sequence) {
  ref_completion_t entry;
  if (!ref_next_completion(&entry)) return 0;
  copy_bytes_out(bytes, entry.bytes, 32);
  copy_bytes_out(care, entry.care, 32);
  *stream = entry.stream;
  *exch = entry.exch;
  *sequence = entry.sequence;
  return 1;
}

int ref_dpi_expected_byte(long long addr, int *expected, int *tolerated,
                          int *value, int *exch) {
  ref_byte_t b;
  ref_expected_byte((uint64_t)addr, &b);
  *expected = b.expected;
  *tolerated = b.tolerated;
  *value = b.value;
  *exch = b.exch;
  return b.expected > 0 || b.tolerated;
}

/* ---- Transmit ----------------------------------------------------------- */
int ref_dpi_tx_command(int opcode, int rx_id, int tag, int length,
                       long long addr, int r_ctl, int type, int df_ctl,
                       int flags, int parameter, int word0, int word1,
                       int word2, int word3, int word4, int word5,
                       int entry_read_error) {
  ref_tx_command_t c;
  memset(&c, 0, sizeof(c));
  c.opcode = (uint8_t)opcode;
  c.rx_id = (uint16_t)rx_id;
  c.tag = (uint32_t)tag;
  c.length = (uint32_t)length;
  c.addr = (uint64_t)addr;
  c.r_ctl = (uint8_t)r_ctl;
  c.type = (uint8_t)type;
  c.df_ctl = (uint8_t)df_ctl;
  c.flags = (uint8_t)flags;
  c.parameter = (uint32_t)parameter;
  c.header[0] = (uint32_t)word0;
  c.header[1] = (uint32_t)word1;
  c.header[2] = (uint32_t)word2;
  c.header[3] = (uint32_t)word3;
  c.header[4] = (uint32_t)word4;
  c.header[5] = (uint32_t)word5;
  c.entry_read_error = entry_read_error;
  return ref_tx_command(&c);
}

void ref_dpi_tx_read_error(long long lo, long long hi) {
  ref_tx_read_error((uint64_t)lo, (uint64_t)hi);
}
void ref_dpi_tx_clear_read_errors(void) { ref_tx_clear_read_errors(); }
int ref_dpi_tx_pending(void) { return ref_tx_pending(); }
int ref_dpi_tx_active(void) { return ref_tx_active(); }
int ref_dpi_tx_waiting(void) { return ref_tx_waiting(); }
int ref_dpi_tx_sent(int tag) { return ref_tx_sent((uint32_t)tag); }

#ifdef __cplusplus
}
#endif
