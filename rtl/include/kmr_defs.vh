`ifndef KMR_DEFS_VH
`define KMR_DEFS_VH

// sizes per slice, KMR_SMALL selects the reduced configuration of the testbenches
`ifdef KMR_SMALL
`define KMR_SF_SLICE_SETS 16
`define KMR_SF_WAYS 4
`define KMR_DIR_SLICE_SETS 32
`define KMR_DIR_WAYS 4
`define KMR_HT_ENTRIES 16
`define KMR_RT_ENTRIES 12
`define KMR_WB_ENTRIES 8
`define KMR_LTT_REQ_ENTRIES 16
`define KMR_LTT_SNP_ENTRIES 4
`define KMR_LTT_EVICT_ENTRIES 4
`define KMR_CL_REQ_CREDITS 16
`else
`define KMR_SF_SLICE_SETS 2048
`define KMR_SF_WAYS 20
`define KMR_DIR_SLICE_SETS 4096
`define KMR_DIR_WAYS 16
`define KMR_HT_ENTRIES 64
`define KMR_RT_ENTRIES 48
`define KMR_WB_ENTRIES 32
`define KMR_LTT_REQ_ENTRIES 64
`define KMR_LTT_SNP_ENTRIES 16
`define KMR_LTT_EVICT_ENTRIES 16
`define KMR_CL_REQ_CREDITS 64
`endif
`define KMR_SF_BANKS 8
`define KMR_HT_RESERVED 4

// system
`define KMR_SOCKETS 4
`define KMR_SOCKET_W 2
`define KMR_LINKS 3
`define KMR_LINK_W 2
`define KMR_CLUSTERS 4
`define KMR_CLUSTER_W 2
`define KMR_CORES 8
`define KMR_CORE_W 3
`define KMR_SLICES 4
`define KMR_SLICE_W 2

// address
`define KMR_PA_W 46
`define KMR_LINE_OFFSET_W 6
`define KMR_LINE_W 40
`define KMR_LINE_HOME 39:38
`define KMR_BEAT_W 256
`define KMR_BEATS 2

// slice is the xor of the twenty 2-bit groups of the line address
`define KMR_SLICE_OF(l) ( \
  l[1:0] ^ l[3:2] ^ l[5:4] ^ l[7:6] ^ l[9:8] ^ \
  l[11:10] ^ l[13:12] ^ l[15:14] ^ l[17:16] ^ l[19:18] ^ \
  l[21:20] ^ l[23:22] ^ l[25:24] ^ l[27:26] ^ l[29:28] ^ \
  l[31:30] ^ l[33:32] ^ l[35:34] ^ l[37:36] ^ l[39:38])

