/* Borax-CP register map */

#ifndef BX_REGS_H
#define BX_REGS_H

#include <stdint.h>

/* Control and status */
#define BX_ID                 0x000000u
#define BX_BUILD              0x000004u
#define BX_STATUS             0x000008u
#define BX_INT_STATUS         0x00000Cu
#define BX_INT_ENABLE         0x000010u
#define BX_CONTROL            0x000014u
#define BX_ARM_ERROR          0x000018u

/* Frame and time base */
#define BX_FRAME_START_LO     0x000020u
#define BX_FRAME_START_HI     0x000024u
#define BX_FRAME_STOP_LO      0x000028u
#define BX_FRAME_STOP_HI      0x00002Cu
#define BX_FRAME_NUMBER       0x000030u
#define BX_TIMEBASE_LO        0x000038u
#define BX_TIMEBASE_HI        0x00003Cu

/* Configuration, locked while a frame is armed */
#define BX_LINK_ENABLE        0x000040u
#define BX_HORIZON            0x000044u
#define BX_WATCHDOG_LIMIT     0x000048u
#define BX_PROMPT_WINDOW      0x00004Cu
#define BX_DELAY              0x000050u
#define BX_POLICY             0x000054u
#define BX_TRANSAXIAL_COUNT   0x000058u
#define BX_RADIAL_BINS        0x00005Cu
#define BX_TOF_WIDTH          0x000060u
#define BX_TOF_BINS           0x000064u
#define BX_HIST_BASE_P_LO     0x000068u
#define BX_HIST_BASE_P_HI     0x00006Cu
#define BX_HIST_BASE_D_LO     0x000070u
#define BX_HIST_BASE_D_HI     0x000074u
#define BX_RING_BASE_LO       0x000078u
#define BX_RING_BASE_HI       0x00007Cu
#define BX_RING_SIZE          0x000080u
#define BX_PRODUCER_ADDR_LO   0x00008Cu
#define BX_PRODUCER_ADDR_HI   0x000090u
#define BX_IDLE_TIMEOUT       0x000094u
#define BX_STATS_BASE_LO      0x000098u
#define BX_STATS_BASE_HI      0x00009Cu

/* Ring indices, never locked */
#define BX_RING_CONSUMER      0x000084u
#define BX_RING_PRODUCER      0x000088u

/* Losses and stalls */
#define BX_LOST_PROMPT        0x0000A0u
#define BX_LOST_DELAYED       0x0000A4u
#define BX_LOST_OTHER         0x0000A8u
#define BX_LINK_STALLED       0x0000C0u

/* Arrays and table windows */
#define BX_MODULE_BASE(l)     (0x000100u + 4u * (uint32_t)(l))
#define BX_SECTOR_ACCEPT(a)   (0x000200u + 4u * (uint32_t)(a))
#define BX_STAGE_COUNTER(i)   (0x000400u + 4u * (uint32_t)(i))
#define BX_LINK_COUNTER(l, j) (0x001000u + 64u * (uint32_t)(l) + 4u * (uint32_t)(j))
#define BX_RING_DIFF(d)       (0x004000u + 4u * (uint32_t)(d))
#define BX_CRYSTAL_MAP(k)     (0x008000u + 4u * (uint32_t)(k))
#define BX_CALIB_LO(l, k)     (0x100000u + 0x10000u * (uint32_t)(l) + 8u * (uint32_t)(k))
#define BX_CALIB_HI(l, k)     (BX_CALIB_LO(l, k) + 4u)

/* Sizes */
#define BX_MAX_LINKS          24u
#define BX_LINK_COUNTERS      16u
#define BX_STAGE_COUNTERS     32u
#define BX_RING_DIFF_ENTRIES  512u

/* Reset values other than zero */
#define BX_ID_VALUE               0xB0AC0100u
#define BX_HORIZON_RESET          10240u
#define BX_WATCHDOG_LIMIT_RESET   250000u
#define BX_PROMPT_WINDOW_RESET    500u
#define BX_DELAY_RESET            12500u
#define BX_POLICY_RESET           0x101u
#define BX_TRANSAXIAL_COUNT_RESET 1024u
#define BX_RADIAL_BINS_RESET      511u
#define BX_TOF_WIDTH_RESET        40u
#define BX_TOF_BINS_RESET         13u
#define BX_RING_SIZE_RESET        2u

