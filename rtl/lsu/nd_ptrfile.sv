// Pointer register file with SECDED, forwarding and a background scrub.
module nd_ptrfile
  import nd_pkg::*;
  import nd_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NumLslots-1:0][NumGenKinds-1:0][PtrPorts-1:0][PtrRegW-1:0] rd_reg_i,
    input logic [NumLslots-1:0][NumGenKinds-1:0][PtrPorts-1:0] rd_used_i,
    input logic [NumLslots-1:0][NumGenKinds-1:0] rd_skip_c_i,  // no forwarding from C
    output logic [NumLslots-1:0][NumGenKinds-1:0][PtrPorts-1:0][AddrW-1:0] rd_data_o,
    output logic [NumLslots-1:0][NumGenKinds-1:0][PtrPorts-1:0] rd_bad_o,  // uncorrectable
    output logic [NumLslots-1:0][NumGenKinds-1:0][PtrPorts-1:0] rd_late_o,  // take E2's write
    output logic [NumLslots-1:0][NumGenKinds-1:0][PtrPorts-1:0][LsIdxW-1:0] rd_late_slot_o,
    input ptr_upd_t [NumLslots-1:0] upd_e1_i,  // target only, value not ready
    input ptr_upd_t [4:0][NumLslots-1:0] upd_fwd_i,  // E2, E3, E4, C, W, live only
    input ptr_upd_t [NumLslots-1:0] upd_w_i,  // committing in this cycle
    output logic fix_o,
    input logic dbg_req_i,  // one cycle, only while the core is halted
    input logic dbg_we_i,
    input logic [PtrRegW-1:0] dbg_idx_i,
    input logic [AddrW-1:0] dbg_wdata_i,
    output logic [AddrW-1:0] dbg_rdata_o,  // corrected
    output logic dbg_double_o
);

  localparam int unsigned WordW = AddrW + EccCheckW;
  localparam int StageC = 3;  // index of C in upd_fwd_i

  logic [NumPtrRegs-1:0][WordW-1:0] regs_q;
  logic [NumPtrRegs-1:0][WordW-1:0] regs_d;
  logic [NumLslots-1:0][EccCheckW-1:0] w_check;

  // WRITE ENCODE
  for (genvar s = 0; s < NumLslots; s++) begin : g_wenc
    nd_secded_enc #(
        .DataW(AddrW)
    ) u_enc (
        .data_i (upd_w_i[s].data),
        .check_o(w_check[s])
    );
  end

  // READ PORTS
  // Every generator has its own ports and forwarding, kept so that synthesis does not share
  // them between the two generators of one access.
  for (genvar s = 0; s < NumLslots; s++) begin : g_slot
    for (genvar g = 0; g < NumGenKinds; g++) begin : g_gen
      for (genvar p = 0; p < PtrPorts; p++) begin : g_port
        logic [  WordW-1:0] raw;
        (* keep *)logic [  AddrW-1:0] corrected;
        logic               single;
        logic               double;
        logic               forwarded;
        (* keep *)logic [  AddrW-1:0] fwd_data;
        logic [PtrRegW-1:0] reg_idx;

        assign reg_idx = rd_reg_i[s][g][p];
        assign raw = regs_q[reg_idx];

        nd_secded_dec #(
            .DataW(AddrW)
        ) u_dec (
            .data_i  (raw[AddrW-1:0]),
            .check_i (raw[WordW-1:AddrW]),
            .data_o  (corrected),
            .single_o(single),
            .double_o(double)
        );

        // Older stages are searched first, so the youngest writer wins.
        always_comb begin
          forwarded = 1'b0;
          fwd_data  = '0;
          for (int stage = 4; stage >= 0; stage--) begin
            for (int k = 0; k < NumLslots; k++) begin
              if (upd_fwd_i[stage][k].valid && !(stage == StageC && rd_skip_c_i[s][g]) && ptr_reg(
                      upd_fwd_i[stage][k].kind, upd_fwd_i[stage][k].idx
                  ) == reg_idx) begin
                forwarded = 1'b1;
                fwd_data  = upd_fwd_i[stage][k].data;
              end
            end
          end
        end

        always_comb begin
          rd_late_o[s][g][p] = 1'b0;
          rd_late_slot_o[s][g][p] = '0;
          for (int k = 0; k < NumLslots; k++) begin
            if (upd_e1_i[k].valid && ptr_reg(upd_e1_i[k].kind, upd_e1_i[k].idx) == reg_idx) begin
              rd_late_o[s][g][p] = 1'b1;
              rd_late_slot_o[s][g][p] = LsIdxW'(k);
            end
          end
        end

        // A single-bit error is corrected here and rewritten by the scrub below.
        logic unused_single;
        assign unused_single = single;

        assign rd_data_o[s][g][p] = forwarded ? fwd_data : corrected;
        assign rd_bad_o[s][g][p] = rd_used_i[s][g][p] && !forwarded && !rd_late_o[s][g][p] &&
            double;
      end
    end
  end

  // SCRUB
  // One register per cycle is checked and rewritten when it holds a single-bit error, unless W
  // writes it in the same cycle.
  logic [PtrRegW-1:0] scrub_idx_q;
  logic [PtrRegW-1:0] scrub_idx;
  logic [AddrW-1:0] scrub_data;
  logic [AddrW-1:0] enc_data;
  logic [EccCheckW-1:0] scrub_check;
  logic scrub_single;
  logic scrub_double;
  logic scrub_hit_w;

  // A debug access takes the scrub decoder and encoder for its cycle. The scrub waits and
  // writes nothing back, so a debug read leaves the word as it was.
  assign scrub_idx = dbg_req_i ? dbg_idx_i : scrub_idx_q;
  assign enc_data  = dbg_req_i ? dbg_wdata_i : scrub_data;

  nd_secded_dec #(
      .DataW(AddrW)
  ) u_scrub_dec (
      .data_i  (regs_q[scrub_idx][AddrW-1:0]),
      .check_i (regs_q[scrub_idx][WordW-1:AddrW]),
      .data_o  (scrub_data),
      .single_o(scrub_single),
      .double_o(scrub_double)
  );

  nd_secded_enc #(
      .DataW(AddrW)
  ) u_scrub_enc (
      .data_i (enc_data),
      .check_o(scrub_check)
  );

  assign dbg_rdata_o  = scrub_data;
  assign dbg_double_o = scrub_double;

  always_comb begin
    scrub_hit_w = 1'b0;
    for (int k = 0; k < NumLslots; k++) begin
      if (upd_w_i[k].valid && ptr_reg(upd_w_i[k].kind, upd_w_i[k].idx) == scrub_idx_q) begin
        scrub_hit_w = 1'b1;
      end
    end
  end

  // NEXT STATE
  always_comb begin
    regs_d = regs_q;
    if (dbg_req_i) begin
      if (dbg_we_i) begin
        regs_d[dbg_idx_i] = {scrub_check, dbg_wdata_i};
      end
    end else if (scrub_single && !scrub_hit_w) begin
      regs_d[scrub_idx_q] = {scrub_check, scrub_data};
    end
    for (int k = 0; k < NumLslots; k++) begin
      if (upd_w_i[k].valid) begin
        regs_d[ptr_reg(upd_w_i[k].kind, upd_w_i[k].idx)] = {w_check[k], upd_w_i[k].data};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      regs_q <= '0;
      scrub_idx_q <= '0;
      fix_o <= 1'b0;
    end else begin
      regs_q <= regs_d;
      scrub_idx_q <= scrub_idx_q + PtrRegW'(!dbg_req_i);
      fix_o <= scrub_single && !scrub_hit_w && !dbg_req_i;
    end
  end

  // An uncorrectable register is left for the reader, which raises the machine check.
  logic unused_scrub_double;
  assign unused_scrub_double = scrub_double;

endmodule
