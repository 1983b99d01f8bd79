/* ============================================================================
 * cfx_regs.h : Coalinga-FC2 registers, rings and encodings
 * ============================================================================
 * Register fields are given as _SHIFT and _MASK (mask in place). Fields of the
 * ring entries, the frame header and the login parameter record are given as
 * _LSB and _WIDTH in bits from bit 0 of byte 0, and those inside one 32-bit
 * little-endian word also as _WORD, _SHIFT and _MASK.
 */
#ifndef CFX_REGS_H
#define CFX_REGS_H

#include <stdint.h>

/* ---- Register offsets --------------------------------------------------- */
#define CFX_APB_ADDR_W              12
#define CFX_REG_ID                  0x000u
#define CFX_REG_BUILD               0x004u
#define CFX_REG_CONTROL             0x008u
#define CFX_REG_STATUS              0x00Cu
#define CFX_REG_PORT_ID             0x010u
#define CFX_REG_FCP_TYPE            0x014u
#define CFX_REG_TICK_PERIOD         0x018u
#define CFX_REG_IRQ_STATUS          0x020u
#define CFX_REG_IRQ_MASK            0x024u
#define CFX_REG_CMD_BASE_LO         0x030u
#define CFX_REG_CMD_BASE_HI         0x034u
#define CFX_REG_CMD_SIZE            0x038u
#define CFX_REG_CMD_PRODUCER        0x03Cu
#define CFX_REG_CMD_CONSUMER        0x040u
#define CFX_REG_CPL_BASE_LO         0x050u
#define CFX_REG_CPL_BASE_HI         0x054u
#define CFX_REG_CPL_SIZE            0x058u
#define CFX_REG_CPL_PRODUCER        0x05Cu
#define CFX_REG_CPL_CONSUMER        0x060u
#define CFX_REG_UNS_BASE_LO         0x070u
#define CFX_REG_UNS_BASE_HI         0x074u
#define CFX_REG_UNS_SIZE            0x078u
#define CFX_REG_UNS_PRODUCER        0x07Cu
#define CFX_REG_UNS_CONSUMER        0x080u
#define CFX_REG_LOGIN_CMD           0x090u
#define CFX_REG_LOGIN_S_ID          0x094u
#define CFX_REG_LOGIN_PARAM_LO      0x098u
#define CFX_REG_LOGIN_PARAM_HI      0x09Cu
#define CFX_REG_LOGIN_STATUS        0x0A0u
#define CFX_REG_TIMER_NOW           0x0B0u
#define CFX_REG_TIMER_CHECKS        0x0B4u
#define CFX_REG_TX_FRAMES           0x0C0u
#define CFX_REG_TX_STATUS           0x0C4u
#define CFX_REG_DROP_BASE           0x100u
#define CFX_REG_DROP_COUNT(reason)  (CFX_REG_DROP_BASE + 4u * (unsigned)(reason))
#define CFX_REG_RX_FRAMES           0x140u

#define CFX_REG_ID_VALUE            0x43465832u

/* ---- Register fields ---------------------------------------------------- */
#define CFX_BUILD_EXCH_LOG2_SHIFT   0
#define CFX_BUILD_EXCH_LOG2_MASK    0x0000000Fu
#define CFX_BUILD_LOGIN_LOG2_SHIFT  4
#define CFX_BUILD_LOGIN_LOG2_MASK   0x000000F0u
#define CFX_BUILD_SEQ_LOG2_SHIFT    8
#define CFX_BUILD_SEQ_LOG2_MASK     0x00000F00u
#define CFX_BUILD_MAX_PAYLOAD_SHIFT 16
#define CFX_BUILD_MAX_PAYLOAD_MASK  0x0FFF0000u

#define CFX_CONTROL_RX_ENABLE_SHIFT  0
#define CFX_CONTROL_RX_ENABLE_MASK   0x00000001u
#define CFX_CONTROL_CMD_ENABLE_SHIFT 1
#define CFX_CONTROL_CMD_ENABLE_MASK  0x00000002u

#define CFX_STATUS_INIT_DONE_SHIFT  0
#define CFX_STATUS_INIT_DONE_MASK   0x00000001u
#define CFX_STATUS_IDLE_SHIFT       1
#define CFX_STATUS_IDLE_MASK        0x00000002u
#define CFX_STATUS_LOGIN_BUSY_SHIFT 2
#define CFX_STATUS_LOGIN_BUSY_MASK  0x00000004u

#define CFX_PORT_ID_MASK            0x00FFFFFFu
#define CFX_FCP_TYPE_MASK           0x000000FFu
#define CFX_TICK_PERIOD_MASK        0x00FFFFFFu
#define CFX_TICK_PERIOD_RESET       320u
#define CFX_TIMER_NOW_MASK          0x0000FFFFu

