/* verdigris-cc register map */
#ifndef VG_REGS_H
#define VG_REGS_H

/* Block registers */
#define VG_ID                 0x0000u
#define VG_VERSION            0x0004u
#define VG_NUM_QP             0x0008u
#define VG_STATUS             0x000Cu
#define VG_IRQ_STATUS         0x0010u
#define VG_IRQ_ENABLE         0x0014u
#define VG_TIME_LO            0x0018u
#define VG_TIME_HI            0x001Cu
#define VG_CMD                0x0040u
#define VG_CMD_QPN            0x0044u
#define VG_CMD_STATUS         0x0048u
#define VG_CMD_DATA(w)        (0x0050u + 4u * (w))
#define VG_COMMIT             0x0080u
#define VG_COMMIT_STATUS      0x0084u

#define VG_ID_VALUE           0x56474343u
#define VG_VERSION_VALUE      0x00010000u
#define VG_CMD_DATA_WORDS     5u

/* STATUS */
#define VG_STATUS_INIT_DONE   (1u << 0)
#define VG_STATUS_CMD_BUSY    (1u << 1)
#define VG_STATUS_COMMIT_BUSY (1u << 2)

/* IRQ_STATUS and IRQ_ENABLE */
#define VG_IRQ_CMD_DONE       (1u << 0)
#define VG_IRQ_COMMIT_DONE    (1u << 1)
#define VG_IRQ_CNP_OVERFLOW   (1u << 4)
#define VG_IRQ_CNP_QUEUE_FULL (1u << 5)
#define VG_IRQ_BAD_QPN        (1u << 6)
#define VG_IRQ_NOT_CREATED    (1u << 7)
#define VG_IRQ_ALL            0xF3u

/* TIME_HI */
#define VG_TIME_HI_MASK       0x0000FFFFu

/* CMD */
#define VG_CMD_OP_SHIFT       0
#define VG_CMD_OP_MASK        0x0000000Fu
#define VG_CMD_CLASS_SHIFT    8
#define VG_CMD_CLASS_MASK     0x00000700u
#define VG_CMD_WORD(op, tc)   (((unsigned)(op) & 0xFu) | (((unsigned)(tc) & 0x7u) << 8))

/* Opcodes */
#define VG_OP_CREATE          1u
#define VG_OP_DESTROY         2u
#define VG_OP_CTX_READ        3u
#define VG_OP_CTX_WRITE       4u
#define VG_OP_TB_LOAD         5u
#define VG_OP_SNAPSHOT        6u

/* CMD_QPN */
#define VG_CMD_QPN_MASK       0x00001FFFu

/* CMD_STATUS and COMMIT_STATUS */
#define VG_CMD_STATUS_CODE_MASK   0x0000000Fu
#define VG_CMD_STATUS_OP_SHIFT    8
#define VG_CMD_STATUS_OP_MASK     0x00000F00u
#define VG_CMD_STATUS_BUSY        (1u << 31)
#define VG_COMMIT_STATUS_CODE_MASK 0x0000000Fu
#define VG_COMMIT_STATUS_BUSY     (1u << 31)

/* COMMIT */
#define VG_COMMIT_START       (1u << 0)

/* Status codes */
#define VG_ST_OK              0u
#define VG_ST_BAD_QPN         1u
#define VG_ST_EXISTS          2u
#define VG_ST_MISSING         3u
#define VG_ST_QPS_EXIST       4u
#define VG_ST_BAD_OP          5u
#define VG_ST_BAD_PARAM       6u

/* Global parameters, shadow set; the active set is 0x80 above */
#define VG_CNP_CLASS          0x0100u
#define VG_CNP_CAP            0x0104u
#define VG_TB_INC             0x0108u
#define VG_GLOB_ACTIVE(reg)   ((reg) + 0x0080u)

#define VG_CNP_CLASS_MASK         0x00000007u
#define VG_CNP_CAP_INTERVAL_SHIFT 0
#define VG_CNP_CAP_INTERVAL_MASK  0x0000FFFFu
#define VG_CNP_CAP_BURST_SHIFT    16
#define VG_CNP_CAP_BURST_MASK     0x00FF0000u

/* Class parameter sets */
#define VG_NUM_TC             8u
#define VG_CLASS_SHADOW(c)    (0x1000u + 0x40u * (c))
#define VG_CLASS_ACTIVE(c)    (0x2000u + 0x40u * (c))

#define VG_CLASS_CTRL         0x00u
#define VG_CLASS_TIMERS       0x04u
#define VG_CLASS_B_BYTES      0x08u
#define VG_CLASS_R_AI         0x0Cu
#define VG_CLASS_R_HAI        0x10u
#define VG_CLASS_MIN_RATE     0x14u
#define VG_CLASS_MAX_RATE     0x18u
#define VG_CLASS_STATIC_RATE  0x1Cu
#define VG_CLASS_N_NS         0x20u
#define VG_CLASS_ALLOWANCE_NS 0x24u

