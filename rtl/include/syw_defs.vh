`ifndef SYW_DEFS_VH
`define SYW_DEFS_VH

// port numbering: port p (1 to N_LINKS+2) is bit p-1 of every port mask,
// port N_LINKS+1 is the local node and port N_LINKS+2 the tunnel
`define SYW_PORT_W 5

// characters
`define SYW_CHAR_W 9
`define SYW_CHAR_EOP 9'h100
`define SYW_CHAR_EEP 9'h101

// addresses and routing table
`define SYW_ADDR_W 8
`define SYW_ADDR_LOGICAL_FIRST 32
`define SYW_RT_ENTRIES 224
`define SYW_RT_COPIES 4
`define SYW_RT_LINKS_PER_COPY 8

// lookup status
`define SYW_LK_STATUS_W 3
`define SYW_LK_OK 3'd0
`define SYW_LK_UNMAPPED 3'd1
`define SYW_LK_DENIED 3'd2
`define SYW_LK_NO_MEMBER 3'd3
`define SYW_LK_TABLE 3'd4

// table code: SECDED, a Hamming code with an overall parity bit; the code
// word is {overall parity, Hamming check bits, data}. Check bits (Hamming
// and parity) for k data bits: the smallest r with 2^r >= k + r + 1, plus 1
`define SYW_ECC_CHECK_W(k) ((k) <= 1 ? 3 : (k) <= 4 ? 4 : (k) <= 11 ? 5 : (k) <= 26 ? 6 : (k) <= 57 ? 7 : 8)
`define SYW_ECC_BIT_W 6

// error injection target and what found an error, as in ECC_INJECT and ECC_LOG
`define SYW_ECC_STORE_ROUTE 1'b0
`define SYW_ECC_STORE_SCHED 1'b1
`define SYW_ECC_FOUND_W 2
`define SYW_ECC_FOUND_USE 2'd0
`define SYW_ECC_FOUND_WINDOW 2'd1
`define SYW_ECC_FOUND_SCRUB 2'd2
`define SYW_SCRUB_W 16

// guard verdict on a leading character, or result of a classified packet
`define SYW_VERDICT_W 3
`define SYW_VERDICT_PASS 3'd0
`define SYW_VERDICT_SLOT 3'd1
`define SYW_VERDICT_UNSYNC 3'd2
`define SYW_VERDICT_TOKEN 3'd3
`define SYW_VERDICT_CLASS 3'd4
`define SYW_VERDICT_UNCLASSIFIED 3'd5

// per-protocol guarding: protocol classes, guard protocol map entries
// {valid, class}, links per classifier read port and per class mask word
`define SYW_CLASS_W 2
`define SYW_CLASSES 4
`define SYW_GMAP_W 3
`define SYW_CLASS_GROUP 6
`define SYW_CLASS_WORD_W 24
`define SYW_CLASS_GROUPS(n) (((n) + 5) / 6)
`define SYW_PID_SEARCH 8

// start window select of a packet: its class, the port's window in the
// released mode, or the closed window of an unclassified packet
`define SYW_WIN_W 3
`define SYW_WINDOWS 6
`define SYW_WIN_PORT 3'd4
`define SYW_WIN_NONE 3'd5

// schedule code word named in error reports: allowed mask, protocol field,
// then class mask word g as 2 + g
`define SYW_SCH_FIELD_W 3
`define SYW_SCH_FIELD_MASK 3'd0
`define SYW_SCH_FIELD_PROTO 3'd1
`define SYW_SCH_FIELD_CLASS 3'd2

// time-codes
`define SYW_TC_VALUE_W 6
`define SYW_TC_FLAGS_W 2

// slot engine, D_TS in cycles with 8 fraction bits
`define SYW_DTS_W 34
`define SYW_DTS_FRAC_W 8
`define SYW_CTS_W 7
`define SYW_SLOT_W 6
`define SYW_SLOT_ROWS 64
`define SYW_TOL_W 16
`define SYW_DTS_CFG_MIN 34'd262144
`define SYW_DTS_CFG_MAX 34'd10880000000
`define SYW_DTS_CALC_MIN 34'd259584
`define SYW_DTS_CALC_MAX 34'd10988800000

// schedule row: allowed ports 1 to N_LINKS+1 in bits N_LINKS:0, protocol
// number above them and its valid bit on top, so the top three bits read
// like a protocol map entry {valid, number}
`define SYW_PROTO_W 2

// local node
`define SYW_LN_STREAMS 4
`define SYW_LN_DATA_W 32
`define SYW_LN_KEEP_W 4
`define SYW_PID_ENTRIES 256
`define SYW_PID_W 3

// per-port controls
`define SYW_BUCKET_DEPTH_W 8
`define SYW_BUCKET_INTERVAL_W 16
`define SYW_MAX_LEN_W 16
`define SYW_OVERRUN_W 16
`define SYW_HOL_W 16
`define SYW_HOL_UNIT_LOG2 6

