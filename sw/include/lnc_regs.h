/* Leticia-NoC tile registers */

#ifndef LNC_REGS_H
#define LNC_REGS_H

/* Register offsets */
#define LNC_ID                0x000u
#define LNC_TILE_INFO         0x004u
#define LNC_BUILD_INFO        0x008u
#define LNC_ROUTE_CFG         0x010u
#define LNC_BIST_CFG          0x014u
#define LNC_LINK_CFG          0x018u
#define LNC_ERROR_WINDOW      0x01Cu
#define LNC_NI_TIMEOUT        0x020u
#define LNC_STREAM_CFG        0x030u
#define LNC_STREAM_CREDITS    0x034u
#define LNC_STREAM_TIMEOUT    0x038u
#define LNC_FAULT_MAP         0x040u
#define LNC_FAULT_SET         0x044u
#define LNC_FAULT_STATUS      0x04Cu
#define LNC_FAULT_ENABLE      0x050u
#define LNC_SLOT_STATUS(p)    (0x080u + 4u * (p))
#define LNC_VC_DEPTH(p, n)    (0x0A0u + 0x10u * (p) + 4u * (n))
#define LNC_CNT_CRC_ERROR     0x100u
#define LNC_CNT_REPLAY        0x104u
#define LNC_CNT_CORRECTED     0x108u
#define LNC_CNT_POISONED      0x10Cu
#define LNC_CNT_LINK_DEATH    0x110u
#define LNC_CNT_DECERR        0x114u
#define LNC_CNT_SLVERR        0x118u
#define LNC_CNT_TIMEOUT       0x11Cu
#define LNC_STREAM_STATUS(c)  (0x200u + 4u * (c))
#define LNC_STREAM_SENT(c)    (0x240u + 4u * (c))
#define LNC_STREAM_NOTICES(c) (0x280u + 4u * (c))
#define LNC_STREAM_SKIPPED(c) (0x2C0u + 4u * (c))
#define LNC_STREAM_DROPPED(c) (0x300u + 4u * (c))
#define LNC_CNT_PROBE         0x160u
#define LNC_CNT_NACK          0x164u
#define LNC_CNT_KILL          0x168u
#define LNC_CNT_NOTICE        0x16Cu
#define LNC_CNT_DROPPED       0x170u
#define LNC_CNT_LATE          0x174u
#define LNC_CNT(i)            ((i) < 8u ? 0x100u + 4u * (i) : 0x160u + 4u * ((i) - 8u))
#define LNC_CNT_CLEAR         0x120u
#define LNC_CNT_THRESHOLD     0x124u
#define LNC_INT_STATUS        0x140u
#define LNC_INT_ENABLE        0x144u

/* Counts */
#define LNC_PORTS             5u
#define LNC_VC_DEPTH_REGS     3u
#define LNC_COUNTERS          13u

/* ID */
#define LNC_ID_RESET          0x4C4E0001u
#define LNC_ID_BLOCK_SHIFT    16u
#define LNC_ID_BLOCK_MASK     0xFFFF0000u
#define LNC_ID_MAJOR_SHIFT    8u
#define LNC_ID_MAJOR_MASK     0x0000FF00u
#define LNC_ID_MINOR_SHIFT    0u
#define LNC_ID_MINOR_MASK     0x000000FFu

/* TILE_INFO */
#define LNC_TILE_INFO_STREAM_SHIFT     16u
#define LNC_TILE_INFO_STREAM_MASK      0x00010000u
#define LNC_TILE_INFO_MESH_Y_M1_SHIFT  12u
#define LNC_TILE_INFO_MESH_Y_M1_MASK   0x0000F000u
#define LNC_TILE_INFO_MESH_X_M1_SHIFT  8u
#define LNC_TILE_INFO_MESH_X_M1_MASK   0x00000F00u
#define LNC_TILE_INFO_Y_SHIFT          4u
#define LNC_TILE_INFO_Y_MASK           0x000000F0u
#define LNC_TILE_INFO_X_SHIFT          0u
#define LNC_TILE_INFO_X_MASK           0x0000000Fu

