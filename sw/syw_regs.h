#ifndef SYW_REGS_H
#define SYW_REGS_H

/* global registers */
#define SYW_ID                0x000u
#define SYW_ID_VALUE          0x53595710u
#define SYW_ID_CODE(v)        (((v) >> 8) & 0xFFFFFFu)
#define SYW_ID_MAJOR(v)       (((v) >> 4) & 0xFu)
#define SYW_ID_MINOR(v)       ((v) & 0xFu)
#define SYW_PARAMS            0x004u
#define SYW_CTRL              0x008u
#define SYW_CTRL_SCHED_EN     (1u << 0)
#define SYW_CTRL_MASTER       (1u << 1)
#define SYW_CTRL_SHARE_PRIO   (1u << 2)
#define SYW_CTRL_TUNNEL_EN    (1u << 3)
#define SYW_CTRL_TC_FLAGS_SHIFT 4
#define SYW_CTRL_BACKBONE     (1u << 6)
#define SYW_STATUS            0x00Cu
#define SYW_STATUS_SYNCED     (1u << 0)
#define SYW_STATUS_TUNNEL_RUNNING (1u << 1)
#define SYW_STATUS_SWAP_PENDING (1u << 2)
#define SYW_STATUS_EARLY      (1u << 3)
#define SYW_STATUS_LATE       (1u << 4)
#define SYW_STATUS_ACTIVE_BANK (1u << 5)
#define SYW_STATUS_TABLES_READY (1u << 6)
#define SYW_STATUS_SLOT_SHIFT 8
#define SYW_STATUS_TIME_SHIFT 16
#define SYW_STATUS_TFLAGS_SHIFT 22
#define SYW_LINK_STATUS       0x010u
#define SYW_IRQ_STATUS        0x014u
#define SYW_IRQ_ENABLE        0x018u
#define SYW_SWAP              0x01Cu

/* slot engine */
#define SYW_DTS_INT           0x040u
#define SYW_DTS_FRAC          0x044u
#define SYW_CTS               0x048u
#define SYW_K                 0x04Cu
#define SYW_TOL               0x050u
#define SYW_DTS_CUR_INT       0x054u
#define SYW_DTS_CUR_FRAC      0x058u
#define SYW_LN_PRIO           0x05Cu

/* table protection */
#define SYW_SCRUB             0x060u
#define SYW_SCRUB_PASS        0x064u
#define SYW_ECC_LOG           0x068u
#define SYW_ECC_LOG_VALID     (1u << 0)
#define SYW_ECC_LOG_UNCORRECTABLE (1u << 1)
#define SYW_ECC_LOG_SCHEDULE  (1u << 2)
#define SYW_ECC_LOG_COPY(v)   (((v) >> 3) & 0x3u)
#define SYW_ECC_LOG_PROTOCOL  (1u << 5)
#define SYW_ECC_LOG_FOUND(v)  (((v) >> 6) & 0x3u)
#define SYW_ECC_FOUND_USE     0u
#define SYW_ECC_FOUND_WINDOW  1u
#define SYW_ECC_FOUND_SCRUB   2u
#define SYW_ECC_LOG_INDEX(v)  (((v) >> 8) & 0xFFu)
#define SYW_ECC_LOG_WORD(v)   (((v) >> 16) & 0x7u)
#define SYW_ECC_WORD_ALLOWED  0u
#define SYW_ECC_WORD_PROTO    1u
#define SYW_ECC_WORD_CLASS(g) (2u + (g))
#define SYW_ECC_INJECT        0x06Cu
#define SYW_ECC_INJECT_ARM    (1u << 0)
#define SYW_ECC_INJECT_DOUBLE (1u << 1)
#define SYW_ECC_INJECT_SCHEDULE (1u << 2)
#define SYW_ECC_INJECT_COPY(c) (((c) & 0x3u) << 4)
#define SYW_ECC_INJECT_BIT_A(b) (((b) & 0x3Fu) << 8)
#define SYW_ECC_INJECT_BIT_B(b) (((b) & 0x3Fu) << 16)

/* tunnel */
#define SYW_MAC_LOCAL_LO      0x080u
#define SYW_MAC_LOCAL_HI      0x084u
#define SYW_MAC_REMOTE_LO     0x088u
#define SYW_MAC_REMOTE_HI     0x08Cu
#define SYW_VLAN              0x090u
#define SYW_VLAN_EN           (1u << 16)
#define SYW_ETHERTYPE         0x094u
#define SYW_MAX_FRAME         0x098u
#define SYW_FLUSH             0x09Cu
#define SYW_TUN_FREE          0x0A0u
#define SYW_TUN_SEQ           0x0A4u
#define SYW_TUN_SESSION       0x0A8u

