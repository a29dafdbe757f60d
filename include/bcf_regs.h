/* Bebhionn-CF register map, as seen from APB */
#ifndef BCF_REGS_H
#define BCF_REGS_H

/* Identification and bridge, APB domain */
#define BCF_REG_ID                      0x0000u
#define BCF_REG_BRIDGE                  0x0004u

#define BCF_ID_VALUE                    0xBCF00100u
#define BCF_ID_BLOCK_SHIFT              16u
#define BCF_ID_BLOCK_MASK               0xFFFF0000u
#define BCF_ID_VERSION_MASK             0x0000FFFFu
#define BCF_BRIDGE_CORE_READY           0x00000001u

/* Node, status and enable */
#define BCF_REG_NODE_CFG                0x0010u
#define BCF_REG_STATUS                  0x0014u
#define BCF_REG_CTRL                    0x0018u

#define BCF_NODE_CFG_NODE_SHIFT         0u
#define BCF_NODE_CFG_NODE_MASK          0x0000003Fu
#define BCF_NODE_CFG_INCARNATION_SHIFT  8u
#define BCF_NODE_CFG_INCARNATION_MASK   0x00000300u
#define BCF_STATUS_INIT_DONE            0x00000001u
#define BCF_STATUS_CONFIGURED           0x00000002u
#define BCF_CTRL_ENABLE                 0x00000001u

/* Modes */
#define BCF_REG_MODE                    0x0020u
#define BCF_REG_MODE_SHADOW             0x0024u
#define BCF_REG_LINK_MASK               0x0028u
#define BCF_REG_LINK_MASK_SHADOW        0x002Cu
#define BCF_REG_MODE_CTRL               0x0030u
#define BCF_REG_DRAIN_TIMEOUT           0x0034u

#define BCF_MODE_MODE_SHIFT             0u
#define BCF_MODE_MODE_MASK              0x00000001u
#define BCF_MODE_CLASSES8_SHIFT         1u
#define BCF_MODE_CLASSES8_MASK          0x00000002u
#define BCF_MODE_CREDIT_SHIFT           2u
#define BCF_MODE_CREDIT_MASK            0x0000000Cu
#define BCF_LINK_MASK_MASK              0x00000FFFu
#define BCF_MODE_CTRL_REQUEST           0x00000001u
#define BCF_MODE_CTRL_BUSY              0x00000100u
#define BCF_MODE_CTRL_FLUSHED           0x00000200u

#define BCF_MODE_FABRIC                 0u
#define BCF_MODE_MESH                   1u
#define BCF_CREDIT_1K                   0u
#define BCF_CREDIT_2K                   1u
#define BCF_CREDIT_4K                   2u

/* Timers and limits */
#define BCF_REG_REORDER_TIMEOUT         0x0040u
#define BCF_REG_KEEPALIVE_INTERVAL      0x0044u
#define BCF_REG_LINK_UP_WORDS           0x0048u
#define BCF_REG_GATHER_WAIT             0x004Cu
#define BCF_REG_REFRESH_PERIOD          0x0050u
#define BCF_REG_SLOW_THRESHOLD          0x0054u
#define BCF_REG_AGE_LIMIT               0x0058u
#define BCF_REG_WRITEOFF_LIMIT          0x005Cu
#define BCF_REG_CONTROL_BOUND           0x0060u
#define BCF_REG_FLOW_LIMIT              0x0064u
#define BCF_REG_IDLE_LIMIT              0x0068u
#define BCF_REG_VOQ_CAP                 0x006Cu

/* Admission, shares and rates per class c, drop precedence dp and port p */
#define BCF_REG_GUARANTEED(c)           (0x0080u + 4u * (c))
#define BCF_REG_SHARED_THRESHOLD(c, dp) (0x00A0u + 16u * (c) + 4u * (dp))
#define BCF_REG_PORT_RATE(p)            (0x0120u + 4u * (p))
#define BCF_REG_PORT_SHARE(p)           (0x0160u + 4u * (p))
#define BCF_REG_CLASS_WEIGHT(c)         (0x01A0u + 4u * (c))
#define BCF_REG_CLASS_STRICT            0x01C0u
#define BCF_REG_MCAST_SHARE             0x01C4u
#define BCF_REG_MCAST_RATE(c)           (0x01E0u + 4u * (c))

/* A rate unit is 1/65536 of a 128-byte beat per cycle, about 7.03 Mb/s at 450 MHz */
#define BCF_RATE_100G                   14222u
#define BCF_RATE_400G                   56889u

