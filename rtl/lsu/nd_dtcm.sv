// DTCM banks with their arbiters, host ports and scrubber.
module nd_dtcm
  import nd_pkg::*;
  import nd_lsu_pkg::*;
#(
    parameter int unsigned DmaAge = 8,  // lost cycles before the DMA goes first
    parameter int unsigned DbgAge = 8   // lost cycles before the debug unit goes first
) (
    input logic clk_i,
    input logic rst_ni,

    // LOADS
    input  logic   [NumLslots-1:0]            ld_req_i,
    input  logic   [NumLslots-1:0][BankW-1:0] ld_bank_i,
    input  logic   [NumLslots-1:0][ RowW-1:0] ld_row_i,
    output logic   [NumLslots-1:0]            ld_gnt_o,
    input  logic   [NumLslots-1:0]            fix_i,
    input  dword_t [NumLslots-1:0]            fix_dword_i,

    // STORE BUFFER
    input  logic             sb_req_i,
    input  logic             sb_urgent_i,
    input  logic [BankW-1:0] sb_bank_i,
    input  logic [ RowW-1:0] sb_row_i,
    input  logic [     63:0] sb_wdata_i,
    input  logic [      7:0] sb_strb_i,
    input  logic             sb_rmw_i,
    output logic             sb_gnt_o,
    output logic             sb_rmw_done_o,
    output logic             sb_rmw_err_o,

    // DMA
    input  logic          dma_req_i,
    input  logic          dma_we_i,
    input  dword_t        dma_dword_i,
    input  logic   [63:0] dma_wdata_i,
    input  logic   [ 7:0] dma_strb_i,
    input  logic          dma_block_i,      // waits on a buffered store
    output logic          dma_gnt_o,
    output logic          dma_rsp_valid_o,  // quiet during reset
    output logic   [63:0] dma_rsp_rdata_o,
    output logic          dma_rsp_err_o,

    // DEBUG
    input  logic          dbg_req_i,
    input  logic          dbg_we_i,
    input  dword_t        dbg_dword_i,
    input  logic   [63:0] dbg_wdata_i,
    input  logic   [ 7:0] dbg_strb_i,
    input  logic          dbg_block_i,      // waits on a buffered store
    output logic          dbg_gnt_o,
    output logic          dbg_rsp_valid_o,  // quiet during reset
    output logic   [63:0] dbg_rsp_rdata_o,
    output logic          dbg_rsp_err_o,

    // READ DATA AND STATUS
    output logic      [DtcmBanks-1:0][RawW-1:0] bank_rdata_o,
    output bank_gnt_t [DtcmBanks-1:0]           bank_gnt_o,
    output logic      [DtcmBanks-1:0]           bank_locked_o,
    output logic      [          4:0]           fix_count_o
);

  // SCRUBBER
  logic               sc_req;
  logic               sc_rmw;
  logic   [BankW-1:0] sc_bank;
  logic   [ RowW-1:0] sc_row;
  logic               sc_gnt;
  logic               fix_any;
  dword_t             fix_dword;
  logic               dma_fix;
  dword_t             dma_fix_dword;
  logic               dbg_fix;
  dword_t             dbg_fix_dword;

  // The scrubber keeps one reported address, so a second report in the same cycle is dropped
  // and left to the walk.
  always_comb begin
    fix_any   = dma_fix || dbg_fix;
    fix_dword = dma_fix ? dma_fix_dword : dbg_fix_dword;
    for (int s = NumLslots - 1; s >= 0; s--) begin
      if (fix_i[s] && !dma_fix && !dbg_fix) begin
        fix_any   = 1'b1;
        fix_dword = fix_dword_i[s];
      end
    end
  end

  nd_scrub u_scrub (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fix_i       (fix_any),
      .fix_dword_i (fix_dword),
      .req_o       (sc_req),
      .rmw_o       (sc_rmw),
      .bank_o      (sc_bank),
      .row_o       (sc_row),
      .gnt_i       (sc_gnt),
      .bank_rdata_i(bank_rdata_o)
  );

  // DMA AGE
  logic [      3:0] dma_lost_q;
  logic             dma_aged;
  logic             dma_ready;
  logic [BankW-1:0] dma_bank;
  logic [ RowW-1:0] dma_row;
  logic             dma_rmw;

  assign dma_aged  = dma_lost_q >= 4'(DmaAge);
  assign dma_ready = rst_ni && dma_req_i && !dma_block_i;
  assign dma_bank  = dma_dword_i[BankW-1:0];
  assign dma_row   = dma_dword_i[DwordW-1:BankW];
  assign dma_rmw   = dma_we_i && needs_rmw(dma_strb_i);

  // DEBUG AGE
  logic [      3:0] dbg_lost_q;
  logic             dbg_aged;
  logic             dbg_ready;
  logic [BankW-1:0] dbg_bank;
  logic [ RowW-1:0] dbg_row;
  logic             dbg_rmw;

  assign dbg_aged  = dbg_lost_q >= 4'(DbgAge);
  assign dbg_ready = rst_ni && dbg_req_i && !dbg_block_i;
  assign dbg_bank  = dbg_dword_i[BankW-1:0];
  assign dbg_row   = dbg_dword_i[DwordW-1:BankW];
  assign dbg_rmw   = dbg_we_i && needs_rmw(dbg_strb_i);

  // BANK ARBITRATION
  function automatic int unsigned slot_after(int unsigned slot, int unsigned distance);
    return slot + distance >= NumLslots ? slot + distance - NumLslots : slot + distance;
  endfunction

  logic [DtcmBanks-1:0]                rmw_done;
  logic [DtcmBanks-1:0]                rmw_err;
  logic [DtcmBanks-1:0][          1:0] rmw_fixed;

  // Rows are compared pairwise and not against a selected row, so the compare runs beside the
  // priority pick.
  logic [NumLslots-1:0][NumLslots-1:0] same_row;

  always_comb begin
    for (int i = 0; i < NumLslots; i++) begin
      for (int j = 0; j < NumLslots; j++) begin
        same_row[i][j] = ld_row_i[i] == ld_row_i[j];
      end
    end
  end

  for (genvar b = 0; b < DtcmBanks; b++) begin : g_bank
    logic      [NumLslots-1:0] ld;
    logic      [NumLslots-1:0] ld_win;
    logic                      dma;
    logic                      dbg;
    logic                      sb;
    logic                      scrub;
    bank_gnt_t                 gnt;
    logic                      op;
    logic                      write;
    logic                      rmw;
    logic      [     RowW-1:0] row;
    logic      [         63:0] wdata;
    logic      [          7:0] strb;

    for (genvar s = 0; s < NumLslots; s++) begin : g_ld
      assign ld[s] = ld_req_i[s] && ld_bank_i[s] == BankW'(b);
    end

    assign dma = dma_ready && dma_bank == BankW'(b);
    assign dbg = dbg_ready && dbg_bank == BankW'(b);
    assign sb = sb_req_i && sb_bank_i == BankW'(b);
    assign scrub = sc_req && sc_bank == BankW'(b);

    // LOAD PRIORITY
    // The slot after the last winner goes first and the last winner goes last. Every load on
    // the first slot's row shares its read. Slot indices are constants here, so no select
    // can read past the last slot.
    logic [   LsIdxW-1:0] last_q;  // load slot that won the last conflict
    logic [NumLslots-1:0] first;
    logic [   LsIdxW-1:0] winner;
    logic [     RowW-1:0] first_row;
    logic                 conflict;

    always_comb begin
      first = '0;
      for (int l = 0; l < NumLslots; l++) begin
        if (l == NumLslots - 1 ? 32'(last_q) >= l : 32'(last_q) == l) begin
          for (int i = NumLslots; i >= 1; i--) begin
            if (ld[slot_after(l, i)]) begin
              first = '0;
              first[slot_after(l, i)] = 1'b1;
            end
          end
        end
      end
    end

    always_comb begin
      winner = '0;
      first_row = '0;
      for (int s = 0; s < NumLslots; s++) begin
        ld_win[s] = ld[s] && (first & same_row[s]) != '0;
        if (first[s]) begin
          winner = LsIdxW'(s);
          first_row = ld_row_i[s];
        end
      end
      conflict = (ld & ~ld_win) != '0;
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        last_q <= LsIdxW'(NumLslots - 1);
      end else if (conflict && gnt[GntLd+:NumLslots] != '0) begin
        last_q <= winner;
      end
    end

    always_comb begin
      gnt = '0;
      if (bank_locked_o[b]) begin
        gnt = '0;
      end else if (dma && dma_aged) begin
        gnt[GntDma] = 1'b1;
      end else if (dbg && dbg_aged) begin
        gnt[GntDbg] = 1'b1;
      end else if (sb && sb_urgent_i) begin
        gnt[GntSb] = 1'b1;
      end else if (ld != '0) begin
        gnt[GntLd+:NumLslots] = ld_win;
      end else if (dma) begin
        gnt[GntDma] = 1'b1;
      end else if (sb) begin
        gnt[GntSb] = 1'b1;
      end else if (dbg) begin
        gnt[GntDbg] = 1'b1;
      end else if (scrub) begin
        gnt[GntScrub] = 1'b1;
      end
    end

    // OPERATION OF THE GRANTED REQUESTER
    always_comb begin
      op    = gnt != '0;
      write = 1'b0;
      rmw   = 1'b0;
      row   = first_row;
      wdata = sb_wdata_i;
      strb  = sb_strb_i;
      if (gnt[GntDma]) begin
        write = dma_we_i;
        rmw   = dma_rmw;
        row   = dma_row;
        wdata = dma_wdata_i;
        strb  = dma_strb_i;
      end else if (gnt[GntDbg]) begin
        write = dbg_we_i;
        rmw   = dbg_rmw;
        row   = dbg_row;
        wdata = dbg_wdata_i;
        strb  = dbg_strb_i;
      end else if (gnt[GntSb]) begin
        write = 1'b1;
        rmw   = sb_rmw_i;
        row   = sb_row_i;
      end else if (gnt[GntScrub]) begin
        rmw  = sc_rmw;
        row  = sc_row;
        strb = 8'h00;
      end
    end

    assign bank_gnt_o[b] = gnt;

    nd_dtcm_bank u_bank (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .op_i       (op),
        .write_i    (write),
        .rmw_i      (rmw),
        .row_i      (row),
        .wdata_i    (wdata),
        .strb_i     (strb),
        .locked_o   (bank_locked_o[b]),
        .rdata_o    (bank_rdata_o[b]),
        .rmw_done_o (rmw_done[b]),
        .rmw_err_o  (rmw_err[b]),
        .rmw_fixed_o(rmw_fixed[b])
    );
  end

  // GRANTS BACK TO THE REQUESTERS
  always_comb begin
    ld_gnt_o = '0;
    sb_gnt_o = 1'b0;
    dma_gnt_o = 1'b0;
    dbg_gnt_o = 1'b0;
    sc_gnt = 1'b0;
    for (int b = 0; b < DtcmBanks; b++) begin
      ld_gnt_o |= bank_gnt_o[b][GntLd+:NumLslots];
      sb_gnt_o |= bank_gnt_o[b][GntSb];
      dma_gnt_o |= bank_gnt_o[b][GntDma];
      dbg_gnt_o |= bank_gnt_o[b][GntDbg];
      sc_gnt |= bank_gnt_o[b][GntScrub];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dma_lost_q <= '0;
      dbg_lost_q <= '0;
    end else begin
      if (dma_gnt_o || !dma_ready) begin
        dma_lost_q <= '0;
      end else if (!dma_aged) begin
        dma_lost_q <= dma_lost_q + 1'b1;
      end
      if (dbg_gnt_o || !dbg_ready) begin
        dbg_lost_q <= '0;
      end else if (!dbg_aged) begin
        dbg_lost_q <= dbg_lost_q + 1'b1;
      end
    end
  end

  // READ-MODIFY-WRITE RESULTS
  logic [DtcmBanks-1:0] rmw_sb_q;  // the store buffer owns the bank's read-modify-write

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rmw_sb_q <= '0;
    end else begin
      for (int b = 0; b < DtcmBanks; b++) begin
        rmw_sb_q[b] <= bank_gnt_o[b][GntSb] && sb_rmw_i;
      end
    end
  end

  always_comb begin
    sb_rmw_done_o = 1'b0;
    sb_rmw_err_o  = 1'b0;
    fix_count_o   = '0;
    for (int b = 0; b < DtcmBanks; b++) begin
      sb_rmw_done_o |= rmw_sb_q[b] && rmw_done[b];
      sb_rmw_err_o |= rmw_sb_q[b] && rmw_err[b];
      fix_count_o = fix_count_o + 5'(rmw_fixed[b][0]) + 5'(rmw_fixed[b][1]);
    end
  end

  // RESPONSES
  // Every transfer answers exactly two cycles after its grant, so each port answers in order.
  nd_dtcm_rsp u_dma_rsp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .gnt_i        (dma_gnt_o),
      .we_i         (dma_we_i),
      .rmw_i        (dma_rmw),
      .read_halves_i(2'b11),
      .dword_i      (dma_dword_i),
      .bank_rdata_i (bank_rdata_o),
      .rmw_err_i    (rmw_err),
      .fix_o        (dma_fix),
      .fix_dword_o  (dma_fix_dword),
      .rsp_valid_o  (dma_rsp_valid_o),
      .rsp_rdata_o  (dma_rsp_rdata_o),
      .rsp_err_o    (dma_rsp_err_o)
  );

  // A debug read reports errors only in the halves it strobes, or in both without strobes, so a
  // bad word does not fail a read of its neighbour.
  logic [1:0] dbg_read_halves;

  assign dbg_read_halves = dbg_strb_i == 8'h00 ? 2'b11 : {|dbg_strb_i[7:4], |dbg_strb_i[3:0]};

  nd_dtcm_rsp u_dbg_rsp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .gnt_i        (dbg_gnt_o),
      .we_i         (dbg_we_i),
      .rmw_i        (dbg_rmw),
      .read_halves_i(dbg_read_halves),
      .dword_i      (dbg_dword_i),
      .bank_rdata_i (bank_rdata_o),
      .rmw_err_i    (rmw_err),
      .fix_o        (dbg_fix),
      .fix_dword_o  (dbg_fix_dword),
      .rsp_valid_o  (dbg_rsp_valid_o),
      .rsp_rdata_o  (dbg_rsp_rdata_o),
      .rsp_err_o    (dbg_rsp_err_o)
  );

endmodule
