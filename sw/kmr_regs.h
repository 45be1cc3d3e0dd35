#ifndef KMR_REGS_H
#define KMR_REGS_H

/* registers of the bridge APB4 port, byte offsets, every register 32 bits */

/* identification */
#define KMR_REG_ID                    0x000u
#define KMR_REG_ID_RESET              0x4B4D0100u
#define KMR_ID_MINOR_SHIFT            0
#define KMR_ID_MINOR_MASK             0x000000FFu
#define KMR_ID_MAJOR_SHIFT            8
#define KMR_ID_MAJOR_MASK             0x0000FF00u
#define KMR_ID_MAGIC_SHIFT            16
#define KMR_ID_MAGIC_MASK             0xFFFF0000u
#define KMR_ID_MAGIC                  0x4B4Du

/* the reset value adds the socket number */
#define KMR_REG_PARAM                 0x004u
#define KMR_REG_PARAM_RESET           0x00084430u
#define KMR_PARAM_SOCKET_SHIFT        0
#define KMR_PARAM_SOCKET_MASK         0x00000003u
#define KMR_PARAM_LINKS_SHIFT         4
#define KMR_PARAM_LINKS_MASK          0x000000F0u
#define KMR_PARAM_CLUSTERS_SHIFT      8
#define KMR_PARAM_CLUSTERS_MASK       0x00000F00u
#define KMR_PARAM_SLICES_SHIFT        12
#define KMR_PARAM_SLICES_MASK         0x0000F000u
#define KMR_PARAM_CORES_SHIFT         16
#define KMR_PARAM_CORES_MASK          0x000F0000u

/* status */
#define KMR_REG_STATUS                0x008u
#define KMR_REG_STATUS_RESET          0x00000000u
#define KMR_STATUS_SWEEP_DONE_SHIFT   0
#define KMR_STATUS_SWEEP_DONE_MASK    0x00000001u
#define KMR_STATUS_HOME_OPEN_SHIFT    1
#define KMR_STATUS_HOME_OPEN_MASK     0x00000002u
#define KMR_STATUS_LINK_UP_SHIFT      4
#define KMR_STATUS_LINK_UP_MASK       0x00000070u
#define KMR_STATUS_LINK_DOWN_SHIFT    8
#define KMR_STATUS_LINK_DOWN_MASK     0x00000700u
#define KMR_STATUS_CLEANUP_DONE_SHIFT 16
#define KMR_STATUS_CLEANUP_DONE_MASK  0x00070000u

/* timeouts in cycles, TO_CORE >= 4000, TO_SNOOP >= TO_CORE + 4000, TO_REQ >= TO_SNOOP + 4000 */
#define KMR_REG_TO_CORE               0x010u
#define KMR_REG_TO_CORE_RESET         16384u
#define KMR_REG_TO_SNOOP              0x014u
#define KMR_REG_TO_SNOOP_RESET        24576u
#define KMR_REG_TO_REQ                0x018u
#define KMR_REG_TO_REQ_RESET          32768u
#define KMR_TO_VALUE_SHIFT            0
#define KMR_TO_VALUE_MASK             0x000FFFFFu
#define KMR_TO_MIN                    4000u
#define KMR_TO_GAP                    4000u

/* a field of 0 selects the default in brackets */
#define KMR_REG_LINK_TIMEOUT          0x01Cu
#define KMR_REG_LINK_TIMEOUT_RESET    0x00000000u
#define KMR_LINK_TIMEOUT_REPLAY_SHIFT  0
#define KMR_LINK_TIMEOUT_REPLAY_MASK   0x0000FFFFu
#define KMR_LINK_TIMEOUT_REPLAY_ZERO   1024u
#define KMR_LINK_TIMEOUT_RETRAIN_SHIFT 16
#define KMR_LINK_TIMEOUT_RETRAIN_MASK  0xFFFF0000u
#define KMR_LINK_TIMEOUT_RETRAIN_ZERO  4096u

/* 0 stops the scrubber */
#define KMR_REG_SCRUB                 0x020u
#define KMR_REG_SCRUB_RESET           1024u
#define KMR_SCRUB_INTERVAL_SHIFT      0
#define KMR_SCRUB_INTERVAL_MASK       0x00FFFFFFu

