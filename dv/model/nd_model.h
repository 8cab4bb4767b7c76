#ifndef ND_MODEL_H
#define ND_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* STEP RESULTS */
#define ND_STEP_COMMIT 0 /* the bundle committed */
#define ND_STEP_TRAP 1   /* a trap was taken instead, nothing committed */
#define ND_STEP_HALT 2   /* the bundle committed and executed HALT */
#define ND_STEP_IDLE 3   /* already halted, nothing was done */
#define ND_STEP_DEBUG 4  /* a debug halt is due before the bundle, nothing was done */

/* HALT REASONS, as in DSTATUS */
#define ND_HALT_RESET 0
#define ND_HALT_INSTR 1
#define ND_HALT_REQUEST 2
#define ND_HALT_STEP 3
#define ND_HALT_BREAK 4
#define ND_HALT_WATCH 5

/* BUS RESPONSES */
#define ND_RESP_OKAY 0
#define ND_RESP_SLVERR 2
#define ND_RESP_DECERR 3

/* RESET AND MEMORY */
void nd_model_reset(void);
void nd_model_mem_write(unsigned int addr, long long data, unsigned int strb);
long long nd_model_mem_read(unsigned int addr);
void nd_model_ext_error(unsigned int base, unsigned int limit, int resp);
void nd_model_ecc_error(unsigned int addr, int nbits);
void nd_model_reg_ecc_error(int idx, int nbits);
int nd_model_get_reg_ecc(int idx);
void nd_model_ptr_ecc_error(int idx, int nbits);
int nd_model_get_ptr_ecc(int idx);

/* EXECUTION */
int nd_model_step(void);
int nd_model_halted(void);
int nd_model_machine_check(void);
unsigned int nd_model_next_pc(void);

/* LAST STEP RECORD */
unsigned int nd_model_pc(void);

int nd_model_reg_wr_count(void);
int nd_model_reg_wr_port(int i);
int nd_model_reg_wr_addr(int i);
unsigned int nd_model_reg_wr_data(int i);

int nd_model_acc_wr_count(void);
int nd_model_acc_wr_port(int i);
int nd_model_acc_wr_addr(int i);
long long nd_model_acc_wr_data(int i);

int nd_model_store_count(void);
int nd_model_store_port(int i);
unsigned int nd_model_store_addr(int i);
long long nd_model_store_data(int i);
unsigned int nd_model_store_strb(int i);

int nd_model_ptr_wr_count(void);
int nd_model_ptr_wr_port(int i);
int nd_model_ptr_wr_kind(int i);
int nd_model_ptr_wr_idx(int i);
unsigned int nd_model_ptr_wr_data(int i);

int nd_model_trap_cause(void);
int nd_model_trap_mcause(void);
unsigned int nd_model_trap_epc(void);
unsigned int nd_model_trap_tval(void);

int nd_model_volatile_reg(void);
unsigned int nd_model_volatile_mask(void);
void nd_model_set_reg(int idx, unsigned int value);

/* INTERRUPTS */
int nd_model_irq_pick(long long lines);
void nd_model_irq_take(int source, int skip);

/* FAULT INJECTION */
void nd_model_corrupt(unsigned int pc, int slot);
void nd_model_corrupt_operator(int slot, int opclass, int enable);
void nd_model_corrupt_clear(void);
void nd_model_mcheck_at(unsigned int pc, int mcause);
void nd_model_corrupt_unit(int slot, int unit, int enable);
void nd_model_stuck_value(int slot, int unit, long long value);
void nd_model_stuck_bits(int slot, int unit, long long mask, long long value);
void nd_model_stuck_fma_flags(int slot, int mask, int value);
void nd_model_gen_stuck_bits(int gen, long long mask, long long value);
void nd_model_gen_flip(unsigned int pc, int gen, long long mask);
void nd_model_gen_clear(void);

/* VOTING */
void nd_model_set_cycle(long long cycle);
int nd_model_vote_records(void);
int nd_model_vote_warnings(void);
int nd_model_vote_before_halt(void);
long long nd_model_vote_warning_cycle(void);

/* DEBUG UNIT */
void nd_model_fetch_enable(int level);
int nd_model_dbg_write(unsigned int addr, unsigned int data);
void nd_model_dbg_running_write(void);
int nd_model_dbg_read(unsigned int addr, unsigned int *value, unsigned int *mask);
int nd_model_dbg_halt(unsigned int pc);
int nd_model_dbg_expected(void);
int nd_model_dbg_reason(void);
int nd_model_dbg_ground(void);
int nd_model_dbg_ground_waiting(void);

/* ARCHITECTURAL STATE */
unsigned int nd_model_get_reg(int idx);
long long nd_model_get_acc(int idx);
unsigned int nd_model_get_csr(int addr);
unsigned int nd_model_get_ptr(int kind, int idx);
int nd_model_get_unchecked(int idx);

#ifdef __cplusplus
}
#endif

#endif
