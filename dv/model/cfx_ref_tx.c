/* ============================================================================
 * cfx_ref_tx.c : transmit commands, frames and completions
 * ============================================================================
 */
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "cfx_ref_model.h"

/* ---- Field positions ---------------------------------------------------- */
#define CPL_TYPE 0
#define CPL_PHASE 8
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

#define LP_RX_SIZE(p) ((unsigned)((p) & 0xFFF))
#define LP_SEQCNT_CI(p) ((unsigned)(((p) >> 28) & 1))

#define FCTL_EXCH_CTX (1u << 23)
#define FCTL_FIRST_SEQ (1u << 21)
#define FCTL_LAST_SEQ (1u << 20)
#define FCTL_END_SEQ (1u << 19)
#define FCTL_SEQ_INIT (1u << 16)
#define FCTL_RO (1u << 3)

#define MAX_ERRORS 16
#define MAX_LATE 8

enum tx_state { TX_WAITING = 0, TX_ACTIVE = 1 };

/* ---- Records ------------------------------------------------------------ */
typedef struct {
  ref_tx_command_t cmd;
  int state;
  int exch;
  uint32_t peer_id;
  uint16_t ox_id;
  unsigned login_slot;
  uint8_t seq_id;
  uint16_t first_cnt;
  unsigned segment;
  unsigned frames;
  unsigned sent;
  uint32_t bytes_sent;
  int fail_frame; /* first frame whose payload read fails, or -1 */
  int stopped;
  int follows; /* waited behind an earlier sequence of its exchange */
  int deferred_valid;
  ref_completion_t deferred;
} tx_cmd_t;

typedef struct {
  int initiative;
  uint8_t seq_id;
} tx_exch_t;

/* ---- State -------------------------------------------------------------- */
static tx_cmd_t *held;
static int held_count;
static int held_cap;
static tx_exch_t *exch_tx;
static int exch_tx_cap;
static uint8_t (*read_byte)(uint64_t addr);
static uint64_t error_lo[MAX_ERRORS];
static uint64_t error_hi[MAX_ERRORS];
static int error_count;
static uint32_t frames_seen;
static char message[512];

/* A start and a stop of one exchange that meet while the sequence before it
 * ends are applied in pipeline order (Interface Specification, section 13),
 * which the ports do not show, while the model takes every start as early as
 * it can. A start taken before a stop that the block reports as failed is
 * undone, and a start that failed behind a stop that met only the last frame
 * of the sequence before can be taken back (late[]) when the block shows it
 * started. */
static tx_cmd_t late[MAX_LATE];
static int late_count;
static int stop_end_exch = -1;
static int revived_valid;
static uint32_t revived_tag;

static void start_waiting(void);

/* ---- Helpers ------------------------------------------------------------ */
static int fail(const char *format, ...) {
  va_list args;
  va_start(args, format);
  vsnprintf(message, sizeof(message), format, args);
  va_end(args);
  return -1;
}

static tx_exch_t *exch_state(int exch) {
  if (exch >= exch_tx_cap) {
    int old = exch_tx_cap;
    exch_tx_cap = exch + 1024;
    exch_tx = (tx_exch_t *)realloc(exch_tx, exch_tx_cap * sizeof(tx_exch_t));
    memset(exch_tx + old, 0, (exch_tx_cap - old) * sizeof(tx_exch_t));
  }
  return &exch_tx[exch];
}

static uint16_t decode_flags(uint32_t f_ctl) {
  uint16_t flags = 0;
  flags |= ((f_ctl >> 23) & 1) << 0;
  flags |= ((f_ctl >> 22) & 1) << 1;
  flags |= ((f_ctl >> 21) & 1) << 2;
  flags |= ((f_ctl >> 20) & 1) << 3;
  flags |= ((f_ctl >> 19) & 1) << 4;
  flags |= ((f_ctl >> 16) & 1) << 5;
  flags |= ((f_ctl >> 3) & 1) << 6;
  flags |= ((f_ctl >> 4) & 3) << 7;
  flags |= (f_ctl & 3) << 9;
  return flags;
}

