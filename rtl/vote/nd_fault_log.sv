// Fault log of vote records and the fault counters.
module nd_fault_log
  import nd_pkg::*;
  import nd_vote_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic         we_i,
    input flog_record_t record_i,

    // a vote marked operator (slot, class), and a vote marked generator
    input logic                   count_i,
    input logic     [  FuIdW-1:0] count_slot_i,
    input opclass_e               count_class_i,
    input logic                   count_gen_i,
    input logic     [GenIdxW-1:0] count_gen_idx_i,

    // CSR ACCESS AT C
    input  logic                write_i,   // a committing CSRW
    input  logic [CsrAddrW-1:0] addr_i,
    input  logic [FlogIdxW-1:0] select_i,  // FLOGSEL write data
    output logic                hit_o,
    output logic [        31:0] rdata_o,

    // DEBUG READOUT, RECORDS ADDRESSED DIRECTLY
    input  logic [FaultSelW-1:0] peek_sel_i,
    output logic [         31:0] peek_rdata_o,

    output logic event_o
);

  localparam int unsigned WordW = 32;
  localparam int unsigned WordIdxW = $clog2(FlogWords + FlogPtrWords);
  localparam int unsigned GuardLsb = Xlen;
  localparam int unsigned GenBit = 24;  // word 2, set in the record of a generator vote
  localparam int unsigned CsrCountLast = 32'(CsrFaultCount0) + 4 * 4 - 1;
  localparam int unsigned CsrWordLast = 32'(CsrFlogWord0) + FlogWords - 1;
  localparam int unsigned CsrPtrWordLast = 32'(CsrFlogWord8) + FlogPtrWords - 1;
  localparam int unsigned CsrGenCountLast = 32'(CsrGenCount0) + NumGens - 1;
  localparam logic [FlogIdxW-1:0] NewestReset = FlogIdxW'(FlogEntries - 1);

  flog_record_t [FlogEntries-1:0] records_q;
  logic [FlogIdxW-1:0] newest_q;
  logic [FlogCountW-1:0] count_q;
  logic overflow_q;
  logic [FlogIdxW-1:0] select_q;
  logic [NumAslots-1:0][NumOpClass-1:0][FaultCountW-1:0] faults_q;
  logic [NumGens-1:0][FaultCountW-1:0] gen_faults_q;
  logic event_q;

  logic stat_write;
  logic select_write;

  assign stat_write   = write_i && addr_i == CsrFlogStat;
  assign select_write = write_i && addr_i == CsrFlogSel;

  // RING
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      records_q <= '0;
      newest_q  <= NewestReset;
    end else if (we_i) begin
      records_q[newest_q+FlogIdxW'(1)] <= record_i;
      newest_q <= newest_q + FlogIdxW'(1);
    end
  end

  // STATUS AND SELECT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q    <= '0;
      overflow_q <= 1'b0;
      select_q   <= '0;
      event_q    <= 1'b0;
    end else begin
      event_q <= we_i;
      if (stat_write) begin
        count_q    <= '0;
        overflow_q <= 1'b0;
      end else if (we_i) begin
        if (count_q != '1) count_q <= count_q + FlogCountW'(1);
        if (32'(count_q) >= FlogEntries) overflow_q <= 1'b1;
      end
      if (select_write) select_q <= select_i;
    end
  end

  // FAULT COUNTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      faults_q <= '0;
    end else if (count_i) begin
      for (int unsigned s = 0; s < NumAslots; s++) begin
        if (count_slot_i == FuIdW'(s) && faults_q[s][count_class_i] != '1) begin
          faults_q[s][count_class_i] <= faults_q[s][count_class_i] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gen_faults_q <= '0;
    end else if (count_gen_i) begin
      for (int unsigned k = 0; k < NumGens; k++) begin
        if (count_gen_idx_i == GenIdxW'(k) && gen_faults_q[k] != '1) begin
          gen_faults_q[k] <= gen_faults_q[k] + 1'b1;
        end
      end
    end
  end

  // READ
  // Words 6 and 7 of a generator record and words 8 to 10 of an arithmetic
  // record read zero.
  function automatic logic [WordW-1:0] record_word(flog_record_t rec, logic [WordIdxW-1:0] idx);
    logic [WordW-1:0] word;
    word = '0;
    unique case (idx)
      4'd0: word = rec.cycle;
      4'd1: word = rec.pc;
      4'd2: begin
        word[2:0]    = rec.marked;
        word[5:4]    = rec.opclass;
        word[9:8]    = rec.outcome;
        word[14:12]  = rec.orig_slot;
        word[18:16]  = rec.dup_slot;
        word[22:20]  = rec.third_slot;
        word[GenBit] = rec.gen;
      end
      4'd3: word = WordW'(rec.orig_value[Xlen-1:0]);
      4'd4: word = WordW'(rec.dup_value[Xlen-1:0]);
      4'd5: word = WordW'(rec.third_value[Xlen-1:0]);
      4'd6: begin
        if (!rec.gen) begin
          word[7:0]   = rec.orig_value[GuardLsb+:GuardW];
          word[15:8]  = rec.dup_value[GuardLsb+:GuardW];
          word[23:16] = rec.third_value[GuardLsb+:GuardW];
        end
      end
      4'd7: begin
        if (!rec.gen) begin
          word[7:0]   = rec.orig_flags;
          word[15:8]  = rec.dup_flags;
          word[23:16] = rec.third_flags;
        end
      end
      4'd8: word = rec.gen ? rec.orig_ptr : '0;
      4'd9: word = rec.gen ? rec.dup_ptr : '0;
      4'd10: word = rec.gen ? rec.third_ptr : '0;
      default: word = '0;
    endcase
    return word;
  endfunction

  logic [WordW-1:0] stat_word;
  logic [WordW-1:0] word;

  always_comb begin
    stat_word = '0;
    stat_word[FlogCountW-1:0] = count_q;
    stat_word[8+:FlogIdxW] = newest_q;
    stat_word[31] = overflow_q;
  end

  // FLOGWORD0 to 7, then FLOGWORD8 to 10
  logic [WordIdxW-1:0] csr_word_idx;

  always_comb begin
    if (32'(addr_i) >= 32'(CsrFlogWord8) && 32'(addr_i) <= CsrPtrWordLast) begin
      csr_word_idx = WordIdxW'(FlogWords) + WordIdxW'(addr_i - CsrFlogWord8);
    end else begin
      csr_word_idx = WordIdxW'(addr_i - CsrFlogWord0);
    end
  end

  assign word = record_word(records_q[select_q], csr_word_idx);

  always_comb begin
    hit_o   = 1'b1;
    rdata_o = '0;
    if (addr_i == CsrFlogStat) begin
      rdata_o = stat_word;
    end else if (addr_i == CsrFlogSel) begin
      rdata_o[FlogIdxW-1:0] = select_q;
    end else if (32'(addr_i) >= 32'(CsrFaultCount0) && 32'(addr_i) <= CsrCountLast) begin
      // slots the build lacks read zero
      for (int unsigned s = 0; s < NumAslots; s++) begin
        for (int unsigned c = 0; c < NumOpClass; c++) begin
          if (32'(addr_i) == 32'(CsrFaultCount0) + 4 * s + c) begin
            rdata_o[FaultCountW-1:0] = faults_q[s][c];
          end
        end
      end
    end else if (32'(addr_i) >= 32'(CsrGenCount0) && 32'(addr_i) <= CsrGenCountLast) begin
      for (int unsigned k = 0; k < NumGens; k++) begin
        if (32'(addr_i) == 32'(CsrGenCount0) + k) rdata_o[FaultCountW-1:0] = gen_faults_q[k];
      end
    end else if (32'(addr_i) >= 32'(CsrFlogWord0) && 32'(addr_i) <= CsrWordLast) begin
      rdata_o = word;
    end else if (32'(addr_i) >= 32'(CsrFlogWord8) && 32'(addr_i) <= CsrPtrWordLast) begin
      rdata_o = word;
    end else begin
      hit_o = 1'b0;
    end
  end

  // DEBUG READOUT
  // 0x02 FLOGSTAT, 0x10 + 4n + c FAULTCOUNTn_c, 0x30 + k GENCOUNTk,
  // 0x40 + 4r + j word 8 + j of record r, 0x80 + 8r + w word w of record r
  localparam logic [FaultSelW-1:0] SelFlogStat = 8'h02;
  localparam logic [FaultSelW-1:0] SelCount0 = 8'h10;
  localparam logic [FaultSelW-1:0] SelGenCount0 = 8'h30;
  localparam logic [1:0] SelPtrWords = 2'b01;  // sel bits 7:6

  // j = 3 names no word and reads zero
  logic [WordIdxW-1:0] peek_ptr_idx;

  assign peek_ptr_idx = (peek_sel_i[1:0] == 2'd3) ? WordIdxW'(FlogWords + FlogPtrWords) :
      WordIdxW'(FlogWords) + WordIdxW'(peek_sel_i[1:0]);

  always_comb begin
    peek_rdata_o = '0;
    if (peek_sel_i[FaultSelW-1]) begin
      peek_rdata_o = record_word(records_q[peek_sel_i[3+:FlogIdxW]], WordIdxW'(peek_sel_i[2:0]));
    end else if (peek_sel_i[FaultSelW-2+:2] == SelPtrWords) begin
      peek_rdata_o = record_word(records_q[peek_sel_i[2+:FlogIdxW]], peek_ptr_idx);
    end else if (peek_sel_i == SelFlogStat) begin
      peek_rdata_o = stat_word;
    end else begin
      for (int unsigned s = 0; s < NumAslots; s++) begin
        for (int unsigned c = 0; c < NumOpClass; c++) begin
          if (32'(peek_sel_i) == 32'(SelCount0) + 4 * s + c) begin
            peek_rdata_o[FaultCountW-1:0] = faults_q[s][c];
          end
        end
      end
      for (int unsigned k = 0; k < NumGens; k++) begin
        if (32'(peek_sel_i) == 32'(SelGenCount0) + k) begin
          peek_rdata_o[FaultCountW-1:0] = gen_faults_q[k];
        end
      end
    end
  end

  assign event_o = event_q;

endmodule
