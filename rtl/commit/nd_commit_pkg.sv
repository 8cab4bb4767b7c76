// Types shared by the modules of the commit unit.
package nd_commit_pkg;
  import nd_pkg::*;

  localparam int unsigned NumCheckSlots = NumAslots + NumLslots + 1;  // A slots, L0, L1, B
  localparam int unsigned CsrW = 32;
  localparam int unsigned TvalAccBit = 8;  // schedule TVAL names an accumulator
  localparam int unsigned TvalTrfBit = 9;  // schedule TVAL names a TRF entry
  localparam logic [FlagW-1:0] StickyFlagMask = 8'hf9;

  typedef struct packed {
    logic              live;
    logic [DepthW-1:0] depth;
    logic [FuIdW-1:0]  slot;
    opclass_e          opclass;
    logic              fault;
    logic [FlagW-1:0]  flags;
    logic [AccW-1:0]   value;
  } trf_entry_t;

  // CSR writes to registers held by nd_except
  typedef struct packed {
    logic status;
    logic epc;
    logic cause;
    logic tval;
    logic estatus;
  } exc_csr_we_t;

endpackage