static unsigned fill_of(unsigned length) { return (4 - (length & 3)) & 3; }

/* A beat that holds a byte of an error range returns an error response */
static int read_fails(uint64_t addr, uint32_t length) {
  int i;
  if (length == 0) return 0;
  for (i = 0; i < error_count; i++) {
    uint64_t lo = error_lo[i] & ~31ULL;
    uint64_t hi = error_hi[i] | 31ULL;
    if (addr <= hi && addr + length - 1 >= lo) return 1;
  }
  return 0;
}

static uint32_t frame_length(const tx_cmd_t *c, unsigned k) {
  uint32_t offset = k * c->segment;
  uint32_t left = c->cmd.length - offset;
  return left < c->segment ? left : c->segment;
}

static void remove_held(int index) {
  memmove(&held[index], &held[index + 1],
          (size_t)(held_count - index - 1) * sizeof(tx_cmd_t));
  held_count--;
}

static int active_count(void) {
  int i;
  int count = 0;
  for (i = 0; i < held_count; i++) count += held[i].state == TX_ACTIVE;
  return count;
}

/* ---- Completions -------------------------------------------------------- */
static void all_care(ref_completion_t *entry) {
  memset(entry->care, 0xFF, sizeof(entry->care));
  entry->care[CPL_PHASE / 8] &= (uint8_t) ~(1u << (CPL_PHASE % 8));
}

static void command_error(const ref_tx_command_t *cmd, int reason, int stream) {
  ref_completion_t *entry = ref_cpl_new(0x0B, stream, -1);
  if (!cmd->entry_read_error) {
    ref_cpl_field(entry, CPL_CMD_TAG, 32, cmd->tag);
    ref_cpl_field(entry, CPL_CMD_OPCODE, 8, cmd->opcode);
    entry->tag = cmd->tag;
    entry->tag_care = 1;
  }
  ref_cpl_field(entry, CPL_REASON, 8, (unsigned)reason);
}

static void tx_done(const tx_cmd_t *c, int reason, int ends) {
  ref_completion_t *entry = ref_cpl_new(0x09, REF_STREAM_TX, -1);
  unsigned flags = REF_FLAG_SEQ_ID_VALID;
  all_care(entry);
  entry->tag = c->cmd.tag;
  entry->tag_care = 1;
  ref_cpl_field(entry, CPL_REASON, 8, (unsigned)reason);
  ref_cpl_field(entry, CPL_CMD_TAG, 32, c->cmd.tag);
  ref_cpl_field(entry, CPL_CMD_OPCODE, 8, c->cmd.opcode);
  if (c->cmd.opcode == REF_CMD_SEND_FRAME) {
    const uint32_t *w = c->cmd.header;
    ref_cpl_field(entry, CPL_FLAGS, 7, flags);
    ref_cpl_field(entry, CPL_RX_ID, 16, w[4] & 0xFFFF);
    ref_cpl_field(entry, CPL_OX_ID, 16, w[4] >> 16);
    ref_cpl_field(entry, CPL_S_ID, 24, w[0] & 0xFFFFFF);
    ref_cpl_field(entry, CPL_SEQ_ID, 8, w[3] >> 24);
    ref_cpl_field(entry, CPL_SEQ_CNT_FIRST, 16, w[3] & 0xFFFF);
    ref_cpl_field(entry, CPL_SEQ_CNT_LAST, 16, w[3] & 0xFFFF);
    ref_cpl_field(entry, CPL_BYTES, 32, reason == REF_TX_SENT ? c->cmd.length : 0);
    return;
  }
  if (reason == REF_TX_SENT && (c->cmd.flags & REF_TX_LAST_SEQ))
    flags |= REF_FLAG_LAST_SEQ;
  if (reason == REF_TX_SENT && (c->cmd.flags & REF_TX_SEQ_INIT))
    flags |= REF_FLAG_SEQ_INIT;
  if (ends) flags |= REF_FLAG_EXCH_ENDED;
  ref_cpl_field(entry, CPL_FLAGS, 7, flags);
  ref_cpl_field(entry, CPL_RX_ID, 16, c->cmd.rx_id);
  ref_cpl_field(entry, CPL_OX_ID, 16, c->ox_id);
  ref_cpl_field(entry, CPL_S_ID, 24, c->peer_id);
  ref_cpl_field(entry, CPL_SEQ_ID, 8, c->seq_id);
  ref_cpl_field(entry, CPL_SEQ_CNT_FIRST, 16, c->first_cnt);
  ref_cpl_field(entry, CPL_SEQ_CNT_LAST, 16,
                (uint16_t)(c->first_cnt + c->sent - 1));
  ref_cpl_field(entry, CPL_BYTES, 32, c->bytes_sent);
  ref_cpl_field(entry, CPL_LOGIN_SLOT, 16, c->login_slot);
}

