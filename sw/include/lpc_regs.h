/* Lena-PMC register map */

#ifndef LPC_REGS_H
#define LPC_REGS_H

/* Build parameters that the reset values and register counts assume, those
   of the default build. Define any of them before including this file to
   describe another build. */
#ifndef LPC_PARAM_NUM_HOSTS
#define LPC_PARAM_NUM_HOSTS       4u
#endif
#ifndef LPC_PARAM_NUM_MEDIA
#define LPC_PARAM_NUM_MEDIA       8u
#endif
#ifndef LPC_PARAM_NUM_DECODERS
#define LPC_PARAM_NUM_DECODERS    8u
#endif
#ifndef LPC_PARAM_MEDIA_EXTENTS
#define LPC_PARAM_MEDIA_EXTENTS   256u
#endif
#ifndef LPC_PARAM_EXTENT_SHIFT
#define LPC_PARAM_EXTENT_SHIFT    28u
#endif
#ifndef LPC_PARAM_TRACKER_ENTRIES
#define LPC_PARAM_TRACKER_ENTRIES 512u
#endif
#ifndef LPC_PARAM_SF_ENTRIES
#define LPC_PARAM_SF_ENTRIES      65536u
#endif
#ifndef LPC_PARAM_MEDIA_ID_WIDTH
#define LPC_PARAM_MEDIA_ID_WIDTH  4u
#endif
#ifndef LPC_PARAM_READ_BUF_SLOTS
#define LPC_PARAM_READ_BUF_SLOTS  64u
#endif
#ifndef LPC_PARAM_FEATURE_SF
#define LPC_PARAM_FEATURE_SF      1u
#endif
#ifndef LPC_PARAM_FEATURE_DC
#define LPC_PARAM_FEATURE_DC      1u
#endif
#ifndef LPC_PARAM_FEATURE_SCRUB
#define LPC_PARAM_FEATURE_SCRUB   1u
#endif
#ifndef LPC_PARAM_FEATURE_QOS_REG
#define LPC_PARAM_FEATURE_QOS_REG 1u
#endif

/* Largest counts of any build */
#define LPC_MAX_HOSTS             8u
#define LPC_MAX_MEDIA             16u
#define LPC_MAX_DECODERS          8u

/* Tracker entries of each home */
#define LPC_HOME_ENTRIES          (LPC_PARAM_TRACKER_ENTRIES / LPC_PARAM_NUM_MEDIA)

/* Global registers */
#define LPC_ID                    0x0000u
#define LPC_VERSION               0x0004u
#define LPC_BUILD_SIZE            0x0008u
#define LPC_BUILD_TABLE           0x000Cu
#define LPC_BUILD_FEATURES        0x0010u
#define LPC_BUILD_SF              0x0014u
#define LPC_SCRATCH               0x0018u
#define LPC_STATUS                0x001Cu
#define LPC_IRQ_STATUS            0x0020u
#define LPC_IRQ_ENABLE            0x0024u

#define LPC_ID_VALUE              0x4C504D43u
#define LPC_VERSION_VALUE         0x00010000u

#define LPC_BUILD_SIZE_HOSTS_SHIFT     0u
#define LPC_BUILD_SIZE_MEDIA_SHIFT     8u
#define LPC_BUILD_SIZE_DECODERS_SHIFT  16u
#define LPC_BUILD_SIZE_EXT_SHIFT_SHIFT 24u
#define LPC_BUILD_SIZE_FIELD_MASK      0xFFu

#define LPC_BUILD_TABLE_EXTENTS_SHIFT  0u
#define LPC_BUILD_TABLE_TRACKER_SHIFT  16u
#define LPC_BUILD_TABLE_FIELD_MASK     0xFFFFu

#define LPC_FEATURE_SF            (1u << 0)
#define LPC_FEATURE_DC            (1u << 1)
#define LPC_FEATURE_SCRUB         (1u << 2)
#define LPC_FEATURE_QOS_REG       (1u << 3)
#define LPC_BUILD_ID_WIDTH_SHIFT  8u
#define LPC_BUILD_ID_WIDTH_MASK   0xFu

#define LPC_STATUS_READY          (1u << 0)
#define LPC_STATUS_SANITIZE_BUSY  (1u << 1)

