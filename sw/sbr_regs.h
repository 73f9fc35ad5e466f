#ifndef SBR_REGS_H
#define SBR_REGS_H

#include <stdint.h>

/* byte offsets from the hub's APB base */
#define SBR_ID 0x000u
#define SBR_PARAM 0x004u
#define SBR_LINK_CTRL 0x010u
#define SBR_LINK_STATUS 0x014u
#define SBR_UP_ERRORS 0x018u
#define SBR_DN_ERRORS 0x01Cu
#define SBR_SEQ_STATE 0x020u
#define SBR_IRQ_STATUS 0x030u
#define SBR_IRQ_ENABLE 0x034u
#define SBR_BOOT_CTRL 0x040u
#define SBR_SEQ_STATUS 0x044u
#define SBR_MARCH_LEN 0x048u
#define SBR_MARCH_ELEM(e) (0x060u + 4u * (uint32_t)(e))
#define SBR_LIVE(i) (0x080u + 4u * (uint32_t)(i))
#define SBR_RECORD(i) (0x0C0u + 4u * (uint32_t)(i))

/* ID */
#define SBR_ID_MAGIC 0x5B15u
#define SBR_ID_MAGIC_SHIFT 16
#define SBR_ID_VERSION_SHIFT 8
#define SBR_ID_VERSION_MASK 0xFFu
#define SBR_ID_HUB_MASK 0xFu

/* PARAM */
#define SBR_PARAM_NUM_MEMS(v) ((v) & 0x1Fu)
#define SBR_PARAM_ADDR_W(v) (((v) >> 8) & 0x1Fu)
#define SBR_PARAM_COL_BITS(v) (((v) >> 16) & 0x7u)
#define SBR_PARAM_NUM_SEGS(v) (((v) >> 24) & 0x7Fu)

/* LINK_CTRL */
#define SBR_LINK_CTRL_UP_STOP (1u << 0)
#define SBR_LINK_CTRL_DN_STOP (1u << 1)
#define SBR_LINK_CTRL_CLEAR (1u << 8)

/* LINK_STATUS */
#define SBR_LINK_UP_LOCKED (1u << 0)
#define SBR_LINK_UP_TX_UP (1u << 1)
#define SBR_LINK_UP_CREDITS(v) (((v) >> 2) & 0x7u)
#define SBR_LINK_DN_LOCKED (1u << 8)
#define SBR_LINK_DN_TX_UP (1u << 9)
#define SBR_LINK_DN_CREDITS(v) (((v) >> 10) & 0x7u)

/* UP_ERRORS, DN_ERRORS */
#define SBR_ERR_CRC(v) ((v) & 0xFFu)
#define SBR_ERR_STOMPED(v) (((v) >> 8) & 0xFFu)
#define SBR_ERR_FRAMING(v) (((v) >> 16) & 0xFFu)

/* SEQ_STATE */
#define SBR_SEQ_EXPECTED(v) ((v) & 0xFFu)
#define SBR_SEQ_REPLAY_VALID (1u << 8)

/* IRQ_STATUS, IRQ_ENABLE */
#define SBR_IRQ_DONE (1u << 0)
#define SBR_IRQ_UNREPAIRABLE (1u << 1)
#define SBR_IRQ_WATCHDOG (1u << 2)
#define SBR_IRQ_CHAIN (1u << 3)
#define SBR_IRQ_LINK (1u << 4)

/* BOOT_CTRL */
#define SBR_BOOT_RELOAD (1u << 0)
#define SBR_BOOT_START (1u << 1)
#define SBR_BOOT_BG_SOLID (1u << 4)
#define SBR_BOOT_BG_CHECKER (1u << 5)
#define SBR_BOOT_WDOG_SHIFT 8
#define SBR_BOOT_WDOG_MASK (0x1Fu << SBR_BOOT_WDOG_SHIFT)

/* SEQ_STATUS */
#define SBR_SEQ_STATE_FIELD(v) ((v) & 0x7u)
#define SBR_SEQ_RUNNING (1u << 4)
#define SBR_SEQ_MEM_READY (1u << 5)
#define SBR_SEQ_CHAIN_FAIL (1u << 6)
#define SBR_SEQ_WDOG_EXPIRED (1u << 7)
#define SBR_SEQ_RELOAD_FALLBACK (1u << 8)

