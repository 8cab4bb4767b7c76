#ifndef ND_MODEL_INT_H
#define ND_MODEL_INT_H

#include <stdint.h>

#include "nd_model.h"

/* BUILD */
#define NUM_ASLOTS 4
#define NUM_LSLOTS 3
#define NUM_GENS (2 * NUM_LSLOTS)
#define NUM_REGS 64
#define NUM_ACCS 8
#define NUM_PTRS 8
#define TRF_ENTRIES 16
#define MAX_DEPTH 7
#define MAX_SYL 7
#define NUM_WR_PORTS (NUM_ASLOTS + 2 * NUM_LSLOTS + 1)
#define PORT_B (NUM_WR_PORTS - 1)

#define SLOT_L0 4
#define SLOT_L1 5
#define SLOT_B 6
#define SLOT_L2 7

/* generator 2l+g is kind g (0 AGU, 1 checker) sitting in load-store slot l */
#define GEN_AGU 0
#define GEN_CHK 1
#define GEN_NONE 7
#define GEN_FAULT_LSB 16

#define ACC_MASK 0xffffffffffull
#define ITCM_BYTES 0x10000u
#define DTCM_BASE 0x20000u
#define DTCM_BYTES 0x20000u

/* OPERATOR CLASSES */
enum { CLASS_ALU = 0, CLASS_SHF = 1, CLASS_MAC = 2, CLASS_FMA = 3 };

/* FMA OPCODES AND ROUNDING MODES */
enum {
  OP_FMADD = 0x18,
  OP_FMSUB = 0x19,
  OP_FNMSUB = 0x1a,
  OP_FNMADD = 0x1b,
  OP_FADD = 0x1c,
  OP_FSUB = 0x1d,
  OP_FMUL = 0x1e
};
enum { FRM_RNE = 0, FRM_RTZ = 1, FRM_RDN = 2, FRM_RUP = 3, FRM_DYN = 7 };

/* CAUSES */
enum {
  CAUSE_NONE = 0x00,
  CAUSE_ILLEGAL = 0x01,
  CAUSE_SCHEDULE = 0x02,
  CAUSE_MISALIGNED = 0x03,
  CAUSE_ACCESS = 0x04,
  CAUSE_BUS = 0x05,
  CAUSE_MCHECK = 0x06,
  CAUSE_TRAP = 0x07,
  CAUSE_FETCH = 0x08,
  CAUSE_INTERRUPT = 0x09
};

enum {
  MC_MISMATCH = 1,
  MC_BOTH_MARKED = 2,
  MC_FETCH_ECC = 3,
  MC_REG_ECC = 4,
  MC_ACC_ECC = 5,
  MC_LOAD_ECC = 6,
  MC_AGU = 7,
  MC_DEPTH = 9,
  MC_PTR_ECC = 10,
  MC_NO_MAJORITY = 11
};

/* CSR ADDRESSES */
enum {
  CSR_STATUS = 0x000,
  CSR_EPC = 0x001,
  CSR_CAUSE = 0x002,
  CSR_TVEC = 0x003,
  CSR_TVAL = 0x004,
  CSR_ESTATUS = 0x005,
  CSR_MCAUSE = 0x006,
  CSR_FLAGS = 0x007,
  CSR_SCRATCH = 0x008,
  CSR_FRM = 0x009,
  CSR_LS0 = 0x010,
  CSR_LE0 = 0x011,
  CSR_LC0 = 0x012,
  CSR_LS1 = 0x013,
  CSR_LE1 = 0x014,
  CSR_LC1 = 0x015,
  CSR_FAULTVEC = 0x020,
  CSR_FAULTPERM = 0x021,
  CSR_TRFOPEN = 0x022,
  CSR_VOTECFG = 0x023,
  CSR_LEAKPERIOD = 0x024,
  CSR_LSBUCKET0 = 0x025,
  CSR_BUCKET0 = 0x028,
  CSR_FLOGSTAT = 0x02c,
  CSR_FLOGSEL = 0x02d,
  CSR_CYCLE = 0x030,
  CSR_CYCLEH = 0x031,
  CSR_RETIRED = 0x032,
  CSR_BANKSTALL = 0x033,
  CSR_ECCCOUNT = 0x040,
  CSR_FAULTCOUNT0 = 0x050,
  CSR_FLOGWORD0 = 0x060,
  CSR_FLOGWORD8 = 0x068,
  CSR_IRQEN0 = 0x070,
  CSR_IRQEN1 = 0x071,
  CSR_IRQPRIO0 = 0x072,
  CSR_IRQPRIO7 = 0x079,
  CSR_IRQPEND0 = 0x07a,
  CSR_IRQPEND1 = 0x07b,
  CSR_IRQACT0 = 0x07c,
  CSR_IRQACT1 = 0x07d,
  CSR_MPU_FIRST = 0x080,
  CSR_MPUCTL = 0x083,
  CSR_MPU_LAST = 0x09f,
  CSR_GENCOUNT0 = 0x0a0,
  CSR_HARTID = 0x0ff
};

