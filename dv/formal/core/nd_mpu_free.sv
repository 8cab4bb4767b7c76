// MPU region registers for the core proofs, whose CSR read data the solver picks freely.
module nd_mpu
  import nd_pkg::*;
  import nd_mpu_pkg::*;
#(
    parameter int unsigned CsrW = 32
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    csr_we_i,
    input  logic     [CsrAddrW-1:0] csr_addr_i,
    input  logic     [    CsrW-1:0] csr_wdata_i,
    output logic     [    CsrW-1:0] csr_rdata_o,
    output mpu_cfg_t                cfg_o
);

  // Left undriven on purpose: the formal flow turns undriven nets into free inputs.
  logic [CsrW-1:0] free_rdata;

  assign csr_rdata_o = free_rdata;
  assign cfg_o = '0;

  logic unused_ports;
  assign unused_ports = ^{clk_i, rst_ni, csr_we_i, csr_addr_i, csr_wdata_i};

endmodule