#define LPC_IRQ_MB_DONE           (1u << 0)
#define LPC_IRQ_SANITIZE_DONE     (1u << 1)
#define LPC_IRQ_ERR_NONEMPTY      (1u << 2)
#define LPC_IRQ_ERR_DROP          (1u << 3)
#define LPC_IRQ_SCRUB_WRAP        (1u << 4)
#define LPC_IRQ_CE_THRESHOLD      (1u << 5)
#define LPC_IRQ_ENABLE_MASK       0x3Fu

#define LPC_ID_RESET              LPC_ID_VALUE
#define LPC_VERSION_RESET         LPC_VERSION_VALUE
#define LPC_BUILD_SIZE_RESET \
  ((LPC_PARAM_NUM_HOSTS << LPC_BUILD_SIZE_HOSTS_SHIFT) | \
   (LPC_PARAM_NUM_MEDIA << LPC_BUILD_SIZE_MEDIA_SHIFT) | \
   (LPC_PARAM_NUM_DECODERS << LPC_BUILD_SIZE_DECODERS_SHIFT) | \
   (LPC_PARAM_EXTENT_SHIFT << LPC_BUILD_SIZE_EXT_SHIFT_SHIFT))
#define LPC_BUILD_TABLE_RESET \
  ((LPC_PARAM_MEDIA_EXTENTS << LPC_BUILD_TABLE_EXTENTS_SHIFT) | \
   (LPC_PARAM_TRACKER_ENTRIES << LPC_BUILD_TABLE_TRACKER_SHIFT))
#define LPC_BUILD_FEATURES_RESET \
  ((LPC_PARAM_FEATURE_SF ? LPC_FEATURE_SF : 0u) | \
   (LPC_PARAM_FEATURE_DC ? LPC_FEATURE_DC : 0u) | \
   (LPC_PARAM_FEATURE_SCRUB ? LPC_FEATURE_SCRUB : 0u) | \
   (LPC_PARAM_FEATURE_QOS_REG ? LPC_FEATURE_QOS_REG : 0u) | \
   (LPC_PARAM_MEDIA_ID_WIDTH << LPC_BUILD_ID_WIDTH_SHIFT))
#define LPC_BUILD_SF_RESET        LPC_PARAM_SF_ENTRIES
#define LPC_SCRATCH_RESET         0x00000000u
#define LPC_STATUS_RESET          0x00000000u
#define LPC_IRQ_STATUS_RESET      0x00000000u
#define LPC_IRQ_ENABLE_RESET      0x00000000u

/* QoS registers, one set for every home. REG_RATE and REG_CONTROL exist only
   in builds with LPC_PARAM_FEATURE_QOS_REG. */
#define LPC_WEIGHT(h)             (0x0100u + 4u * (unsigned)(h))
#define LPC_TRACKER_QUOTA(h)      (0x0120u + 4u * (unsigned)(h))
#define LPC_RBUF_QUOTA(h)         (0x0140u + 4u * (unsigned)(h))
#define LPC_REG_RATE(h)           (0x0160u + 4u * (unsigned)(h))
#define LPC_REG_CONTROL(h)        (0x0180u + 4u * (unsigned)(h))
#define LPC_LEVEL_TRACKER         0x01A0u
#define LPC_LEVEL_QUEUE           0x01A4u
#define LPC_TRACKER_RESERVE(h)    (0x01C0u + 4u * (unsigned)(h))
#define LPC_RBUF_RESERVE(h)       (0x01E0u + 4u * (unsigned)(h))

#define LPC_WEIGHT_MASK           0xFu
#define LPC_TRACKER_QUOTA_MASK    0xFFFu
#define LPC_RBUF_QUOTA_MASK       0x1FFu

/* A reserve write is clamped to what the other hosts' reserves leave of the home */
#define LPC_TRACKER_RESERVE_MASK  0xFFFu
#define LPC_RBUF_RESERVE_MASK     0x1FFu

/* Regulator rate in 1/65536 line per cycle, larger values are stored as one line */
#define LPC_REG_RATE_MASK         0x1FFFFu
#define LPC_REG_RATE_ONE_LINE     0x10000u

#define LPC_REG_CONTROL_ENABLE    (1u << 0)
#define LPC_REG_CONTROL_BURST_SHIFT 8u
#define LPC_REG_CONTROL_BURST_MASK  0xFFu

