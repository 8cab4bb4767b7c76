// Single outstanding external access from the load-store unit to the AXI master.
interface nd_ext_if;
  import nd_pkg::*;

  logic               req;
  logic               we;
  logic   [AddrW-1:0] addr;
  lsize_e             size;
  logic   [     63:0] wdata;  // lane-aligned to addr[2:0]
  logic   [      7:0] strb;
  logic               ack;  // request taken
  logic               rsp_valid;
  logic   [     63:0] rsp_rdata;  // lane-aligned to addr[2:0]
  logic               rsp_err;  // SLVERR or DECERR
  logic               idle;  // nothing outstanding

  modport host(
      output req,
      output we,
      output addr,
      output size,
      output wdata,
      output strb,
      input ack,
      input rsp_valid,
      input rsp_rdata,
      input rsp_err,
      input idle
  );

  modport dev(
      input req,
      input we,
      input addr,
      input size,
      input wdata,
      input strb,
      output ack,
      output rsp_valid,
      output rsp_rdata,
      output rsp_err,
      output idle
  );

endinterface
