// ============================================================================
// cfx_defs.vh : shared widths, fields and encodings
// ============================================================================
`ifndef CFX_DEFS_VH
`define CFX_DEFS_VH

// ---- Build limits -----------------------------------------------------------
// Widths are sized for the largest build; depths come from module parameters.
`define CFX_EXCH_LOG2_MAX       12
`define CFX_LOGIN_LOG2_MAX      9
`define CFX_SSB_LOG2_MAX        10
`define CFX_ESB_W               12
`define CFX_SSB_W               10
`define CFX_SLOT_W              9
`define CFX_GEN_W               4
`define CFX_TAG_SET_W           11
`define CFX_LOGIN_SET_W         8
`define CFX_TAG_WAYS            4
`define CFX_TAG_CAM_ENTRIES     16
`define CFX_TX_END_SLOTS        2
`define CFX_TX_END_ESB_W        (`CFX_TX_END_SLOTS * `CFX_ESB_W)
`define CFX_TX_END_SET_W        (`CFX_TX_END_SLOTS * `CFX_TAG_SET_W)
`define CFX_LOGIN_WAYS          4
`define CFX_LOGIN_CAM_ENTRIES   8
`define CFX_SCATTER_ENTRIES     8192
`define CFX_SCATTER_W           13
`define CFX_MAX_PAYLOAD_MAX     2112
`define CFX_LEN_W               12
`define CFX_OFFSET_W            32
`define CFX_ADDR_W              64
`define CFX_PAGE_NUMBER_W       52

// ---- Payload stream and buffer ------------------------------------------------
`define CFX_BEAT_W              256
`define CFX_BEAT_BYTES          32
`define CFX_BEAT_BYTES_W        6
`define CFX_PBUF_ROW_W          8
`define CFX_PBUF_ROWS           256
`define CFX_PBUF_BEATS_PER_ROW  2
`define CFX_PBUF_SLOT_W         10
`define CFX_PBUF_SLOTS          1024

// ---- Frame header record ------------------------------------------------------
// Header words in wire order, word 0 in the top bits.
`define CFX_HDR_W               192
`define CFX_HDR_R_CTL           191:184
`define CFX_HDR_D_ID            183:160
`define CFX_HDR_CS_CTL          159:152
`define CFX_HDR_S_ID            151:128
`define CFX_HDR_TYPE            127:120
`define CFX_HDR_F_CTL           119:96
`define CFX_HDR_SEQ_ID          95:88
`define CFX_HDR_DF_CTL          87:80
`define CFX_HDR_SEQ_CNT         79:64
`define CFX_HDR_OX_ID           63:48
`define CFX_HDR_RX_ID           47:32
`define CFX_HDR_PARAMETER       31:0

// ---- Decoded F_CTL flags ------------------------------------------------------
`define CFX_FLAGS_W             12
`define CFX_FLAG_EXCH_CTX       0
`define CFX_FLAG_SEQ_CTX        1
`define CFX_FLAG_FIRST_SEQ      2
`define CFX_FLAG_LAST_SEQ       3
`define CFX_FLAG_END_SEQ        4
`define CFX_FLAG_SEQ_INIT       5
`define CFX_FLAG_REL_OFF        6
`define CFX_FLAG_ABORT_COND     8:7
`define CFX_FLAG_FILL           10:9
`define CFX_FLAG_SOF_INIT       11

// ---- R_CTL and TYPE -----------------------------------------------------------
`define CFX_RCTL_ROUTING        7:4
`define CFX_RCTL_INFO           3:0
`define CFX_ROUTING_DEVICE_DATA 4'h0
`define CFX_ROUTING_ELS         4'h2
`define CFX_ROUTING_BLS         4'h8
`define CFX_ROUTING_LINK_CTL    4'hC
`define CFX_RCTL_ABTS           8'h81
`define CFX_TYPE_FCP_DEFAULT    8'h08
`define CFX_OX_ID_NONE          16'hFFFF
`define CFX_RX_ID_NONE          16'hFFFF

// ---- Frame classes ------------------------------------------------------------
`define CFX_CLASS_W             2
`define CFX_CLASS_CONTEXT       2'd0
`define CFX_CLASS_ABTS          2'd1
`define CFX_CLASS_FIRMWARE      2'd2

// ---- Exchange error policy ----------------------------------------------------
// Abort sequence condition of the first frame of an exchange.
`define CFX_POLICY_W            2
`define CFX_POLICY_DISCARD_EXCH 2'b00
`define CFX_POLICY_DISCARD_SEQ  2'b01
`define CFX_POLICY_PROCESS      2'b10
`define CFX_POLICY_RESERVED     2'b11