#define ST_SUPERVISOR 0x1u
#define ST_IRQ_ENABLE 0x2u
#define ST_DEPTH_LSB 4
#define ST_LEVEL_LSB 8

/* INTERRUPTS AND MPU */
#define NUM_IRQS 64
#define MPU_REGIONS 8
#define MPU_GRANULE 32u
#define MPU_USER_READ 0x01u
#define MPU_USER_WRITE 0x02u
#define MPU_USER_EXEC 0x04u
#define MPU_ENABLE 0x80u
#define MPU_CFG_MASK 0xf7u

/* DECODED SYLLABLES */
typedef struct {
  int valid;
  int slot;
  int opcode;
  int opclass;
  int dst, src1, src2, src3;
  int use_imm;
  uint32_t imm; /* sign-extended */
  int ctl;
  int mod;
  int refreg;
  int reffu;
  int wr_reg, wr_acc;
  int rd_src1, rd_src2, rd_src3; /* register reads */
  int rd_acc, acc_src;           /* accumulator read */
  int partner;                   /* slot of a same-bundle partner, or -1 */
  int split;                     /* 1 split original, 2 split duplicate */
  int marked;
  int corrupt;
  uint64_t value; /* 32-bit register or 40-bit accumulator result */
  int flags;
  uint32_t in_s1, in_s2; /* operands as executed, ctl as applied */
  uint64_t in_acc;
  int in_ctl;
} aop_t;

typedef struct {
  int valid;
  int slot;
  int opcode;
  int reg;
  int ptr;
  int size;
  int uns;
  int amode;
  int circ;
  int mod;
  int32_t offset;
  int kind;
  int index;
  uint32_t imm32;
  uint32_t addr;   /* effective address */
  int ext;         /* goes to the AXI master */
  int ptr_update;  /* writes P[ptr] */
  uint32_t new_ptr;
  uint64_t data; /* store data or loaded value, read before the bundle */
  int ecc;
  int generated;      /* LD or ST, generated twice and compared */
  uint64_t gen_right; /* {updated pointer, address} of a healthy generator */
  uint64_t gen_agu, gen_chk;
  int agu_err, chk_err; /* marks looked up in D */
  int diff;
} lop_t;

typedef struct {
  int valid;
  int opcode;
  int cond;
  int rs, rd, rs2;
  int32_t offset;
  int loop_idx, loop_reg, loop_end, loop_count;
  int csr;
  int code;
  int depth;
  uint32_t rs_value;
} bop_t;

typedef struct {
  int valid;
  uint64_t value;
  int flags;
  int slot;
  int opclass;
  int fault;
  int depth;
  int corrupt;
} trf_entry_t;

typedef struct {
  int valid;
  int depth;
  int entry;
} unchecked_t;

/* STEP RECORD */
typedef struct {
  uint32_t pc;
  int nreg;
  int reg_port[NUM_WR_PORTS + 4];
  int reg_addr[NUM_WR_PORTS + 4];
  uint32_t reg_data[NUM_WR_PORTS + 4];
  int nacc;
  int acc_port[NUM_ASLOTS];
  int acc_addr[NUM_ASLOTS];
  uint64_t acc_data[NUM_ASLOTS];
  int nstore;
  int store_port[NUM_LSLOTS];
  uint32_t store_addr[NUM_LSLOTS];
  uint64_t store_data[NUM_LSLOTS];
  uint32_t store_strb[NUM_LSLOTS];
  int nptr;
  int ptr_port[NUM_LSLOTS];
  int ptr_kind[NUM_LSLOTS];
  int ptr_idx[NUM_LSLOTS];
  uint32_t ptr_data[NUM_LSLOTS];
  int trap;
  int cause, mcause;
  uint32_t epc, tval;
  int halt;
  int volatile_reg;
  uint32_t volatile_mask; /* bits of the volatile register not predicted */
} record_t;

/* ARCHITECTURAL STATE */
typedef struct {
  uint32_t pc;
  int halted;
  uint32_t reg[NUM_REGS];
  uint64_t acc[NUM_ACCS];
  uint32_t ptr[4][NUM_PTRS]; /* P, M, B, L */
  trf_entry_t trf[TRF_ENTRIES];
  unchecked_t unchecked_reg[NUM_REGS];
  unchecked_t unchecked_acc[NUM_ACCS];
  uint32_t status; /* supervisor and interrupt enable */
  int depth;
  int level; /* interrupt level, STATUS bits 10:8 */
  uint64_t irq_enable;
  uint8_t irq_prio[NUM_IRQS];
  uint64_t irq_active;
  uint32_t mpu_base[MPU_REGIONS], mpu_limit[MPU_REGIONS], mpu_cfg[MPU_REGIONS];
  uint32_t mpu_ctl;
  uint32_t epc, cause, tvec, tval, estatus, mcause, flags, scratch;
  uint32_t frm;
  uint32_t loop_start[2], loop_end[2], loop_count[2];
  uint32_t faultvec;
  uint64_t retired;
  uint32_t ecc_count;
  int machine_check;
  int reg_ecc[NUM_REGS];
  int acc_ecc[NUM_ACCS];
  int ptr_ecc[4][NUM_PTRS]; /* uncorrectable pointer words, P, M, B, L */
} state_t;

