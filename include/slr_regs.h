/* Sylvite-LSR registers */

#ifndef SLR_REGS_H
#define SLR_REGS_H

#include <stdint.h>

/* pages */
#define SLR_PAGE_BYTES              0x1000u
#define SLR_NUM_CTX                 8u
#define SLR_GLOBAL_BASE             0x0000u
#define SLR_CTX_BASE(c)             (0x1000u * ((uint32_t)(c) + 1u))

/* global page */
#define SLR_ID                      0x000u
#define SLR_CTRL                    0x004u
#define SLR_STATUS                  0x008u
#define SLR_PANEL_SIZE              0x00Cu
#define SLR_LEAD_TARGET             0x010u
#define SLR_CYCLES_PER_US           0x014u
#define SLR_BE_QUANTUM              0x018u
#define SLR_W_THRESH                0x01Cu
#define SLR_DISP_SECURE             0x020u
#define SLR_UNDERRUN_COLOR          0x024u
#define SLR_UNDERRUN_CNT(e)         (0x028u + 4u * (uint32_t)(e))
#define SLR_IRQ_STATUS              0x030u
#define SLR_IRQ_ENABLE              0x034u
#define SLR_POSE_COMMIT             0x038u
#define SLR_FRAME_COUNT             0x03Cu
#define SLR_BG_COLOR(e)             (0x040u + 4u * (uint32_t)(e))
#define SLR_SLOT_OWNER              0x048u
#define SLR_BE_MSHR_MAX             0x04Cu
#define SLR_SHARP_K0(e)             (0x050u + 0x10u * (uint32_t)(e))
#define SLR_SHARP_K1(e)             (0x054u + 0x10u * (uint32_t)(e))
#define SLR_SHARP_K2(e)             (0x058u + 0x10u * (uint32_t)(e))
#define SLR_YUV_M01                 0x070u
#define SLR_YUV_M23                 0x074u
#define SLR_YUV_M45                 0x078u
#define SLR_YUV_M67                 0x07Cu
#define SLR_YUV_M8                  0x080u
#define SLR_YUV_OFFSET              0x084u
#define SLR_YUV_SITING              0x088u

/* pose block of slot s = 4 * eye + layer, global page */
#define SLR_SLOT(eye, layer)        (4u * (uint32_t)(eye) + (uint32_t)(layer))
#define SLR_POSE_BLOCK(s)           (0x100u + 0x40u * (uint32_t)(s))
#define SLR_POSE_H(s, k)            (SLR_POSE_BLOCK(s) + 4u * (uint32_t)(k))
#define SLR_POSE_RECT0(s)           (SLR_POSE_BLOCK(s) + 0x24u)
#define SLR_POSE_RECT1(s)           (SLR_POSE_BLOCK(s) + 0x28u)

/* context page */
#define SLR_C_CTRL                  0x000u
#define SLR_C_POLICY                0x004u
#define SLR_C_STREAM                0x008u
#define SLR_C_RATE                  0x00Cu
#define SLR_C_CAP                   0x010u
#define SLR_C_FILL                  0x014u
#define SLR_C_WATCHDOG              0x018u
#define SLR_C_STATUS                0x01Cu
#define SLR_C_IRQ_STATUS            0x020u
#define SLR_C_IRQ_ENABLE            0x024u
#define SLR_C_RESET                 0x028u
#define SLR_C_FAULT_CODE            0x02Cu
#define SLR_C_FAULT_ADDR_LO         0x030u
#define SLR_C_FAULT_ADDR_HI         0x034u
#define SLR_C_RING_BASE_LO          0x040u
#define SLR_C_RING_BASE_HI          0x044u
#define SLR_C_RING_SIZE             0x048u
#define SLR_C_RING_PROD             0x04Cu
#define SLR_C_RING_CONS             0x050u
#define SLR_C_BIND_COMMIT           0x054u

/* binding block of slot s, in the owning context's page */
#define SLR_BIND_BLOCK(s)           (0x100u + 0x40u * (uint32_t)(s))
#define SLR_B_CTRL(s)               (SLR_BIND_BLOCK(s) + 0x00u)
#define SLR_B_BASE_LO(s)            (SLR_BIND_BLOCK(s) + 0x04u)
#define SLR_B_BASE_HI(s)            (SLR_BIND_BLOCK(s) + 0x08u)
#define SLR_B_PITCH(s)              (SLR_BIND_BLOCK(s) + 0x0Cu)
#define SLR_B_SIZE(s)               (SLR_BIND_BLOCK(s) + 0x10u)
#define SLR_B_CBASE_LO(s)           (SLR_BIND_BLOCK(s) + 0x14u)
#define SLR_B_CBASE_HI(s)           (SLR_BIND_BLOCK(s) + 0x18u)
#define SLR_B_MESH_LO(s)            (SLR_BIND_BLOCK(s) + 0x1Cu)
#define SLR_B_MESH_HI(s)            (SLR_BIND_BLOCK(s) + 0x20u)
#define SLR_B_BORDER(s)             (SLR_BIND_BLOCK(s) + 0x24u)