/* End of the held command at index: its TX_DONE, the exchange update, an
 * entry held back behind it, then the commands it let start */
static void finish(int index, int reason) {
  tx_cmd_t c = held[index];
  int ends = 0;
  remove_held(index);
  if (c.cmd.opcode == REF_CMD_SEND_SEQUENCE) {
    ref_exch_view_t view;
    ref_exch_view(c.exch, &view);
    if (reason == REF_TX_SENT && (c.cmd.flags & REF_TX_SEQ_INIT))
      exch_state(c.exch)->initiative = 0;
    ends = reason == REF_TX_SENT && (c.cmd.flags & REF_TX_LAST_SEQ) &&
           view.state == REF_EX_OPEN;
    ref_exch_tx_end(c.exch, (uint16_t)(c.first_cnt + c.sent), ends);
  }
  tx_done(&c, reason, ends);
  if (c.deferred_valid) {
    ref_completion_t *entry = ref_cpl_push_copy(&c.deferred);
    entry->after_tag_care = 1;
    entry->after_tag = c.cmd.tag;
  }
  if (c.stopped && reason == REF_TX_SENT && c.cmd.opcode == REF_CMD_SEND_SEQUENCE)
    stop_end_exch = c.exch;
  start_waiting();
  stop_end_exch = -1;
}

/* ---- Starts ------------------------------------------------------------- */
static int start_check(tx_cmd_t *c) {
  ref_exch_view_t view;
  int exch = ref_exch_by_index(c->cmd.rx_id);
  tx_exch_t *t;
  uint64_t offset;
  unsigned k;
  if (exch < 0 || ref_exch_view(exch, &view) != 0 || !view.live)
    return REF_CMDERR_RX_ID;
  if (view.state == REF_EX_TERMINATED) return REF_CMDERR_TERMINATED;
  if (view.state != REF_EX_OPEN) return REF_CMDERR_STATE;

  /* the exchange's next SEQ_CNT is known only once the peer's sequence ends */
  if (LP_SEQCNT_CI(view.param) && view.rx_open > 0) return REF_CMDERR_STATE;

  t = exch_state(exch);
  if (!t->initiative) return REF_CMDERR_INITIATIVE;

  t->seq_id = (uint8_t)(t->seq_id + 1);
  c->exch = exch;
  c->peer_id = view.s_id;
  c->ox_id = view.ox_id;
  c->login_slot = view.slot;
  c->seq_id = t->seq_id;
  c->first_cnt =
      LP_SEQCNT_CI(view.param) && view.cnt_started ? view.next_cnt : 0;
  c->segment = (LP_RX_SIZE(view.param) & ~3u) < ref_max_payload()
                   ? (LP_RX_SIZE(view.param) & ~3u)
                   : ref_max_payload();
  if (c->segment == 0) c->segment = ref_max_payload();
  c->frames = (c->cmd.length + c->segment - 1) / c->segment;
  c->fail_frame = -1;
  for (k = 0, offset = 0; k < c->frames; k++, offset += c->segment) {
    if (read_fails(c->cmd.addr + offset, frame_length(c, k))) {
      c->fail_frame = (int)k;
      break;
    }
  }
  return 0;
}

