/* Silverfish-RSP register map */

#ifndef SFR_REGS_H
#define SFR_REGS_H

#include <stdint.h>

#define SFR_PAGE_SIZE                0x1000u
#define SFR_SUP_BASE                 0x0000u
#define SFR_HEAD_BASE(h)             (0x1000u + (uint32_t)(h) * SFR_PAGE_SIZE)
#define SFR_ID_VALUE                 0x53465201u

/* Supervisor page */
#define SFR_ID                       0x000u
#define SFR_BUILD                    0x004u
#define SFR_HEAD_ENABLE              0x008u
#define SFR_WINDOW_LOCK              0x00Cu
#define SFR_HEAD_STATE               0x010u
#define SFR_SAFETY_STATUS            0x014u
#define SFR_SAFETY_IRQ_ENABLE        0x018u
#define SFR_ECC_STATUS               0x01Cu
#define SFR_WEIGHT(h)                (0x020u + 4u * (uint32_t)(h))
#define SFR_WIN_BASE_LO(h)           (0x040u + 16u * (uint32_t)(h))
#define SFR_WIN_BASE_HI(h)           (0x044u + 16u * (uint32_t)(h))
#define SFR_WIN_SIZE_LO(h)           (0x048u + 16u * (uint32_t)(h))
#define SFR_WIN_SIZE_HI(h)           (0x04Cu + 16u * (uint32_t)(h))
#define SFR_STREAM_BUCKET(h)         (0x080u + 16u * (uint32_t)(h))
#define SFR_STREAM_DEPTH(h)          (0x084u + 16u * (uint32_t)(h))
#define SFR_JOB_BUCKET(h)            (0x088u + 16u * (uint32_t)(h))
#define SFR_JOB_DEPTH(h)             (0x08Cu + 16u * (uint32_t)(h))
#define SFR_ECC_FIRST                0x0C0u
#define SFR_ECC_COUNT                0x0C4u
#define SFR_ECC_INJECT               0x0C8u
#define SFR_RESP_LIMIT               0x0CCu

#define SFR_BUILD_HEADS(v)           ((uint32_t)(v) & 0xFu)
#define SFR_BUILD_RANGE_LOG2(v)      (((uint32_t)(v) >> 4) & 0xFu)
#define SFR_BUILD_DOPPLER_LOG2(v)    (((uint32_t)(v) >> 8) & 0xFu)
#define SFR_BUILD_RX(v)              (((uint32_t)(v) >> 12) & 0x1Fu)
#define SFR_BUILD_TX(v)              (((uint32_t)(v) >> 17) & 0xFu)
#define SFR_WINDOW_LOCK_SET          (1u << 0)

#define SFR_WEIGHT_RANGE(w)          ((uint32_t)(w) & 0xFFu)
#define SFR_WEIGHT_DOPPLER(w)        (((uint32_t)(w) & 0xFFu) << 8)
#define SFR_WEIGHT_ANGLE(w)          (((uint32_t)(w) & 0xFFu) << 16)

#define SFR_BUCKET_RATE(r)           ((uint32_t)(r) & 0xFFFFu)
#define SFR_BUCKET_ENABLE            (1u << 31)
#define SFR_BUCKET_DEPTH(d)          ((uint32_t)(d) & 0xFFFFFFu)

#define SFR_HEAD_STATE_IDLE          0u
#define SFR_HEAD_STATE_RUN           1u
#define SFR_HEAD_STATE_DRAINING      2u
#define SFR_HEAD_STATE_HALTED        3u
#define SFR_HEAD_STATE_OF(v, h)      (((uint32_t)(v) >> (2u * (uint32_t)(h))) & 3u)

#define SFR_SAFETY_FATAL(h)          (1u << (h))
#define SFR_SAFETY_DRAIN_TIMEOUT(h)  (1u << (4u + (uint32_t)(h)))
#define SFR_SAFETY_ENABLE_REFUSED(h) (1u << (8u + (uint32_t)(h)))
#define SFR_SAFETY_ECC_SHARED        (1u << 12)
#define SFR_SAFETY_ECC_CORRECTED     (1u << 13)