/* CTRL */
#define SLR_CTRL_ENGINE_EN          (1u << 0)
#define SLR_CTRL_EYE0_EN            (1u << 1)
#define SLR_CTRL_EYE1_EN            (1u << 2)
#define SLR_CTRL_LAYOUT_SBS         (1u << 3)

/* STATUS */
#define SLR_STATUS_IDLE             (1u << 0)
#define SLR_STATUS_BIND_PENDING(e)  (1u << (1u + (uint32_t)(e)))

/* PANEL_SIZE */
#define SLR_PANEL_WIDTH_SHIFT       0u
#define SLR_PANEL_WIDTH_MASK        0x00000FFFu
#define SLR_PANEL_HEIGHT_SHIFT      16u
#define SLR_PANEL_HEIGHT_MASK       0x0FFF0000u

/* LEAD_TARGET, CYCLES_PER_US, BE_QUANTUM, BE_MSHR_MAX */
#define SLR_LEAD_TARGET_MASK        0x0000000Fu
#define SLR_CYCLES_PER_US_MASK      0x00000FFFu
#define SLR_BE_QUANTUM_MASK         0x0000FFFFu
#define SLR_BE_MSHR_MAX_MASK        0x000000FFu

/* DISP_SECURE */
#define SLR_DISP_SECURE_SECURE      (1u << 0)

/* pixel words: UNDERRUN_COLOR, BG_COLORe */
#define SLR_PIXEL_R_SHIFT           0u
#define SLR_PIXEL_G_SHIFT           10u
#define SLR_PIXEL_B_SHIFT           20u
#define SLR_PIXEL_MASK              0x3FFFFFFFu

/* IRQ_STATUS, IRQ_ENABLE */
#define SLR_IRQ_UNDERRUN(e)         (1u << (0u + (uint32_t)(e)))
#define SLR_IRQ_FRAME(e)            (1u << (2u + (uint32_t)(e)))
#define SLR_IRQ_MASK                0x0000000Fu

/* POSE_COMMIT, C_BIND_COMMIT */
#define SLR_COMMIT_EYE(e)           (1u << (uint32_t)(e))

/* FRAME_COUNT */
#define SLR_FRAME_COUNT_SHIFT(e)    (16u * (uint32_t)(e))
#define SLR_FRAME_COUNT_MASK        0x0000FFFFu

/* SLOT_OWNER */
#define SLR_OWNER_CTX_SHIFT(s)      (4u * (uint32_t)(s))
#define SLR_OWNER_CTX_MASK(s)       (0x7u << SLR_OWNER_CTX_SHIFT(s))
#define SLR_OWNER_VALID(s)          (0x8u << SLR_OWNER_CTX_SHIFT(s))

/* SHARPe_K0, K1, K2 */
#define SLR_SHARP_K00_SHIFT         0u
#define SLR_SHARP_K01_SHIFT         8u
#define SLR_SHARP_K02_SHIFT         16u
#define SLR_SHARP_K10_SHIFT         24u
#define SLR_SHARP_K11_SHIFT         0u
#define SLR_SHARP_K12_SHIFT         8u
#define SLR_SHARP_K20_SHIFT         16u
#define SLR_SHARP_K21_SHIFT         24u
#define SLR_SHARP_K22_SHIFT         0u
#define SLR_SHARP_COEF_MASK         0xFFu
#define SLR_SHARP_SHIFT_SHIFT       8u
#define SLR_SHARP_SHIFT_MASK        0x00000F00u
#define SLR_SHARP_ENABLE            (1u << 16)

/* YUV_Mxx, YUV_OFFSET, YUV_SITING */
#define SLR_YUV_M_LO_SHIFT          0u
#define SLR_YUV_M_HI_SHIFT          16u
#define SLR_YUV_M_MASK              0xFFFFu
#define SLR_YUV_Y_OFFSET_SHIFT      0u
#define SLR_YUV_Y_OFFSET_MASK       0x000003FFu
#define SLR_YUV_C_OFFSET_SHIFT      16u
#define SLR_YUV_C_OFFSET_MASK       0x03FF0000u
#define SLR_YUV_SITE_X              (1u << 0)
#define SLR_YUV_SITE_Y              (1u << 1)

/* pose RECT0, RECT1 */
#define SLR_RECT_X_SHIFT            0u
#define SLR_RECT_X_MASK             0x00000FFFu
#define SLR_RECT_Y_SHIFT            16u
#define SLR_RECT_Y_MASK             0x0FFF0000u

/* C_CTRL */
#define SLR_C_CTRL_OPEN             (1u << 0)

/* C_POLICY */
#define SLR_C_POLICY_WEIGHT_SHIFT   0u
#define SLR_C_POLICY_WEIGHT_MASK    0x000000FFu
#define SLR_C_POLICY_WAYS_SHIFT     8u
#define SLR_C_POLICY_WAYS_MASK      0x0000FF00u
#define SLR_C_POLICY_BE_CLASS       (1u << 16)

