#include <stdio.h>
#include <string.h>

#include "../../../include/naha_dsp.h"

#define MAX_ENTRIES 2048

struct entry {
  char name[48];
  unsigned value;
};

static struct entry entries[MAX_ENTRIES];
static int entry_count = -1;

static void add(const char *name, unsigned value) {
  if (entry_count < MAX_ENTRIES) {
    snprintf(entries[entry_count].name, sizeof entries[entry_count].name, "%s", name);
    entries[entry_count].value = value;
  }
  entry_count++;
}

static void add1(const char *name, unsigned arg, unsigned value) {
  char key[48];
  snprintf(key, sizeof key, "%s(%u)", name, arg);
  add(key, value);
}

static void add2(const char *name, unsigned first, unsigned second, unsigned value) {
  char key[48];
  snprintf(key, sizeof key, "%s(%u,%u)", name, first, second);
  add(key, value);
}

#define SCALAR(name) add(#name, name)
#define INDEXED(name, count)                                   \
  for (unsigned arg = 0; arg < (count); arg++) add1(#name, arg, name(arg))
#define PAIRED(name, count1, count2)                           \
  for (unsigned arg1 = 0; arg1 < (count1); arg1++)             \
    for (unsigned arg2 = 0; arg2 < (count2); arg2++) add2(#name, arg1, arg2, name(arg1, arg2))

static void fill(void) {
  entry_count = 0;

  /* MEMORY MAP */
  SCALAR(ND_ITCM_BASE);
  SCALAR(ND_ITCM_SIZE);
  SCALAR(ND_DTCM_BASE);
  SCALAR(ND_DTCM_SIZE);
  SCALAR(ND_DTCM_BANKS);
  SCALAR(ND_SLV_ITCM_OFFSET);
  SCALAR(ND_SLV_DTCM_OFFSET);
  SCALAR(ND_SLV_DECODE_MASK);

  /* CSR ADDRESSES */
  SCALAR(ND_CSR_STATUS);
  SCALAR(ND_CSR_EPC);
  SCALAR(ND_CSR_CAUSE);
  SCALAR(ND_CSR_TVEC);
  SCALAR(ND_CSR_TVAL);
  SCALAR(ND_CSR_ESTATUS);
  SCALAR(ND_CSR_MCAUSE);
  SCALAR(ND_CSR_FLAGS);
  SCALAR(ND_CSR_SCRATCH);
  SCALAR(ND_CSR_FRM);
  SCALAR(ND_CSR_LS0);
  SCALAR(ND_CSR_LE0);
  SCALAR(ND_CSR_LC0);
  SCALAR(ND_CSR_LS1);
  SCALAR(ND_CSR_LE1);
  SCALAR(ND_CSR_LC1);
  SCALAR(ND_CSR_FAULTVEC);
  SCALAR(ND_CSR_FAULTPERM);
  SCALAR(ND_CSR_TRFOPEN);
  SCALAR(ND_CSR_VOTECFG);
  SCALAR(ND_CSR_LEAKPERIOD);
  INDEXED(ND_CSR_LSBUCKET, 3);
  INDEXED(ND_CSR_BUCKET, 4);
  SCALAR(ND_CSR_FLOGSTAT);
  SCALAR(ND_CSR_FLOGSEL);
  SCALAR(ND_CSR_CYCLE);
  SCALAR(ND_CSR_CYCLEH);
  SCALAR(ND_CSR_RETIRED);
  SCALAR(ND_CSR_BANKSTALL);
  SCALAR(ND_CSR_ECCCOUNT);
  PAIRED(ND_CSR_FAULTCOUNT, 4, 4);
  INDEXED(ND_CSR_FLOGWORD, 11);
  INDEXED(ND_CSR_IRQEN, 2);
  INDEXED(ND_CSR_IRQPRIO, 8);
  INDEXED(ND_CSR_IRQPEND, 2);
  INDEXED(ND_CSR_IRQACT, 2);
  INDEXED(ND_CSR_MPUBASE, 8);
  INDEXED(ND_CSR_MPULIMIT, 8);
  INDEXED(ND_CSR_MPUCFG, 8);
  SCALAR(ND_CSR_MPUCTL);
  INDEXED(ND_CSR_GENCOUNT, 6);
  SCALAR(ND_CSR_HARTID);

  /* STATUS */
  SCALAR(ND_STATUS_SUPERVISOR);
  SCALAR(ND_STATUS_IRQ_ENABLE);
  SCALAR(ND_STATUS_DEPTH_SHIFT);
  SCALAR(ND_STATUS_DEPTH_MASK);
  SCALAR(ND_STATUS_LEVEL_SHIFT);
  SCALAR(ND_STATUS_LEVEL_MASK);

  /* INTERRUPTS */
  SCALAR(ND_IRQ_SOURCES);
  INDEXED(ND_IRQ_PRIO_SHIFT, 64);
  INDEXED(ND_IRQ_PRIO_CSR, 64);

  /* MPU */
  SCALAR(ND_MPU_REGIONS);
  SCALAR(ND_MPU_GRANULE);
  SCALAR(ND_MPU_ADDR_MASK);
  SCALAR(ND_MPU_UR);
  SCALAR(ND_MPU_UW);
  SCALAR(ND_MPU_UX);
  SCALAR(ND_MPU_SR);
  SCALAR(ND_MPU_SW);
  SCALAR(ND_MPU_SX);
  SCALAR(ND_MPU_ENABLE);
  SCALAR(ND_MPUCTL_ENABLE);

  /* FLAGS AND ROUNDING */
  SCALAR(ND_FLAGS_SATURATION);
  SCALAR(ND_FLAGS_FP_SHIFT);
  SCALAR(ND_FLAGS_FP_MASK);
  SCALAR(ND_FLAGS_NX);
  SCALAR(ND_FLAGS_UF);
  SCALAR(ND_FLAGS_OF);
  SCALAR(ND_FLAGS_DZ);
  SCALAR(ND_FLAGS_NV);
  SCALAR(ND_FRM_RNE);
  SCALAR(ND_FRM_RTZ);
  SCALAR(ND_FRM_RDN);
  SCALAR(ND_FRM_RUP);
  SCALAR(ND_FRM_DYN);
  SCALAR(ND_FP_CANONICAL_NAN);

  /* OPERATORS */
  SCALAR(ND_OP_ALU);
  SCALAR(ND_OP_SHIFTER);
  SCALAR(ND_OP_MAC);
  SCALAR(ND_OP_FMA);
  PAIRED(ND_FAULTVEC_BIT, 4, 4);

  /* ADDRESS GENERATORS */
  SCALAR(ND_LS_SLOTS);
  SCALAR(ND_GEN_AGU);
  SCALAR(ND_GEN_CHK);
  SCALAR(ND_GENS);
  PAIRED(ND_GEN, 3, 2);
  INDEXED(ND_GEN_CHK_SLOT, 3);
  SCALAR(ND_FAULTVEC_GEN_SHIFT);
  SCALAR(ND_FAULTVEC_GEN_MASK);
  PAIRED(ND_FAULTVEC_GEN_BIT, 3, 2);

  /* CAUSES AND MACHINE CHECKS */
  SCALAR(ND_CAUSE_ILLEGAL);
  SCALAR(ND_CAUSE_SCHEDULE);
  SCALAR(ND_CAUSE_MISALIGNED);
  SCALAR(ND_CAUSE_ACCESS);
  SCALAR(ND_CAUSE_BUS_ERROR);
  SCALAR(ND_CAUSE_MCHECK);
  SCALAR(ND_CAUSE_TRAP);
  SCALAR(ND_CAUSE_FETCH_ACCESS);
  SCALAR(ND_CAUSE_INTERRUPT);
  SCALAR(ND_TVAL_ACC);
  SCALAR(ND_TVAL_TRF);
  SCALAR(ND_MC_MISMATCH);
  SCALAR(ND_MC_BOTH_MARKED);
  SCALAR(ND_MC_FETCH_ECC);
  SCALAR(ND_MC_REG_ECC);
  SCALAR(ND_MC_ACC_ECC);
  SCALAR(ND_MC_LOAD_ECC);
  SCALAR(ND_MC_AGU);
  SCALAR(ND_MC_STORE_ECC);
  SCALAR(ND_MC_DEPTH);
  SCALAR(ND_MC_PTR_ECC);
  SCALAR(ND_MC_NO_MAJORITY);

  /* VOTING */
  SCALAR(ND_VOTECFG_WEIGHT_SHIFT);
  SCALAR(ND_VOTECFG_THRESHOLD_SHIFT);
  SCALAR(ND_VOTECFG_CLEARRUN_SHIFT);
  SCALAR(ND_VOTECFG_RESET);
  SCALAR(ND_LEAKPERIOD_RESET);
  SCALAR(ND_VOTE_MARKED);
  SCALAR(ND_VOTE_PERMANENT);
  SCALAR(ND_VOTE_TRANSIENT);
  SCALAR(ND_VOTE_MCHECK);
  SCALAR(ND_FLOGSTAT_OVERFLOW);
  SCALAR(ND_FLOG_RECORDS);
  SCALAR(ND_FLOG_WORDS);
  SCALAR(ND_FLOG_NO_SLOT);
  SCALAR(ND_FLOG_GEN);
  SCALAR(ND_FLOG_GEN_WORDS);

  /* DEBUG UNIT OFFSETS */
  SCALAR(ND_DBG_DCTRL);
  SCALAR(ND_DBG_DSTATUS);
  SCALAR(ND_DBG_DPC);
  INDEXED(ND_DBG_BP, 4);
  INDEXED(ND_DBG_WPADDR, 2);
  INDEXED(ND_DBG_WPMASK, 2);
  INDEXED(ND_DBG_WPCTRL, 2);
  SCALAR(ND_DBG_TCMADDR);
  SCALAR(ND_DBG_TCMDATA);
  SCALAR(ND_DBG_FAULTVEC);
  SCALAR(ND_DBG_FAULTPERM);
  SCALAR(ND_DBG_FLOGSTAT);
  INDEXED(ND_DBG_BUCKET, 4);
  INDEXED(ND_DBG_LSBUCKET, 3);
  PAIRED(ND_DBG_FAULTCOUNT, 4, 4);
  SCALAR(ND_DBG_GROUND);
  INDEXED(ND_DBG_GENCOUNT, 6);
  INDEXED(ND_DBG_REG, 64);
  INDEXED(ND_DBG_ACC_LO, 8);
  INDEXED(ND_DBG_ACC_HI, 8);
  PAIRED(ND_DBG_PTR, 4, 8);
  INDEXED(ND_DBG_CSR, 256);
  PAIRED(ND_DBG_FLOG, 16, 11);

  /* DEBUG UNIT FIELDS */
  SCALAR(ND_DCTRL_HALT);
  SCALAR(ND_DCTRL_RESUME);
  SCALAR(ND_DCTRL_STEP);
  SCALAR(ND_DCTRL_SOFTRESET);
  SCALAR(ND_DSTATUS_HALTED);
  SCALAR(ND_DSTATUS_MCHECK);
  SCALAR(ND_DSTATUS_GROUND);
  SCALAR(ND_DSTATUS_SOFTRESET);
  SCALAR(ND_BP_ENABLE);
  SCALAR(ND_WPCTRL_LOAD);
  SCALAR(ND_WPCTRL_STORE);
  SCALAR(ND_TCMADDR_MASK);
  PAIRED(ND_GROUND_OP, 4, 4);
  PAIRED(ND_GROUND_GEN, 3, 2);
  SCALAR(ND_GROUND_RETIRE);
  SCALAR(ND_GROUND_WAITING);
  SCALAR(ND_HALT_RESET);
  SCALAR(ND_HALT_INSTR);
  SCALAR(ND_HALT_REQUEST);
  SCALAR(ND_HALT_STEP);
  SCALAR(ND_HALT_BREAK);
  SCALAR(ND_HALT_WATCH);
  SCALAR(ND_PTR_P);
  SCALAR(ND_PTR_M);
  SCALAR(ND_PTR_B);
  SCALAR(ND_PTR_L);
}

/* DPI-C */
int hdr_count(void) {
  if (entry_count < 0) fill();
  return entry_count > MAX_ENTRIES ? -1 : entry_count;
}

const char *hdr_name(int index) {
  return index >= 0 && index < hdr_count() ? entries[index].name : "";
}

unsigned hdr_value(int index) {
  return index >= 0 && index < hdr_count() ? entries[index].value : 0u;
}

/* Field macros, applied to a word that the RTL produced. Sets *known to 0 for a name not listed. */
unsigned hdr_extract(const char *name, unsigned arg, unsigned word, int *known) {
  *known = 1;
  if (!strcmp(name, "ND_DTCM_BANK")) return ND_DTCM_BANK(word);
  if (!strcmp(name, "ND_FLOGSTAT_COUNT")) return ND_FLOGSTAT_COUNT(word);
  if (!strcmp(name, "ND_FLOGSTAT_NEWEST")) return ND_FLOGSTAT_NEWEST(word);
  if (!strcmp(name, "ND_FLOG_MARKED")) return ND_FLOG_MARKED(word);
  if (!strcmp(name, "ND_FLOG_CLASS")) return ND_FLOG_CLASS(word);
  if (!strcmp(name, "ND_FLOG_OUTCOME")) return ND_FLOG_OUTCOME(word);
  if (!strcmp(name, "ND_FLOG_ORIG_SLOT")) return ND_FLOG_ORIG_SLOT(word);
  if (!strcmp(name, "ND_FLOG_DUP_SLOT")) return ND_FLOG_DUP_SLOT(word);
  if (!strcmp(name, "ND_FLOG_THIRD_SLOT")) return ND_FLOG_THIRD_SLOT(word);
  if (!strcmp(name, "ND_FLOG_BYTE")) return ND_FLOG_BYTE(word, arg);
  if (!strcmp(name, "ND_LSBUCKET_AGU")) return ND_LSBUCKET_AGU(word);
  if (!strcmp(name, "ND_LSBUCKET_CHK")) return ND_LSBUCKET_CHK(word);
  if (!strcmp(name, "ND_DSTATUS_REASON")) return ND_DSTATUS_REASON(word);
  if (!strcmp(name, "ND_DSTATUS_BREAK")) return ND_DSTATUS_BREAK(word);
  if (!strcmp(name, "ND_DSTATUS_WATCH")) return ND_DSTATUS_WATCH(word);
  *known = 0;
  return 0u;
}