#define SFR_ECC_ST_CORRECTED         (1u << 0)
#define SFR_ECC_ST_HEAD              (1u << 1)
#define SFR_ECC_ST_SHARED            (1u << 2)
#define SFR_ECC_ST_CAPTURED          (1u << 3)
#define SFR_ECC_FIRST_ADDR(v)        ((uint32_t)(v) & 0xFFFFu)
#define SFR_ECC_FIRST_RAM(v)         (((uint32_t)(v) >> 16) & 0x3Fu)
#define SFR_ECC_FIRST_UNCORRECTABLE  (1u << 24)
#define SFR_ECC_FIRST_HEAD(v)        (((uint32_t)(v) >> 25) & 3u)
#define SFR_ECC_FIRST_SHARED         (1u << 28)
#define SFR_ECC_COUNT_CORRECTED(v)   ((uint32_t)(v) & 0xFFFFu)
#define SFR_ECC_COUNT_UNCORRECTED(v) (((uint32_t)(v) >> 16) & 0xFFFFu)
#define SFR_ECC_INJECT_ONE(ram, h) \
  (((uint32_t)(ram) & 0x3Fu) | (((uint32_t)(h) & 3u) << 8) | (1u << 12))
#define SFR_ECC_INJECT_TWO(ram, h) \
  (((uint32_t)(ram) & 0x3Fu) | (((uint32_t)(h) & 3u) << 8) | (1u << 13))
#define SFR_ECC_INJECT_READ          (1u << 14)
#define SFR_ECC_INJECT_DATA_PAIR     (1u << 15)
#define SFR_ECC_INJECT_DISARM        0u

#define SFR_RESP_LIMIT_CYCLES(c)     ((uint32_t)(c) & 0xFFFFFu)
#define SFR_RESP_LIMIT_RESET         4096u

/* RAM groups of ECC_FIRST and ECC_INJECT */
#define SFR_RAM_INGEST_BUFFER        0u
#define SFR_RAM_INGEST_WINDOW        1u
#define SFR_RAM_CUBE_CHIRP           2u
#define SFR_RAM_CUBE_QUEUE           3u
#define SFR_RAM_DOPPLER_TILE         4u
#define SFR_RAM_DOPPLER_XBUF         5u
#define SFR_RAM_DOPPLER_ACCUM        6u
#define SFR_RAM_DOPPLER_WINDOW       7u
#define SFR_RAM_DOPPLER_RING         8u
#define SFR_RAM_DETECT_LINE          9u
#define SFR_RAM_DETECT_SUM           10u
#define SFR_RAM_DETECT_QUEUE         11u
#define SFR_RAM_ANGLE_GATHER         12u
#define SFR_RAM_ANGLE_TABLE          13u
#define SFR_RAM_ANGLE_GRID           14u
#define SFR_RAM_OUTPUT_STAGE         15u
#define SFR_RAM_OUTPUT_BEAT          16u
#define SFR_RAM_FFT_DELAY            17u

/* Head page: pending set */
#define SFR_GEOMETRY                 0x000u
#define SFR_TX_BAND_LO               0x004u
#define SFR_TX_BAND_HI               0x008u
#define SFR_FRONT                    0x00Cu
#define SFR_INTF_THRESHOLD           0x010u
#define SFR_SCALE_RD                 0x014u
#define SFR_SCALE_ANGLE              0x018u
#define SFR_CFAR                     0x01Cu
#define SFR_CFAR_ALPHA               0x020u
#define SFR_ANGLE                    0x024u
#define SFR_POINT_LIMIT              0x028u
#define SFR_DEADLINE                 0x02Cu
#define SFR_CUBE0_LO                 0x030u
#define SFR_CUBE0_HI                 0x034u
#define SFR_CUBE1_LO                 0x038u
#define SFR_CUBE1_HI                 0x03Cu

#define SFR_GEOMETRY_VALUE(range_log2, chirp_log2, num_rx, num_tx, band_log2) \
  (((uint32_t)(range_log2) & 0xFu) | (((uint32_t)(chirp_log2) & 0xFu) << 4) | \
   (((uint32_t)(num_rx) & 0x1Fu) << 8) | (((uint32_t)(num_tx) & 0xFu) << 16) | \
   (((uint32_t)(band_log2) & 0x7u) << 20))