/* Waiting commands start in ring order while a place is free; a sequence
 * waits behind the active or older waiting sequence of its RX_ID. A sequence
 * gives its slot back when its reads are queued, which the ports never show,
 * so only the places bound the starts, and each start is taken at the
 * earliest time the design can make it. */
static void start_waiting(void) {
  int i;
  int kept = 0;
  for (i = 0; i < held_count; i++) {
    tx_cmd_t *c = &held[i];
    int j;
    int blocked = 0;
    int error;
    if (c->state != TX_WAITING) continue;
    if (active_count() >= REF_TX_PLACES) return;
    if (c->cmd.opcode == REF_CMD_SEND_FRAME) {
      c->state = TX_ACTIVE;
      c->frames = 1;
      c->fail_frame =
          read_fails(c->cmd.addr, c->cmd.length) ? 0 : -1;
      continue;
    }
    for (j = 0; j < i && !blocked; j++)
      blocked = held[j].cmd.opcode == REF_CMD_SEND_SEQUENCE &&
                held[j].cmd.rx_id == c->cmd.rx_id;
    if (blocked) {
      c->follows = 1;
      continue;
    }
    error = start_check(c);
    if (error) {
      command_error(&c->cmd, error, REF_STREAM_TX);
      if (c->follows && !kept && stop_end_exch >= 0 &&
          ref_exch_by_index(c->cmd.rx_id) == stop_end_exch &&
          (error == REF_CMDERR_STATE || error == REF_CMDERR_TERMINATED) &&
          late_count < MAX_LATE) {
        late[late_count++] = *c;
        kept = 1;
      }
      remove_held(i);
      i--;
      continue;
    }
    c->state = TX_ACTIVE;
  }
}

/* ---- Interface ---------------------------------------------------------- */
void ref_tx_reset(void) {
  held_count = 0;
  late_count = 0;
  stop_end_exch = -1;
  revived_valid = 0;
  if (exch_tx != NULL) memset(exch_tx, 0, exch_tx_cap * sizeof(tx_exch_t));
  error_count = 0;
  frames_seen = 0;
}

void ref_tx_set_reader(uint8_t (*read)(uint64_t addr)) { read_byte = read; }

void ref_tx_read_error(uint64_t lo, uint64_t hi) {
  if (error_count == MAX_ERRORS) return;
  error_lo[error_count] = lo;
  error_hi[error_count] = hi;
  error_count++;
}

void ref_tx_clear_read_errors(void) { error_count = 0; }

int ref_tx_command(const ref_tx_command_t *cmd) {
  tx_cmd_t *c;
  int error = 0;
  if (cmd->entry_read_error) {
    error = REF_CMDERR_READ;
  } else if (cmd->opcode == REF_CMD_SEND_SEQUENCE) {
    if (cmd->rx_id >= ref_exch_limit())
      error = REF_CMDERR_RX_ID;
    else if (cmd->length == 0 || cmd->length > REF_TX_LENGTH_MAX)
      error = REF_CMDERR_RANGE;
  } else if (cmd->opcode == REF_CMD_SEND_FRAME) {
    if (cmd->length > ref_max_payload()) error = REF_CMDERR_RANGE;
  } else {
    error = REF_CMDERR_OPCODE;
  }
  if (error) {
    command_error(cmd, error, REF_STREAM_COMMAND);
    return error;
  }
  if (held_count == held_cap) {
    held_cap = held_cap ? held_cap * 2 : 64;
    held = (tx_cmd_t *)realloc(held, held_cap * sizeof(tx_cmd_t));
  }
  c = &held[held_count++];
  memset(c, 0, sizeof(*c));
  c->cmd = *cmd;
  c->state = TX_WAITING;
  c->exch = -1;
  c->fail_frame = -1;
  start_waiting();
  return 0;
}

/* ---- Starts that meet a stop ------------------------------------------- */
/* The start of late[index] came before the stop in the block: it is taken
 * now, without the state checks the stop made fail, and the stop meets it */