#define CFX_TX_STATUS_ACTIVE_SHIFT  0
#define CFX_TX_STATUS_ACTIVE_MASK   0x0000001Fu
#define CFX_TX_STATUS_WAITING_SHIFT 8
#define CFX_TX_STATUS_WAITING_MASK  0x00003F00u
#define CFX_TX_STATUS_STARTED_SHIFT 16
#define CFX_TX_STATUS_STARTED_MASK  0x003F0000u

#define CFX_IRQ_W                   4
#define CFX_IRQ_COMPLETION_SHIFT    0
#define CFX_IRQ_COMPLETION_MASK     0x00000001u
#define CFX_IRQ_UNSOLICITED_SHIFT   1
#define CFX_IRQ_UNSOLICITED_MASK    0x00000002u
#define CFX_IRQ_LOGIN_DONE_SHIFT    2
#define CFX_IRQ_LOGIN_DONE_MASK     0x00000004u
#define CFX_IRQ_AXI_ERROR_SHIFT     3
#define CFX_IRQ_AXI_ERROR_MASK      0x00000008u

#define CFX_LOGIN_CMD_OP_SHIFT      0
#define CFX_LOGIN_CMD_OP_MASK       0x00000003u
#define CFX_LOGIN_CMD_SLOT_SHIFT    16
#define CFX_LOGIN_CMD_SLOT_MASK     0x01FF0000u
#define CFX_LOGIN_CMD_GO_SHIFT      31
#define CFX_LOGIN_CMD_GO_MASK       0x80000000u
#define CFX_LOGIN_S_ID_MASK         0x00FFFFFFu

#define CFX_LOGIN_STATUS_BUSY_SHIFT  0
#define CFX_LOGIN_STATUS_BUSY_MASK   0x00000001u
#define CFX_LOGIN_STATUS_DONE_SHIFT  1
#define CFX_LOGIN_STATUS_DONE_MASK   0x00000002u
#define CFX_LOGIN_STATUS_ERROR_SHIFT 4
#define CFX_LOGIN_STATUS_ERROR_MASK  0x00000070u

/* ---- Login commands ----------------------------------------------------- */
#define CFX_LOGIN_OP_W              2
#define CFX_LOGIN_OP_INSTALL        0u
#define CFX_LOGIN_OP_STAGE          1u
#define CFX_LOGIN_OP_RELOGIN        2u
#define CFX_LOGIN_OP_REMOVE         3u

#define CFX_LOGIN_ERR_W             3
#define CFX_LOGIN_ERR_NONE          0u
#define CFX_LOGIN_ERR_SLOT          1u
#define CFX_LOGIN_ERR_DUPLICATE     2u
#define CFX_LOGIN_ERR_FULL          3u
#define CFX_LOGIN_ERR_NOT_VALID     4u
#define CFX_LOGIN_ERR_NO_STAGED     5u

/* ---- Login parameter record (LOGIN_PARAM_HI:LOGIN_PARAM_LO) -------------- */
#define CFX_LOGIN_PARAM_W           64
#define CFX_LP_RX_SIZE_LSB          0
#define CFX_LP_RX_SIZE_WIDTH        12
#define CFX_LP_RX_SIZE_WORD         0
#define CFX_LP_RX_SIZE_SHIFT        0
#define CFX_LP_RX_SIZE_MASK         0x00000FFFu
#define CFX_LP_CONCURRENT_SEQ_LSB   12
#define CFX_LP_CONCURRENT_SEQ_WIDTH 8
#define CFX_LP_CONCURRENT_SEQ_WORD  0
#define CFX_LP_CONCURRENT_SEQ_SHIFT 12
#define CFX_LP_CONCURRENT_SEQ_MASK  0x000FF000u
#define CFX_LP_OPEN_PER_EXCH_LSB    20
#define CFX_LP_OPEN_PER_EXCH_WIDTH  4
#define CFX_LP_OPEN_PER_EXCH_WORD   0
#define CFX_LP_OPEN_PER_EXCH_SHIFT  20
#define CFX_LP_OPEN_PER_EXCH_MASK   0x00F00000u
#define CFX_LP_POLICY_MASK_LSB      24
#define CFX_LP_POLICY_MASK_WIDTH    3
#define CFX_LP_POLICY_MASK_WORD     0
#define CFX_LP_POLICY_MASK_SHIFT    24
#define CFX_LP_POLICY_MASK_MASK     0x07000000u
#define CFX_LP_RANDOM_OFFSET_LSB    27
#define CFX_LP_RANDOM_OFFSET_WIDTH  1
#define CFX_LP_RANDOM_OFFSET_WORD   0
#define CFX_LP_RANDOM_OFFSET_SHIFT  27
#define CFX_LP_RANDOM_OFFSET_MASK   0x08000000u
#define CFX_LP_SEQCNT_CI_LSB        28
#define CFX_LP_SEQCNT_CI_WIDTH      1
#define CFX_LP_SEQCNT_CI_WORD       0
#define CFX_LP_SEQCNT_CI_SHIFT      28
#define CFX_LP_SEQCNT_CI_MASK       0x10000000u
#define CFX_LP_RESERVED_LSB         29
#define CFX_LP_RESERVED_WIDTH       3
#define CFX_LP_RESERVED_WORD        0
#define CFX_LP_RESERVED_SHIFT       29
#define CFX_LP_RESERVED_MASK        0xE0000000u
#define CFX_LP_E_D_TOV_LSB          32
#define CFX_LP_E_D_TOV_WIDTH        16
#define CFX_LP_E_D_TOV_WORD         1
#define CFX_LP_E_D_TOV_SHIFT        0
#define CFX_LP_E_D_TOV_MASK         0x0000FFFFu
#define CFX_LP_SPARE_LSB            48
#define CFX_LP_SPARE_WIDTH          16
#define CFX_LP_SPARE_WORD           1
#define CFX_LP_SPARE_SHIFT          16
#define CFX_LP_SPARE_MASK           0xFFFF0000u

