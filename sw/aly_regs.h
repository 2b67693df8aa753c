/* Aylsham-LSD register map */

#ifndef ALY_REGS_H
#define ALY_REGS_H

#include <stdint.h>

/* register offsets */
#define ALY_REG_ID 0x000u
#define ALY_REG_BUILD 0x004u
#define ALY_REG_VERSION 0x008u
#define ALY_REG_CTRL 0x010u
#define ALY_REG_STATUS 0x014u
#define ALY_REG_RING_HEAD 0x020u
#define ALY_REG_RING_TAIL 0x024u
#define ALY_REG_COMP_BASE 0x028u
#define ALY_REG_COMP_WR 0x02Cu
#define ALY_REG_COMP_RD 0x030u
#define ALY_REG_INPUT_CREDIT 0x034u
#define ALY_REG_JOB_SEQ 0x038u
#define ALY_REG_IRQ_STATUS 0x040u
#define ALY_REG_IRQ_ENABLE 0x044u
#define ALY_REG_ERROR_INFO 0x048u
#define ALY_REG_NOISE_FLOOR 0x050u
#define ALY_REG_LLR_CLIP 0x054u
#define ALY_REG_PM_CTRL 0x060u
#define ALY_REG_PM_IDLE 0x064u
#define ALY_REG_PM_THRESH 0x068u
#define ALY_REG_PM_STATUS 0x06Cu
#define ALY_REG_RING 0x800u

#define ALY_ID_VALUE 0x414C5944u
#define ALY_VERSION_VALUE 0x00010000u

/* ring */
#define ALY_RING_ENTRIES 64u
#define ALY_RING_PTR_MASK 0x7Fu
#define ALY_DESC_WORDS 8u
#define ALY_RING_WORD(entry, word) \
  (ALY_REG_RING + 32u * ((entry) & 0x3Fu) + 4u * (word))

/* BUILD */
#define ALY_BUILD_LAYERS(v) ((v) & 0x7u)
#define ALY_BUILD_ANTENNAS(v) (((v) >> 4) & 0xFu)
#define ALY_BUILD_ENGINES(v) (((v) >> 8) & 0x3u)
#define ALY_BUILD_DFTS (1u << 12)
#define ALY_BUILD_K16 (1u << 13)
#define ALY_BUILD_PRB_LIMIT(v) (((v) >> 16) & 0xFFFFu)

/* CTRL */
#define ALY_CTRL_ENABLE (1u << 0)
#define ALY_CTRL_ABORT (1u << 1)

/* STATUS */
#define ALY_STATUS_BUSY (1u << 0)
#define ALY_STATUS_ABORTING (1u << 1)
#define ALY_STATUS_RING_EMPTY (1u << 2)
#define ALY_STATUS_RING_FULL (1u << 3)
#define ALY_STATUS_CTX_BUSY(v) (((v) >> 8) & 0xFFu)

/* IRQ_STATUS and IRQ_ENABLE */
#define ALY_IRQ_DONE (1u << 0)
#define ALY_IRQ_ERROR (1u << 1)
#define ALY_IRQ_ABORT_DONE (1u << 2)
#define ALY_IRQ_RING_ERROR (1u << 3)
#define ALY_IRQ_COMP_ERROR (1u << 4)

/* ERROR_INFO */
#define ALY_ERROR_INFO_STATUS(v) ((v) & 0x7u)
#define ALY_ERROR_INFO_FIELD(v) (((v) >> 8) & 0xFFu)
#define ALY_ERROR_INFO_SLOT(v) (((v) >> 16) & 0x3Fu)

/* NOISE_FLOOR */
#define ALY_NOISE_FLOOR(mant, exp) \
  (((uint32_t)(mant) & 0xFFFFu) | (((uint32_t)(uint8_t)(int8_t)(exp)) << 16))

/* PM_CTRL */
#define ALY_PM_ENGINES_AUTO 0u
#define ALY_PM_ENGINES_ONE 1u
#define ALY_PM_ENGINES_ALL 2u
#define ALY_PM_GATE_EN (1u << 4)
#define ALY_PM_ENGINE_MODE(v) ((v) & 0x3u)

/* PM_THRESH, in units of 256 engine cycles (one K-best vector costs K/2) */
#define ALY_PM_THRESH(low, high) \
  (((uint32_t)(low) & 0xFFFFu) | (((uint32_t)(high) & 0xFFFFu) << 16))