/* backbone time */
#define SYW_SYNC_ETHERTYPE    0x0C0u
#define SYW_SYNC_ETHERTYPE_MASK 0xFFFFu
#define SYW_SYNC_GROUP_LO     0x0C4u
#define SYW_SYNC_GROUP_HI     0x0C8u
#define SYW_SYNC_GROUP_HI_MASK 0xFFFFu
#define SYW_SYNC_DOMAIN       0x0CCu
#define SYW_SYNC_DOMAIN_MASK  0xFFu
#define SYW_PERMANENCE        0x0D0u
#define SYW_PERMANENCE_FRAC_BITS 16
#define SYW_PERMANENCE_NS(ns) ((ns) * 0x10000u)
#define SYW_CLOCK_RATE        0x0D4u
#define SYW_CLOCK_RATE_MASK   0x3FFFFFFu
#define SYW_CLOCK_RATE_FRAC_BITS 24
#define SYW_SYNC_LAST         0x0D8u

/* per-port blocks, port p from 1 */
#define SYW_PORT_BASE(p)      (0x400u + 0x20u * ((p) - 1u))
#define SYW_PORT_CTRL(p)      (SYW_PORT_BASE(p) + 0x00u)
#define SYW_PORT_CTRL_GUARD_EN  (1u << 0)
#define SYW_PORT_CTRL_FAIL_OPEN (1u << 1)
#define SYW_PORT_CTRL_TC_RX_EN  (1u << 2)
#define SYW_PORT_CTRL_TC_TX_EN  (1u << 3)
#define SYW_PORT_CTRL_PER_PROTOCOL (1u << 4)
#define SYW_PORT_CTRL_LA_TWO    (1u << 5)
#define SYW_PORT_ALLOWED(p)   (SYW_PORT_BASE(p) + 0x04u)
#define SYW_PORT_HOL(p)       (SYW_PORT_BASE(p) + 0x08u)
#define SYW_PORT_BUCKET(p)    (SYW_PORT_BASE(p) + 0x0Cu)
#define SYW_PORT_MAX_LEN(p)   (SYW_PORT_BASE(p) + 0x10u)
#define SYW_PORT_OVERRUN(p)   (SYW_PORT_BASE(p) + 0x14u)
#define SYW_PORT_QUEUE_LIMIT(p) (SYW_PORT_BASE(p) + 0x18u)

/* per-port counters */
#define SYW_PCNT_BASE(p)      (0x800u + 0x10u * ((p) - 1u))
#define SYW_PCNT_SPILL(p)     (SYW_PCNT_BASE(p) + 0x0u)
#define SYW_PCNT_EEP(p)       (SYW_PCNT_BASE(p) + 0x4u)
#define SYW_PCNT_GUARD(p)     (SYW_PCNT_BASE(p) + 0x8u)
#define SYW_PCNT_DRAIN(p)     (SYW_PCNT_BASE(p) + 0xCu)

/* per-protocol discard counters, link l from 1 */
#define SYW_PCNT_CLASS(l)     (0xC00u + 8u * ((l) - 1u))
#define SYW_PCNT_UNCLASSIFIED(l) (0xC04u + 8u * ((l) - 1u))