static void revive(int index) {
  tx_cmd_t c = late[index];
  ref_exch_view_t view;
  tx_exch_t *t;
  unsigned k;
  uint64_t offset;
  memmove(&late[index], &late[index + 1],
          (size_t)(late_count - index - 1) * sizeof(tx_cmd_t));
  late_count--;
  c.exch = ref_exch_by_index(c.cmd.rx_id);
  ref_exch_view(c.exch, &view);
  t = exch_state(c.exch);
  t->seq_id = (uint8_t)(t->seq_id + 1);
  c.peer_id = view.s_id;
  c.ox_id = view.ox_id;
  c.login_slot = view.slot;
  c.seq_id = t->seq_id;
  c.first_cnt = LP_SEQCNT_CI(view.param) && view.cnt_started ? view.next_cnt : 0;
  c.segment = (LP_RX_SIZE(view.param) & ~3u) < ref_max_payload()
                  ? (LP_RX_SIZE(view.param) & ~3u)
                  : ref_max_payload();
  if (c.segment == 0) c.segment = ref_max_payload();
  c.frames = (c.cmd.length + c.segment - 1) / c.segment;
  c.fail_frame = -1;
  for (k = 0, offset = 0; k < c.frames; k++, offset += c.segment) {
    if (read_fails(c.cmd.addr + offset, frame_length(&c, k))) {
      c.fail_frame = (int)k;
      break;
    }
  }
  c.state = TX_ACTIVE;
  c.stopped = 1;
  c.sent = 0;
  c.bytes_sent = 0;
  c.deferred_valid = 0;
  if (held_count == held_cap) {
    held_cap = held_cap ? held_cap * 2 : 64;
    held = (tx_cmd_t *)realloc(held, held_cap * sizeof(tx_cmd_t));
  }
  held[held_count++] = c;
  revived_valid = 1;
  revived_tag = c.cmd.tag;
}

static int late_of_frame(const ref_header_t *h) {
  int i;
  for (i = 0; i < late_count; i++) {
    int exch = ref_exch_by_index(late[i].cmd.rx_id);
    if (late[i].cmd.rx_id == h->rx_id && exch >= 0 &&
        h->seq_id == (uint8_t)(exch_state(exch)->seq_id + 1))
      return i;
  }
  return -1;
}

/* The start of held[index] came after the stop in the block */
static int unstart(int index) {
  tx_cmd_t c = held[index];
  ref_exch_view_t view;
  int reason = REF_CMDERR_STATE;
  if (c.state != TX_ACTIVE || c.cmd.opcode != REF_CMD_SEND_SEQUENCE || !c.stopped ||
      !c.follows || c.sent != 0)
    return 0;
  remove_held(index);
  exch_state(c.exch)->seq_id = (uint8_t)(exch_state(c.exch)->seq_id - 1);
  if (ref_exch_view(c.exch, &view) != 0 || !view.live)
    reason = REF_CMDERR_RX_ID;
  else if (view.state == REF_EX_TERMINATED)
    reason = REF_CMDERR_TERMINATED;
  if (c.deferred_valid) ref_cpl_push_copy(&c.deferred);
  command_error(&c.cmd, reason, REF_STREAM_TX);
  start_waiting();
  return 1;
}

int ref_tx_unstart(uint32_t tag) {
  int i;
  for (i = 0; i < held_count; i++)
    if (held[i].cmd.tag == tag) return unstart(i);
  return 0;
}

int ref_tx_unstart_exch(int exch) {
  int i;
  for (i = 0; i < held_count; i++)
    if (held[i].exch == exch && held[i].state == TX_ACTIVE &&
        held[i].cmd.opcode == REF_CMD_SEND_SEQUENCE)
      return unstart(i);
  return 0;
}

int ref_tx_revived(uint32_t *tag) {
  if (!revived_valid) return 0;
  revived_valid = 0;
  *tag = revived_tag;
  return 1;
}

