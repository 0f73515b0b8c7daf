#ifndef GTM_REGS_H
#define GTM_REGS_H

/* Byte offsets from the instance base. Masks are right-aligned: a field reads
 * as (reg >> SHIFT) & MASK. Counters are 64 bits, low word first. */

/* GLOBAL AND INTERRUPT */
#define GTM_ID                                  0x0000u
#define GTM_ID_RESET                            0x47544D01u
#define GTM_ID_ID_SHIFT                         0u
#define GTM_ID_ID_MASK                          0xFFFFFFFFu

#define GTM_LOCAL_RATE                          0x0004u
#define GTM_LOCAL_RATE_RESET                    0x00000002u
#define GTM_LOCAL_RATE_LOCAL_RATE_SHIFT         0u
#define GTM_LOCAL_RATE_LOCAL_RATE_MASK          0x3u
#define GTM_RATE_25G                            0u
#define GTM_RATE_50G                            1u
#define GTM_RATE_100G                           2u

#define GTM_QUANTA_STEP                         0x0008u
#define GTM_QUANTA_STEP_RESET                   0x000001F4u
#define GTM_QUANTA_STEP_QUANTA_STEP_SHIFT       0u
#define GTM_QUANTA_STEP_QUANTA_STEP_MASK        0x7FFu
#define GTM_QUANTA_STEP_MIN                     4u

#define GTM_IRQ_STATUS                          0x0010u
#define GTM_IRQ_STATUS_RESET                    0x00000000u
#define GTM_IRQ_STATUS_CAUSE_SHIFT              0u
#define GTM_IRQ_STATUS_CAUSE_MASK               0x3Fu

#define GTM_IRQ_ENABLE                          0x0014u
#define GTM_IRQ_ENABLE_RESET                    0x00000000u
#define GTM_IRQ_ENABLE_ENABLE_SHIFT             0u
#define GTM_IRQ_ENABLE_ENABLE_MASK              0x3Fu

#define GTM_CNT_CLEAR                           0x0018u
#define GTM_CNT_CLEAR_RESET                     0x00000000u
#define GTM_CNT_CLEAR_ALL_SHIFT                 0u
#define GTM_CNT_CLEAR_ALL_MASK                  0x1u

/* Interrupt cause bits of IRQ_STATUS and IRQ_ENABLE */
#define GTM_IRQ_L2S_OVERRUN                     (1u << 0)
#define GTM_IRQ_S2L_OVERRUN                     (1u << 1)
#define GTM_IRQ_HBM_WR_ERR                      (1u << 2)
#define GTM_IRQ_HBM_RD_ERR                      (1u << 3)
#define GTM_IRQ_SEG_DROP                        (1u << 4)
#define GTM_IRQ_FRAMES_LOST                     (1u << 5)

/* LOCAL PORT */
#define GTM_LOCAL_PCP_MAP                       0x0100u
#define GTM_LOCAL_PCP_MAP_RESET                 0x76543210u
#define GTM_LOCAL_PCP_MAP_CLASS_SHIFT(p)        (4u * (p))
#define GTM_LOCAL_PCP_MAP_CLASS_MASK            0x7u

#define GTM_LOCAL_PORT_CTRL                     0x0104u
#define GTM_LOCAL_PORT_CTRL_RESET               0x00000300u
#define GTM_LOCAL_PORT_CTRL_DEFAULT_CLASS_SHIFT 0u
#define GTM_LOCAL_PORT_CTRL_DEFAULT_CLASS_MASK  0x7u
#define GTM_LOCAL_PORT_CTRL_PFC_RX_EN_SHIFT     8u
#define GTM_LOCAL_PORT_CTRL_PFC_RX_EN_MASK      0x1u
#define GTM_LOCAL_PORT_CTRL_PFC_TX_EN_SHIFT     9u
#define GTM_LOCAL_PORT_CTRL_PFC_TX_EN_MASK      0x1u

#define GTM_LOCAL_PAUSE_TIME                    0x0108u
#define GTM_LOCAL_PAUSE_TIME_RESET              0x0000FFFFu
#define GTM_LOCAL_PAUSE_TIME_PAUSE_TIME_SHIFT   0u
#define GTM_LOCAL_PAUSE_TIME_PAUSE_TIME_MASK    0xFFFFu

#define GTM_LOCAL_SRC_MAC_LO                    0x010Cu
#define GTM_LOCAL_SRC_MAC_LO_RESET              0x00000001u
#define GTM_LOCAL_SRC_MAC_LO_SRC_MAC_LO_SHIFT   0u
#define GTM_LOCAL_SRC_MAC_LO_SRC_MAC_LO_MASK    0xFFFFFFFFu

