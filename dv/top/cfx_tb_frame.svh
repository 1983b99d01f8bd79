// ============================================================================
// cfx_tb_frame.svh : frames, logins and initiator-side exchanges
// ============================================================================

// ---- Decoded F_CTL flags ------------------------------------------------------
localparam int FL_EXCH_CTX = 0;
localparam int FL_SEQ_CTX = 1;
localparam int FL_FIRST_SEQ = 2;
localparam int FL_LAST_SEQ = 3;
localparam int FL_END_SEQ = 4;
localparam int FL_SEQ_INIT = 5;
localparam int FL_REL_OFF = 6;

function automatic bit [23:0] fctl_of(bit [10:0] flags);
  bit [23:0] f_ctl = '0;
  f_ctl[23]  = flags[FL_EXCH_CTX];
  f_ctl[22]  = flags[FL_SEQ_CTX];
  f_ctl[21]  = flags[FL_FIRST_SEQ];
  f_ctl[20]  = flags[FL_LAST_SEQ];
  f_ctl[19]  = flags[FL_END_SEQ];
  f_ctl[16]  = flags[FL_SEQ_INIT];
  f_ctl[3]   = flags[FL_REL_OFF];
  f_ctl[5:4] = flags[8:7];
  f_ctl[1:0] = flags[10:9];
  return f_ctl;
endfunction

function automatic bit [10:0] flags_of(bit [23:0] f_ctl);
  bit [10:0] flags;
  flags[FL_EXCH_CTX] = f_ctl[23];
  flags[FL_SEQ_CTX] = f_ctl[22];
  flags[FL_FIRST_SEQ] = f_ctl[21];
  flags[FL_LAST_SEQ] = f_ctl[20];
  flags[FL_END_SEQ] = f_ctl[19];
  flags[FL_SEQ_INIT] = f_ctl[16];
  flags[FL_REL_OFF] = f_ctl[3];
  flags[8:7] = f_ctl[5:4];
  flags[10:9] = f_ctl[1:0];
  return flags;
endfunction

// ---- Frame --------------------------------------------------------------------
class Frame;
  bit           [ 7:0] r_ctl;
  bit           [23:0] d_id;
  bit           [ 7:0] cs_ctl;
  bit           [23:0] s_id;
  bit           [ 7:0] type_;
  bit           [ 7:0] seq_id;
  bit           [ 7:0] df_ctl;
  bit           [15:0] seq_cnt;
  bit           [15:0] ox_id;
  bit           [15:0] rx_id;
  bit           [31:0] parameter_;
  bit           [10:0] flags;
  bit                  sof;
  byte unsigned        payload         [];
  bit                  crc_good;
  string               note;

  // driving options
  int                  gap_percent;
  int                  idle_before;
  int                  stall_after;
  bit                  model_at_accept;
  bit                  race;
  bit                  resume;
  bit                  stalled;

  // verdict of the model
  bit                  modeled;
  int                  drop;
  int                  frame_class;
  int                  dest;
  int                  cut_through;
  int                  exch;
  int                  opened;
  int                  forwarded;
  int                  ring_slot;
  longint              last_byte_addr;

  // driving record
  int                  number;
  longint              header_cycle;
  longint              last_cycle;
  bit                  done;
  bit                  aborted;

  function new();
    crc_good    = 1'b1;
    gap_percent = -1;
    stall_after = -1;
    r_ctl       = RCTL_DATA;
    type_       = TYPE_FCP;
    rx_id       = 16'hFFFF;
    drop        = -1;
  endfunction

  // Copy of the header and payload, not of the driving record
  function Frame copy();
    Frame f = new();
    f.r_ctl = r_ctl;
    f.d_id = d_id;
    f.cs_ctl = cs_ctl;
    f.s_id = s_id;
    f.type_ = type_;
    f.seq_id = seq_id;
    f.df_ctl = df_ctl;
    f.seq_cnt = seq_cnt;
    f.ox_id = ox_id;
    f.rx_id = rx_id;
    f.parameter_ = parameter_;
    f.flags = flags;
    f.sof = sof;
    f.payload = payload;
    f.crc_good = crc_good;
    f.note = note;
    return f;
  endfunction

  function bit [23:0] f_ctl();
    return fctl_of(flags);
  endfunction

  function int length();
    return payload.size();
  endfunction

  function void fill_payload(int bytes, int seed);
    payload = new[bytes];
    foreach (payload[i]) payload[i] = 8'(seed * 131 + i * 7 + (i >> 8) * 3 + 1);
  endfunction

  function void random_payload(int bytes);
    payload = new[bytes];
    foreach (payload[i]) payload[i] = 8'($urandom());
  endfunction

  function string describe();
    return $sformatf(
        "S_ID %06x OX_ID %04x RX_ID %04x SEQ_ID %02x SEQ_CNT %04x offset %0d length %0d%s%s",
        s_id,
        ox_id,
        rx_id,
        seq_id,
        seq_cnt,
        parameter_,
        payload.size(),
        crc_good ? "" : " CRC-bad",
        note == "" ? "" : {" (", note, ")"}
    );
  endfunction
endclass

// ---- Login and exchange as the initiator sees them ------------------------
class Login;
  int        slot;
  bit [23:0] s_id;
  bit [63:0] param;

  function int rx_size();
    return int'(param[`CFX_LP_RX_SIZE]);
  endfunction

  function bit random_offset();
    return param[`CFX_LP_RANDOM_OFFSET];
  endfunction

  function bit seqcnt_ci();
    return param[`CFX_LP_SEQCNT_CI];
  endfunction
endclass

class Xchg;
  Login          login;
  bit     [15:0] ox_id;
  int            exch;
  int            rx_id;
  int            policy;
  bit     [ 7:0] next_seq_id;
  bit     [15:0] next_cnt;
  longint        next_offset;
  int            buffer_length;
  longint        pages         [$];
  int            page_shift;
  int            first_offset;

  function new(Login login, bit [15:0] ox_id, int policy);
    this.login  = login;
    this.ox_id  = ox_id;
    this.policy = policy;
    exch        = -1;
    rx_id       = -1;
  endfunction

  // RX_ID as a data frame carries it
  function bit [15:0] frame_rx_id();
    return rx_id < 0 ? 16'hFFFF : 16'(rx_id);
  endfunction
endclass