/* Load-level thresholds in 1/256 of the home's tracker entries */
#define LPC_LEVEL_SHIFT(n)        (8u * ((unsigned)(n) - 1u))
#define LPC_LEVEL_MASK            0xFFu

/* Reset quotas are an even share of a home plus the reset reserve */
#define LPC_WEIGHT_RESET          0x1u
#define LPC_TRACKER_QUOTA_RESET \
  (LPC_HOME_ENTRIES / LPC_PARAM_NUM_HOSTS + LPC_TRACKER_RESERVE_RESET)
#define LPC_RBUF_QUOTA_RESET \
  (LPC_PARAM_READ_BUF_SLOTS / LPC_PARAM_NUM_HOSTS + LPC_RBUF_RESERVE_RESET)
#define LPC_TRACKER_RESERVE_RESET \
  (LPC_HOME_ENTRIES / (2u * LPC_PARAM_NUM_HOSTS) > 1u ? \
   LPC_HOME_ENTRIES / (2u * LPC_PARAM_NUM_HOSTS) : 1u)
#define LPC_RBUF_RESERVE_RESET \
  (LPC_PARAM_READ_BUF_SLOTS / (2u * LPC_PARAM_NUM_HOSTS) > 1u ? \
   LPC_PARAM_READ_BUF_SLOTS / (2u * LPC_PARAM_NUM_HOSTS) : 1u)
#define LPC_REG_RATE_RESET        LPC_REG_RATE_ONE_LINE
#define LPC_REG_CONTROL_RESET     0x00001000u
#define LPC_LEVEL_TRACKER_RESET   0x00E0C080u
#define LPC_LEVEL_QUEUE_RESET     0x00E0C080u

/* Mailbox */
#define LPC_MB_COMMAND            0x0200u
#define LPC_MB_ARG0               0x0204u
#define LPC_MB_ARG1               0x0208u
#define LPC_MB_ARG2               0x020Cu
#define LPC_MB_ARG3               0x0210u
#define LPC_MB_DOORBELL           0x0214u
#define LPC_MB_STATUS             0x0218u
#define LPC_MB_RESULT             0x021Cu

#define LPC_MB_COMMAND_MASK       0xFFu
#define LPC_MB_ARG2_HOSTS_MASK    0xFFu
#define LPC_MB_ARG3_SHARED        (1u << 0)

#define LPC_MB_STATUS_BUSY        (1u << 0)
#define LPC_MB_STATUS_READY       (1u << 1)
#define LPC_MB_STATUS_RC_SHIFT    8u
#define LPC_MB_STATUS_RC_MASK     0xFFu

#define LPC_MB_RESULT_STATE_MASK  0x3u
#define LPC_MB_RESULT_HOSTS_SHIFT 8u
#define LPC_MB_RESULT_HOSTS_MASK  0xFFu
#define LPC_MB_RESULT_SHARED      (1u << 16)

#define LPC_MB_COMMAND_RESET      0x00000000u
#define LPC_MB_ARG0_RESET         0x00000000u
#define LPC_MB_ARG1_RESET         0x00000000u
#define LPC_MB_ARG2_RESET         0x00000000u
#define LPC_MB_ARG3_RESET         0x00000000u
#define LPC_MB_DOORBELL_RESET     0x00000000u
#define LPC_MB_STATUS_RESET       0x00000000u
#define LPC_MB_RESULT_RESET       0x00000000u

#define LPC_MB_NOP                0x00u
#define LPC_MB_ADD_EXTENT         0x01u
#define LPC_MB_RELEASE_EXTENT     0x02u
#define LPC_MB_GET_EXTENT         0x03u

#define LPC_MB_RC_OK              0x00u
#define LPC_MB_RC_BAD_COMMAND     0x01u
#define LPC_MB_RC_BAD_INDEX       0x02u
#define LPC_MB_RC_BAD_STATE       0x03u
#define LPC_MB_RC_BAD_ARGUMENT    0x04u
#define LPC_MB_RC_UNSUPPORTED     0x05u

#define LPC_EXT_FREE              0x0u
#define LPC_EXT_ALLOCATED         0x1u
#define LPC_EXT_RELEASING         0x2u
#define LPC_EXT_SANITIZING        0x3u