/* BUILD_INFO, reset value with the default parameters */
#define LNC_BUILD_INFO_RESET_DEFAULT   0x0408E100u
#define LNC_BUILD_INFO_RVC_DEPTH_SHIFT 24u
#define LNC_BUILD_INFO_RVC_DEPTH_MASK  0x1F000000u
#define LNC_BUILD_INFO_VC_DEPTH_SHIFT  16u
#define LNC_BUILD_INFO_VC_DEPTH_MASK   0x001F0000u
#define LNC_BUILD_INFO_NUM_RVC_SHIFT   14u
#define LNC_BUILD_INFO_NUM_RVC_MASK    0x0000C000u
#define LNC_BUILD_INFO_NUM_VC_SHIFT    12u
#define LNC_BUILD_INFO_NUM_VC_MASK     0x00003000u
#define LNC_BUILD_INFO_FLIT_W_SHIFT    0u
#define LNC_BUILD_INFO_FLIT_W_MASK     0x000003FFu

/* ROUTE_CFG; a K above LNC_ROUTE_CFG_K_MAX is refused with PSLVERR */
#define LNC_ROUTE_CFG_RESET               0x00402680u
#define LNC_ROUTE_CFG_BACKOFF_LIMIT_SHIFT 16u
#define LNC_ROUTE_CFG_BACKOFF_LIMIT_MASK  0x00FF0000u
#define LNC_ROUTE_CFG_K_SHIFT             12u
#define LNC_ROUTE_CFG_K_MASK              0x00007000u
#define LNC_ROUTE_CFG_K_MAX               4u
#define LNC_ROUTE_CFG_DETOUR_LIMIT_SHIFT  8u
#define LNC_ROUTE_CFG_DETOUR_LIMIT_MASK   0x00000F00u
#define LNC_ROUTE_CFG_PROBE_TTL_SHIFT     0u
#define LNC_ROUTE_CFG_PROBE_TTL_MASK      0x000000FFu

/* BIST_CFG */
#define LNC_BIST_CFG_RESET                0x00100400u
#define LNC_BIST_CFG_ENABLE_SHIFT         31u
#define LNC_BIST_CFG_ENABLE_MASK          0x80000000u
#define LNC_BIST_CFG_RETENTION_SHIFT      16u
#define LNC_BIST_CFG_RETENTION_MASK       0x00FF0000u
#define LNC_BIST_CFG_PERIOD_SHIFT         0u
#define LNC_BIST_CFG_PERIOD_MASK          0x0000FFFFu

/* LINK_CFG */
#define LNC_LINK_CFG_RESET                   0x00101840u
#define LNC_LINK_CFG_ERROR_THRESHOLD_SHIFT   16u
#define LNC_LINK_CFG_ERROR_THRESHOLD_MASK    0x00FF0000u
#define LNC_LINK_CFG_REPLAY_TIMEOUT_SHIFT    8u
#define LNC_LINK_CFG_REPLAY_TIMEOUT_MASK     0x0000FF00u
#define LNC_LINK_CFG_HEARTBEAT_TIMEOUT_SHIFT 0u
#define LNC_LINK_CFG_HEARTBEAT_TIMEOUT_MASK  0x000000FFu

/* ERROR_WINDOW and NI_TIMEOUT */
#define LNC_ERROR_WINDOW_RESET        0x00001000u
#define LNC_ERROR_WINDOW_SHIFT        0u
#define LNC_ERROR_WINDOW_MASK         0x0000FFFFu
#define LNC_NI_TIMEOUT_RESET          0x00001000u
#define LNC_NI_TIMEOUT_SHIFT          0u
#define LNC_NI_TIMEOUT_MASK           0x0000FFFFu

/* FAULT_MAP, one bit per mesh port (0 north, 1 east, 2 south, 3 west) */
#define LNC_FAULT_MAP_ROUTER_DEAD_SHIFT           24u
#define LNC_FAULT_MAP_ROUTER_DEAD_MASK            0x01000000u
#define LNC_FAULT_MAP_OWN_DEAD_SHIFT              20u
#define LNC_FAULT_MAP_OWN_DEAD_MASK               0x00F00000u
#define LNC_FAULT_MAP_NEIGHBOR_ROUTER_DEAD_SHIFT  16u
#define LNC_FAULT_MAP_NEIGHBOR_ROUTER_DEAD_MASK   0x000F0000u
#define LNC_FAULT_MAP_NEIGHBOR_DEAD_SHIFT         0u
#define LNC_FAULT_MAP_NEIGHBOR_DEAD_MASK          0x0000FFFFu
#define LNC_FAULT_MAP_NEIGHBOR_DEAD_BIT(p, q)     (1u << (4u * (p) + (q)))