/* ---- Error policy ------------------------------------------------------- */
/* Abort sequence condition of the first frame, and bits of POLICY_MASK */
#define CFX_POLICY_W                2
#define CFX_POLICY_DISCARD_EXCH     0u
#define CFX_POLICY_DISCARD_SEQ      1u
#define CFX_POLICY_PROCESS          2u
#define CFX_POLICY_RESERVED         3u
#define CFX_POLICY_MASK_DISCARD_EXCH_SHIFT 0
#define CFX_POLICY_MASK_DISCARD_EXCH_MASK  0x1u
#define CFX_POLICY_MASK_DISCARD_SEQ_SHIFT  1
#define CFX_POLICY_MASK_DISCARD_SEQ_MASK   0x2u
#define CFX_POLICY_MASK_PROCESS_SHIFT      2
#define CFX_POLICY_MASK_PROCESS_MASK       0x4u

/* ---- Drop counter index by reason ---------------------------------------- */
#define CFX_DROP_W                  4
#define CFX_DROP_COUNT              16
#define CFX_DROP_NONE               0u
#define CFX_DROP_D_ID               1u
#define CFX_DROP_OX_ID              2u
#define CFX_DROP_NO_LOGIN           3u
#define CFX_DROP_RX_ID              4u
#define CFX_DROP_NO_EXCHANGE        5u
#define CFX_DROP_REFUSED            6u
#define CFX_DROP_CRC                7u
#define CFX_DROP_OVERSIZE           8u
#define CFX_DROP_DUPLICATE          9u
#define CFX_DROP_STALE              10u
#define CFX_DROP_LIMIT              11u
#define CFX_DROP_DISCARD            12u
#define CFX_DROP_ABORTING           13u
#define CFX_DROP_RING_FULL          14u
#define CFX_DROP_OFFSET             15u

/* ---- Frame header record -------------------------------------------------- */
/* 24 bytes, header word 0 in the top word (word 5) */
#define CFX_HDR_W                   192
#define CFX_HDR_R_CTL_LSB           184
#define CFX_HDR_R_CTL_WIDTH         8
#define CFX_HDR_R_CTL_WORD          5
#define CFX_HDR_R_CTL_SHIFT         24
#define CFX_HDR_R_CTL_MASK          0xFF000000u
#define CFX_HDR_D_ID_LSB            160
#define CFX_HDR_D_ID_WIDTH          24
#define CFX_HDR_D_ID_WORD           5
#define CFX_HDR_D_ID_SHIFT          0
#define CFX_HDR_D_ID_MASK           0x00FFFFFFu
#define CFX_HDR_CS_CTL_LSB          152
#define CFX_HDR_CS_CTL_WIDTH        8
#define CFX_HDR_CS_CTL_WORD         4
#define CFX_HDR_CS_CTL_SHIFT        24
#define CFX_HDR_CS_CTL_MASK         0xFF000000u
#define CFX_HDR_S_ID_LSB            128
#define CFX_HDR_S_ID_WIDTH          24
#define CFX_HDR_S_ID_WORD           4
#define CFX_HDR_S_ID_SHIFT          0
#define CFX_HDR_S_ID_MASK           0x00FFFFFFu
#define CFX_HDR_TYPE_LSB            120
#define CFX_HDR_TYPE_WIDTH          8
#define CFX_HDR_TYPE_WORD           3
#define CFX_HDR_TYPE_SHIFT          24
#define CFX_HDR_TYPE_MASK           0xFF000000u
#define CFX_HDR_F_CTL_LSB           96
#define CFX_HDR_F_CTL_WIDTH         24
#define CFX_HDR_F_CTL_WORD          3
#define CFX_HDR_F_CTL_SHIFT         0
#define CFX_HDR_F_CTL_MASK          0x00FFFFFFu
#define CFX_HDR_SEQ_ID_LSB          88
#define CFX_HDR_SEQ_ID_WIDTH        8
#define CFX_HDR_SEQ_ID_WORD         2
#define CFX_HDR_SEQ_ID_SHIFT        24
#define CFX_HDR_SEQ_ID_MASK         0xFF000000u
#define CFX_HDR_DF_CTL_LSB          80
#define CFX_HDR_DF_CTL_WIDTH        8
#define CFX_HDR_DF_CTL_WORD         2
#define CFX_HDR_DF_CTL_SHIFT        16
#define CFX_HDR_DF_CTL_MASK         0x00FF0000u
#define CFX_HDR_SEQ_CNT_LSB         64
#define CFX_HDR_SEQ_CNT_WIDTH       16
#define CFX_HDR_SEQ_CNT_WORD        2
#define CFX_HDR_SEQ_CNT_SHIFT       0
#define CFX_HDR_SEQ_CNT_MASK        0x0000FFFFu
#define CFX_HDR_OX_ID_LSB           48
#define CFX_HDR_OX_ID_WIDTH         16
#define CFX_HDR_OX_ID_WORD          1
#define CFX_HDR_OX_ID_SHIFT         16
#define CFX_HDR_OX_ID_MASK          0xFFFF0000u
#define CFX_HDR_RX_ID_LSB           32
#define CFX_HDR_RX_ID_WIDTH         16
#define CFX_HDR_RX_ID_WORD          1
#define CFX_HDR_RX_ID_SHIFT         0
#define CFX_HDR_RX_ID_MASK          0x0000FFFFu
#define CFX_HDR_PARAMETER_LSB       0
#define CFX_HDR_PARAMETER_WIDTH     32
#define CFX_HDR_PARAMETER_WORD      0
#define CFX_HDR_PARAMETER_SHIFT     0
#define CFX_HDR_PARAMETER_MASK      0xFFFFFFFFu