#define GTM_LOCAL_SRC_MAC_HI                    0x0110u
#define GTM_LOCAL_SRC_MAC_HI_RESET              0x00000200u
#define GTM_LOCAL_SRC_MAC_HI_SRC_MAC_HI_SHIFT   0u
#define GTM_LOCAL_SRC_MAC_HI_SRC_MAC_HI_MASK    0xFFFFu

#define GTM_LOCAL_STRICT                        0x0114u
#define GTM_LOCAL_STRICT_RESET                  0x00000000u
#define GTM_LOCAL_STRICT_STRICT_SHIFT           0u
#define GTM_LOCAL_STRICT_STRICT_MASK            0xFFu

#define GTM_LOCAL_DRR_QUANTUM(c)                (0x0120u + 4u * (c))
#define GTM_LOCAL_DRR_QUANTUM_RESET             0x00002400u
#define GTM_LOCAL_DRR_QUANTUM_QUANTUM_SHIFT     0u
#define GTM_LOCAL_DRR_QUANTUM_QUANTUM_MASK      0xFFFFu

/* SPAN PORT */
#define GTM_SPAN_PCP_MAP                        0x0200u
#define GTM_SPAN_PCP_MAP_RESET                  0x76543210u
#define GTM_SPAN_PCP_MAP_CLASS_SHIFT(p)         (4u * (p))
#define GTM_SPAN_PCP_MAP_CLASS_MASK             0x7u

#define GTM_SPAN_PORT_CTRL                      0x0204u
#define GTM_SPAN_PORT_CTRL_RESET                0x00000300u
#define GTM_SPAN_PORT_CTRL_DEFAULT_CLASS_SHIFT  0u
#define GTM_SPAN_PORT_CTRL_DEFAULT_CLASS_MASK   0x7u
#define GTM_SPAN_PORT_CTRL_PFC_RX_EN_SHIFT      8u
#define GTM_SPAN_PORT_CTRL_PFC_RX_EN_MASK       0x1u
#define GTM_SPAN_PORT_CTRL_PFC_TX_EN_SHIFT      9u
#define GTM_SPAN_PORT_CTRL_PFC_TX_EN_MASK       0x1u

#define GTM_SPAN_PAUSE_TIME                     0x0208u
#define GTM_SPAN_PAUSE_TIME_RESET               0x0000FFFFu
#define GTM_SPAN_PAUSE_TIME_PAUSE_TIME_SHIFT    0u
#define GTM_SPAN_PAUSE_TIME_PAUSE_TIME_MASK     0xFFFFu

#define GTM_SPAN_SRC_MAC_LO                     0x020Cu
#define GTM_SPAN_SRC_MAC_LO_RESET               0x00000002u
#define GTM_SPAN_SRC_MAC_LO_SRC_MAC_LO_SHIFT    0u
#define GTM_SPAN_SRC_MAC_LO_SRC_MAC_LO_MASK     0xFFFFFFFFu

#define GTM_SPAN_SRC_MAC_HI                     0x0210u
#define GTM_SPAN_SRC_MAC_HI_RESET               0x00000200u
#define GTM_SPAN_SRC_MAC_HI_SRC_MAC_HI_SHIFT    0u
#define GTM_SPAN_SRC_MAC_HI_SRC_MAC_HI_MASK     0xFFFFu

#define GTM_SPAN_STRICT                         0x0214u
#define GTM_SPAN_STRICT_RESET                   0x00000000u
#define GTM_SPAN_STRICT_STRICT_SHIFT            0u
#define GTM_SPAN_STRICT_STRICT_MASK             0xFFu

#define GTM_SPAN_DRR_QUANTUM(c)                 (0x0220u + 4u * (c))
#define GTM_SPAN_DRR_QUANTUM_RESET              0x00002400u
#define GTM_SPAN_DRR_QUANTUM_QUANTUM_SHIFT      0u
#define GTM_SPAN_DRR_QUANTUM_QUANTUM_MASK       0xFFFFu

/* Smallest PAUSE_TIME and DRR_QUANTUM accepted */
#define GTM_PAUSE_TIME_MIN                      512u
#define GTM_DRR_QUANTUM_MIN                     1u

/* LOCAL TO SPAN ADMISSION (cells) */
#define GTM_L2S_LOSSLESS                        0x0300u
#define GTM_L2S_LOSSLESS_RESET                  0x000000FFu
#define GTM_L2S_LOSSLESS_LOSSLESS_SHIFT         0u
#define GTM_L2S_LOSSLESS_LOSSLESS_MASK          0xFFu

