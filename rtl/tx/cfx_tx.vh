// ============================================================================
// cfx_tx.vh : transmit sequencer records and encodings
// ============================================================================
`ifndef CFX_TX_VH
`define CFX_TX_VH

// ---- Indices ------------------------------------------------------------------
`define CFX_TX_SLOT_W           4
`define CFX_TX_ENTRY_W          5
`define CFX_TX_CONTEXTS         48
`define CFX_TX_CONTEXT_W        6
`define CFX_TX_INFLIGHT_W       7
`define CFX_TX_ROW_W            8
`define CFX_TX_ROWS             256
`define CFX_TX_ROW_COUNT_W      9
`define CFX_TX_FRAME_ROWS_W     6
`define CFX_TX_RAW_BEATS_W      7
`define CFX_TX_SEGMENT_W        6
`define CFX_TX_LEAD_MARGIN      32

// ---- End status ---------------------------------------------------------------
`define CFX_TX_STATUS_W         8
`define CFX_TX_END_SENT         8'd0
`define CFX_TX_END_READ_ERROR   8'd1
`define CFX_TX_END_STOPPED      8'd2

// ---- F_CTL bits -----------------------------------------------------------------
`define CFX_FCTL_EXCH_CTX       23
`define CFX_FCTL_SEQ_CTX        22
`define CFX_FCTL_FIRST_SEQ      21
`define CFX_FCTL_LAST_SEQ       20
`define CFX_FCTL_END_SEQ        19
`define CFX_FCTL_SEQ_INIT       16
`define CFX_FCTL_ABORT_COND     5:4
`define CFX_FCTL_REL_OFF        3
`define CFX_FCTL_FILL           1:0

// ---- Frame descriptor -----------------------------------------------------------
// Scheduler to fetch. The frame part travels on to the frame builder.
`define CFX_TXD_W               136
`define CFX_TXD_SLOT            135:132
`define CFX_TXD_FRAME           131:64
`define CFX_TXD_CONTEXT         131:126
`define CFX_TXD_FIRST           125
`define CFX_TXD_LAST            124
`define CFX_TXD_SEQ_CNT         123:108
`define CFX_TXD_PARAMETER       107:76
`define CFX_TXD_LENGTH          75:64
`define CFX_TXD_ADDR            63:0

// Frame record, fetch to frame builder
`define CFX_TXF_W               68
`define CFX_TXF_CONTEXT         67:62
`define CFX_TXF_FIRST           61
`define CFX_TXF_LAST            60
`define CFX_TXF_SEQ_CNT         59:44
`define CFX_TXF_PARAMETER       43:12
`define CFX_TXF_LENGTH          11:0

// Realignment job, fetch to realigner
`define CFX_TXJ_W               29
`define CFX_TXJ_SLOT            28:25
`define CFX_TXJ_SHARED          24
`define CFX_TXJ_TAIL            23:19
`define CFX_TXJ_SHIFT           18:14
`define CFX_TXJ_RAW_BEATS       13:7
`define CFX_TXJ_BEATS           6:0

// ---- Sequence header record -------------------------------------------------------
// The fields of a sequence that every one of its frames shares
`define CFX_TXS_W               149
`define CFX_TXS_FRAME_ONLY      148
`define CFX_TXS_FLAGS           147:144
`define CFX_TXS_R_CTL           143:136
`define CFX_TXS_D_ID            135:112
`define CFX_TXS_CS_CTL          111:104
`define CFX_TXS_S_ID            103:80
`define CFX_TXS_TYPE            79:72
`define CFX_TXS_F_CTL           71:48
`define CFX_TXS_SEQ_ID          47:40
`define CFX_TXS_DF_CTL          39:32
`define CFX_TXS_OX_ID           31:16
`define CFX_TXS_RX_ID           15:0

`endif