/* CTRL */
#define VG_CTRL_MODE_SHIFT      0
#define VG_CTRL_MODE_MASK       0x00000003u
#define VG_CTRL_RP_EN           (1u << 4)
#define VG_CTRL_NP_EN           (1u << 5)
#define VG_CTRL_HAI_EN          (1u << 6)
#define VG_CTRL_TGT_CLAMP       (1u << 7)
#define VG_CTRL_G_SHIFT_SHIFT   8
#define VG_CTRL_G_SHIFT_MASK    0x00000F00u
#define VG_CTRL_F_ROUNDS_SHIFT  16
#define VG_CTRL_F_ROUNDS_MASK   0x00FF0000u
#define VG_CTRL_WEIGHT_SHIFT    24
#define VG_CTRL_WEIGHT_MASK     0xFF000000u

#define VG_MODE_DCQCN         0u
#define VG_MODE_STATIC        1u
#define VG_MODE_UNLIMITED     2u

/* TIMERS */
#define VG_TIMERS_K_US_SHIFT  0
#define VG_TIMERS_K_US_MASK   0x00000FFFu
#define VG_TIMERS_T_US_SHIFT  16
#define VG_TIMERS_T_US_MASK   0x0FFF0000u

/* Value fields */
#define VG_B_BYTES_MASK       0x03FFFFFFu
#define VG_RATE_MASK          0x00FFFFFFu
#define VG_N_NS_MASK          0x00FFFFFFu
#define VG_ALLOWANCE_NS_MASK  0x0000FFFFu

/* Commit ranges */
#define VG_RATE_400G          12800000u
#define VG_B_BYTES_MIN        64u

/* Statistics: low word at the address, high word 4 above */
#define VG_STAT_CLASS(c, i)   (0x4000u + 0x80u * (c) + 8u * (i))
#define VG_STAT_PORT_DROP(k)  (0x4800u + 8u * (k))

#define VG_SC_GRANTS          0u
#define VG_SC_GRANT_BYTES     1u
#define VG_SC_CNP_SENT        2u
#define VG_SC_CNP_DROPPED     3u
#define VG_SC_CNP_RX          4u
#define VG_SC_CNP_IGNORED     5u
#define VG_SC_CE_MARKED       6u
#define VG_SC_CE_IGNORED      7u
#define VG_SC_COMPLETIONS     8u
#define VG_SC_COMPL_BYTES     9u
#define VG_SC_RATE_CUTS       10u
#define VG_SC_TIMER_EVENTS    11u
#define VG_SC_BYTE_EVENTS     12u
#define VG_SC_PAUSED_CYCLES   13u
#define VG_NUM_CLASS_STATS    14u

#define VG_PD_RX_CNP_BAD_QPN      0u
#define VG_PD_RX_CNP_NOT_CREATED  1u
#define VG_PD_RX_CNP_OVERFLOW     2u
#define VG_PD_RX_CE_BAD_QPN       3u
#define VG_PD_RX_CE_NOT_CREATED   4u
#define VG_PD_BL_BAD_QPN          5u
#define VG_PD_BL_NOT_CREATED      6u
#define VG_PD_BL_BAD_CLASS        7u
#define VG_PD_CPL_BAD_QPN         8u
#define VG_PD_CPL_NOT_CREATED     9u
#define VG_NUM_PORT_DROPS         10u

/* Reaction-point context in CMD_DATA, bit positions counted from CMD_DATA0 bit 0 */
#define VG_CTX_EPOCH_LSB        0u
#define VG_CTX_EPOCH_WIDTH      8u
#define VG_CTX_GEN_LSB          8u
#define VG_CTX_GEN_WIDTH        4u
#define VG_CTX_CREATED_LSB      12u
#define VG_CTX_CREATED_WIDTH    1u
#define VG_CTX_TC_LSB           13u
#define VG_CTX_TC_WIDTH         3u
#define VG_CTX_T_DEADLINE_LSB   16u
#define VG_CTX_T_DEADLINE_WIDTH 18u
#define VG_CTX_K_DEADLINE_LSB   34u
#define VG_CTX_K_DEADLINE_WIDTH 18u
#define VG_CTX_T_ARMED_LSB      52u
#define VG_CTX_T_ARMED_WIDTH    1u
#define VG_CTX_K_ARMED_LSB      53u
#define VG_CTX_K_ARMED_WIDTH    1u
#define VG_CTX_INC_FLAG_LSB     54u
#define VG_CTX_INC_FLAG_WIDTH   1u
#define VG_CTX_BSTAGE_LSB       55u
#define VG_CTX_BSTAGE_WIDTH     8u
#define VG_CTX_TSTAGE_LSB       63u
#define VG_CTX_TSTAGE_WIDTH     8u
#define VG_CTX_ALPHA_LSB        71u
#define VG_CTX_ALPHA_WIDTH      25u
#define VG_CTX_RT_FRAC_LSB      96u
#define VG_CTX_RT_FRAC_WIDTH    8u
#define VG_CTX_RC_FRAC_LSB      104u
#define VG_CTX_RC_FRAC_WIDTH    8u
#define VG_CTX_RT_LSB           112u
#define VG_CTX_RT_WIDTH         24u
#define VG_CTX_RC_LSB           136u
#define VG_CTX_RC_WIDTH         24u
#define VG_CTX_BITS             160u

#endif /* VG_REGS_H */
