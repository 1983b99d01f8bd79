// ============================================================================
// cfx_tracker_defs.vh : ESB, SSB and pipeline encodings
// ============================================================================
`ifndef CFX_TRACKER_DEFS_VH
`define CFX_TRACKER_DEFS_VH

// ---- Exchange states --------------------------------------------------------
`define CFX_XS_W                3
`define CFX_XS_OPEN             3'd0
`define CFX_XS_ENDED            3'd1
`define CFX_XS_DISCARDING       3'd2
`define CFX_XS_ABORTING         3'd3
`define CFX_XS_TERMINATED       3'd4

// ---- Ended-sequence causes ----------------------------------------------------
`define CFX_END_W               2
`define CFX_END_COMPLETE        2'd0
`define CFX_END_TIMEOUT         2'd1
`define CFX_END_DISCARD         2'd2
`define CFX_END_REFUSED         2'd3

// ---- Exchange status block ----------------------------------------------------
// One row per exchange, bit 0 first. Each of the two sequence slots holds an
// open sequence (its SSB) or the record of the sequence that ended in it.
`define CFX_ESB_VALID           0
`define CFX_ESB_STATE           3:1
`define CFX_ESB_S_ID            27:4
`define CFX_ESB_OX_ID           43:28
`define CFX_ESB_SLOT            52:44
`define CFX_ESB_GEN             56:53
`define CFX_ESB_TAG_SET         67:57
`define CFX_ESB_TAG_WAY         71:68
`define CFX_ESB_TAG_IN_CAM      72
`define CFX_ESB_RX_SIZE         84:73
`define CFX_ESB_OPEN_LIMIT      86:85
`define CFX_ESB_POLICY          88:87
`define CFX_ESB_RANDOM_OFFSET   89
`define CFX_ESB_SEQCNT_CI       90
`define CFX_ESB_E_D_TOV         106:91
`define CFX_ESB_NEXT_SEQ_CNT    122:107
`define CFX_ESB_NEXT_OFFSET     154:123
`define CFX_ESB_SLOT0           192:155
`define CFX_ESB_SLOT1           230:193
`define CFX_ESB_OLDER           231
`define CFX_ESB_RECENT          232
`define CFX_ESB_HELD_VALID      233
`define CFX_ESB_HELD_SEQ_ID     241:234
`define CFX_ESB_HELD_FIRST      257:242
`define CFX_ESB_HELD_LAST       273:258
`define CFX_ESB_HELD_BYTES      305:274
`define CFX_ESB_HELD_RING       306
`define CFX_ESB_HELD_UNS_SLOT   318:307
`define CFX_ESB_HELD_LAST_SEQ   319
`define CFX_ESB_HELD_SEQ_INIT   320
`define CFX_ESB_BUFD            387:321
`define CFX_ESB_REFUSED_VALID   388
`define CFX_ESB_REFUSED_SEQ_ID  396:389
`define CFX_ESB_DELIV_VALID     397
`define CFX_ESB_DELIV_SEQ_ID    405:398
`define CFX_ESB_DELIV_NEXT      421:406
`define CFX_ESB_HIGH_SEQ_CNT    437:422
`define CFX_ESB_CONCURRENT      445:438
`define CFX_ESB_PARK_TIME       461:446
`define CFX_ESB_TX_INITIATIVE   462
`define CFX_ESB_TX_ACTIVE       463
`define CFX_ESB_TX_WAIT         464
`define CFX_ESB_TX_SEQ_ID       472:465
// A sequence that Discard Exchange closed without reading its SSB sets the
// UNREAD bit of its slot, and its ended record keeps the SSB index, so that
// an abort can still read the row for the highest SEQ_CNT.
`define CFX_ESB_UNREAD          474:473
// Accepted buffer bytes, kept as a low span from offset 0 and one island
// above it; the island is empty while its end is zero. A place's ABOVE bit
// marks an open sequence whose first bytes went into the island.
`define CFX_ESB_ABOVE           476:475
`define CFX_ESB_LOW_END         508:477
`define CFX_ESB_ISLE_START      540:509
`define CFX_ESB_ISLE_END        572:541
`define CFX_ESB_RECORD          572:475
`define CFX_ESB_ROW_W           573

// Parked sequence record; shares bits with the held delivery, which exists
// only under Discard Exchange, where nothing is parked
`define CFX_ESB_PARK_EXPECTED   249:234
`define CFX_ESB_PARK_OFFSET     281:250
`define CFX_ESB_PARK_BYTES      293:282
`define CFX_ESB_PARK_UNS_SLOT   305:294
`define CFX_ESB_PARK_RING       306
`define CFX_ESB_PARK_LOSS       307
`define CFX_ESB_PARK_DISCARDING 308
`define CFX_ESB_PARK_OFFSET_UNKNOWN 309
`define CFX_ESB_PARK_FIRST_BACK 310
`define CFX_ESB_PARK_LEADS      311
`define CFX_PARK_BYTES_W        12

