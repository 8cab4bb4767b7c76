#ifndef NAHA_DSP_H
#define NAHA_DSP_H

/* MEMORY MAP, CORE VIEW */
#define ND_ITCM_BASE            0x00000000u
#define ND_ITCM_SIZE            0x00010000u
#define ND_DTCM_BASE            0x00020000u
#define ND_DTCM_SIZE            0x00020000u
#define ND_DTCM_BANKS           8u
#define ND_DTCM_BANK(addr)      (((addr) >> 3) & 0x7u)

/* MEMORY MAP, AXI SLAVE WINDOW OFFSETS */
#define ND_SLV_ITCM_OFFSET      0x00000u
#define ND_SLV_DTCM_OFFSET      0x20000u
#define ND_SLV_DECODE_MASK      0x3ffffu

/* CSR ADDRESSES (CSRR, CSRW) */
#define ND_CSR_STATUS           0x000u
#define ND_CSR_EPC              0x001u
#define ND_CSR_CAUSE            0x002u
#define ND_CSR_TVEC             0x003u
#define ND_CSR_TVAL             0x004u
#define ND_CSR_ESTATUS          0x005u
#define ND_CSR_MCAUSE           0x006u
#define ND_CSR_FLAGS            0x007u
#define ND_CSR_SCRATCH          0x008u
#define ND_CSR_FRM              0x009u
#define ND_CSR_LS0              0x010u
#define ND_CSR_LE0              0x011u
#define ND_CSR_LC0              0x012u
#define ND_CSR_LS1              0x013u
#define ND_CSR_LE1              0x014u
#define ND_CSR_LC1              0x015u
#define ND_CSR_FAULTVEC         0x020u
#define ND_CSR_FAULTPERM        0x021u
#define ND_CSR_TRFOPEN          0x022u
#define ND_CSR_VOTECFG          0x023u
#define ND_CSR_LEAKPERIOD       0x024u
#define ND_CSR_LSBUCKET(ls)     (0x025u + (ls))
#define ND_CSR_BUCKET(slot)     (0x028u + (slot))
#define ND_CSR_FLOGSTAT         0x02cu
#define ND_CSR_FLOGSEL          0x02du
#define ND_CSR_CYCLE            0x030u
#define ND_CSR_CYCLEH           0x031u
#define ND_CSR_RETIRED          0x032u
#define ND_CSR_BANKSTALL        0x033u
#define ND_CSR_ECCCOUNT         0x040u
#define ND_CSR_FAULTCOUNT(slot, op) (0x050u + 4u * (slot) + (op))
#define ND_CSR_FLOGWORD(n)      (0x060u + (n))
#define ND_CSR_IRQEN(w)         (0x070u + (w))
#define ND_CSR_IRQPRIO(k)       (0x072u + (k))
#define ND_CSR_IRQPEND(w)       (0x07au + (w))
#define ND_CSR_IRQACT(w)        (0x07cu + (w))
#define ND_CSR_MPUBASE(n)       (0x080u + 4u * (n))
#define ND_CSR_MPULIMIT(n)      (0x081u + 4u * (n))
#define ND_CSR_MPUCFG(n)        (0x082u + 4u * (n))
#define ND_CSR_MPUCTL           0x083u
#define ND_CSR_GENCOUNT(gen)    (0x0a0u + (gen))
#define ND_CSR_HARTID           0x0ffu

/* STATUS AND ESTATUS FIELDS */
#define ND_STATUS_SUPERVISOR    (1u << 0)
#define ND_STATUS_IRQ_ENABLE    (1u << 1)
#define ND_STATUS_DEPTH_SHIFT   4u
#define ND_STATUS_DEPTH_MASK    (0x7u << ND_STATUS_DEPTH_SHIFT)
#define ND_STATUS_LEVEL_SHIFT   8u
#define ND_STATUS_LEVEL_MASK    (0x7u << ND_STATUS_LEVEL_SHIFT)

/* INTERRUPTS */
#define ND_IRQ_SOURCES          64u
#define ND_IRQ_PRIO_SHIFT(src)  (4u * ((src) & 0x7u))
#define ND_IRQ_PRIO_CSR(src)    ND_CSR_IRQPRIO((src) >> 3)

/* MPU */
#define ND_MPU_REGIONS          8u
#define ND_MPU_GRANULE          32u
#define ND_MPU_ADDR_MASK        0xffffffe0u
#define ND_MPU_UR               (1u << 0)
#define ND_MPU_UW               (1u << 1)
#define ND_MPU_UX               (1u << 2)
#define ND_MPU_SR               (1u << 4)
#define ND_MPU_SW               (1u << 5)
#define ND_MPU_SX               (1u << 6)
#define ND_MPU_ENABLE           (1u << 7)
#define ND_MPUCTL_ENABLE        (1u << 0)