/* units of 4,096 cycles, at least 18 x REPLAY + 2 x RETRAIN + 4,096 cycles, never 0 */
#define KMR_REG_HOLD                  0x024u
#define KMR_REG_HOLD_RESET            128u
#define KMR_HOLD_VALUE_SHIFT          0
#define KMR_HOLD_VALUE_MASK           0x0000FFFFu
#define KMR_HOLD_UNIT_CYCLES          4096u

/* bits can be cleared only, a cleared bit contains its link until reset */
#define KMR_REG_LINK_ENABLE           0x028u
#define KMR_REG_LINK_ENABLE_RESET     0x00000007u
#define KMR_LINK_ENABLE_SHIFT         0
#define KMR_LINK_ENABLE_MASK          0x00000007u

/* interrupt, one bit per error class */
#define KMR_REG_IRQ_ENABLE            0x030u
#define KMR_REG_IRQ_ENABLE_RESET      0x00000000u
#define KMR_REG_IRQ_STATUS            0x034u
#define KMR_REG_IRQ_STATUS_RESET      0x00000000u
#define KMR_IRQ_CLASSES_SHIFT         0
#define KMR_IRQ_CLASSES_MASK          0x00000FFFu

/* containment, core k of cluster c at bit 8c + k */
#define KMR_REG_CONTAIN_CORE          0x040u
#define KMR_REG_CONTAIN_CORE_RESET    0x00000000u
#define KMR_CONTAIN_CORE_BIT(c, k)    (1u << (8u * (c) + (k)))

#define KMR_REG_CONTAIN_LINK          0x044u
#define KMR_REG_CONTAIN_LINK_RESET    0x00000000u
#define KMR_CONTAIN_LINK_CONTAINED_SHIFT   0
#define KMR_CONTAIN_LINK_CONTAINED_MASK    0x00000007u
#define KMR_CONTAIN_LINK_BY_TIMEOUT_SHIFT  4
#define KMR_CONTAIN_LINK_BY_TIMEOUT_MASK   0x00000070u
#define KMR_CONTAIN_LINK_BY_INIT_SHIFT     8
#define KMR_CONTAIN_LINK_BY_INIT_MASK      0x00000700u
#define KMR_CONTAIN_LINK_BY_SOFTWARE_SHIFT 12
#define KMR_CONTAIN_LINK_BY_SOFTWARE_MASK  0x00007000u

/* error injection, BIT below 44 for the snoop filter and below 37 for the directory */
#define KMR_REG_INJECT                0x050u
#define KMR_REG_INJECT_RESET          0x00000000u
#define KMR_INJECT_ARM_SHIFT          0
#define KMR_INJECT_ARM_MASK           0x00000001u
#define KMR_INJECT_TARGET_SHIFT       1
#define KMR_INJECT_TARGET_MASK        0x00000002u
#define KMR_INJECT_TARGET_SF          0u
#define KMR_INJECT_TARGET_DIR         1u
#define KMR_INJECT_DOUBLE_SHIFT       2
#define KMR_INJECT_DOUBLE_MASK        0x00000004u
#define KMR_INJECT_SLICE_SHIFT        4
#define KMR_INJECT_SLICE_MASK         0x00000030u
#define KMR_INJECT_CLUSTER_SHIFT      6
#define KMR_INJECT_CLUSTER_MASK       0x000000C0u
#define KMR_INJECT_BIT_SHIFT          8
#define KMR_INJECT_BIT_MASK           0x00003F00u
#define KMR_INJECT_SF_ENTRY_BITS      44u
#define KMR_INJECT_DIR_ENTRY_BITS     37u

/* performance counters, CLEAR reads as 0 */
#define KMR_REG_PERF_CTRL             0x060u
#define KMR_REG_PERF_CTRL_RESET       0x00000000u
#define KMR_PERF_CTRL_RUN_SHIFT       0
#define KMR_PERF_CTRL_RUN_MASK        0x00000001u
#define KMR_PERF_CTRL_CLEAR_SHIFT     1
#define KMR_PERF_CTRL_CLEAR_MASK      0x00000002u
#define KMR_REG_PERF_CYCLES           0x064u
#define KMR_REG_PERF_CYCLES_RESET     0x00000000u
#define KMR_REG_PERF_LOOKUP(k)        (0x070u + 4u * (k))
#define KMR_REG_PERF_LOOKUP_RESET     0x00000000u
#define KMR_PERF_PORTS                4u

