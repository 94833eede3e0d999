/* Register list of the C header */

#include <stdio.h>

#include "lpc_regs.h"

#define NO_MASK 0xFFFFFFFFFFull

/* The header gives no mask for a field that fills the whole word */
#define WHOLE_WORD 0xFFFFFFFFull

static unsigned long long clamp(unsigned mask, unsigned room) {
  return mask < room ? mask : room;
}

/* Print one register: name, offset, reset value, the value of the first read
   after reset, the value once the reset walk and zeroing have finished, and
   the value read after a write of all ones where the header gives the
   writable bits */
static void put(const char *name, const char *index, unsigned offset, unsigned reset,
                unsigned first, unsigned idle, unsigned long long ones) {
  printf("reg %s%s 0x%04X 0x%08X 0x%08X 0x%08X ", name, index, offset, reset, first, idle);
  if (ones == NO_MASK) {
    printf("-\n");
  } else {
    printf("0x%08X\n", (unsigned)ones);
  }
}

/* Name a register that the header has but a build without its feature leaves out */
static void absent(const char *name) {
  printf("absent %s\n", name);
}

/* Print one field code */
static void code(const char *name, unsigned value) {
  printf("code %s 0x%08X\n", name, value);
}

static void put_same(const char *name, const char *index, unsigned offset, unsigned reset,
                     unsigned long long ones) {
  put(name, index, offset, reset, reset, reset, ones);
}

