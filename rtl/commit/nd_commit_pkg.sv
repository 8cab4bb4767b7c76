// Types shared by the modules of the commit unit.
package nd_commit_pkg;
  import nd_pkg::*;

  localparam int unsigned NumCheckSlots = NumAslots + NumLslots + 1;  // A slots, L0 to L2, B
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

  // CSR MAP
  // Decode and the debug CSR port share these, so both reject the same accesses.
  function automatic logic csr_counter_window(logic [CsrAddrW-1:0] addr);
    return addr inside {[CsrBucket0 : CsrBucket0 + 12'd3],
                        [CsrLsBucket0 : CsrLsBucket0 + 12'd2],
                        [CsrFaultCount0 : CsrFaultCount0 + 12'hf],
                        [CsrFlogWord0 : CsrFlogWord0 + 12'd7],
                        [CsrFlogWord8 : CsrFlogWord8 + 12'd2],
                        [CsrGenCount0 : CsrGenCount0 + 12'd5]};
  endfunction

  function automatic logic csr_defined(logic [CsrAddrW-1:0] addr);
    logic outside;
    outside = nd_irq_pkg::irq_csr_defined(addr) || nd_mpu_pkg::mpu_csr_defined(addr);
    unique case (addr)
      CsrStatus, CsrEpc, CsrCause, CsrTvec, CsrTval, CsrEstatus, CsrMcause, CsrFlags, CsrScratch,
      CsrFrm, CsrLs0, CsrLe0, CsrLc0, CsrLs1, CsrLe1, CsrLc1, CsrFaultVec, CsrFaultPerm,
      CsrTrfOpen, CsrVoteCfg, CsrLeakPeriod, CsrFlogStat, CsrFlogSel, CsrCycle, CsrCycleh,
      CsrRetired, CsrStallBank, CsrEccCount, CsrHartId:
      return 1'b1;
      default: return csr_counter_window(addr) || outside;
    endcase
  endfunction

  function automatic logic csr_read_only(logic [CsrAddrW-1:0] addr);
    logic outside;
    outside = nd_irq_pkg::irq_csr_read_only(addr);
    unique case (addr)
      CsrMcause, CsrTrfOpen, CsrStallBank, CsrEccCount, CsrHartId, CsrFaultPerm, CsrCycle,
      CsrCycleh, CsrRetired:
      return 1'b1;
      default: return csr_counter_window(addr) || outside;
    endcase
  endfunction

endpackage