/* MARCH_ELEM: order, last operation index, four operations of {invert, write} */
#define SBR_MARCH_DOWN (1u << 10)
#define SBR_MARCH_LAST_OP(n) (((uint32_t)(n) & 0x3u) << 8)
#define SBR_MARCH_OP(j, write, invert) \
  ((((uint32_t)(write) & 1u) | (((uint32_t)(invert) & 1u) << 1)) << (2u * (uint32_t)(j)))

/* LIVE, RECORD */
#define SBR_MEM_STATE(v) ((v) & 0x7u)
#define SBR_MEM_TIMEOUT (1u << 4)
#define SBR_MEM_ROW(v) (((v) >> 16) & 0xFFFFu)
#define SBR_MEM_ENTRY(state, row) (((uint32_t)(state) & 0x7u) | (((uint32_t)(row) & 0xFFFFu) << 16))

enum sbr_mem_state {
  SBR_MEM_NOT_RUN = 0,
  SBR_MEM_PASS = 1,
  SBR_MEM_ALLOCATED = 2,
  SBR_MEM_REPAIRED = 3,
  SBR_MEM_UNREPAIRABLE = 4
};

/* logic BIST companion: control register on its control segment, 40 bits, bit 0 shifted first */
#define SBR_LBIST_CTL_BITS 40u
#define SBR_LBIST_PIPE_DEPTH 4u
#define SBR_LBIST_MAX_COMMIT 4096u
#define SBR_LBIST_POLY 0x00400007u
#define SBR_LBIST_INJECT 0x01010101u

/* as shifted in: value in bits 31:0, field in the low bits of the upper word */
#define SBR_LBIST_CMD_HI(op, field) ((((uint32_t)(op) & 0x7u) << 4) | ((uint32_t)(field) & 0xFu))

/* as captured: value of the read field in bits 31:0, status byte in bits 39:32 */
#define SBR_LBIST_STATE(status) ((status) & 0x7u)
#define SBR_LBIST_RESULT(status) (((status) >> 3) & 0xFu)
#define SBR_LBIST_LENGTH_ERROR (1u << 7)
#define SBR_LBIST_COUNT(status) (((status) >> 16) & 0x1FFFu)

enum sbr_lbist_op {
  SBR_LBIST_NOP = 0,
  SBR_LBIST_WRITE = 1,
  SBR_LBIST_START_BIST = 2,
  SBR_LBIST_START_SCAN = 3,
  SBR_LBIST_STOP = 4,
  SBR_LBIST_EXIT = 5
};

enum sbr_lbist_field {
  SBR_LBIST_SEED = 0,
  SBR_LBIST_PATTERNS = 1,
  SBR_LBIST_LENGTH = 2,
  SBR_LBIST_PULSES = 3,
  SBR_LBIST_INTERVAL = 4,
  SBR_LBIST_SETTLE = 5,
  SBR_LBIST_RATE = 6,
  SBR_LBIST_WARMUP = 7,
  SBR_LBIST_MASK_LO = 8,
  SBR_LBIST_MASK_HI = 9,
  SBR_LBIST_SIGNATURE = 10,
  SBR_LBIST_PATTERN_COUNT = 11,
  SBR_LBIST_STATUS = 12
};

enum sbr_lbist_state {
  SBR_LBIST_IDLE = 0,
  SBR_LBIST_BIST = 1,
  SBR_LBIST_WINDOW = 2,
  SBR_LBIST_SCAN = 3,
  SBR_LBIST_DONE = 4,
  SBR_LBIST_STOPPED = 5,
  SBR_LBIST_ABORTED = 6
};

enum sbr_lbist_result {
  SBR_LBIST_NONE = 0,
  SBR_LBIST_OK = 1,
  SBR_LBIST_BUSY = 2,
  SBR_LBIST_NO_POWER = 3,
  SBR_LBIST_RANGE = 4,
  SBR_LBIST_LENGTH_LONG = 5,
  SBR_LBIST_BAD_OP = 6
};

#endif