// Buffer descriptor fields within the ESB row
`define CFX_ESB_BUFD_VALID      387
`define CFX_ESB_BUFD_LENGTH     386:355

// Sequence slot, within CFX_ESB_SLOT0 or CFX_ESB_SLOT1
`define CFX_SQ_W                38
`define CFX_SQ_OPEN             0
`define CFX_SQ_ENDED            1
`define CFX_SQ_ID               9:2
`define CFX_SQ_SSB              19:10
`define CFX_SQ_NEXT             35:20
`define CFX_SQ_CAUSE            37:36
// An open slot has no next SEQ_CNT, so its wheel slot shares those bits.
`define CFX_SQ_WHEEL            25:20
// An open slot has no cause either; its park bit shares the low cause bit,
// and the high one marks a sequence for which the ESB's next SEQ_CNT counts
// until one of its frames reaches that value. A transmit end that sets the
// value while the sequence is open marks it again in bit 26.
`define CFX_SQ_PARKED           36
`define CFX_SQ_BEHIND           37
`define CFX_SQ_TX_SET           26

// ---- Sequence status block ----------------------------------------------------
`define CFX_SSB_VALID           0
`define CFX_SSB_SEQ_ID          8:1
`define CFX_SSB_ESB             20:9
`define CFX_SSB_RING            21
`define CFX_SSB_EXPECTED        37:22
`define CFX_SSB_OFFSET          69:38
`define CFX_SSB_FIRST           85:70
`define CFX_SSB_BYTES           117:86
`define CFX_SSB_LOSS            118
`define CFX_SSB_DISCARDING      119
`define CFX_SSB_UNS_SLOT        131:120
`define CFX_SSB_TIME            147:132
`define CFX_SSB_OFFSET_UNKNOWN  148
`define CFX_SSB_LEADS           149
`define CFX_SSB_ANCHOR          165:150
// A frame of a marked sequence that reaches the ESB's next SEQ_CNT sets bit
// 166 for the mark of the opening, or bit 167 for the mark of a transmit end.
`define CFX_SSB_REACHED         167:166
// Span of the accepted buffer bytes that the ESB has not taken yet; empty
// while its end is zero
`define CFX_SSB_SPAN_START      199:168
`define CFX_SSB_SPAN_END        231:200
`define CFX_SSB_SPAN            231:168
`define CFX_SSB_ROW_W           232

// ---- Timer wheel ---------------------------------------------------------------
// Arm or disarm request to the wheel; slot widths are in cfx_defs.vh
`define CFX_WREQ_SET            0
`define CFX_WREQ_SSB            10:1
`define CFX_WREQ_SLOT           16:11
`define CFX_WREQ_NOW            32:17
`define CFX_WREQ_W              33
`define CFX_WREQ_COUNT          3

// ---- Pipeline operations ------------------------------------------------------
`define CFX_TOP_W               3
`define CFX_TOP_RX_HEADER       3'd0
`define CFX_TOP_RX_END          3'd1
`define CFX_TOP_HOST            3'd2
`define CFX_TOP_TERMINATE       3'd3
`define CFX_TOP_TIMER           3'd4
`define CFX_TOP_TX_START        3'd5
`define CFX_TOP_TX_END          3'd6

// ---- Operation record of the pipeline stages -------------------------------------
`define CFX_OPR_KIND            2:0
`define CFX_OPR_CLASS           4:3
`define CFX_OPR_FLAGS           16:5
`define CFX_OPR_HDR             208:17
`define CFX_OPR_LOGIN           226:209
`define CFX_OPR_LOOKUP          275:227
`define CFX_OPR_LENGTH          287:276
`define CFX_OPR_CRC_GOOD        288
`define CFX_OPR_OVERSIZE        289
`define CFX_OPR_OPCODE          297:290
`define CFX_OPR_TAG             329:298
`define CFX_OPR_BUFD            396:330
`define CFX_OPR_INDEX_OK        397
`define CFX_OPR_ESB             409:398
`define CFX_OPR_FRAME           425:410
`define CFX_OPR_HANDLE          436:426
`define CFX_OPR_READS_ESB       437
`define CFX_OPR_READS_LOGIN     438
`define CFX_OPR_CLOSE_FIRST     439
`define CFX_OPR_CHECK_SSB       449:440
`define CFX_OPR_CHECK_SLOT      455:450
`define CFX_OPR_SECOND_PASS     456
`define CFX_OPR_STALE_ONLY      457
`define CFX_OPR_W               458

// Transmit start and end requests, carried in the header field of the record
`define CFX_OPR_TX_SLOT         20:17
`define CFX_OPR_TX_FRAME_ONLY   21
`define CFX_OPR_TX_STATUS       29:22
`define CFX_OPR_TX_FLAGS        33:30
`define CFX_OPR_TX_SEQ_ID       41:34
`define CFX_OPR_TX_FIRST        57:42
`define CFX_OPR_TX_LAST         73:58
`define CFX_OPR_TX_BYTES        105:74
`define CFX_OPR_TX_OX_ID        121:106
`define CFX_OPR_TX_D_ID         145:122
`define CFX_OPR_TX_LOGIN        154:146
`define CFX_OPR_TX_RX_ID        170:155

// ---- Monitor --------------------------------------------------------------------
`define CFX_MON_RAM_W           2
`define CFX_MON_ESB             2'd0
`define CFX_MON_SSB             2'd1
`define CFX_MON_LOGIN           2'd2
`define CFX_MON_NO_FRAME        16'hFFFF