/* Error records */
#define LPC_ERR_LEVEL             0x0300u
#define LPC_ERR_POP               0x0304u
#define LPC_ERR_RECORD0           0x0308u
#define LPC_ERR_RECORD1           0x030Cu
#define LPC_ERR_RECORD2           0x0310u
#define LPC_ERR_DROPS             0x0314u
#define LPC_CORRECTED(m)          (0x0380u + 4u * (unsigned)(m))

#define LPC_ERR_LEVEL_MASK        0x3Fu
#define LPC_ERR_REC_SOURCE_SHIFT  0u
#define LPC_ERR_REC_SOURCE_MASK   0xFu
#define LPC_ERR_REC_TYPE_SHIFT    4u
#define LPC_ERR_REC_TYPE_MASK     0xFu
#define LPC_ERR_REC_HOST_SHIFT    8u
#define LPC_ERR_REC_HOST_MASK     0x7u
#define LPC_ERR_REC_TAG_SHIFT     12u
#define LPC_ERR_REC_TAG_MASK      0xFFFu
#define LPC_ERR_REC_PORT_SHIFT    24u
#define LPC_ERR_REC_PORT_MASK     0xFu
#define LPC_ERR_REC_VALID         (1u << 31)
#define LPC_ERR_REC_ADDR_HI_MASK  0xFFFFFu
#define LPC_CORRECTED_MASK        0xFFFFu

#define LPC_ERR_LEVEL_RESET       0x00000000u
#define LPC_ERR_POP_RESET         0x00000000u
#define LPC_ERR_RECORD0_RESET     0x00000000u
#define LPC_ERR_RECORD1_RESET     0x00000000u
#define LPC_ERR_RECORD2_RESET     0x00000000u
#define LPC_ERR_DROPS_RESET       0x00000000u
#define LPC_CORRECTED_RESET       0x00000000u

#define LPC_SRC_HOST_PORT         0x0u
#define LPC_SRC_DECODE            0x1u
#define LPC_SRC_HOME              0x2u
#define LPC_SRC_MEDIA             0x3u
#define LPC_SRC_CAPACITY          0x4u
#define LPC_SRC_SCRUB             0x5u

#define LPC_ERR_TAG_DUPLICATE     0x0u
#define LPC_ERR_DECODE_MISS       0x1u
#define LPC_ERR_DENIED            0x2u
#define LPC_ERR_MEDIA_POISON      0x3u
#define LPC_ERR_MEDIA_WRITE       0x4u
#define LPC_ERR_CORRECTED         0x5u
#define LPC_ERR_BI_POISON         0x6u
#define LPC_ERR_BAD_OPCODE        0x7u
#define LPC_ERR_SCRUB_POISON      0x8u
#define LPC_ERR_BI_UNEXPECTED     0x9u

/* RAS window: patrol scrub and corrected-error thresholds. The scrub registers
   exist only in builds with LPC_PARAM_FEATURE_SCRUB. */
#define LPC_SCRUB_CONTROL         0x0400u
#define LPC_SCRUB_INTERVAL        0x0404u
#define LPC_SCRUB_STATUS          0x0408u
#define LPC_SCRUB_PROGRESS        0x040Cu
#define LPC_SCRUB_PASSES          0x0410u
#define LPC_CE_CLEAR              0x0420u
#define LPC_CE_CROSSED            0x0424u
#define LPC_CE_THRESHOLD(m)       (0x0440u + 4u * (unsigned)(m))
#define LPC_CE_COUNT(m)           (0x0480u + 4u * (unsigned)(m))

#define LPC_SCRUB_CONTROL_ENABLE  (1u << 0)
#define LPC_SCRUB_CONTROL_RESTART (1u << 1)
#define LPC_SCRUB_INTERVAL_MASK   0xFFFFFFu
#define LPC_SCRUB_STATUS_BUSY     (1u << 0)
#define LPC_CE_PORT(m)            (1u << (unsigned)(m))
#define LPC_CE_THRESHOLD_MASK     0xFFFFu
#define LPC_CE_COUNT_MASK         0xFFFFu

#define LPC_SCRUB_CONTROL_RESET   0x00000000u
#define LPC_SCRUB_INTERVAL_RESET  0x00001000u
#define LPC_SCRUB_STATUS_RESET    0x00000000u
#define LPC_SCRUB_PROGRESS_RESET  0x00000000u
#define LPC_SCRUB_PASSES_RESET    0x00000000u
#define LPC_CE_CLEAR_RESET        0x00000000u
#define LPC_CE_CROSSED_RESET      0x00000000u
#define LPC_CE_THRESHOLD_RESET    0x00000000u
#define LPC_CE_COUNT_RESET        0x00000000u

