// Permission lookup of one address granule against the eight regions.
module nd_mpu_check
  import nd_pkg::*;
  import nd_mpu_pkg::*;
(
    input  mpu_cfg_t                cfg_i,
    input  logic     [GranuleW-1:0] granule_i,
    input  logic                    supervisor_i,
    input  access_e                 access_i,
    output logic                    allowed_o
);

  logic [NumRegions-1:0] hit;
  logic [NumRegions-1:0] grant;

  always_comb begin
    for (int unsigned r = 0; r < NumRegions; r++) begin
      logic [PermW-1:0] perm;
      perm = supervisor_i ? cfg_i.region[r].sup : cfg_i.region[r].user;
      hit[r] = cfg_i.region[r].enable && granule_i >= cfg_i.region[r].base
          && granule_i <= cfg_i.region[r].limit;
      unique case (access_i)
        AccRead:  grant[r] = perm[0];
        AccWrite: grant[r] = perm[1];
        default:  grant[r] = perm[2];
      endcase
    end
  end

  // The lowest region that covers the granule decides. Outside every region
  // supervisor mode may do anything and user mode nothing.
  always_comb begin
    allowed_o = supervisor_i;
    for (int r = NumRegions - 1; r >= 0; r--) begin
      if (hit[r]) allowed_o = grant[r];
    end
    if (!cfg_i.enable) allowed_o = 1'b1;
  end

endmodule
