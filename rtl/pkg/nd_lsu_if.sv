// Load-store slots between the core pipeline and the load-store unit.
interface nd_lsu_if;
  import nd_pkg::*;

  // R STAGE
  logic r_valid;  // bundle in R is live
  lop_t [NumLslots-1:0] r_op;
  logic [NumLslots-1:0][SylW-1:0] r_syl;  // raw syllables, decoded again by the checkers

  // E1 STORE DATA AND POINTER SOURCE, AFTER THE BYPASS
  logic [NumLslots-1:0][63:0] e1_wdata;

  // STAGE REGISTER LOADS AND LIVE BUNDLES
  logic en_e1;
  logic en_e2;
  logic en_e3;
  logic en_e4;
  logic en_c;
  logic v_e1;
  logic v_e2;
  logic v_e3;
  logic v_e4;
  logic v_c;
  logic v_w;  // bundle in W commits
  logic flush;  // trap at C: R to C are discarded

  // C STAGE HANDSHAKE FOR EXTERNAL ACCESSES
  logic c_ext_go;  // bundle at C is clean apart from its access

  // BACK TO THE CORE
  logic stall_e1;
  logic stall_c;
  logic [NumLslots-1:0][63:0] res_e4;  // load data in the E4 register
  logic [NumLslots-1:0] rdy_e4;
  logic [NumLslots-1:0][63:0] res_c;  // load or PGET data at C
  exc_t [NumLslots-1:0] exc_c;
  logic c_ext_pending;  // bundle at C holds an access not yet done
  logic c_ext_issued;  // that access has gone out to the AXI master
  trace_store_t [NumLslots-1:0] w_store;
  trace_ptr_t [NumLslots-1:0] w_ptr;
  logic sb_empty;  // store buffer drained
  logic bank_stall;  // stall_e1 caused by a lost bank
  logic store_ecc_err;  // uncorrectable word under a draining store

  // GENERATOR COMPARE OF THE BUNDLE AT C
  gen_c_t [NumLslots-1:0] c_gen;

  // THIRD GENERATION OF A VOTE
  // Only while the bundle at C is voted and nothing younger is in flight. The
  // generator reads the pointer file through its own ports and answers two
  // cycles after the request.
  logic third_req;
  logic [LsIdxW-1:0] third_access;  // load-store slot whose syllable at C is generated
  logic [LsIdxW-1:0] third_slot;  // slot of the generator that serves
  logic third_chk;  // the checker of that slot serves, not its AGU
  logic third_valid;
  logic [GenValueW-1:0] third_value;

  // WATCHPOINTS
  watch_cfg_t [NumWatch-1:0] watch_cfg;
  logic [NumLslots-1:0][NumWatch-1:0] c_watch;  // matches of the bundle at C, per slot

  // POINTER FILE ACCESS OF THE DEBUG UNIT, ONLY WHILE HALTED
  logic dbg_ptr_req;  // one cycle
  logic dbg_ptr_we;
  logic [$clog2(4*NumPtr)-1:0] dbg_ptr_idx;  // 8 * kind + pointer
  logic [AddrW-1:0] dbg_ptr_wdata;
  logic [AddrW-1:0] dbg_ptr_rdata;  // in the cycle of the request
  logic dbg_ptr_double;

  modport lsu(
      input r_valid,
      input r_op,
      input r_syl,
      input e1_wdata,
      input en_e1,
      input en_e2,
      input en_e3,
      input en_e4,
      input en_c,
      input v_e1,
      input v_e2,
      input v_e3,
      input v_e4,
      input v_c,
      input v_w,
      input flush,
      input c_ext_go,
      output stall_e1,
      output stall_c,
      output res_e4,
      output rdy_e4,
      output res_c,
      output exc_c,
      output c_ext_pending,
      output c_ext_issued,
      output w_store,
      output w_ptr,
      output sb_empty,
      output bank_stall,
      output store_ecc_err,
      output c_gen,
      input third_req,
      input third_access,
      input third_slot,
      input third_chk,
      output third_valid,
      output third_value,
      input watch_cfg,
      output c_watch,
      input dbg_ptr_req,
      input dbg_ptr_we,
      input dbg_ptr_idx,
      input dbg_ptr_wdata,
      output dbg_ptr_rdata,
      output dbg_ptr_double
  );

  modport core(
      output r_valid,
      output r_op,
      output r_syl,
      output e1_wdata,
      output en_e1,
      output en_e2,
      output en_e3,
      output en_e4,
      output en_c,
      output v_e1,
      output v_e2,
      output v_e3,
      output v_e4,
      output v_c,
      output v_w,
      output flush,
      output c_ext_go,
      input stall_e1,
      input stall_c,
      input res_e4,
      input rdy_e4,
      input res_c,
      input exc_c,
      input c_ext_pending,
      input c_ext_issued,
      input w_store,
      input w_ptr,
      input sb_empty,
      input bank_stall,
      input store_ecc_err,
      input c_gen,
      output third_req,
      output third_access,
      output third_slot,
      output third_chk,
      input third_valid,
      input third_value,
      output watch_cfg,
      input c_watch,
      output dbg_ptr_req,
      output dbg_ptr_we,
      output dbg_ptr_idx,
      output dbg_ptr_wdata,
      input dbg_ptr_rdata,
      input dbg_ptr_double
  );

endinterface