void ref_tx_error_seen(uint32_t tag) {
  int i;
  for (i = 0; i < late_count; i++) {
    if (late[i].cmd.tag != tag) continue;
    memmove(&late[i], &late[i + 1], (size_t)(late_count - i - 1) * sizeof(tx_cmd_t));
    late_count--;
    return;
  }
}

/* ---- Frames ------------------------------------------------------------- */
static int payload_check(const char *what, uint64_t addr, uint32_t data,
                         const uint8_t *payload, unsigned length) {
  unsigned fill = fill_of(data);
  unsigned i;
  if (length != data + fill)
    return fail("%s: payload of %u bytes, expected %u data and %u fill bytes",
                what, length, data, fill);
  for (i = 0; i < length; i++) {
    uint8_t want = i < data ? read_byte(addr + i) : 0;
    if (payload[i] != want)
      return fail("%s: payload byte %u is %02x, expected %02x (host %016llx)",
                  what, i, payload[i], want,
                  (unsigned long long)(addr + i));
  }
  return 0;
}

#define FIELD(name, got, want, width)                                         \
  if ((uint32_t)(got) != (uint32_t)(want))                                    \
  return fail("%s: %s %0*x, expected %0*x", what, name, width, (unsigned)(got), \
              width, (unsigned)(want))

static int send_frame_match(const tx_cmd_t *c, const ref_header_t *h) {
  const uint32_t *w = c->cmd.header;
  uint32_t f_ctl = (w[2] & 0xFFFFFC) | fill_of(c->cmd.length);
  return h->r_ctl == (w[0] >> 24) && h->d_id == (w[0] & 0xFFFFFF) &&
         h->cs_ctl == (w[1] >> 24) && h->s_id == (w[1] & 0xFFFFFF) &&
         h->type == (w[2] >> 24) && h->f_ctl == f_ctl &&
         h->seq_id == (w[3] >> 24) && h->df_ctl == ((w[3] >> 16) & 0xFF) &&
         h->seq_cnt == (w[3] & 0xFFFF) && h->ox_id == (w[4] >> 16) &&
         h->rx_id == (w[4] & 0xFFFF) && h->parameter == w[5];
}

static int sequence_frame(tx_cmd_t *c, const ref_header_t *h, int sof,
                          const uint8_t *payload, unsigned length) {
  char what[128];
  unsigned k = c->sent;
  uint32_t data;
  uint32_t offset = k * c->segment;
  int last;
  uint32_t f_ctl = FCTL_EXCH_CTX;
  snprintf(what, sizeof(what), "frame %u of tag %08x (RX_ID %04x SEQ_ID %02x)",
           k, c->cmd.tag, c->cmd.rx_id, c->seq_id);
  if (k >= c->frames) return fail("%s: the sequence has only %u frames", what, c->frames);
  if (c->fail_frame >= 0 && (int)k >= c->fail_frame)
    return fail("%s: sent although its payload read had an error response", what);
  data = frame_length(c, k);
  last = k + 1 == c->frames;
  if (c->cmd.flags & REF_TX_FIRST_SEQ) f_ctl |= FCTL_FIRST_SEQ;
  if (c->cmd.flags & REF_TX_RO) f_ctl |= FCTL_RO;
  if (last) {
    f_ctl |= FCTL_END_SEQ;
    if (c->cmd.flags & REF_TX_LAST_SEQ) f_ctl |= FCTL_LAST_SEQ;
    if (c->cmd.flags & REF_TX_SEQ_INIT) f_ctl |= FCTL_SEQ_INIT;
    f_ctl |= fill_of(data);
  }
  FIELD("R_CTL", h->r_ctl, c->cmd.r_ctl, 2);
  FIELD("D_ID", h->d_id, c->peer_id, 6);
  FIELD("CS_CTL", h->cs_ctl, 0, 2);
  FIELD("S_ID", h->s_id, ref_port_id(), 6);
  FIELD("TYPE", h->type, c->cmd.type, 2);
  FIELD("F_CTL", h->f_ctl, f_ctl, 6);
  FIELD("SEQ_ID", h->seq_id, c->seq_id, 2);
  FIELD("DF_CTL", h->df_ctl, c->cmd.df_ctl, 2);
  FIELD("SEQ_CNT", h->seq_cnt, (uint16_t)(c->first_cnt + k), 4);
  FIELD("OX_ID", h->ox_id, c->ox_id, 4);
  FIELD("Parameter", h->parameter,
        (c->cmd.flags & REF_TX_RO) ? c->cmd.parameter + offset : c->cmd.parameter,
        8);
  FIELD("flags", h->flags, decode_flags(f_ctl), 3);
  FIELD("SOF initiate", sof, k == 0, 1);
  if (payload_check(what, c->cmd.addr + offset, data, payload, length)) return -1;
  c->sent++;
  c->bytes_sent += data;
  return 0;
}