/* ---- R_CTL and TYPE ------------------------------------------------------ */
#define CFX_RCTL_ROUTING_SHIFT      4
#define CFX_RCTL_ROUTING_MASK       0xF0u
#define CFX_RCTL_INFO_SHIFT         0
#define CFX_RCTL_INFO_MASK          0x0Fu
#define CFX_ROUTING_DEVICE_DATA     0x0u
#define CFX_ROUTING_ELS             0x2u
#define CFX_ROUTING_BLS             0x8u
#define CFX_ROUTING_LINK_CTL        0xCu
#define CFX_RCTL_ABTS               0x81u
#define CFX_TYPE_FCP_DEFAULT        0x08u
#define CFX_OX_ID_NONE              0xFFFFu
#define CFX_RX_ID_NONE              0xFFFFu

/* ---- Decoded F_CTL flags (unsolicited descriptor) --------------------------- */
#define CFX_FLAGS_W                 12
#define CFX_FLAG_EXCH_CTX_SHIFT     0
#define CFX_FLAG_EXCH_CTX_MASK      0x001u
#define CFX_FLAG_SEQ_CTX_SHIFT      1
#define CFX_FLAG_SEQ_CTX_MASK       0x002u
#define CFX_FLAG_FIRST_SEQ_SHIFT    2
#define CFX_FLAG_FIRST_SEQ_MASK     0x004u
#define CFX_FLAG_LAST_SEQ_SHIFT     3
#define CFX_FLAG_LAST_SEQ_MASK      0x008u
#define CFX_FLAG_END_SEQ_SHIFT      4
#define CFX_FLAG_END_SEQ_MASK       0x010u
#define CFX_FLAG_SEQ_INIT_SHIFT     5
#define CFX_FLAG_SEQ_INIT_MASK      0x020u
#define CFX_FLAG_REL_OFF_SHIFT      6
#define CFX_FLAG_REL_OFF_MASK       0x040u
#define CFX_FLAG_ABORT_COND_SHIFT   7
#define CFX_FLAG_ABORT_COND_MASK    0x180u
#define CFX_FLAG_FILL_SHIFT         9
#define CFX_FLAG_FILL_MASK          0x600u
#define CFX_FLAG_SOF_INIT_SHIFT     11
#define CFX_FLAG_SOF_INIT_MASK      0x800u

/* ---- Frame classes -------------------------------------------------------- */
#define CFX_CLASS_W                 2
#define CFX_CLASS_CONTEXT           0u
#define CFX_CLASS_ABTS              1u
#define CFX_CLASS_FIRMWARE          2u

/* ---- Command ring ------------------------------------------------------- */
#define CFX_CMD_W                   512
#define CFX_CMD_ENTRY_BYTES         (CFX_CMD_W / 8)
#define CFX_CMD_BASE_ALIGN          CFX_CMD_ENTRY_BYTES
#define CFX_CMD_SIZE_MIN            1
#define CFX_CMD_SIZE_MAX            12

