// Region registers of the memory protection unit and their CSR port.
module nd_mpu
  import nd_pkg::*;
  import nd_mpu_pkg::*;
#(
    parameter int unsigned CsrW = 32
) (
    input logic clk_i,
    input logic rst_ni,

    // CSR PORT FROM THE COMMIT UNIT
    input  logic                csr_we_i,
    input  logic [CsrAddrW-1:0] csr_addr_i,
    input  logic [    CsrW-1:0] csr_wdata_i,
    output logic [    CsrW-1:0] csr_rdata_o,

    output mpu_cfg_t cfg_o
);

  mpu_cfg_t                  cfg_q;
  logic                      in_range;
  logic     [RegionIdxW-1:0] region;
  logic     [           1:0] field;

  assign in_range = mpu_csr_defined(csr_addr_i);
  assign region   = csr_addr_i[2+:RegionIdxW];
  assign field    = csr_addr_i[1:0];

  // WRITES
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (csr_we_i && csr_addr_i == CsrMpuCtl) begin
      cfg_q.enable <= csr_wdata_i[0];
    end else if (csr_we_i && in_range) begin
      unique case (field)
        MpuRegBase: cfg_q.region[region].base <= csr_wdata_i[AddrW-1:GranuleLsb];
        MpuRegLimit: cfg_q.region[region].limit <= csr_wdata_i[AddrW-1:GranuleLsb];
        MpuRegCfg: begin
          cfg_q.region[region].user   <= csr_wdata_i[CfgUserLsb+:PermW];
          cfg_q.region[region].sup    <= csr_wdata_i[CfgSupLsb+:PermW];
          cfg_q.region[region].enable <= csr_wdata_i[CfgEnableBit];
        end
        default: ;
      endcase
    end
  end

  // READ
  always_comb begin
    csr_rdata_o = '0;
    if (csr_addr_i == CsrMpuCtl) begin
      csr_rdata_o[0] = cfg_q.enable;
    end else if (in_range) begin
      unique case (field)
        MpuRegBase:  csr_rdata_o = CsrW'({cfg_q.region[region].base, {GranuleLsb{1'b0}}});
        MpuRegLimit: csr_rdata_o = CsrW'({cfg_q.region[region].limit, {GranuleLsb{1'b0}}});
        MpuRegCfg: begin
          csr_rdata_o[CfgUserLsb+:PermW] = cfg_q.region[region].user;
          csr_rdata_o[CfgSupLsb+:PermW]  = cfg_q.region[region].sup;
          csr_rdata_o[CfgEnableBit]      = cfg_q.region[region].enable;
        end
        default:     ;
      endcase
    end
  end

  assign cfg_o = cfg_q;

endmodule
