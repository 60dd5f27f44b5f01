/* =============================================================================
 * snd_rc_regs.h
 * Sanderling-RC register offsets, fields and reset values
 * ============================================================================= */

#ifndef SND_RC_REGS_H
#define SND_RC_REGS_H

/* Every offset is a byte offset on the APB port. Global registers use absolute
 * offsets, port registers are relative to SND_PORT_BASE(p) and window registers
 * are relative to SND_WIN_BASE(w) inside a port block. Masks are given in place.
 * Software changes MPS, MRRS and RCB only while the port's STATUS idle bit is set. */

/* ============================================================================
 * Layout
 * ============================================================================ */
#define SND_NUM_PORTS                        2u
#define SND_NUM_WINDOWS                      2u
#define SND_PORT_FIRST                       0x100u
#define SND_PORT_STRIDE                      0x100u
#define SND_WIN_FIRST                        0x40u
#define SND_WIN_STRIDE                       0x20u
#define SND_PORT_BASE(p)                     (SND_PORT_FIRST + SND_PORT_STRIDE * (p))
#define SND_WIN_BASE(w)                      (SND_WIN_FIRST + SND_WIN_STRIDE * (w))
#define SND_PORT_REG(p, reg)                 (SND_PORT_BASE(p) + (reg))
#define SND_WIN_REG(p, w, reg)               (SND_PORT_BASE(p) + SND_WIN_BASE(w) + (reg))

/* ============================================================================
 * Global registers
 * ============================================================================ */
#define SND_ID                               0x000u
#define SND_ID_RESET                         0x534E0100u

#define SND_ECAM                             0x004u
#define SND_ECAM_RESET                       0x00000000u
#define SND_ECAM_BASE_SHIFT                  0
#define SND_ECAM_BASE_MASK                   0x00000FFFu
#define SND_ECAM_ENABLE_SHIFT                31
#define SND_ECAM_ENABLE_MASK                 0x80000000u

#define SND_DB_BASE_LO                       0x008u
#define SND_DB_BASE_LO_RESET                 0x00000000u
#define SND_DB_BASE_LO_ENABLE_SHIFT          0
#define SND_DB_BASE_LO_ENABLE_MASK           0x00000001u
#define SND_DB_BASE_LO_ADDR_SHIFT            12
#define SND_DB_BASE_LO_ADDR_MASK             0xFFFFF000u

#define SND_DB_BASE_HI                       0x00Cu
#define SND_DB_BASE_HI_RESET                 0x00000000u
#define SND_DB_BASE_HI_ADDR_SHIFT            0
#define SND_DB_BASE_HI_ADDR_MASK             0x000000FFu

#define SND_DB_LIMIT_LO                      0x010u
#define SND_DB_LIMIT_LO_RESET                0x00000000u
#define SND_DB_LIMIT_LO_ADDR_SHIFT           12
#define SND_DB_LIMIT_LO_ADDR_MASK            0xFFFFF000u

#define SND_DB_LIMIT_HI                      0x014u
#define SND_DB_LIMIT_HI_RESET                0x00000000u
#define SND_DB_LIMIT_HI_ADDR_SHIFT           0
#define SND_DB_LIMIT_HI_ADDR_MASK            0x000000FFu

#define SND_IRQ_STATUS                       0x018u
#define SND_IRQ_STATUS_RESET                 0x00000000u
#define SND_IRQ_STATUS_PORT_SHIFT            0
#define SND_IRQ_STATUS_PORT_MASK             0x00000003u

/* ============================================================================
 * Port registers
 * ============================================================================ */
#define SND_PORT_CTRL                        0x00u
#define SND_PORT_CTRL_RESET                  0x00000004u
#define SND_PORT_CTRL_MPS_SHIFT              0
#define SND_PORT_CTRL_MPS_MASK               0x00000001u
#define SND_PORT_CTRL_MRRS_SHIFT             1
#define SND_PORT_CTRL_MRRS_MASK              0x00000006u
#define SND_PORT_CTRL_RCB_SHIFT              3
#define SND_PORT_CTRL_RCB_MASK               0x00000008u
#define SND_PORT_CTRL_RO_EN_SHIFT            4
#define SND_PORT_CTRL_RO_EN_MASK             0x00000010u
#define SND_PORT_CTRL_IDO_EN_SHIFT           5
#define SND_PORT_CTRL_IDO_EN_MASK            0x00000020u
#define SND_PORT_CTRL_CRS_VIS_SHIFT          6
#define SND_PORT_CTRL_CRS_VIS_MASK           0x00000040u
#define SND_PORT_CTRL_TRIGGER_SHIFT          8
#define SND_PORT_CTRL_TRIGGER_MASK           0x00000300u
#define SND_PORT_CTRL_RESP_ONES_SHIFT        10
#define SND_PORT_CTRL_RESP_ONES_MASK         0x00000400u