#define CFX_CMD_OPCODE_LSB          0
#define CFX_CMD_OPCODE_WIDTH        8
#define CFX_CMD_OPCODE_WORD         0
#define CFX_CMD_OPCODE_SHIFT        0
#define CFX_CMD_OPCODE_MASK         0x000000FFu
#define CFX_CMD_RX_ID_LSB           16
#define CFX_CMD_RX_ID_WIDTH         16
#define CFX_CMD_RX_ID_WORD          0
#define CFX_CMD_RX_ID_SHIFT         16
#define CFX_CMD_RX_ID_MASK          0xFFFF0000u
#define CFX_CMD_TAG_LSB             32
#define CFX_CMD_TAG_WIDTH           32
#define CFX_CMD_TAG_WORD            1
#define CFX_CMD_TAG_SHIFT           0
#define CFX_CMD_TAG_MASK            0xFFFFFFFFu
#define CFX_CMD_LENGTH_LSB          64
#define CFX_CMD_LENGTH_WIDTH        32
#define CFX_CMD_LENGTH_WORD         2
#define CFX_CMD_LENGTH_SHIFT        0
#define CFX_CMD_LENGTH_MASK         0xFFFFFFFFu
#define CFX_CMD_PAGE_SHIFT_LSB      96
#define CFX_CMD_PAGE_SHIFT_WIDTH    5
#define CFX_CMD_PAGE_SHIFT_WORD     3
#define CFX_CMD_PAGE_SHIFT_SHIFT    0
#define CFX_CMD_PAGE_SHIFT_MASK     0x0000001Fu
#define CFX_CMD_FIRST_OFFSET_LSB    112
#define CFX_CMD_FIRST_OFFSET_WIDTH  16
#define CFX_CMD_FIRST_OFFSET_WORD   3
#define CFX_CMD_FIRST_OFFSET_SHIFT  16
#define CFX_CMD_FIRST_OFFSET_MASK   0xFFFF0000u
#define CFX_CMD_SCATTER_BASE_LSB    128
#define CFX_CMD_SCATTER_BASE_WIDTH  13
#define CFX_CMD_SCATTER_BASE_WORD   4
#define CFX_CMD_SCATTER_BASE_SHIFT  0
#define CFX_CMD_SCATTER_BASE_MASK   0x00001FFFu
#define CFX_CMD_PAGE_COUNT_LSB      144
#define CFX_CMD_PAGE_COUNT_WIDTH    16
#define CFX_CMD_PAGE_COUNT_WORD     4
#define CFX_CMD_PAGE_COUNT_SHIFT    16
#define CFX_CMD_PAGE_COUNT_MASK     0xFFFF0000u
#define CFX_CMD_LIST_ADDR_LSB       160
#define CFX_CMD_LIST_ADDR_WIDTH     64

/* Transmit commands */
#define CFX_CMD_TX_ADDR_LSB         160
#define CFX_CMD_TX_ADDR_WIDTH       64
#define CFX_CMD_R_CTL_LSB           224
#define CFX_CMD_R_CTL_WIDTH         8
#define CFX_CMD_R_CTL_WORD          7
#define CFX_CMD_R_CTL_SHIFT         0
#define CFX_CMD_R_CTL_MASK          0x000000FFu
#define CFX_CMD_TYPE_LSB            232
#define CFX_CMD_TYPE_WIDTH          8
#define CFX_CMD_TYPE_WORD           7
#define CFX_CMD_TYPE_SHIFT          8
#define CFX_CMD_TYPE_MASK           0x0000FF00u
#define CFX_CMD_DF_CTL_LSB          240
#define CFX_CMD_DF_CTL_WIDTH        8
#define CFX_CMD_DF_CTL_WORD         7
#define CFX_CMD_DF_CTL_SHIFT        16
#define CFX_CMD_DF_CTL_MASK         0x00FF0000u
#define CFX_CMD_TX_FLAGS_LSB        248
#define CFX_CMD_TX_FLAGS_WIDTH      8
#define CFX_CMD_TX_FLAGS_WORD       7
#define CFX_CMD_TX_FLAGS_SHIFT      24
#define CFX_CMD_TX_FLAGS_MASK       0xFF000000u
#define CFX_CMD_PARAMETER_LSB       256
#define CFX_CMD_PARAMETER_WIDTH     32
#define CFX_CMD_PARAMETER_WORD      8
#define CFX_CMD_PARAMETER_SHIFT     0
#define CFX_CMD_PARAMETER_MASK      0xFFFFFFFFu
#define CFX_CMD_FRAME_HEADER_LSB    320
#define CFX_CMD_FRAME_HEADER_WIDTH  192

/* Flags of SEND_SEQUENCE, bit numbers within CFX_CMD_TX_FLAGS */
#define CFX_TX_FLAG_FIRST_SEQ       0
#define CFX_TX_FLAG_LAST_SEQ        1
#define CFX_TX_FLAG_SEQ_INIT        2
#define CFX_TX_FLAG_RO              3
#define CFX_TX_LENGTH_MAX           0xFFFFFFu

