// Operand path with the register and accumulator reads in R and the bypassed E1 operand registers.
module nd_operands
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // BUNDLES IN FLIGHT
    // verilator lint_off UNUSEDSIGNAL
    input logic    r_valid_i,
    input bundle_t r_bundle_i,
    input logic    e1_load_i,    // E1 takes the bundle in R
    input logic    stages_move_i,  // E2 to C advance
    input logic    e1_valid_i,
    input bundle_t e1_bundle_i,
    input logic    e2_valid_i,
    input bundle_t e2_bundle_i,
    input logic    e3_valid_i,
    input bundle_t e3_bundle_i,
    input logic    e4_valid_i,
    input bundle_t e4_bundle_i,
    input logic    c_valid_i,
    input bundle_t c_bundle_i,
    // verilator lint_on UNUSEDSIGNAL

    // RESULTS
    input logic [NumAslots-1:0][AccW-1:0] res_e2_i,
    input logic [NumAslots-1:0][AccW-1:0] res_e3_i,
    input logic [NumAslots-1:0][AccW-1:0] res_e4_i,
    input logic [NumAslots-1:0][AccW-1:0] res_c_i,
    input logic [NumLslots-1:0][    63:0] load_e4_i,
    input logic [NumLslots-1:0][    63:0] load_c_i,
    input logic [NumLslots-1:0]           load_rdy_e4_i,

    // C TO W
    input logic                 c_commit_i,  // the bundle in C moves to W
    input logic [NumAslots-1:0] c_wb_en_i,   // its arithmetic slots write back

    // WRITES AT W
    input logic [NumWrPorts-1:0]               reg_wr_en_i,
    input logic [NumWrPorts-1:0][RegAddrW-1:0] reg_wr_addr_i,
    input logic [NumWrPorts-1:0][    Xlen-1:0] reg_wr_data_i,
    input logic [ NumAslots-1:0]               acc_wr_en_i,
    input logic [ NumAslots-1:0][ AccIdxW-1:0] acc_wr_addr_i,
    input logic [ NumAslots-1:0][    AccW-1:0] acc_wr_data_i,

    // E1 OPERANDS
    output logic [NumAslots-1:0][Xlen-1:0] e1_a_o,
    output logic [NumAslots-1:0][Xlen-1:0] e1_b_o,
    output logic [NumAslots-1:0][Xlen-1:0] e1_c_o,
    output logic [NumAslots-1:0][AccW-1:0] e1_acc_o,
    output logic [NumLslots-1:0][    63:0] e1_store_o,
    output logic [     Xlen-1:0]           e1_bsrc_o,

    // READ ERRORS OF THE OPERANDS THAT E1 TAKES FROM THE FILES
    output logic e1_reg_fail_o,
    output logic e1_acc_fail_o,

    // E1 READS A LOAD THAT IS NOT FINAL
    output logic e1_wait_o,

    // ONE PULSE PER CORRECTED WORD OF EITHER FILE
    output logic fix_o,

    // DEBUG ACCESS WHILE HALTED
    input  logic                dbg_reg_rd_i,
    input  logic [RegAddrW-1:0] dbg_reg_addr_i,
    input  logic                dbg_reg_we_i,
    input  logic [    Xlen-1:0] dbg_reg_wdata_i,
    output logic [    Xlen-1:0] dbg_reg_rdata_o,
    output logic                dbg_reg_double_o,
    input  logic                dbg_acc_rd_i,
    input  logic [ AccIdxW-1:0] dbg_acc_addr_i,
    input  logic                dbg_acc_we_i,
    input  logic [ AccIdxW-1:0] dbg_acc_waddr_i,
    input  logic [    AccW-1:0] dbg_acc_wdata_i,
    output logic [    AccW-1:0] dbg_acc_rdata_o,
    output logic                dbg_acc_double_o
);

  localparam int unsigned NumReads = 3 * NumAslots + 2 * NumLslots + 1;
  localparam int unsigned LsRead = 3 * NumAslots;
  localparam int unsigned BRead = NumReads - 1;
  localparam int unsigned NumOperands = NumReads;  // one bypass per read port

  // REGISTER READS IN R
  logic [NumReads-1:0]               rd_en;
  logic [NumReads-1:0][RegAddrW-1:0] rd_addr;
  logic [NumReads-1:0][    Xlen-1:0] rd_data;
  logic [NumReads-1:0]               rd_fix;
  logic [NumReads-1:0]               rd_fail;

  always_comb begin
    for (int unsigned s = 0; s < NumAslots; s++) begin
      rd_en[3*s] = r_bundle_i.aop[s].rd_src1;
      rd_en[3*s+1] = r_bundle_i.aop[s].rd_src2;
      rd_en[3*s+2] = r_bundle_i.aop[s].rd_src3;
      rd_addr[3*s] = reg_idx(r_bundle_i.aop[s].src1);
      rd_addr[3*s+1] = reg_idx(r_bundle_i.aop[s].src2);
      rd_addr[3*s+2] = reg_idx(r_bundle_i.aop[s].src3);
    end
    for (int unsigned l = 0; l < NumLslots; l++) begin
      rd_en[LsRead+2*l] = r_bundle_i.lop[l].rd_reg;
      rd_en[LsRead+2*l+1] = r_bundle_i.lop[l].rd_pair;
      rd_addr[LsRead+2*l] = reg_idx(r_bundle_i.lop[l].reg_idx);
      rd_addr[LsRead+2*l+1] = reg_idx(reg_next(r_bundle_i.lop[l].reg_idx));
    end
    rd_en[BRead]   = r_bundle_i.bop.rd_reg;
    rd_addr[BRead] = reg_idx(r_bundle_i.bop.rs);
    if (!r_valid_i) begin
      rd_en = '0;
    end
  end

  logic [   NumRegs-1:0]               reg_recheck;
  logic                                reg_fixed;

  // DEBUG PORTS OF THE REGISTER FILE
  // A halted core has no bundle in R or W, so the debug unit takes the B-slot read and
  // write ports. Its read flags are kept out of the operand path, so a corrected debug
  // read is neither written back nor counted.
  logic [  NumReads-1:0]               file_rd_en;
  logic [  NumReads-1:0][RegAddrW-1:0] file_rd_addr;
  logic [  NumReads-1:0]               file_rd_fix;
  logic [  NumReads-1:0]               file_rd_fail;
  logic [NumWrPorts-1:0]               file_wr_en;
  logic [NumWrPorts-1:0][RegAddrW-1:0] file_wr_addr;
  logic [NumWrPorts-1:0][    Xlen-1:0] file_wr_data;

  always_comb begin
    file_rd_en   = rd_en;
    file_rd_addr = rd_addr;
    file_wr_en   = reg_wr_en_i;
    file_wr_addr = reg_wr_addr_i;
    file_wr_data = reg_wr_data_i;
    if (dbg_reg_rd_i) begin
      file_rd_en[BRead]   = 1'b1;
      file_rd_addr[BRead] = dbg_reg_addr_i;
    end
    if (dbg_reg_we_i) begin
      file_wr_en[NumWrPorts-1]   = 1'b1;
      file_wr_addr[NumWrPorts-1] = dbg_reg_addr_i;
      file_wr_data[NumWrPorts-1] = dbg_reg_wdata_i;
    end
  end

  nd_regfile #(
      .NumReads (NumReads),
      .NumWrites(NumWrPorts)
  ) u_regfile (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (file_rd_en),
      .rd_addr_i(file_rd_addr),
      .rd_data_o(rd_data),
      .single_o (file_rd_fix),
      .double_o (file_rd_fail),
      .wr_en_i  (file_wr_en),
      .wr_addr_i(file_wr_addr),
      .wr_data_i(file_wr_data),
      .recheck_i(reg_recheck),
      .fixed_o  (reg_fixed)
  );

  always_comb begin
    rd_fix  = file_rd_fix;
    rd_fail = file_rd_fail;
    if (dbg_reg_rd_i) begin
      rd_fix[BRead]  = 1'b0;
      rd_fail[BRead] = 1'b0;
    end
  end

  assign dbg_reg_rdata_o  = rd_data[BRead];
  assign dbg_reg_double_o = file_rd_fail[BRead];

  // ACCUMULATOR READS IN R
  logic [NumAslots-1:0]              acc_rd_en;
  logic [NumAslots-1:0][AccIdxW-1:0] acc_rd_addr;
  logic [NumAslots-1:0][   AccW-1:0] acc_rd_data;
  logic [NumAslots-1:0]              acc_rd_fix;
  logic [NumAslots-1:0]              acc_rd_fail;

  always_comb begin
    for (int unsigned s = 0; s < NumAslots; s++) begin
      acc_rd_en[s]   = r_valid_i && r_bundle_i.aop[s].rd_acc;
      acc_rd_addr[s] = r_bundle_i.aop[s].acc_src;
    end
  end

  logic [   NumAcc-1:0]              acc_recheck;
  logic                              acc_fixed;

  // DEBUG PORTS OF THE ACCUMULATOR FILE
  // The debug unit takes the A0 read and write ports, as for the registers.
  logic [NumAslots-1:0]              acc_file_rd_en;
  logic [NumAslots-1:0][AccIdxW-1:0] acc_file_rd_addr;
  logic [NumAslots-1:0]              acc_file_rd_fix;
  logic [NumAslots-1:0]              acc_file_rd_fail;
  logic [NumAslots-1:0]              acc_file_wr_en;
  logic [NumAslots-1:0][AccIdxW-1:0] acc_file_wr_addr;
  logic [NumAslots-1:0][   AccW-1:0] acc_file_wr_data;

  always_comb begin
    acc_file_rd_en   = acc_rd_en;
    acc_file_rd_addr = acc_rd_addr;
    acc_file_wr_en   = acc_wr_en_i;
    acc_file_wr_addr = acc_wr_addr_i;
    acc_file_wr_data = acc_wr_data_i;
    if (dbg_acc_rd_i) begin
      acc_file_rd_en[0]   = 1'b1;
      acc_file_rd_addr[0] = dbg_acc_addr_i;
    end
    if (dbg_acc_we_i) begin
      acc_file_wr_en[0]   = 1'b1;
      acc_file_wr_addr[0] = dbg_acc_waddr_i;
      acc_file_wr_data[0] = dbg_acc_wdata_i;
    end
  end

  nd_accfile u_accfile (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .rd_en_i  (acc_file_rd_en),
      .rd_addr_i(acc_file_rd_addr),
      .rd_data_o(acc_rd_data),
      .single_o (acc_file_rd_fix),
      .double_o (acc_file_rd_fail),
      .wr_en_i  (acc_file_wr_en),
      .wr_addr_i(acc_file_wr_addr),
      .wr_data_i(acc_file_wr_data),
      .recheck_i(acc_recheck),
      .fixed_o  (acc_fixed)
  );

  always_comb begin
    acc_rd_fix  = acc_file_rd_fix;
    acc_rd_fail = acc_file_rd_fail;
    if (dbg_acc_rd_i) begin
      acc_rd_fix[0]  = 1'b0;
      acc_rd_fail[0] = 1'b0;
    end
  end

  assign dbg_acc_rdata_o  = acc_rd_data[0];
  assign dbg_acc_double_o = acc_file_rd_fail[0];

  // IMMEDIATE
  // The immediate takes the place of the src2 read before the operand register.
  logic [NumReads-1:0][Xlen-1:0] r_value;

  always_comb begin
    r_value = rd_data;
    for (int unsigned s = 0; s < NumAslots; s++) begin
      if (r_bundle_i.aop[s].use_imm) begin
        r_value[3*s+1] = Xlen'(signed'(r_bundle_i.aop[s].imm));
      end
    end
  end

  // BYPASS SOURCES, YOUNGEST FIRST
  // The results in E2 to C are early sources. Their matches are found in R
  // against the bundles one stage further back, which will stand in E2 to C
  // when the bundle in R reaches E1, and only the data mux is left for E1.
  // The W write ports are compared at E1. Within a stage loads come before
  // the arithmetic slots, and later slots before earlier ones.
  localparam int unsigned NumEarly = 4 * NumAslots + 4 * NumLslots;
  localparam int unsigned NumLate = NumWrPorts;
  localparam int unsigned E3Base = NumAslots;
  localparam int unsigned E4Base = 2 * NumAslots;
  localparam int unsigned CBase = 3 * NumAslots + 2 * NumLslots;
  localparam int unsigned NumAccSrc = 5 * NumAslots;

  typedef logic [NumEarly-1:0] early_t;

  // verilator lint_off UNUSEDSIGNAL
  function automatic void early_sources(
      input logic [3:0] live, input bundle_t b0, input bundle_t b1, input bundle_t b2,
      input bundle_t b3, output early_t valid, output logic [NumEarly-1:0][RegAddrW-1:0] idx);
    int unsigned n;
    bundle_t b;
    n = 0;
    valid = '0;
    idx = '0;
    for (int unsigned stage = 0; stage < 4; stage++) begin
      unique case (stage)
        0: b = b0;
        1: b = b1;
        2: b = b2;
        default: b = b3;
      endcase
      if (stage >= 2) begin
        for (int l = NumLslots - 1; l >= 0; l--) begin
          valid[n] = live[stage] && b.lop[l].wr_pair;
          idx[n]   = reg_idx(reg_next(b.lop[l].reg_idx));
          n++;
          valid[n] = live[stage] && b.fwd_load[l];
          idx[n]   = reg_idx(b.lop[l].reg_idx);
          n++;
        end
      end
      for (int s = NumAslots - 1; s >= 0; s--) begin
        valid[n] = live[stage] && b.fwd_reg[s];
        idx[n]   = reg_idx(b.aop[s].dst);
        n++;
      end
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // one-hot of the lowest set bit
  function automatic early_t youngest(early_t match);
    early_t first;
    for (int unsigned s = 0; s < NumEarly; s++) begin
      first[s] = match[s] && ((match & ((NumEarly'(1) << s) - NumEarly'(1))) == '0);
    end
    return first;
  endfunction

  // A held bundle sees its producers move one stage on while E2 to C advance.
  function automatic early_t advance(early_t first);
    early_t moved;
    moved = '0;
    for (int unsigned k = 0; k < NumAslots; k++) begin
      moved[E3Base+k] = first[k];
      moved[E4Base+2*NumLslots+k] = first[E3Base+k];
      moved[CBase+2*NumLslots+k] = first[E4Base+2*NumLslots+k];
    end
    for (int unsigned j = 0; j < 2 * NumLslots; j++) begin
      moved[CBase+j] = first[E4Base+j];
    end
    return moved;
  endfunction

  // EARLY MATCHES IN R
  early_t                                 next_valid;
  logic   [   NumEarly-1:0][RegAddrW-1:0] next_idx;
  early_t [NumOperands-1:0]               r_first;

  always_comb begin
    early_sources({e4_valid_i, e3_valid_i, e2_valid_i, e1_valid_i}, e1_bundle_i, e2_bundle_i,
                  e3_bundle_i, e4_bundle_i, next_valid, next_idx);
    for (int unsigned p = 0; p < NumOperands; p++) begin
      early_t match;
      for (int unsigned s = 0; s < NumEarly; s++) begin
        match[s] = rd_en[p] && next_valid[s] && next_idx[s] == rd_addr[p];
      end
      r_first[p] = youngest(match);
    end
  end

  // SOURCE VALUES AT E1
  logic   [ NumEarly-1:0][    Xlen-1:0] early_data;
  early_t                               early_ready;
  logic   [  NumLate-1:0]               late_valid;
  logic   [  NumLate-1:0][RegAddrW-1:0] late_idx;
  logic   [  NumLate-1:0][    Xlen-1:0] late_data;
  logic   [NumAccSrc-1:0]               acc_src_valid;
  logic   [NumAccSrc-1:0][ AccIdxW-1:0] acc_src_idx;
  logic   [NumAccSrc-1:0][    AccW-1:0] acc_src_data;

  always_comb begin
    int unsigned n;
    int unsigned m;
    // verilator lint_off UNUSEDSIGNAL
    bundle_t b;
    // verilator lint_on UNUSEDSIGNAL
    logic live;
    logic [NumAslots-1:0][AccW-1:0] res;
    n = 0;
    m = 0;
    early_data = '0;
    early_ready = '1;
    acc_src_valid = '0;
    acc_src_idx = '0;
    acc_src_data = '0;

    for (int unsigned stage = 0; stage < 4; stage++) begin
      unique case (stage)
        0: begin
          b = e2_bundle_i;
          live = e2_valid_i;
          res = res_e2_i;
        end
        1: begin
          b = e3_bundle_i;
          live = e3_valid_i;
          res = res_e3_i;
        end
        2: begin
          b = e4_bundle_i;
          live = e4_valid_i;
          res = res_e4_i;
        end
        default: begin
          b = c_bundle_i;
          live = c_valid_i;
          res = res_c_i;
        end
      endcase

      // load results exist from E4 on
      if (stage >= 2) begin
        for (int l = NumLslots - 1; l >= 0; l--) begin
          early_data[n]  = (stage == 2) ? load_e4_i[l][32+:Xlen] : load_c_i[l][32+:Xlen];
          early_ready[n] = (stage != 2) || load_rdy_e4_i[l];
          n++;
          early_data[n]  = (stage == 2) ? load_e4_i[l][Xlen-1:0] : load_c_i[l][Xlen-1:0];
          early_ready[n] = (stage != 2) || load_rdy_e4_i[l];
          n++;
        end
      end

      for (int s = NumAslots - 1; s >= 0; s--) begin
        early_data[n] = res[s][Xlen-1:0];
        n++;
        acc_src_valid[m] = live && b.fwd_acc[s];
        acc_src_idx[m]   = acc_idx(b.aop[s].dst);
        acc_src_data[m]  = res[s];
        m++;
      end
    end

    for (int p = NumWrPorts - 1; p >= 0; p--) begin
      late_valid[NumWrPorts-1-p] = reg_wr_en_i[p] && reg_wr_addr_i[p] != '0;
      late_idx[NumWrPorts-1-p]   = reg_wr_addr_i[p];
      late_data[NumWrPorts-1-p]  = reg_wr_data_i[p];
    end
    for (int s = NumAslots - 1; s >= 0; s--) begin
      acc_src_valid[m] = acc_wr_en_i[s];
      acc_src_idx[m]   = acc_wr_addr_i[s];
      acc_src_data[m]  = acc_wr_data_i[s];
      m++;
    end
  end

  // E1 OPERAND REGISTERS
  // While E1 is held the operands take their own bypassed value each cycle,
  // because a producer that leaves W during the hold is no longer in the bypass,
  // and the registered select follows its producer when E2 to C move on.
  // The hold settles late, so it selects no register input here. The values for
  // a bundle that enters E1 and for one that stays are both registered every
  // cycle, and a registered copy of the load picks one of them at E1. Each
  // operand has its own copy to keep the select trees short, and keep stops
  // synthesis from merging them.
  (* keep *)logic   [NumOperands-1:0]               took_q;  // E1 took the bundle in R at the last edge
  (* keep *)logic   [  NumAslots-1:0]               acc_took_q;
  logic   [NumOperands-1:0][    Xlen-1:0] opnd_next_q;
  logic   [NumOperands-1:0][    Xlen-1:0] opnd_kept_q;
  logic   [NumOperands-1:0][    Xlen-1:0] opnd_reg;
  logic   [NumOperands-1:0][    Xlen-1:0] opnd;
  early_t [NumOperands-1:0]               first_next_q;
  early_t [NumOperands-1:0]               first_kept_q;
  early_t [NumOperands-1:0]               early_first;
  logic   [NumOperands-1:0]               early_hit_next_q;
  logic   [NumOperands-1:0]               early_hit_kept_q;
  logic   [NumOperands-1:0]               early_hit;  // any bit of early_first
  logic   [NumOperands-1:0]               opnd_use;
  logic   [NumOperands-1:0][RegAddrW-1:0] opnd_idx;
  logic   [NumOperands-1:0]               opnd_wait;
  logic   [  NumAslots-1:0]               acc_wait;
  logic   [  NumAslots-1:0][    AccW-1:0] acc_next_q;
  logic   [  NumAslots-1:0][    AccW-1:0] acc_kept_q;
  logic   [  NumAslots-1:0][    AccW-1:0] acc_reg;
  logic   [  NumAslots-1:0][    AccW-1:0] acc;
  logic   [NumOperands-1:0]               opnd_hit;
  logic   [  NumAslots-1:0]               acc_hit;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      took_q     <= '1;
      acc_took_q <= '1;
    end else begin
      took_q     <= {NumOperands{e1_load_i}};
      acc_took_q <= {NumAslots{e1_load_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    opnd_next_q  <= r_value;
    opnd_kept_q  <= opnd;
    acc_next_q   <= acc_rd_data;
    acc_kept_q   <= acc;
    first_next_q <= r_first;
    for (int unsigned p = 0; p < NumOperands; p++) begin
      early_hit_next_q[p] <= |r_first[p];
      if (stages_move_i) begin
        first_kept_q[p] <= advance(early_first[p]);
        early_hit_kept_q[p] <= |advance(early_first[p]);
      end else begin
        first_kept_q[p] <= early_first[p];
        early_hit_kept_q[p] <= early_hit[p];
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumOperands; p++) begin
      opnd_reg[p] = took_q[p] ? opnd_next_q[p] : opnd_kept_q[p];
      early_first[p] = took_q[p] ? first_next_q[p] : first_kept_q[p];
      early_hit[p] = took_q[p] ? early_hit_next_q[p] : early_hit_kept_q[p];
    end
    for (int unsigned s = 0; s < NumAslots; s++) begin
      acc_reg[s] = acc_took_q[s] ? acc_next_q[s] : acc_kept_q[s];
    end
  end

  // An error in a word read in R matters only if E1 takes that operand from
  // the files, so the flags travel with the operands and a bypass hit clears them.
  logic [NumOperands-1:0] fix_q;
  logic [NumOperands-1:0] fail_q;
  logic [  NumAslots-1:0] acc_fix_q;
  logic [  NumAslots-1:0] acc_fail_q;

  always_ff @(posedge clk_i) begin
    if (e1_load_i) begin
      fix_q      <= rd_fix;
      fail_q     <= rd_fail;
      acc_fix_q  <= acc_rd_fix;
      acc_fail_q <= acc_rd_fail;
    end else begin
      fix_q      <= fix_q & ~opnd_hit & ~{NumOperands{e1_valid_i}};
      fail_q     <= fail_q & ~opnd_hit;
      acc_fix_q  <= acc_fix_q & ~acc_hit & ~{NumAslots{e1_valid_i}};
      acc_fail_q <= acc_fail_q & ~acc_hit;
    end
  end

  // CORRECTED WORDS FOR WRITE-BACK
  // A live bundle marks every corrected word it takes from the files on its first cycle in E1,
  // and the files re-check the marked words.
  always_comb begin
    reg_recheck = '0;
    acc_recheck = '0;
    for (int unsigned p = 0; p < NumOperands; p++) begin
      if (e1_valid_i && fix_q[p] && !opnd_hit[p]) begin
        reg_recheck[opnd_idx[p]] = 1'b1;
      end
    end
    for (int unsigned s = 0; s < NumAslots; s++) begin
      if (e1_valid_i && acc_fix_q[s] && !acc_hit[s]) begin
        acc_recheck[e1_bundle_i.aop[s].acc_src] = 1'b1;
      end
    end
  end

  // Both files can correct in one cycle, so corrections queue and leave one per cycle.
  localparam int unsigned FixCountW = $clog2(NumRegs + NumAcc + 1);
  logic [FixCountW-1:0] fix_pending_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fix_pending_q <= '0;
    end else begin
      fix_pending_q <= fix_pending_q + FixCountW'(reg_fixed) + FixCountW'(acc_fixed) -
          FixCountW'(fix_o);
    end
  end

  assign fix_o = reg_fixed || acc_fixed || fix_pending_q != '0;
  assign e1_reg_fail_o = |(fail_q & ~opnd_hit);
  assign e1_acc_fail_o = |(acc_fail_q & ~acc_hit);

  always_comb begin
    for (int unsigned s = 0; s < NumAslots; s++) begin
      opnd_use[3*s]   = e1_bundle_i.aop[s].rd_src1;
      opnd_use[3*s+1] = e1_bundle_i.aop[s].rd_src2;
      opnd_use[3*s+2] = e1_bundle_i.aop[s].rd_src3;
      opnd_idx[3*s]   = reg_idx(e1_bundle_i.aop[s].src1);
      opnd_idx[3*s+1] = reg_idx(e1_bundle_i.aop[s].src2);
      opnd_idx[3*s+2] = reg_idx(e1_bundle_i.aop[s].src3);
    end
    for (int unsigned l = 0; l < NumLslots; l++) begin
      opnd_use[LsRead+2*l]   = e1_bundle_i.lop[l].rd_reg;
      opnd_use[LsRead+2*l+1] = e1_bundle_i.lop[l].rd_pair;
      opnd_idx[LsRead+2*l]   = reg_idx(e1_bundle_i.lop[l].reg_idx);
      opnd_idx[LsRead+2*l+1] = reg_idx(reg_next(e1_bundle_i.lop[l].reg_idx));
    end
    opnd_use[BRead] = e1_bundle_i.bop.rd_reg;
    opnd_idx[BRead] = reg_idx(e1_bundle_i.bop.rs);
  end

  // W MATCHES ONE CYCLE AHEAD
  // The bundle in C writes at W in the next cycle. Its writes are compared now with the
  // operands that E1 will hold then, both those read in R and those already in E1, and the
  // E1 hold only picks one of the two, because it settles late.
  typedef logic [NumLate-1:0] late_t;

  function automatic late_t late_youngest(late_t match);
    late_t first;
    for (int unsigned s = 0; s < NumLate; s++) begin
      first[s] = match[s] && ((match & ((NumLate'(1) << s) - NumLate'(1))) == '0);
    end
    return first;
  endfunction

  logic  [    NumLate-1:0]               next_valid_w;
  logic  [    NumLate-1:0][RegAddrW-1:0] next_idx_w;
  late_t [NumOperands-1:0]               late_from_r;
  late_t [NumOperands-1:0]               late_from_e1;
  late_t [NumOperands-1:0]               late_next_q;
  late_t [NumOperands-1:0]               late_kept_q;
  late_t [NumOperands-1:0]               late_first;

  always_comb begin
    logic [NumWrPorts-1:0]               wr_en;
    logic [NumWrPorts-1:0][RegAddrW-1:0] wr_addr;
    for (int unsigned s = 0; s < NumAslots; s++) begin
      wr_en[s]   = c_wb_en_i[s] && c_bundle_i.aop[s].wr_reg;
      wr_addr[s] = reg_idx(c_bundle_i.aop[s].dst);
    end
    for (int unsigned l = 0; l < NumLslots; l++) begin
      wr_en[NumAslots+2*l]     = c_bundle_i.lop[l].wr_reg;
      wr_addr[NumAslots+2*l]   = reg_idx(c_bundle_i.lop[l].reg_idx);
      wr_en[NumAslots+2*l+1]   = c_bundle_i.lop[l].wr_pair;
      wr_addr[NumAslots+2*l+1] = reg_idx(reg_next(c_bundle_i.lop[l].reg_idx));
    end
    wr_en[NumWrPorts-1]   = c_bundle_i.bop.wr_reg;
    wr_addr[NumWrPorts-1] = reg_idx(c_bundle_i.bop.rd);
    for (int p = NumWrPorts - 1; p >= 0; p--) begin
      next_valid_w[NumWrPorts-1-p] = wr_en[p] && wr_addr[p] != '0;
      next_idx_w[NumWrPorts-1-p]   = wr_addr[p];
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumOperands; p++) begin
      late_t match_r;
      late_t match_e1;
      for (int unsigned s = 0; s < NumLate; s++) begin
        match_r[s]  = rd_en[p] && next_valid_w[s] && next_idx_w[s] == rd_addr[p];
        match_e1[s] = opnd_use[p] && next_valid_w[s] && next_idx_w[s] == opnd_idx[p];
      end
      late_from_r[p]  = late_youngest(match_r);
      late_from_e1[p] = late_youngest(match_e1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      late_next_q <= '0;
      late_kept_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NumOperands; p++) begin
        late_next_q[p] <= late_from_r[p] & {NumLate{c_commit_i}};
        late_kept_q[p] <= late_from_e1[p] & {NumLate{c_commit_i}};
      end
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumOperands; p++) begin
      late_first[p] = took_q[p] ? late_next_q[p] : late_kept_q[p];
    end
  end

  for (genvar p = 0; p < NumOperands; p++) begin : g_bypass
    nd_bypass #(
        .Width    (Xlen),
        .IdxW     (RegAddrW),
        .NumEarly (NumEarly),
        .NumLate  (NumLate),
        .LateGiven(1'b1)
    ) u_bypass (
        .use_i        (opnd_use[p]),
        .idx_i        (opnd_idx[p]),
        .read_i       (opnd_reg[p]),
        .early_first_i(early_first[p]),
        .early_hit_i  (early_hit[p]),
        .early_data_i (early_data),
        .early_ready_i(early_ready),
        .late_valid_i (late_valid),
        .late_idx_i   (late_idx),
        .late_data_i  (late_data),
        .late_first_i (late_first[p]),
        .data_o       (opnd[p]),
        .wait_o       (opnd_wait[p]),
        .hit_o        (opnd_hit[p])
    );
  end

  // The slots only register the accumulator operand at E1 for the accumulate
  // in E3, so it is compared at E1 against every source.
  for (genvar s = 0; s < NumAslots; s++) begin : g_acc_bypass
    nd_bypass #(
        .Width   (AccW),
        .IdxW    (AccIdxW),
        .NumEarly(1),
        .NumLate (NumAccSrc)
    ) u_bypass (
        .use_i        (e1_bundle_i.aop[s].rd_acc),
        .idx_i        (e1_bundle_i.aop[s].acc_src),
        .read_i       (acc_reg[s]),
        .early_first_i(1'b0),
        .early_hit_i  (1'b0),
        .early_data_i ('0),
        .early_ready_i(1'b1),
        .late_valid_i (acc_src_valid),
        .late_idx_i   (acc_src_idx),
        .late_data_i  (acc_src_data),
        .late_first_i ('0),
        .data_o       (acc[s]),
        .wait_o       (acc_wait[s]),
        .hit_o        (acc_hit[s])
    );
  end

  // An external load keeps rdy_e4 low until its data arrives at C, so a
  // consumer that reaches E1 behind it waits there.
  assign e1_wait_o = |{opnd_wait, acc_wait};

  // OUTPUTS
  always_comb begin
    for (int unsigned s = 0; s < NumAslots; s++) begin
      e1_a_o[s] = opnd[3*s];
      e1_b_o[s] = opnd[3*s+1];
      e1_c_o[s] = opnd[3*s+2];
    end
    for (int unsigned l = 0; l < NumLslots; l++) begin
      e1_store_o[l] = {32'(opnd[LsRead+2*l+1]), 32'(opnd[LsRead+2*l])};
    end
  end

  assign e1_acc_o  = acc;
  assign e1_bsrc_o = opnd[BRead];

endmodule