#define SND_MPS_128                          0u
#define SND_MPS_256                          1u
#define SND_MRRS_128                         0u
#define SND_MRRS_256                         1u
#define SND_MRRS_512                         2u
#define SND_RCB_64                           0u
#define SND_RCB_128                          1u
#define SND_TRIGGER_ANY_UNCOR                0u
#define SND_TRIGGER_FATAL_ONLY               1u
#define SND_TRIGGER_OFF                      2u

#define SND_PORT_BUS                         0x04u
#define SND_PORT_BUS_RESET                   0x00000000u
#define SND_PORT_BUS_SECONDARY_SHIFT         0
#define SND_PORT_BUS_SECONDARY_MASK          0x000000FFu
#define SND_PORT_BUS_SUBORDINATE_SHIFT       8
#define SND_PORT_BUS_SUBORDINATE_MASK        0x0000FF00u

#define SND_PORT_REQ_ID                      0x08u
#define SND_PORT0_REQ_ID_RESET               0x00000008u
#define SND_PORT1_REQ_ID_RESET               0x00000010u
#define SND_PORT_REQ_ID_ID_SHIFT             0
#define SND_PORT_REQ_ID_ID_MASK              0x0000FFFFu

/* Written values outside MIN..MAX are stored as the nearer limit */
#define SND_PORT_CTO                         0x0Cu
#define SND_PORT_CTO_RESET                   0x0000C350u
#define SND_PORT_CTO_US_SHIFT                0
#define SND_PORT_CTO_US_MASK                 0x0000FFFFu
#define SND_PORT_CTO_MIN                     50u
#define SND_PORT_CTO_MAX                     50000u

#define SND_PORT_CRS_RETRY                   0x10u
#define SND_PORT_CRS_RETRY_RESET             0x00000008u
#define SND_PORT_CRS_RETRY_COUNT_SHIFT       0
#define SND_PORT_CRS_RETRY_COUNT_MASK        0x000000FFu

#define SND_PORT_STATUS                      0x14u
#define SND_PORT_STATUS_RESET                0x00000000u
#define SND_PORT_STATUS_LINK_UP_SHIFT        0
#define SND_PORT_STATUS_LINK_UP_MASK         0x00000001u
#define SND_PORT_STATUS_CONTAINED_SHIFT      1
#define SND_PORT_STATUS_CONTAINED_MASK       0x00000002u
#define SND_PORT_STATUS_STATE_SHIFT          2
#define SND_PORT_STATUS_STATE_MASK           0x0000000Cu
#define SND_PORT_STATUS_IDLE_SHIFT           4
#define SND_PORT_STATUS_IDLE_MASK            0x00000010u
#define SND_PORT_STATUS_RELEASE_SHIFT        5
#define SND_PORT_STATUS_RELEASE_MASK         0x00000020u
#define SND_PORT_STATUS_INTX_SHIFT           8
#define SND_PORT_STATUS_INTX_MASK            0x00000F00u

#define SND_STATE_DOWN                       0u
#define SND_STATE_NORMAL                     1u
#define SND_STATE_CONTAINED                  2u
#define SND_STATE_DRAINING                   3u

#define SND_PORT_LINK_CTRL                   0x18u
#define SND_PORT_LINK_CTRL_RESET             0x00000000u
#define SND_PORT_LINK_CTRL_RELEASE_SHIFT     0
#define SND_PORT_LINK_CTRL_RELEASE_MASK      0x00000001u