#define CFX_CMD_OPCODE_W            8
#define CFX_CMD_POST_BUFFER         0x01u
#define CFX_CMD_SEND_SEQUENCE       0x02u
#define CFX_CMD_SEND_FRAME          0x03u
#define CFX_CMD_ABORT_EXCHANGE      0x04u
#define CFX_CMD_CLOSE_EXCHANGE      0x05u

/* Scatter table and page sizes of a posted buffer */
#define CFX_SCATTER_ENTRIES         8192
#define CFX_PAGE_SHIFT_MIN          12
#define CFX_PAGE_SHIFT_MAX          16

/* ---- Completion ring ---------------------------------------------------- */
#define CFX_CPL_W                   256
#define CFX_CPL_ENTRY_BYTES         (CFX_CPL_W / 8)
#define CFX_CPL_BASE_ALIGN          CFX_CPL_ENTRY_BYTES
#define CFX_CPL_SIZE_MIN            1
#define CFX_CPL_SIZE_MAX            15

#define CFX_CPL_TYPE_LSB            0
#define CFX_CPL_TYPE_WIDTH          8
#define CFX_CPL_TYPE_WORD           0
#define CFX_CPL_TYPE_SHIFT          0
#define CFX_CPL_TYPE_MASK           0x000000FFu
#define CFX_CPL_PHASE_LSB           8
#define CFX_CPL_PHASE_WIDTH         1
#define CFX_CPL_PHASE_WORD          0
#define CFX_CPL_PHASE_SHIFT         8
#define CFX_CPL_PHASE_MASK          0x00000100u
#define CFX_CPL_FLAGS_LSB           9
#define CFX_CPL_FLAGS_WIDTH         7
#define CFX_CPL_FLAGS_WORD          0
#define CFX_CPL_FLAGS_SHIFT         9
#define CFX_CPL_FLAGS_MASK          0x0000FE00u
#define CFX_CPL_REASON_LSB          16
#define CFX_CPL_REASON_WIDTH        8
#define CFX_CPL_REASON_WORD         0
#define CFX_CPL_REASON_SHIFT        16
#define CFX_CPL_REASON_MASK         0x00FF0000u
#define CFX_CPL_RX_ID_LSB           32
#define CFX_CPL_RX_ID_WIDTH         16
#define CFX_CPL_RX_ID_WORD          1
#define CFX_CPL_RX_ID_SHIFT         0
#define CFX_CPL_RX_ID_MASK          0x0000FFFFu
#define CFX_CPL_OX_ID_LSB           48
#define CFX_CPL_OX_ID_WIDTH         16
#define CFX_CPL_OX_ID_WORD          1
#define CFX_CPL_OX_ID_SHIFT         16
#define CFX_CPL_OX_ID_MASK          0xFFFF0000u
#define CFX_CPL_S_ID_LSB            64
#define CFX_CPL_S_ID_WIDTH          24
#define CFX_CPL_S_ID_WORD           2
#define CFX_CPL_S_ID_SHIFT          0
#define CFX_CPL_S_ID_MASK           0x00FFFFFFu
#define CFX_CPL_SEQ_ID_LSB          88
#define CFX_CPL_SEQ_ID_WIDTH        8
#define CFX_CPL_SEQ_ID_WORD         2
#define CFX_CPL_SEQ_ID_SHIFT        24
#define CFX_CPL_SEQ_ID_MASK         0xFF000000u
#define CFX_CPL_SEQ_CNT_FIRST_LSB   96
#define CFX_CPL_SEQ_CNT_FIRST_WIDTH 16
#define CFX_CPL_SEQ_CNT_FIRST_WORD  3
#define CFX_CPL_SEQ_CNT_FIRST_SHIFT 0
#define CFX_CPL_SEQ_CNT_FIRST_MASK  0x0000FFFFu
#define CFX_CPL_SEQ_CNT_LAST_LSB    112
#define CFX_CPL_SEQ_CNT_LAST_WIDTH  16
#define CFX_CPL_SEQ_CNT_LAST_WORD   3
#define CFX_CPL_SEQ_CNT_LAST_SHIFT  16
#define CFX_CPL_SEQ_CNT_LAST_MASK   0xFFFF0000u
#define CFX_CPL_BYTES_LSB           128
#define CFX_CPL_BYTES_WIDTH         32
#define CFX_CPL_BYTES_WORD          4
#define CFX_CPL_BYTES_SHIFT         0
#define CFX_CPL_BYTES_MASK          0xFFFFFFFFu
#define CFX_CPL_SLOT_LSB            160
#define CFX_CPL_SLOT_WIDTH          16
#define CFX_CPL_SLOT_WORD           5
#define CFX_CPL_SLOT_SHIFT          0
#define CFX_CPL_SLOT_MASK           0x0000FFFFu
#define CFX_CPL_LOGIN_SLOT_LSB      176
#define CFX_CPL_LOGIN_SLOT_WIDTH    16
#define CFX_CPL_LOGIN_SLOT_WORD     5
#define CFX_CPL_LOGIN_SLOT_SHIFT    16
#define CFX_CPL_LOGIN_SLOT_MASK     0xFFFF0000u
#define CFX_CPL_EXTRA_LSB           192
#define CFX_CPL_EXTRA_WIDTH         64
#define CFX_CPL_HEADER_LSB          64
#define CFX_CPL_HEADER_WIDTH        192
#define CFX_CPL_CMD_TAG_LSB         192
#define CFX_CPL_CMD_TAG_WIDTH       32
#define CFX_CPL_CMD_TAG_WORD        6
#define CFX_CPL_CMD_TAG_SHIFT       0
#define CFX_CPL_CMD_TAG_MASK        0xFFFFFFFFu
#define CFX_CPL_CMD_OPCODE_LSB      224
#define CFX_CPL_CMD_OPCODE_WIDTH    8
#define CFX_CPL_CMD_OPCODE_WORD     7
#define CFX_CPL_CMD_OPCODE_SHIFT    0
#define CFX_CPL_CMD_OPCODE_MASK     0x000000FFu

