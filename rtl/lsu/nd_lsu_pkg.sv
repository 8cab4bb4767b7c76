// Types and helpers shared by the load-store unit and the DTCM.
package nd_lsu_pkg;
  import nd_pkg::*;

  // DTCM GEOMETRY
  localparam int unsigned BankW = 3;
  localparam int unsigned RowW = RamAddrW;
  localparam int unsigned DwordW = BankW + RowW;  // doubleword index inside the DTCM
  localparam int unsigned RawW = 2 * RamDataW;  // both halves of a bank word with check bits
  localparam int unsigned SbEntries = 4;
  localparam int unsigned SbIdxW = 2;
  localparam int unsigned NumPtrRegs = 4 * NumPtr;  // P, M, B and L
  localparam int unsigned PtrRegW = $clog2(NumPtrRegs);
  localparam int unsigned PtrPorts = 4;  // P or PGET source, M, B, L

  typedef logic [DwordW-1:0] dword_t;

  // DTCM BANK GRANTS
  localparam int unsigned GntDma = 0;
  localparam int unsigned GntSb = 1;
  localparam int unsigned GntLd = 2;  // load slot l at GntLd + l
  localparam int unsigned GntScrub = GntLd + NumLslots;
  localparam int unsigned GntDbg = GntScrub + 1;
  localparam int unsigned NumGnt = GntDbg + 1;

  typedef logic [NumGnt-1:0] bank_gnt_t;

  // pointer-file write carried down the pipeline
  typedef struct packed {
    logic               valid;
    pkind_e             kind;
    logic [PtrIdxW-1:0] idx;
    logic [AddrW-1:0]   data;
  } ptr_upd_t;

  // syllable fields that an address generator reads
  typedef struct packed {
    logic               ld;
    logic               st;
    logic [PtrIdxW-1:0] ptr;
    amode_e             amode;
    logic               circ;
    logic [PtrIdxW-1:0] mod_idx;
    logic [15:0]        offset;
  } gen_fields_t;

  // DTCM store seen by a younger load
  typedef struct packed {
    logic       valid;
    dword_t     dword;
    logic [7:0] strb;
  } st_rec_t;

  function automatic logic [PtrRegW-1:0] ptr_reg(pkind_e kind, logic [PtrIdxW-1:0] idx);
    return {kind, idx};
  endfunction

  function automatic logic [7:0] size_mask(lsize_e size, logic [2:0] offset);
    logic [7:0] mask;
    unique case (size)
      SizeB:   mask = 8'h01;
      SizeH:   mask = 8'h03;
      SizeW:   mask = 8'h0f;
      default: mask = 8'hff;
    endcase
    return mask << offset;
  endfunction

  // byte lanes of a load, sign or zero extended
  function automatic logic [63:0] load_extract(logic [63:0] data, logic [2:0] offset, lsize_e size,
                                               logic uns);
    logic [63:0] shifted;
    logic [63:0] result;
    shifted = data >> {offset, 3'b000};
    unique case (size)
      SizeB:   result = {{56{!uns && shifted[7]}}, shifted[7:0]};
      SizeH:   result = {{48{!uns && shifted[15]}}, shifted[15:0]};
      SizeW:   result = {32'h0, shifted[31:0]};
      default: result = shifted;
    endcase
    if (size != SizeD) begin
      result[63:32] = 32'h0;
    end
    return result;
  endfunction

  // a half is written whole or needs a read-modify-write
  function automatic logic needs_rmw(logic [7:0] strb);
    return (strb[3:0] != 4'h0 && strb[3:0] != 4'hf) || (strb[7:4] != 4'h0 && strb[7:4] != 4'hf);
  endfunction

endpackage
