// Bellwort-AUE shared definitions

`ifndef BW_DEFS_VH
`define BW_DEFS_VH

// Field widths
`define BW_INSTR_W 7
`define BW_SESSION_W 4
`define BW_SEQ_W 32
`define BW_COID_W 64
`define BW_PRICE_W 64
`define BW_QTY_W 32
`define BW_SUM_W 48
`define BW_TIME_W 64
`define BW_TICK_W 11
`define BW_HANDLE_W 15
`define BW_REASON_W 8
`define BW_CHANNEL_W 5
`define BW_KIND_W 3
`define BW_PLACE_W 2
`define BW_PHASE_W 3
`define BW_OPCODE_W 4
`define BW_CRC_W 32
`define BW_OID_LOC_W 17
`define BW_LVL_LOC_W 16
`define BW_CLASS_W 2
`define BW_AUCTION_KIND_W 2

// Band geometry
`define BW_BAND_TICKS 2048
`define BW_REF_INDEX 11'd1024
`define BW_BAND_ROWS 32
`define BW_ROW_W 5
`define BW_WORD_BITS 64

// Tick conversion
`define BW_TICK_SHIFT 40
`define BW_OFFSET_W 40
`define BW_TICK_RECIP_W 41
`define BW_TICK_SIZE_W 32
`define BW_LOT_SHIFT 32
`define BW_LOT_RECIP_W 33
`define BW_GTICK_W 42
`define BW_TIERS 4

// Ingress record, byte offsets inside the 64-byte frame
`define BW_REC_BYTES 64
`define BW_REC_BEATS 8
`define BW_REC_KIND 7:0
`define BW_REC_SESSION 15:8
`define BW_REC_SIDE 23:16
`define BW_REC_OTYPE 31:24
`define BW_REC_INSTR 47:32
`define BW_REC_RSVD0 63:48
`define BW_REC_CLASS 55:48
`define BW_REC_RSVD7 63:56
`define BW_REC_SEQ 95:64
`define BW_REC_RSVD1 127:96
`define BW_REC_COID 191:128
`define BW_REC_PRICE 255:192
`define BW_REC_QTY 287:256
`define BW_REC_DISP 319:288
`define BW_REC_RSVD2 479:320
`define BW_REC_CRC 511:480

// Record kinds
`define BW_KIND_NONE 3'd0
`define BW_KIND_ADD 3'd1
`define BW_KIND_CANCEL 3'd2
`define BW_KIND_MODIFY 3'd3
`define BW_KIND_RESYNC 3'd4

// Sides, order types and places
`define BW_SIDE_BUY 1'b0
`define BW_SIDE_SELL 1'b1
`define BW_OTYPE_LIMIT 1'b0
`define BW_OTYPE_MARKET 1'b1
`define BW_PLACE_IN_BAND 2'd0
`define BW_PLACE_THROUGH 2'd1
`define BW_PLACE_OUTSIDE 2'd2
`define BW_PLACE_MARKET 2'd3

// Order classes
`define BW_CLASS_REGULAR 2'd0
`define BW_CLASS_CO 2'd1
`define BW_CLASS_IO 2'd2

// Auction kinds
`define BW_AUCTION_OPENING 2'd0
`define BW_AUCTION_CLOSING 2'd1
`define BW_AUCTION_VOLATILITY 2'd2

// Reject reasons. Checks run in code order, except that the class codes 23 to 25
// run after HOLD_FULL and before MODIFY_CHANGE.
`define BW_RSN_NONE 8'd0
`define BW_RSN_MAC_ERROR 8'd1
`define BW_RSN_FRAME_LENGTH 8'd2
`define BW_RSN_CRC 8'd3
`define BW_RSN_SESSION_RANGE 8'd4
`define BW_RSN_KIND 8'd5
`define BW_RSN_QUARANTINED 8'd6
`define BW_RSN_SEQ_GAP 8'd7
`define BW_RSN_SEQ_REPLAY 8'd8
`define BW_RSN_FIELD 8'd9
`define BW_RSN_INSTR_RANGE 8'd10
`define BW_RSN_QUANTITY 8'd11
`define BW_RSN_PRICE_RANGE 8'd12
`define BW_RSN_OFF_TICK 8'd13
`define BW_RSN_LOT_SIZE 8'd14
`define BW_RSN_INSTR_STATE 8'd15
`define BW_RSN_HOLD_FULL 8'd16
`define BW_RSN_MODIFY_CHANGE 8'd17
`define BW_RSN_DUPLICATE_ID 8'd18
`define BW_RSN_UNKNOWN_ID 8'd19
`define BW_RSN_STORE_FULL 8'd20
`define BW_RSN_ID_TABLE_FULL 8'd21
`define BW_RSN_LEVEL_TABLE_FULL 8'd22
`define BW_RSN_CO_AUCTION 8'd23
`define BW_RSN_IO_AUCTION 8'd24
`define BW_RSN_IO_PLACE 8'd25
`define BW_RSN_COUNT 26