// ---- Login parameter record ---------------------------------------------------
`define CFX_LOGIN_PARAM_W       64
`define CFX_LP_RX_SIZE          11:0
`define CFX_LP_CONCURRENT_SEQ   19:12
`define CFX_LP_OPEN_PER_EXCH    23:20
`define CFX_LP_POLICY_MASK      26:24
`define CFX_LP_RANDOM_OFFSET    27
`define CFX_LP_SEQCNT_CI        28
`define CFX_LP_RESERVED         31:29
`define CFX_LP_E_D_TOV          47:32
`define CFX_LP_SPARE            63:48
`define CFX_POLICY_MASK_DISCARD_EXCH 0
`define CFX_POLICY_MASK_DISCARD_SEQ  1
`define CFX_POLICY_MASK_PROCESS      2

// ---- Login commands -----------------------------------------------------------
`define CFX_LOGIN_OP_W          2
`define CFX_LOGIN_OP_INSTALL    2'd0
`define CFX_LOGIN_OP_STAGE      2'd1
`define CFX_LOGIN_OP_RELOGIN    2'd2
`define CFX_LOGIN_OP_REMOVE     2'd3
`define CFX_LOGIN_ERR_W         3
`define CFX_LOGIN_ERR_NONE      3'd0
`define CFX_LOGIN_ERR_SLOT      3'd1
`define CFX_LOGIN_ERR_DUPLICATE 3'd2
`define CFX_LOGIN_ERR_FULL      3'd3
`define CFX_LOGIN_ERR_NOT_VALID 3'd4
`define CFX_LOGIN_ERR_NO_STAGED 3'd5

// ---- Drop reasons -------------------------------------------------------------
// Index of the drop counter a frame increments.
`define CFX_DROP_W              4
`define CFX_DROP_NONE           4'd0
`define CFX_DROP_D_ID           4'd1
`define CFX_DROP_OX_ID          4'd2
`define CFX_DROP_NO_LOGIN       4'd3
`define CFX_DROP_RX_ID          4'd4
`define CFX_DROP_NO_EXCHANGE    4'd5
`define CFX_DROP_REFUSED        4'd6
`define CFX_DROP_CRC            4'd7
`define CFX_DROP_OVERSIZE       4'd8
`define CFX_DROP_DUPLICATE      4'd9
`define CFX_DROP_STALE          4'd10
`define CFX_DROP_LIMIT          4'd11
`define CFX_DROP_DISCARD        4'd12
`define CFX_DROP_ABORTING       4'd13
`define CFX_DROP_RING_FULL      4'd14
`define CFX_DROP_OFFSET         4'd15
`define CFX_DROP_COUNT          16

// ---- Receive operation record -------------------------------------------------
// One record per header pass or end pass, passed from RX ingress through the
// login table and the exchange lookup to the sequence tracker.
`define CFX_OP_HEADER           1'b0
`define CFX_OP_END              1'b1
`define CFX_FRAME_NUMBER_W      16
`define CFX_HANDLE_W            11
`define CFX_RXOP_W              268
`define CFX_RXOP_KIND           267
`define CFX_RXOP_CLASS          266:265
`define CFX_RXOP_HANDLE         264:254
`define CFX_RXOP_FRAME          253:238
`define CFX_RXOP_TAG_SET        237:227
`define CFX_RXOP_LOGIN_SET      226:219
`define CFX_RXOP_LENGTH         218:207
`define CFX_RXOP_CRC_GOOD       206
`define CFX_RXOP_OVERSIZE       205
`define CFX_RXOP_FLAGS          204:193
`define CFX_RXOP_HDR            192:1
`define CFX_RXOP_SPARE          0

// Login table result, carried beside the record
`define CFX_LKL_W               18
`define CFX_LKL_DROP            17:14
`define CFX_LKL_HIT             13
`define CFX_LKL_SLOT            12:4
`define CFX_LKL_GEN             3:0

// Exchange lookup result, carried beside the record
`define CFX_XLU_RESULT_W        3
`define CFX_XLU_NONE            3'd0
`define CFX_XLU_HIT             3'd1
`define CFX_XLU_OPEN            3'd2
`define CFX_XLU_REPLACE         3'd3
`define CFX_XLU_BY_RX_ID        3'd4
`define CFX_XLU_W               49
`define CFX_XLU_DROP            48:45
`define CFX_XLU_RESULT          44:42
`define CFX_XLU_ESB             41:30
`define CFX_XLU_OLD_ESB         29:18
`define CFX_XLU_IN_CAM          17
`define CFX_XLU_WAY             16:13
`define CFX_XLU_SET             12:2
`define CFX_XLU_SPARE           1:0