/* BUNDLE UNDER EXECUTION */
typedef struct {
  uint32_t pc;
  int nsyl;
  uint64_t syl[MAX_SYL];
  uint32_t fallthrough;
  aop_t a[NUM_ASLOTS];
  lop_t l[NUM_LSLOTS];
  bop_t b;
  int illegal;
} bundle_t;

/* exception candidate of one bundle, ranked */
typedef struct {
  int cause;
  int mcause;
  uint32_t tval;
  int slot;
} exc_t;

/* Exceptions found before C win over those of C within one cause. */
#define EARLY(slot) ((slot) - 8)

extern state_t nd_state;
extern record_t nd_record;

/* MEMORY */
int mem_read_bytes(uint32_t addr, int size, uint64_t *data);
void mem_write_bytes(uint32_t addr, int size, uint64_t data);
int mem_ext_response(uint32_t addr);
int mem_ecc_read(uint32_t addr, int size);
void mem_ecc_clear(uint32_t addr, int size);

/* DECODE */
void decode_bundle(bundle_t *bundle);

/* ARITHMETIC */
void arith_execute(aop_t *op, const state_t *state);
uint64_t arith_mac_stuck(const aop_t *op, int stuck_lanes, const int64_t stuck[2], int *flags);

/* FLOATING POINT */
uint32_t fma_execute(int opcode, int rm, uint32_t s1, uint32_t s2, uint32_t s3, int *flags);

/* PAIRS */
void pairs_match(bundle_t *bundle);
void pairs_check(const bundle_t *bundle, exc_t *exc);
void pairs_compare(bundle_t *bundle, exc_t *exc);
int pairs_commit_writes(bundle_t *bundle);
void pairs_commit_opens(bundle_t *bundle);
int pairs_open_after(const bundle_t *bundle);
int pairs_double_write(const bundle_t *bundle);
void pairs_drop(int depth);
int arith_class(int opcode);

/* LOAD-STORE */
int lsu_index(int slot);
int chk_slot(int l);
void lsu_address(bundle_t *bundle, exc_t *exc);
void lsu_commit(bundle_t *bundle);

/* BRANCH SLOT AND CSRS */
int csr_legal(int csr, int write, int supervisor);
uint32_t csr_read(int csr);
void csr_write(int csr, uint32_t value);
void branch_check(bundle_t *bundle, exc_t *exc);
uint32_t branch_commit(bundle_t *bundle);
uint32_t loop_next(uint32_t pc, uint32_t next, int taken);
uint32_t status_read(void);

/* INTERRUPTS AND MPU */
int irq_pick(uint64_t lines);
void irq_return(void);
int mpu_allows(uint32_t addr, uint32_t user_bit);

/* ADDRESS GENERATORS */
int gen_marked(int gen);
uint64_t gen_output(int gen, uint32_t pc, uint64_t right);
void gen_attempt_done(uint32_t pc);
void gen_reset(void);
int gen_check(bundle_t *bundle, exc_t *exc);
int gen_vote(bundle_t *bundle, int mismatch);
void gen_replay_dropped(void);

/* VOTING */
void vote_reset(void);
void vote_set_cycle(uint64_t cycle);
void vote_stuck_value(int slot, int unit, uint64_t value);
void vote_stuck_bits(int slot, int unit, uint64_t mask, uint64_t value);
int vote_stuck_harmless(const aop_t *op, int slot);
int vote_stuck_lane(int slot, int lane, int64_t *value);
void vote_begin(void);
void vote_mismatch(int orig_slot, int orig_bad, uint64_t orig_value, int orig_flags,
                   const aop_t *dup);
void vote_marked_compare(int slot, int opclass, int agree);
int vote_run(bundle_t *bundle, int other_trap, int (*operator_bad)(int slot, const aop_t *op));
void vote_commit(void);
int vote_csr(int csr);
int vote_csr_legal(int csr, int write, int supervisor);
uint32_t vote_csr_read(int csr);
uint32_t vote_csr_unknown(int csr);
void vote_csr_write(int csr, uint32_t value);
void vote_gen_compare(int gen, int agree);
int vote_gen_decide(uint32_t pc, const int gens[3], const uint64_t value[3]);
int vote_records(void);
int vote_warnings(void);
long long vote_warning_cycle(void);

/* DEBUG */
void debug_reset(void);
int debug_before(const bundle_t *bundle, int decoded);
void debug_after(int result, int voted);
void debug_voted(void);
void model_soft_reset(void);
void vote_ground(int op, int retire);
uint32_t vote_log_word(int record, int word);
uint32_t vote_log_unknown(int record, int word);

/* HELPERS */
void exc_raise(exc_t *exc, int cause, int mcause, uint32_t tval, int slot);
void record_reg(int port, int addr, uint32_t data);
int cause_rank(int cause);

#endif
