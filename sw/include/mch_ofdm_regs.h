/* Machias-OFDM register map and field definitions for software */
#ifndef MCH_OFDM_REGS_H
#define MCH_OFDM_REGS_H

#include <stdint.h>

/* global registers */
#define MCH_REG_ID 0x0000u
#define MCH_REG_BUILD 0x0004u
#define MCH_REG_CTRL 0x0008u
#define MCH_REG_STATUS 0x000Cu
#define MCH_REG_IRQ_STATUS 0x0010u
#define MCH_REG_IRQ_ENABLE 0x0014u
#define MCH_REG_CHAIN_ERR 0x0018u
#define MCH_REG_TABLE_BUSY 0x001Cu
#define MCH_REG_ABORT 0x0020u
#define MCH_REG_BUF_PEAK 0x0024u

#define MCH_ID_VALUE 0x4D434801u

/* BUILD fields */
#define MCH_BUILD_SYNC_ONLY (1u << 0)
#define MCH_BUILD_CONTEXTS(v) (((v) >> 8) & 0xFFu)
#define MCH_BUILD_QUEUE_DEPTH(v) (((v) >> 16) & 0xFFu)
#define MCH_BUILD_CHAINS(v) (((v) >> 24) & 0xFFu)

/* CTRL fields */
#define MCH_CTRL_ENABLE (1u << 0)
#define MCH_CTRL_CHAIN_EN_SHIFT 4
#define MCH_CTRL_CHAIN_EN_MASK (0xFu << MCH_CTRL_CHAIN_EN_SHIFT)
#define MCH_CTRL_RESET 0x000000F1u

/* STATUS fields */
#define MCH_STATUS_QUEUED(v) ((v) & 0xFu)
#define MCH_STATUS_WINDOW_OPEN (1u << 8)
#define MCH_STATUS_READING (1u << 9)
#define MCH_STATUS_SLOTS_USED(v) (((v) >> 16) & 0x7Fu)

/* IRQ_STATUS and IRQ_ENABLE bits */
#define MCH_IRQ_REPORT (1u << 0)
#define MCH_IRQ_TIMEOUT (1u << 1)
#define MCH_IRQ_INVALID (1u << 2)
#define MCH_IRQ_LATE (1u << 3)
#define MCH_IRQ_ABORT (1u << 4)
#define MCH_IRQ_OVERFLOW (1u << 5)
#define MCH_IRQ_TVALID_ERR (1u << 6)
#define MCH_IRQ_TIME_ERR (1u << 7)

/* CHAIN_ERR bits */
#define MCH_CHAIN_ERR_TVALID(c) (1u << (c))
#define MCH_CHAIN_ERR_TIME (1u << 8)

/* TABLE_BUSY bits */
#define MCH_TABLE_BUSY_SET(s) (1u << (s))

/* BUF_PEAK fields, cleared by a write of any value */
#define MCH_BUF_PEAK_BACKLOG(v) ((v) & 0x7FFFu)
#define MCH_BUF_PEAK_SLOTS(v) (((v) >> 16) & 0x7Fu)

/* ABORT bits */
#define MCH_ABORT_WINDOW (1u << 0)
#define MCH_ABORT_BURST (1u << 1)

/* conditioner block, 16 words per chain */
#define MCH_REG_COND_BASE 0x0100u
#define MCH_REG_COND_STRIDE 0x0040u
#define MCH_REG_COND(chain, word) (MCH_REG_COND_BASE + MCH_REG_COND_STRIDE * (chain) + 4u * (word))
#define MCH_COND_CTRL 0
#define MCH_COND_DC 1
#define MCH_COND_IQ_A 2
#define MCH_COND_IQ_B 3
#define MCH_COND_AGC_TARGET 4
#define MCH_COND_AGC_TIMING 5
#define MCH_COND_AGC_SETTLE 6
#define MCH_COND_METER 7
#define MCH_COND_GAIN 8
#define MCH_COND_PWR 9
#define MCH_COND_I2 10
#define MCH_COND_Q2 11
#define MCH_COND_IQ 12