/* Field masks */
#define BCF_REORDER_TIMEOUT_MASK        0x0000FFFFu
#define BCF_KEEPALIVE_INTERVAL_MASK     0x0000FFFFu
#define BCF_LINK_UP_WORDS_MASK          0x000000FFu
#define BCF_GATHER_WAIT_MASK            0x00000FFFu
#define BCF_REFRESH_PERIOD_MASK         0x0000FFFFu
#define BCF_SLOW_THRESHOLD_MASK         0x000001FFu
#define BCF_AGE_LIMIT_MASK              0x000FFFFFu
#define BCF_WRITEOFF_LIMIT_MASK         0x000FFFFFu
#define BCF_CONTROL_BOUND_MASK          0x0000FFFFu
#define BCF_FLOW_LIMIT_MASK             0x000003FFu
#define BCF_IDLE_LIMIT_MASK             0x000FFFFFu
#define BCF_BUFFERS_MASK                0x00007FFFu
#define BCF_STORE_CELLS_MASK            0x00001FFFu
#define BCF_RATE_MASK                   0x0000FFFFu
#define BCF_CLASS_WEIGHT_MASK           0x000000FFu
#define BCF_CLASS_MASK                  0x000000FFu

/* Reset values */
#define BCF_NODE_CFG_RESET              0x00000000u
#define BCF_CTRL_RESET                  0x00000001u
#define BCF_MODE_RESET                  0x00000006u
#define BCF_MODE_SHADOW_RESET           0x00000006u
#define BCF_LINK_MASK_RESET             0x00000FFFu
#define BCF_LINK_MASK_SHADOW_RESET      0x00000FFFu
#define BCF_DRAIN_TIMEOUT_RESET         262144u
#define BCF_REORDER_TIMEOUT_RESET       2048u
#define BCF_KEEPALIVE_INTERVAL_RESET    64u
#define BCF_LINK_UP_WORDS_RESET         3u
#define BCF_GATHER_WAIT_RESET           64u
#define BCF_REFRESH_PERIOD_RESET        16384u
#define BCF_SLOW_THRESHOLD_RESET        16u
#define BCF_AGE_LIMIT_RESET             65536u
#define BCF_WRITEOFF_LIMIT_RESET        524288u
#define BCF_CONTROL_BOUND_RESET         5120u
#define BCF_FLOW_LIMIT_RESET            1023u
#define BCF_IDLE_LIMIT_RESET            131072u
#define BCF_VOQ_CAP_RESET               8192u
#define BCF_GUARANTEED_RESET            256u
#define BCF_SHARED_THRESHOLD_RESET(dp)  (24576u - 4096u * (dp))
#define BCF_PORT_RATE_RESET             0xFFFFu
#define BCF_PORT_SHARE_RESET            2048u
#define BCF_CLASS_WEIGHT_RESET          1u
#define BCF_CLASS_STRICT_RESET          0u
#define BCF_MCAST_SHARE_RESET           1024u
#define BCF_MCAST_RATE_RESET            4096u

/* Interrupts */
#define BCF_REG_IRQ_CAUSE               0x0200u
#define BCF_REG_IRQ_ENABLE              0x0204u
#define BCF_REG_IRQ_STATUS              0x0208u

#define BCF_IRQ_LINK_DOWN               (1u << 0)
#define BCF_IRQ_LINK_UP                 (1u << 1)
#define BCF_IRQ_MODE_DONE               (1u << 2)
#define BCF_IRQ_CRC_ERROR               (1u << 3)
#define BCF_IRQ_DROP                    (1u << 4)
#define BCF_IRQ_REORDER_SKIP            (1u << 5)
#define BCF_IRQ_REASM_DISCARD           (1u << 6)
#define BCF_IRQ_PEER_RESTART            (1u << 7)
#define BCF_IRQ_CREDIT_LOST             (1u << 8)
#define BCF_IRQ_ALL                     0x000001FFu
#define BCF_IRQ_CAUSE_RESET             0u
#define BCF_IRQ_ENABLE_RESET            0u

/* Link state */
#define BCF_REG_LINK_UP                 0x0210u
#define BCF_REG_LINK_XOFF               0x0214u
#define BCF_REG_READY_LO                0x0218u
#define BCF_REG_READY_HI                0x021Cu

#define BCF_LINK_UP_MASK                0x00000FFFu
#define BCF_LINK_XOFF_DATA_SHIFT        0u
#define BCF_LINK_XOFF_DATA_MASK         0x00000FFFu
#define BCF_LINK_XOFF_CTL_SHIFT         16u
#define BCF_LINK_XOFF_CTL_MASK          0x0FFF0000u