#define GTM_L2S_ALPHA                           0x0304u
#define GTM_L2S_ALPHA_RESET                     0x66666666u
#define GTM_L2S_ALPHA_ALPHA_SHIFT(c)            (4u * (c))
#define GTM_L2S_ALPHA_ALPHA_MASK                0xFu

#define GTM_L2S_POOL_LIMIT                      0x0308u
#define GTM_L2S_POOL_LIMIT_RESET                0x00000F00u
#define GTM_L2S_POOL_LIMIT_POOL_LIMIT_SHIFT     0u
#define GTM_L2S_POOL_LIMIT_POOL_LIMIT_MASK      0xFFFFFFFFu

#define GTM_L2S_HEADROOM                        0x030Cu
#define GTM_L2S_HEADROOM_RESET                  0x00000500u
#define GTM_L2S_HEADROOM_HEADROOM_SHIFT         0u
#define GTM_L2S_HEADROOM_HEADROOM_MASK          0xFFFFFFFFu

#define GTM_L2S_XON_DELTA                       0x0318u
#define GTM_L2S_XON_DELTA_RESET                 0x00000010u
#define GTM_L2S_XON_DELTA_XON_DELTA_SHIFT       0u
#define GTM_L2S_XON_DELTA_XON_DELTA_MASK        0xFFFFFFFFu

/* SPAN TO LOCAL ADMISSION (bytes) */
#define GTM_S2L_LOSSLESS                        0x0400u
#define GTM_S2L_LOSSLESS_RESET                  0x000000FFu
#define GTM_S2L_LOSSLESS_LOSSLESS_SHIFT         0u
#define GTM_S2L_LOSSLESS_LOSSLESS_MASK          0xFFu

#define GTM_S2L_ALPHA                           0x0404u
#define GTM_S2L_ALPHA_RESET                     0x66666666u
#define GTM_S2L_ALPHA_ALPHA_SHIFT(c)            (4u * (c))
#define GTM_S2L_ALPHA_ALPHA_MASK                0xFu

#define GTM_S2L_POOL_LIMIT                      0x0408u
#define GTM_S2L_POOL_LIMIT_RESET                0x03B20B80u
#define GTM_S2L_POOL_LIMIT_POOL_LIMIT_SHIFT     0u
#define GTM_S2L_POOL_LIMIT_POOL_LIMIT_MASK      0xFFFFFFFFu

#define GTM_S2L_SPAN_KM                         0x0410u
#define GTM_S2L_SPAN_KM_RESET                   0x00000064u
#define GTM_S2L_SPAN_KM_SPAN_KM_SHIFT           0u
#define GTM_S2L_SPAN_KM_SPAN_KM_MASK            0xFFu

#define GTM_S2L_HDRM_EXTRA                      0x0414u
#define GTM_S2L_HDRM_EXTRA_RESET                0x00004000u
#define GTM_S2L_HDRM_EXTRA_HDRM_EXTRA_SHIFT     0u
#define GTM_S2L_HDRM_EXTRA_HDRM_EXTRA_MASK      0xFFFFFFFFu

#define GTM_S2L_XON_DELTA                       0x0418u
#define GTM_S2L_XON_DELTA_RESET                 0x00010000u
#define GTM_S2L_XON_DELTA_XON_DELTA_SHIFT       0u
#define GTM_S2L_XON_DELTA_XON_DELTA_MASK        0xFFFFFFFFu

/* Largest alpha code accepted (alpha 8) */
#define GTM_ALPHA_CODE_MAX                      9u

/* DEEP PATH */
#define GTM_SPILL_CTRL                          0x0500u
#define GTM_SPILL_CTRL_RESET                    0x00000001u
#define GTM_SPILL_CTRL_ENABLE_SHIFT             0u
#define GTM_SPILL_CTRL_ENABLE_MASK              0x1u

#define GTM_RESERVE_CELLS                       0x0504u
#define GTM_RESERVE_CELLS_RESET                 0x000001B0u
#define GTM_RESERVE_CELLS_RESERVE_CELLS_SHIFT   0u
#define GTM_RESERVE_CELLS_RESERVE_CELLS_MASK    0x1FFFu

#define GTM_FLUSH_CYCLES                        0x0508u
#define GTM_FLUSH_CYCLES_RESET                  0x00000100u
#define GTM_FLUSH_CYCLES_FLUSH_CYCLES_SHIFT     0u
#define GTM_FLUSH_CYCLES_FLUSH_CYCLES_MASK      0xFFFFu

