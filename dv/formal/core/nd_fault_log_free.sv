// Fault log for the core proofs, whose CSR and readout data the solver picks freely.
module nd_fault_log
  import nd_pkg::*;
  import nd_vote_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         we_i,
    input  flog_record_t                 record_i,
    input  logic                         count_i,
    input  logic         [    FuIdW-1:0] count_slot_i,
    input  opclass_e                     count_class_i,
    input  logic                         count_gen_i,
    input  logic         [  GenIdxW-1:0] count_gen_idx_i,
    input  logic                         write_i,
    input  logic         [ CsrAddrW-1:0] addr_i,
    input  logic         [ FlogIdxW-1:0] select_i,
    output logic                         hit_o,
    output logic         [         31:0] rdata_o,
    input  logic         [FaultSelW-1:0] peek_sel_i,
    output logic         [         31:0] peek_rdata_o,
    output logic                         event_o
);

  // Left undriven on purpose: the formal flow turns undriven nets into free inputs.
  logic [31:0] free_rdata;
  logic        free_event;

  // The hit still follows the CSR map, so other CSRs read their own data.
  assign hit_o = addr_i == CsrFlogStat || addr_i == CsrFlogSel
      || (32'(addr_i) >= 32'(CsrFlogWord0) && 32'(addr_i) < 32'(CsrFlogWord0) + FlogWords)
      || (32'(addr_i) >= 32'(CsrFlogWord8) && 32'(addr_i) < 32'(CsrFlogWord8) + FlogPtrWords)
      || (32'(addr_i) >= 32'(CsrFaultCount0) && 32'(addr_i) < 32'(CsrFaultCount0) + 16)
      || (32'(addr_i) >= 32'(CsrGenCount0) && 32'(addr_i) < 32'(CsrGenCount0) + NumGens);
  assign rdata_o = free_rdata;
  assign peek_rdata_o = '0;
  assign event_o = free_event;

  logic unused_ports;
  assign unused_ports = ^{clk_i, rst_ni, we_i, record_i, count_i, count_slot_i, count_class_i, count_gen_i, count_gen_idx_i, write_i,
                          select_i, peek_sel_i};

endmodule