/* Table access */
#define BCF_REG_TBL_ID                  0x0300u
#define BCF_REG_TBL_INDEX               0x0304u
#define BCF_REG_TBL_DATA_LO             0x0308u
#define BCF_REG_TBL_DATA_HI             0x030Cu
#define BCF_REG_TBL_CMD                 0x0310u

#define BCF_TBL_ID_MASK                 0x000000FFu
#define BCF_TBL_INDEX_MASK              0x0000FFFFu
#define BCF_TBL_ID_RESET                0u
#define BCF_TBL_INDEX_RESET             0u
#define BCF_TBL_CMD_GO                  0x00000001u
#define BCF_TBL_CMD_WRITE               0x00000002u
#define BCF_TBL_CMD_BUSY                0x00000100u
#define BCF_TBL_CMD_ERROR               0x00000200u

#define BCF_TABLE_ING_COUNTERS          0x01u
#define BCF_TABLE_VOQ_STATE             0x02u
#define BCF_TABLE_GROUPS                0x03u
#define BCF_TABLE_LINK_COUNTERS         0x04u
#define BCF_TABLE_CTL_COUNTERS          0x05u
#define BCF_TABLE_EGR_COUNTERS          0x06u
#define BCF_TABLE_PORT_CREDIT           0x07u
#define BCF_TABLE_FLOW_STATE            0x08u

/* ING counters */
#define BCF_ING_PACKETS                 0x0000u
#define BCF_ING_BYTES                   0x0001u
#define BCF_ING_DROP_BAD_DESTINATION    0x0002u
#define BCF_ING_DROP_BAD_CLASS          0x0003u
#define BCF_ING_DROP_UNREADY            0x0004u
#define BCF_ING_DROP_CLOSED             0x0005u
#define BCF_ING_DROP_BAD_KEEP           0x0006u
#define BCF_ING_DROP_BAD_LENGTH         0x0007u
#define BCF_ING_DROP_ADMISSION          0x0008u
#define BCF_ING_DROP_BUFFER_CUT         0x0009u
#define BCF_ING_SCHED_CELLS             0x0030u
#define BCF_ING_SCHED_PICKS             0x0031u
#define BCF_ING_SCHED_JOBS              0x0032u
#define BCF_ING_SCHED_JOB_STOPS         0x0033u
#define BCF_ING_SCHED_PICK_CANCELS      0x0034u
#define BCF_ING_SCHED_REPORTS           0x0035u
#define BCF_ING_FLUSHED_PACKETS         0x0100u
#define BCF_ING_BUFFER_GAUGE            0x0101u
#define BCF_ING_GRANT_CELLS             0x0200u
#define BCF_ING_GRANTS_DROPPED          0x0201u
#define BCF_ING_RETURNED_CELLS          0x0202u
#define BCF_ING_RESTART_CLEARED_CELLS   0x0203u
#define BCF_ING_STATUS_SENT             0x0204u
#define BCF_ING_VECTORS_SENT            0x0205u
#define BCF_ING_GRANTS_UNKNOWN          0x0206u
#define BCF_ING_EVENTS_DROPPED          0x0207u
#define BCF_ING_BALANCE_OVERDRAWS       0x0208u
#define BCF_ING_BACKLOG_UNDERFLOWS      0x0209u
#define BCF_ING_STATUS_DEFERRED         0x020Au
#define BCF_ING_ELIG_DEFERRED           0x020Bu
#define BCF_ING_ELIG_SENT               0x020Cu
#define BCF_ING_MSGS_UNREACHED          0x020Du
#define BCF_ING_RETURN_CELLS_UNREACHED  0x020Eu
#define BCF_ING_MSGS_RESTARTED          0x020Fu
#define BCF_ING_UNICAST_CELLS           0x0300u
#define BCF_ING_MCAST_CELLS             0x0301u
#define BCF_ING_MCAST_COPIES_DROPPED    0x0302u
#define BCF_ING_MCAST_EMPTY_GROUP       0x0303u

/* Entry fields take the 64-bit entry, TBL_DATA_HI in the upper half */