#define GTM_HBM_BASE_LO                         0x050Cu
#define GTM_HBM_BASE_LO_RESET                   0x00000000u
#define GTM_HBM_BASE_LO_HBM_BASE_LO_SHIFT       16u
#define GTM_HBM_BASE_LO_HBM_BASE_LO_MASK        0xFFFFu

#define GTM_HBM_BASE_HI                         0x0510u
#define GTM_HBM_BASE_HI_RESET                   0x00000000u
#define GTM_HBM_BASE_HI_HBM_BASE_HI_SHIFT       0u
#define GTM_HBM_BASE_HI_HBM_BASE_HI_MASK        0xFFu

#define GTM_SEG_COUNT                           0x0514u
#define GTM_SEG_COUNT_RESET                     0x00000400u
#define GTM_SEG_COUNT_SEG_COUNT_SHIFT           0u
#define GTM_SEG_COUNT_SEG_COUNT_MASK            0x7FFu

#define GTM_SPILL_CELLS(c)                      (0x0520u + 4u * (c))
#define GTM_SPILL_CELLS_RESET                   0x00000200u
#define GTM_SPILL_CELLS_SPILL_CELLS_SHIFT       0u
#define GTM_SPILL_CELLS_SPILL_CELLS_MASK        0x1FFFu

#define GTM_REFILL_CELLS(c)                     (0x0540u + 4u * (c))
#define GTM_REFILL_CELLS_RESET                  0x000001E0u
#define GTM_REFILL_CELLS_REFILL_CELLS_SHIFT     0u
#define GTM_REFILL_CELLS_REFILL_CELLS_MASK      0x1FFFu

/* Limits checked on a write */
#define GTM_SEG_COUNT_MIN                       9u
#define GTM_SEG_COUNT_MAX                       1024u
#define GTM_REFILL_CELLS_MIN                    448u
#define GTM_RESERVE_CELLS_MIN                   317u

/* STATUS */
#define GTM_PAUSE                               0x0600u
#define GTM_PAUSE_RESET                         0x00000000u
#define GTM_PAUSE_LOCAL_PAUSE_SHIFT             0u
#define GTM_PAUSE_LOCAL_PAUSE_MASK              0xFFu
#define GTM_PAUSE_SPAN_PAUSE_SHIFT              8u
#define GTM_PAUSE_SPAN_PAUSE_MASK               0xFFu

#define GTM_XOFF                                0x0604u
#define GTM_XOFF_RESET                          0x00000000u
#define GTM_XOFF_L2S_XOFF_SHIFT                 0u
#define GTM_XOFF_L2S_XOFF_MASK                  0xFFu
#define GTM_XOFF_S2L_XOFF_SHIFT                 8u
#define GTM_XOFF_S2L_XOFF_MASK                  0xFFu

#define GTM_SPILL_MODE                          0x0608u
#define GTM_SPILL_MODE_RESET                    0x00000000u
#define GTM_SPILL_MODE_SPILL_MODE_SHIFT         0u
#define GTM_SPILL_MODE_SPILL_MODE_MASK          0xFFu
#define GTM_SPILL_MODE_CLK_EN_SHIFT             8u
#define GTM_SPILL_MODE_CLK_EN_MASK              0x1u

#define GTM_SEG_USED                            0x060Cu
#define GTM_SEG_USED_RESET                      0x00000000u
#define GTM_SEG_USED_SEG_USED_SHIFT             0u
#define GTM_SEG_USED_SEG_USED_MASK              0x7FFu

#define GTM_POOL_A_FREE                         0x0610u
#define GTM_POOL_A_FREE_RESET                   0x00000FF8u
#define GTM_POOL_A_FREE_POOL_A_FREE_SHIFT       0u
#define GTM_POOL_A_FREE_POOL_A_FREE_MASK        0x1FFFu

#define GTM_POOL_B_FREE                         0x0614u
#define GTM_POOL_B_FREE_RESET                   0x00000FF0u
#define GTM_POOL_B_FREE_POOL_B_FREE_SHIFT       0u
#define GTM_POOL_B_FREE_POOL_B_FREE_MASK        0x1FFFu

#define GTM_L2S_TOTAL                           0x0618u
#define GTM_L2S_TOTAL_RESET                     0x00000000u
#define GTM_L2S_TOTAL_L2S_TOTAL_SHIFT           0u
#define GTM_L2S_TOTAL_L2S_TOTAL_MASK            0xFFFFFFFFu

#define GTM_S2L_TOTAL                           0x061Cu
#define GTM_S2L_TOTAL_RESET                     0x00000000u
#define GTM_S2L_TOTAL_S2L_TOTAL_SHIFT           0u
#define GTM_S2L_TOTAL_S2L_TOTAL_MASK            0xFFFFFFFFu