// ---- Placement operation record -----------------------------------------------
// Sequence tracker to placement engine, in frame order.
`define CFX_PL_KIND_W           2
`define CFX_PL_FRAME            2'd0
`define CFX_PL_VERDICT          2'd1
`define CFX_PL_EVENT            2'd2
`define CFX_DEST_W              2
`define CFX_DEST_DROP           2'd0
`define CFX_DEST_DATA           2'd1
`define CFX_DEST_RING           2'd2
`define CFX_MODE_CUT            1'b0
`define CFX_MODE_HOLD           1'b1
`define CFX_PLOP_W              302
`define CFX_PLOP_KIND           301:300
`define CFX_PLOP_HANDLE         299:289
// Frame command, sent at the header pass
`define CFX_PLOP_DEST           288:287
`define CFX_PLOP_MODE           286
`define CFX_PLOP_ESB            285:274
`define CFX_PLOP_OFFSET         273:242
`define CFX_PLOP_BUFD           241:175
`define CFX_PLOP_WRITE_LIMIT    174:162
`define CFX_PLOP_FILL           161:160
`define CFX_PLOP_FRAME          159:144
`define CFX_PLOP_SEQ_ID         143:136
// Verdict, sent at the end pass
`define CFX_PLOP_WRITE          288
`define CFX_PLOP_LENGTH         287:276
`define CFX_PLOP_RING_SLOT      275:263
`define CFX_PLOP_RING_HDR       262:71
`define CFX_PLOP_RING_FLAGS     70:59
`define CFX_PLOP_RING_RX_ID     58:43
`define CFX_PLOP_RING_CLASS     42:41
// Event, released after every earlier data write has its response
`define CFX_PLOP_EVENT          255:0

// Buffer descriptor, as posted by the host and kept in the ESB
`define CFX_BUFD_W              67
`define CFX_BUFD_VALID          66
`define CFX_BUFD_LENGTH         65:34
`define CFX_BUFD_PAGE_SHIFT     33:29
`define CFX_BUFD_FIRST_OFFSET   28:13
`define CFX_BUFD_SCATTER_BASE   12:0

// ---- Completion entries -------------------------------------------------------
// 32 bytes, byte 0 in bits 7:0.
`define CFX_CPL_W               256
`define CFX_CPL_TYPE            7:0
`define CFX_CPL_PHASE           8
`define CFX_CPL_FLAGS           15:9
`define CFX_CPL_REASON          23:16
`define CFX_CPL_RX_ID           47:32
`define CFX_CPL_OX_ID           63:48
`define CFX_CPL_S_ID            87:64
`define CFX_CPL_SEQ_ID          95:88
`define CFX_CPL_SEQ_CNT_FIRST   111:96
`define CFX_CPL_SEQ_CNT_LAST    127:112
`define CFX_CPL_BYTES           159:128
`define CFX_CPL_SLOT            175:160
`define CFX_CPL_LOGIN_SLOT      191:176
`define CFX_CPL_EXTRA           255:192
`define CFX_CPL_HEADER          255:64
`define CFX_CPL_CMD_TAG         223:192
`define CFX_CPL_CMD_OPCODE      231:224

`define CFX_CPL_TYPE_W              8
`define CFX_CPL_NEW_EXCHANGE        8'h01
`define CFX_CPL_SEQ_DELIVERED       8'h02
`define CFX_CPL_SEQ_DISCARDED       8'h03
`define CFX_CPL_LOSS                8'h04
`define CFX_CPL_REFUSED             8'h05
`define CFX_CPL_LIMIT               8'h06
`define CFX_CPL_ABORTED             8'h07
`define CFX_CPL_TERMINATED          8'h08
`define CFX_CPL_TX_DONE             8'h09
`define CFX_CPL_COMMAND_DONE        8'h0A
`define CFX_CPL_COMMAND_ERROR       8'h0B