// Egress channels
`define BW_CHANNELS 18
`define BW_CHAN_MARKET_DATA 5'd16
`define BW_CHAN_RESIDUAL 5'd17

// Egress message types
`define BW_MSG_ACK 8'd1
`define BW_MSG_REJECT 8'd2
`define BW_MSG_EXEC 8'd3
`define BW_MSG_AUCTION 8'd4
`define BW_MSG_EXTENSION 8'd5
`define BW_MSG_STATE 8'd6
`define BW_MSG_PURGE 8'd7
`define BW_MSG_RESIDUAL 8'd8
`define BW_MSG_INDICATIVE 8'd9

// Egress message image, byte b at bits 8b+7:8b
`define BW_MSG_W 256
`define BW_MSG_TYPE 7:0
`define BW_MSG_CHANNEL 15:8
`define BW_MSG_CODE 23:16
`define BW_MSG_SIDE 31:24
`define BW_MSG_INSTR 47:32
`define BW_MSG_RSVD 63:48
`define BW_MSG_CHAN_SEQ 95:64
`define BW_MSG_WORD 127:96
`define BW_MSG_COID 191:128
`define BW_MSG_TAIL 255:192
`define BW_MSG_TAIL_LO 223:192
`define BW_MSG_TAIL_HI 255:224

// Auction result flags
`define BW_AUC_NO_CROSS 0
`define BW_AUC_REF_PRICE 1
`define BW_AUC_NO_TRADE 2
`define BW_AUC_BEYOND 3

// Extension notice code bits
`define BW_EXT_HIGH 0
`define BW_EXT_BEYOND 1

// Indicative flags
`define BW_IND_NO_CROSS 0
`define BW_IND_REF_PRICE 1
`define BW_IND_SELL 2
`define BW_IND_BEYOND 3
`define BW_IND_FLAGS_W 4
`define BW_IND_SYNC 7

// State message auction kind, byte 24
`define BW_MSG_STATE_KIND 199:192

// Purge cancel codes
`define BW_PURGE_CODE_CLOSE 8'd0
`define BW_PURGE_CODE_EXPIRE 8'd1

// Residual order message
`define BW_RES_CODE_ORDER 8'd0
`define BW_RES_CODE_DISPLAY 8'd1
`define BW_RES_ICEBERG 2
`define BW_MSG_RES_SESSION 55:48

// Acknowledgement of a modify that kept its place
`define BW_MSG_KEPT 224

// Book version and indicative message fields
`define BW_VERSION_W 32
`define BW_BOOK_VER_W 32
`define BW_MSG_VERSION_W 16
`define BW_EPOCH_W 8
`define BW_MSG_IND_VERSION 63:48
`define BW_MSG_IND_IMB_LO 127:96
`define BW_MSG_IND_VOLUME 175:128
`define BW_MSG_IND_IMB_HI 191:176

// Random end
`define BW_LFSR_W 32
`define BW_LFSR_MASK 32'h80200003
`define BW_LFSR_RESET 32'h00000001
`define BW_WINDOW_W 40
`define BW_INTERVAL_W 32

