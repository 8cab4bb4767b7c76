// 64-bit request port into a tightly coupled memory, used by the AXI slave.
interface nd_tcm_if;
  import nd_pkg::*;

  logic             req;
  logic             we;
  logic [AddrW-1:0] addr;  // byte offset inside the TCM, 8-byte aligned
  logic [     63:0] wdata;
  logic [      7:0] strb;
  logic             gnt;  // request accepted in this cycle
  logic             rsp_valid;  // one response per grant, in grant order
  logic [     63:0] rsp_rdata;
  logic             rsp_err;  // uncorrectable word, write suppressed

  modport host(
      output req,
      output we,
      output addr,
      output wdata,
      output strb,
      input gnt,
      input rsp_valid,
      input rsp_rdata,
      input rsp_err
  );

  modport mem(
      input req,
      input we,
      input addr,
      input wdata,
      input strb,
      output gnt,
      output rsp_valid,
      output rsp_rdata,
      output rsp_err
  );

endinterface