/* global counters */
#define SYW_GCNT(n)           (0xA00u + 4u * (n))
#define SYW_GCNT_SPILL_ADDR       0
#define SYW_GCNT_SPILL_UNMAPPED   1
#define SYW_GCNT_SPILL_DENIED     2
#define SYW_GCNT_SPILL_NO_MEMBER  3
#define SYW_GCNT_SPILL_TIMEOUT    4
#define SYW_GCNT_SPILL_WINDOW     5
#define SYW_GCNT_EEP_LINK         6
#define SYW_GCNT_GUARD_SLOT       7
#define SYW_GCNT_GUARD_UNSYNC     8
#define SYW_GCNT_GUARD_TOKEN      9
#define SYW_GCNT_GUARD_LENGTH     10
#define SYW_GCNT_GUARD_OVERRUN    11
#define SYW_GCNT_DRAIN            12
#define SYW_GCNT_MCAST_REMOVED    13
#define SYW_GCNT_TC_OUT_OF_SEQ    14
#define SYW_GCNT_TC_MASTER_IGNORED 15
#define SYW_GCNT_SLOT_IRRELEVANT  16
#define SYW_GCNT_SLOT_SYNC_LOST   17
#define SYW_GCNT_SLOT_SYNC_GAINED 18
#define SYW_GCNT_SLOT_EARLY       19
#define SYW_GCNT_SLOT_LATE        20
#define SYW_GCNT_SLOT_RANGE       21
#define SYW_GCNT_LN_PID_DROP      22
#define SYW_GCNT_TX_FRAME         23
#define SYW_GCNT_TX_SPILL         24
#define SYW_GCNT_RX_FRAME         25
#define SYW_GCNT_RX_BAD           26
#define SYW_GCNT_RX_IGNORED       27
#define SYW_GCNT_RX_GAP           28
#define SYW_GCNT_RX_ORPHAN        29
#define SYW_GCNT_RX_QUEUE_DROP    30
#define SYW_GCNT_RX_NO_CELL       31
#define SYW_GCNT_RX_EEP_END       32
#define SYW_GCNT_RX_SPILL         33
#define SYW_GCNT_RX_TIMEOUT       34
#define SYW_GCNT_SPILL_TABLE      35
#define SYW_GCNT_RX_SPILL_TABLE   36
#define SYW_GCNT_ECC_ROUTE_CORRECTED(c)     (37 + (c))
#define SYW_GCNT_ECC_ROUTE_UNCORRECTABLE(c) (41 + (c))
#define SYW_GCNT_ECC_SCHED_CORRECTED(b)     (45 + (b))
#define SYW_GCNT_ECC_SCHED_UNCORRECTABLE(b) (47 + (b))
#define SYW_GCNT_GUARD_CLASS      49
#define SYW_GCNT_GUARD_UNCLASSIFIED 50
#define SYW_GCNT_SYNC_VALID       51
#define SYW_GCNT_SYNC_REJECTED    52
#define SYW_GCNT_SYNC_LATE        53
#define SYW_GCNT_SYNC_DUPLICATE   54
#define SYW_GCNT_SYNC_OVERLAP     55
#define SYW_GCNT_SYNC_MODE_DROP   56
#define SYW_GCNT_MARK_DUPLICATE   57
#define SYW_GCNT_MARK_OUT_OF_SEQ  58
#define SYW_GCNT_COUNT            59

/* interrupt status bits */
#define SYW_IRQ_SPILL         (1u << 0)
#define SYW_IRQ_LINK_EEP      (1u << 1)
#define SYW_IRQ_GUARD_DROP    (1u << 2)
#define SYW_IRQ_GUARD_CUT     (1u << 3)
#define SYW_IRQ_DRAIN         (1u << 4)
#define SYW_IRQ_TC_OUT_OF_SEQ (1u << 5)
#define SYW_IRQ_SYNC_LOST     (1u << 6)
#define SYW_IRQ_SYNC_GAINED   (1u << 7)
#define SYW_IRQ_WATCHDOG      (1u << 8)
#define SYW_IRQ_SLOT_RANGE    (1u << 9)
#define SYW_IRQ_PID_DROP      (1u << 10)
#define SYW_IRQ_TUN_RX_ERROR  (1u << 11)
#define SYW_IRQ_TUN_RX_GAP    (1u << 12)
#define SYW_IRQ_TUN_RX_DROP   (1u << 13)
#define SYW_IRQ_SWAP_DONE     (1u << 14)
#define SYW_IRQ_EPOCH         (1u << 15)
#define SYW_IRQ_ECC_CORRECTED (1u << 16)
#define SYW_IRQ_ECC_UNCORRECTABLE (1u << 17)
#define SYW_IRQ_MARK_LATE     (1u << 18)
#define SYW_IRQ_SYNC_OVERLAP  (1u << 19)

/* table windows */
#define SYW_ROUTE(a)          (0x1000u + 4u * (a))
#define SYW_ROUTE_DELETE      (1u << 28)
#define SYW_ROUTE_DISTRIBUTION (1u << 29)
#define SYW_ROUTE_VALID       (1u << 31)
#define SYW_SCHED_MASK(r)     (0x2000u + 8u * (r))
#define SYW_SCHED_PROTO(r)    (0x2004u + 8u * (r))
#define SYW_SCHED_PROTO_VALID (1u << 2)
#define SYW_SCHED_CLASS(r, g) (0x2400u + 0x10u * (r) + 4u * (g))
#define SYW_SCHED_CLASS_LINKS 6u
#define SYW_SCHED_CLASS_SHIFT(k) (4u * (k))
#define SYW_PIDMAP(i)         (0x3000u + 4u * (i))
#define SYW_PIDMAP_VALID      (1u << 2)
#define SYW_GMAP(i)           (0x3400u + 4u * (i))
#define SYW_GMAP_CLASS(v)     ((v) & 0x3u)
#define SYW_GMAP_VALID        (1u << 2)

#endif
