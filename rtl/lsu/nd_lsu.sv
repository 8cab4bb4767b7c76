// One load-store slot of the core, from R to W.
module nd_lsu
  import nd_pkg::*;
  import nd_lsu_pkg::*;
  import nd_mpu_pkg::mpu_cfg_t;
  import nd_mpu_pkg::GranuleLsb;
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
    input  logic [PtrPorts-1:0][ LsIdxW-1:0] rd_late_slot_i,

    // CHECKER AT R, FOR THE ACCESS OF checked_slot
    input  logic [    SylW-1:0]              chk_syl_i,
    output logic [PtrPorts-1:0][PtrRegW-1:0] chk_rd_reg_o,
    output logic [PtrPorts-1:0]              chk_rd_used_o,
    input  logic [PtrPorts-1:0][  AddrW-1:0] chk_rd_data_i,
    input  logic [PtrPorts-1:0]              chk_rd_bad_i,
    input  logic [PtrPorts-1:0]              chk_rd_late_i,
    input  logic [PtrPorts-1:0][ LsIdxW-1:0] chk_rd_late_slot_i,

    // GENERATORS
    output logic        [GenValueW-1:0] agu_result_o,
    output logic        [GenValueW-1:0] chk_result_o,    // access of checked_slot
    output logic                        chk_bad_o,
    input  logic        [GenValueW-1:0] chk_result_i,    // this access, from chk_slot
    input  logic                        chk_bad_i,
    input  logic                        third_agu_i,
    input  logic                        third_chk_i,
    input  gen_fields_t                 third_fields_i,
    output gen_fields_t                 c_fields_o,
    output gen_c_t                      c_gen_o,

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
    gen_fields_t         fields;   // for a third generation at C
    gen_c_t              gen;
  } stage_t;

  // R STAGE DECODE
  gen_fields_t r_fields;
  gen_fields_t chk_fields;
  logic        r_pget;

  assign r_fields = '{
          ld: r_valid_i && r_op_i.valid && r_op_i.opcode == OpLd,
          st: r_valid_i && r_op_i.valid && r_op_i.opcode == OpSt,
          ptr: r_op_i.ptr,
          amode: r_op_i.amode,
          circ: r_op_i.circ,
          mod_idx: r_op_i.mod_idx,
          offset: r_op_i.offset
      };
  assign r_pget = r_valid_i && r_op_i.valid && r_op_i.opcode == OpPget;

  (* keep_hierarchy *)
  nd_lsu_gen_decode u_chk_decode (
      .syl_i   (chk_syl_i),
      .valid_i (r_valid_i),
      .fields_o(chk_fields)
  );

  // GENERATOR OPERANDS
  logic   [PtrPorts-1:0][AddrW-1:0] agu_operand;
  logic   [PtrPorts-1:0][AddrW-1:0] chk_operand;
  amode_e                           agu_amode;
  amode_e                           chk_amode;
  logic                             agu_circ;
  logic                             chk_circ;

  (* keep_hierarchy *)
  nd_lsu_gen_ops u_agu_ops (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (en_e1_i),
      .flush_i       (flush_i),
      .third_i       (third_agu_i),
      .r_fields_i    (r_fields),
      .third_fields_i(third_fields_i),
      .pget_i        (r_pget),
      .pget_reg_i    (ptr_reg(r_op_i.kind, r_op_i.kind_idx)),
      .rd_reg_o      (rd_reg_o),
      .rd_used_o     (rd_used_o),
      .rd_data_i     (rd_data_i),
      .rd_late_i     (rd_late_i),
      .rd_late_slot_i(rd_late_slot_i),
      .upd_e2_all_i  (upd_e2_all_i),
      .operand_o     (agu_operand),
      .amode_o       (agu_amode),
      .circ_o        (agu_circ)
  );

  (* keep_hierarchy *)
  nd_lsu_gen_ops u_chk_ops (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_i        (en_e1_i),
      .flush_i       (flush_i),
      .third_i       (third_chk_i),
      .r_fields_i    (chk_fields),
      .third_fields_i(third_fields_i),
      .pget_i        (1'b0),
      .pget_reg_i    ('0),
      .rd_reg_o      (chk_rd_reg_o),
      .rd_used_o     (chk_rd_used_o),
      .rd_data_i     (chk_rd_data_i),
      .rd_late_i     (chk_rd_late_i),
      .rd_late_slot_i(chk_rd_late_slot_i),
      .upd_e2_all_i  (upd_e2_all_i),
      .operand_o     (chk_operand),
      .amode_o       (chk_amode),
      .circ_o        (chk_circ)
  );

  // E1 REGISTERS
  lop_t                e1_op_q;
  logic [PtrPorts-1:0] e1_bad_q;
  logic                chk_bad_q;
  logic                done_q;  // load data obtained for the bundle in E1
  logic                gnt_prev_q;  // granted last cycle and still in E1
  logic                hold_fwd_q;
  logic [   BankW-1:0] bank_q;
  logic [    RawW-1:0] hold_raw_q;
  logic [        63:0] hold_fwd_data_q;

  always_ff @(posedge clk_i) begin
    if (en_e1_i) begin
      e1_op_q   <= r_op_i;
      e1_bad_q  <= rd_bad_i & rd_used_o;
      chk_bad_q <= (chk_rd_bad_i & chk_rd_used_o) != '0;
    end
  end

  // ADDRESS GENERATORS
  logic                 e1_mem;
  logic                 e1_ld;
  logic                 e1_st;
  logic [GenValueW-1:0] agu_result;
  logic [GenValueW-1:0] chk_result;

  assign e1_mem = e1_op_q.valid && (e1_op_q.opcode == OpLd || e1_op_q.opcode == OpSt);
  assign e1_ld  = e1_op_q.valid && e1_op_q.opcode == OpLd;
  assign e1_st  = e1_op_q.valid && e1_op_q.opcode == OpSt;

  (* keep, keep_hierarchy *)
  nd_agu u_agu (
      .ptr_i   (agu_operand[PortP]),
      .step_i  (agu_operand[PortM]),
      .base_i  (agu_operand[PortB]),
      .len_i   (agu_operand[PortL]),
      .amode_i (agu_amode),
      .circ_i  (agu_circ),
      .result_o(agu_result)
  );

  (* keep, keep_hierarchy *)
  nd_agu u_chk (
      .ptr_i   (chk_operand[PortP]),
      .step_i  (chk_operand[PortM]),
      .base_i  (chk_operand[PortB]),
      .len_i   (chk_operand[PortL]),
      .amode_i (chk_amode),
      .circ_i  (chk_circ),
      .result_o(chk_result)
  );

  assign agu_result_o = agu_result;
  assign chk_result_o = chk_result;
  assign chk_bad_o    = chk_bad_q;

  // ACCESS SELECT
  // The mark is a register, so the select adds one mux level to the bank request path and the
  // compare stays off it.
  logic [GenValueW-1:0] gen_value;

  assign gen_value = e1_op_q.agu_err ? chk_result_i : agu_result;

  // GENERATOR COMPARE
  // The first differing E1 cycle is kept for C, so a held syllable reports the values that
  // may have reached a bank.
  logic                   gen_diff;
  logic                   gen_diff_q;
  logic   [GenValueW-1:0] kept_agu_q;
  logic   [GenValueW-1:0] kept_chk_q;
  gen_c_t                 e1_gen;

  assign gen_diff = e1_mem && agu_result != chk_result_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gen_diff_q <= 1'b0;
    end else if (en_e1_i || flush_i) begin
      gen_diff_q <= 1'b0;
    end else if (v_e1_i && gen_diff) begin
      gen_diff_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!gen_diff_q) begin
      kept_agu_q <= agu_result;
      kept_chk_q <= chk_result_i;
    end
  end

  assign e1_gen = '{
          valid: e1_mem,
          diff: e1_mem && (gen_diff_q || gen_diff),
          agu_err: e1_op_q.agu_err,
          chk_err: e1_op_q.chk_err,
          agu_value: gen_diff_q ? kept_agu_q : agu_result,
          chk_value: gen_diff_q ? kept_chk_q : chk_result_i
      };

  // E1 CLASSIFICATION AND EXCEPTIONS
  logic [AddrW-1:0] addr;
  logic [AddrW-1:0] next_ptr;
  logic [      7:0] mask;
  logic             misaligned;
  logic             in_dtcm;
  logic             in_itcm;
  logic             ptr_bad;
  exc_t             e1_exc;

  assign addr = gen_value[AddrW-1:0];
  assign next_ptr = gen_value[2*AddrW-1:AddrW];
  assign mask = size_mask(e1_op_q.size, addr[2:0]);
  assign in_dtcm = addr[AddrW-1:17] == DtcmBase[AddrW-1:17];
  assign in_itcm = addr[AddrW-1:16] == ItcmBase[AddrW-1:16];
  // Either generator's reads can find the uncorrectable register.
  assign ptr_bad = e1_bad_q != '0 || chk_bad_i;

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
    if (ptr_bad) begin
      e1_exc = '{valid: 1'b1, cause: CauseMcheck, mcause: McPtrEcc, tval: AddrW'(McPtrEcc)};
    end else if (e1_mem && misaligned) begin
      e1_exc = '{valid: 1'b1, cause: CauseMisaligned, mcause: McNone, tval: addr};
    end else if (e1_mem && (in_itcm || (both_ext_i && !in_dtcm))) begin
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
  logic req_ok;
  logic take_gnt;
  logic take_fwd;
  logic e1_moves;

  // A mismatch does not block a grant or a forward. It is acted on at C, where the kept values
  // include the address that was used.
  assign req_ok = v_e1_i && e1_ld && in_dtcm && !misaligned && !ptr_bad && !done_q;
  assign query_o = req_ok;
  assign query_dword_o = addr[16:3];
  assign query_mask_o = mask;
  assign req_o = req_ok && !flight_hit_i && !sb_hit_i && !withdraw_i;
  assign req_bank_o = addr[5:3];
  assign req_row_o = addr[16:6];
  assign take_gnt = req_o && gnt_i;
  assign take_fwd = req_ok && !flight_hit_i && sb_hit_i && sb_cover_i;
  // E1 moves exactly when it reloads. en_e2 may also load a bubble while E1 is held.
  assign e1_moves = en_e1_i && !flush_i;

  assign wait_o = req_ok && (flight_hit_i || (sb_hit_i && !sb_cover_i));
  assign lost_o = req_o && !gnt_i;
  assign stall_o = req_ok && !take_gnt && !take_fwd;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q     <= 1'b0;
      gnt_prev_q <= 1'b0;
      hold_fwd_q <= 1'b0;
    end else if (en_e1_i || flush_i) begin
      done_q     <= 1'b0;
      gnt_prev_q <= 1'b0;
      hold_fwd_q <= 1'b0;
    end else begin
      done_q     <= done_q || take_gnt || take_fwd;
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
    e1_out.result = {32'h0, agu_operand[PortP]};
    e1_out.fields = '{
        ld: e1_ld,
        st: e1_st,
        ptr: e1_op_q.ptr,
        amode: e1_op_q.amode,
        circ: e1_op_q.circ,
        mod_idx: e1_op_q.mod_idx,
        offset: e1_op_q.offset
    };
    e1_out.gen = e1_gen;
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

  // MPU CHECK
  // The regions are compared one stage after the adders, off the E1 paths. The access fault
  // rides to C, and a denied DTCM load then also skips its SECDED check in E3.
  logic   e2_allowed;
  logic   e2_denied;
  stage_t e2_out;

  nd_mpu_check u_mpu_check (
      .cfg_i       (mpu_cfg_i),
      .granule_i   (e2_q.addr[AddrW-1:GranuleLsb]),
      .supervisor_i(supervisor_i),
      .access_i    (e2_q.is_st ? AccWrite : AccRead),
      .allowed_o   (e2_allowed)
  );

  assign e2_denied = (e2_q.is_ld || e2_q.is_st) && !e2_q.exc.valid && !e2_allowed;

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
  assign c_fields_o = c_q.fields;

  always_comb begin
    c_gen_o = c_q.gen;
    c_gen_o.valid = v_c_i && c_q.gen.valid;
    c_gen_o.diff = v_c_i && c_q.gen.diff;
  end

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
  assign unused_op = ^{e1_op_q.reg_idx, e1_op_q.wr_reg, e1_op_q.wr_pair, e1_op_q.rd_reg,
                       e1_op_q.rd_pair, c_q.is_pget};

endmodule