// Instrument phases
`define BW_PHASE_CLOSED 3'd0
`define BW_PHASE_CALL 3'd1
`define BW_PHASE_UNCROSS 3'd2
`define BW_PHASE_EXTENSION 3'd3
`define BW_PHASE_HANDED_OFF 3'd4
`define BW_PHASE_CLOSING 3'd5

// Commands
`define BW_CMD_W 2
`define BW_CMD_NONE 2'd0
`define BW_CMD_CONFIGURE 2'd1
`define BW_CMD_OPEN 2'd2
`define BW_CMD_CLOSE 2'd3

// Command results
`define BW_CMDRES_OK 2'd0
`define BW_CMDRES_BAD_STATE 2'd1
`define BW_CMDRES_BAD_CONFIG 2'd2
`define BW_CMDRES_BUSY 2'd3

// Engine op codes
`define BW_OP_NOP 4'd0
`define BW_OP_ADD 4'd1
`define BW_OP_CANCEL 4'd2
`define BW_OP_MODIFY 4'd3
`define BW_OP_REJECT 4'd4
`define BW_OP_ACK 4'd5
`define BW_OP_UNCROSS 4'd6
`define BW_OP_FENCE 4'd7
`define BW_OP_AUCTION 4'd8
`define BW_OP_FILL 4'd9
`define BW_OP_PURGE 4'd10
`define BW_OP_EXPORT 4'd11
`define BW_OP_DONE 4'd12
`define BW_OP_EXTENSION 4'd13
`define BW_OP_STATE 4'd14
`define BW_OP_INDICATIVE 4'd15

// Engine op bus
`define BW_OP_W 452
`define BW_OP_CODE 3:0
`define BW_OP_INSTR 10:4
`define BW_OP_SESSION 14:11
`define BW_OP_SIDE 15
`define BW_OP_OTYPE 16
`define BW_OP_PLACE 18:17
`define BW_OP_TICK 29:19
`define BW_OP_SEQ 61:30
`define BW_OP_COID 125:62
`define BW_OP_PRICE 189:126
`define BW_OP_QTY 221:190
`define BW_OP_DISP 253:222
`define BW_OP_REASON 261:254
`define BW_OP_CHANNEL 266:262
`define BW_OP_KIND 269:267
`define BW_OP_HANDLE 284:270
`define BW_OP_FILL_QTY 316:285
`define BW_OP_VOLUME 364:317
`define BW_OP_AUX 428:365
`define BW_OP_FLAGS 436:429
`define BW_OP_PHASE 439:437
`define BW_OP_EPOCH 447:440
`define BW_OP_CLASS 449:448
`define BW_OP_AUCTION_KIND 451:450

// Auxiliary word of an uncross token and an extension op
`define BW_AUX_COLLAR_LO 10:0
`define BW_AUX_COLLAR_HI 21:11
`define BW_AUX_EXT_COUNT 29:22
`define BW_AUX_EXT_MAX 37:30
`define BW_AUX_EXT_STEP 48:38
`define BW_AUX_BREACH_HIGH 49
`define BW_AUX_CAND_TICK 60:50
`define BW_AUX_BEYOND 61

// Flags of an export op: the first of an iceberg's two messages frees nothing
`define BW_EXPORT_FIRST 0

// An export op of a CO or IO order sends one expiry and frees the order
`define BW_EXPORT_EXPIRE 1

