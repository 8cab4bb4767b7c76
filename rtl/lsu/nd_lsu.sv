// One load-store slot of the core, from R to W.
module nd_lsu
  import nd_pkg::*;
  import nd_lsu_pkg::*;
  import nd_mpu_pkg::mpu_cfg_t;
  import nd_mpu_pkg::GranuleLsb;
  import nd_mpu_pkg::GranuleW;
  import nd_mpu_pkg::AccRead;
  import nd_mpu_pkg::AccWrite;
(
    input logic clk_i,
    input logic rst_ni,

    // STAGE CONTROL
    input logic en_e1_i,
    input logic en_e2_i,
    input logic en_e3_i,
    input logic en_e4_i,
    input logic en_c_i,
    input logic v_e1_i,
    input logic v_e2_i,
    input logic v_e3_i,
    input logic v_e4_i,
    input logic v_c_i,
    input logic v_w_i,
    input logic flush_i,

    // R STAGE
    input  logic                             r_valid_i,
    input  lop_t                             r_op_i,
    output logic [PtrPorts-1:0][PtrRegW-1:0] rd_reg_o,
    output logic [PtrPorts-1:0]              rd_used_o,
    input  logic [PtrPorts-1:0][  AddrW-1:0] rd_data_i,
    input  logic [PtrPorts-1:0]              rd_bad_i,
    input  logic [PtrPorts-1:0]              rd_late_i,
    input  logic [PtrPorts-1:0]              rd_late_slot_i,

    // E1 STAGE
    input  logic     [         63:0] e1_wdata_i,
    input  mpu_cfg_t                 mpu_cfg_i,
    input  logic                     supervisor_i,
    input  ptr_upd_t [NumLslots-1:0] upd_e2_all_i,
    input  logic                     both_ext_i,
    input  logic                     flight_hit_i,
    input  logic                     sb_hit_i,
    input  logic                     sb_cover_i,
    input  logic     [         63:0] sb_data_i,
    input  logic                     withdraw_i,
    input  logic                     gnt_i,
    output ptr_upd_t                 upd_e1_o,
    output logic                     ext_e1_o,
    output logic                     query_o,
    output dword_t                   query_dword_o,
    output logic     [          7:0] query_mask_o,
    output logic                     req_o,
    output logic     [    BankW-1:0] req_bank_o,
    output logic     [     RowW-1:0] req_row_o,
    output logic                     stall_o,
    output logic                     wait_o,
    output logic                     lost_o,

    // DTCM READ DATA, ONE CYCLE AFTER A GRANT
    input logic [DtcmBanks-1:0][RawW-1:0] bank_rdata_i,

    // STAGE RECORDS
    output ptr_upd_t [4:0] upd_fwd_o,   // E2, E3, E4, C, W
    output ptr_upd_t       upd_w_o,
    output st_rec_t  [4:0] st_fwd_o,    // E2, E3, E4, C, W
    output logic           fix_req_o,
    output dword_t         fix_dword_o,

    // E4 AND C
    output logic    [     63:0] res_e4_o,
    output logic                rdy_e4_o,
    output logic    [     63:0] res_c_o,
    output exc_t                exc_c_o,
    output st_rec_t             c_store_o,
    output logic                c_ext_o,
    output logic                c_we_o,
    output logic    [AddrW-1:0] c_addr_o,
    output lsize_e              c_size_o,
    output logic    [     63:0] c_wdata_o,
    output logic    [      7:0] c_strb_o,
    input  logic                ext_done_i,
    input  logic    [     63:0] ext_rdata_i,
    input  logic                ext_err_i,

    // W
    output logic                w_ins_o,
    output dword_t              w_ins_dword_o,
    output logic         [63:0] w_ins_data_o,
    output logic         [ 7:0] w_ins_strb_o,
    output trace_store_t        w_store_o,
    output trace_ptr_t          w_ptr_o,

    // WATCHPOINTS
    input  watch_cfg_t [NumWatch-1:0] watch_cfg_i,
    output logic       [NumWatch-1:0] c_watch_o
);

  localparam int unsigned PortP = 0;
  localparam int unsigned PortM = 1;
  localparam int unsigned PortB = 2;
  localparam int unsigned PortL = 3;

  typedef struct packed {
    logic                is_ld;
    logic                is_st;
    logic                is_pget;
    logic                dtcm;
    logic                ext;
    lsize_e              size;
    logic                uns;
    logic [AddrW-1:0]    addr;
    logic [63:0]         wdata;
    logic [7:0]          strb;
    ptr_upd_t            upd;
    exc_t                exc;
    logic [63:0]         result;
    logic [NumWatch-1:0] watch;
  } stage_t;

  // R STAGE DECODE
  logic r_mem;
  logic r_post;

  assign r_mem  = r_valid_i && r_op_i.valid && (r_op_i.opcode == OpLd || r_op_i.opcode == OpSt);
  assign r_post = r_op_i.amode == AmPostImm || r_op_i.amode == AmPostMod;

  // The offset modes put the sign-extended offset in the modifier operand at R, so E1 has
  // no mode mux in front of the adder.
  logic [AddrW-1:0] r_step;

  assign r_step = (r_op_i.amode == AmOffset || r_op_i.amode == AmPostImm) ?
      {{(AddrW - 16) {r_op_i.offset[15]}}, r_op_i.offset} : rd_data_i[PortM];

  always_comb begin
    rd_reg_o[PortP] = (r_op_i.opcode == OpPget) ? ptr_reg(r_op_i.kind, r_op_i.kind_idx) :
        ptr_reg(PkPtr, r_op_i.ptr);
    rd_reg_o[PortM] = ptr_reg(PkMod, r_op_i.mod_idx);
    rd_reg_o[PortB] = ptr_reg(PkBase, r_op_i.ptr);
    rd_reg_o[PortL] = ptr_reg(PkLen, r_op_i.ptr);
    rd_used_o[PortP] = r_mem || (r_valid_i && r_op_i.valid && r_op_i.opcode == OpPget);
    rd_used_o[PortM] = r_mem && (r_op_i.amode == AmPostMod || r_op_i.amode == AmIndex);
    rd_used_o[PortB] = r_mem && r_post && r_op_i.circ;
    rd_used_o[PortL] = r_mem && r_post && r_op_i.circ;
  end

  // E1 REGISTERS
  lop_t                           e1_op_q;
  logic [PtrPorts-1:0][AddrW-1:0] e1_ptr_q;
  logic [PtrPorts-1:0]            e1_bad_q;
  logic [PtrPorts-1:0]            e1_late_q;
  logic [PtrPorts-1:0]            e1_late_slot_q;
  logic                           done_q;  // load data obtained for the bundle in E1
  logic                           retried_q;
  logic                           agu_fail_q;
  logic                           gnt_prev_q;  // granted last cycle and still in E1
  logic                           hold_fwd_q;
  logic [   BankW-1:0]            bank_q;
  logic [    RawW-1:0]            hold_raw_q;
  logic [        63:0]            hold_fwd_data_q;

  always_ff @(posedge clk_i) begin
    if (en_e1_i) begin
      e1_op_q         <= r_op_i;
      e1_ptr_q        <= rd_data_i;
      e1_ptr_q[PortM] <= r_step;
      e1_bad_q        <= rd_bad_i & rd_used_o;
      e1_late_slot_q  <= rd_late_slot_i;
    end else if (e1_late_q != '0) begin
      for (int p = 0; p < PtrPorts; p++) begin
        if (e1_late_q[p]) begin
          e1_ptr_q[p] <= upd_e2_all_i[e1_late_slot_q[p]].data;
        end
      end
    end
  end

  // E1 OPERANDS
  // A pointer written by the bundle that was in E1 while this one was in R is taken from E2 in
  // the first E1 cycle, so the post-increment chain needs no stall.
  logic [PtrPorts-1:0][AddrW-1:0] operand;

  always_comb begin
    for (int p = 0; p < PtrPorts; p++) begin
      operand[p] = e1_late_q[p] ? upd_e2_all_i[e1_late_slot_q[p]].data : e1_ptr_q[p];
    end
  end

  // DUPLICATED ADDRESS GENERATION
  logic                          e1_mem;
  logic                          e1_ld;
  logic                          e1_st;
  logic [AddrW-1:0]              step;
  logic [      1:0][2*AddrW-1:0] agu_result;
  logic                          agu_mismatch;

  assign e1_mem = e1_op_q.valid && (e1_op_q.opcode == OpLd || e1_op_q.opcode == OpSt);
  assign e1_ld  = e1_op_q.valid && e1_op_q.opcode == OpLd;
  assign e1_st  = e1_op_q.valid && e1_op_q.opcode == OpSt;
  assign step   = operand[PortM];

  for (genvar k = 0; k < 2; k++) begin : g_agu
    (* keep, keep_hierarchy *)
    nd_agu u_agu (
        .ptr_i   (operand[PortP]),
        .step_i  (step),
        .base_i  (operand[PortB]),
        .len_i   (operand[PortL]),
        .amode_i (e1_op_q.amode),
        .circ_i  (e1_op_q.circ),
        .result_o(agu_result[k])
    );
  end

  (* keep, keep_hierarchy *)
  nd_agu_check u_agu_check (
      .copy_a_i  (agu_result[0]),
      .copy_b_i  (agu_result[1]),
      .mismatch_o(agu_mismatch)
  );

  // E1 CLASSIFICATION AND EXCEPTIONS
  logic [AddrW-1:0] addr;
  logic [AddrW-1:0] next_ptr;
  logic [      7:0] mask;
  logic             misaligned;
  logic             in_dtcm;
  logic             in_itcm;
  logic             agu_fail;
  exc_t             e1_exc;

  assign addr = agu_result[0][AddrW-1:0];
  assign next_ptr = agu_result[0][2*AddrW-1:AddrW];
  assign mask = size_mask(e1_op_q.size, addr[2:0]);
  assign in_dtcm = addr[AddrW-1:17] == DtcmBase[AddrW-1:17];
  assign in_itcm = addr[AddrW-1:16] == ItcmBase[AddrW-1:16];
  assign agu_fail = e1_mem && (agu_fail_q || (agu_mismatch && retried_q));

  always_comb begin
    unique case (e1_op_q.size)
      SizeB:   misaligned = 1'b0;
      SizeH:   misaligned = addr[0];
      SizeW:   misaligned = addr[1:0] != 2'b00;
      default: misaligned = addr[2:0] != 3'b000;
    endcase
  end

  assign ext_e1_o = v_e1_i && e1_mem && !in_dtcm && !in_itcm && !misaligned;

  always_comb begin
    e1_exc = '0;
    if (e1_bad_q != '0) begin
      e1_exc = '{valid: 1'b1, cause: CauseMcheck, mcause: McPtrEcc, tval: AddrW'(McPtrEcc)};
    end else if (agu_fail) begin
      e1_exc = '{valid: 1'b1, cause: CauseMcheck, mcause: McAgu, tval: AddrW'(McAgu)};
    end else if (e1_mem && misaligned) begin
      e1_exc = '{valid: 1'b1, cause: CauseMisaligned, mcause: McNone, tval: addr};
    end else if (e1_mem && (in_itcm || both_ext_i)) begin
      e1_exc = '{valid: 1'b1, cause: CauseAccess, mcause: McNone, tval: addr};
    end
  end

  // POINTER WRITE OF THIS SYLLABLE
  ptr_upd_t e1_upd;

  always_comb begin
    e1_upd = '0;
    if (e1_mem && (e1_op_q.amode == AmPostImm || e1_op_q.amode == AmPostMod)) begin
      e1_upd = '{valid: 1'b1, kind: PkPtr, idx: e1_op_q.ptr, data: next_ptr};
    end else if (e1_op_q.valid && e1_op_q.opcode == OpPset) begin
      e1_upd = '{
          valid: 1'b1,
          kind: e1_op_q.kind,
          idx: e1_op_q.kind_idx,
          data: e1_wdata_i[AddrW-1:0]
      };
    end else if (e1_op_q.valid && e1_op_q.opcode == OpPseti) begin
      e1_upd = '{valid: 1'b1, kind: e1_op_q.kind, idx: e1_op_q.kind_idx, data: e1_op_q.imm32};
    end
  end

  always_comb begin
    upd_e1_o = e1_upd;
    upd_e1_o.valid = e1_upd.valid && v_e1_i;
  end

  // BANK REQUEST
  logic pend;
  logic req_ok;
  logic take_gnt;
  logic take_fwd;
  logic first_mismatch;
  logic e1_moves;

  // The bank request leaves out the copy compare, so the arbiters and the grants do not wait
  // for it. A read for a syllable that then fails its compare is dropped.
  assign req_ok = v_e1_i && e1_ld && in_dtcm && !misaligned && e1_bad_q == '0 && !done_q;
  assign pend = req_ok && !agu_fail;
  assign query_o = req_ok;
  assign query_dword_o = addr[16:3];
  assign query_mask_o = mask;
  assign req_o = req_ok && !flight_hit_i && !sb_hit_i && !withdraw_i;
  assign req_bank_o = addr[5:3];
  assign req_row_o = addr[16:6];
  assign take_gnt = req_o && gnt_i && !agu_mismatch;
  assign take_fwd = req_ok && !flight_hit_i && sb_hit_i && sb_cover_i && !agu_mismatch;
  assign first_mismatch = v_e1_i && e1_mem && agu_mismatch && !retried_q;
  // E1 moves exactly when it reloads. en_e2 may also load a bubble while E1 is held.
  assign e1_moves = en_e1_i && !flush_i;

  assign wait_o = req_ok && (flight_hit_i || (sb_hit_i && !sb_cover_i));
  assign lost_o = req_o && !gnt_i;
  assign stall_o = first_mismatch || (pend && !take_gnt && !take_fwd);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      e1_late_q  <= '0;
      done_q     <= 1'b0;
      retried_q  <= 1'b0;
      agu_fail_q <= 1'b0;
      gnt_prev_q <= 1'b0;
      hold_fwd_q <= 1'b0;
    end else if (en_e1_i || flush_i) begin
      e1_late_q  <= en_e1_i && !flush_i ? rd_late_i & rd_used_o : '0;
      done_q     <= 1'b0;
      retried_q  <= 1'b0;
      agu_fail_q <= 1'b0;
      gnt_prev_q <= 1'b0;
      hold_fwd_q <= 1'b0;
    end else begin
      e1_late_q  <= '0;
      done_q     <= done_q || take_gnt || take_fwd;
      retried_q  <= retried_q || first_mismatch;
      agu_fail_q <= agu_fail_q || (v_e1_i && agu_fail);
      gnt_prev_q <= take_gnt && !e1_moves;
      hold_fwd_q <= hold_fwd_q || (take_fwd && !e1_moves);
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_gnt) begin
      bank_q <= addr[5:3];
    end
    if (gnt_prev_q) begin
      hold_raw_q <= bank_rdata_i[bank_q];
    end
    if (take_fwd) begin
      hold_fwd_data_q <= sb_data_i;
    end
  end

  // E1 TO E2
  stage_t e1_out;

  always_comb begin
    e1_out = '0;
    e1_out.is_ld = e1_ld;
    e1_out.is_st = e1_st;
    e1_out.is_pget = e1_op_q.valid && e1_op_q.opcode == OpPget;
    e1_out.dtcm = in_dtcm;
    e1_out.ext = !in_dtcm && !in_itcm;
    e1_out.size = e1_op_q.size;
    e1_out.uns = e1_op_q.uns;
    e1_out.addr = addr;
    e1_out.strb = e1_st ? mask : 8'h00;
    e1_out.wdata   = (e1_wdata_i << {addr[2:0], 3'b000}) & {
        {8{mask[7]}}, {8{mask[6]}}, {8{mask[5]}}, {8{mask[4]}},
        {8{mask[3]}}, {8{mask[2]}}, {8{mask[1]}}, {8{mask[0]}}};
    e1_out.upd = e1_upd;
    e1_out.exc = e1_exc;
    e1_out.result = {32'h0, operand[PortP]};
  end

  // E2 STAGE
  stage_t             e2_q;
  logic               e2_arrive_q;  // read data shows on the bank in the first E2 cycle
  logic               e2_fwd_q;
  logic   [BankW-1:0] e2_bank_q;
  logic   [ RawW-1:0] e2_raw_q;
  logic   [     63:0] e2_fwd_data_q;

  always_ff @(posedge clk_i) begin
    if (en_e2_i) begin
      e2_q          <= e1_out;
      e2_fwd_q      <= take_fwd || hold_fwd_q;
      e2_bank_q     <= take_gnt ? addr[5:3] : bank_q;
      e2_raw_q      <= gnt_prev_q ? bank_rdata_i[bank_q] : hold_raw_q;
      e2_fwd_data_q <= take_fwd ? sb_data_i : hold_fwd_data_q;
    end else if (e2_arrive_q) begin
      e2_raw_q <= bank_rdata_i[e2_bank_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      e2_arrive_q <= 1'b0;
    end else begin
      e2_arrive_q <= e1_moves && take_gnt;
    end
  end

  // MPU CHECK OF BOTH ADDRESS COPIES
  // The regions are compared one stage after the adders, off the E1 paths.
  // Each generator copy is checked on its own and either denial is taken.
  // The access fault rides to C, and a denied DTCM load then also skips its
  // SECDED check in E3.
  logic   [GranuleW-1:0] e2_granule_b_q;
  logic   [         1:0] e2_allowed;
  logic                  e2_denied;
  stage_t                e2_out;

  always_ff @(posedge clk_i) begin
    if (en_e2_i) begin
      e2_granule_b_q <= agu_result[1][AddrW-1:GranuleLsb];
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_mpu
    nd_mpu_check u_mpu_check (
        .cfg_i       (mpu_cfg_i),
        .granule_i   (k == 0 ? e2_q.addr[AddrW-1:GranuleLsb] : e2_granule_b_q),
        .supervisor_i(supervisor_i),
        .access_i    (e2_q.is_st ? AccWrite : AccRead),
        .allowed_o   (e2_allowed[k])
    );
  end

  assign e2_denied = (e2_q.is_ld || e2_q.is_st) && !e2_q.exc.valid && e2_allowed != 2'b11;

  // WATCHPOINT MATCH
  // The E1 address is compared from its E2 register. The adder outputs feed the bank
  // requests and the E1 hold, the worst path of the core, and get no extra load.
  logic [NumWatch-1:0] e2_watch;

  always_comb begin
    for (int w = 0; w < NumWatch; w++) begin
      e2_watch[w] = ((e2_q.is_ld && watch_cfg_i[w].load) || (e2_q.is_st && watch_cfg_i[w].store))
          && ((e2_q.addr ^ watch_cfg_i[w].addr) & watch_cfg_i[w].mask) == '0;
    end
  end

  always_comb begin
    e2_out = e2_q;
    e2_out.watch = e2_watch;
    if (e2_denied) begin
      e2_out.exc = '{valid: 1'b1, cause: CauseAccess, mcause: McNone, tval: e2_q.addr};
    end
  end

  // E3 STAGE
  stage_t            e3_q;
  logic              e3_fwd_q;
  logic   [RawW-1:0] e3_raw_q;
  logic   [    63:0] e3_fwd_data_q;

  always_ff @(posedge clk_i) begin
    if (en_e3_i) begin
      e3_q          <= e2_out;
      e3_fwd_q      <= e2_fwd_q;
      e3_raw_q      <= e2_arrive_q ? bank_rdata_i[e2_bank_q] : e2_raw_q;
      e3_fwd_data_q <= e2_fwd_data_q;
    end
  end

  // LOAD CORRECTION AND ALIGNMENT
  logic   [ 1:0][EccDataW-1:0] dec_data;
  logic   [ 1:0]               dec_single;
  logic   [ 1:0]               dec_double;
  logic   [ 1:0]               half_used;
  logic   [ 7:0]               e3_mask;
  logic   [63:0]               load_data;
  logic                        e3_ram;
  stage_t                      e3_out;

  for (genvar h = 0; h < 2; h++) begin : g_dec
    nd_secded_dec #(
        .DataW(EccDataW)
    ) u_dec (
        .data_i  (e3_raw_q[h*RamDataW+:EccDataW]),
        .check_i (e3_raw_q[h*RamDataW+EccDataW+:EccCheckW]),
        .data_o  (dec_data[h]),
        .single_o(dec_single[h]),
        .double_o(dec_double[h])
    );
  end

  assign e3_ram = e3_q.is_ld && e3_q.dtcm && !e3_fwd_q && !e3_q.exc.valid;
  assign e3_mask = size_mask(e3_q.size, e3_q.addr[2:0]);
  assign half_used = {e3_mask[7:4] != 4'h0, e3_mask[3:0] != 4'h0};
  assign load_data = e3_fwd_q ? e3_fwd_data_q : {dec_data[1], dec_data[0]};

  always_comb begin
    e3_out = e3_q;
    if (e3_q.is_ld) begin
      e3_out.result = load_extract(load_data, e3_q.addr[2:0], e3_q.size, e3_q.uns);
    end
    if (e3_ram && (dec_double & half_used) != 2'b00) begin
      e3_out.exc = '{
          valid: 1'b1,
          cause: CauseMcheck,
          mcause: McLoadEcc,
          tval: AddrW'(McLoadEcc)
      };
    end
  end

  assign fix_req_o   = v_e3_i && en_e4_i && e3_ram && dec_single != 2'b00 && dec_double == 2'b00;
  assign fix_dword_o = e3_q.addr[16:3];

  // E4 STAGE
  stage_t e4_q;

  always_ff @(posedge clk_i) begin
    if (en_e4_i) begin
      e4_q <= e3_out;
    end
  end

  assign res_e4_o = e4_q.result;
  assign rdy_e4_o = v_e4_i && !e4_q.exc.valid && ((e4_q.is_ld && e4_q.dtcm) || e4_q.is_pget);

  // C STAGE
  stage_t c_q;

  always_ff @(posedge clk_i) begin
    if (en_c_i) begin
      c_q <= e4_q;
    end else if (ext_done_i) begin
      if (ext_err_i) begin
        c_q.exc <= '{valid: 1'b1, cause: CauseBusError, mcause: McNone, tval: c_q.addr};
      end else if (c_q.is_ld) begin
        c_q.result <= load_extract(ext_rdata_i, c_q.addr[2:0], c_q.size, c_q.uns);
      end
    end
  end

  assign res_c_o = c_q.result;
  assign exc_c_o = c_q.exc;
  assign c_ext_o = v_c_i && (c_q.is_ld || c_q.is_st) && c_q.ext && !c_q.exc.valid;
  assign c_we_o = c_q.is_st;
  assign c_addr_o = c_q.addr;
  assign c_size_o = c_q.size;
  assign c_wdata_o = c_q.wdata;
  assign c_strb_o = c_q.is_st ? c_q.strb : size_mask(c_q.size, c_q.addr[2:0]);
  assign c_watch_o = v_c_i ? c_q.watch : '0;

  // W STAGE
  // W follows C every cycle, and v_w says whether the copy is a committing bundle.
  typedef struct packed {
    logic             is_st;
    logic             dtcm;
    logic [AddrW-1:0] addr;
    logic [63:0]      wdata;
    logic [7:0]       strb;
    ptr_upd_t         upd;
    logic             exc;
  } w_stage_t;

  w_stage_t w_q;

  always_ff @(posedge clk_i) begin
    w_q <= '{
        is_st: c_q.is_st,
        dtcm: c_q.dtcm,
        addr: c_q.addr,
        wdata: c_q.wdata,
        strb: c_q.strb,
        upd: c_q.upd,
        exc: c_q.exc.valid
    };
  end

  assign w_ins_o = v_w_i && w_q.is_st && w_q.dtcm && !w_q.exc;
  assign w_ins_dword_o = w_q.addr[16:3];
  assign w_ins_data_o = w_q.wdata;
  assign w_ins_strb_o = w_q.strb;

  always_comb begin
    upd_w_o = w_q.upd;
    upd_w_o.valid = w_q.upd.valid && v_w_i && !w_q.exc;
  end

  assign w_store_o = '{
          valid: v_w_i && w_q.is_st && !w_q.exc,
          addr: {w_q.addr[AddrW-1:3], 3'b000},
          data: w_q.wdata,
          strb: w_q.strb
      };
  assign w_ptr_o = '{
          valid: upd_w_o.valid,
          idx: w_q.upd.idx,
          kind: w_q.upd.kind,
          data: w_q.upd.data
      };

  // STAGE RECORDS FOR FORWARDING AND OVERLAP
  function automatic ptr_upd_t live_upd(ptr_upd_t upd, logic live);
    ptr_upd_t result;
    result = upd;
    result.valid = upd.valid && live;
    return result;
  endfunction

  function automatic st_rec_t live_store(logic store, dword_t dword, logic [7:0] strb);
    return '{valid: store, dword: dword, strb: strb};
  endfunction

  assign upd_fwd_o[0] = live_upd(e2_q.upd, v_e2_i);
  assign upd_fwd_o[1] = live_upd(e3_q.upd, v_e3_i);
  assign upd_fwd_o[2] = live_upd(e4_q.upd, v_e4_i);
  assign upd_fwd_o[3] = live_upd(c_q.upd, v_c_i);
  assign upd_fwd_o[4] = upd_w_o;

  assign st_fwd_o[0] = live_store(
      v_e2_i && e2_q.is_st && e2_q.dtcm && !e2_q.exc.valid, e2_q.addr[16:3], e2_q.strb
  );
  assign st_fwd_o[1] = live_store(
      v_e3_i && e3_q.is_st && e3_q.dtcm && !e3_q.exc.valid, e3_q.addr[16:3], e3_q.strb
  );
  assign st_fwd_o[2] = live_store(
      v_e4_i && e4_q.is_st && e4_q.dtcm && !e4_q.exc.valid, e4_q.addr[16:3], e4_q.strb
  );
  assign st_fwd_o[3] = live_store(
      v_c_i && c_q.is_st && c_q.dtcm && !c_q.exc.valid, c_q.addr[16:3], c_q.strb
  );
  assign st_fwd_o[4] = live_store(w_ins_o, w_q.addr[16:3], w_q.strb);
  assign c_store_o = st_fwd_o[3];

  // Register fields that only R decodes.
  logic unused_op;
  assign unused_op = ^{e1_op_q.reg_idx, e1_op_q.mod_idx, e1_op_q.wr_reg, e1_op_q.wr_pair,
                       e1_op_q.rd_reg, e1_op_q.rd_pair, e1_op_q.offset, c_q.is_pget};

endmodule
