/* Otoro-TF register map */

#ifndef OTF_REGS_H
#define OTF_REGS_H

#include <stdint.h>

#define OTF_ID_VALUE 0x4F544612u
#define OTF_ID_MAJOR(id) (((id) >> 4) & 0xFu)
#define OTF_ID_MINOR(id) ((id) & 0xFu)

/* Identification and control */
#define OTF_ID 0x000u
#define OTF_CTRL 0x004u
#define OTF_STATUS 0x008u
#define OTF_BUILD 0x00Cu

#define OTF_CTRL_ENABLE (1u << 0)
#define OTF_CTRL_COMMIT (1u << 1)
#define OTF_CTRL_CLEAR_COUNTERS (1u << 2)

#define OTF_STATUS_ENABLED (1u << 0)
#define OTF_STATUS_COMMIT_PENDING (1u << 1)
#define OTF_STATUS_ACTIVE_BANK (1u << 2)
#define OTF_STATUS_DP_IDLE (1u << 3)
#define OTF_STATUS_DP_IN_RESET (1u << 4)
#define OTF_STATUS_LATE_LINKS_SHIFT 16u
#define OTF_STATUS_LATE_LINKS_MASK (0xFFFu << 16)

#define OTF_BUILD_FIT_D0 (1u << 0)
#define OTF_BUILD_HIT_DROP_REFIT (1u << 1)
#define OTF_BUILD_NUM_COLS_SHIFT 8u
#define OTF_BUILD_NUM_COLS_MASK (0xFFu << 8)
#define OTF_BUILD_NUM_WORKERS_SHIFT 16u
#define OTF_BUILD_NUM_WORKERS_MASK (0xFFu << 16)

/* Counters, 32 bits, saturating */
#define OTF_EVENTS_IN 0x100u
#define OTF_EVENTS_OUT 0x104u
#define OTF_EVENTS_DROPPED 0x108u
#define OTF_WRONG_LAYER 0x10Cu
#define OTF_HIT_CAP 0x110u
#define OTF_MARKER_TIMEOUT_COUNT 0x114u
#define OTF_TAG_MISMATCH 0x118u
#define OTF_TAG_JUMP 0x11Cu
#define OTF_BIN_FULL 0x120u
#define OTF_CAND_CAP 0x124u
#define OTF_TRAILER_LOST 0x128u
#define OTF_SAT_TRACKS 0x12Cu
#define OTF_BAD_HIT 0x130u
#define OTF_STALE_MARKER 0x134u
#define OTF_REFITS 0x138u
#define OTF_REFIT_REJECTED 0x13Cu
#define OTF_LINK_FULL(i) (0x140u + 4u * (uint32_t)(i))
#define OTF_BAD_MARKER(i) (0x180u + 4u * (uint32_t)(i))
#define OTF_VERTICES 0x1B0u
#define OTF_SB_REMOVED 0x1B4u
#define OTF_SB_MISSING 0x1B8u
#define OTF_SB_RX_BAD 0x1BCu
#define OTF_SB_RX_LOST 0x1C0u
#define OTF_NUM_LINKS 12u

/* Shadow registers, copied into the inactive bank by COMMIT */
#define OTF_LINK_ENABLE 0x200u
#define OTF_MARKER_TIMEOUT 0x204u
#define OTF_SECTOR_PHI 0x208u
#define OTF_REF_RADIUS 0x20Cu
#define OTF_PHI_ROW_SCALE 0x210u
#define OTF_COL_STEP_SCALE 0x214u
#define OTF_BEND_TOL 0x218u
#define OTF_MAJORITY 0x21Cu
#define OTF_CHI2_CUT_RPHI 0x220u
#define OTF_CHI2_CUT_RZ 0x224u
#define OTF_QOPT_CUT 0x228u
#define OTF_OVERLAP_BAND 0x22Cu
#define OTF_SEED_COV(p) (0x240u + 4u * (uint32_t)(p))
#define OTF_HIT_VAR_RPHI(l) (0x260u + 4u * (uint32_t)(l))
#define OTF_HIT_VAR_Z(l) (0x280u + 4u * (uint32_t)(l))
#define OTF_PV_BIN_SHIFT 0x2A0u
#define OTF_PV_WINDOW 0x2A4u
#define OTF_PV_MIN_SUM 0x2A8u
#define OTF_PV_WEIGHT(m) (0x2B0u + 4u * (uint32_t)(m))
#define OTF_SB_CTRL 0x2C0u
#define OTF_SB_TIMEOUT 0x2C4u
#define OTF_SB_TOL_QOPT 0x2C8u
#define OTF_SB_TOL_PHI0 0x2CCu
#define OTF_SB_TOL_COT 0x2D0u
#define OTF_SB_TOL_Z0 0x2D4u
#define OTF_MS_RPHI(l, b) (0x400u + 4u * (16u * (uint32_t)(l) + (uint32_t)(b)))
#define OTF_MS_Z(l, b) (0x600u + 4u * (16u * (uint32_t)(l) + (uint32_t)(b)))

