// Formal harness of the DTCM bank arbiters with free requesters.
module tb_dtcm_arb
  import nd_pkg::*;
  import nd_lsu_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic   [NumLslots-1:0]            ld_req,
    input logic   [NumLslots-1:0][BankW-1:0] ld_bank,
    input logic   [NumLslots-1:0][ RowW-1:0] ld_row,
    input logic   [NumLslots-1:0]            fix,
    input dword_t [NumLslots-1:0]            fix_dword,
    input logic                              sb_req,
    input logic                              sb_urgent,
    input logic                              sb_rmw,
    input logic   [    BankW-1:0]            sb_bank,
    input logic   [     RowW-1:0]            sb_row,
    input logic   [         63:0]            sb_wdata,
    input logic   [          7:0]            sb_strb,
    input logic                              dma_req,
    input logic                              dma_we,
    input logic                              dma_block,
    input dword_t                            dma_dword,
    input logic   [         63:0]            dma_wdata,
    input logic   [          7:0]            dma_strb,
    input logic                              dbg_req,
    input logic                              dbg_we,
    input logic                              dbg_block,
    input dword_t                            dbg_dword,
    input logic   [         63:0]            dbg_wdata,
    input logic   [          7:0]            dbg_strb
);

  localparam int unsigned AgeLimit = 8;
  localparam int unsigned DmaBound = 9;
  localparam int unsigned DbgBound = 11;

  // DUT
  logic [NumLslots-1:0]             ld_gnt;
  logic                             sb_gnt;
  logic                             sb_rmw_done;
  logic                             sb_rmw_err;
  logic                             dma_gnt;
  logic                             dma_rsp_valid;
  logic [         63:0]             dma_rsp_rdata;
  logic                             dma_rsp_err;
  logic                             dbg_gnt;
  logic                             dbg_rsp_valid;
  logic [         63:0]             dbg_rsp_rdata;
  logic                             dbg_rsp_err;
  logic [DtcmBanks-1:0][  RawW-1:0] bank_rdata;
  logic [DtcmBanks-1:0][NumGnt-1:0] bank_gnt;
  logic [DtcmBanks-1:0]             bank_locked;
  logic [          4:0]             fix_count;

  nd_dtcm dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ld_req_i       (ld_req),
      .ld_bank_i      (ld_bank),
      .ld_row_i       (ld_row),
      .ld_gnt_o       (ld_gnt),
      .fix_i          (fix),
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
      .dma_req_i      (dma_req),
      .dma_we_i       (dma_we),
      .dma_dword_i    (dma_dword),
      .dma_wdata_i    (dma_wdata),
      .dma_strb_i     (dma_strb),
      .dma_block_i    (dma_block),
      .dma_gnt_o      (dma_gnt),
      .dma_rsp_valid_o(dma_rsp_valid),
      .dma_rsp_rdata_o(dma_rsp_rdata),
      .dma_rsp_err_o  (dma_rsp_err),
      .dbg_req_i      (dbg_req),
      .dbg_we_i       (dbg_we),
      .dbg_dword_i    (dbg_dword),
      .dbg_wdata_i    (dbg_wdata),
      .dbg_strb_i     (dbg_strb),
      .dbg_block_i    (dbg_block),
      .dbg_gnt_o      (dbg_gnt),
      .dbg_rsp_valid_o(dbg_rsp_valid),
      .dbg_rsp_rdata_o(dbg_rsp_rdata),
      .dbg_rsp_err_o  (dbg_rsp_err),
      .bank_rdata_o   (bank_rdata),
      .bank_gnt_o     (bank_gnt),
      .bank_locked_o  (bank_locked),
      .fix_count_o    (fix_count)
  );

  // HOST PROTOCOL
  // Reset comes first, and a host holds its request and its fields until the grant.
  logic               started = 1'b0;
  logic               dma_hold_q = 1'b0;
  logic               dbg_hold_q = 1'b0;
  logic [DwordW+72:0] dma_fields_q;
  logic [DwordW+72:0] dbg_fields_q;
  logic [DwordW+72:0] dma_fields;
  logic [DwordW+72:0] dbg_fields;

  assign dma_fields = {dma_we, dma_dword, dma_wdata, dma_strb};
  assign dbg_fields = {dbg_we, dbg_dword, dbg_wdata, dbg_strb};

  always @(posedge clk_i) begin
    started <= 1'b1;
    dma_hold_q <= rst_ni && dma_req && !dma_gnt;
    dbg_hold_q <= rst_ni && dbg_req && !dbg_gnt;
    dma_fields_q <= dma_fields;
    dbg_fields_q <= dbg_fields;
  end

  always @* begin
    if (!started) assume (!rst_ni);
    if (started && dma_hold_q) assume (rst_ni && dma_req && dma_fields == dma_fields_q);
    if (started && dbg_hold_q) assume (rst_ni && dbg_req && dbg_fields == dbg_fields_q);
  end

  // WAITS
  logic [4:0] dma_wait_q = '0;
  logic [4:0] dbg_wait_q = '0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      dma_wait_q <= '0;
      dbg_wait_q <= '0;
    end else begin
      dma_wait_q <= dma_req && !dma_block && !dma_gnt ? dma_wait_q + 5'(dma_wait_q != '1) : '0;
      dbg_wait_q <= dbg_req && !dbg_block && !dbg_gnt ? dbg_wait_q + 5'(dbg_wait_q != '1) : '0;
    end
  end

  // PROPERTIES
  logic [BankW-1:0] dma_bank;
  logic [BankW-1:0] dbg_bank;
  logic             dma_aged;
  logic             dbg_aged;

  assign dma_bank = dma_dword[BankW-1:0];
  assign dbg_bank = dbg_dword[BankW-1:0];
  assign dma_aged = dma_req && !dma_block && dma_wait_q >= 5'(AgeLimit);
  assign dbg_aged = dbg_req && !dbg_block && dbg_wait_q >= 5'(AgeLimit);

  always @* begin
    if (started && rst_ni) begin
      assert (dma_wait_q <= 5'(DmaBound));
      assert (dbg_wait_q <= 5'(DbgBound));
      assert (!dma_gnt || (dma_req && !dma_block));
      assert (!dbg_gnt || (dbg_req && !dbg_block));
      if (dma_aged && !bank_locked[dma_bank]) assert (dma_gnt);
      if (dbg_aged && !bank_locked[dbg_bank] && !(dma_aged && dma_bank == dbg_bank)) begin
        assert (dbg_gnt);
      end
      cover (dma_wait_q == 5'(DmaBound));
      cover (dbg_wait_q == 5'(DbgBound));
    end
  end

  for (genvar b = 0; b < DtcmBanks; b++) begin : g_bank
    logic [4:0] owners;

    assign owners = {
      bank_gnt[b][GntDbg],
      bank_gnt[b][GntScrub],
      bank_gnt[b][GntSb],
      bank_gnt[b][GntDma],
      bank_gnt[b][GntLd+:NumLslots] != '0
    };

    always @* begin
      if (started && rst_ni) begin
        assert ((owners & (owners - 5'd1)) == '0);
        if (bank_locked[b]) assert (bank_gnt[b] == '0);
      end
    end

    // LOAD ROTATION
    // After slot w wins a conflict the order is w+1, w+2, w. The loads on the first slot's row
    // share its read.
    logic [NumLslots-1:0] on_bank;
    logic [NumLslots-1:0] load_gnt;
    logic [NumLslots-1:0] expect_gnt;
    logic [          1:0] first;
    logic [          1:0] last_q = 2'd2;
    logic                 rows_differ;
    logic                 ahead;  // a requester that goes before every load

    for (genvar s = 0; s < NumLslots; s++) begin : g_slot
      assign on_bank[s] = ld_req[s] && ld_bank[s] == BankW'(b);
      assign expect_gnt[s] = on_bank[s] && ld_row[s] == ld_row[first];
    end

    assign load_gnt = bank_gnt[b][GntLd+:NumLslots];
    assign rows_differ = expect_gnt != on_bank;
    assign ahead = bank_locked[b] || (dma_req && dma_bank == BankW'(b)) ||
        (dbg_req && dbg_bank == BankW'(b)) || (sb_req && sb_urgent && sb_bank == BankW'(b));

    always @* begin
      case (last_q)
        2'd0: first = on_bank[1] ? 2'd1 : (on_bank[2] ? 2'd2 : 2'd0);
        2'd1: first = on_bank[2] ? 2'd2 : (on_bank[0] ? 2'd0 : 2'd1);
        default: first = on_bank[0] ? 2'd0 : (on_bank[1] ? 2'd1 : 2'd2);
      endcase
    end

    always @(posedge clk_i) begin
      if (!rst_ni) begin
        last_q <= 2'd2;
      end else if (load_gnt != '0 && rows_differ) begin
        last_q <= first;
      end
    end

    always @* begin
      if (started && rst_ni) begin
        if (load_gnt != '0) assert (load_gnt == expect_gnt);
        if (on_bank != '0 && !ahead) assert (load_gnt != '0);
        assert (last_q == dut.g_bank[b].last_q);
        cover (on_bank == '1 && rows_differ && load_gnt == 3'b100);
        cover (on_bank == '1 && !rows_differ && load_gnt == '1);
      end
    end
  end

  always @* begin
    if (started && rst_ni) begin
      assert ((ld_gnt & ~ld_req) == '0);
    end
  end

endmodule