/* A frame of a command that the model still holds waiting shows a start out
 * of order: behind a sequence of its exchange, or with every place held */
static int early_frame(const ref_header_t *h) {
  int i;
  int j;
  for (i = 0; i < held_count; i++) {
    const tx_cmd_t *c = &held[i];
    if (c->state != TX_WAITING) continue;
    if (c->cmd.opcode == REF_CMD_SEND_FRAME ? !send_frame_match(c, h)
                                            : c->cmd.rx_id != h->rx_id)
      continue;
    for (j = 0; j < i && c->cmd.opcode == REF_CMD_SEND_SEQUENCE; j++)
      if (held[j].cmd.opcode == REF_CMD_SEND_SEQUENCE &&
          held[j].cmd.rx_id == c->cmd.rx_id)
        return fail("frame SEQ_ID %02x SEQ_CNT %04x of RX_ID %04x sent before "
                    "the start of tag %08x, which waits for tag %08x of its "
                    "exchange (%u of %u frames sent)",
                    h->seq_id, h->seq_cnt, h->rx_id, c->cmd.tag,
                    held[j].cmd.tag, held[j].sent, held[j].frames);
    for (j = 0; j < i && held[j].state == TX_ACTIVE; j++)
      ;
    return fail("frame SEQ_ID %02x SEQ_CNT %04x of RX_ID %04x sent before "
                "the start of tag %08x: %d places held, oldest waiting "
                "command tag %08x",
                h->seq_id, h->seq_cnt, h->rx_id, c->cmd.tag, active_count(),
                held[j].cmd.tag);
  }
  return 0;
}

int ref_tx_frame(const ref_header_t *h, int sof, const uint8_t *payload,
                 unsigned length) {
  int i;
  frames_seen++;

  /* a frame given whole by SEND_FRAME */
  for (i = 0; i < held_count; i++) {
    tx_cmd_t *c = &held[i];
    char what[64];
    if (c->state != TX_ACTIVE || c->cmd.opcode != REF_CMD_SEND_FRAME ||
        !send_frame_match(c, h))
      continue;
    snprintf(what, sizeof(what), "SEND_FRAME tag %08x", c->cmd.tag);
    if (c->fail_frame >= 0)
      return fail("%s: sent although its payload read had an error response", what);
    FIELD("flags", h->flags, decode_flags(h->f_ctl), 3);
    FIELD("SOF initiate", sof, 1, 1);
    if (payload_check(what, c->cmd.addr, c->cmd.length, payload, length))
      return -1;
    c->sent = 1;
    finish(i, REF_TX_SENT);
    return 0;
  }

  /* the next frame of the active sequence of its RX_ID; a stopped one that
   * the frame does not continue has ended */
  for (i = 0; i < held_count; i++) {
    tx_cmd_t *c = &held[i];
    if (c->state != TX_ACTIVE || c->cmd.opcode != REF_CMD_SEND_SEQUENCE ||
        c->cmd.rx_id != h->rx_id)
      continue;
    if (c->stopped && h->seq_id != c->seq_id) {
      finish(i, REF_TX_STOPPED);
      i = -1;
      continue;
    }
    if (sequence_frame(c, h, sof, payload, length)) return -1;
    if (c->sent == c->frames) finish(i, REF_TX_SENT);
    return 0;
  }
  i = late_of_frame(h);
  if (i >= 0) {
    tx_cmd_t *c;
    revive(i);
    c = &held[held_count - 1];
    if (sequence_frame(c, h, sof, payload, length)) return -1;
    if (c->sent == c->frames) finish(held_count - 1, REF_TX_SENT);
    return 0;
  }
  if (early_frame(h)) return -1;
  return fail("unexpected frame: R_CTL %02x D_ID %06x OX_ID %04x RX_ID %04x "
              "SEQ_ID %02x SEQ_CNT %04x, %u payload bytes",
              h->r_ctl, h->d_id, h->ox_id, h->rx_id, h->seq_id, h->seq_cnt,
              length);
}