// Flag of a fill, purge or export op: the level of the other class at the order's
// instrument, side and tick is live when the op commits
`define BW_WALK_SIBLING 2

// Auxiliary word of a fill, purge or export op: the order's level as the walker found
// it, read ahead by the engine when the level holds more than one order
`define BW_AUX_LEVEL_LOC 15:0
`define BW_AUX_LEVEL_TICK 26:16
`define BW_AUX_LEVEL_IO 27
`define BW_AUX_LEVEL_AHEAD 28

// Auxiliary word of an indicative op
`define BW_AUX_IND_IMB 47:0
`define BW_AUX_IND_VERSION 63:48

// Auxiliary word of a reject op
`define BW_AUX_INSTR_RAW 15:0
`define BW_AUX_KIND_RAW 23:16

// Record path token, ing to prc to ctl
`define BW_TOK_W 384
`define BW_TOK_KIND 2:0
`define BW_TOK_REASON 10:3
`define BW_TOK_CHANNEL 15:11
`define BW_TOK_SESSION 19:16
`define BW_TOK_SEQ 51:20
`define BW_TOK_INSTR 58:52
`define BW_TOK_SIDE 59
`define BW_TOK_OTYPE 60
`define BW_TOK_COID 124:61
`define BW_TOK_PRICE 188:125
`define BW_TOK_QTY 220:189
`define BW_TOK_DISP 252:221
`define BW_TOK_STAMP 316:253
`define BW_TOK_PLACE 318:317
`define BW_TOK_TICK 329:319
`define BW_TOK_IS_CMD 330
`define BW_TOK_CMD 332:331
`define BW_TOK_CMD_RES 334:333
`define BW_TOK_INSTR_RAW 350:335
`define BW_TOK_KIND_RAW 358:351
`define BW_TOK_SIDE_RAW 359
`define BW_TOK_OTYPE_RAW 360
`define BW_TOK_CLASS 362:361
`define BW_TOK_RSVD 383:363

// Commit notice from the engine
`define BW_COMMIT_W 160
`define BW_COMMIT_CODE 3:0
`define BW_COMMIT_INSTR 10:4
`define BW_COMMIT_PHASE 13:11
`define BW_COMMIT_FLAGS 21:14
`define BW_COMMIT_AUX 85:22
`define BW_COMMIT_PRICE 149:86
`define BW_COMMIT_RSVD 159:150

// Flags of a done op
`define BW_DONE_PURGE 0
`define BW_DONE_EXTEND 1

// Level entry
`define BW_LVL_ENTRY_W 115
`define BW_LVL_VALID 0
`define BW_LVL_INSTR 7:1
`define BW_LVL_SIDE 8
`define BW_LVL_TICK 19:9
`define BW_LVL_QTY 67:20
`define BW_LVL_COUNT 83:68
`define BW_LVL_HEAD 98:84
`define BW_LVL_TAIL 113:99
`define BW_LVL_IO 114

