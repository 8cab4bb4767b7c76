// Region layout, permissions and CSR addresses of the memory protection unit.
package nd_mpu_pkg;
  import nd_pkg::*;

  localparam int unsigned NumRegions = 8;
  localparam int unsigned RegionIdxW = 3;
  localparam int unsigned GranuleLsb = 5;  // 32-byte granules
  localparam int unsigned GranuleW = AddrW - GranuleLsb;

  // permission bits, one triple per mode, indexed by the access
  localparam int unsigned PermW = 3;

  typedef enum logic [1:0] {
    AccRead  = 2'd0,
    AccWrite = 2'd1,
    AccExec  = 2'd2
  } access_e;

  typedef struct packed {
    logic                enable;
    logic [PermW-1:0]    sup;
    logic [PermW-1:0]    user;
    logic [GranuleW-1:0] base;
    logic [GranuleW-1:0] limit;
  } mpu_region_t;

  typedef struct packed {
    logic                         enable;  // MPUCTL bit 0, checks are off while low
    mpu_region_t [NumRegions-1:0] region;
  } mpu_cfg_t;

  // MPUCFG FIELDS
  localparam int unsigned CfgUserLsb = 0;
  localparam int unsigned CfgSupLsb = 4;
  localparam int unsigned CfgEnableBit = 7;

  // CSR ADDRESSES
  // Region n has MPUBASEn at 0x080+4n, MPULIMITn at 0x081+4n and MPUCFGn at
  // 0x082+4n. MPUCTL sits at 0x083, and 0x083+4n above it is undefined.
  localparam logic [CsrAddrW-1:0] CsrMpuFirst = 12'h080;
  localparam logic [CsrAddrW-1:0] CsrMpuLast = 12'h09f;
  localparam logic [CsrAddrW-1:0] CsrMpuCtl = 12'h083;
  localparam logic [1:0] MpuRegBase = 2'd0;
  localparam logic [1:0] MpuRegLimit = 2'd1;
  localparam logic [1:0] MpuRegCfg = 2'd2;

  function automatic logic mpu_csr_defined(logic [CsrAddrW-1:0] addr);
    return addr >= CsrMpuFirst && addr <= CsrMpuLast && (addr[1:0] != 2'd3 || addr == CsrMpuCtl);
  endfunction

endpackage