// Completion flags (bits 15:9)
`define CFX_CPL_FLAG_LOSS           9
`define CFX_CPL_FLAG_LAST_SEQ       10
`define CFX_CPL_FLAG_SEQ_INIT       11
`define CFX_CPL_FLAG_WRITE_ERROR    12
`define CFX_CPL_FLAG_RING           13
`define CFX_CPL_FLAG_EXCH_ENDED     14
`define CFX_CPL_FLAG_SEQ_ID_VALID   15

// Command error reasons (reason byte of a COMMAND_ERROR entry)
`define CFX_CMDERR_OPCODE           8'h01
`define CFX_CMDERR_RX_ID            8'h02
`define CFX_CMDERR_BUSY             8'h03
`define CFX_CMDERR_RANGE            8'h04
`define CFX_CMDERR_READ             8'h05
`define CFX_CMDERR_TERMINATED       8'h06
`define CFX_CMDERR_INITIATIVE       8'h07
`define CFX_CMDERR_STATE            8'h08

// Loss reasons (completion reason byte of a LOSS entry)
`define CFX_LOSS_GAP                8'h01
`define CFX_LOSS_OFFSET             8'h02
`define CFX_LOSS_REJECTED           8'h03
`define CFX_LOSS_TIMEOUT            8'h04
`define CFX_LOSS_RING_FULL          8'h05
`define CFX_LOSS_FIRST_MISSING      8'h06

// Refusal reasons
`define CFX_REFUSE_TABLE_FULL       8'h01
`define CFX_REFUSE_NO_ESB           8'h02
`define CFX_REFUSE_POLICY           8'h03
`define CFX_REFUSE_NO_SEQUENCE      8'h04
`define CFX_REFUSE_RING_FULL        8'h05

// ---- Command ring entries -----------------------------------------------------
// 64 bytes, byte 0 in bits 7:0 of the first beat.
`define CFX_CMD_W                   512
`define CFX_CMD_OPCODE              7:0
`define CFX_CMD_RX_ID               31:16
`define CFX_CMD_TAG                 63:32
`define CFX_CMD_LENGTH              95:64
`define CFX_CMD_PAGE_SHIFT          100:96
`define CFX_CMD_FIRST_OFFSET        127:112
`define CFX_CMD_SCATTER_BASE        140:128
`define CFX_CMD_PAGE_COUNT          159:144
`define CFX_CMD_LIST_ADDR           223:160
`define CFX_CMD_TX_ADDR             223:160
`define CFX_CMD_R_CTL               231:224
`define CFX_CMD_TYPE                239:232
`define CFX_CMD_DF_CTL              247:240
`define CFX_CMD_TX_FLAGS            255:248
`define CFX_CMD_PARAMETER           287:256
`define CFX_CMD_FRAME_HEADER        511:320

`define CFX_CMD_OPCODE_W            8
`define CFX_CMD_POST_BUFFER         8'h01
`define CFX_CMD_SEND_SEQUENCE       8'h02
`define CFX_CMD_SEND_FRAME          8'h03
`define CFX_CMD_ABORT_EXCHANGE      8'h04
`define CFX_CMD_CLOSE_EXCHANGE      8'h05

// Send command flags and limits
`define CFX_TX_FLAG_FIRST_SEQ       0
`define CFX_TX_FLAG_LAST_SEQ        1
`define CFX_TX_FLAG_SEQ_INIT        2
`define CFX_TX_FLAG_RO              3
`define CFX_TX_LENGTH_MAX           24'hFFFFFF

// ---- Transmit sequencer -------------------------------------------------------
`define CFX_TX_SLOTS                16
`define CFX_TX_QUEUE                32