// MAC stream and tunnel
`define SYW_MAC_DATA_W 64
`define SYW_MAC_KEEP_W 8
`define SYW_MAC_ADDR_W 48
`define SYW_FRAME_LEN_W 11
`define SYW_FLUSH_W 16
`define SYW_QLIMIT_W 11
`define SYW_VID_W 12
`define SYW_TUN_CELL_W 10
`define SYW_TUN_VERSION 8'h02
`define SYW_TUN_SEG_W 56
`define SYW_TUN_DESC_W 54
`define SYW_REC_DATA 2'b01
`define SYW_REC_TCODE 2'b10

// tunnel receive lane states, seen by the read engine
`define SYW_LANE_IDLE 3'd0
`define SYW_LANE_REQ 3'd1
`define SYW_LANE_LAST 3'd2
`define SYW_LANE_SEND 3'd3
`define SYW_LANE_DISCARD 3'd4

// port_in events
`define SYW_EV_IN_W 8
`define SYW_EV_IN_SPILL_ADDR 0
`define SYW_EV_IN_SPILL_UNMAPPED 1
`define SYW_EV_IN_SPILL_DENIED 2
`define SYW_EV_IN_SPILL_NO_MEMBER 3
`define SYW_EV_IN_SPILL_TIMEOUT 4
`define SYW_EV_IN_SPILL_WINDOW 5
`define SYW_EV_IN_EEP_LINK 6
`define SYW_EV_IN_SPILL_TABLE 7

// guard events
`define SYW_EV_GUARD_W 7
`define SYW_EV_GUARD_SLOT 0
`define SYW_EV_GUARD_UNSYNC 1
`define SYW_EV_GUARD_TOKEN 2
`define SYW_EV_GUARD_LENGTH 3
`define SYW_EV_GUARD_OVERRUN 4
`define SYW_EV_GUARD_CLASS 5
`define SYW_EV_GUARD_UNCLASSIFIED 6

// crossbar output events
`define SYW_EV_OUT_W 2
`define SYW_EV_OUT_DRAIN 0
`define SYW_EV_OUT_MCAST_REMOVED 1

// time-code events; codes ignored in master or backbone mode, marks in
// backbone mode
`define SYW_EV_TC_W 4
`define SYW_EV_TC_OUT_OF_SEQ 0
`define SYW_EV_TC_MASTER_IGNORED 1
`define SYW_EV_TC_MARK_DUPLICATE 2
`define SYW_EV_TC_MARK_OUT_OF_SEQ 3

// backbone time: sync frame fields, PERMANENCE and corrections in ns with
// 16 fraction bits, CLOCK_RATE in cycles per ns with 24 fraction bits
`define SYW_SYNC_NUMBER_W 32
`define SYW_SYNC_CORR_W 32
`define SYW_SYNC_CORR_FRAC_W 16
`define SYW_SYNC_RATE_W 26
`define SYW_SYNC_RATE_FRAC_W 24
`define SYW_SYNC_DOMAIN_W 8
`define SYW_SYNC_VERSION 8'h01
`define SYW_SYNC_MIN_BYTES 60
`define SYW_SYNC_MAX_BYTES 64
`define SYW_SYNC_MAX_SPAN 4096
`define SYW_SYNC_DUE_DELAY 8
`define SYW_SYNC_TIME_W 20

// sync frame events
`define SYW_EV_SYNC_W 6
`define SYW_EV_SYNC_VALID 0
`define SYW_EV_SYNC_REJECTED 1
`define SYW_EV_SYNC_LATE 2
`define SYW_EV_SYNC_DUPLICATE 3
`define SYW_EV_SYNC_OVERLAP 4
`define SYW_EV_SYNC_MODE_DROP 5

// slot engine events
`define SYW_EV_SLOT_W 6
`define SYW_EV_SLOT_IRRELEVANT 0
`define SYW_EV_SLOT_SYNC_LOST 1
`define SYW_EV_SLOT_SYNC_GAINED 2
`define SYW_EV_SLOT_EARLY 3
`define SYW_EV_SLOT_LATE 4
`define SYW_EV_SLOT_RANGE 5

// local node events
`define SYW_EV_LN_W 1
`define SYW_EV_LN_PID_DROP 0

// tunnel transmit events
`define SYW_EV_TX_W 2
`define SYW_EV_TX_FRAME 0
`define SYW_EV_TX_SPILL 1

// tunnel receive events
`define SYW_EV_RX_W 11
`define SYW_EV_RX_FRAME 0
`define SYW_EV_RX_BAD 1
`define SYW_EV_RX_IGNORED 2
`define SYW_EV_RX_GAP 3
`define SYW_EV_RX_ORPHAN 4
`define SYW_EV_RX_QUEUE_DROP 5
`define SYW_EV_RX_NO_CELL 6
`define SYW_EV_RX_EEP_END 7
`define SYW_EV_RX_SPILL 8
`define SYW_EV_RX_TIMEOUT 9
`define SYW_EV_RX_SPILL_TABLE 10

`endif