/* VOQ_STATE, indexed by queue number */
#define BCF_VOQ_INDEX(node, port, tc)   (((node) << 7) | ((port) << 3) | (tc))
#define BCF_MCAST_QUEUE(tc)             (0x2000u + (tc))
#define BCF_VOQ_STATE_BACKLOG(e)        ((unsigned)((e) & 0xFFFFFFu))
#define BCF_VOQ_STATE_BALANCE(e)        ((unsigned)(((e) >> 24) & 0x3FFu))
#define BCF_VOQ_STATE_STATUS(e)         ((unsigned)(((e) >> 34) & 0x3u))
#define BCF_VOQ_STATE_RECEIVED(e)       ((unsigned)(((e) >> 36) & 0x3FFu))
#define BCF_VOQ_STATE_OVER_CAP(e)       ((unsigned)(((e) >> 46) & 0x1u))
#define BCF_VOQ_STATE_CLOSED(e)         ((unsigned)(((e) >> 47) & 0x1u))
#define BCF_VOQ_STATE_BUFFERS(e)        ((unsigned)(((e) >> 48) & 0x7FFFu))

#define BCF_STATUS_OFF                  0u
#define BCF_STATUS_SLOW                 1u
#define BCF_STATUS_NORMAL               2u

/* GROUPS, indexed by group, bit n of the entry for node n */
#define BCF_GROUP_COUNT                 4096u

/* LINK counters per link l, with 12 for spray */
#define BCF_LINK_INDEX(l, k)            (((l) << 8) | (k))
#define BCF_LINK_SPRAY                  12u
#define BCF_LINK_DATA_SENT              0x00u
#define BCF_LINK_CTL_SENT               0x01u
#define BCF_LINK_LCW_SENT               0x02u
#define BCF_LINK_DATA_RECEIVED          0x03u
#define BCF_LINK_CTL_RECEIVED           0x04u
#define BCF_LINK_LCW_RECEIVED           0x05u
#define BCF_LINK_CELL_CRC_ERRORS        0x06u
#define BCF_LINK_LCW_CRC_ERRORS         0x07u
#define BCF_LINK_CUT_SHORT              0x08u
#define BCF_LINK_FRAMING_ERRORS         0x09u
#define BCF_LINK_RX_FIFO_FULL           0x0Au
#define BCF_LINK_DOWN_EVENTS            0x0Bu
#define BCF_LINK_UP_EVENTS              0x0Cu
#define BCF_LINK_KEEPALIVE_MISSES       0x0Du
#define BCF_LINK_CTL_AGED               0x0Eu
#define BCF_LINK_REACH                  0x80u
#define BCF_LINK_STATE                  0x81u
#define BCF_SPRAY_DATA_NO_LINK          0x00u
#define BCF_SPRAY_CTL_NO_LINK           0x01u
#define BCF_SPRAY_DATA_DROPPED_DOWN     0x0Cu
#define BCF_SPRAY_CTL_DROPPED_DOWN      0x0Du
#define BCF_SPRAY_FLUSHED               0x0Eu
#define BCF_SPRAY_CTL_AGED              0x0Fu

#define BCF_LINK_STATE_UP               0x01u
#define BCF_LINK_STATE_XOFF_DATA_IN     0x02u
#define BCF_LINK_STATE_XOFF_CTL_IN      0x04u
#define BCF_LINK_STATE_XOFF_DATA_OUT    0x08u
#define BCF_LINK_STATE_XOFF_CTL_OUT     0x10u

/* CTL counters */
#define BCF_CTL_CELLS_SENT              0x0000u
#define BCF_CTL_MESSAGES_SENT           0x0001u
#define BCF_CTL_CELLS_RECEIVED          0x0002u
#define BCF_CTL_GRANTS_RECEIVED         0x0003u
#define BCF_CTL_RETURNS_RECEIVED        0x0004u
#define BCF_CTL_STATUS_RECEIVED         0x0005u
#define BCF_CTL_VECTORS_RECEIVED        0x0006u
#define BCF_CTL_DROP_STALE_INC          0x0007u
#define BCF_CTL_DROP_DST_INC            0x0008u
#define BCF_CTL_DROP_OTHER_NODE         0x0009u
#define BCF_CTL_DROP_BAD_LENGTH         0x000Au
#define BCF_CTL_DROP_MALFORMED          0x000Bu
#define BCF_CTL_DROP_GATHER_FULL        0x000Cu
#define BCF_CTL_PEER_RESTARTS           0x000Du
#define BCF_CTL_RESTART_DISCARDS        0x000Eu
#define BCF_CTL_DROP_DISABLED           0x000Fu
#define BCF_CTL_DROP_UNSENT             0x0010u
#define BCF_CTL_DROP_RX_FULL            0x0011u
#define BCF_CTL_DROP_RX_AGED            0x0012u
#define BCF_CTL_PEER_INC(node)          (0x0100u + (node))
#define BCF_CTL_PEER_INC_VALUE(e)       ((unsigned)((e) & 0x3u))
#define BCF_CTL_PEER_INC_KNOWN(e)       ((unsigned)(((e) >> 2) & 0x1u))