#define SFR_FRONT_DC_ENABLE          (1u << 0)
#define SFR_FRONT_INTF_ENABLE        (1u << 1)
#define SFR_FRONT_TAPER_LOG2(v)      (((uint32_t)(v) & 0xFu) << 4)
#define SFR_FRONT_STALL_TIMEOUT(v)   (((uint32_t)(v) & 0xFFFFu) << 16)
#define SFR_INTF_THRESHOLD_VALUE(threshold, guard, wide) \
  (((uint32_t)(threshold) & 0xFFFFu) | (((uint32_t)(guard) & 0xFFu) << 16) | \
   (((uint32_t)(wide) & 0xFFu) << 24))
#define SFR_SCALE_RD_VALUE(range_scale, doppler_scale) \
  (((uint32_t)(range_scale) & 0x3FFu) | (((uint32_t)(doppler_scale) & 0x1FFu) << 16))
#define SFR_SCALE_ANGLE_VALUE(az_scale, el_scale, nci_shift) \
  (((uint32_t)(az_scale) & 0x3Fu) | (((uint32_t)(el_scale) & 0xFu) << 8) | \
   (((uint32_t)(nci_shift) & 0xFu) << 16))
#define SFR_CFAR_DIMS_BOTH           0u
#define SFR_CFAR_DIMS_RANGE          1u
#define SFR_CFAR_DIMS_DOPPLER        2u
#define SFR_CFAR_VALUE(dims, range_guard, range_train_log2, doppler_guard, doppler_train_log2) \
  (((uint32_t)(dims) & 3u) | (((uint32_t)(range_guard) & 7u) << 4) | \
   (((uint32_t)(range_train_log2) & 7u) << 8) | (((uint32_t)(doppler_guard) & 7u) << 12) | \
   (((uint32_t)(doppler_train_log2) & 7u) << 16))
#define SFR_CFAR_RANGE_OS            (1u << 2)
#define SFR_CFAR_DOPPLER_OS          (1u << 3)
#define SFR_CFAR_RANK_VALUE(range_rank, doppler_rank) \
  ((((uint32_t)(range_rank) & 0x3Fu) << 20) | (((uint32_t)(doppler_rank) & 0x3Fu) << 26))
#define SFR_CFAR_ALPHA_VALUE(range_alpha, doppler_alpha) \
  (((uint32_t)(range_alpha) & 0xFFFFu) | (((uint32_t)(doppler_alpha) & 0xFFFFu) << 16))
#define SFR_ANGLE_VALUE(az_log2, el_log2) \
  (((uint32_t)(az_log2) & 7u) | (((uint32_t)(el_log2) & 7u) << 4))

/* Head page: commit, control, status */
#define SFR_COMMIT                   0x040u
#define SFR_CONTROL                  0x044u
#define SFR_STATUS                   0x048u
#define SFR_IRQ_ENABLE               0x04Cu
#define SFR_STATE                    0x050u
#define SFR_RANGE_SAT                0x054u
#define SFR_DOPPLER_SAT              0x058u
#define SFR_ANGLE_SAT                0x05Cu
#define SFR_DROP_COUNT(c)            (0x060u + 4u * (uint32_t)(c))
#define SFR_FRAMES_STARTED           0x080u
#define SFR_FRAMES_DONE              0x084u
#define SFR_RING_DROPS               0x088u
#define SFR_SUMMARY_DROPS            0x08Cu
#define SFR_POINT_EXCESS             0x090u
#define SFR_DEADLINE_MISSES          0x094u
#define SFR_CONFIG_ERRORS            0x098u
#define SFR_INTF_WIDE                0x09Cu
#define SFR_RANGE_TIME               0x0A0u
#define SFR_DOPPLER_TIME             0x0A4u
#define SFR_DOPPLER_BACKLOG_TIME     0x0A8u
#define SFR_ANGLE_TIME               0x0ACu
#define SFR_ANGLE_BACKLOG_TIME       0x0B0u
#define SFR_RING_BASE_LO             0x0C0u
#define SFR_RING_BASE_HI             0x0C4u
#define SFR_RING_SIZE                0x0C8u
#define SFR_RING_WR_PTR              0x0CCu
#define SFR_RING_RD_PTR              0x0D0u
#define SFR_TBL_SEL                  0x0E0u
#define SFR_TBL_DATA                 0x0E4u
#define SFR_TBL_STATE                0x0E8u

