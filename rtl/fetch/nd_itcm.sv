// Instruction TCM with SECDED, its port arbiter and a background scrubber.
module nd_itcm
  import nd_pkg::*;
#(
    localparam int unsigned Words = FetchW / EccDataW,
    localparam int unsigned PairW = $clog2(Words / 2)
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      fetch_req_i,
    input  logic         [RamAddrW-1:0]               fetch_line_i,
    output logic                                      fetch_gnt_o,
    output logic         [   Words-1:0][EccDataW-1:0] line_data_o,
    output logic         [   Words-1:0]               line_double_o,
           nd_tcm_if.mem                              dma,
           nd_tcm_if.mem                              dbg_tcm,
    output logic                                      dma_write_o,    // a host write was granted
    output logic                                      ecc_fix_o
);

  localparam int unsigned LostW = 4;
  localparam logic [LostW-1:0] LostLimit = LostW'(8);
  localparam int unsigned FixW = 3;

  // MACROS AND DECODERS
  logic [RamAddrW-1:0] ram_addr;
  logic [Words-1:0] ram_ce;
  logic [Words-1:0] ram_we;
  logic [Words-1:0][EccDataW-1:0] enc_data;
  logic [Words-1:0][EccCheckW-1:0] enc_check;
  logic [Words-1:0][RamDataW-1:0] ram_rdata;
  logic [Words-1:0][EccDataW-1:0] rd_data;
  logic [Words-1:0] rd_single;
  logic [Words-1:0] rd_double;

  for (genvar w = 0; w < Words; w++) begin : g_bank
    nd_secded_enc #(
        .DataW(EccDataW)
    ) u_enc (
        .data_i (enc_data[w]),
        .check_o(enc_check[w])
    );

    nd_ram_sp #(
        .Words(RamWords),
        .Width(RamDataW)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (ram_ce[w]),
        .we_i   (ram_we[w]),
        .addr_i (ram_addr),
        .wdata_i({enc_check[w], enc_data[w]}),
        .rdata_o(ram_rdata[w])
    );

    nd_secded_dec #(
        .DataW(EccDataW)
    ) u_dec (
        .data_i  (ram_rdata[w][EccDataW-1:0]),
        .check_i (ram_rdata[w][RamDataW-1:EccDataW]),
        .data_o  (rd_data[w]),
        .single_o(rd_single[w]),
        .double_o(rd_double[w])
    );
  end

  // READ IN FLIGHT
  logic rd_fetch_q;
  logic rd_scrub_q;
  logic rd_hint_q;  // the scrub read came from a hint
  logic [RamAddrW-1:0] rd_line_q;

  // HOST STAGE AFTER THE GRANT
  // The DMA and debug ports share it, because the macros take one access per cycle.
  logic host_s1_q;
  logic host_s1_dbg_q;  // the access came from the debug port
  logic host_s1_write_q;
  logic host_s1_rmw_q;  // the request is a read-modify-write
  logic [1:0] host_s1_halves_q;  // words whose errors a read reports
  logic [PairW-1:0] host_s1_pair_q;
  logic [7:0] host_s1_strb_q;
  logic [63:0] host_s1_wdata_q;

  // SCRUBBER AND HOST WAIT STATE
  logic [RamAddrW-1:0] walk_q;
  logic hint_valid_q;
  logic [RamAddrW-1:0] hint_q;
  logic [LostW-1:0] lost_q;
  logic [LostW-1:0] dbg_lost_q;
  logic [FixW-1:0] fix_pending_q;

  // GRANTED HOST REQUEST
  logic host_gnt;
  logic dma_gnt;
  logic dbg_gnt;
  logic dbg_pick;  // debug goes if the host side gets the macros
  logic host_we;
  logic [RamAddrW+PairW-1:0] host_pair;  // word pair inside the ITCM, address bits 15:3
  logic [63:0] host_wdata;
  logic [7:0] host_strb;
  logic [1:0] host_halves;

  // The port is picked without the fetch request, which settles late. A debug read reports
  // errors only in the words it strobes, or in both without strobes.
  always_comb begin
    host_we = dma.we;
    host_pair = dma.addr[3+:RamAddrW+PairW];
    host_wdata = dma.wdata;
    host_strb = dma.strb;
    host_halves = 2'b11;
    if (dbg_pick) begin
      host_we = dbg_tcm.we;
      host_pair = dbg_tcm.addr[3+:RamAddrW+PairW];
      host_wdata = dbg_tcm.wdata;
      host_strb = dbg_tcm.strb;
      if (dbg_tcm.strb != 8'h00) begin
        host_halves = {|dbg_tcm.strb[7:4], |dbg_tcm.strb[3:0]};
      end
    end
  end

  assign host_gnt = dma_gnt || dbg_gnt;

  // HALF-WORD CLASSES OF THE REQUEST
  logic [1:0] req_full;
  logic [1:0] req_part;
  logic host_part;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      req_full[h] = host_strb[4*h+:4] == 4'hf;
      req_part[h] = host_strb[4*h+:4] != 4'h0 && !req_full[h];
    end
    host_part = host_we && |req_part;
  end

  // READ-MODIFY-WRITE MERGE
  logic [1:0][EccDataW-1:0] rmw_merged;
  logic [1:0] rmw_part;
  logic [1:0] rmw_write;
  logic [1:0] rmw_fixed;
  logic rmw_suppress;

  always_comb begin
    rmw_suppress = 1'b0;
    for (int h = 0; h < 2; h++) begin
      rmw_part[h]  = host_s1_strb_q[4*h+:4] != 4'h0 && host_s1_strb_q[4*h+:4] != 4'hf;
      rmw_write[h] = host_s1_strb_q[4*h+:4] != 4'h0;
      for (int b = 0; b < 4; b++) begin
        rmw_merged[h][8*b+:8] = host_s1_strb_q[4*h+b] ? host_s1_wdata_q[32*h+8*b+:8]
                                                      : rd_data[2*host_s1_pair_q+h][8*b+:8];
      end
      if (rmw_part[h] && rd_double[2*host_s1_pair_q+h]) begin
        rmw_suppress = 1'b1;
      end
      rmw_fixed[h] = rmw_part[h] && rd_single[2*host_s1_pair_q+h];
    end
  end

  // ARBITRATION
  // The second cycle of a host read-modify-write always owns the macros, so the merge cannot
  // be overtaken by another write. The scrubber only takes cycles that nobody else asks for,
  // and its decisions never reach the fetch or host grants.
  logic rmw_busy;
  logic [Words-1:0] scrub_pick;
  logic dma_urgent;
  logic dbg_urgent;
  logic dma_first;
  logic dbg_first;
  logic idle;
  logic scrub_wr;
  logic scrub_rd;
  logic fix_valid_q;  // a corrected word waits for a free cycle
  logic [RamAddrW-1:0] fix_line_q;
  logic [Words-1:0] fix_pick_q;
  logic [EccDataW-1:0] fix_data_q;

  always_comb begin
    scrub_pick = '0;
    for (int w = Words - 1; w >= 0; w--) begin
      if (rd_single[w]) begin
        scrub_pick = '0;
        scrub_pick[w] = 1'b1;
      end
    end
  end

  assign rmw_busy = host_s1_q && host_s1_rmw_q;
  assign dma_urgent = lost_q >= LostLimit;
  assign dbg_urgent = dbg_lost_q >= LostLimit;
  assign dma_first = dma.req && dma_urgent;
  assign dbg_first = dbg_tcm.req && dbg_urgent;
  assign dma_gnt = rst_ni && dma.req && !rmw_busy && (dma_urgent || !(fetch_req_i || dbg_first));
  assign dbg_pick = dbg_tcm.req && !dma_first && (dbg_urgent || !dma.req);
  assign dbg_gnt = rst_ni && dbg_pick && !rmw_busy && (dbg_urgent || !fetch_req_i);
  assign fetch_gnt_o = rst_ni && fetch_req_i && !rmw_busy && !dma_first && !dbg_first;
  assign idle = rst_ni && !fetch_req_i && !dma.req && !dbg_tcm.req && !rmw_busy;
  assign scrub_wr = idle && fix_valid_q;
  assign scrub_rd = idle && !fix_valid_q && !rd_scrub_q;

  assign dma.gnt = dma_gnt;
  assign dbg_tcm.gnt = dbg_gnt;
  assign dma_write_o = host_gnt && host_we;

  // MACRO CONTROL
  always_comb begin
    ram_addr = rd_line_q;
    ram_ce   = '0;
    ram_we   = '0;
    enc_data = '0;
    if (rmw_busy) begin
      for (int w = 0; w < Words; w++) begin
        if (PairW'(w / 2) == host_s1_pair_q && rmw_write[w%2] && !rmw_suppress) begin
          ram_ce[w]   = 1'b1;
          ram_we[w]   = 1'b1;
          enc_data[w] = rmw_merged[w%2];
        end
      end
    end else if (host_gnt) begin
      ram_addr = host_pair[PairW+:RamAddrW];
      if (!host_we || host_part) begin
        ram_ce = '1;
      end else begin
        for (int w = 0; w < Words; w++) begin
          if (PairW'(w / 2) == host_pair[PairW-1:0] && req_full[w%2]) begin
            ram_ce[w]   = 1'b1;
            ram_we[w]   = 1'b1;
            enc_data[w] = host_wdata[32*(w%2)+:32];
          end
        end
      end
    end else if (fetch_gnt_o) begin
      ram_addr = fetch_line_i;
      ram_ce   = '1;
    end else if (scrub_wr) begin
      ram_addr = fix_line_q;
      ram_ce   = fix_pick_q;
      ram_we   = fix_pick_q;
      for (int w = 0; w < Words; w++) begin
        enc_data[w] = fix_data_q;
      end
    end else if (scrub_rd) begin
      ram_addr = hint_valid_q ? hint_q : walk_q;
      ram_ce   = '1;
    end
  end

  // READ TRACKING
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_fetch_q <= 1'b0;
      rd_scrub_q <= 1'b0;
      rd_hint_q <= 1'b0;
      host_s1_q <= 1'b0;
      host_s1_rmw_q <= 1'b0;
    end else begin
      rd_fetch_q <= fetch_gnt_o;
      rd_scrub_q <= scrub_rd;
      rd_hint_q <= scrub_rd && hint_valid_q;
      host_s1_q <= host_gnt;
      host_s1_rmw_q <= host_gnt && host_part;
    end
  end

  always_ff @(posedge clk_i) begin
    rd_line_q <= ram_addr;
    if (host_gnt) begin
      host_s1_dbg_q <= dbg_gnt;
      host_s1_write_q <= host_we;
      host_s1_halves_q <= host_halves;
      host_s1_pair_q <= host_pair[PairW-1:0];
      host_s1_strb_q <= host_strb;
      host_s1_wdata_q <= host_wdata;
    end
  end

  // HOST RESPONSE
  logic rsp_valid_q;
  logic rsp_dbg_q;
  logic rsp_err_q;
  logic [63:0] rsp_rdata_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= host_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_s1_q) begin
      rsp_dbg_q   <= host_s1_dbg_q;
      rsp_rdata_q <= {rd_data[2*host_s1_pair_q+1], rd_data[2*host_s1_pair_q]};
      if (host_s1_write_q) begin
        rsp_err_q <= host_s1_rmw_q && rmw_suppress;
      end else begin
        rsp_err_q <= (host_s1_halves_q[0] && rd_double[2*host_s1_pair_q]) ||
            (host_s1_halves_q[1] && rd_double[2*host_s1_pair_q+1]);
      end
    end
  end

  assign dma.rsp_valid = rsp_valid_q && !rsp_dbg_q;
  assign dma.rsp_rdata = rsp_rdata_q;
  assign dma.rsp_err = rsp_err_q;

  assign dbg_tcm.rsp_valid = rsp_valid_q && rsp_dbg_q;
  assign dbg_tcm.rsp_rdata = rsp_rdata_q;
  assign dbg_tcm.rsp_err = rsp_err_q;

  // SCRUBBER
  // One word is repaired per scrub read and the walk moves on, so a stuck bit costs one
  // write-back per pass instead of holding the walk on its line. A host write granted
  // between the scrub read and its write-back cancels the write-back, so the scrubber never
  // puts back a word older than the newest write. The next pass finds the word again.
  logic hint_set;
  logic host_read_seen;
  logic scrub_found;
  logic host_writes;

  assign host_read_seen = host_s1_q && (!host_s1_write_q || host_s1_rmw_q);
  assign hint_set = (rd_fetch_q || host_read_seen) && |rd_single;
  assign scrub_found = rd_scrub_q && |rd_single;
  assign host_writes = host_gnt && host_we;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_q <= '0;
      hint_valid_q <= 1'b0;
      hint_q <= '0;
      fix_valid_q <= 1'b0;
    end else begin
      if (rd_scrub_q) begin
        if (rd_hint_q) begin
          hint_valid_q <= 1'b0;
        end else begin
          walk_q <= walk_q + 1'b1;
        end
      end else if (hint_set && !hint_valid_q) begin
        hint_valid_q <= 1'b1;
        hint_q <= rd_line_q;
      end

      if (host_writes || scrub_wr) begin
        fix_valid_q <= 1'b0;
      end else if (scrub_found) begin
        fix_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_found) begin
      fix_line_q <= rd_line_q;
      fix_pick_q <= scrub_pick;
      for (int w = 0; w < Words; w++) begin
        if (scrub_pick[w]) begin
          fix_data_q <= rd_data[w];
        end
      end
    end
  end

  // CORRECTION PULSES
  // Fixes are queued and paid out one pulse per cycle because a read-modify-write can
  // repair both halves of its pair at once.
  logic [FixW-1:0] fix_add;

  always_comb begin
    fix_add = FixW'(scrub_wr);
    if (rmw_busy && !rmw_suppress) begin
      fix_add = fix_add + FixW'(rmw_fixed[0]) + FixW'(rmw_fixed[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fix_pending_q <= '0;
    end else begin
      fix_pending_q <= fix_pending_q + fix_add - FixW'(fix_pending_q != '0);
    end
  end

  assign ecc_fix_o = fix_pending_q != '0;

  // DMA WAIT COUNT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else if (dma.req && !dma_gnt) begin
      if (!dma_urgent) begin
        lost_q <= lost_q + 1'b1;
      end
    end else begin
      lost_q <= '0;
    end
  end

  // DEBUG WAIT COUNT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dbg_lost_q <= '0;
    end else if (dbg_tcm.req && !dbg_gnt) begin
      if (!dbg_urgent) begin
        dbg_lost_q <= dbg_lost_q + 1'b1;
      end
    end else begin
      dbg_lost_q <= '0;
    end
  end

  assign line_data_o   = rd_data;
  assign line_double_o = rd_double;

endmodule