/* Flags, bits of word 0 */
#define CFX_CPL_FLAG_LOSS_LSB          9
#define CFX_CPL_FLAG_LOSS_WIDTH        1
#define CFX_CPL_FLAG_LOSS_WORD         0
#define CFX_CPL_FLAG_LOSS_SHIFT        9
#define CFX_CPL_FLAG_LOSS_MASK         0x00000200u
#define CFX_CPL_FLAG_LAST_SEQ_LSB      10
#define CFX_CPL_FLAG_LAST_SEQ_WIDTH    1
#define CFX_CPL_FLAG_LAST_SEQ_WORD     0
#define CFX_CPL_FLAG_LAST_SEQ_SHIFT    10
#define CFX_CPL_FLAG_LAST_SEQ_MASK     0x00000400u
#define CFX_CPL_FLAG_SEQ_INIT_LSB      11
#define CFX_CPL_FLAG_SEQ_INIT_WIDTH    1
#define CFX_CPL_FLAG_SEQ_INIT_WORD     0
#define CFX_CPL_FLAG_SEQ_INIT_SHIFT    11
#define CFX_CPL_FLAG_SEQ_INIT_MASK     0x00000800u
#define CFX_CPL_FLAG_WRITE_ERROR_LSB   12
#define CFX_CPL_FLAG_WRITE_ERROR_WIDTH 1
#define CFX_CPL_FLAG_WRITE_ERROR_WORD  0
#define CFX_CPL_FLAG_WRITE_ERROR_SHIFT 12
#define CFX_CPL_FLAG_WRITE_ERROR_MASK  0x00001000u
#define CFX_CPL_FLAG_RING_LSB          13
#define CFX_CPL_FLAG_RING_WIDTH        1
#define CFX_CPL_FLAG_RING_WORD         0
#define CFX_CPL_FLAG_RING_SHIFT        13
#define CFX_CPL_FLAG_RING_MASK         0x00002000u
#define CFX_CPL_FLAG_EXCH_ENDED_LSB    14
#define CFX_CPL_FLAG_EXCH_ENDED_WIDTH  1
#define CFX_CPL_FLAG_EXCH_ENDED_WORD   0
#define CFX_CPL_FLAG_EXCH_ENDED_SHIFT  14
#define CFX_CPL_FLAG_EXCH_ENDED_MASK   0x00004000u
#define CFX_CPL_FLAG_SEQ_ID_VALID_LSB   15
#define CFX_CPL_FLAG_SEQ_ID_VALID_WIDTH 1
#define CFX_CPL_FLAG_SEQ_ID_VALID_WORD  0
#define CFX_CPL_FLAG_SEQ_ID_VALID_SHIFT 15
#define CFX_CPL_FLAG_SEQ_ID_VALID_MASK  0x00008000u

/* Entry types */
#define CFX_CPL_TYPE_W              8
#define CFX_CPL_NEW_EXCHANGE        0x01u
#define CFX_CPL_SEQ_DELIVERED       0x02u
#define CFX_CPL_SEQ_DISCARDED       0x03u
#define CFX_CPL_LOSS                0x04u
#define CFX_CPL_REFUSED             0x05u
#define CFX_CPL_LIMIT               0x06u
#define CFX_CPL_ABORTED             0x07u
#define CFX_CPL_TERMINATED          0x08u
#define CFX_CPL_TX_DONE             0x09u
#define CFX_CPL_COMMAND_DONE        0x0Au
#define CFX_CPL_COMMAND_ERROR       0x0Bu

