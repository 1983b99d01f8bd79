/* ============================================================================
 * cfx_ref_model.h : transaction-level reference model of the engine
 * ============================================================================
 *
 * The model follows the interface specification. It is fed the same stimulus
 * as the block (register settings, login commands, host commands and received
 * frames, in the order they reach the context pipeline) and predicts the drop
 * reason of every frame, the completion entries, the unsolicited ring slots,
 * the drop counters and the expected bytes of every host buffer.
 *
 * Which ESB index the block gives a new exchange is free, so the model keeps
 * its own exchange numbers (exchange ids, dense from 0 after ref_reset) and
 * learns the RX_ID of each through ref_bind_rx_id, normally from the
 * NEW_EXCHANGE completion or the first unsolicited slot of the exchange.
 *
 * Every function is plain C and may be called from C or, through the DPI
 * wrappers of cfx_ref_dpi.c, from SystemVerilog. Nothing here keeps time in
 * cycles; the caller passes the time only where a timeout needs it.
 */
#ifndef CFX_REF_MODEL_H
#define CFX_REF_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* ---- Encodings (values of the interface specification) ----------------- */
enum ref_drop {
  REF_ACCEPT = 0,
  REF_DROP_D_ID = 1,
  REF_DROP_OX_ID = 2,
  REF_DROP_NO_LOGIN = 3,
  REF_DROP_RX_ID = 4,
  REF_DROP_NO_EXCHANGE = 5,
  REF_DROP_REFUSED = 6,
  REF_DROP_CRC = 7,
  REF_DROP_OVERSIZE = 8,
  REF_DROP_DUPLICATE = 9,
  REF_DROP_STALE = 10,
  REF_DROP_LIMIT = 11,
  REF_DROP_DISCARD = 12,
  REF_DROP_ABORTING = 13,
  REF_DROP_RING_FULL = 14,
  REF_DROP_OFFSET = 15
};
#define REF_DROP_COUNTERS 16

enum ref_cpl_type {
  REF_CPL_NEW_EXCHANGE = 0x01,
  REF_CPL_SEQ_DELIVERED = 0x02,
  REF_CPL_SEQ_DISCARDED = 0x03,
  REF_CPL_LOSS = 0x04,
  REF_CPL_REFUSED = 0x05,
  REF_CPL_LIMIT = 0x06,
  REF_CPL_ABORTED = 0x07,
  REF_CPL_TERMINATED = 0x08,
  REF_CPL_TX_DONE = 0x09,
  REF_CPL_COMMAND_DONE = 0x0A,
  REF_CPL_COMMAND_ERROR = 0x0B
};

enum ref_cpl_flag {
  REF_FLAG_LOSS = 1 << 0,
  REF_FLAG_LAST_SEQ = 1 << 1,
  REF_FLAG_SEQ_INIT = 1 << 2,
  REF_FLAG_WRITE_ERROR = 1 << 3,
  REF_FLAG_RING = 1 << 4,
  REF_FLAG_EXCH_ENDED = 1 << 5,
  REF_FLAG_SEQ_ID_VALID = 1 << 6
};

enum ref_loss_reason {
  REF_LOSS_GAP = 1,
  REF_LOSS_OFFSET = 2,
  REF_LOSS_REJECTED = 3,
  REF_LOSS_TIMEOUT = 4,
  REF_LOSS_RING_FULL = 5,
  REF_LOSS_FIRST_MISSING = 6
};

enum ref_refuse_reason {
  REF_REFUSE_TABLE_FULL = 1,
  REF_REFUSE_NO_ESB = 2,
  REF_REFUSE_POLICY = 3,
  REF_REFUSE_NO_SEQUENCE = 4,
  REF_REFUSE_RING_FULL = 5
};

enum ref_cmd_opcode {
  REF_CMD_POST_BUFFER = 0x01,
  REF_CMD_SEND_SEQUENCE = 0x02,
  REF_CMD_SEND_FRAME = 0x03,
  REF_CMD_ABORT_EXCHANGE = 0x04,
  REF_CMD_CLOSE_EXCHANGE = 0x05
};

