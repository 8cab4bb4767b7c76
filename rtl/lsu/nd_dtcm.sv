// DTCM of eight banks with per-bank arbitration, the DMA port and the scrubber.
module nd_dtcm
  import nd_pkg::*;
  import nd_lsu_pkg::*;
#(
    parameter int unsigned DmaAge = 8  // lost cycles before the DMA goes first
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

    // READ DATA AND STATUS
    output logic [DtcmBanks-1:0][RawW-1:0] bank_rdata_o,
    output logic [DtcmBanks-1:0][     4:0] bank_gnt_o,     // DMA, store buffer, L0, L1, scrub
    output logic [DtcmBanks-1:0]           bank_locked_o,
    output logic [          4:0]           fix_count_o
);

  localparam int unsigned GntDma = 0;
  localparam int unsigned GntSb = 1;
  localparam int unsigned GntL0 = 2;
  localparam int unsigned GntL1 = 3;
  localparam int unsigned GntScrub = 4;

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

  always_comb begin
    fix_any   = dma_fix;
    fix_dword = dma_fix_dword;
    for (int s = NumLslots - 1; s >= 0; s--) begin
      if (fix_i[s] && !dma_fix) begin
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

  // BANK ARBITRATION
  logic [DtcmBanks-1:0]      rmw_done;
  logic [DtcmBanks-1:0]      rmw_err;
  logic [DtcmBanks-1:0][1:0] rmw_fixed;
  logic [DtcmBanks-1:0]      alt_q;  // L1 goes first on the next load conflict
  logic [DtcmBanks-1:0]      conflict;

  for (genvar b = 0; b < DtcmBanks; b++) begin : g_bank
    logic            l0;
    logic            l1;
    logic            dma;
    logic            sb;
    logic            scrub;
    logic [     4:0] gnt;
    logic            op;
    logic            write;
    logic            rmw;
    logic [RowW-1:0] row;
    logic [    63:0] wdata;
    logic [     7:0] strb;

    assign l0 = ld_req_i[0] && ld_bank_i[0] == BankW'(b);
    assign l1 = ld_req_i[1] && ld_bank_i[1] == BankW'(b);
    assign dma = dma_ready && dma_bank == BankW'(b);
    assign sb = sb_req_i && sb_bank_i == BankW'(b);
    assign scrub = sc_req && sc_bank == BankW'(b);
    assign conflict[b] = l0 && l1 && ld_row_i[0] != ld_row_i[1];

    always_comb begin
      gnt = '0;
      if (bank_locked_o[b]) begin
        gnt = '0;
      end else if (dma && dma_aged) begin
        gnt[GntDma] = 1'b1;
      end else if (sb && sb_urgent_i) begin
        gnt[GntSb] = 1'b1;
      end else if (l0 || l1) begin
        if (conflict[b]) begin
          gnt[GntL0] = !alt_q[b];
          gnt[GntL1] = alt_q[b];
        end else begin
          gnt[GntL0] = l0;
          gnt[GntL1] = l1;
        end
      end else if (dma) begin
        gnt[GntDma] = 1'b1;
      end else if (sb) begin
        gnt[GntSb] = 1'b1;
      end else if (scrub) begin
        gnt[GntScrub] = 1'b1;
      end
    end

    // OPERATION OF THE GRANTED REQUESTER
    always_comb begin
      op    = gnt != '0;
      write = 1'b0;
      rmw   = 1'b0;
      row   = ld_row_i[gnt[GntL1]];
      wdata = sb_wdata_i;
      strb  = sb_strb_i;
      if (gnt[GntDma]) begin
        write = dma_we_i;
        rmw   = dma_rmw;
        row   = dma_row;
        wdata = dma_wdata_i;
        strb  = dma_strb_i;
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
    sc_gnt = 1'b0;
    for (int b = 0; b < DtcmBanks; b++) begin
      ld_gnt_o[0] |= bank_gnt_o[b][GntL0];
      ld_gnt_o[1] |= bank_gnt_o[b][GntL1];
      sb_gnt_o |= bank_gnt_o[b][GntSb];
      dma_gnt_o |= bank_gnt_o[b][GntDma];
      sc_gnt |= bank_gnt_o[b][GntScrub];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alt_q <= '0;
      dma_lost_q <= '0;
    end else begin
      for (int b = 0; b < DtcmBanks; b++) begin
        if (conflict[b] && (bank_gnt_o[b][GntL0] || bank_gnt_o[b][GntL1])) begin
          alt_q[b] <= !alt_q[b];
        end
      end
      if (dma_gnt_o || !dma_ready) begin
        dma_lost_q <= '0;
      end else if (!dma_aged) begin
        dma_lost_q <= dma_lost_q + 1'b1;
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

  // DMA RESPONSE
  // Every DMA transfer answers exactly two cycles after its grant, so responses stay in order.
  typedef enum logic [1:0] {
    DmaRead,
    DmaWrite,
    DmaRmw
  } dma_kind_e;

  logic                                dma1_q;
  dma_kind_e                           dma1_kind_q;
  logic      [BankW-1:0]               dma1_bank_q;
  dword_t                              dma1_dword_q;
  logic      [      1:0][EccDataW-1:0] dma_data;
  logic      [      1:0]               dma_single;
  logic      [      1:0]               dma_double;
  logic                                dma1_err;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dma1_q <= 1'b0;
    end else begin
      dma1_q <= dma_gnt_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dma_gnt_o) begin
      dma1_kind_q  <= !dma_we_i ? DmaRead : (dma_rmw ? DmaRmw : DmaWrite);
      dma1_bank_q  <= dma_bank;
      dma1_dword_q <= dma_dword_i;
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_dma_dec
    logic [RamDataW-1:0] half;

    assign half = bank_rdata_o[dma1_bank_q][h*RamDataW+:RamDataW];

    nd_secded_dec #(
        .DataW(EccDataW)
    ) u_dec (
        .data_i  (half[EccDataW-1:0]),
        .check_i (half[RamDataW-1:EccDataW]),
        .data_o  (dma_data[h]),
        .single_o(dma_single[h]),
        .double_o(dma_double[h])
    );
  end

  always_comb begin
    unique case (dma1_kind_q)
      DmaRead: dma1_err = dma_double != 2'b00;
      DmaRmw:  dma1_err = rmw_err[dma1_bank_q];
      default: dma1_err = 1'b0;
    endcase
  end

  assign dma_fix = dma1_q && dma1_kind_q == DmaRead && dma_single != 2'b00 && dma_double == 2'b00;
  assign dma_fix_dword = dma1_dword_q;

  logic dma_rsp_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dma_rsp_q <= 1'b0;
      dma_rsp_err_o <= 1'b0;
    end else begin
      dma_rsp_q <= dma1_q;
      dma_rsp_err_o <= dma1_q && dma1_err;
    end
  end

  assign dma_rsp_valid_o = rst_ni && dma_rsp_q;

  always_ff @(posedge clk_i) begin
    if (dma1_q) begin
      dma_rsp_rdata_o <= dma1_kind_q == DmaRead ? {dma_data[1], dma_data[0]} : 64'h0;
    end
  end

endmodule