/* C_STREAM */
#define SLR_C_STREAM_SID_SHIFT      0u
#define SLR_C_STREAM_SID_MASK       0x000000FFu
#define SLR_C_STREAM_PROT_SHIFT     8u
#define SLR_C_STREAM_PROT_MASK      0x00000700u
#define SLR_PROT_PRIVILEGED         0x1u
#define SLR_PROT_NONSECURE          0x2u
#define SLR_PROT_INSTRUCTION        0x4u

/* C_RATE */
#define SLR_C_RATE_RATE_SHIFT       0u
#define SLR_C_RATE_RATE_MASK        0x0000FFFFu
#define SLR_C_RATE_DEPTH_SHIFT      16u
#define SLR_C_RATE_DEPTH_MASK       0xFFFF0000u

/* C_CAP */
#define SLR_C_CAP_OUT_SHIFT         0u
#define SLR_C_CAP_OUT_MASK          0x000000FFu
#define SLR_C_CAP_MSHR_SHIFT        8u
#define SLR_C_CAP_MSHR_MASK         0x0000FF00u

/* C_WATCHDOG */
#define SLR_C_WATCHDOG_MASK         0x0000FFFFu

/* C_STATUS */
#define SLR_C_STATUS_OPEN           (1u << 0)
#define SLR_C_STATUS_HALTED         (1u << 1)
#define SLR_C_STATUS_RESETTING      (1u << 2)
#define SLR_C_STATUS_JOB_RUNNING    (1u << 3)

/* C_IRQ_STATUS, C_IRQ_ENABLE */
#define SLR_C_IRQ_JOB_DONE          (1u << 0)
#define SLR_C_IRQ_FAULT             (1u << 1)
#define SLR_C_IRQ_RESET_DONE        (1u << 2)
#define SLR_C_IRQ_MASK              0x00000007u

/* C_RESET */
#define SLR_C_RESET_RESET           (1u << 0)

/* C_FAULT_CODE */
#define SLR_C_FAULT_CODE_SHIFT      0u
#define SLR_C_FAULT_CODE_MASK       0x0000000Fu
#define SLR_C_FAULT_DESC_SHIFT      8u
#define SLR_C_FAULT_DESC_MASK       0x00000F00u
#define SLR_FAULT_NONE              0u
#define SLR_FAULT_RD_SLVERR         1u
#define SLR_FAULT_RD_DECERR         2u
#define SLR_FAULT_WR_SLVERR         3u
#define SLR_FAULT_WR_DECERR         4u
#define SLR_FAULT_DESC              5u
#define SLR_FAULT_WD_READ           6u
#define SLR_FAULT_WD_JOB            7u
#define SLR_DESC_ERR_KIND           1u
#define SLR_DESC_ERR_RESERVED       2u
#define SLR_DESC_ERR_ALIGN          3u
#define SLR_DESC_ERR_SIZE           4u
#define SLR_DESC_ERR_FORMAT         5u

/* 40-bit addresses: C_FAULT_ADDR, C_RING_BASE, B_BASE, B_CBASE, B_MESH */
#define SLR_ADDR_LO_MASK            0xFFFFFFC0u
#define SLR_ADDR_HI_MASK            0x000000FFu
#define SLR_FAULT_ADDR_LO_MASK      0xFFFFFFFFu

/* C_RING_SIZE, C_RING_PROD, C_RING_CONS */
#define SLR_C_RING_SIZE_MASK        0x0000000Fu
#define SLR_C_RING_INDEX_MASK       0x0000FFFFu

/* B_CTRL */
#define SLR_B_CTRL_ENABLE           (1u << 0)
#define SLR_B_CTRL_FORMAT_SHIFT     1u
#define SLR_B_CTRL_FORMAT_MASK      0x0000000Eu
#define SLR_B_CTRL_MESH             (1u << 4)
#define SLR_B_CTRL_PROTECT          (1u << 5)
#define SLR_FORMAT_RGBA8            0u
#define SLR_FORMAT_RGB10A2          1u
#define SLR_FORMAT_YUV420           2u

/* B_PITCH, B_SIZE */
#define SLR_B_PITCH_MASK            0x0000FFC0u
#define SLR_B_SIZE_WIDTH_SHIFT      0u
#define SLR_B_SIZE_WIDTH_MASK       0x00001FFFu
#define SLR_B_SIZE_HEIGHT_SHIFT     16u
#define SLR_B_SIZE_HEIGHT_MASK      0x1FFF0000u

/* reset values */
#define SLR_ID_VALUE                0x534C0100u
#define SLR_STATUS_RESET            0x00000001u
#define SLR_PANEL_SIZE_RESET        0x08700870u
#define SLR_LEAD_TARGET_RESET       0x00000006u
#define SLR_CYCLES_PER_US_RESET     0x000001C2u
#define SLR_BE_QUANTUM_RESET        0x00000040u
#define SLR_W_THRESH_RESET          0x00000100u
#define SLR_BE_MSHR_MAX_RESET       0x00000040u
#define SLR_SHARP_K1_RESET          0x00000001u
#define SLR_C_POLICY_RESET          0x0000FF01u
#define SLR_C_CAP_RESET             0x000080FFu

#endif