/* error classes */
#define KMR_ERR_SF_CE                 0u
#define KMR_ERR_SF_UE                 1u
#define KMR_ERR_DIR_CE                2u
#define KMR_ERR_DIR_UE                3u
#define KMR_ERR_LINK_REPLAY           4u
#define KMR_ERR_LINK_RETRAIN          5u
#define KMR_ERR_LINK_DOWN             6u
#define KMR_ERR_PROTOCOL              7u
#define KMR_ERR_TIMEOUT               8u
#define KMR_ERR_MEM                   9u
#define KMR_ERR_POISON                10u
#define KMR_ERR_CONTAIN               11u
#define KMR_ERR_CLASSES               12u

/* error log of class n, writing 1 to VALID clears the whole log */
#define KMR_REG_LOG_STATUS(n)         (0x100u + 16u * (n))
#define KMR_REG_LOG_ADDR_LO(n)        (0x104u + 16u * (n))
#define KMR_REG_LOG_ADDR_HI(n)        (0x108u + 16u * (n))
#define KMR_REG_LOG_INFO(n)           (0x10Cu + 16u * (n))
#define KMR_REG_LOG_RESET             0x00000000u
#define KMR_LOG_STATUS_VALID_SHIFT    0
#define KMR_LOG_STATUS_VALID_MASK     0x00000001u
#define KMR_LOG_STATUS_OVERFLOW_SHIFT 1
#define KMR_LOG_STATUS_OVERFLOW_MASK  0x00000002u
#define KMR_LOG_STATUS_COUNT_SHIFT    16
#define KMR_LOG_STATUS_COUNT_MASK     0xFFFF0000u
#define KMR_LOG_ADDR_HI_SHIFT         0
#define KMR_LOG_ADDR_HI_MASK          0x000000FFu

#define KMR_LOG_INFO_SLICE_SHIFT      0
#define KMR_LOG_INFO_SLICE_MASK       0x00000003u
#define KMR_LOG_INFO_CLUSTER_SHIFT    2
#define KMR_LOG_INFO_CLUSTER_MASK     0x0000000Cu
#define KMR_LOG_INFO_CORE_SHIFT       4
#define KMR_LOG_INFO_CORE_MASK        0x00000070u
#define KMR_LOG_INFO_LINK_SHIFT       7
#define KMR_LOG_INFO_LINK_MASK        0x00000180u
#define KMR_LOG_INFO_WAY_SHIFT        9
#define KMR_LOG_INFO_WAY_MASK         0x00003E00u
#define KMR_LOG_INFO_SET_SHIFT        14
#define KMR_LOG_INFO_SET_MASK         0x03FFC000u
#define KMR_LOG_INFO_DETAIL_SHIFT     26
#define KMR_LOG_INFO_DETAIL_MASK      0x0C000000u
#define KMR_LOG_INFO_PORT_SHIFT       28
#define KMR_LOG_INFO_PORT_MASK        0x10000000u

/* DETAIL values */
#define KMR_DETAIL_TIMEOUT_CORE       0u
#define KMR_DETAIL_TIMEOUT_SOCKET     1u
#define KMR_DETAIL_TIMEOUT_REQUEST    2u
#define KMR_DETAIL_REPLAY_DROP        0u
#define KMR_DETAIL_REPLAY_START       1u
#define KMR_DETAIL_MEM_READ           0u
#define KMR_DETAIL_MEM_WRITE          1u
#define KMR_DETAIL_CONTAIN_CORE       0u
#define KMR_DETAIL_CONTAIN_LINK       1u
#define KMR_DETAIL_POISON_MEMORY      0u
#define KMR_DETAIL_POISON_CLUSTER     1u
#define KMR_DETAIL_POISON_LINK        2u
#define KMR_DETAIL_POISON_LOST        3u

#endif
