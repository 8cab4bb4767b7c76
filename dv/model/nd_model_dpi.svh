// RESET AND MEMORY
import "DPI-C" function void nd_model_reset();
import "DPI-C" function void nd_model_mem_write(
  input int unsigned addr,
  input longint data,
  input int unsigned strb
);
import "DPI-C" function longint nd_model_mem_read(input int unsigned addr);
import "DPI-C" function void nd_model_ext_error(
  input int unsigned base,
  input int unsigned limit,
  input int resp
);
import "DPI-C" function void nd_model_ecc_error(
  input int unsigned addr,
  input int nbits
);
import "DPI-C" function void nd_model_reg_ecc_error(
  input int idx,
  input int nbits
);
import "DPI-C" function int nd_model_get_reg_ecc(input int idx);
import "DPI-C" function void nd_model_ptr_ecc_error(
  input int idx,
  input int nbits
);
import "DPI-C" function int nd_model_get_ptr_ecc(input int idx);

// EXECUTION
import "DPI-C" function int nd_model_step();
import "DPI-C" function int nd_model_halted();
import "DPI-C" function int nd_model_machine_check();
import "DPI-C" function int unsigned nd_model_next_pc();

// LAST STEP RECORD
import "DPI-C" function int unsigned nd_model_pc();

import "DPI-C" function int nd_model_reg_wr_count();
import "DPI-C" function int nd_model_reg_wr_port(input int i);
import "DPI-C" function int nd_model_reg_wr_addr(input int i);
import "DPI-C" function int unsigned nd_model_reg_wr_data(input int i);

import "DPI-C" function int nd_model_acc_wr_count();
import "DPI-C" function int nd_model_acc_wr_port(input int i);
import "DPI-C" function int nd_model_acc_wr_addr(input int i);
import "DPI-C" function longint nd_model_acc_wr_data(input int i);

import "DPI-C" function int nd_model_store_count();
import "DPI-C" function int nd_model_store_port(input int i);
import "DPI-C" function int unsigned nd_model_store_addr(input int i);
import "DPI-C" function longint nd_model_store_data(input int i);
import "DPI-C" function int unsigned nd_model_store_strb(input int i);

import "DPI-C" function int nd_model_ptr_wr_count();
import "DPI-C" function int nd_model_ptr_wr_port(input int i);
import "DPI-C" function int nd_model_ptr_wr_kind(input int i);
import "DPI-C" function int nd_model_ptr_wr_idx(input int i);
import "DPI-C" function int unsigned nd_model_ptr_wr_data(input int i);

import "DPI-C" function int nd_model_trap_cause();
import "DPI-C" function int nd_model_trap_mcause();
import "DPI-C" function int unsigned nd_model_trap_epc();
import "DPI-C" function int unsigned nd_model_trap_tval();

import "DPI-C" function int nd_model_volatile_reg();
import "DPI-C" function void nd_model_set_reg(
  input int idx,
  input int unsigned value
);
import "DPI-C" function int unsigned nd_model_volatile_mask();

// INTERRUPTS
import "DPI-C" function int nd_model_irq_pick(input longint lines);
import "DPI-C" function void nd_model_irq_take(
  input int source,
  input int skip
);

// FAULT INJECTION
import "DPI-C" function void nd_model_corrupt(
  input int unsigned pc,
  input int slot
);
import "DPI-C" function void nd_model_corrupt_operator(
  input int slot,
  input int opclass,
  input int enable
);
import "DPI-C" function void nd_model_corrupt_clear();
import "DPI-C" function void nd_model_mcheck_at(
  input int unsigned pc,
  input int mcause
);
import "DPI-C" function void nd_model_corrupt_unit(
  input int slot,
  input int unit,
  input int enable
);
import "DPI-C" function void nd_model_stuck_value(
  input int slot,
  input int unit,
  input longint value
);
import "DPI-C" function void nd_model_stuck_bits(
  input int slot,
  input int unit,
  input longint mask,
  input longint value
);
import "DPI-C" function void nd_model_stuck_fma_flags(
  input int slot,
  input int mask,
  input int value
);
import "DPI-C" function void nd_model_gen_stuck_bits(
  input int gen,
  input longint mask,
  input longint value
);
import "DPI-C" function void nd_model_gen_flip(
  input int unsigned pc,
  input int gen,
  input longint mask
);
import "DPI-C" function void nd_model_gen_clear();

// VOTING
import "DPI-C" function void nd_model_set_cycle(input longint cycle);
import "DPI-C" function int nd_model_vote_records();
import "DPI-C" function int nd_model_vote_warnings();
import "DPI-C" function int nd_model_vote_before_halt();
import "DPI-C" function longint nd_model_vote_warning_cycle();

// DEBUG UNIT
import "DPI-C" function void nd_model_fetch_enable(input int level);
import "DPI-C" function void nd_model_dbg_running_write();
import "DPI-C" function int nd_model_dbg_write(
  input int unsigned addr,
  input int unsigned data
);
import "DPI-C" function int nd_model_dbg_read(
  input  int unsigned addr,
  output int unsigned value,
  output int unsigned mask
);
import "DPI-C" function int nd_model_dbg_halt(input int unsigned pc);
import "DPI-C" function int nd_model_dbg_expected();
import "DPI-C" function int nd_model_dbg_reason();
import "DPI-C" function int nd_model_dbg_ground();
import "DPI-C" function int nd_model_dbg_ground_waiting();

// ARCHITECTURAL STATE
import "DPI-C" function int unsigned nd_model_get_reg(input int idx);
import "DPI-C" function longint nd_model_get_acc(input int idx);
import "DPI-C" function int unsigned nd_model_get_csr(input int addr);
import "DPI-C" function int unsigned nd_model_get_ptr(
  input int kind,
  input int idx
);
import "DPI-C" function int nd_model_get_unchecked(input int idx);
