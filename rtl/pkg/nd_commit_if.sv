// The bundle at C handed to the commit unit, and its decisions back.
interface nd_commit_if;
  import nd_pkg::*;

  // BUNDLE AT C
  logic c_valid;
  logic [PcW-1:0] c_pc;
  logic [PcW-1:0] c_fall_pc;  // pc plus the bundle length
  logic [PcW-1:0] c_next_pc;  // resolved next bundle, loop-back and branch included
  loop_snap_t c_loop_cnt;
  exc_t c_exc;  // found before C, decode and R-stage ECC included
  aop_t [NumAslots-1:0] c_aop;
  logic [NumAslots-1:0][AccW-1:0] c_ares;
  logic [NumAslots-1:0][FlagW-1:0] c_aflags;
  lop_t [NumLslots-1:0] c_lop;
  exc_t [NumLslots-1:0] c_lexc;
  gen_c_t [NumLslots-1:0] c_gen;  // generator compare of each access
  bop_t c_bop;
  logic [Xlen-1:0] c_bsrc;  // B-slot register operand
  logic c_hold;  // load-store unit holds C
  logic c_ext_pending;
  logic c_ext_issued;  // the bundle's external access is on the bus
  logic fetch_enable;
  logic [2:0] ecc_fix;  // corrected words: fetch, load-store, core files
  logic bank_stall;  // E1 held on a DTCM bank in this cycle
  logic async_mcheck;  // uncorrectable word under a committed store

  // DECISIONS
  logic c_commit;  // bundle moves to W and commits
  logic c_trap;  // bundle at C takes a trap, R to C discarded
  logic c_ext_go;
  logic [NumAslots-1:0] c_wb_en;  // slot writes its destination at W
  logic [NumAslots-1:0][AccW-1:0] c_wb_val;
  logic [Xlen-1:0] c_csr_rdata;
  logic redirect;
  logic [PcW-1:0] redirect_pc;
  loop_redirect_t redirect_loop;
  fault_vec_t [NumAslots-1:0] fault_vec;  // errOpc lookup in D
  gen_vec_t [NumLslots-1:0] gen_vec;  // generator marks, errOpc lookup in D
  logic third_req;  // third generation of a vote, see nd_lsu_if
  logic [LsIdxW-1:0] third_access;
  logic [LsIdxW-1:0] third_slot;
  logic third_chk;
  logic third_valid;
  logic [GenValueW-1:0] third_value;
  logic [TrfEntries-1:0][AccW-1:0] trf_value;  // bypass of marked split duplicates
  logic run;  // core may fetch and issue
  logic halted;
  logic machine_check;
  logic supervisor;
  logic [FrmCsrW-1:0] frm;  // dynamic rounding mode for decode
  cause_e trap_cause;
  mcause_e trap_mcause;
  logic [PcW-1:0] trap_epc;
  logic [AddrW-1:0] trap_tval;

  // INTERRUPTS AND CSRS OUTSIDE THE COMMIT UNIT
  logic irq_req;
  logic [5:0] irq_src;
  logic irq_ack;  // the interrupt trap is taken
  logic irq_enable;  // STATUS bit 1
  logic rte_commit;
  logic csr_we;  // a CSRW commits
  logic [CsrAddrW-1:0] csr_addr;
  logic [31:0] csr_wdata;
  logic [31:0] csr_ext_rdata;  // ORed into every CSR read

  // RUN CONTROL
  logic halt_req;  // debug halt at the next boundary
  logic resume;
  logic step;
  logic dpc_we;  // only while halted
  logic [PcW-1:0] dpc_wdata;
  logic sb_empty;
  logic [NumBreak-1:0] c_break;  // breakpoint matches of the bundle at C
  logic [NumLslots-1:0][NumWatch-1:0] c_watch;  // watchpoint matches of the bundle at C
  logic c_halt;  // debug halt taken, R to C discarded
  logic halt_pending;  // a debug halt waits for the vote boundary
  logic reset_state;
  halt_reason_e reason;
  logic [NumBreak-1:0] break_hit;  // of the halted bundle
  logic [NumWatch-1:0] watch_hit;
  logic [PcW-1:0] dpc;

  // CSR ACCESS WHILE HALTED
  logic dbg_csr_req;  // held until dbg_csr_done
  logic dbg_csr_we;
  logic [CsrAddrW-1:0] dbg_csr_addr;
  logic [Xlen-1:0] dbg_csr_wdata;
  logic dbg_csr_done;
  logic [31:0] dbg_csr_rdata;
  logic dbg_csr_err;  // undefined, read-only or not halted

  // FAULT STATE AND GROUND COMMANDS
  logic [FaultSelW-1:0] fault_sel;
  logic [31:0] fault_rdata;  // for fault_sel of the previous cycle
  logic ground_req;  // held until ground_done
  logic ground_set;
  logic [GroundOpW-1:0] ground_op;
  logic ground_done;
  logic c_ground;  // the committing bundle applies a ground command

  modport commit(
      input c_valid,
      input c_pc,
      input c_fall_pc,
      input c_next_pc,
      input c_loop_cnt,
      input c_exc,
      input c_aop,
      input c_ares,
      input c_aflags,
      input c_lop,
      input c_lexc,
      input c_gen,
      input c_bop,
      input c_bsrc,
      input c_hold,
      input c_ext_pending,
      input c_ext_issued,
      input fetch_enable,
      input ecc_fix,
      input bank_stall,
      input async_mcheck,
      output c_commit,
      output c_trap,
      output c_ext_go,
      output c_wb_en,
      output c_wb_val,
      output c_csr_rdata,
      output redirect,
      output redirect_pc,
      output redirect_loop,
      output fault_vec,
      output gen_vec,
      output third_req,
      output third_access,
      output third_slot,
      output third_chk,
      input third_valid,
      input third_value,
      output trf_value,
      output run,
      output halted,
      output machine_check,
      output supervisor,
      output frm,
      output trap_cause,
      output trap_mcause,
      output trap_epc,
      output trap_tval,
      input irq_req,
      input irq_src,
      input csr_ext_rdata,
      output irq_ack,
      output irq_enable,
      output rte_commit,
      output csr_we,
      output csr_addr,
      output csr_wdata,
      input halt_req,
      input resume,
      input step,
      input dpc_we,
      input dpc_wdata,
      input sb_empty,
      input c_break,
      input c_watch,
      output c_halt,
      output halt_pending,
      output reset_state,
      output reason,
      output break_hit,
      output watch_hit,
      output dpc,
      input dbg_csr_req,
      input dbg_csr_we,
      input dbg_csr_addr,
      input dbg_csr_wdata,
      output dbg_csr_done,
      output dbg_csr_rdata,
      output dbg_csr_err,
      input fault_sel,
      output fault_rdata,
      input ground_req,
      input ground_set,
      input ground_op,
      output ground_done,
      output c_ground
  );

  modport core(
      output c_valid,
      output c_pc,
      output c_fall_pc,
      output c_next_pc,
      output c_loop_cnt,
      output c_exc,
      output c_aop,
      output c_ares,
      output c_aflags,
      output c_lop,
      output c_lexc,
      output c_gen,
      output c_bop,
      output c_bsrc,
      output c_hold,
      output c_ext_pending,
      output c_ext_issued,
      output fetch_enable,
      output ecc_fix,
      output bank_stall,
      output async_mcheck,
      input c_commit,
      input c_trap,
      input c_ext_go,
      input c_wb_en,
      input c_wb_val,
      input c_csr_rdata,
      input redirect,
      input redirect_pc,
      input redirect_loop,
      input fault_vec,
      input gen_vec,
      input third_req,
      input third_access,
      input third_slot,
      input third_chk,
      output third_valid,
      output third_value,
      input trf_value,
      input run,
      input halted,
      input machine_check,
      input supervisor,
      input frm,
      input trap_cause,
      input trap_mcause,
      input trap_epc,
      input trap_tval,
      output irq_req,
      output irq_src,
      output csr_ext_rdata,
      input irq_ack,
      input irq_enable,
      input rte_commit,
      input csr_we,
      input csr_addr,
      input csr_wdata,
      output halt_req,
      output resume,
      output step,
      output dpc_we,
      output dpc_wdata,
      output sb_empty,
      output c_break,
      output c_watch,
      input c_halt,
      input halt_pending,
      input reset_state,
      input reason,
      input break_hit,
      input watch_hit,
      input dpc,
      output dbg_csr_req,
      output dbg_csr_we,
      output dbg_csr_addr,
      output dbg_csr_wdata,
      input dbg_csr_done,
      input dbg_csr_rdata,
      input dbg_csr_err,
      output fault_sel,
      input fault_rdata,
      output ground_req,
      output ground_set,
      output ground_op,
      input ground_done,
      input c_ground
  );

endinterface
