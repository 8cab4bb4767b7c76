// Shared widths, encodings and build parameters of the Naha-DSP core.
package nd_pkg;

  // BUILD PARAMETERS
  // The proof build (ND_PROOF) keeps every pipeline depth and shrinks only
  // the slot count and the widths.
`ifdef ND_PROOF
  localparam int unsigned NumAslots = 3;
  localparam int unsigned Xlen = 8;
  localparam int unsigned NumRegs = 8;
`elsif ND_LAYOUT_REGS
  // Only the layout of nd_operands takes this build. It keeps the width and the
  // slots and has 8 registers, which brings the unit under 40,000 cells.
  localparam int unsigned NumAslots = 4;
  localparam int unsigned Xlen = 32;
  localparam int unsigned NumRegs = 8;
`else
  localparam int unsigned NumAslots = 4;
  localparam int unsigned Xlen = 32;
  localparam int unsigned NumRegs = 64;
`endif

  // DERIVED WIDTHS
  localparam int unsigned HalfW = Xlen / 2;  // SIMD lane and MAC lane width
  localparam int unsigned GuardW = 8;  // accumulator guard bits
  localparam int unsigned AccW = Xlen + GuardW;
  localparam int unsigned NumAcc = 8;
  localparam int unsigned AccIdxW = 3;
  localparam int unsigned RegAddrW = $clog2(NumRegs);
  localparam int unsigned RegFieldW = 6;  // register fields in the encoding
  localparam int unsigned PcW = 32;
  localparam int unsigned AddrW = 32;
  localparam int unsigned FlagW = 8;  // compared status flags

  // DEBUG
  localparam int unsigned NumBreak = 4;
  localparam int unsigned NumWatch = 2;
  localparam int unsigned SoftResetCycles = 2;  // core held in reset by a soft reset

  typedef enum logic [2:0] {
    HaltReset = 3'd0,  // reset state, waiting for fetch_enable_i or a resume
    HaltInstr = 3'd1,  // HALT committed
    HaltRequest = 3'd2,  // DCTRL halt or soft-reset request
    HaltStep = 3'd3,  // step completed
    HaltBreak = 3'd4,  // PC breakpoint
    HaltWatch = 3'd5  // data watchpoint
  } halt_reason_e;

  // core state spaces of the debug port
  typedef enum logic [2:0] {
    DbgReg = 3'd0,  // idx 0 to NumRegs-1
    DbgAccLow = 3'd1,  // accumulator bits 31:0
    DbgAccHigh = 3'd2,  // accumulator guard bits in 7:0
    DbgPtr = 3'd3,  // idx = 8 * kind + pointer, kind 0 P, 1 M, 2 B, 3 L
    DbgCsr = 3'd4  // idx = CSR address
  } dbg_space_e;

  typedef struct packed {
    logic [AddrW-1:0] addr;
    logic [AddrW-1:0] mask;   // 1 bits are compared
    logic             load;
    logic             store;
  } watch_cfg_t;

  // Fault readout select: 0x00 FAULTVEC, 0x01 FAULTPERM, 0x02 FLOGSTAT,
  // 0x04+n BUCKETn, 0x10+4n+c FAULTCOUNTn_c, 0x80+8r+w fault-log word w of record r.
  localparam int unsigned FaultSelW = 8;

  // SYLLABLES AND BUNDLES
  localparam int unsigned SylW = 48;
  localparam int unsigned MaxSyl = 7;
  localparam int unsigned BundleW = SylW * MaxSyl;
  localparam int unsigned ParcelW = 16;
  localparam int unsigned SylParcels = SylW / ParcelW;
  localparam int unsigned NsylW = 3;
  localparam int unsigned FetchW = 256;
  localparam int unsigned OpcodeW = 6;
  localparam int unsigned CtlW = 6;
  localparam int unsigned ImmW = 18;

  // SLOTS
  localparam int unsigned SlotIdW = 3;
  localparam int unsigned NumLslots = 3;
  localparam int unsigned NumSlotIds = 8;
  localparam logic [SlotIdW-1:0] SlotA0 = 3'd0;
  localparam logic [SlotIdW-1:0] SlotA1 = 3'd1;
  localparam logic [SlotIdW-1:0] SlotA2 = 3'd2;
  localparam logic [SlotIdW-1:0] SlotA3 = 3'd3;
  localparam logic [SlotIdW-1:0] SlotL0 = 3'd4;
  localparam logic [SlotIdW-1:0] SlotL1 = 3'd5;
  localparam logic [SlotIdW-1:0] SlotB = 3'd6;
  localparam logic [SlotIdW-1:0] SlotL2 = 3'd7;
  localparam int unsigned LsIdxW = 2;  // load-store slot index, L0 to L2
  localparam int unsigned FuIdW = 2;  // RefFU names an arithmetic slot

  // PAIR CHECKING
  localparam int unsigned TrfEntries = 16;
  localparam int unsigned TrfIdxW = 4;
  localparam int unsigned DepthW = 3;  // trap depth tag
  localparam int unsigned MaxDepth = 7;
  localparam int unsigned NumOpClass = 4;

  typedef enum logic [1:0] {
    OpcAlu = 2'd0,
    OpcShf = 2'd1,
    OpcMac = 2'd2,
    OpcFma = 2'd3
  } opclass_e;

  // per slot, one bit per operator class
  typedef logic [NumOpClass-1:0] fault_vec_t;

  // ADDRESS GENERATORS
  // Every load-store slot has its own generator (AGU) and a checker (CHK) that
  // generates the access of the slot before it, so access l is checked in slot
  // chk_slot(l). Generator 2l+g is kind g of slot l.
  localparam int unsigned NumGenKinds = 2;
  localparam int unsigned GenAgu = 0;
  localparam int unsigned GenChk = 1;
  localparam int unsigned NumGens = NumLslots * NumGenKinds;
  localparam int unsigned GenIdxW = 3;
  localparam logic [GenIdxW-1:0] NoGen = 3'd7;  // generator field that names none
  localparam int unsigned GenValueW = 2 * AddrW;  // {updated pointer, effective address}

  // per load-store slot, bit 0 AGU, bit 1 CHK
  typedef logic [NumGenKinds-1:0] gen_vec_t;

  // FAULTVEC and FAULTPERM bit, and GROUND operator code, of generator 0
  localparam int unsigned GenFaultLsb = 16;
  localparam int unsigned GroundOpW = 5;

  // COMMON SYLLABLE FIELDS
  localparam int unsigned StopBit = 47;
  localparam int unsigned SlotLsb = 44;
  localparam int unsigned OpcodeLsb = 38;

  // ARITHMETIC SYLLABLE FIELDS
  localparam int unsigned ADstLsb = 32;
  localparam int unsigned ASrc1Lsb = 26;
  localparam int unsigned AImmBit = 25;
  localparam int unsigned ASrc2Lsb = 19;
  localparam int unsigned ASrc3Lsb = 13;
  localparam int unsigned ACtlLsb = 7;
  localparam int unsigned AImmLsb = 7;
  localparam int unsigned AModBit = 6;
  localparam int unsigned ARefRegLsb = 2;
  localparam int unsigned ARefFuLsb = 0;

  // LOAD-STORE SYLLABLE FIELDS
  localparam int unsigned LRegLsb = 32;
  localparam int unsigned LPtrLsb = 29;
  localparam int unsigned LSizeLsb = 27;
  localparam int unsigned LUnsBit = 26;
  localparam int unsigned LModeLsb = 24;
  localparam int unsigned LCircBit = 23;
  localparam int unsigned LModLsb = 20;
  localparam int unsigned LOffLsb = 0;
  localparam int unsigned LKindLsb = 30;
  localparam int unsigned LIdxLsb = 27;
  localparam int unsigned LSetKindLsb = 36;
  localparam int unsigned LSetIdxLsb = 33;

  // BRANCH SYLLABLE FIELDS
  localparam int unsigned BCondLsb = 35;
  localparam int unsigned BRegLsb = 29;
  localparam int unsigned BOffLsb = 0;
  localparam int unsigned BOffW = 24;
  localparam int unsigned BLoopIdxBit = 37;
  localparam int unsigned BLoopRegBit = 36;
  localparam int unsigned BLoopEndLsb = 16;
  localparam int unsigned BLoopEndW = 12;
  localparam int unsigned BCsrLsb = 0;
  localparam int unsigned CsrAddrW = 12;

  // ARITHMETIC OPCODES
  typedef enum logic [OpcodeW-1:0] {
    OpAIllegal = 6'h00,
    OpAdd = 6'h01,
    OpSub = 6'h02,
    OpAdds = 6'h03,
    OpSubs = 6'h04,
    OpAnd = 6'h05,
    OpOr = 6'h06,
    OpXor = 6'h07,
    OpAndn = 6'h08,
    OpCmpeq = 6'h09,
    OpCmplt = 6'h0a,
    OpCmpltu = 6'h0b,
    OpMin = 6'h0c,
    OpMax = 6'h0d,
    OpMinu = 6'h0e,
    OpMaxu = 6'h0f,
    OpAbs = 6'h10,
    OpAbss = 6'h11,
    OpSel = 6'h12,
    OpAdd2 = 6'h13,
    OpSub2 = 6'h14,
    OpAdds2 = 6'h15,
    OpSubs2 = 6'h16,
    OpLui = 6'h17,
    OpFmadd = 6'h18,  // s1 * s2 + s3
    OpFmsub = 6'h19,  // s1 * s2 - s3
    OpFnmsub = 6'h1a,  // -(s1 * s2) + s3
    OpFnmadd = 6'h1b,  // -(s1 * s2) - s3
    OpFadd = 6'h1c,  // s1 + s2
    OpFsub = 6'h1d,  // s1 - s2
    OpFmul = 6'h1e,  // s1 * s2
    OpSll = 6'h20,
    OpSrl = 6'h21,
    OpSra = 6'h22,
    OpRor = 6'h23,
    OpSlls = 6'h24,
    OpSll2 = 6'h25,
    OpSrl2 = 6'h26,
    OpSra2 = 6'h27,
    OpSlls2 = 6'h28,
    OpCls = 6'h29,
    OpClz = 6'h2a,
    OpMul = 6'h30,
    OpMul2q = 6'h31,
    OpCmulq = 6'h32,
    OpMac = 6'h33,
    OpMac2s = 6'h34,
    OpCmacr = 6'h35,
    OpCmaci = 6'h36,
    OpMac32 = 6'h37,
    OpMul32 = 6'h38,
    OpAccw = 6'h39,
    OpAccr = 6'h3a,
    OpAccrh = 6'h3b,
    OpExtr = 6'h3c
  } aop_e;

  // MAC CONTROL BITS
  localparam int unsigned CtlUns1 = 0;  // src1 lanes unsigned
  localparam int unsigned CtlUns2 = 1;  // src2 lanes unsigned
  localparam int unsigned CtlNeg = 2;  // subtract the product
  localparam int unsigned CtlZero = 3;  // start from zero, not the accumulator
  localparam int unsigned CtlQ31 = 4;  // 32x32: Q31 product instead of integer

  // EXTR CONTROL BITS
  localparam int unsigned CtlRndLsb = 0;  // 0 truncate, 1 half-up, 2 convergent
  localparam int unsigned CtlSatLsb = 2;  // 0 wrap, 1 Q31, 2 Q15

  // FMA ROUNDING MODE
  localparam int unsigned CtlFrmLsb = 0;
  localparam int unsigned FrmW = 3;
  localparam int unsigned FrmCsrW = 2;  // CSR FRM holds a static mode
  typedef enum logic [FrmW-1:0] {
    FrmRne = 3'd0,  // to nearest, ties to even
    FrmRtz = 3'd1,  // toward zero
    FrmRdn = 3'd2,  // toward minus infinity
    FrmRup = 3'd3,  // toward plus infinity
    FrmDyn = 3'd7   // from the FRM CSR
  } frm_e;

  // COMPARED FLAGS
  localparam int unsigned FlagSat = 0;
  localparam int unsigned FlagNx = 3;  // inexact
  localparam int unsigned FlagUf = 4;  // underflow, tininess after rounding
  localparam int unsigned FlagOf = 5;  // overflow
  localparam int unsigned FlagDz = 6;  // divide by zero, never raised
  localparam int unsigned FlagNv = 7;  // invalid

  // binary32 in the shipped build, a 1-4-3 format of the same structure in the proof build