/* FAULT_SET */
#define LNC_FAULT_SET_RESET           0x00000000u
#define LNC_FAULT_SET_LINK_DEAD_SHIFT 0u
#define LNC_FAULT_SET_LINK_DEAD_MASK  0x0000000Fu

/* FAULT_STATUS (write 1 to clear) and FAULT_ENABLE */
#define LNC_FAULT_STATUS_RESET        0x00000000u
#define LNC_FAULT_CHANGED             (1u << 0)

/* SLOT_STATUS */
#define LNC_SLOT_STATUS_RESET              0x00000002u
#define LNC_SLOT_STATUS_PORT_FAILED_SHIFT  31u
#define LNC_SLOT_STATUS_PORT_FAILED_MASK   0x80000000u
#define LNC_SLOT_STATUS_RETIRED_SHIFT      8u
#define LNC_SLOT_STATUS_RETIRED_MASK       0x0000FF00u
#define LNC_SLOT_STATUS_SPARES_FREE_SHIFT  0u
#define LNC_SLOT_STATUS_SPARES_FREE_MASK   0x00000007u

/* VC_DEPTH, field i holds VC 4n + i */
#define LNC_VC_DEPTH_SHIFT(i)         (8u * (i))
#define LNC_VC_DEPTH_MASK(i)          (0x1Fu << (8u * (i)))

/* Counters */
#define LNC_CNT_CLEAR_MASK            0x0003FFFFu
#define LNC_CNT_CLEAR_BIT(i)          ((i) < 13u ? 1u << (i) : 1u << ((i) + 3u))
#define LNC_CNT_CLEAR_STREAM_SENT     (1u << 13)
#define LNC_CNT_CLEAR_STREAM_NOTICES  (1u << 14)
#define LNC_CNT_CLEAR_STREAM_SKIPPED  (1u << 15)
#define LNC_CNT_CLEAR_STREAM_DROPPED  (1u << 17)
#define LNC_CNT_THRESHOLD_RESET       0xFFFFFFFFu
#define LNC_CNT_MAX                   0xFFFFFFFFu

/* INT_STATUS (write 1 to clear) and INT_ENABLE */
#define LNC_INT_RESET                 0x00000000u
#define LNC_INT_MASK                  0x0000001Fu
#define LNC_INT_LINK_DIED             (1u << 0)
#define LNC_INT_PORT_FAILED           (1u << 1)
#define LNC_INT_SLOT_RETIRED          (1u << 2)
#define LNC_INT_COUNTER_LIMIT         (1u << 3)
#define LNC_INT_NI_TIMEOUT            (1u << 4)

/* STREAM_CFG, STREAM_CREDITS, STREAM_TIMEOUT and STREAM_STATUS (stream build) */
#define LNC_STREAM_CFG_SEGMENT_LEN_SHIFT    0u
#define LNC_STREAM_CFG_SEGMENT_LEN_MASK     0x0000001Fu
#define LNC_STREAM_CREDITS_SHIFT            0u
#define LNC_STREAM_CREDITS_MASK             0x0000001Fu
#define LNC_STREAM_TIMEOUT_RESET            0x00000000u
#define LNC_STREAM_TIMEOUT_SHIFT            0u
#define LNC_STREAM_TIMEOUT_MASK             0x0000FFFFu
#define LNC_STREAM_STATUS_RECV_SEQ_SHIFT    24u
#define LNC_STREAM_STATUS_RECV_SEQ_MASK     0xFF000000u
#define LNC_STREAM_STATUS_SEND_SEQ_SHIFT    16u
#define LNC_STREAM_STATUS_SEND_SEQ_MASK     0x00FF0000u
#define LNC_STREAM_STATUS_CREDITS_SHIFT     8u
#define LNC_STREAM_STATUS_CREDITS_MASK      0x00001F00u
#define LNC_STREAM_STATUS_GAP               (1u << 1)
#define LNC_STREAM_STATUS_UNREACHABLE       (1u << 0)

#endif