enum ref_cmd_error {
  REF_CMDERR_NONE = 0,
  REF_CMDERR_OPCODE = 1,
  REF_CMDERR_RX_ID = 2,
  REF_CMDERR_BUSY = 3,
  REF_CMDERR_RANGE = 4,
  REF_CMDERR_READ = 5,
  REF_CMDERR_TERMINATED = 6,
  REF_CMDERR_INITIATIVE = 7,
  REF_CMDERR_STATE = 8
};

enum ref_login_op {
  REF_LOGIN_INSTALL = 0,
  REF_LOGIN_STAGE = 1,
  REF_LOGIN_RELOGIN = 2,
  REF_LOGIN_REMOVE = 3
};

enum ref_login_error {
  REF_LOGIN_OK = 0,
  REF_LOGIN_ERR_SLOT = 1,
  REF_LOGIN_ERR_DUPLICATE = 2,
  REF_LOGIN_ERR_FULL = 3,
  REF_LOGIN_ERR_NOT_VALID = 4
};

/* Decoded F_CTL flags (s_rx_flags bit numbers) */
enum ref_rx_flag {
  REF_RXF_EXCH_CTX = 1 << 0,
  REF_RXF_SEQ_CTX = 1 << 1,
  REF_RXF_FIRST_SEQ = 1 << 2,
  REF_RXF_LAST_SEQ = 1 << 3,
  REF_RXF_END_SEQ = 1 << 4,
  REF_RXF_SEQ_INIT = 1 << 5,
  REF_RXF_REL_OFF = 1 << 6
};
#define REF_RXF_ABORT_COND_SHIFT 7
#define REF_RXF_FILL_SHIFT 9

/* Policies (abort sequence condition of the first frame) */
enum ref_policy {
  REF_POLICY_DISCARD_EXCH = 0,
  REF_POLICY_DISCARD_SEQ = 1,
  REF_POLICY_PROCESS = 2
};

/* Frame classes of the context access table */
enum ref_frame_class {
  REF_FC_NONE = 0,          /* dropped, firmware or ABTS frame */
  REF_FC_MIDDLE = 1,        /* middle of a sequence */
  REF_FC_OPEN_SEQ = 2,      /* opens a sequence that continues */
  REF_FC_CLOSE_SEQ = 3,     /* closes a sequence */
  REF_FC_SINGLE = 4,        /* single-frame sequence */
  REF_FC_OPEN_EXCH_SINGLE = 5,
  REF_FC_OPEN_EXCH_CONT = 6,
  REF_FC_START_ENDS = 7,        /* starts a sequence and ends the open one */
  REF_FC_START_ENDS_PARKED = 8, /* the same, the open sequence parked */
  REF_FC_PARKED_MIDDLE = 9,     /* next frame of a parked sequence */
  REF_FC_PARKED_CLOSE = 10      /* closes a parked sequence */
};

/* Frame destinations */
enum ref_dest { REF_DEST_NONE = 0, REF_DEST_DATA = 1, REF_DEST_RING = 2 };

/* ---- Records ------------------------------------------------------------ */
typedef struct {
  unsigned exch_log2;   /* EXCH_LOG2, 8 to 12 */
  unsigned login_log2;  /* LOGIN_LOG2, 4 to 9 */
  unsigned max_payload; /* MAX_PAYLOAD, 256 to 2112 */
  int timer_built;      /* sequences time out (not in this release) */
  int reclaim_built;    /* stale logins are reclaimed (not in this release) */
} ref_config_t;

typedef struct {
  uint8_t r_ctl;
  uint32_t d_id;
  uint8_t cs_ctl;
  uint32_t s_id;
  uint8_t type;
  uint32_t f_ctl;
  uint8_t seq_id;
  uint8_t df_ctl;
  uint16_t seq_cnt;
  uint16_t ox_id;
  uint16_t rx_id;
  uint32_t parameter;
  uint16_t flags; /* s_rx_flags, 11 bits */
  int sof_initiate;
} ref_header_t;

