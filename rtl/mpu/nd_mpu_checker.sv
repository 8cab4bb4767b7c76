// Invariants of the MPU region registers, bound into nd_mpu.
module nd_mpu_checker
  import nd_pkg::*;
  import nd_mpu_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    csr_we_i,
    input logic     [CsrAddrW-1:0] csr_addr_i,
    input mpu_cfg_t                cfg_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic owned;

  assign owned = mpu_csr_defined(csr_addr_i);

  a_cfg_held :
  assert property (!(csr_we_i && owned) |=> $stable(cfg_i))
  else $error("MPU configuration changed without a write to its CSRs");

  for (genvar r = 0; r < NumRegions; r++) begin : g_region
    a_region_own_write :
    assert property (csr_we_i && owned && (csr_addr_i == CsrMpuCtl
                     || 32'(csr_addr_i[2+:RegionIdxW]) != r) |=> $stable(
        cfg_i.region[r]
    ))
    else $error("write to another MPU CSR changed region %0d", r);
  end

  a_ctl_own_write :
  assert property (csr_we_i && owned && csr_addr_i != CsrMpuCtl |=> $stable(cfg_i.enable))
  else $error("region write changed MPUCTL");

endmodule