/* Decoders */
#define LPC_DEC(h, d)             (0x1000u + 0x200u * (unsigned)(h) + 0x40u * (unsigned)(d))
#define LPC_DEC_HPA_BASE_LO       0x00u
#define LPC_DEC_HPA_BASE_HI       0x04u
#define LPC_DEC_HPA_SIZE_LO       0x08u
#define LPC_DEC_HPA_SIZE_HI       0x0Cu
#define LPC_DEC_DPA_BASE_LO       0x10u
#define LPC_DEC_DPA_BASE_HI       0x14u
#define LPC_DEC_WAYS              0x18u
#define LPC_DEC_GRAN              0x1Cu
#define LPC_DEC_TARGETS_LO        0x20u
#define LPC_DEC_TARGETS_HI        0x24u
#define LPC_DEC_CONTROL           0x28u
#define LPC_DEC_STATUS            0x2Cu

#define LPC_DEC_HPA_HI_MASK       0xFFFFFu
#define LPC_DEC_DPA_HI_MASK       0x3Fu
#define LPC_DEC_TARGET_SHIFT(i)   (4u * ((unsigned)(i) & 7u))
#define LPC_DEC_TARGET_MASK       0xFu
#define LPC_DEC_WAYS_MASK         0xFu
#define LPC_DEC_GRAN_MASK         0x7u

#define LPC_DEC_CONTROL_COMMIT    (1u << 0)
#define LPC_DEC_CONTROL_LOCK      (1u << 1)

#define LPC_DEC_STATUS_COMMITTED  (1u << 0)
#define LPC_DEC_STATUS_LOCKED     (1u << 1)
#define LPC_DEC_STATUS_BUSY       (1u << 2)
#define LPC_DEC_STATUS_CODE_SHIFT 8u
#define LPC_DEC_STATUS_CODE_MASK  0xFu

#define LPC_DEC_HPA_BASE_LO_RESET 0x00000000u
#define LPC_DEC_HPA_BASE_HI_RESET 0x00000000u
#define LPC_DEC_HPA_SIZE_LO_RESET 0x00000000u
#define LPC_DEC_HPA_SIZE_HI_RESET 0x00000000u
#define LPC_DEC_DPA_BASE_LO_RESET 0x00000000u
#define LPC_DEC_DPA_BASE_HI_RESET 0x00000000u
#define LPC_DEC_WAYS_RESET        0x00000000u
#define LPC_DEC_GRAN_RESET        0x00000000u
#define LPC_DEC_TARGETS_LO_RESET  0x00000000u
#define LPC_DEC_TARGETS_HI_RESET  0x00000000u
#define LPC_DEC_CONTROL_RESET     0x00000000u
#define LPC_DEC_STATUS_RESET      0x00000000u

#define LPC_WAYS_1                0x0u
#define LPC_WAYS_2                0x1u
#define LPC_WAYS_4                0x2u
#define LPC_WAYS_8                0x3u
#define LPC_WAYS_16               0x4u
#define LPC_WAYS_3                0x8u
#define LPC_WAYS_6                0x9u
#define LPC_WAYS_12               0xAu

#define LPC_GRAN_256B             0x0u
#define LPC_GRAN_512B             0x1u
#define LPC_GRAN_1K               0x2u
#define LPC_GRAN_2K               0x3u
#define LPC_GRAN_4K               0x4u
#define LPC_GRAN_8K               0x5u
#define LPC_GRAN_16K              0x6u

#define LPC_DEC_ST_OK             0x0u
#define LPC_DEC_ST_ALIGN          0x1u
#define LPC_DEC_ST_SIZE           0x2u
#define LPC_DEC_ST_WAYS           0x3u
#define LPC_DEC_ST_GRAN           0x4u
#define LPC_DEC_ST_TARGET         0x5u
#define LPC_DEC_ST_REPEAT         0x6u
#define LPC_DEC_ST_OVERLAP_HPA    0x7u
#define LPC_DEC_ST_OVERLAP_DPA    0x8u
#define LPC_DEC_ST_LOCKED         0x9u
#define LPC_DEC_ST_SHARED_BUSY    0xAu

#endif