/* FLAGS FIELDS */
#define ND_FLAGS_SATURATION     (1u << 0)
#define ND_FLAGS_FP_SHIFT       3u
#define ND_FLAGS_FP_MASK        (0x1fu << ND_FLAGS_FP_SHIFT)
#define ND_FLAGS_NX             (1u << 3)
#define ND_FLAGS_UF             (1u << 4)
#define ND_FLAGS_OF             (1u << 5)
#define ND_FLAGS_DZ             (1u << 6)
#define ND_FLAGS_NV             (1u << 7)

/* FMA ROUNDING MODES (ctl bits 2:0, FRM bits 1:0) */
#define ND_FRM_RNE              0u
#define ND_FRM_RTZ              1u
#define ND_FRM_RDN              2u
#define ND_FRM_RUP              3u
#define ND_FRM_DYN              7u
#define ND_FP_CANONICAL_NAN     0x7fc00000u

/* FAULTVEC: four operator bits per arithmetic slot */
/* A3 has no FMA, so bit 15 is stored and read back but marks no operator. */
#define ND_OP_ALU               0u
#define ND_OP_SHIFTER           1u
#define ND_OP_MAC               2u
#define ND_OP_FMA               3u
#define ND_FAULTVEC_BIT(slot, op) (1u << (4u * (slot) + (op)))

/* ADDRESS GENERATORS: generator 2 * ls + kind, FAULTVEC bits 21:16 */
#define ND_LS_SLOTS             3u
#define ND_GEN_AGU              0u
#define ND_GEN_CHK              1u
#define ND_GENS                 6u
#define ND_GEN(ls, kind)        (2u * (ls) + (kind))
#define ND_GEN_CHK_SLOT(ls)     (((ls) + 1u) % ND_LS_SLOTS)
#define ND_FAULTVEC_GEN_SHIFT   16u
#define ND_FAULTVEC_GEN_MASK    (0x3fu << ND_FAULTVEC_GEN_SHIFT)
#define ND_FAULTVEC_GEN_BIT(ls, kind) (1u << (ND_FAULTVEC_GEN_SHIFT + ND_GEN(ls, kind)))
#define ND_LSBUCKET_AGU(v)      ((v) & 0xffu)
#define ND_LSBUCKET_CHK(v)      (((v) >> 8) & 0xffu)

/* CAUSE CODES */
#define ND_CAUSE_ILLEGAL        0x01u
#define ND_CAUSE_SCHEDULE       0x02u
#define ND_CAUSE_MISALIGNED     0x03u
#define ND_CAUSE_ACCESS         0x04u
#define ND_CAUSE_BUS_ERROR      0x05u
#define ND_CAUSE_MCHECK         0x06u
#define ND_CAUSE_TRAP           0x07u
#define ND_CAUSE_FETCH_ACCESS   0x08u
#define ND_CAUSE_INTERRUPT      0x09u

/* SCHEDULE-VIOLATION TVAL */
#define ND_TVAL_ACC             (1u << 8)
#define ND_TVAL_TRF             (1u << 9)

/* MCAUSE CODES */
#define ND_MC_MISMATCH          1u
#define ND_MC_BOTH_MARKED       2u
#define ND_MC_FETCH_ECC         3u
#define ND_MC_REG_ECC           4u
#define ND_MC_ACC_ECC           5u
#define ND_MC_LOAD_ECC          6u
#define ND_MC_AGU               7u
#define ND_MC_STORE_ECC         8u
#define ND_MC_DEPTH             9u
#define ND_MC_PTR_ECC           10u
#define ND_MC_NO_MAJORITY       11u

/* VOTECFG FIELDS AND RESET VALUES */
#define ND_VOTECFG_WEIGHT_SHIFT     0u
#define ND_VOTECFG_THRESHOLD_SHIFT  8u
#define ND_VOTECFG_CLEARRUN_SHIFT   16u
#define ND_VOTECFG_RESET            0x00080c08u
#define ND_LEAKPERIOD_RESET         1024u

/* VOTE OUTCOMES */
#define ND_VOTE_MARKED          0u
#define ND_VOTE_PERMANENT       1u
#define ND_VOTE_TRANSIENT       2u
#define ND_VOTE_MCHECK          3u

/* FLOGSTAT FIELDS */
#define ND_FLOGSTAT_COUNT(v)    ((v) & 0xffu)
#define ND_FLOGSTAT_NEWEST(v)   (((v) >> 8) & 0xfu)
#define ND_FLOGSTAT_OVERFLOW    (1u << 31)
#define ND_FLOG_RECORDS         16u
#define ND_FLOG_WORDS           8u