/* shadow block, latched into a context when its descriptor leaves the queue */
#define MCH_REG_SHD_BASE 0x0200u
#define MCH_REG_SHD(word) (MCH_REG_SHD_BASE + 4u * (word))
#define MCH_SHD_EDGE_X 0
#define MCH_SHD_EDGE_Y 1
#define MCH_SHD_BACKOFF 2
#define MCH_SHD_SPAN 3
#define MCH_SHD_THRESH 4
#define MCH_SHD_FRAC_WEIGHTS 5
#define MCH_SHD_FINE_THRESH 6
#define MCH_SHD_CE_FIR0 7
#define MCH_SHD_CE_FIR1 8
#define MCH_SHD_CE_UPDATE 9
#define MCH_SHD_PILOT_BOOST 10
#define MCH_SHD_TRK_LOOP 11
#define MCH_SHD_TRK_HYST 12
#define MCH_SHD_LLR_SCALE 13
#define MCH_SHD_DET_SCALE 14
#define MCH_SHD_DET_FLOOR 15
#define MCH_SHD_SPAN_MASK 0x00000FFFu

/* BACKOFF: z = round(cN * N + cCP * CP), cN signed Q0.16 in [15:0], cCP signed Q2.14 in [31:16] */
#define MCH_BACKOFF_SIZE_SHIFT 0
#define MCH_BACKOFF_SIZE_MASK 0x0000FFFFu
#define MCH_BACKOFF_CP_SHIFT 16
#define MCH_BACKOFF_CP_MASK 0xFFFF0000u
#define MCH_BACKOFF(size_q16, cp_q14) \
  ((((uint32_t)(cp_q14) << MCH_BACKOFF_CP_SHIFT) & MCH_BACKOFF_CP_MASK) | \
   ((uint32_t)(size_q16) & MCH_BACKOFF_SIZE_MASK))
#define MCH_BACKOFF_RESET 0x18A0FB80u

/* DET_FLOOR: coarse detector energy floor in LSB^2 per chain and sample, [15:0] */
#define MCH_DET_FLOOR_MASK 0x0000FFFFu
#define MCH_DET_FLOOR_RESET 0x00000400u

/* table sets, read-write while free (TABLE_BUSY clear), SLVERR while in use and in the gaps */
#define MCH_TSET_BASE(set) (0x4000u + 0x4000u * (set))
#define MCH_TSET_SIZE 0x4000u
#define MCH_TBL_X1(set, word) (MCH_TSET_BASE(set) + 0x0000u + 4u * (word))
#define MCH_TBL_X2(set, word) (MCH_TSET_BASE(set) + 0x0400u + 4u * (word))
#define MCH_TBL_PN(set, word) (MCH_TSET_BASE(set) + 0x0800u + 4u * (word))
#define MCH_TBL_PATTERN(set, entry) (MCH_TSET_BASE(set) + 0x0A00u + 4u * (entry))
#define MCH_TBL_V_LOW(set, entry) (MCH_TSET_BASE(set) + 0x2000u + 8u * (entry))
#define MCH_TBL_V_HIGH(set, entry) (MCH_TSET_BASE(set) + 0x2004u + 8u * (entry))
#define MCH_TBL_X1_WORDS 64
#define MCH_TBL_X2_WORDS 256
#define MCH_TBL_PN_WORDS 128
#define MCH_TBL_PATTERN_WORDS 16
#define MCH_TBL_V_ENTRIES 1024

/* bits held by a table word, the rest read as zero */
#define MCH_TBL_PATTERN_MASK 0x0000001Fu
#define MCH_TBL_V_HIGH_MASK 0x0000003Fu

/* bit position of the 2-bit product for step g (-9 to 9) in a 38-bit v word */
#define MCH_V_SHIFT(g) (2 * ((g) + 9))

#endif
