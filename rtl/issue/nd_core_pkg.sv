// Stage records and decode classes of the core pipeline.
package nd_core_pkg;
  import nd_pkg::*;

  // SLOT CLASSES
  typedef enum logic [1:0] {
    KindArith  = 2'd0,
    KindLs     = 2'd1,
    KindBranch = 2'd2
  } syl_kind_e;

  // PIPELINE STAGES
  // Stage numbers count from R, so a producer in stage S is S bundles ahead
  // of the bundle in D.
  localparam int unsigned StageR = 1;
  localparam int unsigned StageE1 = 2;
  localparam int unsigned StageE2 = 3;
  localparam int unsigned StageE3 = 4;

  // SLOTS WITH AN FMA
  localparam int unsigned NumFmaSlots = 3;  // A0 to A2

  // LATENCIES
  localparam logic [2:0] LatShort = 3'd1;
  localparam logic [2:0] LatMac = 3'd3;
  localparam logic [2:0] LatLong = 3'd4;
  localparam logic [2:0] LatLoad = 3'd3;

  // REPLAY BUFFER
  localparam int unsigned ReplayEntries = 8;
  localparam int unsigned ReplayIdxW = 3;

  typedef struct packed {
    logic [MaxSyl-1:0][SylW-1:0] syl;
    logic [NsylW-1:0]            nsyl;
    logic [PcW-1:0]              pc;
    loop_snap_t                  loop_cnt;
    logic [PcW-1:0]              seq_npc;
    logic [PcW-1:0]              pred_npc;
    logic                        ecc_err;
    logic                        fetch_fault;
  } replay_entry_t;

  // BUNDLE RECORD
  typedef struct packed {
    logic [PcW-1:0]                 pc;
    logic [PcW-1:0]                 fall_pc;
    logic [PcW-1:0]                 seq_npc;
    logic [PcW-1:0]                 pred_npc;
    logic [PcW-1:0]                 next_pc;    // resolved at E1
    loop_snap_t                     loop_cnt;
    exc_t                           exc;
    aop_t [NumAslots-1:0]           aop;
    lop_t [NumLslots-1:0]           lop;
    logic [NumLslots-1:0][SylW-1:0] lsyl;       // raw load-store syllables for the checkers
    bop_t                           bop;
    logic [PcW-1:0]                 b_target;   // pc plus the offset of BR and CALL
    logic                           b_taken;
    logic [Xlen-1:0]                b_src;
    logic [Xlen-1:0]                b_wdata;
    logic [NumAslots-1:0]           fwd_reg;    // the slot drives the register bypass
    logic [NumAslots-1:0]           fwd_acc;    // the slot drives the accumulator bypass
    logic [NumLslots-1:0]           fwd_load;   // the load writes a register other than r0
    logic [NumBreak-1:0]            break_hit;  // PC breakpoints matched in D
  } bundle_t;

  // HELPERS
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [AccIdxW-1:0] acc_idx(logic [RegFieldW-1:0] field);
    return field[AccIdxW-1:0];
  endfunction

  function automatic logic [RegAddrW-1:0] reg_idx(logic [RegFieldW-1:0] field);
    return field[RegAddrW-1:0];
  endfunction

  function automatic logic [RegFieldW-1:0] reg_next(logic [RegFieldW-1:0] field);
    return field | RegFieldW'(1);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