typedef struct {
  int drop;           /* enum ref_drop; REF_ACCEPT when accepted */
  int frame_class;    /* enum ref_frame_class */
  int dest;           /* enum ref_dest of an accepted frame */
  int cut_through;    /* the block may write it before its last beat */
  int exch;           /* exchange id, or -1 */
  int opened;         /* the frame opened exchange exch */
  int forwarded;      /* RX ingress passes it on (frame number taken) */
  int ring_slot;      /* unsolicited slot, or -1 */
  uint64_t last_byte_addr; /* host address of the last data byte (dest data) */
  uint32_t data_bytes; /* data bytes placed */
} ref_verdict_t;

typedef struct {
  uint8_t opcode;
  uint16_t rx_id;
  uint32_t tag;
  uint32_t length;       /* L */
  uint8_t page_shift;    /* S */
  uint16_t first_offset; /* F */
  uint16_t scatter_base; /* B */
  uint16_t page_count;   /* N */
  uint64_t list_addr;
  const uint64_t *pages; /* N page addresses, as in host memory */
  int entry_read_error;  /* the entry read returns an error response */
  int list_read_error;   /* the page list read returns an error response */
} ref_command_t;

/* Expected completion entry. bytes holds the entry as written to memory
 * (byte 0 = bits 7:0); care has a 1 in every bit that is checked. The RX_ID
 * field of an exchange entry is zero with care clear; it is the RX_ID bound
 * to exch. The phase bit is never set here. */
enum ref_stream {
  REF_STREAM_EXCH = 0,
  REF_STREAM_COMMAND = 1,
  REF_STREAM_REFUSED = 2,
  REF_STREAM_TX = 3 /* TX_DONE and start errors, matched by tag */
};

typedef struct {
  uint8_t bytes[32];
  uint8_t care[32];
  int stream;     /* enum ref_stream */
  int exch;       /* exchange id, or -1 */
  int sequence;   /* sequence serial whose data the entry reports, or -1 */
  int whole_exch; /* every accepted byte of exch precedes the entry */
  uint32_t tag;
  int tag_care;
  int timed;           /* first entry of a timeout, seen in the cycles below */
  uint64_t not_before; /* exclusive */
  uint64_t not_after;
  int after_tag_care; /* the TX_DONE of after_tag comes first */
  uint32_t after_tag;
  int buffer_exch; /* exchange whose buffer the entry hands back, or -1 */
} ref_completion_t;

/* Expected unsolicited slot. desc and desc_care as ref_completion_t, 64
 * bytes; the RX_ID field is left to the binding of exch when exch >= 0. */
typedef struct {
  unsigned slot;
  unsigned pass; /* 0 on the first pass through the ring */
  uint8_t desc[64];
  uint8_t desc_care[64];
  int exch;
  uint32_t length;
  const uint8_t *payload; /* valid until the next ref_next_uns_slot call */
} ref_uns_slot_t;

/* Host address range of placed bytes. writes counts the expected writes of
 * these bytes up to and including this placement, so a check can ask for
 * this placement's write response even after a later one overwrote it. */
typedef struct {
  uint64_t addr;
  uint32_t length;
  uint32_t writes;
} ref_range_t;

/* State of one host byte, as ref_expected_byte returns it */
typedef struct {
  int expected;  /* number of accepted writes expected */
  int tolerated; /* a rejected cut-through frame may have written it */
  int tolerated_seq_id; /* SEQ_ID of that frame, or -1 */
  int fenced;    /* accepted before a rejected cut-through frame whose range held it */
  uint8_t value; /* value of the last expected write */
  int exch;      /* exchange whose buffer holds it, or -1 */
} ref_byte_t;

/* ---- Reset and configuration -------------------------------------------- */
/* Block reset: every login, exchange, counter and expectation is cleared,
 * registers take their reset values. */
void ref_reset(const ref_config_t *config);
void ref_set_port_id(uint32_t port_id);
void ref_set_fcp_type(uint8_t fcp_type);
void ref_set_tick_period(uint32_t cycles);
void ref_set_uns_ring(uint64_t base, unsigned size_log2);
/* Software advanced UNS_CONSUMER; slots before it may be filled again. */
void ref_uns_consume(unsigned consumer);