// ---- Frame plan ------------------------------------------------------------------
// Decided at the header pass and kept in the held register until the end pass.
`define CFX_PK_W                2
`define CFX_PK_DROP             2'd0
`define CFX_PK_SEQ              2'd1
`define CFX_PK_ABTS             2'd2
`define CFX_PK_FIRMWARE         2'd3

`define CFX_PLAN_KIND           1:0
`define CFX_PLAN_DROP_REASON    5:2
`define CFX_PLAN_REFUSE         6
`define CFX_PLAN_REFUSE_REASON  14:7
`define CFX_PLAN_OPENS          15
`define CFX_PLAN_REPLACE        16
`define CFX_PLAN_OLD_ESB        28:17
`define CFX_PLAN_ESB            40:29
`define CFX_PLAN_SLOT           41
`define CFX_PLAN_NEW_SEQ        42
`define CFX_PLAN_SSB            52:43
`define CFX_PLAN_RESERVED       53
`define CFX_PLAN_LIMIT          54
`define CFX_PLAN_LOSS           55
`define CFX_PLAN_LOSS_REASON    63:56
`define CFX_PLAN_LOSS_FIRST     79:64
`define CFX_PLAN_LOSS_LAST      95:80
`define CFX_PLAN_OFFSET_BAD     96
`define CFX_PLAN_CHARGE         97
`define CFX_PLAN_CHARGE_NONE    98
`define CFX_PLAN_CHARGE_SLOT    99
`define CFX_PLAN_DISCARD_DROP   100
`define CFX_PLAN_RING           101
`define CFX_PLAN_OFFSET         133:102
`define CFX_PLAN_WRITE          134
`define CFX_PLAN_MODE           135
`define CFX_PLAN_WRITE_LIMIT    148:136
`define CFX_PLAN_ABORT          149
`define CFX_PLAN_PRE_LOSS       150
`define CFX_PLAN_PARKED         151
`define CFX_PLAN_PARK           152
`define CFX_PLAN_OWN_LOGIN      153
`define CFX_PLAN_W              154

// ---- Record slots ------------------------------------------------------------------
// Placement records of one operation, sent in slot order, which is the
// order of completion entries of the interface specification (section 11.2).
// The entries of a sequence that the frame ends go ahead of its VERDICT, so
// that the placement engine releases them before the frame's own write
// responses, whose errors belong to the frame's sequence.
`define CFX_REC_CHARGE_LOSS     0
`define CFX_REC_CHARGE_RESULT   1
`define CFX_REC_MAIN            2
`define CFX_REC_NEW_EXCHANGE    3
`define CFX_REC_LIMIT           4
`define CFX_REC_LOSS            5
`define CFX_REC_REJECT_LOSS     6
`define CFX_REC_RESULT          7
`define CFX_REC_HELD            8
`define CFX_REC_DISC_FIRST      9
`define CFX_REC_DISC_SECOND     10
`define CFX_REC_DISC_HELD       11
`define CFX_REC_EXCHANGE        12
`define CFX_REC_COMMAND         13
`define CFX_REC_COUNT           14

`endif
