// Pointer-file reads and E1 operand registers of one address generator.
module nd_lsu_gen_ops
  import nd_pkg::*;
  import nd_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                      load_i,          // E1 takes the syllable in R
    input logic                      flush_i,
    input logic                      third_i,         // a third generation takes third_fields_i
    input gen_fields_t               r_fields_i,
    input gen_fields_t               third_fields_i,
    input logic                      pget_i,          // port P reads pget_reg_i instead
    input logic        [PtrRegW-1:0] pget_reg_i,

    // POINTER-FILE PORTS
    output logic [PtrPorts-1:0][PtrRegW-1:0] rd_reg_o,
    output logic [PtrPorts-1:0]              rd_used_o,
    input  logic [PtrPorts-1:0][  AddrW-1:0] rd_data_i,
    input  logic [PtrPorts-1:0]              rd_late_i,
    input  logic [PtrPorts-1:0][ LsIdxW-1:0] rd_late_slot_i,

    // E1 OPERANDS
    input  ptr_upd_t [NumLslots-1:0]            upd_e2_all_i,
    output logic     [ PtrPorts-1:0][AddrW-1:0] operand_o,
    output amode_e                              amode_o,
    output logic                                circ_o
);

  localparam int unsigned PortP = 0;
  localparam int unsigned PortM = 1;
  localparam int unsigned PortB = 2;
  localparam int unsigned PortL = 3;

  // R STAGE
  gen_fields_t             fields;
  logic                    mem;
  logic                    post;
  logic        [AddrW-1:0] step;
  logic                    used;
  logic                    take;

  assign fields = third_i ? third_fields_i : r_fields_i;
  assign mem    = fields.ld || fields.st;
  assign post   = fields.amode == AmPostImm || fields.amode == AmPostMod;

  // A third generation reads without ECC reports, and never takes the late path.
  always_comb begin
    rd_reg_o[PortP]  = (pget_i && !third_i) ? pget_reg_i : ptr_reg(PkPtr, fields.ptr);
    rd_reg_o[PortM]  = ptr_reg(PkMod, fields.mod_idx);
    rd_reg_o[PortB]  = ptr_reg(PkBase, fields.ptr);
    rd_reg_o[PortL]  = ptr_reg(PkLen, fields.ptr);
    rd_used_o[PortP] = !third_i && (mem || pget_i);
    rd_used_o[PortM] = !third_i && mem && (fields.amode == AmPostMod || fields.amode == AmIndex);
    rd_used_o[PortB] = !third_i && mem && post && fields.circ;
    rd_used_o[PortL] = !third_i && mem && post && fields.circ;
  end

  // The offset modes put the sign-extended offset in the modifier operand here, so E1 has no
  // mode mux in front of the adder.
  assign step = (fields.amode == AmOffset || fields.amode == AmPostImm) ?
      {{(AddrW - 16) {fields.offset[15]}}, fields.offset} : rd_data_i[PortM];

  // A slot index of 3 names no slot, so the E2 write is picked by compare.
  function automatic logic [AddrW-1:0] e2_data(logic [LsIdxW-1:0] slot);
    logic [AddrW-1:0] data;
    data = '0;
    for (int k = 0; k < NumLslots; k++) begin
      if (slot == LsIdxW'(k)) begin
        data = upd_e2_all_i[k].data;
      end
    end
    return data;
  endfunction

  // OPERAND REGISTERS
  // Only a syllable that uses the generator loads them. The others leave the last access on the
  // adders, which saves their toggling and keeps the result net quiet for fault injection.
  assign used = mem || pget_i || third_i;
  assign take = (load_i && (mem || pget_i)) || third_i;

  // The E1 load enable settles late, after the bank checks of every slot, so it reaches no data
  // register here. The value in E1 is loaded every cycle and the syllable in R whenever it uses
  // the generator, and a registered copy of the enable picks between them.
  (* keep *)logic   [PtrPorts-1:0][ AddrW-1:0] next_ptr_q;  // kept apart from the other copy
  (* keep *)amode_e                            next_amode_q;
  (* keep *)logic                              next_circ_q;
  (* keep *)logic   [PtrPorts-1:0][ AddrW-1:0] kept_ptr_q;
  (* keep *)amode_e                            kept_amode_q;
  (* keep *)logic                              kept_circ_q;
  logic                              took_q;  // E1 took the syllable in R at the last edge
  logic   [PtrPorts-1:0][ AddrW-1:0] ptr;
  amode_e                            amode;
  logic                              circ;
  logic   [PtrPorts-1:0]             late_q;
  logic   [PtrPorts-1:0][LsIdxW-1:0] late_slot_q;

  always_ff @(posedge clk_i) begin
    if (used) begin
      next_ptr_q        <= rd_data_i;
      next_ptr_q[PortM] <= step;
      next_amode_q      <= fields.amode;
      next_circ_q       <= fields.circ;
      late_slot_q       <= rd_late_slot_i;
    end
  end

  always_ff @(posedge clk_i) begin
    kept_ptr_q   <= operand_o;
    kept_amode_q <= amode;
    kept_circ_q  <= circ;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      took_q <= 1'b0;
      late_q <= '0;
    end else begin
      took_q <= take;
      late_q <= (take && !flush_i && !third_i) ? rd_late_i & rd_used_o : '0;
    end
  end

  assign ptr   = took_q ? next_ptr_q : kept_ptr_q;
  assign amode = took_q ? next_amode_q : kept_amode_q;
  assign circ  = took_q ? next_circ_q : kept_circ_q;

  // LATE FORWARDING
  // A pointer written by the bundle that was in E1 while this one was in R is taken from E2 in
  // the first E1 cycle, so the post-increment chain needs no stall.
  always_comb begin
    for (int p = 0; p < PtrPorts; p++) begin
      operand_o[p] = late_q[p] ? e2_data(late_slot_q[p]) : ptr[p];
    end
  end

  assign amode_o = amode;
  assign circ_o  = circ;

endmodule