/* ERR_STATUS and ERR_MASK share one bit per error code */
#define SND_PORT_ERR_STATUS                  0x1Cu
#define SND_PORT_ERR_STATUS_RESET            0x00000000u
#define SND_PORT_ERR_STATUS_BITS_SHIFT       0
#define SND_PORT_ERR_STATUS_BITS_MASK        0x00003FFFu

#define SND_PORT_ERR_MASK                    0x20u
#define SND_PORT_ERR_MASK_RESET              0x00000000u
#define SND_PORT_ERR_MASK_BITS_SHIFT         0
#define SND_PORT_ERR_MASK_BITS_MASK          0x00003FFFu

#define SND_ERR_MALFORMED                    0u
#define SND_ERR_RX_OVERFLOW                  1u
#define SND_ERR_LINK_DOWN                    2u
#define SND_ERR_MSG_FATAL                    3u
#define SND_ERR_TX_STALL                     4u
#define SND_ERR_HOST_STALL                   5u
#define SND_ERR_POISON                       6u
#define SND_ERR_CPL_TIMEOUT                  7u
#define SND_ERR_UNEXP_CPL                    8u
#define SND_ERR_UNSUP_REQ                    9u
#define SND_ERR_CPL_ABORT                    10u
#define SND_ERR_MEM_WRITE                    11u
#define SND_ERR_MSG_NONFATAL                 12u
#define SND_ERR_MSG_COR                      13u

#define SND_PORT_LOG_CTRL                    0x24u
#define SND_PORT_LOG_CTRL_RESET              0x00000000u
#define SND_PORT_LOG_CTRL_VALID_SHIFT        0
#define SND_PORT_LOG_CTRL_VALID_MASK         0x00000001u
#define SND_PORT_LOG_CTRL_CODE_SHIFT         4
#define SND_PORT_LOG_CTRL_CODE_MASK          0x000000F0u

#define SND_PORT_LOG_HDR0                    0x28u
#define SND_PORT_LOG_HDR1                    0x2Cu
#define SND_PORT_LOG_HDR2                    0x30u
#define SND_PORT_LOG_HDR3                    0x34u
#define SND_PORT_LOG_HDR_RESET               0x00000000u

/* ============================================================================
 * Window registers
 * ============================================================================ */
#define SND_WIN_CTRL                         0x00u
#define SND_WIN_CTRL_RESET                   0x00000000u
#define SND_WIN_CTRL_ENABLE_SHIFT            0
#define SND_WIN_CTRL_ENABLE_MASK             0x00000001u

#define SND_WIN_BASE_LO                      0x04u
#define SND_WIN_BASE_LO_RESET                0x00000000u
#define SND_WIN_BASE_LO_ADDR_SHIFT           12
#define SND_WIN_BASE_LO_ADDR_MASK            0xFFFFF000u

#define SND_WIN_BASE_HI                      0x08u
#define SND_WIN_BASE_HI_RESET                0x00000000u
#define SND_WIN_BASE_HI_ADDR_SHIFT           0
#define SND_WIN_BASE_HI_ADDR_MASK            0x000000FFu

#define SND_WIN_LIMIT_LO                     0x0Cu
#define SND_WIN_LIMIT_LO_RESET               0x00000000u
#define SND_WIN_LIMIT_LO_ADDR_SHIFT          12
#define SND_WIN_LIMIT_LO_ADDR_MASK           0xFFFFF000u

#define SND_WIN_LIMIT_HI                     0x10u
#define SND_WIN_LIMIT_HI_RESET               0x00000000u
#define SND_WIN_LIMIT_HI_ADDR_SHIFT          0
#define SND_WIN_LIMIT_HI_ADDR_MASK           0x000000FFu

/* PCIe address = host address + offset, modulo 2^64 */
#define SND_WIN_OFFSET_LO                    0x14u
#define SND_WIN_OFFSET_LO_RESET              0x00000000u
#define SND_WIN_OFFSET_LO_ADDR_SHIFT         12
#define SND_WIN_OFFSET_LO_ADDR_MASK          0xFFFFF000u

#define SND_WIN_OFFSET_HI                    0x18u
#define SND_WIN_OFFSET_HI_RESET              0x00000000u
#define SND_WIN_OFFSET_HI_ADDR_SHIFT         0
#define SND_WIN_OFFSET_HI_ADDR_MASK          0xFFFFFFFFu

#endif /* SND_RC_REGS_H */