// ---- Unsolicited ring slots ---------------------------------------------------
`define CFX_UNS_SLOT_SHIFT          12
// Slot reference: slot index in bits 11:0, phase of the pass in bit 12
`define CFX_UNS_SLOT_W              13
`define CFX_UNS_SLOT_INDEX          11:0
`define CFX_UNS_SLOT_PHASE          12
`define CFX_UNS_DESC_BYTES          64
`define CFX_UNS_DESC_W              512
`define CFX_UNS_DESC_HEADER         191:0
`define CFX_UNS_DESC_LENGTH         207:192
`define CFX_UNS_DESC_RX_ID          223:208
`define CFX_UNS_DESC_FLAGS          235:224
`define CFX_UNS_DESC_STATUS         239:236
`define CFX_UNS_DESC_CLASS          241:240
`define CFX_UNS_DESC_PHASE          255
`define CFX_UNS_STATUS_GOOD         4'd0
`define CFX_UNS_STATUS_WRITE_ERROR  4'd1

// ---- AXI ----------------------------------------------------------------------
`define CFX_AXI_ID_W                4
`define CFX_AXI_ADDR_W              64
`define CFX_AXI_DATA_W              256
`define CFX_AXI_STRB_W              32
`define CFX_AXI_MAX_BEATS           16
`define CFX_AXI_SIZE_32B            3'd5
`define CFX_AXI_BURST_INCR          2'b01
`define CFX_AXI_RESP_OKAY           2'b00
`define CFX_AXI_ID_DATA             4'd0
`define CFX_AXI_ID_RING             4'd1
`define CFX_AXI_ID_COMPLETION       4'd2
`define CFX_AXI_ID_COMMAND          4'd0
`define CFX_AXI_ID_SCATTER          4'd1
`define CFX_AXI_ID_TRANSMIT         4'd2

// ---- APB register map ---------------------------------------------------------
`define CFX_APB_ADDR_W              12
`define CFX_REG_ID                  12'h000
`define CFX_REG_BUILD               12'h004
`define CFX_REG_CONTROL             12'h008
`define CFX_REG_STATUS              12'h00C
`define CFX_REG_PORT_ID             12'h010
`define CFX_REG_FCP_TYPE            12'h014
`define CFX_REG_TICK_PERIOD         12'h018
`define CFX_REG_IRQ_STATUS          12'h020
`define CFX_REG_IRQ_MASK            12'h024
`define CFX_REG_CMD_BASE_LO         12'h030
`define CFX_REG_CMD_BASE_HI         12'h034
`define CFX_REG_CMD_SIZE            12'h038
`define CFX_REG_CMD_PRODUCER        12'h03C
`define CFX_REG_CMD_CONSUMER        12'h040
`define CFX_REG_CPL_BASE_LO         12'h050
`define CFX_REG_CPL_BASE_HI         12'h054
`define CFX_REG_CPL_SIZE            12'h058
`define CFX_REG_CPL_PRODUCER        12'h05C
`define CFX_REG_CPL_CONSUMER        12'h060
`define CFX_REG_UNS_BASE_LO         12'h070
`define CFX_REG_UNS_BASE_HI         12'h074
`define CFX_REG_UNS_SIZE            12'h078
`define CFX_REG_UNS_PRODUCER        12'h07C
`define CFX_REG_UNS_CONSUMER        12'h080
`define CFX_REG_LOGIN_CMD           12'h090
`define CFX_REG_LOGIN_S_ID          12'h094
`define CFX_REG_LOGIN_PARAM_LO      12'h098
`define CFX_REG_LOGIN_PARAM_HI      12'h09C
`define CFX_REG_LOGIN_STATUS        12'h0A0
`define CFX_REG_TIMER_NOW           12'h0B0
`define CFX_REG_TIMER_CHECKS        12'h0B4
`define CFX_REG_TX_FRAMES           12'h0C0
`define CFX_REG_TX_STATUS           12'h0C4
`define CFX_REG_DROP_BASE           12'h100
`define CFX_REG_RX_FRAMES           12'h140
`define CFX_REG_ID_VALUE            32'h43465832

// Register fields
`define CFX_CONTROL_RX_ENABLE       0
`define CFX_CONTROL_CMD_ENABLE      1
`define CFX_STATUS_INIT_DONE        0
`define CFX_STATUS_IDLE             1
`define CFX_STATUS_LOGIN_BUSY       2
`define CFX_IRQ_COMPLETION          0
`define CFX_IRQ_UNSOLICITED         1
`define CFX_IRQ_LOGIN_DONE          2
`define CFX_IRQ_AXI_ERROR           3
`define CFX_IRQ_W                   4
`define CFX_LOGIN_CMD_OP            1:0
`define CFX_LOGIN_CMD_SLOT          24:16
`define CFX_LOGIN_CMD_GO            31
`define CFX_LOGIN_STATUS_BUSY       0
`define CFX_LOGIN_STATUS_DONE       1
`define CFX_LOGIN_STATUS_ERROR      6:4
`define CFX_TX_STATUS_ACTIVE        4:0
`define CFX_TX_STATUS_WAITING       13:8
`define CFX_TX_STATUS_STARTED       21:16

// ---- Login reclaim -------------------------------------------------------------
// Map entries per row, and the cycles a pass waits before its first row read
`define CFX_MAP_ENTRIES             16
`define CFX_MAP_ENTRY_LOG2          4
`define CFX_RECLAIM_HOLDOFF         8

// ---- Timer wheel --------------------------------------------------------------
`define CFX_TICK_PERIOD_W           24
`define CFX_TIMER_NOW_W             16
`define CFX_WHEEL_SLOTS             64
`define CFX_WHEEL_SLOT_W            6
`define CFX_WHEEL_SEGMENT_W         64
`define CFX_WHEEL_ARM_DEPTH         4
`define CFX_WHEEL_CHECK_DEPTH       2

`endif