void ref_tx_done_seen(uint32_t tag) {
  int i;
  for (i = 0; i < late_count; i++) {
    if (late[i].cmd.tag != tag) continue;
    revive(i);
    break;
  }
  for (i = 0; i < held_count; i++) {
    tx_cmd_t *c = &held[i];
    if (c->state != TX_ACTIVE || c->cmd.tag != tag) continue;
    if (c->fail_frame >= 0 && !c->stopped) {
      c->sent = (unsigned)c->fail_frame;
      c->bytes_sent = 0;
      {
        unsigned k;
        for (k = 0; k < c->sent; k++) c->bytes_sent += frame_length(c, k);
      }
      finish(i, REF_TX_READ_ERROR);
    } else if (c->stopped) {
      finish(i, c->fail_frame >= 0 && (int)c->sent == c->fail_frame
                    ? REF_TX_READ_ERROR
                    : REF_TX_STOPPED);
    }
    return;
  }
}

/* ---- Hooks of the receive model ----------------------------------------- */
void ref_tx_take_initiative(int exch) { exch_state(exch)->initiative = 1; }

static tx_cmd_t *active_of(int exch) {
  int i;
  for (i = 0; i < held_count; i++)
    if (held[i].state == TX_ACTIVE && held[i].cmd.opcode == REF_CMD_SEND_SEQUENCE &&
        held[i].exch == exch)
      return &held[i];
  return NULL;
}

/* An abort or termination that meets an active sequence is issued at the
 * sequence's end, behind its TX_DONE. A termination that meets an abort held
 * there takes the place of the ABORTED entry, so the exchange is reported
 * once, by TERMINATED. */
int ref_tx_quiesce(int exch) {
  tx_cmd_t *c = active_of(exch);
  ref_completion_t entry;
  if (c == NULL) return 0;
  c->stopped = 1;
  if (ref_cpl_pop_last(&entry)) {
    c->deferred = entry;
    c->deferred_valid = 1;
  }
  return 1;
}

int ref_tx_close(int exch) {
  tx_cmd_t *c = active_of(exch);
  if (c == NULL) return 0;
  c->stopped = 1;
  return 1;
}

/* ---- Status ------------------------------------------------------------- */
int ref_tx_pending(void) { return held_count; }
int ref_tx_active(void) { return active_count(); }
int ref_tx_waiting(void) { return held_count - active_count(); }
uint32_t ref_tx_frames_seen(void) { return frames_seen; }

int ref_tx_sent(uint32_t tag) {
  int i;
  for (i = 0; i < held_count; i++)
    if (held[i].cmd.tag == tag) return held[i].state == TX_ACTIVE ? (int)held[i].sent : 0;
  return -1;
}

const char *ref_tx_message(void) { return message; }

void ref_tx_report(void) {
  int i;
  for (i = 0; i < held_count && i < 20; i++) {
    const tx_cmd_t *c = &held[i];
    printf("  transmit command tag %08x opcode %02x RX_ID %04x %s: %u of %u "
           "frames sent%s%s\n",
           c->cmd.tag, c->cmd.opcode, c->cmd.rx_id,
           c->state == TX_ACTIVE ? "active" : "waiting", c->sent, c->frames,
           c->stopped ? ", stopped" : "",
           c->fail_frame >= 0 ? ", read error" : "");
  }
}