#define GTM_S2L_HEADROOM                        0x0620u
#define GTM_S2L_HEADROOM_RESET                  0x00BB7390u
#define GTM_S2L_HEADROOM_S2L_HEADROOM_SHIFT     0u
#define GTM_S2L_HEADROOM_S2L_HEADROOM_MASK      0xFFFFFFFFu

#define GTM_L2S_USE(c)                          (0x0640u + 4u * (c))
#define GTM_L2S_USE_RESET                       0x00000000u
#define GTM_L2S_USE_L2S_USE_SHIFT               0u
#define GTM_L2S_USE_L2S_USE_MASK                0xFFFFFFFFu

#define GTM_S2L_USE(c)                          (0x0660u + 4u * (c))
#define GTM_S2L_USE_RESET                       0x00000000u
#define GTM_S2L_USE_S2L_USE_SHIFT               0u
#define GTM_S2L_USE_S2L_USE_MASK                0xFFFFFFFFu

/* COUNTERS (64-bit, high word at +4) */
#define GTM_CNT_HI                              4u

#define GTM_LOCAL_RX_FRAMES(c)                  (0x1000u + 8u * (c))
#define GTM_LOCAL_RX_BYTES(c)                   (0x1040u + 8u * (c))
#define GTM_LOCAL_TX_FRAMES(c)                  (0x1080u + 8u * (c))
#define GTM_LOCAL_TX_BYTES(c)                   (0x10C0u + 8u * (c))
#define GTM_LOCAL_RX_ERR(c)                     (0x1100u + 8u * (c))
#define GTM_LOCAL_RUNT(c)                       (0x1140u + 8u * (c))
#define GTM_LOCAL_GIANT(c)                      (0x1180u + 8u * (c))
#define GTM_LOCAL_MAC_CTRL(c)                   (0x11C0u + 8u * (c))
#define GTM_LOCAL_PFC_RX(c)                     (0x1200u + 8u * (c))
#define GTM_LOCAL_PFC_TX(c)                     (0x1240u + 8u * (c))

#define GTM_SPAN_RX_FRAMES(c)                   (0x1400u + 8u * (c))
#define GTM_SPAN_RX_BYTES(c)                    (0x1440u + 8u * (c))
#define GTM_SPAN_TX_FRAMES(c)                   (0x1480u + 8u * (c))
#define GTM_SPAN_TX_BYTES(c)                    (0x14C0u + 8u * (c))
#define GTM_SPAN_RX_ERR(c)                      (0x1500u + 8u * (c))
#define GTM_SPAN_RUNT(c)                        (0x1540u + 8u * (c))
#define GTM_SPAN_GIANT(c)                       (0x1580u + 8u * (c))
#define GTM_SPAN_MAC_CTRL(c)                    (0x15C0u + 8u * (c))
#define GTM_SPAN_PFC_RX(c)                      (0x1600u + 8u * (c))
#define GTM_SPAN_PFC_TX(c)                      (0x1640u + 8u * (c))

#define GTM_L2S_ACCEPT_FRAMES(c)                (0x1800u + 8u * (c))
#define GTM_L2S_ACCEPT_BYTES(c)                 (0x1840u + 8u * (c))
#define GTM_L2S_LOSSY_DROP(c)                   (0x1880u + 8u * (c))
#define GTM_L2S_OVERRUN_DROP(c)                 (0x18C0u + 8u * (c))

#define GTM_S2L_ACCEPT_FRAMES(c)                (0x1C00u + 8u * (c))
#define GTM_S2L_ACCEPT_BYTES(c)                 (0x1C40u + 8u * (c))
#define GTM_S2L_LOSSY_DROP(c)                   (0x1C80u + 8u * (c))
#define GTM_S2L_OVERRUN_DROP(c)                 (0x1CC0u + 8u * (c))
#define GTM_S2L_SPILL_FRAMES(c)                 (0x1D00u + 8u * (c))
#define GTM_S2L_SPILL_BYTES(c)                  (0x1D40u + 8u * (c))

#define GTM_REFILL_FRAMES(c)                    (0x2000u + 8u * (c))
#define GTM_REFILL_BYTES(c)                     (0x2040u + 8u * (c))
#define GTM_HBM_ERR_FRAMES(c)                   (0x2080u + 8u * (c))
#define GTM_HBM_LOST_FRAMES(c)                  (0x20C0u + 8u * (c))
#define GTM_SEG_DROP_FRAMES(c)                  (0x2100u + 8u * (c))
#define GTM_HBM_WR_RESP_ERR                     0x2140u
#define GTM_HBM_RD_RESP_ERR                     0x2148u

#endif
