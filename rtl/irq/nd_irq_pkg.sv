// Sizes, CSR addresses and STATUS fields of the interrupt controller.
package nd_irq_pkg;
  import nd_pkg::*;

  localparam int unsigned NumIrq = 64;
  localparam int unsigned IrqIdxW = 6;
  localparam int unsigned PrioW = 3;
  localparam int unsigned NumLevels = 8;
  localparam int unsigned GroupSize = 8;
  localparam int unsigned NumGroups = NumIrq / GroupSize;
  localparam int unsigned GroupIdxW = 3;
  localparam int unsigned PrioFieldW = 4;  // IRQPRIO field, top bit reads zero
  localparam int unsigned StLevelLsb = 8;  // STATUS and ESTATUS bits 10:8

  // CSR ADDRESSES
  localparam logic [CsrAddrW-1:0] CsrIrqEn0 = 12'h070;
  localparam logic [CsrAddrW-1:0] CsrIrqEn1 = 12'h071;
  localparam logic [CsrAddrW-1:0] CsrIrqPrio0 = 12'h072;  // eight, 0x072 to 0x079
  localparam logic [CsrAddrW-1:0] CsrIrqPend0 = 12'h07a;
  localparam logic [CsrAddrW-1:0] CsrIrqPend1 = 12'h07b;
  localparam logic [CsrAddrW-1:0] CsrIrqAct0 = 12'h07c;
  localparam logic [CsrAddrW-1:0] CsrIrqAct1 = 12'h07d;

  function automatic logic irq_csr_defined(logic [CsrAddrW-1:0] addr);
    return addr >= CsrIrqEn0 && addr <= CsrIrqAct1;
  endfunction

  function automatic logic irq_csr_read_only(logic [CsrAddrW-1:0] addr);
    return addr >= CsrIrqPend0 && addr <= CsrIrqAct1;
  endfunction

endpackage