// core states
`define KMR_CORE_ST_W 2
`define KMR_CORE_I 2'd0
`define KMR_CORE_S 2'd1
`define KMR_CORE_E 2'd2
`define KMR_CORE_M 2'd3

// snoop filter, set hash of three set-wide groups above the slice bits
`define KMR_SF_SETS (`KMR_SLICES * `KMR_SF_SLICE_SETS)
`define KMR_SF_WAY_W $clog2(`KMR_SF_WAYS)
`define KMR_SF_SET_W $clog2(`KMR_SF_SLICE_SETS)
`define KMR_SF_TAG_W (`KMR_LINE_W - 2 - `KMR_SF_SET_W)
`define KMR_SF_BANK_W $clog2(`KMR_SF_BANKS)
`define KMR_SF_SET_OF(l) (l[`KMR_SF_SET_W+1:2] ^ l[2*`KMR_SF_SET_W+1:`KMR_SF_SET_W+2] ^ \
  l[3*`KMR_SF_SET_W+1:2*`KMR_SF_SET_W+2])
`define KMR_SF_TAG_OF(l) (l[`KMR_LINE_W-1:`KMR_SF_SET_W+2])

// snoop filter entry, check bits above the data bits
`define KMR_SF_DATA_W (`KMR_SF_TAG_W + `KMR_CORES + 2)
`define KMR_SF_CHECK_W 7
`define KMR_SF_ENTRY_W (`KMR_SF_DATA_W + `KMR_SF_CHECK_W)
`define KMR_SF_SET_BITS (`KMR_SF_WAYS * `KMR_SF_ENTRY_W)
`define KMR_SF_E_TAG `KMR_SF_TAG_W-1:0
`define KMR_SF_E_PRESENCE `KMR_SF_TAG_W+`KMR_CORES-1:`KMR_SF_TAG_W
`define KMR_SF_E_STATE `KMR_SF_DATA_W-1:`KMR_SF_DATA_W-2
`define KMR_SF_E_CHECK `KMR_SF_ENTRY_W-1:`KMR_SF_DATA_W

// socket-level state in a snoop filter entry
`define KMR_SF_ST_W 2
`define KMR_SF_ST_INV 2'd0
`define KMR_SF_ST_S 2'd1
`define KMR_SF_ST_O 2'd2
`define KMR_SF_ST_BCAST 2'd3

// global directory, set hash of three set-wide groups between the slice and home bits
`define KMR_DIR_SETS (`KMR_SLICES * `KMR_DIR_SLICE_SETS)
`define KMR_DIR_WAY_W $clog2(`KMR_DIR_WAYS)
`define KMR_DIR_SET_W $clog2(`KMR_DIR_SLICE_SETS)
`define KMR_DIR_TAG_W (`KMR_LINE_W - 4 - `KMR_DIR_SET_W)
`define KMR_DIR_SET_OF(l) (l[`KMR_DIR_SET_W+1:2] ^ l[2*`KMR_DIR_SET_W+1:`KMR_DIR_SET_W+2] ^ \
  l[3*`KMR_DIR_SET_W+1:2*`KMR_DIR_SET_W+2])
`define KMR_DIR_TAG_OF(l) (l[`KMR_LINE_W-3:`KMR_DIR_SET_W+2])

// directory entry, sharer bit k is the socket reached through link k
`define KMR_DIR_DATA_W (`KMR_DIR_TAG_W + `KMR_LINKS + 3)
`define KMR_DIR_CHECK_W 7
`define KMR_DIR_ENTRY_W (`KMR_DIR_DATA_W + `KMR_DIR_CHECK_W)
`define KMR_DIR_E_TAG `KMR_DIR_TAG_W-1:0
`define KMR_DIR_E_SHARERS `KMR_DIR_TAG_W+`KMR_LINKS-1:`KMR_DIR_TAG_W
`define KMR_DIR_E_OWNED (`KMR_DIR_TAG_W + `KMR_LINKS)
`define KMR_DIR_E_STATE `KMR_DIR_DATA_W-1:`KMR_DIR_DATA_W-2
`define KMR_DIR_E_CHECK `KMR_DIR_ENTRY_W-1:`KMR_DIR_DATA_W

`define KMR_DIR_ST_W 2
`define KMR_DIR_ST_INV 2'd0
`define KMR_DIR_ST_VALID 2'd1
`define KMR_DIR_ST_BCAST 2'd3

// trackers and line buffers per slice, an entry id field of a message holds any tracker index
`define KMR_SH_ENTRIES `KMR_LTT_SNP_ENTRIES
`define KMR_LTT_ENTRIES (`KMR_LTT_REQ_ENTRIES + `KMR_LTT_SNP_ENTRIES + `KMR_LTT_EVICT_ENTRIES)
`define KMR_LTT_EVENT_WRITES 4
`define KMR_DBUF_ENGINE_LINES `KMR_LTT_ENTRIES
`define KMR_DBUF_HOME_LINES `KMR_HT_ENTRIES
`define KMR_DBUF_WB_LINES `KMR_WB_ENTRIES
`define KMR_DBUF_LINES (`KMR_DBUF_ENGINE_LINES + `KMR_DBUF_HOME_LINES + `KMR_DBUF_WB_LINES)
`define KMR_ENTRY_W 6
`define KMR_TAG_W 8

// cluster port credits
`define KMR_CL_RSP_CREDITS 16
`define KMR_CL_DAT_CREDITS 16
`define KMR_CL_DOWN_CREDITS_MAX 32
`define KMR_REQID_W 6
`define KMR_SNPID_W 9

// cluster REQ, cluster to bridge
`define KMR_CREQ_W 51
`define KMR_CREQ_LINE 39:0
`define KMR_CREQ_REQID 45:40
`define KMR_CREQ_CORE 48:46
`define KMR_CREQ_OP 50:49

`define KMR_CREQ_OP_W 2
`define KMR_OP_READ_SHARED 2'd0
`define KMR_OP_READ_UNIQUE 2'd1
`define KMR_OP_WRITE_BACK 2'd2
`define KMR_OP_EVICT 2'd3

// cluster SNP, bridge to cluster
`define KMR_CSNP_W 64
`define KMR_CSNP_LINE 39:0
`define KMR_CSNP_SNPID 48:40
`define KMR_CSNP_REQID 54:49
`define KMR_CSNP_REQ_CORE 57:55
`define KMR_CSNP_CORE 60:58
`define KMR_CSNP_OP 63:61

`define KMR_CSNP_OP_W 3
`define KMR_OP_SNP_FWD_SHARED 3'd0
`define KMR_OP_SNP_FWD_UNIQUE 3'd1
`define KMR_OP_SNP_SHARED 3'd2
`define KMR_OP_SNP_UNIQUE 3'd3
`define KMR_OP_SNP_INV 3'd4

// cluster RSP up, cluster to bridge
`define KMR_CRSPU_W 20
`define KMR_CRSPU_ID 8:0
`define KMR_CRSPU_CORE 11:9
`define KMR_CRSPU_STATE 13:12
`define KMR_CRSPU_DIRTY 14
`define KMR_CRSPU_CANCEL 15
// Between port and slice, CANCEL of a snoop answer carries whether the core had an Evict
// outstanding at the port when the answer arrived.
`define KMR_CRSPU_EVICTING 15
`define KMR_CRSPU_OP 18:16
`define KMR_CRSPU_HIT 19

`define KMR_CRSPU_OP_W 3
`define KMR_OP_SNP_RESP 3'd0
`define KMR_OP_SNP_RESP_DATA 3'd1
`define KMR_OP_SNP_RESP_FWDED 3'd2
`define KMR_OP_COMP_ACK 3'd3
`define KMR_OP_WB_DATA 3'd4

// cluster DAT up, cluster to bridge, id is the snoop id or the writeback's request id
`define KMR_CDATU_W 268
`define KMR_CDATU_DATA 255:0
`define KMR_CDATU_POISON 256
`define KMR_CDATU_BEAT 257
`define KMR_CDATU_ID 266:258
`define KMR_CDATU_WB 267

// cluster RSP down, bridge to cluster
`define KMR_CRSPD_W 14
`define KMR_CRSPD_REQID 5:0
`define KMR_CRSPD_CORE 8:6
`define KMR_CRSPD_STATE 10:9
`define KMR_CRSPD_ERR 11
`define KMR_CRSPD_OP 13:12

`define KMR_CRSPD_OP_W 2
`define KMR_OP_COMP 2'd0
`define KMR_OP_WB_GO 2'd1

// cluster DAT down, bridge to cluster
`define KMR_CDATD_W 270
`define KMR_CDATD_DATA 255:0
`define KMR_CDATD_POISON 256
`define KMR_CDATD_BEAT 257
`define KMR_CDATD_ERR 258
`define KMR_CDATD_STATE 260:259
`define KMR_CDATD_REQID 266:261
`define KMR_CDATD_CORE 269:267

// link message, one slot
`define KMR_LMSG_W 64
`define KMR_LMSG_LINE 39:0
`define KMR_LMSG_TAG 47:40
`define KMR_LMSG_SRC_TAG 55:48
`define KMR_LMSG_OP 59:56
`define KMR_LMSG_STATE 61:60
`define KMR_LMSG_ERR 62
`define KMR_LMSG_HIT 63

// link opcodes, the virtual channel follows from the opcode; a RdUnique is always answered with Data,
// so COMP is reserved
`define KMR_LOP_W 4
`define KMR_LOP_RD_SHARED 4'd0
`define KMR_LOP_RD_UNIQUE 4'd1
`define KMR_LOP_WRITE_BACK 4'd2
`define KMR_LOP_EVICT 4'd3
`define KMR_LOP_SNP_SHARED 4'd4
`define KMR_LOP_SNP_UNIQUE 4'd5
`define KMR_LOP_SNP_INV 4'd6
`define KMR_LOP_COMP 4'd7
`define KMR_LOP_WB_GO 4'd8
`define KMR_LOP_COMP_ACK 4'd9
`define KMR_LOP_SNP_RESP 4'd10
`define KMR_LOP_DATA 4'd11
`define KMR_LOP_SNP_RESP_DATA 4'd12
`define KMR_LOP_WB_DATA 4'd13

// socket-level state carried in link messages
`define KMR_LST_I 2'd0
`define KMR_LST_S 2'd1
`define KMR_LST_O 2'd2

// virtual channels
`define KMR_VCS 4
`define KMR_VC_W 2
`define KMR_VC_REQ 2'd0
`define KMR_VC_SNP 2'd1
`define KMR_VC_RSP 2'd2
`define KMR_VC_DAT 2'd3

// link number of a slice's own loopback between its remote side and its home tracker
`define KMR_LINK_LOCAL 2'd3

// link data header, one per data flit, for one beat of a DAT message
`define KMR_LDAT_HDR_W 26
`define KMR_LDAT_TAG 7:0
`define KMR_LDAT_SRC_TAG 15:8
`define KMR_LDAT_OP 19:16
`define KMR_LDAT_STATE 21:20
`define KMR_LDAT_ERR 22
`define KMR_LDAT_CANCEL 23
`define KMR_LDAT_BEAT 24
`define KMR_LDAT_POISON 25

// link receive buffers, in messages (dat in beats)
`define KMR_LINK_REQ_CREDITS 32
`define KMR_LINK_SNP_CREDITS 32
`define KMR_LINK_RSP_CREDITS 64
`define KMR_LINK_DAT_CREDITS 64

// flit
`define KMR_FLIT_W 512
`define KMR_FLIT_CRC_DATA_W 480
`define KMR_FLIT_CRC 511:480
`define KMR_FLIT_SEQ 479:472
`define KMR_FLIT_ACK 471:464
`define KMR_FLIT_CREDIT_REQ 463:456
`define KMR_FLIT_CREDIT_SNP 455:448
`define KMR_FLIT_CREDIT_RSP 447:440
`define KMR_FLIT_CREDIT_DAT 439:432
`define KMR_FLIT_TYPE 431:428
`define KMR_FLIT_PAYLOAD 427:0
`define KMR_SEQ_W 8
`define KMR_REPLAY_DEPTH 256
`define KMR_REPLAY_MAX_OUTSTANDING 255
`define KMR_REPLAY_RETRAIN_LIMIT 8

`define KMR_FLIT_TYPE_W 4
`define KMR_FLIT_IDLE 4'd0
`define KMR_FLIT_CTRL 4'd1
`define KMR_FLIT_DATA 4'd2
`define KMR_FLIT_NAK 4'd3
`define KMR_FLIT_INIT 4'd4
`define KMR_FLIT_INIT_ACK 4'd5

// slot layout inside the payload, valid bit on top
`define KMR_SLOT_W 72
`define KMR_SLOT_VALID 71
`define KMR_SLOT_MSG 63:0
`define KMR_CTRL_SLOTS 5
`define KMR_DATA_SLOTS 2
`define KMR_DFLIT_HDR 169:144
`define KMR_DFLIT_BEAT 425:170
`define KMR_NAK_SEQ 7:0

// memory
`define KMR_AXI_ADDR_W 46
`define KMR_AXI_DATA_W 256
`define KMR_AXI_ID_W 8
`define KMR_AXI_USER_W 1
`define KMR_AXI_PORTS 2

// register port
`define KMR_APB_ADDR_W 12
`define KMR_APB_DATA_W 32

// timeouts and link-down hold, in cycles
`define KMR_TIMEOUT_GAP 4000
`define KMR_TIMEOUT_CORE_RESET 16384
`define KMR_TIMEOUT_LINK_RESET 24576
`define KMR_TIMEOUT_OUTER_RESET 32768
`define KMR_HOLD_UNIT 4096
`define KMR_HOLD_RESET 128
`define KMR_LINK_INIT_TIMEOUT 65536

// error classes, and the count of protocol errors that one cluster port finds in a cycle
`define KMR_ERR_CLASSES 12
`define KMR_PORT_ERR_W 3
`define KMR_ERR_CLASS_W 4
`define KMR_ERR_SF_CE 4'd0
`define KMR_ERR_SF_UE 4'd1
`define KMR_ERR_DIR_CE 4'd2
`define KMR_ERR_DIR_UE 4'd3
`define KMR_ERR_LINK_REPLAY 4'd4
`define KMR_ERR_LINK_RETRAIN 4'd5
`define KMR_ERR_LINK_DOWN 4'd6
`define KMR_ERR_PROTOCOL 4'd7
`define KMR_ERR_TIMEOUT 4'd8
`define KMR_ERR_MEM 4'd9
`define KMR_ERR_POISON 4'd10
`define KMR_ERR_CONTAIN 4'd11

// protocol checks of the slice units, and the widths of the per-cycle counts of a slice's protocol
// errors and of the entries in error that one set read finds
`define KMR_ENGINE_ERR_SOURCES 2
`define KMR_REMOTE_ERR_SOURCES 5
`define KMR_HOME_ERR_SOURCES 8
`define KMR_SLICE_ERR_SOURCES \
  (`KMR_ENGINE_ERR_SOURCES + `KMR_REMOTE_ERR_SOURCES + `KMR_HOME_ERR_SOURCES)
`define KMR_SLICE_ERR_W $clog2(`KMR_SLICE_ERR_SOURCES + 1)
`define KMR_SF_ERR_W $clog2(`KMR_SF_WAYS + 1)
`define KMR_DIR_ERR_W $clog2(`KMR_DIR_WAYS + 1)

`endif