/* Write ranges */
#define BX_HORIZON_MAX          0xFFFFFu
#define BX_WATCHDOG_LIMIT_MAX   500000u
#define BX_PROMPT_WINDOW_MIN    62u
#define BX_PROMPT_WINDOW_MAX    1000u
#define BX_DELAY_MIN            2500u
#define BX_DELAY_MAX            125000u
#define BX_TRANSAXIAL_COUNT_MAX 4096u
#define BX_TOF_WIDTH_MAX        1023u
#define BX_RING_SIZE_MAX        4096u
#define BX_IDLE_TIMEOUT_MAX     0xFFFFFFu
#define BX_MODULE_BASE_MAX      4095u

/* Field masks */
#define BX_TIME_HI_MASK      0xFFFFu
#define BX_FRAME_NUMBER_MASK 0xFFFFu
#define BX_ADDR_HI_MASK      0xFFu
#define BX_ADDR_LO_MASK      0xFFFFFFE0u
#define BX_PRODUCER_LO_MASK  0xFFFFFFFCu

/* BUILD fields */
#define BX_BUILD_LINKS(v)          ((uint32_t)(v) & 0x1Fu)
#define BX_BUILD_LOG2_CRYSTALS(v)  (((uint32_t)(v) >> 8) & 0xFu)
#define BX_BUILD_WINDOW_DEPTH(v)   (((uint32_t)(v) >> 16) & 0x3Fu)
#define BX_BUILD_TOF_BINS_MAX(v)   (((uint32_t)(v) >> 24) & 0x3Fu)

/* STATUS bits */
#define BX_STATUS_INIT_DONE    (1u << 0)
#define BX_STATUS_ARMED        (1u << 1)
#define BX_STATUS_OPEN         (1u << 2)
#define BX_STATUS_CLOSING      (1u << 3)
#define BX_STATUS_SWAP_PENDING (1u << 4)

/* CONTROL bits */
#define BX_CONTROL_ARM  (1u << 0)
#define BX_CONTROL_SWAP (1u << 1)

/* ARM_ERROR bits */
#define BX_ARM_ERROR_BUSY         (1u << 0)
#define BX_ARM_ERROR_INIT         (1u << 1)
#define BX_ARM_ERROR_TIME         (1u << 2)
#define BX_ARM_ERROR_SWAP_PENDING (1u << 3)

/* Frame arm limits, in time base LSB */
#define BX_ARM_LEAD_MIN    (UINT64_C(1) << 10)
#define BX_ARM_MARGIN      (UINT64_C(1) << 24)
#define BX_SWAP_LEAD_LIMIT ((UINT64_C(1) << 47) - BX_ARM_MARGIN)

/* Interrupt sources */
#define BX_INT_FRAME_DONE    (1u << 0)
#define BX_INT_ARM_REFUSED   (1u << 1)
#define BX_INT_SWAP_DONE     (1u << 2)
#define BX_INT_LINK_WATCHDOG (1u << 3)
#define BX_INT_LINK_ERROR    (1u << 4)
#define BX_INT_HIST_ERROR    (1u << 5)
#define BX_INT_LMODE_LOSS    (1u << 6)
#define BX_INT_LMODE_ERROR   (1u << 7)
#define BX_INT_INIT_DONE     (1u << 8)
#define BX_INT_BUFFER_DONE   (1u << 9)
#define BX_INT_ALL           0x3FFu

/* Multiples policies */
#define BX_POLICY_DISCARD  0u
#define BX_POLICY_TAKE_ALL 1u
#define BX_POLICY_HIGHEST  2u
#define BX_POLICY_PROMPT(p)  ((uint32_t)(p) << 0)
#define BX_POLICY_DELAYED(p) ((uint32_t)(p) << 8)

/* Calibration entry */
#define BX_CALIB_GAIN_UNITY 1024u