/* ---- Logins ------------------------------------------------------------- */
/* One login command (enum ref_login_op). Returns the error code the block
 * reports in LOGIN_STATUS (enum ref_login_error). */
int ref_login_command(int op, unsigned slot, uint32_t s_id, uint64_t param);
/* Slot of an installed S_ID, or -1. */
int ref_login_slot(uint32_t s_id);

/* ---- Host commands ------------------------------------------------------ */
/* One command entry taken from the command ring, in ring order. Returns the
 * expected error (enum ref_cmd_error); the COMMAND_DONE or COMMAND_ERROR
 * entry and every entry the command causes are queued. */
int ref_command(const ref_command_t *command);
int ref_post_buffer(uint16_t rx_id, uint32_t tag, uint32_t length,
                    unsigned page_shift, uint32_t first_offset,
                    unsigned scatter_base, unsigned page_count,
                    const uint64_t *pages);
int ref_abort(uint16_t rx_id, uint32_t tag);
int ref_close(uint16_t rx_id, uint32_t tag);

/* ---- Received frames ---------------------------------------------------- */
/* A whole frame: header pass and end pass with nothing between. Returns the
 * drop reason (REF_ACCEPT when accepted); out may be NULL. */
int ref_rx_frame(const ref_header_t *header, const uint8_t *payload,
                 unsigned length, int crc_good, ref_verdict_t *out);
/* Split form for operations that meet a frame in its window: ref_rx_begin
 * at the header pass, host commands in between, ref_rx_end at the end pass.
 * One frame at a time may be open. */
void ref_rx_begin(const ref_header_t *header);
int ref_rx_end(const uint8_t *payload, unsigned length, int crc_good,
               ref_verdict_t *out);
/* The last frame was decided cut-through at its header pass, whatever its
 * verdict */
int ref_last_cut(void);

/* ---- Time --------------------------------------------------------------- */
/* Time in cycles, never moving back. A sequence may time out only after
 * E_D_TOV ticks from its last accepted frame (ref_rx_end time), and must have
 * timed out by the bound of the specification from its last frame, plus the
 * slack given to ref_set_timing for the completion write. ref_advance_time
 * times out every sequence past that bound (LOSS reason TIMEOUT, then its
 * policy); one that the block times out earlier is named by ref_expire. A
 * TICK_PERIOD of 0 stops the timer. */
void ref_advance_time(uint64_t cycle);
uint32_t ref_tick_period(void);
/* slack: cycles from the bound to the entry in memory. reported: the caller
 * reports the last transfer of every frame with ref_frame_taken, and the
 * sequence counts as active until then. */
void ref_set_timing(uint32_t slack, int reported);
void ref_frame_taken(uint64_t cycle);
/* The block timed out seq_id of exchange id at cycle. Returns 0, or -1 with a
 * reason in ref_last_error when that is before its bound or not possible. */
int ref_expire(int id, uint8_t seq_id, uint64_t cycle);
/* Cycles in which an open sequence of the exchange may time out, first to
 * last over its open sequences. Returns 0 when none is open. */
int ref_timeout_window(int id, uint64_t *first, uint64_t *last);
/* SEQ_ID of the sequence of the exchange that timed out last, or -1 */
int ref_last_timeout(int id);
/* Frames and aborts that met a sequence inside its timeout window since the
 * last call, with the text of the first. */
int ref_timing_conflicts(char *text, size_t size);
/* The next frame is one whose order against a timeout the caller has
 * learned from the block, so it is no conflict. */
void ref_race_frame(int on);

/* ---- Exchanges ---------------------------------------------------------- */
/* Exchange id of the exchange that holds the key, or -1. */
int ref_exchange_find(uint32_t s_id, uint16_t ox_id);
/* Number of exchange ids handed out since reset. */
int ref_exchange_count(void);
/* Bound RX_ID of an exchange, or -1. */
int ref_exchange_rx_id(int exch);
/* 1 while the exchange holds its ESB index (until the host's close). */
int ref_exchange_live(int exch);
/* Policy of an exchange (enum ref_policy), or -1. */
int ref_exchange_policy(int exch);
/* Binds an RX_ID learned from the block. Returns 0, or -1 when another live
 * exchange holds it or the exchange already has another RX_ID, with a reason
 * in ref_last_error. */