/* FAULT-LOG RECORD WORD 2 */
#define ND_FLOG_MARKED(w2)      ((w2) & 0x7u)
#define ND_FLOG_CLASS(w2)       (((w2) >> 4) & 0x3u)
#define ND_FLOG_OUTCOME(w2)     (((w2) >> 8) & 0x3u)
#define ND_FLOG_ORIG_SLOT(w2)   (((w2) >> 12) & 0x7u)
#define ND_FLOG_DUP_SLOT(w2)    (((w2) >> 16) & 0x7u)
#define ND_FLOG_THIRD_SLOT(w2)  (((w2) >> 20) & 0x7u)
#define ND_FLOG_NO_SLOT         7u

/* FAULT-LOG RECORD WORDS 6 AND 7: original, duplicate, third */
#define ND_FLOG_BYTE(w, n)      (((w) >> (8u * (n))) & 0xffu)

/* FAULT-LOG GENERATOR RECORDS: generators in the slot fields of word 2,
   addresses in words 3 to 5, pointer values in words 8 to 10 */
#define ND_FLOG_GEN             (1u << 24)
#define ND_FLOG_GEN_WORDS       11u

/* DEBUG UNIT: APB OFFSETS */
#define ND_DBG_DCTRL            0x000u
#define ND_DBG_DSTATUS          0x004u
#define ND_DBG_DPC              0x008u
#define ND_DBG_BP(i)            (0x040u + 4u * (i))
#define ND_DBG_WPADDR(j)        (0x060u + 16u * (j))
#define ND_DBG_WPMASK(j)        (0x064u + 16u * (j))
#define ND_DBG_WPCTRL(j)        (0x068u + 16u * (j))
#define ND_DBG_TCMADDR          0x100u
#define ND_DBG_TCMDATA          0x104u
#define ND_DBG_FAULTVEC         0x200u
#define ND_DBG_FAULTPERM        0x204u
#define ND_DBG_FLOGSTAT         0x208u
#define ND_DBG_BUCKET(slot)     (0x210u + 4u * (slot))
#define ND_DBG_LSBUCKET(ls)     (0x220u + 4u * (ls))
#define ND_DBG_FAULTCOUNT(slot, op) (0x240u + 16u * (slot) + 4u * (op))
#define ND_DBG_GROUND           0x280u
#define ND_DBG_GENCOUNT(gen)    (0x2c0u + 4u * (gen))
#define ND_DBG_REG(i)           (0x400u + 4u * (i))
#define ND_DBG_ACC_LO(a)        (0x500u + 8u * (a))
#define ND_DBG_ACC_HI(a)        (0x504u + 8u * (a))
#define ND_DBG_PTR(kind, p)     (0x580u + 32u * (kind) + 4u * (p))
#define ND_DBG_CSR(a)           (0x800u + 4u * (a))
#define ND_DBG_FLOG(r, w)       ((w) < 8u ? 0xe00u + 32u * (r) + 4u * (w) : 0xd00u + 16u * (r) + 4u * ((w) - 8u))

/* DEBUG UNIT: FIELDS */
#define ND_DCTRL_HALT           (1u << 0)
#define ND_DCTRL_RESUME         (1u << 1)
#define ND_DCTRL_STEP           (1u << 2)
#define ND_DCTRL_SOFTRESET      (1u << 3)
#define ND_DSTATUS_HALTED       (1u << 0)
#define ND_DSTATUS_REASON(v)    (((v) >> 4) & 0x7u)
#define ND_DSTATUS_BREAK(v)     (((v) >> 8) & 0xfu)
#define ND_DSTATUS_WATCH(v)     (((v) >> 12) & 0x3u)
#define ND_DSTATUS_MCHECK       (1u << 16)
#define ND_DSTATUS_GROUND       (1u << 17)
#define ND_DSTATUS_SOFTRESET    (1u << 18)
#define ND_BP_ENABLE            (1u << 0)
#define ND_WPCTRL_LOAD          (1u << 0)
#define ND_WPCTRL_STORE         (1u << 1)
#define ND_TCMADDR_MASK         0x3fffcu
#define ND_GROUND_OP(slot, op)  (4u * (slot) + (op))
#define ND_GROUND_GEN(ls, kind) (16u + ND_GEN(ls, kind))
#define ND_GROUND_RETIRE        (1u << 8)
#define ND_GROUND_WAITING       (1u << 31)

/* HALT REASONS (DSTATUS bits 6:4) */
#define ND_HALT_RESET           0u
#define ND_HALT_INSTR           1u
#define ND_HALT_REQUEST         2u
#define ND_HALT_STEP            3u
#define ND_HALT_BREAK           4u
#define ND_HALT_WATCH           5u

/* POINTER-FILE KINDS (ND_DBG_PTR) */
#define ND_PTR_P                0u
#define ND_PTR_M                1u
#define ND_PTR_B                2u
#define ND_PTR_L                3u


#endif