static inline uint64_t bx_calib_entry(int32_t time_offset, uint32_t energy_gain, int32_t energy_offset,
                                      uint32_t window_low, uint32_t window_high) {
  return ((uint64_t)((uint32_t)time_offset & 0x7FFu)) |
         ((uint64_t)(energy_gain & 0xFFFu) << 11) |
         ((uint64_t)((uint32_t)energy_offset & 0x7FFu) << 23) |
         ((uint64_t)(window_low & 0x3FFu) << 34) |
         ((uint64_t)(window_high & 0x3FFu) << 44);
}

/* Crystal map entry */
#define BX_MAP_ENTRY(ring, transaxial) \
  ((((uint32_t)(ring) & 0x7Fu) << 9) | ((uint32_t)(transaxial) & 0x1FFu))

/* Ring-difference entry, indexed by r_b - r_a + 256 */
#define BX_RING_DIFF_INDEX(delta) ((uint32_t)((int32_t)(delta) + 256))
#define BX_RING_DIFF_VALID        (1u << 31)
#define BX_RING_DIFF_ENTRY(plane_offset) \
  (BX_RING_DIFF_VALID | ((uint32_t)(int32_t)(plane_offset) & 0x3FFFFu))

/* Per-link counters */
enum bx_link_counter {
  BX_LINK_PACKETS = 0,
  BX_LINK_SINGLES,
  BX_LINK_CRC_ERRORS,
  BX_LINK_FRAMING_ERRORS,
  BX_LINK_SEQUENCE_GAPS,
  BX_LINK_LOST_PACKETS,
  BX_LINK_LOST_SINGLES,
  BX_LINK_RANGE_ERRORS,
  BX_LINK_TIME_ERRORS,
  BX_LINK_WATCHDOG,
  BX_LINK_TREADY_LOW,
  BX_LINK_ENERGY_REJECTS,
  BX_LINK_CALIB_LATE,
  BX_LINK_LATE_SINGLES,
  BX_LINK_OVERFLOWS,
  BX_LINK_RELEASED
};

/* Per-stage counters */
enum bx_stage_counter {
  BX_STAGE_BEFORE_START = 0,
  BX_STAGE_AFTER_STOP,
  BX_STAGE_BETWEEN_FRAMES,
  BX_STAGE_MERGED,
  BX_STAGE_PROMPT_GROUPS,
  BX_STAGE_PROMPT_PAIRS,
  BX_STAGE_PROMPT_MULTIPLES,
  BX_STAGE_PROMPT_REJECTS,
  BX_STAGE_PROMPT_OVERFLOWS,
  BX_STAGE_DELAYED_GROUPS,
  BX_STAGE_DELAYED_PAIRS,
  BX_STAGE_DELAYED_MULTIPLES,
  BX_STAGE_DELAYED_REJECTS,
  BX_STAGE_DELAYED_OVERFLOWS,
  BX_STAGE_DELAY_LINE_DROPS,
  BX_STAGE_RING_DROPS,
  BX_STAGE_RADIAL_DROPS,
  BX_STAGE_SATURATED_PROMPT,
  BX_STAGE_SATURATED_DELAYED,
  BX_STAGE_HIST_ERRORS,
  BX_STAGE_RECORDS_PROMPT,
  BX_STAGE_RECORDS_DELAYED,
  BX_STAGE_LOST_PROMPT,
  BX_STAGE_LOST_DELAYED,
  BX_STAGE_LOST_OTHER,
  BX_STAGE_LMODE_ERRORS
};

/* List-mode record types (bits 127:124) */
#define BX_RECORD_EVENT       0x1u
#define BX_RECORD_TIME_TAG    0x2u
#define BX_RECORD_GATE_TAG    0x3u
#define BX_RECORD_LOSS        0x4u
#define BX_RECORD_FRAME_OPEN  0x5u
#define BX_RECORD_FRAME_CLOSE 0x6u
#define BX_RECORD_GATE_STATE  0x7u

/* Descriptor status word (descriptor bytes 12 to 15) */
#define BX_DESC_BYTES_MASK 0x00FFFFFFu
#define BX_DESC_LENGTH_MASK 0x00FFFFFFu
#define BX_DESC_FRAME_END  (1u << 24)
#define BX_DESC_IDLE       (1u << 25)
#define BX_DESC_LOSS       (1u << 26)
#define BX_DESC_DONE       (1u << 31)

struct bx_descriptor {
  uint64_t address;
  uint32_t length;
  uint32_t status;
};

#endif