#define OTF_LINK_ENABLE_MASK 0xFFFu
#define OTF_MARKER_TIMEOUT_MASK 0xFFFFu
#define OTF_SECTOR_PHI_MASK 0xFFFFFu
#define OTF_REF_RADIUS_MASK 0xFFFFu
#define OTF_PHI_ROW_SCALE_MASK 0xFFFFu
#define OTF_COL_STEP_SCALE_MASK 0xFFFFu
#define OTF_BEND_TOL_MASK 0x7u
#define OTF_MAJORITY_MASK 0x7u
#define OTF_CHI2_CUT_MASK 0x3FFFu
#define OTF_QOPT_CUT_MASK 0xFFFFu
#define OTF_OVERLAP_BAND_MASK 0xFFFFFu
#define OTF_SEED_COV_MASK 0x7FFFFFFu
#define OTF_HIT_VAR_MASK 0xFFFFu
#define OTF_MS_MASK 0xFFFFu
#define OTF_PV_BIN_SHIFT_MASK 0xFu
#define OTF_PV_WINDOW_MASK 0x7u
#define OTF_PV_MIN_SUM_MASK 0xFFFu
#define OTF_SB_CTRL_MASK 0x3u
#define OTF_SB_TIMEOUT_MASK 0xFFu
#define OTF_SB_TOL_QOPT_MASK 0xFFFFu
#define OTF_SB_TOL_PHI0_MASK 0x3FFFFu
#define OTF_SB_TOL_COT_MASK 0x3FFFu
#define OTF_SB_TOL_Z0_MASK 0x3FFFu

/* SB_CTRL sides, bit 0 the lower and bit 1 the upper neighbour */
#define OTF_SB_CTRL_LO_EN (1u << 0)
#define OTF_SB_CTRL_HI_EN (1u << 1)

/* PV_WEIGHT[m] holds the weight of |q/pT| bucket 4m + j in byte j */
#define OTF_PV_WEIGHT_REG(k) ((uint32_t)(k) / 4u)
#define OTF_PV_WEIGHT_SHIFT(k) (8u * ((uint32_t)(k) % 4u))
#define OTF_PV_WEIGHT_FIELD_MASK 0xFFu

/* Reset values of the shadows and banks */
#define OTF_LINK_ENABLE_RESET 0xFFFu
#define OTF_MARKER_TIMEOUT_RESET 0x0200u
#define OTF_SECTOR_PHI_RESET 0x00000u
#define OTF_REF_RADIUS_RESET 0x5140u
#define OTF_PHI_ROW_SCALE_RESET 0x4800u
#define OTF_COL_STEP_SCALE_RESET 0x474Bu
#define OTF_BEND_TOL_RESET 2u
#define OTF_MAJORITY_RESET 5u
#define OTF_CHI2_CUT_RPHI_RESET 0x0547u
#define OTF_CHI2_CUT_RZ_RESET 0x05E1u
#define OTF_QOPT_CUT_RESET 0x5555u
#define OTF_OVERLAP_BAND_RESET 0x00B61u
#define OTF_SEED_COV_RESET 0x1000000u
#define OTF_PV_BIN_SHIFT_RESET 6u
#define OTF_PV_WINDOW_RESET 3u
#define OTF_PV_MIN_SUM_RESET 0x020u
#define OTF_PV_WEIGHT0_RESET 0x20202010u
#define OTF_PV_WEIGHT1_RESET 0x1114171Cu
#define OTF_PV_WEIGHT2_RESET 0x0B0C0D0Fu
#define OTF_PV_WEIGHT3_RESET 0x0809090Au
#define OTF_SB_CTRL_RESET 0u
#define OTF_SB_TIMEOUT_RESET 0x80u
#define OTF_SB_TOL_QOPT_RESET 0x0200u
#define OTF_SB_TOL_PHI0_RESET 0x00100u
#define OTF_SB_TOL_COT_RESET 0x0040u
#define OTF_SB_TOL_Z0_RESET 0x0040u

/* Accepted ranges, a write outside is clamped to the nearest end */
#define OTF_REF_RADIUS_MIN 8000u
#define OTF_REF_RADIUS_MAX 34560u
#define OTF_HIT_VAR_RPHI_MIN 5u
#define OTF_HIT_VAR_RPHI_MAX 0xFFFFu
#define OTF_HIT_VAR_Z_MIN 1u
#define OTF_HIT_VAR_Z_MAX 0xFFFFu
#define OTF_PV_BIN_SHIFT_MIN 0u
#define OTF_PV_BIN_SHIFT_MAX 8u
#define OTF_PV_WINDOW_MIN 1u
#define OTF_PV_WINDOW_MAX 7u
#define OTF_SB_TIMEOUT_MIN 1u
#define OTF_SB_TIMEOUT_MAX 255u

/* Geometry table, written only while disabled and idle */
#define OTF_BLOCK_LAYER(k) (0x300u + 4u * (uint32_t)(k))
#define OTF_BLOCK_LAYER_MASK 0x7u
#define OTF_BLOCK_LAYER_NONE 7u
#define OTF_GEO_ADDR 0x380u
#define OTF_GEO_ADDR_MASK 0xFFFu
#define OTF_GEO_DATA(j) (0x384u + 4u * (uint32_t)(j))
#define OTF_GEO_CMD 0x394u
#define OTF_GEO_CMD_WRITE 1u
#define OTF_GEO_CMD_READ 2u

#define OTF_NUM_LAYERS 6u
#define OTF_NUM_PARAMS 5u
#define OTF_MS_BUCKETS 16u
#define OTF_GEO_BLOCKS 16u
#define OTF_PV_BUCKETS 16u
#define OTF_PV_WEIGHT_REGS 4u
#define OTF_SB_SIDES 2u

#endif