#define SFR_COMMIT_GO                (1u << 0)
#define SFR_COMMIT_SWAP_RANGE_WIN    (1u << 4)
#define SFR_COMMIT_SWAP_DOPPLER_WIN  (1u << 5)
#define SFR_COMMIT_SWAP_CALIB        (1u << 6)
#define SFR_COMMIT_SWAP_GEOMETRY     (1u << 7)
#define SFR_CONTROL_SOFT_RESET       (1u << 0)

#define SFR_ST_FRAME_DONE            (1u << 0)
#define SFR_ST_FRAME_DROP            (1u << 1)
#define SFR_ST_CONFIG_ERROR          (1u << 2)
#define SFR_ST_DEADLINE              (1u << 3)
#define SFR_ST_RANGE_SAT             (1u << 4)
#define SFR_ST_DOPPLER_SAT           (1u << 5)
#define SFR_ST_ANGLE_SAT             (1u << 6)
#define SFR_ST_RING_DROP             (1u << 7)
#define SFR_ST_POINT_EXCESS          (1u << 8)
#define SFR_ST_DRAIN_DONE            (1u << 9)
#define SFR_ST_FATAL                 (1u << 10)
#define SFR_ST_DRAIN_TIMEOUT         (1u << 11)
#define SFR_ST_SUMMARY_DROP          (1u << 12)
#define SFR_ST_INTF_WIDE             (1u << 13)
#define SFR_ST_ECC_FATAL             (1u << 14)
#define SFR_ST_RESP_LATE             (1u << 15)

#define SFR_STATE_HEAD(v)            ((uint32_t)(v) & 3u)
#define SFR_STATE_SLOT(v, s)         (((uint32_t)(v) >> (2u + 3u * (uint32_t)(s))) & 7u)
#define SFR_STATE_COMMIT_PENDING     (1u << 8)
#define SFR_SLOT_FREE                0u
#define SFR_SLOT_FILLING             1u
#define SFR_SLOT_WRITTEN             2u
#define SFR_SLOT_TRANSFORMING        3u
#define SFR_SLOT_GATHERING           4u
#define SFR_SLOT_ABORTING            5u
#define SFR_TBL_STATE_ACTIVE(v, t)   (((uint32_t)(v) >> (uint32_t)(t)) & 1u)
#define SFR_TBL_STATE_BUSY(v, b, t)  (((uint32_t)(v) >> (8u + 4u * (uint32_t)(b) + (uint32_t)(t))) & 1u)

#define SFR_DROP_MARKER              0u
#define SFR_DROP_LENGTH              1u
#define SFR_DROP_COUNT_CAUSE         2u
#define SFR_DROP_LINK                3u
#define SFR_DROP_TIMEOUT             4u
#define SFR_DROP_OVERFLOW            5u
#define SFR_DROP_NO_SLOT             6u

#define SFR_TBL_RANGE_WIN            0u
#define SFR_TBL_DOPPLER_WIN          1u
#define SFR_TBL_CALIB                2u
#define SFR_TBL_GEOMETRY             3u
#define SFR_TBL_SEL_VALUE(table, bank, addr) \
  (((uint32_t)(table) & 3u) | (((uint32_t)(bank) & 1u) << 2) | (((uint32_t)(addr) & 0x3FFu) << 4))
#define SFR_GEOMETRY_ENTRY(enable, el, az) \
  ((((uint32_t)(enable) & 1u) << 15) | (((uint32_t)(el) & 0xFu) << 8) | ((uint32_t)(az) & 0x3Fu))

/* Ring records */
#define SFR_RECORD_BYTES             16u
#define SFR_REC_TYPE_POINT           1u
#define SFR_REC_TYPE_SUMMARY         2u

#endif