#define ALY_PM_THRESH_LOW(v) ((v) & 0xFFFFu)
#define ALY_PM_THRESH_HIGH(v) (((v) >> 16) & 0xFFFFu)
#define ALY_PM_THRESH_UNIT 256u

/* PM_STATUS */
#define ALY_PM_STATUS_GATES(v) ((v) & 0x3FFu)
#define ALY_PM_STATUS_ENGINES(v) (((v) >> 16) & 0x3u)
#define ALY_PM_STATUS_QUIESCE (1u << 20)
#define ALY_PM_STATUS_DFTS_ON (1u << 21)
#define ALY_PM_STATUS_LOAD_HIGH (1u << 22)

/* descriptor word 0 */
#define ALY_D0_MODE_DFTS (1u << 0)
#define ALY_D0_LINEAR (1u << 1)
#define ALY_D0_SEED (1u << 2)
#define ALY_D0_TWO_CW (1u << 3)
#define ALY_D0_PACED (1u << 4)
#define ALY_D0_LAYERS(n) (((uint32_t)(n) & 0x7u) << 8)
#define ALY_D0_KBEST(code) (((uint32_t)(code) & 0x3u) << 12)
#define ALY_D0_GRAN(code) (((uint32_t)(code) & 0x3u) << 14)
#define ALY_D0_MOD0(code) (((uint32_t)(code) & 0x3u) << 16)
#define ALY_D0_MOD1(code) (((uint32_t)(code) & 0x3u) << 18)
#define ALY_D0_SCALE(q4) (((uint32_t)(q4) & 0xFFu) << 24)
#define ALY_D0_RESERVED 0x00F008E0u

/* descriptor word 1 */
#define ALY_D1_PRB(n) ((uint32_t)(n) & 0x1FFu)
#define ALY_D1_SYMBOLS(n) (((uint32_t)(n) & 0xFu) << 12)
#define ALY_D1_TAG(t) (((uint32_t)(t) & 0xFFFFu) << 16)
#define ALY_D1_RESERVED 0x00000E00u

/* descriptor words 2 to 7 */
#define ALY_DESC_RE_BASE 2u
#define ALY_DESC_RE_STRIDE 3u
#define ALY_DESC_CH_BASE 4u
#define ALY_DESC_CH_STRIDE 5u
#define ALY_DESC_LLR_BASE0 6u
#define ALY_DESC_LLR_BASE1 7u

/* encodings */
#define ALY_MOD_QPSK 0u
#define ALY_MOD_16QAM 1u
#define ALY_MOD_64QAM 2u
#define ALY_MOD_256QAM 3u
#define ALY_KBEST_4 0u
#define ALY_KBEST_8 1u
#define ALY_KBEST_16 2u
#define ALY_GRAN_2 0u
#define ALY_GRAN_4 1u
#define ALY_GRAN_6 2u
#define ALY_GRAN_12 3u

/* completion record */
#define ALY_RECORD_BYTES 32u
#define ALY_REC_TAG(w0) ((w0) & 0xFFFFu)
#define ALY_REC_STATUS(w0) (((w0) >> 16) & 0x7u)
#define ALY_REC_FIELD(w0) (((w0) >> 24) & 0xFFu)
#define ALY_REC_SLOT(w4) ((w4) & 0x3Fu)
#define ALY_REC_FLAG_READ_ERROR (1u << 8)
#define ALY_REC_FLAG_WRITE_ERROR (1u << 9)
#define ALY_REC_FLAG_ABORTED (1u << 10)

#define ALY_STATUS_OK 0u
#define ALY_STATUS_INVALID 1u
#define ALY_STATUS_READ_ERROR 2u
#define ALY_STATUS_WRITE_ERROR 3u
#define ALY_STATUS_ABORTED 4u

/* INVALID field codes */
#define ALY_FIELD_MODE 1u
#define ALY_FIELD_LAYERS 2u
#define ALY_FIELD_KBEST 3u
#define ALY_FIELD_CODEWORDS 4u
#define ALY_FIELD_PRB 5u
#define ALY_FIELD_SYMBOLS 6u
#define ALY_FIELD_DFTS_SIZE 7u
#define ALY_FIELD_DFTS_LOAD 8u
#define ALY_FIELD_ALIGN 9u
#define ALY_FIELD_RESERVED 10u

/* symbol header */
#define ALY_HDR_RE_EXP 0u
#define ALY_HDR_CH_EXP 1u
#define ALY_HDR_NOISE_MANT 2u
#define ALY_HDR_NOISE_EXP 4u
#define ALY_HDR_BYTES 32u

#endif