int ref_bind_rx_id(int exch, uint16_t rx_id);
/* Exchange id bound to an RX_ID, live exchanges first, or -1. */
int ref_exchange_by_rx_id(uint16_t rx_id);

/* ---- Expectations ------------------------------------------------------- */
/* Pops the oldest queued completion. Returns 1 when one was queued. */
int ref_next_completion(ref_completion_t *entry);
/* Pops the oldest filled unsolicited slot. Returns 1 when one was queued. */
int ref_next_uns_slot(ref_uns_slot_t *slot);
/* Filled slots not popped yet. */
int ref_pending_uns_slots(void);
/* Expected state of one host byte. */
void ref_expected_byte(uint64_t addr, ref_byte_t *out);
/* Sequence serials handed out since reset, and the exchange of one. */
int ref_sequence_count(void);
int ref_sequence_exchange(int sequence);
/* Host ranges placed for a sequence serial. Returns the range count. */
int ref_sequence_ranges(int sequence, const ref_range_t **ranges);
/* Host ranges placed for every frame of an exchange, through a callback. */
void ref_exchange_ranges(int exch, void (*visit)(const ref_range_t *, void *),
                         void *context);
/* Host ranges of the buffer posted to an exchange, through a callback with
 * address, length and exchange id. */
void ref_exchange_buffer(int exch,
                         void (*visit)(uint64_t, uint32_t, int, void *),
                         void *context);
/* DROP_COUNT[index] and RX_FRAMES as the block must show them. */
uint32_t ref_drop_count(unsigned index);
uint32_t ref_rx_frames(void);
/* Software wrote a counter, which clears it. */
void ref_clear_drop_count(unsigned index);
void ref_clear_rx_frames(void);
/* Open sequences (SSBs in use) and live exchanges. */
int ref_open_sequences(void);
int ref_live_exchanges(void);

/* ---- Helpers ------------------------------------------------------------ */
/* Tag set of a key and login index set of an S_ID, section 7.2 and 6.3. */
unsigned ref_tag_set(uint32_t s_id, uint16_t ox_id, unsigned exch_log2);
unsigned ref_login_set(uint32_t s_id, unsigned login_log2);
/* Text of the last binding or consistency error. */
const char *ref_last_error(void);
/* Decodes a completion entry into text for messages. */
void ref_format_completion(const uint8_t bytes[32], char *text, size_t size);

/* ---- Transmit ----------------------------------------------------------- */
/* Transmit commands, frames and completions are in cfx_ref_tx.c. The model
 * keeps no time: a sequence ends when its last frame is seen, or, when it
 * was stopped or meets a read error, when its TX_DONE is seen. */
typedef struct {
  uint8_t opcode; /* 02h SEND_SEQUENCE or 03h SEND_FRAME */
  uint16_t rx_id;
  uint32_t tag;
  uint32_t length;
  uint64_t addr;
  uint8_t r_ctl;
  uint8_t type;
  uint8_t df_ctl;
  uint8_t flags;         /* FIRST_SEQ, LAST_SEQ, SEQ_INIT, RO */
  uint32_t parameter;    /* Parameter base */
  uint32_t header[6];    /* SEND_FRAME header words 0 to 5 */
  int entry_read_error;
} ref_tx_command_t;

enum ref_tx_flag {
  REF_TX_FIRST_SEQ = 1 << 0,
  REF_TX_LAST_SEQ = 1 << 1,
  REF_TX_SEQ_INIT = 1 << 2,
  REF_TX_RO = 1 << 3
};

enum ref_tx_reason { REF_TX_SENT = 0, REF_TX_READ_ERROR = 1, REF_TX_STOPPED = 2 };

#define REF_TX_PLACES 48
#define REF_TX_QUEUE 32
#define REF_TX_LENGTH_MAX 0xFFFFFFu

