// Load-store unit of the core with its pointer file, store buffer and DTCM.
module nd_mem
  import nd_pkg::*;
  import nd_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_rst_ni,
    nd_lsu_if.lsu lsu,
    nd_tcm_if.mem dma,
    nd_tcm_if.mem dbg_tcm,
    nd_ext_if.host ext,
    input nd_mpu_pkg::mpu_cfg_t mpu_cfg_i,
    input logic supervisor_i,
    output logic ecc_fix_o,
    output logic sb_empty_o
);

  // SLOT SIGNALS
  logic     [NumLslots-1:0][ PtrPorts-1:0][PtrRegW-1:0] rd_reg;
  logic     [NumLslots-1:0][ PtrPorts-1:0]              rd_used;
  logic     [NumLslots-1:0][ PtrPorts-1:0][  AddrW-1:0] rd_data;
  logic     [NumLslots-1:0][ PtrPorts-1:0]              rd_bad;
  logic     [NumLslots-1:0][ PtrPorts-1:0]              rd_late;
  logic     [NumLslots-1:0][ PtrPorts-1:0][ LsIdxW-1:0] rd_late_slot;
  ptr_upd_t [NumLslots-1:0]                             upd_e1;
  ptr_upd_t [NumLslots-1:0][          4:0]              upd_fwd;
  ptr_upd_t [          4:0][NumLslots-1:0]              upd_by_stage;
  ptr_upd_t [NumLslots-1:0]                             upd_e2;
  ptr_upd_t [NumLslots-1:0]                             upd_w;
  st_rec_t  [NumLslots-1:0][          4:0]              st_fwd;
  st_rec_t  [NumLslots-1:0]                             c_store;
  logic     [NumLslots-1:0]                             ext_e1;
  logic     [NumLslots-1:0]                             query;
  dword_t   [NumLslots-1:0]                             query_dword;
  logic     [NumLslots-1:0][          7:0]              query_mask;
  logic     [NumLslots-1:0]                             flight_hit;
  logic     [NumLslots-1:0]                             sb_hit;
  logic     [NumLslots-1:0]                             sb_cover;
  logic     [NumLslots-1:0][         63:0]              sb_data;
  logic     [NumLslots-1:0]                             ld_req;
  logic     [NumLslots-1:0][    BankW-1:0]              ld_bank;
  logic     [NumLslots-1:0][     RowW-1:0]              ld_row;
  logic     [NumLslots-1:0]                             ld_gnt;
  logic     [NumLslots-1:0]                             slot_stall;
  logic     [NumLslots-1:0]                             slot_wait;
  logic     [NumLslots-1:0]                             slot_lost;
  logic     [NumLslots-1:0]                             fix_req;
  dword_t   [NumLslots-1:0]                             fix_dword;
  logic     [NumLslots-1:0]                             c_ext;
  logic     [NumLslots-1:0]                             c_we;
  logic     [NumLslots-1:0][    AddrW-1:0]              c_addr;
  lsize_e   [NumLslots-1:0]                             c_size;
  logic     [NumLslots-1:0][         63:0]              c_wdata;
  logic     [NumLslots-1:0][          7:0]              c_strb;
  logic     [NumLslots-1:0]                             ext_done;
  logic     [NumLslots-1:0]                             w_ins;
  dword_t   [NumLslots-1:0]                             w_ins_dword;
  logic     [NumLslots-1:0][         63:0]              w_ins_data;
  logic     [NumLslots-1:0][          7:0]              w_ins_strb;
  logic                                                 both_ext;
  logic                                                 withdraw;
  logic                                                 stall_c;

  logic     [DtcmBanks-1:0][     RawW-1:0]              bank_rdata;
  logic     [DtcmBanks-1:0][   NumGnt-1:0]              bank_gnt;
  logic     [DtcmBanks-1:0]                             bank_locked;

  // CROSS-SLOT CHECKS AT E1
  // Every external access of a bundle with more than one takes the access exception.
  assign both_ext = !$onehot0(ext_e1);
  assign withdraw = stall_c || slot_wait != '0;

  // A load is held while an older DTCM store to the same bytes is still between E2 and W.
  always_comb begin
    for (int s = 0; s < NumLslots; s++) begin
      flight_hit[s] = 1'b0;
      for (int k = 0; k < NumLslots; k++) begin
        for (int stage = 0; stage < 5; stage++) begin
          if (st_fwd[k][stage].valid && st_fwd[k][stage].dword == query_dword[s] &&
              (st_fwd[k][stage].strb & query_mask[s]) != 8'h00) begin
            flight_hit[s] = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int stage = 0; stage < 5; stage++) begin
      for (int k = 0; k < NumLslots; k++) begin
        upd_by_stage[stage][k] = upd_fwd[k][stage];
      end
    end
    for (int k = 0; k < NumLslots; k++) begin
      upd_e2[k] = upd_fwd[k][0];
    end
  end

  // POINTER FILE
  // Ports of both generators of every slot, the AGU's first.
  logic [NumLslots-1:0][NumGenKinds-1:0][PtrPorts-1:0][PtrRegW-1:0] port_reg;
  logic [NumLslots-1:0][NumGenKinds-1:0][PtrPorts-1:0]              port_used;
  logic [NumLslots-1:0][NumGenKinds-1:0]                            port_skip_c;
  logic [NumLslots-1:0][NumGenKinds-1:0][PtrPorts-1:0][  AddrW-1:0] port_data;
  logic [NumLslots-1:0][NumGenKinds-1:0][PtrPorts-1:0]              port_bad;
  logic [NumLslots-1:0][NumGenKinds-1:0][PtrPorts-1:0]              port_late;
  logic [NumLslots-1:0][NumGenKinds-1:0][PtrPorts-1:0][ LsIdxW-1:0] port_late_slot;
  logic [NumLslots-1:0][   PtrPorts-1:0][ PtrRegW-1:0]              chk_rd_reg;
  logic [NumLslots-1:0][   PtrPorts-1:0]                            chk_rd_used;
  logic                                                             ptr_fix;

  always_comb begin
    for (int k = 0; k < NumLslots; k++) begin
      port_reg[k][GenAgu] = rd_reg[k];
      port_reg[k][GenChk] = chk_rd_reg[k];
      port_used[k][GenAgu] = rd_used[k];
      port_used[k][GenChk] = chk_rd_used[k];
      rd_data[k] = port_data[k][GenAgu];
      rd_bad[k] = port_bad[k][GenAgu];
      rd_late[k] = port_late[k][GenAgu];
      rd_late_slot[k] = port_late_slot[k][GenAgu];
    end
  end

  nd_ptrfile u_ptrfile (
      .clk_i         (clk_i),
      .rst_ni        (core_rst_ni),
      .rd_reg_i      (port_reg),
      .rd_used_i     (port_used),
      .rd_skip_c_i   (port_skip_c),
      .rd_data_o     (port_data),
      .rd_bad_o      (port_bad),
      .rd_late_o     (port_late),
      .rd_late_slot_o(port_late_slot),
      .upd_e1_i      (upd_e1),
      .upd_fwd_i     (upd_by_stage),
      .upd_w_i       (upd_w),
      .fix_o         (ptr_fix),
      .dbg_req_i     (lsu.dbg_ptr_req),
      .dbg_we_i      (lsu.dbg_ptr_we),
      .dbg_idx_i     (lsu.dbg_ptr_idx),
      .dbg_wdata_i   (lsu.dbg_ptr_wdata),
      .dbg_rdata_o   (lsu.dbg_ptr_rdata),
      .dbg_double_o  (lsu.dbg_ptr_double)
  );

  // GENERATORS AND THIRD GENERATION
  // The checker of slot s generates the access of checked_slot(s). A third generation loads
  // the named generator's operand registers in the request cycle, generates in the next one
  // and answers from a register in the cycle after.
  logic        [NumLslots-1:0][GenValueW-1:0] agu_result;
  logic        [NumLslots-1:0][GenValueW-1:0] chk_result;
  logic        [NumLslots-1:0]                chk_bad;
  gen_fields_t [NumLslots-1:0]                c_fields;
  gen_fields_t                                third_fields;
  logic        [NumLslots-1:0]                third_agu;
  logic        [NumLslots-1:0]                third_chk;
  logic                                       third_gen_q;
  logic                                       third_valid_q;
  logic        [   LsIdxW-1:0]                third_slot_q;
  logic                                       third_kind_q;
  logic        [GenValueW-1:0]                third_value_q;
  logic        [GenValueW-1:0]                third_result;

  always_comb begin
    third_fields = '0;
    third_result = '0;
    for (int k = 0; k < NumLslots; k++) begin
      third_agu[k]   = lsu.third_req && lsu.third_slot == LsIdxW'(k) && !lsu.third_chk;
      third_chk[k]   = lsu.third_req && lsu.third_slot == LsIdxW'(k) && lsu.third_chk;
      port_skip_c[k] = {third_chk[k], third_agu[k]};
      if (lsu.third_access == LsIdxW'(k)) begin
        third_fields = c_fields[k];
      end
      if (third_slot_q == LsIdxW'(k)) begin
        third_result = third_kind_q ? chk_result[k] : agu_result[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!core_rst_ni) begin
      third_gen_q   <= 1'b0;
      third_valid_q <= 1'b0;
      third_slot_q  <= '0;
      third_kind_q  <= 1'b0;
    end else begin
      third_gen_q   <= lsu.third_req;
      third_valid_q <= third_gen_q;
      if (lsu.third_req) begin
        third_slot_q <= lsu.third_slot;
        third_kind_q <= lsu.third_chk;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (third_gen_q) begin
      third_value_q <= third_result;
    end
  end

  assign lsu.third_valid = third_valid_q;
  assign lsu.third_value = third_value_q;

  // LOAD-STORE SLOTS
  for (genvar s = 0; s < NumLslots; s++) begin : g_lslot
    localparam logic [LsIdxW-1:0] Checked = checked_slot(LsIdxW'(s));
    localparam logic [LsIdxW-1:0] Checker = chk_slot(LsIdxW'(s));

    nd_lsu u_lsu (
        .clk_i             (clk_i),
        .rst_ni            (core_rst_ni),
        .en_e1_i           (lsu.en_e1),
        .en_e2_i           (lsu.en_e2),
        .en_e3_i           (lsu.en_e3),
        .en_e4_i           (lsu.en_e4),
        .en_c_i            (lsu.en_c),
        .v_e1_i            (lsu.v_e1),
        .v_e2_i            (lsu.v_e2),
        .v_e3_i            (lsu.v_e3),
        .v_e4_i            (lsu.v_e4),
        .v_c_i             (lsu.v_c),
        .v_w_i             (lsu.v_w),
        .flush_i           (lsu.flush),
        .r_valid_i         (lsu.r_valid),
        .r_op_i            (lsu.r_op[s]),
        .chk_syl_i         (lsu.r_syl[Checked]),
        .rd_reg_o          (rd_reg[s]),
        .rd_used_o         (rd_used[s]),
        .rd_data_i         (rd_data[s]),
        .rd_bad_i          (rd_bad[s]),
        .rd_late_i         (rd_late[s]),
        .rd_late_slot_i    (rd_late_slot[s]),
        .chk_rd_reg_o      (chk_rd_reg[s]),
        .chk_rd_used_o     (chk_rd_used[s]),
        .chk_rd_data_i     (port_data[s][GenChk]),
        .chk_rd_bad_i      (port_bad[s][GenChk]),
        .chk_rd_late_i     (port_late[s][GenChk]),
        .chk_rd_late_slot_i(port_late_slot[s][GenChk]),
        .agu_result_o      (agu_result[s]),
        .chk_result_o      (chk_result[s]),
        .chk_bad_o         (chk_bad[s]),
        .chk_result_i      (chk_result[Checker]),
        .chk_bad_i         (chk_bad[Checker]),
        .third_agu_i       (third_agu[s]),
        .third_chk_i       (third_chk[s]),
        .third_fields_i    (third_fields),
        .c_fields_o        (c_fields[s]),
        .c_gen_o           (lsu.c_gen[s]),
        .e1_wdata_i        (lsu.e1_wdata[s]),
        .mpu_cfg_i         (mpu_cfg_i),
        .supervisor_i      (supervisor_i),
        .upd_e2_all_i      (upd_e2),
        .both_ext_i        (both_ext),
        .flight_hit_i      (flight_hit[s]),
        .sb_hit_i          (sb_hit[s]),
        .sb_cover_i        (sb_cover[s]),
        .sb_data_i         (sb_data[s]),
        .withdraw_i        (withdraw),
        .gnt_i             (ld_gnt[s]),
        .upd_e1_o          (upd_e1[s]),
        .ext_e1_o          (ext_e1[s]),
        .query_o           (query[s]),
        .query_dword_o     (query_dword[s]),
        .query_mask_o      (query_mask[s]),
        .req_o             (ld_req[s]),
        .req_bank_o        (ld_bank[s]),
        .req_row_o         (ld_row[s]),
        .stall_o           (slot_stall[s]),
        .wait_o            (slot_wait[s]),
        .lost_o            (slot_lost[s]),
        .bank_rdata_i      (bank_rdata),
        .upd_fwd_o         (upd_fwd[s]),
        .upd_w_o           (upd_w[s]),
        .st_fwd_o          (st_fwd[s]),
        .fix_req_o         (fix_req[s]),
        .fix_dword_o       (fix_dword[s]),
        .res_e4_o          (lsu.res_e4[s]),
        .rdy_e4_o          (lsu.rdy_e4[s]),
        .res_c_o           (lsu.res_c[s]),
        .exc_c_o           (lsu.exc_c[s]),
        .c_store_o         (c_store[s]),
        .c_ext_o           (c_ext[s]),
        .c_we_o            (c_we[s]),
        .c_addr_o          (c_addr[s]),
        .c_size_o          (c_size[s]),
        .c_wdata_o         (c_wdata[s]),
        .c_strb_o          (c_strb[s]),
        .ext_done_i        (ext_done[s]),
        .ext_rdata_i       (ext.rsp_rdata),
        .ext_err_i         (ext.rsp_err),
        .w_ins_o           (w_ins[s]),
        .w_ins_dword_o     (w_ins_dword[s]),
        .w_ins_data_o      (w_ins_data[s]),
        .w_ins_strb_o      (w_ins_strb[s]),
        .w_store_o         (lsu.w_store[s]),
        .w_ptr_o           (lsu.w_ptr[s]),
        .watch_cfg_i       (lsu.watch_cfg),
        .c_watch_o         (lsu.c_watch[s])
    );
  end

  assign lsu.stall_e1   = slot_stall != '0;
  assign lsu.bank_stall = slot_lost != '0;

  // STORE BUFFER
  logic             sb_room_stall;
  logic             sb_req;
  logic             sb_urgent;
  logic [BankW-1:0] sb_bank;
  logic [ RowW-1:0] sb_row;
  logic [     63:0] sb_wdata;
  logic [      7:0] sb_strb;
  logic             sb_rmw;
  logic             sb_gnt;
  logic             sb_rmw_done;
  logic             sb_rmw_err;
  logic             sb_empty;
  logic [ SbIdxW:0] sb_count;
  logic             sb_dma_hit;
  logic [      1:0] need_c;
  logic             load_wait_sb;
  logic             dma_wait_sb;
  logic             sb_dbg_hit;
  logic             dbg_wait_sb;
  logic             ext_wait_sb;

  always_comb begin
    need_c = '0;
    for (int k = 0; k < NumLslots; k++) begin
      need_c = need_c + 2'(c_store[k].valid);
    end
  end

  assign load_wait_sb = (sb_hit & ~sb_cover) != '0;

  nd_stbuf u_stbuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ins_i          (w_ins),
      .ins_dword_i    (w_ins_dword),
      .ins_data_i     (w_ins_data),
      .ins_strb_i     (w_ins_strb),
      .query_i        (query),
      .query_dword_i  (query_dword),
      .query_mask_i   (query_mask),
      .hit_o          (sb_hit),
      .cover_o        (sb_cover),
      .data_o         (sb_data),
      .dma_dword_i    (dma.addr[16:3]),
      .dma_hit_o      (sb_dma_hit),
      .dbg_dword_i    (dbg_tcm.addr[16:3]),
      .dbg_hit_o      (sb_dbg_hit),
      .need_c_i       (need_c),
      .room_stall_o   (sb_room_stall),
      .load_wait_i    (load_wait_sb),
      .dma_wait_i     (dma_wait_sb),
      .dbg_wait_i     (dbg_wait_sb),
      .ext_wait_i     (ext_wait_sb),
      .req_o          (sb_req),
      .urgent_o       (sb_urgent),
      .bank_o         (sb_bank),
      .row_o          (sb_row),
      .wdata_o        (sb_wdata),
      .strb_o         (sb_strb),
      .rmw_o          (sb_rmw),
      .gnt_i          (sb_gnt),
      .rmw_done_i     (sb_rmw_done),
      .rmw_err_i      (sb_rmw_err),
      .empty_o        (sb_empty),
      .count_o        (sb_count),
      .store_ecc_err_o(lsu.store_ecc_err)
  );

  assign lsu.sb_empty = sb_empty;
  assign sb_empty_o   = sb_empty;

  // DMA AND DEBUG ORDER AGAINST BUFFERED STORES
  // Both ports also wait on a store committing at W, so the committed store lands first.
  function automatic logic entering_at_w(logic [NumLslots-1:0] ins,
                                         dword_t [NumLslots-1:0] ins_dword, dword_t dword);
    for (int k = 0; k < NumLslots; k++) begin
      if (ins[k] && ins_dword[k] == dword) return 1'b1;
    end
    return 1'b0;
  endfunction

  logic dma_block;
  logic dbg_block;

  assign dma_block   = sb_dma_hit || entering_at_w(w_ins, w_ins_dword, dma.addr[16:3]);
  assign dma_wait_sb = dma.req && sb_dma_hit;
  assign dbg_block   = sb_dbg_hit || entering_at_w(w_ins, w_ins_dword, dbg_tcm.addr[16:3]);
  assign dbg_wait_sb = dbg_tcm.req && sb_dbg_hit;

  // DTCM
  logic [4:0] fix_count;

  nd_dtcm u_dtcm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ld_req_i       (ld_req),
      .ld_bank_i      (ld_bank),
      .ld_row_i       (ld_row),
      .ld_gnt_o       (ld_gnt),
      .fix_i          (fix_req),
      .fix_dword_i    (fix_dword),
      .sb_req_i       (sb_req),
      .sb_urgent_i    (sb_urgent),
      .sb_bank_i      (sb_bank),
      .sb_row_i       (sb_row),
      .sb_wdata_i     (sb_wdata),
      .sb_strb_i      (sb_strb),
      .sb_rmw_i       (sb_rmw),
      .sb_gnt_o       (sb_gnt),
      .sb_rmw_done_o  (sb_rmw_done),
      .sb_rmw_err_o   (sb_rmw_err),
      .dma_req_i      (dma.req),
      .dma_we_i       (dma.we),
      .dma_dword_i    (dma.addr[16:3]),
      .dma_wdata_i    (dma.wdata),
      .dma_strb_i     (dma.strb),
      .dma_block_i    (dma_block),
      .dma_gnt_o      (dma.gnt),
      .dma_rsp_valid_o(dma.rsp_valid),
      .dma_rsp_rdata_o(dma.rsp_rdata),
      .dma_rsp_err_o  (dma.rsp_err),
      .dbg_req_i      (dbg_tcm.req),
      .dbg_we_i       (dbg_tcm.we),
      .dbg_dword_i    (dbg_tcm.addr[16:3]),
      .dbg_wdata_i    (dbg_tcm.wdata),
      .dbg_strb_i     (dbg_tcm.strb),
      .dbg_block_i    (dbg_block),
      .dbg_gnt_o      (dbg_tcm.gnt),
      .dbg_rsp_valid_o(dbg_tcm.rsp_valid),
      .dbg_rsp_rdata_o(dbg_tcm.rsp_rdata),
      .dbg_rsp_err_o  (dbg_tcm.rsp_err),
      .bank_rdata_o   (bank_rdata),
      .bank_gnt_o     (bank_gnt),
      .bank_locked_o  (bank_locked),
      .fix_count_o    (fix_count)
  );

  // EXTERNAL ACCESS AT C
  typedef enum logic [2:0] {
    ExtIdle,
    ExtReq,
    ExtWait,
    ExtDone
  } ext_state_e;

  ext_state_e              ext_state_q;
  logic       [LsIdxW-1:0] ext_slot_q;
  logic                    ext_dropped_q;  // the bundle was flushed with its access outstanding
  logic                    ext_any;
  logic       [LsIdxW-1:0] ext_slot;
  logic                    w_stores;
  logic                    ext_go;
  logic                    ext_pending;

  assign ext_any = c_ext != '0;

  // lowest slot with an access and its fields
  logic               ext_we;
  logic   [AddrW-1:0] ext_addr;
  lsize_e             ext_size;
  logic   [     63:0] ext_wdata;
  logic   [      7:0] ext_strb;

  always_comb begin
    ext_slot  = '0;
    ext_we    = c_we[0];
    ext_addr  = c_addr[0];
    ext_size  = c_size[0];
    ext_wdata = c_wdata[0];
    ext_strb  = c_strb[0];
    for (int k = NumLslots - 1; k >= 0; k--) begin
      if (c_ext[k]) begin
        ext_slot  = LsIdxW'(k);
        ext_we    = c_we[k];
        ext_addr  = c_addr[k];
        ext_size  = c_size[k];
        ext_wdata = c_wdata[k];
        ext_strb  = c_strb[k];
      end
    end
  end

  assign w_stores = w_ins != '0;
  // A drain that fails in this cycle turns into a machine check on the waiting
  // bundle one cycle later, so the access must not leave before that.
  assign ext_go = ext_state_q == ExtIdle && ext_any && lsu.c_ext_go && !lsu.flush &&
      sb_empty && !w_stores && !lsu.store_ecc_err;
  assign ext_wait_sb = ext_state_q == ExtIdle && ext_any && lsu.c_ext_go && !(sb_empty && !w_stores);
  assign ext_pending = ext_any && ext_state_q != ExtDone;

  always_ff @(posedge clk_i) begin
    if (!core_rst_ni) begin
      ext_state_q <= ExtIdle;
      ext_slot_q <= '0;
      ext_dropped_q <= 1'b0;
    end else begin
      unique case (ext_state_q)
        ExtIdle: begin
          if (ext_go) begin
            ext_state_q <= ExtReq;
            ext_slot_q <= ext_slot;
            ext_dropped_q <= 1'b0;
          end
        end
        ExtReq: begin
          if (ext.ack) begin
            ext_state_q <= ExtWait;
          end
          if (lsu.flush) begin
            ext_dropped_q <= 1'b1;
          end
        end
        ExtWait: begin
          if (ext.rsp_valid) begin
            ext_state_q <= (ext_dropped_q || lsu.flush) ? ExtIdle : ExtDone;
          end else if (lsu.flush) begin
            ext_dropped_q <= 1'b1;
          end
        end
        default: begin
          if (lsu.en_c || lsu.flush || !lsu.v_c) begin
            ext_state_q <= ExtIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (ext_go) begin
      ext.we <= ext_we;
      ext.addr <= ext_addr;
      ext.size <= ext_size;
      ext.wdata <= ext_wdata;
      ext.strb <= ext_strb;
    end
  end

  assign ext.req = core_rst_ni && ext_state_q == ExtReq;

  always_comb begin
    for (int k = 0; k < NumLslots; k++) begin
      ext_done[k] = ext_slot_q == LsIdxW'(k) && ext_state_q == ExtWait && ext.rsp_valid &&
          !ext_dropped_q && !lsu.flush;
    end
  end

  assign lsu.c_ext_pending = ext_pending;
  assign lsu.c_ext_issued = ext_go;
  assign stall_c = ext_pending || (need_c != 2'd0 && sb_room_stall);
  assign lsu.stall_c = stall_c;

  // CORRECTION COUNT
  // Several banks can correct in one cycle, so corrections queue and leave one per cycle.
  logic [5:0] fix_pending_q;

  always_ff @(posedge clk_i) begin
    if (!core_rst_ni) begin
      fix_pending_q <= '0;
    end else begin
      fix_pending_q <= fix_pending_q + 6'(fix_count) + 6'(ptr_fix) - 6'(fix_pending_q != '0);
    end
  end

  assign ecc_fix_o = fix_pending_q != '0;

  // The bound checker reads the grants and the buffer level, and the DMA port only uses the
  // doubleword offset inside the DTCM.
  logic unused_observe;
  assign unused_observe = ^{ext.idle, bank_gnt, bank_locked, sb_count, dma.addr[AddrW-1:17],
                            dma.addr[2:0]};

  logic unused_dbg_addr;
  assign unused_dbg_addr = ^{dbg_tcm.addr[AddrW-1:17], dbg_tcm.addr[2:0]};

endmodule