int main(void) {
  char index[32];
  unsigned first_status = 0u;
  unsigned first_mailbox = 0u;
  unsigned idle_irq = 0u;
  unsigned levels = 0u;
  unsigned targets = 0u;
  unsigned h;
  unsigned m;
  unsigned d;
  unsigned n;

  /* Collect the masks that span several fields */
  for (n = 1u; n <= 3u; n++) {
    levels |= LPC_LEVEL_MASK << LPC_LEVEL_SHIFT(n);
  }
  for (n = 0u; n < 8u; n++) {
    targets |= LPC_DEC_TARGET_MASK << LPC_DEC_TARGET_SHIFT(n);
  }

  /* The reset walk queues every extent for zeroing, so SANITIZE_BUSY is set
     after reset. Without dynamic capacity there is no walk, and READY is set
     in the first cycle after reset instead. Once zeroing has finished, READY
     stays set and every extent that became FREE has set SANITIZE_DONE. */
  if (LPC_PARAM_FEATURE_DC) {
    first_status = LPC_STATUS_SANITIZE_BUSY;
    idle_irq = LPC_IRQ_SANITIZE_DONE;
  } else {
    first_status = LPC_STATUS_READY;
    first_mailbox = LPC_MB_STATUS_READY;
  }

  /* Print the parameters that the header assumes */
  printf("param NUM_HOSTS %u\n", LPC_PARAM_NUM_HOSTS);
  printf("param NUM_MEDIA %u\n", LPC_PARAM_NUM_MEDIA);
  printf("param NUM_DECODERS %u\n", LPC_PARAM_NUM_DECODERS);
  printf("param MEDIA_EXTENTS %u\n", LPC_PARAM_MEDIA_EXTENTS);
  printf("param EXTENT_SHIFT %u\n", LPC_PARAM_EXTENT_SHIFT);
  printf("param TRACKER_ENTRIES %u\n", LPC_PARAM_TRACKER_ENTRIES);
  printf("param SF_ENTRIES %u\n", LPC_PARAM_SF_ENTRIES);
  printf("param MEDIA_ID_WIDTH %u\n", LPC_PARAM_MEDIA_ID_WIDTH);
  printf("param READ_BUF_SLOTS %u\n", LPC_PARAM_READ_BUF_SLOTS);
  printf("param FEATURE_SF %u\n", LPC_PARAM_FEATURE_SF);
  printf("param FEATURE_DC %u\n", LPC_PARAM_FEATURE_DC);
  printf("param FEATURE_SCRUB %u\n", LPC_PARAM_FEATURE_SCRUB);
  printf("param FEATURE_QOS_REG %u\n", LPC_PARAM_FEATURE_QOS_REG);

  /* Global registers */
  put_same("LPC_ID", "", LPC_ID, LPC_ID_RESET, NO_MASK);
  put_same("LPC_VERSION", "", LPC_VERSION, LPC_VERSION_RESET, NO_MASK);
  put_same("LPC_BUILD_SIZE", "", LPC_BUILD_SIZE, LPC_BUILD_SIZE_RESET, NO_MASK);
  put_same("LPC_BUILD_TABLE", "", LPC_BUILD_TABLE, LPC_BUILD_TABLE_RESET, NO_MASK);
  put_same("LPC_BUILD_FEATURES", "", LPC_BUILD_FEATURES, LPC_BUILD_FEATURES_RESET, NO_MASK);
  put_same("LPC_BUILD_SF", "", LPC_BUILD_SF, LPC_BUILD_SF_RESET, NO_MASK);
  put_same("LPC_SCRATCH", "", LPC_SCRATCH, LPC_SCRATCH_RESET, WHOLE_WORD);
  put("LPC_STATUS", "", LPC_STATUS, LPC_STATUS_RESET, LPC_STATUS_RESET | first_status,
      LPC_STATUS_RESET | LPC_STATUS_READY, NO_MASK);
  put("LPC_IRQ_STATUS", "", LPC_IRQ_STATUS, LPC_IRQ_STATUS_RESET, LPC_IRQ_STATUS_RESET,
      LPC_IRQ_STATUS_RESET | idle_irq, NO_MASK);
  put_same("LPC_IRQ_ENABLE", "", LPC_IRQ_ENABLE, LPC_IRQ_ENABLE_RESET, LPC_IRQ_ENABLE_MASK);

  /* QoS registers of every host */
  for (h = 0u; h < LPC_PARAM_NUM_HOSTS; h++) {
    sprintf(index, "(%u)", h);
    put_same("LPC_WEIGHT", index, LPC_WEIGHT(h), LPC_WEIGHT_RESET, LPC_WEIGHT_MASK);
    put_same("LPC_TRACKER_QUOTA", index, LPC_TRACKER_QUOTA(h), LPC_TRACKER_QUOTA_RESET,
             LPC_TRACKER_QUOTA_MASK);
    put_same("LPC_RBUF_QUOTA", index, LPC_RBUF_QUOTA(h), LPC_RBUF_QUOTA_RESET,
             LPC_RBUF_QUOTA_MASK);
    if (LPC_PARAM_FEATURE_QOS_REG) {
      put_same("LPC_REG_RATE", index, LPC_REG_RATE(h), LPC_REG_RATE_RESET,
               LPC_REG_RATE_ONE_LINE);
      put_same("LPC_REG_CONTROL", index, LPC_REG_CONTROL(h), LPC_REG_CONTROL_RESET,
               LPC_REG_CONTROL_ENABLE |
                   (LPC_REG_CONTROL_BURST_MASK << LPC_REG_CONTROL_BURST_SHIFT));
    }

    /* A reserve write is clamped to what the reset reserves of the others leave */
    put_same("LPC_TRACKER_RESERVE", index, LPC_TRACKER_RESERVE(h), LPC_TRACKER_RESERVE_RESET,
             clamp(LPC_TRACKER_RESERVE_MASK,
                   LPC_HOME_ENTRIES - (LPC_PARAM_NUM_HOSTS - 1u) * LPC_TRACKER_RESERVE_RESET));
    put_same("LPC_RBUF_RESERVE", index, LPC_RBUF_RESERVE(h), LPC_RBUF_RESERVE_RESET,
             clamp(LPC_RBUF_RESERVE_MASK,
                   LPC_PARAM_READ_BUF_SLOTS - (LPC_PARAM_NUM_HOSTS - 1u) * LPC_RBUF_RESERVE_RESET));
  }
  if (!LPC_PARAM_FEATURE_QOS_REG) {
    absent("LPC_REG_RATE");
    absent("LPC_REG_CONTROL");
  }
  put_same("LPC_LEVEL_TRACKER", "", LPC_LEVEL_TRACKER, LPC_LEVEL_TRACKER_RESET, levels);
  put_same("LPC_LEVEL_QUEUE", "", LPC_LEVEL_QUEUE, LPC_LEVEL_QUEUE_RESET, levels);

  /* Mailbox */
  put_same("LPC_MB_COMMAND", "", LPC_MB_COMMAND, LPC_MB_COMMAND_RESET, LPC_MB_COMMAND_MASK);
  put_same("LPC_MB_ARG0", "", LPC_MB_ARG0, LPC_MB_ARG0_RESET, WHOLE_WORD);
  put_same("LPC_MB_ARG1", "", LPC_MB_ARG1, LPC_MB_ARG1_RESET, WHOLE_WORD);
  put_same("LPC_MB_ARG2", "", LPC_MB_ARG2, LPC_MB_ARG2_RESET, LPC_MB_ARG2_HOSTS_MASK);
  put_same("LPC_MB_ARG3", "", LPC_MB_ARG3, LPC_MB_ARG3_RESET, LPC_MB_ARG3_SHARED);
  put_same("LPC_MB_DOORBELL", "", LPC_MB_DOORBELL, LPC_MB_DOORBELL_RESET, NO_MASK);
  put("LPC_MB_STATUS", "", LPC_MB_STATUS, LPC_MB_STATUS_RESET,
      LPC_MB_STATUS_RESET | first_mailbox, LPC_MB_STATUS_RESET | LPC_MB_STATUS_READY, NO_MASK);
  put_same("LPC_MB_RESULT", "", LPC_MB_RESULT, LPC_MB_RESULT_RESET, NO_MASK);

  /* Error records and corrected counts */
  put_same("LPC_ERR_LEVEL", "", LPC_ERR_LEVEL, LPC_ERR_LEVEL_RESET, NO_MASK);
  put_same("LPC_ERR_POP", "", LPC_ERR_POP, LPC_ERR_POP_RESET, NO_MASK);
  put_same("LPC_ERR_RECORD0", "", LPC_ERR_RECORD0, LPC_ERR_RECORD0_RESET, NO_MASK);
  put_same("LPC_ERR_RECORD1", "", LPC_ERR_RECORD1, LPC_ERR_RECORD1_RESET, NO_MASK);
  put_same("LPC_ERR_RECORD2", "", LPC_ERR_RECORD2, LPC_ERR_RECORD2_RESET, NO_MASK);
  put_same("LPC_ERR_DROPS", "", LPC_ERR_DROPS, LPC_ERR_DROPS_RESET, NO_MASK);
  for (m = 0u; m < LPC_PARAM_NUM_MEDIA; m++) {
    sprintf(index, "(%u)", m);
    put_same("LPC_CORRECTED", index, LPC_CORRECTED(m), LPC_CORRECTED_RESET, NO_MASK);
  }

  /* RAS window */
  if (LPC_PARAM_FEATURE_SCRUB) {
    put_same("LPC_SCRUB_CONTROL", "", LPC_SCRUB_CONTROL, LPC_SCRUB_CONTROL_RESET,
             LPC_SCRUB_CONTROL_ENABLE);
    put_same("LPC_SCRUB_INTERVAL", "", LPC_SCRUB_INTERVAL, LPC_SCRUB_INTERVAL_RESET,
             LPC_SCRUB_INTERVAL_MASK);
    put_same("LPC_SCRUB_STATUS", "", LPC_SCRUB_STATUS, LPC_SCRUB_STATUS_RESET, NO_MASK);
    put_same("LPC_SCRUB_PROGRESS", "", LPC_SCRUB_PROGRESS, LPC_SCRUB_PROGRESS_RESET, NO_MASK);
    put_same("LPC_SCRUB_PASSES", "", LPC_SCRUB_PASSES, LPC_SCRUB_PASSES_RESET, NO_MASK);
  } else {
    absent("LPC_SCRUB_CONTROL");
    absent("LPC_SCRUB_INTERVAL");
    absent("LPC_SCRUB_STATUS");
    absent("LPC_SCRUB_PROGRESS");
    absent("LPC_SCRUB_PASSES");
  }
  put_same("LPC_CE_CLEAR", "", LPC_CE_CLEAR, LPC_CE_CLEAR_RESET, NO_MASK);
  put_same("LPC_CE_CROSSED", "", LPC_CE_CROSSED, LPC_CE_CROSSED_RESET, NO_MASK);
  for (m = 0u; m < LPC_PARAM_NUM_MEDIA; m++) {
    sprintf(index, "(%u)", m);
    put_same("LPC_CE_THRESHOLD", index, LPC_CE_THRESHOLD(m), LPC_CE_THRESHOLD_RESET,
             LPC_CE_THRESHOLD_MASK);
    put_same("LPC_CE_COUNT", index, LPC_CE_COUNT(m), LPC_CE_COUNT_RESET, NO_MASK);
  }

  /* Decoders of every host */
  for (h = 0u; h < LPC_PARAM_NUM_HOSTS; h++) {
    for (d = 0u; d < LPC_PARAM_NUM_DECODERS; d++) {
      unsigned base = LPC_DEC(h, d);
      sprintf(index, "(%u,%u)", h, d);
      put_same("LPC_DEC_HPA_BASE_LO", index, base + LPC_DEC_HPA_BASE_LO,
               LPC_DEC_HPA_BASE_LO_RESET, WHOLE_WORD);
      put_same("LPC_DEC_HPA_BASE_HI", index, base + LPC_DEC_HPA_BASE_HI,
               LPC_DEC_HPA_BASE_HI_RESET, LPC_DEC_HPA_HI_MASK);
      put_same("LPC_DEC_HPA_SIZE_LO", index, base + LPC_DEC_HPA_SIZE_LO,
               LPC_DEC_HPA_SIZE_LO_RESET, WHOLE_WORD);
      put_same("LPC_DEC_HPA_SIZE_HI", index, base + LPC_DEC_HPA_SIZE_HI,
               LPC_DEC_HPA_SIZE_HI_RESET, LPC_DEC_HPA_HI_MASK);
      put_same("LPC_DEC_DPA_BASE_LO", index, base + LPC_DEC_DPA_BASE_LO,
               LPC_DEC_DPA_BASE_LO_RESET, WHOLE_WORD);
      put_same("LPC_DEC_DPA_BASE_HI", index, base + LPC_DEC_DPA_BASE_HI,
               LPC_DEC_DPA_BASE_HI_RESET, LPC_DEC_DPA_HI_MASK);
      put_same("LPC_DEC_WAYS", index, base + LPC_DEC_WAYS, LPC_DEC_WAYS_RESET,
               LPC_DEC_WAYS_MASK);
      put_same("LPC_DEC_GRAN", index, base + LPC_DEC_GRAN, LPC_DEC_GRAN_RESET,
               LPC_DEC_GRAN_MASK);
      put_same("LPC_DEC_TARGETS_LO", index, base + LPC_DEC_TARGETS_LO, LPC_DEC_TARGETS_LO_RESET,
               targets);
      put_same("LPC_DEC_TARGETS_HI", index, base + LPC_DEC_TARGETS_HI, LPC_DEC_TARGETS_HI_RESET,
               targets);
      put_same("LPC_DEC_CONTROL", index, base + LPC_DEC_CONTROL, LPC_DEC_CONTROL_RESET, NO_MASK);
      put_same("LPC_DEC_STATUS", index, base + LPC_DEC_STATUS, LPC_DEC_STATUS_RESET, NO_MASK);
    }
  }

  /* Codes of the fields */
  code("WAYS_1", LPC_WAYS_1);
  code("WAYS_2", LPC_WAYS_2);
  code("WAYS_4", LPC_WAYS_4);
  code("WAYS_8", LPC_WAYS_8);
  code("WAYS_16", LPC_WAYS_16);
  code("WAYS_3", LPC_WAYS_3);
  code("WAYS_6", LPC_WAYS_6);
  code("WAYS_12", LPC_WAYS_12);
  code("GRAN_256B", LPC_GRAN_256B);
  code("GRAN_512B", LPC_GRAN_512B);
  code("GRAN_1K", LPC_GRAN_1K);
  code("GRAN_2K", LPC_GRAN_2K);
  code("GRAN_4K", LPC_GRAN_4K);
  code("GRAN_8K", LPC_GRAN_8K);
  code("GRAN_16K", LPC_GRAN_16K);
  code("EXT_FREE", LPC_EXT_FREE);
  code("EXT_ALLOCATED", LPC_EXT_ALLOCATED);
  code("EXT_RELEASING", LPC_EXT_RELEASING);
  code("EXT_SANITIZING", LPC_EXT_SANITIZING);
  code("MB_NOP", LPC_MB_NOP);
  code("MB_ADD_EXTENT", LPC_MB_ADD_EXTENT);
  code("MB_RELEASE_EXTENT", LPC_MB_RELEASE_EXTENT);
  code("MB_GET_EXTENT", LPC_MB_GET_EXTENT);
  code("MB_RC_OK", LPC_MB_RC_OK);
  code("MB_RC_BAD_COMMAND", LPC_MB_RC_BAD_COMMAND);
  code("MB_RC_BAD_INDEX", LPC_MB_RC_BAD_INDEX);
  code("MB_RC_BAD_STATE", LPC_MB_RC_BAD_STATE);
  code("MB_RC_BAD_ARGUMENT", LPC_MB_RC_BAD_ARGUMENT);
  code("MB_RC_UNSUPPORTED", LPC_MB_RC_UNSUPPORTED);
  code("DEC_ST_OK", LPC_DEC_ST_OK);
  code("DEC_ST_ALIGN", LPC_DEC_ST_ALIGN);
  code("DEC_ST_SIZE", LPC_DEC_ST_SIZE);
  code("DEC_ST_WAYS", LPC_DEC_ST_WAYS);
  code("DEC_ST_GRAN", LPC_DEC_ST_GRAN);
  code("DEC_ST_TARGET", LPC_DEC_ST_TARGET);
  code("DEC_ST_REPEAT", LPC_DEC_ST_REPEAT);
  code("DEC_ST_OVERLAP_HPA", LPC_DEC_ST_OVERLAP_HPA);
  code("DEC_ST_OVERLAP_DPA", LPC_DEC_ST_OVERLAP_DPA);
  code("DEC_ST_LOCKED", LPC_DEC_ST_LOCKED);
  code("DEC_ST_SHARED_BUSY", LPC_DEC_ST_SHARED_BUSY);
  code("SRC_HOST_PORT", LPC_SRC_HOST_PORT);
  code("SRC_DECODE", LPC_SRC_DECODE);
  code("SRC_HOME", LPC_SRC_HOME);
  code("SRC_MEDIA", LPC_SRC_MEDIA);
  code("SRC_CAPACITY", LPC_SRC_CAPACITY);
  code("SRC_SCRUB", LPC_SRC_SCRUB);
  code("ERR_TAG_DUPLICATE", LPC_ERR_TAG_DUPLICATE);
  code("ERR_DECODE_MISS", LPC_ERR_DECODE_MISS);
  code("ERR_DENIED", LPC_ERR_DENIED);
  code("ERR_MEDIA_POISON", LPC_ERR_MEDIA_POISON);
  code("ERR_MEDIA_WRITE", LPC_ERR_MEDIA_WRITE);
  code("ERR_CORRECTED", LPC_ERR_CORRECTED);
  code("ERR_BI_POISON", LPC_ERR_BI_POISON);
  code("ERR_BAD_OPCODE", LPC_ERR_BAD_OPCODE);
  code("ERR_SCRUB_POISON", LPC_ERR_SCRUB_POISON);
  code("ERR_BI_UNEXPECTED", LPC_ERR_BI_UNEXPECTED);

  printf("end\n");
  return 0;
}