`ifdef ND_PROOF
  localparam int unsigned FpExpW = 4;
`else
  localparam int unsigned FpExpW = 8;
`endif
  localparam int unsigned FpFracW = Xlen - 1 - FpExpW;
  localparam logic [Xlen-1:0] FpCanonicalNan = {1'b0, {FpExpW{1'b1}}, 1'b1, {(FpFracW - 1) {1'b0}}};

  // LOAD-STORE OPCODES
  typedef enum logic [OpcodeW-1:0] {
    OpLIllegal = 6'h00,
    OpLd = 6'h01,
    OpSt = 6'h02,
    OpPset = 6'h03,
    OpPseti = 6'h04,
    OpPget = 6'h05,
    OpLnop = 6'h06
  } lop_e;

  typedef enum logic [1:0] {
    SizeB = 2'd0,
    SizeH = 2'd1,
    SizeW = 2'd2,
    SizeD = 2'd3
  } lsize_e;

  typedef enum logic [1:0] {
    AmOffset  = 2'd0,  // P + off
    AmPostImm = 2'd1,  // P, then P += off
    AmPostMod = 2'd2,  // P, then P += M
    AmIndex   = 2'd3   // P + M
  } amode_e;

  typedef enum logic [1:0] {
    PkPtr  = 2'd0,
    PkMod  = 2'd1,
    PkBase = 2'd2,
    PkLen  = 2'd3
  } pkind_e;

  localparam int unsigned NumPtr = 8;
  localparam int unsigned PtrIdxW = 3;

  // BRANCH-SLOT OPCODES
  typedef enum logic [OpcodeW-1:0] {
    OpBIllegal = 6'h00,
    OpBr = 6'h01,
    OpJr = 6'h02,
    OpCall = 6'h03,
    OpCallr = 6'h04,
    OpLoop = 6'h05,
    OpCsrr = 6'h06,
    OpCsrw = 6'h07,
    OpRte = 6'h08,
    OpSync = 6'h09,
    OpHalt = 6'h0a,
    OpTrap = 6'h0b,
    OpTrfdrop = 6'h0c,
    OpBnop = 6'h0d
  } bop_e;

  typedef enum logic [2:0] {
    CondAlways = 3'd0,
    CondEqz = 3'd1,
    CondNez = 3'd2,
    CondLtz = 3'd3,
    CondGez = 3'd4,
    CondGtz = 3'd5,
    CondLez = 3'd6
  } bcond_e;

  // EXCEPTION CAUSES
  localparam int unsigned CauseW = 8;
  typedef enum logic [CauseW-1:0] {
    CauseNone = 8'h00,
    CauseIllegal = 8'h01,
    CauseSchedule = 8'h02,
    CauseMisaligned = 8'h03,
    CauseAccess = 8'h04,
    CauseBusError = 8'h05,
    CauseMcheck = 8'h06,
    CauseTrap = 8'h07,
    CauseFetchAccess = 8'h08,
    CauseInterrupt = 8'h09
  } cause_e;

  // machine-check reasons, in MCAUSE
  typedef enum logic [3:0] {
    McNone = 4'd0,
    McMismatch = 4'd1,  // no healthy third slot and the two re-executions disagree
    McBothMarked = 4'd2,
    McFetchEcc = 4'd3,
    McRegEcc = 4'd4,
    McAccEcc = 4'd5,
    McLoadEcc = 4'd6,
    McAgu = 4'd7,  // an access mismatched again after a replay without a third
    McStoreEcc = 4'd8,
    McDepth = 4'd9,
    McPtrEcc = 4'd10,
    McNoMajority = 4'd11  // all three executions differ
  } mcause_e;

  // CSR ADDRESSES
  localparam logic [CsrAddrW-1:0] CsrStatus = 12'h000;
  localparam logic [CsrAddrW-1:0] CsrEpc = 12'h001;
  localparam logic [CsrAddrW-1:0] CsrCause = 12'h002;
  localparam logic [CsrAddrW-1:0] CsrTvec = 12'h003;
  localparam logic [CsrAddrW-1:0] CsrTval = 12'h004;
  localparam logic [CsrAddrW-1:0] CsrEstatus = 12'h005;
  localparam logic [CsrAddrW-1:0] CsrMcause = 12'h006;
  localparam logic [CsrAddrW-1:0] CsrFlags = 12'h007;
  localparam logic [CsrAddrW-1:0] CsrScratch = 12'h008;
  localparam logic [CsrAddrW-1:0] CsrFrm = 12'h009;
  localparam logic [CsrAddrW-1:0] CsrLs0 = 12'h010;
  localparam logic [CsrAddrW-1:0] CsrLe0 = 12'h011;
  localparam logic [CsrAddrW-1:0] CsrLc0 = 12'h012;
  localparam logic [CsrAddrW-1:0] CsrLs1 = 12'h013;
  localparam logic [CsrAddrW-1:0] CsrLe1 = 12'h014;
  localparam logic [CsrAddrW-1:0] CsrLc1 = 12'h015;
  localparam logic [CsrAddrW-1:0] CsrFaultVec = 12'h020;
  localparam logic [CsrAddrW-1:0] CsrFaultPerm = 12'h021;
  localparam logic [CsrAddrW-1:0] CsrTrfOpen = 12'h022;
  localparam logic [CsrAddrW-1:0] CsrVoteCfg = 12'h023;
  localparam logic [CsrAddrW-1:0] CsrLeakPeriod = 12'h024;
  localparam logic [CsrAddrW-1:0] CsrLsBucket0 = 12'h025;  // one per load-store slot
  localparam logic [CsrAddrW-1:0] CsrBucket0 = 12'h028;  // one per arithmetic slot
  localparam logic [CsrAddrW-1:0] CsrFlogStat = 12'h02c;
  localparam logic [CsrAddrW-1:0] CsrFlogSel = 12'h02d;
  localparam logic [CsrAddrW-1:0] CsrCycle = 12'h030;
  localparam logic [CsrAddrW-1:0] CsrCycleh = 12'h031;
  localparam logic [CsrAddrW-1:0] CsrRetired = 12'h032;
  localparam logic [CsrAddrW-1:0] CsrStallBank = 12'h033;
  localparam logic [CsrAddrW-1:0] CsrEccCount = 12'h040;
  localparam logic [CsrAddrW-1:0] CsrFaultCount0 = 12'h050;  // slot * 4 + class
  localparam logic [CsrAddrW-1:0] CsrFlogWord0 = 12'h060;  // eight words of the selected record
  localparam logic [CsrAddrW-1:0] CsrFlogWord8 = 12'h068;  // pointer words 8 to 10
  localparam logic [CsrAddrW-1:0] CsrGenCount0 = 12'h0a0;  // generator 2l+g at 0x0a0 + 2l + g
  localparam logic [CsrAddrW-1:0] CsrHartId = 12'h0ff;

  // VOTING AND CLASSIFICATION
  localparam int unsigned BucketW = 8;
  localparam int unsigned LeakW = 16;
  localparam int unsigned ClearRunW = 8;
  localparam logic [BucketW-1:0] BucketWeightReset = 8'd8;
  localparam logic [BucketW-1:0] BucketThresholdReset = 8'd12;
  localparam logic [ClearRunW-1:0] ClearRunReset = 8'd8;
  localparam logic [LeakW-1:0] LeakPeriodReset = 16'd1024;
  localparam int unsigned FaultCountW = 16;
  localparam int unsigned FlogEntries = 16;
  localparam int unsigned FlogIdxW = 4;
  localparam int unsigned FlogWords = 8;
  localparam int unsigned FlogPtrWords = 3;  // words 8 to 10, pointers of a generator record

  typedef enum logic [1:0] {
    VoteMarked = 2'd0,  // the third execution outvoted one member
    VotePermanent = 2'd1,  // as VoteMarked, and the bucket crossed its threshold
    VoteTransient = 2'd2,  // no third slot, both members re-executed and agreed
    VoteMcheck = 2'd3  // no majority, machine check
  } vote_outcome_e;

  // STATUS BITS
  localparam int unsigned StSupervisor = 0;
  localparam int unsigned StIrqEnable = 1;
  localparam int unsigned StDepthLsb = 4;  // 3 bits, read only

  // MEMORY MAP
  localparam logic [AddrW-1:0] ItcmBase = 32'h0000_0000;
  localparam int unsigned ItcmBytes = 64 * 1024;
  localparam logic [AddrW-1:0] DtcmBase = 32'h0002_0000;
  localparam int unsigned DtcmBytes = 128 * 1024;
  localparam int unsigned DtcmBanks = 8;
  localparam int unsigned RamWords = 2048;
  localparam int unsigned RamAddrW = 11;
  localparam int unsigned EccDataW = 32;
  localparam int unsigned EccCheckW = 7;
  localparam int unsigned RamDataW = EccDataW + EccCheckW;

  // LOOP STATE
  localparam int unsigned NumLoops = 2;
  localparam int unsigned LoopCntW = 16;
  typedef logic [NumLoops-1:0][LoopCntW-1:0] loop_snap_t;

  typedef struct packed {
    logic                         keep_lines;   // saved start lines survive an unchanged start
    logic [NumLoops-1:0]          load_bounds;
    logic [NumLoops-1:0][PcW-1:0] start_pc;
    logic [NumLoops-1:0][PcW-1:0] end_pc;       // start of the last bundle of the body
    loop_snap_t                   count;
  } loop_redirect_t;

  // DECODED ARITHMETIC SYLLABLE
  typedef struct packed {
    logic                 valid;
    aop_e                 opcode;
    opclass_e             opclass;
    logic [RegFieldW-1:0] dst;
    logic [RegFieldW-1:0] src1;
    logic [RegFieldW-1:0] src2;
    logic [RegFieldW-1:0] src3;
    logic                 use_imm;
    logic [ImmW-1:0]      imm;
    logic [CtlW-1:0]      ctl;
    logic                 mod;
    logic [TrfIdxW-1:0]   refreg;
    logic [FuIdW-1:0]     reffu;
    logic                 wr_reg;       // writes dst of the register file
    logic                 wr_acc;       // writes accumulator dst[2:0]
    logic                 rd_acc;       // reads accumulator acc_src
    logic [AccIdxW-1:0]   acc_src;
    logic                 rd_src1;
    logic                 rd_src2;
    logic                 rd_src3;
    logic [2:0]           latency;      // bundles until a consumer may issue
    logic                 long_mul;     // 32x32, issue interval 2
    logic                 same_bundle;  // partner is in this bundle
    logic                 err_opc;      // this slot's operator is marked
    logic                 wb_owner;     // this member commits the destination
  } aop_t;

  // DECODED LOAD-STORE SYLLABLE
  typedef struct packed {
    logic                 valid;
    lop_e                 opcode;
    logic [RegFieldW-1:0] reg_idx;   // load destination or store source
    logic [PtrIdxW-1:0]   ptr;
    lsize_e               size;
    logic                 uns;
    amode_e               amode;
    logic                 circ;
    logic [PtrIdxW-1:0]   mod_idx;
    logic [15:0]          offset;
    pkind_e               kind;      // PSET, PSETI, PGET
    logic [PtrIdxW-1:0]   kind_idx;
    logic [31:0]          imm32;
    logic                 wr_reg;
    logic                 wr_pair;   // 64-bit load writes reg_idx and reg_idx + 1
    logic                 rd_reg;
    logic                 rd_pair;
    logic                 agu_err;   // the slot's AGU is marked
    logic                 chk_err;   // the checker of this access is marked
  } lop_t;

  // DECODED BRANCH-SLOT SYLLABLE
  typedef struct packed {
    logic                 valid;
    bop_e                 opcode;
    bcond_e               cond;
    logic [RegFieldW-1:0] rs;
    logic [RegFieldW-1:0] rd;
    logic [BOffW-1:0]     offset;
    logic                 loop_idx;
    logic                 loop_reg;
    logic [BLoopEndW-1:0] loop_end;
    logic [LoopCntW-1:0]  loop_count;
    logic [CsrAddrW-1:0]  csr;
    logic                 wr_reg;
    logic                 rd_reg;
  } bop_t;

  // EXCEPTION RECORD CARRIED WITH A BUNDLE
  typedef struct packed {
    logic             valid;
    cause_e           cause;
    mcause_e          mcause;
    logic [AddrW-1:0] tval;
  } exc_t;

  // COMMIT TRACE
  localparam int unsigned NumWrPorts = NumAslots + 2 * NumLslots + 1;

  typedef struct packed {
    logic                valid;
    logic [RegAddrW-1:0] addr;
    logic [Xlen-1:0]     data;
  } trace_reg_t;

  typedef struct packed {
    logic               valid;
    logic [AccIdxW-1:0] addr;
    logic [AccW-1:0]    data;
  } trace_acc_t;

  typedef struct packed {
    logic             valid;
    logic [AddrW-1:0] addr;   // 8-byte aligned
    logic [63:0]      data;
    logic [7:0]       strb;
  } trace_store_t;

  typedef struct packed {
    logic               valid;
    logic [PtrIdxW-1:0] idx;
    pkind_e             kind;
    logic [AddrW-1:0]   data;
  } trace_ptr_t;

  typedef struct packed {
    logic                         valid;   // a bundle committed
    logic [PcW-1:0]               pc;
    trace_reg_t [NumWrPorts-1:0]  reg_wr;
    trace_acc_t [NumAslots-1:0]   acc_wr;
    trace_store_t [NumLslots-1:0] store;
    trace_ptr_t [NumLslots-1:0]   ptr_wr;
    logic                         trap;    // a trap was taken instead
    cause_e                       cause;
    mcause_e                      mcause;
    logic [PcW-1:0]               epc;
    logic [AddrW-1:0]             tval;
    logic                         halt;
    logic                         debug;   // a debug halt was taken instead
    logic                         ground;  // the bundle carried a ground command
  } trace_t;

  // GENERATOR RESULTS OF ONE ACCESS AT C
  typedef struct packed {
    logic                 valid;      // LD or ST, both copies generated it
    logic                 diff;       // the copies differed in some E1 cycle
    logic                 agu_err;
    logic                 chk_err;
    logic [GenValueW-1:0] agu_value;  // of the first differing cycle, else the last
    logic [GenValueW-1:0] chk_value;
  } gen_c_t;

  // FIELD EXTRACTION
  function automatic logic [SlotIdW-1:0] syl_slot(logic [SylW-1:0] syl);
    return syl[SlotLsb+:SlotIdW];
  endfunction

  function automatic logic syl_stop(logic [SylW-1:0] syl);
    return syl[StopBit];
  endfunction

  function automatic logic [OpcodeW-1:0] syl_opcode(logic [SylW-1:0] syl);
    return syl[OpcodeLsb+:OpcodeW];
  endfunction

  // slot code of load-store slot l
  function automatic logic [SlotIdW-1:0] ls_slot_code(int unsigned l);
    return (l == 2) ? SlotL2 : SlotL0 + SlotIdW'(l);
  endfunction

  // load-store slot whose checker generates access l, and back
  function automatic logic [LsIdxW-1:0] chk_slot(logic [LsIdxW-1:0] l);
    return (32'(l) == NumLslots - 1) ? '0 : l + LsIdxW'(1);
  endfunction

  function automatic logic [LsIdxW-1:0] checked_slot(logic [LsIdxW-1:0] l);
    return (l == '0) ? LsIdxW'(NumLslots - 1) : l - LsIdxW'(1);
  endfunction

  function automatic opclass_e aop_class(logic [OpcodeW-1:0] op);
    unique casez (op)
      6'b0?????: return (op[4:3] == 2'b11) ? OpcFma : OpcAlu;
      6'b10????: return OpcShf;
      default:   return OpcMac;
    endcase
  endfunction

endpackage