/* EGR counters */
#define BCF_EGR_CELLS_RECEIVED          0x0000u
#define BCF_EGR_DROP_INCARNATION        0x0001u
#define BCF_EGR_DROP_OTHER_NODE         0x0002u
#define BCF_EGR_DROP_SOURCE_RANGE       0x0003u
#define BCF_EGR_DROP_STALE              0x0004u
#define BCF_EGR_DROP_DUPLICATE          0x0005u
#define BCF_EGR_DROP_DISABLED           0x0006u
#define BCF_EGR_SKIP_TIMEOUT            0x0007u
#define BCF_EGR_SKIP_BEYOND             0x0008u
#define BCF_EGR_EMPTY_MCAST_FULL        0x0009u
#define BCF_EGR_EMPTY_STORE_FULL        0x000Au
#define BCF_EGR_RESTART_FREED           0x000Bu
#define BCF_EGR_STORE_GAUGE             0x000Cu
#define BCF_EGR_PACKETS_SENT            0x0100u
#define BCF_EGR_BYTES_SENT              0x0101u
#define BCF_EGR_MCAST_PACKETS_SENT      0x0102u
#define BCF_EGR_DISCARD_GAP             0x0103u
#define BCF_EGR_DISCARD_BAD_HEADER      0x0104u
#define BCF_EGR_DISCARD_IDLE            0x0105u
#define BCF_EGR_DISCARD_RESTART         0x0106u
#define BCF_EGR_PORT_PACKETS(p)         (0x0110u + (p))
#define BCF_EGR_PORT_BYTES(p)           (0x0120u + (p))
#define BCF_EGR_GRANTS_ISSUED           0x0200u
#define BCF_EGR_LOST_WRITEOFFS          0x0201u
#define BCF_EGR_BACKSTOP_WRITEOFFS      0x0202u
#define BCF_EGR_EXTRA_GRANTS            0x0203u
#define BCF_EGR_EXCESS_RETURNS          0x0204u
#define BCF_EGR_RESTART_WRITEOFFS       0x0205u

/* Gauges with free count in [15:0] and used count in [47:32] */
#define BCF_GAUGE_FREE(e)               ((unsigned)((e) & 0xFFFFu))
#define BCF_GAUGE_USED(e)               ((unsigned)(((e) >> 32) & 0xFFFFu))

/* PORT_CREDIT, bit 15 of the index reads the snapshot */
#define BCF_PORT_CREDIT_INDEX(p, k)     (((p) << 3) | (k))
#define BCF_PORT_CREDIT_SNAPSHOT        0x8000u
#define BCF_PORT_CREDIT_TAKE_SNAPSHOT   0xFFFFu
#define BCF_PORT_CREDIT_ISSUED          0u
#define BCF_PORT_CREDIT_CONSUMED        1u
#define BCF_PORT_CREDIT_RETURNED        2u
#define BCF_PORT_CREDIT_WRITTEN_OFF     3u
#define BCF_PORT_CREDIT_OUTSTANDING     4u
#define BCF_PORT_CREDIT_LATE            5u
#define BCF_PORT_CREDIT_STORE_USED      6u
#define BCF_PORT_CREDIT_RESERVE_LEFT    7u

/* FLOW_STATE, indexed by flow number */
#define BCF_FLOW_INDEX(src, port, tc)   (((src) << 7) | ((port) << 3) | (tc))
#define BCF_FLOW_STATE_STATUS(e)        ((unsigned)((e) & 0x3u))
#define BCF_FLOW_STATE_BACKLOG_KNOWN(e) ((unsigned)(((e) >> 2) & 0x1u))
#define BCF_FLOW_STATE_BACKLOG(e)       ((unsigned)(((e) >> 3) & 0x1FFu))
#define BCF_FLOW_STATE_GRANT_COUNT(e)   ((unsigned)(((e) >> 12) & 0x3FFu))
#define BCF_FLOW_STATE_OUTSTANDING(e)   ((unsigned)(((e) >> 22) & 0x3FFu))
#define BCF_FLOW_STATE_OPEN(e)          ((unsigned)(((e) >> 32) & 0x1u))

#endif
