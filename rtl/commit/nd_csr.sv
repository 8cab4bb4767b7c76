// Control and status registers, counters and loop registers of the commit unit.
module nd_csr
  import nd_pkg::*;
  import nd_commit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ACCESS AT C
    input  logic                       write_i,
    input  logic        [CsrAddrW-1:0] addr_i,
    input  logic        [    Xlen-1:0] wdata_i,
    output logic        [    Xlen-1:0] rdata_o,
    output logic        [    CsrW-1:0] wdata_o,
    output exc_csr_we_t                exc_we_o,

    // DECISION
    input logic commit_i,
    input logic trap_i,
    input logic trap_instr_i,  // TRAP keeps its loop decrement
    input logic debug_i,  // no bundle: debug halt, DPC write or debug CSR access

    // REGISTERS HELD BY THE TRAP LOGIC
    input logic [      CsrW-1:0] status_i,
    input logic [      CsrW-1:0] epc_i,
    input logic [      CsrW-1:0] cause_i,
    input logic [      CsrW-1:0] tval_i,
    input logic [      CsrW-1:0] estatus_i,
    input logic [      CsrW-1:0] mcause_i,
    input logic [TrfEntries-1:0] trf_open_i,
    input logic [      CsrW-1:0] ext_rdata_i, // interrupt and MPU CSRs

    // LOOPS
    input  loop_snap_t                     loop_cnt_i,
    input  logic                           loop_setup_i,
    input  logic                           loop_idx_i,
    input  logic                           loop_reg_i,
    input  logic           [ LoopCntW-1:0] loop_count_i,
    input  logic           [BLoopEndW-1:0] loop_end_i,
    input  logic           [      PcW-1:0] pc_i,
    input  logic           [      PcW-1:0] fall_pc_i,
    output loop_redirect_t                 loop_o,

    // EVENTS
    input logic [FlagW-1:0] flags_i,
    input logic [      2:0] ecc_fix_i,
    input logic             bank_stall_i,

    // VOTING REGISTERS
    input  logic            vote_hit_i,
    input  logic [CsrW-1:0] vote_rdata_i,
    output logic [CsrW-1:0] cycle_o,

    output logic [    PcW-1:0] tvec_o,
    output logic [FrmCsrW-1:0] frm_o
);

  logic       [    CsrW-1:0]          wdata;
  logic       [    CsrW-1:0]          rdata;
  logic                               write_ok;
  logic                               write_now;

  logic       [     PcW-1:1]          tvec_q;
  logic       [   FlagW-1:0]          flags_q;
  logic       [ FrmCsrW-1:0]          frm_q;
  logic       [    CsrW-1:0]          scratch_q;
  logic       [NumLoops-1:0][PcW-1:0] ls_q;
  logic       [NumLoops-1:0][PcW-1:0] le_q;
  loop_snap_t                         lc_q;
  logic       [NumLoops-1:0][PcW-1:0] ls_d;
  logic       [NumLoops-1:0][PcW-1:0] le_d;
  loop_snap_t                         lc_d;
  logic       [        63:0]          cycle_q;
  logic       [    CsrW-1:0]          retired_q;
  logic       [    CsrW-1:0]          bank_stall_q;
  logic       [    CsrW-1:0]          ecc_count_q;

  // WRITE DATA
  // A proof-build CSRW writes bits Xlen-1:0 only, and every register takes
  // its upper bits from the value it would keep without the write.
  if (Xlen < CsrW) begin : g_low_write
    localparam int unsigned HeldW = CsrW - Xlen;
    logic [HeldW-1:0] held;

    // A committed bundle loads the loop counts from its fetch snapshot, so
    // a CSRW to LC keeps the upper bits of the snapshot.
    always_comb begin
      held = HeldW'((rdata | ext_rdata_i) >> Xlen);
      if (!debug_i && addr_i == CsrLc0) held = HeldW'(loop_cnt_i[0] >> Xlen);
      if (!debug_i && addr_i == CsrLc1) held = HeldW'(loop_cnt_i[1] >> Xlen);
    end

    assign wdata = {held, wdata_i};
  end else begin : g_full_write
    assign wdata = CsrW'(wdata_i);
  end

  assign wdata_o = wdata;

  // READ
  always_comb begin
    unique case (addr_i)
      CsrStatus:    rdata = status_i;
      CsrEpc:       rdata = epc_i;
      CsrCause:     rdata = cause_i;
      CsrTvec:      rdata = {tvec_q, 1'b0};
      CsrTval:      rdata = tval_i;
      CsrEstatus:   rdata = estatus_i;
      CsrMcause:    rdata = mcause_i;
      CsrFlags:     rdata = CsrW'(flags_q);
      CsrScratch:   rdata = scratch_q;
      CsrFrm:       rdata = CsrW'(frm_q);
      CsrLs0:       rdata = ls_q[0];
      CsrLe0:       rdata = le_q[0];
      CsrLc0:       rdata = CsrW'(lc_q[0]);
      CsrLs1:       rdata = ls_q[1];
      CsrLe1:       rdata = le_q[1];
      CsrLc1:       rdata = CsrW'(lc_q[1]);
      CsrTrfOpen:   rdata = CsrW'(trf_open_i);
      CsrCycle:     rdata = cycle_q[31:0];
      CsrCycleh:    rdata = cycle_q[63:32];
      CsrRetired:   rdata = retired_q;
      CsrStallBank: rdata = bank_stall_q;
      CsrEccCount:  rdata = ecc_count_q;
      default:      rdata = vote_hit_i ? CsrW'(vote_rdata_i) : '0;
    endcase
  end

  // Decode and the debug port turn an undefined, read-only or privileged
  // access away, so a write that reaches here is allowed.
  assign write_ok = write_i;
  assign write_now = write_ok && (commit_i || debug_i);
  assign rdata_o = Xlen'(rdata | ext_rdata_i);

  assign exc_we_o.status = write_now && addr_i == CsrStatus;
  assign exc_we_o.epc = write_now && addr_i == CsrEpc;
  assign exc_we_o.cause = write_now && addr_i == CsrCause;
  assign exc_we_o.tval = write_now && addr_i == CsrTval;
  assign exc_we_o.estatus = write_now && addr_i == CsrEstatus;

  // LOOP REGISTERS
  // The loop state after a committed bundle is its own fetch snapshot, then
  // its LOOP setup or CSR write. A redirect loads fetch from the same values.
  // Without a bundle the registers keep their state apart from a debug write.
  always_comb begin
    ls_d = ls_q;
    le_d = le_q;
    lc_d = debug_i ? lc_q : loop_cnt_i;
    if (loop_setup_i && !debug_i) begin
      ls_d[loop_idx_i] = fall_pc_i;
      le_d[loop_idx_i] = pc_i + (PcW'(loop_end_i) << 1);
      lc_d[loop_idx_i] = loop_reg_i ? wdata[LoopCntW-1:0] : loop_count_i;
      if (lc_d[loop_idx_i] == '0) lc_d[loop_idx_i] = LoopCntW'(1);
    end
    if (write_ok) begin
      unique case (addr_i)
        CsrLs0:  ls_d[0] = wdata;
        CsrLe0:  le_d[0] = wdata;
        CsrLc0:  lc_d[0] = wdata[LoopCntW-1:0];
        CsrLs1:  ls_d[1] = wdata;
        CsrLe1:  le_d[1] = wdata;
        CsrLc1:  lc_d[1] = wdata[LoopCntW-1:0];
        default: ;
      endcase
    end
  end

  always_comb begin
    loop_o.keep_lines  = 1'b0;
    loop_o.load_bounds = '1;
    if (trap_i) begin
      loop_o.start_pc = ls_q;
      loop_o.end_pc   = le_q;
      loop_o.count    = trap_instr_i ? loop_cnt_i : lc_q;
    end else begin
      loop_o.start_pc = ls_d;
      loop_o.end_pc   = le_d;
      loop_o.count    = lc_d;
    end
  end

  // WRITES ON COMMIT
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tvec_q    <= '0;
      flags_q   <= '0;
      frm_q     <= '0;
      scratch_q <= '0;
      ls_q      <= '0;
      le_q      <= '0;
      lc_q      <= '0;
    end else if (commit_i || write_now) begin
      if (write_now && addr_i == CsrTvec) tvec_q <= wdata[PcW-1:1];
      if (write_now && addr_i == CsrScratch) scratch_q <= wdata;
      if (write_now && addr_i == CsrFrm) frm_q <= wdata[FrmCsrW-1:0];
      if (write_now && addr_i == CsrFlags) begin
        flags_q <= (wdata[FlagW-1:0] | (commit_i ? flags_i : '0)) & StickyFlagMask;
      end else if (commit_i) begin
        flags_q <= flags_q | (flags_i & StickyFlagMask);
      end
      ls_q <= ls_d;
      le_q <= le_d;
      lc_q <= lc_d;
    end else if (trap_i && trap_instr_i) begin
      lc_q <= loop_cnt_i;
    end
  end

  // COUNTERS
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle_q      <= '0;
      retired_q    <= '0;
      bank_stall_q <= '0;
      ecc_count_q  <= '0;
    end else begin
      cycle_q      <= cycle_q + 64'd1;
      retired_q    <= retired_q + CsrW'(commit_i);
      bank_stall_q <= bank_stall_q + CsrW'(bank_stall_i);
      ecc_count_q  <= ecc_count_q + CsrW'(ecc_fix_i[0]) + CsrW'(ecc_fix_i[1]) + CsrW'(ecc_fix_i[2]);
    end
  end

  assign tvec_o  = {tvec_q, 1'b0};
  assign frm_o   = frm_q;
  assign cycle_o = cycle_q[31:0];

endmodule