void ref_tx_reset(void);
/* Host memory as the transmit payload reads see it */
void ref_tx_set_reader(uint8_t (*read)(uint64_t addr));
/* Payload reads of bytes lo to hi (inclusive) return an error response on
 * every beat that holds one of them */
void ref_tx_read_error(uint64_t lo, uint64_t hi);
void ref_tx_clear_read_errors(void);
/* One transmit command in ring order. Returns the error written in ring
 * order (enum ref_cmd_error), or 0 when it went to the sequencer. */
int ref_tx_command(const ref_tx_command_t *command);
/* One frame seen at the MAC transmit port. Returns 0 when it is the next
 * expected frame of an active sequence or frame, else -1 with a reason in
 * ref_tx_message. */
int ref_tx_frame(const ref_header_t *header, int sof, const uint8_t *payload,
                 unsigned length);
/* A TX_DONE with this tag was written; a sequence that waited for it to
 * learn how it ended ends now. */
void ref_tx_done_seen(uint32_t tag);
/* Commands held, active sequences and frames still expected */
int ref_tx_pending(void);
int ref_tx_active(void);
int ref_tx_waiting(void);
uint32_t ref_tx_frames_seen(void);
/* Frames an active sequence of this tag has sent, or -1 */
int ref_tx_sent(uint32_t tag);
const char *ref_tx_message(void);
/* Prints every command the model still holds */
void ref_tx_report(void);

/* Hooks of the receive model */
void ref_tx_take_initiative(int exch);
/* An abort or termination of exch just queued its entry: returns 1 when an
 * active sequence holds that entry back until its TX_DONE. */
int ref_tx_quiesce(int exch);
/* A close of exch: returns 1 when it meets an active sequence (BUSY). */
int ref_tx_close(int exch);

/* A start and a stop that meet at the end of the sequence before are in
 * pipeline order, which the block reveals by its entries and frames.
 * ref_tx_unstart (by tag) and ref_tx_unstart_exch (by exchange) undo a start
 * that the model took before the stop while no frame of it was sent, so it
 * fails; they return 1 when they did. A frame or TX_DONE of a start that the
 * model failed behind such a stop takes that start back, and
 * ref_tx_revived then gives its tag once, whose start error is no longer
 * expected. ref_tx_error_seen tells the model that a start error was
 * written. */
int ref_tx_unstart(uint32_t tag);
int ref_tx_unstart_exch(int exch);
int ref_tx_revived(uint32_t *tag);
void ref_tx_error_seen(uint32_t tag);

/* Exchange view for the transmit model */
typedef struct {
  int live;
  int state; /* 0 open, 1 discarding, 2 aborting, 3 ended, 4 terminated, 5 closed */
  uint32_t s_id;
  uint16_t ox_id;
  int rx_id;
  unsigned slot;
  uint64_t param;
  int cnt_started;
  uint16_t next_cnt;
  int rx_open; /* open received sequences, parked and held ones included */
} ref_exch_view_t;

enum ref_exch_state {
  REF_EX_OPEN = 0,
  REF_EX_DISCARDING = 1,
  REF_EX_ABORTING = 2,
  REF_EX_ENDED = 3,
  REF_EX_TERMINATED = 4,
  REF_EX_CLOSED = 5
};

int ref_exch_view(int exch, ref_exch_view_t *view);
int ref_exch_by_index(uint16_t rx_id);
unsigned ref_exch_limit(void);
unsigned ref_max_payload(void);
uint32_t ref_port_id(void);
/* The end of a transmit sequence: the next SEQ_CNT of the exchange, and the
 * end of the exchange at a last sequence */
void ref_exch_tx_end(int exch, uint16_t next_cnt, int ends);
/* Entry queue access for entries held back behind a TX_DONE */
int ref_cpl_pop_last(ref_completion_t *entry);
ref_completion_t *ref_cpl_push_copy(const ref_completion_t *entry);
ref_completion_t *ref_cpl_new(int type, int stream, int exch);
void ref_cpl_field(ref_completion_t *entry, unsigned lo, unsigned width,
                   uint64_t value);

#ifdef __cplusplus
}
#endif

#endif