// Special queue and side totals entry, per instrument and side
`define BW_AGG_Q_W 94
`define BW_AGG_Q_HEAD 14:0
`define BW_AGG_Q_TAIL 29:15
`define BW_AGG_Q_COUNT 45:30
`define BW_AGG_Q_TOTAL 93:46
`define BW_AGG_ENTRY_W 378
`define BW_AGG_MARKET 93:0
`define BW_AGG_THROUGH 187:94
`define BW_AGG_OUTSIDE 281:188
`define BW_AGG_INBAND 329:282
`define BW_AGG_IO 377:330

// Order store static fields, one RAM word per handle. Positions follow the field
// widths, so a proof that narrows a width keeps a consistent layout.
`define BW_ORD_PRICE_LSB 0
`define BW_ORD_TICK_LSB (`BW_ORD_PRICE_LSB + `BW_PRICE_W)
`define BW_ORD_PLACE_LSB (`BW_ORD_TICK_LSB + `BW_TICK_W)
`define BW_ORD_OTYPE (`BW_ORD_PLACE_LSB + `BW_PLACE_W)
`define BW_ORD_SIDE (`BW_ORD_OTYPE + 1)
`define BW_ORD_INSTR_LSB (`BW_ORD_SIDE + 1)
`define BW_ORD_COID_LSB (`BW_ORD_INSTR_LSB + `BW_INSTR_W)
`define BW_ORD_SESSION_LSB (`BW_ORD_COID_LSB + `BW_COID_W)
`define BW_ORD_CLASS_LSB (`BW_ORD_SESSION_LSB + `BW_SESSION_W)
`define BW_ORD_STATIC_W (`BW_ORD_CLASS_LSB + `BW_CLASS_W)
`define BW_ORD_PRICE (`BW_ORD_TICK_LSB-1):`BW_ORD_PRICE_LSB
`define BW_ORD_TICK (`BW_ORD_PLACE_LSB-1):`BW_ORD_TICK_LSB
`define BW_ORD_PLACE (`BW_ORD_OTYPE-1):`BW_ORD_PLACE_LSB
`define BW_ORD_INSTR (`BW_ORD_COID_LSB-1):`BW_ORD_INSTR_LSB
`define BW_ORD_COID (`BW_ORD_SESSION_LSB-1):`BW_ORD_COID_LSB
`define BW_ORD_SESSION (`BW_ORD_CLASS_LSB-1):`BW_ORD_SESSION_LSB
`define BW_ORD_CLASS (`BW_ORD_CLASS_LSB+`BW_CLASS_W-1):`BW_ORD_CLASS_LSB

// Order store quantities
`define BW_ORD_QTY_W (2 * `BW_QTY_W)
`define BW_ORD_REMAINING (`BW_QTY_W-1):0
`define BW_ORD_DISPLAYED (`BW_ORD_QTY_W-1):`BW_QTY_W

// Order store next and previous links
`define BW_ORD_LINK_W (`BW_HANDLE_W + 1)
`define BW_ORD_LINK_HANDLE (`BW_HANDLE_W-1):0
`define BW_ORD_LINK_VALID `BW_HANDLE_W

// Order-ID way entry
`define BW_OID_HANDLE_LSB 0
`define BW_OID_COID_LSB (`BW_OID_HANDLE_LSB + `BW_HANDLE_W)
`define BW_OID_SESSION_LSB (`BW_OID_COID_LSB + `BW_COID_W)
`define BW_OID_VALID (`BW_OID_SESSION_LSB + `BW_SESSION_W)
`define BW_OID_ENTRY_W (`BW_OID_VALID + 1)
`define BW_OID_HANDLE (`BW_OID_COID_LSB-1):`BW_OID_HANDLE_LSB
`define BW_OID_COID (`BW_OID_SESSION_LSB-1):`BW_OID_COID_LSB
`define BW_OID_SESSION (`BW_OID_VALID-1):`BW_OID_SESSION_LSB

// Order-ID table location: stash flag, table, bucket, way
`define BW_OID_LOC_STASH 16
`define BW_OID_LOC_TABLE 15
`define BW_OID_LOC_BUCKET 14:2
`define BW_OID_LOC_WAY 1:0

// Level table location: stash flag, table, bucket, way
`define BW_LVL_LOC_STASH 15
`define BW_LVL_LOC_TABLE 14
`define BW_LVL_LOC_BUCKET 13:2
`define BW_LVL_LOC_WAY 1:0

// Bitmap planes, word 2 * class + side of a row, class 0 regular and 1 IO
`define BW_BMP_PLANES 4
`define BW_BMP_PLANE_W 2
`define BW_BMP_PLANE_BUY 2'd0
`define BW_BMP_PLANE_SELL 2'd1
`define BW_BMP_PLANE_BUY_IO 2'd2
`define BW_BMP_PLANE_SELL_IO 2'd3
`define BW_BMP_ROW_DATA_W (`BW_BMP_PLANES * `BW_WORD_BITS)

// Storage request commands
`define BW_OIDREQ_LOOKUP 2'd0
`define BW_OIDREQ_INSERT 2'd1
`define BW_OIDREQ_DELETE 2'd2
`define BW_OIDREQ_RELEASE 2'd3
`define BW_LVLREQ_PROBE 2'd0
`define BW_LVLREQ_WRITE 2'd1
`define BW_LVLREQ_READ 2'd2
`define BW_AGGREQ_READ 1'b0
`define BW_AGGREQ_WRITE 1'b1

// Scan decision outcomes
`define BW_OUT_TRADE 2'd0
`define BW_OUT_NO_CROSS 2'd1
`define BW_OUT_EXTEND 2'd2
`define BW_OUT_NO_TRADE 2'd3

// Interrupt bits
`define BW_IRQ_HOLD_OVERFLOW 0
`define BW_IRQ_STASH_HIGH 1
`define BW_IRQ_TABLE_FULL 2
`define BW_IRQ_QUARANTINE 3
`define BW_IRQ_CONFIG_ERROR 4
`define BW_IRQ_COUNTER_WRAP 5
`define BW_IRQ_COMMAND_DONE 6
`define BW_IRQ_W 7

`endif