/* Reasons of COMMAND_ERROR entries */
#define CFX_CMDERR_OPCODE           0x01u
#define CFX_CMDERR_RX_ID            0x02u
#define CFX_CMDERR_BUSY             0x03u
#define CFX_CMDERR_RANGE            0x04u
#define CFX_CMDERR_READ             0x05u
#define CFX_CMDERR_TERMINATED       0x06u
#define CFX_CMDERR_INITIATIVE       0x07u
#define CFX_CMDERR_STATE            0x08u

/* Reasons of LOSS entries */
#define CFX_LOSS_GAP                0x01u
#define CFX_LOSS_OFFSET             0x02u
#define CFX_LOSS_REJECTED           0x03u
#define CFX_LOSS_TIMEOUT            0x04u
#define CFX_LOSS_RING_FULL          0x05u
#define CFX_LOSS_FIRST_MISSING      0x06u

/* Reasons of REFUSED entries */
#define CFX_REFUSE_TABLE_FULL       0x01u
#define CFX_REFUSE_NO_ESB           0x02u
#define CFX_REFUSE_POLICY           0x03u
#define CFX_REFUSE_NO_SEQUENCE      0x04u
#define CFX_REFUSE_RING_FULL        0x05u

/* ---- Unsolicited ring --------------------------------------------------- */
#define CFX_UNS_SLOT_SHIFT          12
#define CFX_UNS_SLOT_BYTES          (1u << CFX_UNS_SLOT_SHIFT)
#define CFX_UNS_BASE_ALIGN          CFX_UNS_SLOT_BYTES
#define CFX_UNS_SIZE_MIN            1
#define CFX_UNS_SIZE_MAX            12
#define CFX_UNS_DESC_BYTES          64
#define CFX_UNS_DESC_W              512
#define CFX_UNS_PAYLOAD_OFFSET      CFX_UNS_DESC_BYTES

#define CFX_UNS_DESC_HEADER_LSB     0
#define CFX_UNS_DESC_HEADER_WIDTH   192
#define CFX_UNS_DESC_LENGTH_LSB     192
#define CFX_UNS_DESC_LENGTH_WIDTH   16
#define CFX_UNS_DESC_LENGTH_WORD    6
#define CFX_UNS_DESC_LENGTH_SHIFT   0
#define CFX_UNS_DESC_LENGTH_MASK    0x0000FFFFu
#define CFX_UNS_DESC_RX_ID_LSB      208
#define CFX_UNS_DESC_RX_ID_WIDTH    16
#define CFX_UNS_DESC_RX_ID_WORD     6
#define CFX_UNS_DESC_RX_ID_SHIFT    16
#define CFX_UNS_DESC_RX_ID_MASK     0xFFFF0000u
#define CFX_UNS_DESC_FLAGS_LSB      224
#define CFX_UNS_DESC_FLAGS_WIDTH    12
#define CFX_UNS_DESC_FLAGS_WORD     7
#define CFX_UNS_DESC_FLAGS_SHIFT    0
#define CFX_UNS_DESC_FLAGS_MASK     0x00000FFFu
#define CFX_UNS_DESC_STATUS_LSB     236
#define CFX_UNS_DESC_STATUS_WIDTH   4
#define CFX_UNS_DESC_STATUS_WORD    7
#define CFX_UNS_DESC_STATUS_SHIFT   12
#define CFX_UNS_DESC_STATUS_MASK    0x0000F000u
#define CFX_UNS_DESC_CLASS_LSB      240
#define CFX_UNS_DESC_CLASS_WIDTH    2
#define CFX_UNS_DESC_CLASS_WORD     7
#define CFX_UNS_DESC_CLASS_SHIFT    16
#define CFX_UNS_DESC_CLASS_MASK     0x00030000u
#define CFX_UNS_DESC_PHASE_LSB      255
#define CFX_UNS_DESC_PHASE_WIDTH    1
#define CFX_UNS_DESC_PHASE_WORD     7
#define CFX_UNS_DESC_PHASE_SHIFT    31
#define CFX_UNS_DESC_PHASE_MASK     0x80000000u

#define CFX_UNS_STATUS_GOOD         0u
#define CFX_UNS_STATUS_WRITE_ERROR  1u

/* ---- Field access ----------------------------------------------------------- */
/* Reads a field of at most 32 bits from an entry held as 32-bit words. */
static inline uint32_t cfx_field_get(const volatile uint32_t *words, unsigned lsb, unsigned width)
{
    unsigned word = lsb / 32u;
    unsigned shift = lsb % 32u;
    uint64_t pair = words[word];

    if (shift + width > 32u) {
        pair |= (uint64_t)words[word + 1u] << 32;
    }
    return (uint32_t)((pair >> shift) & ((width >= 32u) ? 0xFFFFFFFFull : ((1ull << width) - 1u)));
}

#define CFX_FIELD_GET(words, field) cfx_field_get((words), field##_LSB, field##_WIDTH)

#endif /* CFX_REGS_H */
