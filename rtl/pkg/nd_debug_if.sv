// Run control, core state access and fault state between the debug unit and the core.
interface nd_debug_if;
  import nd_pkg::*;

  // RUN CONTROL
  logic halt_req;  // halt at the next boundary, held until halted
  logic resume;  // one-cycle command, only while halted
  logic step;  // one-cycle command, only while halted
  logic halted;  // pipeline and store buffer empty, no bundle runs
  logic reset_state;  // halted since reset, fetch_enable_i starts
  halt_reason_e reason;  // of the current halt
  logic [NumBreak-1:0] break_hit;  // matches of the halted bundle
  logic [NumWatch-1:0] watch_hit;
  logic [PcW-1:0] dpc;  // PC of the first bundle to run on resume
  logic dpc_we;  // only while halted
  logic [PcW-1:0] dpc_wdata;

  // BREAKPOINTS AND WATCHPOINTS
  logic [NumBreak-1:0] break_en;
  logic [NumBreak-1:0][PcW-1:0] break_pc;
  watch_cfg_t [NumWatch-1:0] watch;

  // CORE STATE, ONLY WHILE HALTED
  logic state_req;  // held until state_done
  logic state_we;
  dbg_space_e state_space;
  logic [11:0] state_idx;
  logic [31:0] state_wdata;
  logic state_done;  // one cycle, ends the request
  logic [31:0] state_rdata;
  logic state_err;  // undefined target, read-only CSR or double error

  // FAULT STATE, ANY TIME
  logic [FaultSelW-1:0] fault_sel;
  logic [31:0] fault_rdata;  // for fault_sel of the previous cycle

  // GROUND COMMAND
  logic ground_req;  // held until ground_done
  logic ground_set;  // 1 retires the operator, 0 clears it
  logic [GroundOpW-1:0] ground_op;  // 4 * slot + class, or GenFaultLsb + generator
  logic ground_done;  // one cycle, the fault vector has changed

  modport debug(
      output halt_req,
      output resume,
      output step,
      input halted,
      input reset_state,
      input reason,
      input break_hit,
      input watch_hit,
      input dpc,
      output dpc_we,
      output dpc_wdata,
      output break_en,
      output break_pc,
      output watch,
      output state_req,
      output state_we,
      output state_space,
      output state_idx,
      output state_wdata,
      input state_done,
      input state_rdata,
      input state_err,
      output fault_sel,
      input fault_rdata,
      output ground_req,
      output ground_set,
      output ground_op,
      input ground_done
  );

  modport core(
      input halt_req,
      input resume,
      input step,
      output halted,
      output reset_state,
      output reason,
      output break_hit,
      output watch_hit,
      output dpc,
      input dpc_we,
      input dpc_wdata,
      input break_en,
      input break_pc,
      input watch,
      input state_req,
      input state_we,
      input state_space,
      input state_idx,
      input state_wdata,
      output state_done,
      output state_rdata,
      output state_err,
      input fault_sel,
      output fault_rdata,
      input ground_req,
      input ground_set,
      input ground_op,
      output ground_done
  );

endinterface
