// Self-checking testbench of nd_mem against a memory and pointer model written from doc/.

`define ND_RAM(B, H) dut.u_dtcm.g_bank[B].u_bank.g_half[H].u_ram.mem_q

module tb_dtcm;
  import nd_pkg::*;

  // MEMORY MAP OF THE TEST
  localparam logic [31:0] RegionA = 32'h0002_0000;  // core loads and stores, DMA reads
  localparam logic [31:0] RegionB = 32'h0002_0400;  // core stores, DMA reads and writes
  localparam int unsigned RegionBytes = 32'h400;
  localparam logic [31:0] ExtBase = 32'h8000_0000;
  localparam logic [31:0] ExtErrBase = 32'h8000_0f00;  // the device answers with an error here
  localparam int unsigned Dwords = DtcmBytes / 8;
  localparam int unsigned Timeout = 20000;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic core_rst_n = 1'b1;  // the soft reset, ANDed with rst_n as at the top
  logic ecc_fix;
  logic sb_empty;

  always #5 clk = ~clk;

  nd_lsu_if lsu ();
  nd_tcm_if dma ();
  nd_tcm_if dbg ();
  nd_ext_if ext ();

  nd_mem dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .core_rst_ni (rst_n && core_rst_n),
      .lsu         (lsu.lsu),
      .dma         (dma.mem),
      .dbg_tcm     (dbg.mem),
      .ext         (ext.host),
      .mpu_cfg_i   ('0),
      .supervisor_i(1'b1),
      .ecc_fix_o   (ecc_fix),
      .sb_empty_o  (sb_empty)
  );

  // WATCHPOINTS AND DEBUG POINTER ACCESS
  watch_cfg_t  [NumWatch-1:0] watch_cfg = '0;
  logic                       watch_check = 1'b0;  // compare the C-stage hits at commit
  int unsigned                watch_hits = 0;
  int unsigned                watch_misses = 0;
  logic                       dbg_req = 1'b0;
  logic                       dbg_we = 1'b0;
  logic        [         4:0] dbg_idx = '0;
  logic        [        31:0] dbg_wdata = '0;

  assign lsu.watch_cfg = watch_cfg;
  assign lsu.dbg_ptr_req = dbg_req;
  assign lsu.dbg_ptr_we = dbg_we;
  assign lsu.dbg_ptr_idx = dbg_idx;
  assign lsu.dbg_ptr_wdata = dbg_wdata;

  // No vote runs here, so no third generation is requested.
  assign lsu.third_req = 1'b0;
  assign lsu.third_access = '0;
  assign lsu.third_slot = '0;
  assign lsu.third_chk = 1'b0;

  // BUNDLES
  typedef struct packed {
    logic                               valid;
    logic [31:0]                        id;
    lop_t [NumLslots-1:0]               op;
    logic [NumLslots-1:0][63:0]         wdata;
    cause_e                             expect_cause;
    mcause_e                            expect_mcause;
    logic [NumLslots-1:0][63:0]         res;
    logic [NumLslots-1:0][63:0]         res_e4;
    logic [NumLslots-1:0]               rdy;
    logic [NumLslots-1:0][NumWatch-1:0] watch;          // c_watch seen at C
    gen_c_t [NumLslots-1:0]             gen;            // c_gen seen at C
    logic [NumLslots-1:0]               forced;         // one generator copy is forced
    logic [63:0]                        force_value;
  } bundle_t;

  bundle_t prog_q[$];
  bundle_t r_b, e1_b, e2_b, e3_b, e4_b, c_b, w_b;
  int unsigned next_id = 1;
  int unsigned bubble_pct = 10;

  // RESULTS
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned cases_passed = 0;
  int unsigned cases_failed = 0;
  int unsigned traps = 0;
  int unsigned committed = 0;
  int unsigned fix_pulses = 0;
  int unsigned store_ecc_pulses = 0;
  int unsigned stall_e1_cycles = 0;
  int unsigned bank_stall_cycles = 0;
  int unsigned sb_full_cycles = 0;
  int unsigned room_stall_cycles = 0;
  int unsigned forwarded_loads = 0;
  int unsigned late_pointer_reads = 0;
  int unsigned aged_dma_grants = 0;
  int unsigned cycle_count = 0;
  int unsigned locked_cycles = 0;
  int unsigned shared_reads = 0;
  int unsigned load_wait[NumLslots] = '{default: 0};
  int unsigned dma_wait = 0;
  int unsigned max_load_wait = 0;
  int unsigned max_dma_wait = 0;
  cause_e last_cause;
  mcause_e last_mcause;
  logic [31:0] last_tval;

  function automatic void check(logic ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 40) begin
        $display("%0t ERROR %s", $time, what);
      end
    end
  endfunction

  // OPERATION BUILDERS
  function automatic lop_t op_nop();
    lop_t op;
    op = '0;
    op.valid = 1'b1;
    op.opcode = OpLnop;
    return op;
  endfunction

  function automatic lop_t op_mem(lop_e opcode, lsize_e size, logic uns, logic [2:0] ptr,
                                  amode_e amode, logic [15:0] offset, logic [2:0] mod_idx,
                                  logic circ);
    lop_t op;
    op = '0;
    op.valid = 1'b1;
    op.opcode = opcode;
    op.reg_idx = 6'(2 * $urandom_range(1, 30));
    op.ptr = ptr;
    op.size = size;
    op.uns = uns;
    op.amode = amode;
    op.circ = circ;
    op.mod_idx = mod_idx;
    op.offset = offset;
    op.wr_reg = opcode == OpLd;
    op.wr_pair = opcode == OpLd && size == SizeD;
    op.rd_reg = opcode == OpSt;
    op.rd_pair = opcode == OpSt && size == SizeD;
    return op;
  endfunction

  function automatic lop_t op_pseti(pkind_e kind, logic [2:0] idx, logic [31:0] value);
    lop_t op;
    op = '0;
    op.valid = 1'b1;
    op.opcode = OpPseti;
    op.kind = kind;
    op.kind_idx = idx;
    op.imm32 = value;
    return op;
  endfunction

  function automatic lop_t op_pset(pkind_e kind, logic [2:0] idx);
    lop_t op;
    op = '0;
    op.valid = 1'b1;
    op.opcode = OpPset;
    op.kind = kind;
    op.kind_idx = idx;
    op.reg_idx = 6'($urandom_range(1, 63));
    op.rd_reg = 1'b1;
    return op;
  endfunction

  function automatic lop_t op_pget(pkind_e kind, logic [2:0] idx);
    lop_t op;
    op = '0;
    op.valid = 1'b1;
    op.opcode = OpPget;
    op.kind = kind;
    op.kind_idx = idx;
    op.reg_idx = 6'($urandom_range(1, 63));
    op.wr_reg = 1'b1;
    return op;
  endfunction

  function automatic bundle_t bundle(lop_t op0, lop_t op1, logic [63:0] data0 = 64'h0,
                                     logic [63:0] data1 = 64'h0, lop_t op2 = '0,
                                     logic [63:0] data2 = 64'h0);
    bundle_t b;
    b = '0;
    b.valid = 1'b1;
    b.op[0] = op0;
    b.op[1] = op1;
    b.wdata[0] = data0;
    b.wdata[1] = data1;
    b.op[2] = op2;
    b.wdata[2] = data2;
    b.expect_cause = CauseNone;
    b.expect_mcause = McNone;
    return b;
  endfunction

  // REFERENCE MODEL
  // Pointer registers are indexed {kind, index}; memory is byte wide. Everything follows the
  // load-store syllable description and the memory notes, not the RTL.
  logic [31:0] m_ptr[32];
  logic [31:0] g_ptr[32];  // generator view, in issue order
  logic [7:0] m_mem[DtcmBytes];
  logic [7:0] m_ext[logic [31:0]];
  logic [7:0] dev_ext[logic [31:0]];
  logic [1:0] poison[int unsigned];  // halves holding an injected double error
  logic touched[int unsigned];  // DTCM doublewords written by committed core stores
  int unsigned expect_store_errs = 0;

  function automatic int unsigned preg(pkind_e kind, logic [2:0] idx);
    return {kind, idx};
  endfunction

  function automatic int unsigned size_bytes(lsize_e size);
    return 1 << size;
  endfunction

  function automatic logic [31:0] wrap(logic [31:0] sum, logic [31:0] base, logic [31:0] len);
    if (len == 0) return sum;
    if (sum >= base + len) return sum - len;
    if (sum < base) return sum + len;
    return sum;
  endfunction

  typedef struct packed {
    logic        mem;
    logic [31:0] addr;
    logic        upd;
    logic [4:0]  upd_reg;
    logic [31:0] upd_data;
  } eff_t;

  function automatic eff_t effect(lop_t op, logic [63:0] wdata, logic [31:0] ptrs[32]);
    eff_t e;
    logic [31:0] p;
    logic [31:0] step;
    logic [31:0] sum;
    e = '0;
    if (!op.valid) return e;
    unique case (op.opcode)
      OpLd, OpSt: begin
        e.mem = 1'b1;
        p = ptrs[preg(PkPtr, op.ptr)];
        step = (op.amode == AmOffset || op.amode == AmPostImm) ? {{16{op.offset[15]}}, op.offset}
                                                               : ptrs[preg(PkMod, op.mod_idx)];
        sum = p + step;
        e.addr = (op.amode == AmOffset || op.amode == AmIndex) ? sum : p;
        if (op.amode == AmPostImm || op.amode == AmPostMod) begin
          e.upd = 1'b1;
          e.upd_reg = 5'(preg(PkPtr, op.ptr));
          e.upd_data = op.circ ? wrap(sum, ptrs[preg(PkBase, op.ptr)], ptrs[preg(PkLen, op.ptr)]) :
              sum;
        end
      end
      OpPset: begin
        e.upd = 1'b1;
        e.upd_reg = 5'(preg(op.kind, op.kind_idx));
        e.upd_data = wdata[31:0];
      end
      OpPseti: begin
        e.upd = 1'b1;
        e.upd_reg = 5'(preg(op.kind, op.kind_idx));
        e.upd_data = op.imm32;
      end
      default: ;
    endcase
    return e;
  endfunction

  // {updated pointer, address} of an LD or ST, the value both generator copies must give
  function automatic logic [63:0] gen_expect(lop_t op, logic [31:0] ptrs[32]);
    logic [31:0] p;
    logic [31:0] step;
    logic [31:0] sum;
    logic [31:0] addr;
    p = ptrs[preg(PkPtr, op.ptr)];
    step = (op.amode == AmOffset || op.amode == AmPostImm) ? {{16{op.offset[15]}}, op.offset} :
        ptrs[preg(PkMod, op.mod_idx)];
    sum = p + step;
    addr = (op.amode == AmOffset || op.amode == AmIndex) ? sum : p;
    if (op.circ) sum = wrap(sum, ptrs[preg(PkBase, op.ptr)], ptrs[preg(PkLen, op.ptr)]);
    return {sum, addr};
  endfunction

  // Generator results at C. An unforced access must show two equal copies of the reference
  // value, and a forced one the forced value in the copy that was forced and the reference
  // in the copy the access used.
  function automatic void check_gen(bundle_t b);
    for (int s = 0; s < NumLslots; s++) begin
      lop_t op;
      logic [63:0] expected;
      op = b.op[s];
      if (op.valid && op.opcode inside {OpLd, OpSt}) begin
        expected = gen_expect(op, m_ptr);
        check(b.gen[s].valid && b.gen[s].agu_err == op.agu_err && b.gen[s].chk_err == op.chk_err,
              $sformatf(
              "bundle %0d L%0d generator report: valid %0d marks %0d%0d",
              b.id,
              s,
              b.gen[s].valid,
              b.gen[s].agu_err,
              b.gen[s].chk_err
              ));
        if (!b.forced[s]) begin
          check(!b.gen[s].diff && b.gen[s].agu_value == expected && b.gen[s].chk_value == expected,
                $sformatf(
                "bundle %0d L%0d generators: diff %0d AGU %h checker %h, expected %h",
                b.id,
                s,
                b.gen[s].diff,
                b.gen[s].agu_value,
                b.gen[s].chk_value,
                expected
                ));
        end else if (op.agu_err) begin
          check(
              b.gen[s].diff && b.gen[s].agu_value == b.force_value &&
                    b.gen[s].chk_value == expected,
              $sformatf(
              "bundle %0d L%0d forced AGU: diff %0d AGU %h checker %h, expected %h",
              b.id,
              s,
              b.gen[s].diff,
              b.gen[s].agu_value,
              b.gen[s].chk_value,
              expected
              ));
        end else begin
          check(
              b.gen[s].diff && b.gen[s].agu_value == expected &&
                    b.gen[s].chk_value == b.force_value,
              $sformatf(
              "bundle %0d L%0d forced checker: diff %0d AGU %h checker %h, expected %h",
              b.id,
              s,
              b.gen[s].diff,
              b.gen[s].agu_value,
              b.gen[s].chk_value,
              expected
              ));
        end
      end else begin
        check(!b.gen[s].valid, $sformatf(
              "bundle %0d L%0d generator report without an access", b.id, s));
      end
    end
  endfunction

  function automatic logic in_dtcm(logic [31:0] addr);
    return addr >= DtcmBase && addr < DtcmBase + DtcmBytes;
  endfunction

  function automatic logic [7:0] ext_init(logic [31:0] addr);
    return addr[7:0] ^ addr[15:8] ^ 8'h5a;
  endfunction

  function automatic logic [7:0] m_read_byte(logic [31:0] addr);
    if (in_dtcm(addr)) return m_mem[addr-DtcmBase];
    if (m_ext.exists(addr)) return m_ext[addr];
    return ext_init(addr);
  endfunction

  function automatic void m_write_byte(logic [31:0] addr, logic [7:0] value);
    if (in_dtcm(addr)) m_mem[addr-DtcmBase] = value;
    else m_ext[addr] = value;
  endfunction

  function automatic logic [63:0] m_load(logic [31:0] addr, lsize_e size, logic uns);
    logic [63:0] raw;
    raw = '0;
    for (int i = 0; i < size_bytes(size); i++) begin
      raw[8*i+:8] = m_read_byte(addr + i);
    end
    unique case (size)
      SizeB:   return {32'h0, {24{!uns && raw[7]}}, raw[7:0]};
      SizeH:   return {32'h0, {16{!uns && raw[15]}}, raw[15:0]};
      SizeW:   return {32'h0, raw[31:0]};
      default: return raw;
    endcase
  endfunction

  function automatic void apply_ptrs(bundle_t b, ref logic [31:0] ptrs[32]);
    eff_t e[NumLslots];
    for (int s = 0; s < NumLslots; s++) e[s] = effect(b.op[s], b.wdata[s], ptrs);
    for (int s = 0; s < NumLslots; s++) begin
      if (e[s].upd) ptrs[e[s].upd_reg] = e[s].upd_data;
    end
  endfunction

  // WATCHPOINT MATCHES OF A COMMITTING BUNDLE
  function automatic void check_watch(bundle_t b, eff_t e[NumLslots]);
    for (int s = 0; s < NumLslots; s++) begin
      for (int w = 0; w < NumWatch; w++) begin
        logic kind_ok;
        logic expect_hit;
        kind_ok = (b.op[s].opcode == OpLd && watch_cfg[w].load) ||
            (b.op[s].opcode == OpSt && watch_cfg[w].store);
        expect_hit = e[s].mem && kind_ok &&
            ((e[s].addr ^ watch_cfg[w].addr) & watch_cfg[w].mask) == 32'h0;
        if (expect_hit) watch_hits++;
        else if (e[s].mem) watch_misses++;
        check(b.watch[s][w] == expect_hit, $sformatf(
              "bundle %0d L%0d address %h watchpoint %0d: hit %0d, expected %0d",
              b.id,
              s,
              e[s].addr,
              w,
              b.watch[s][w],
              expect_hit
              ));
      end
    end
  endfunction

  // COMMIT OF ONE BUNDLE AT W
  task automatic model_commit(bundle_t b);
    eff_t e[NumLslots];
    logic [63:0] expect_value;
    logic [63:0] lanes;
    logic [7:0] strb;
    committed++;
    check(b.expect_cause == CauseNone, $sformatf("bundle %0d committed, a trap was expected", b.id
          ));
    for (int s = 0; s < NumLslots; s++) e[s] = effect(b.op[s], b.wdata[s], m_ptr);
    if (watch_check) check_watch(b, e);
    check_gen(b);
    for (int s = 0; s < NumLslots; s++) begin
      lop_t op;
      op = b.op[s];
      // loads and PGET
      if (op.valid && op.opcode == OpLd) begin
        expect_value = m_load(e[s].addr, op.size, op.uns);
        if (op.size != SizeD) begin
          check(b.res[s][31:0] == expect_value[31:0], $sformatf(
                "bundle %0d L%0d load %h: got %h, expected %h",
                b.id,
                s,
                e[s].addr,
                b.res[s][31:0],
                expect_value[31:0]
                ));
        end else begin
          check(b.res[s] == expect_value, $sformatf(
                "bundle %0d L%0d load %h: got %h, expected %h",
                b.id,
                s,
                e[s].addr,
                b.res[s],
                expect_value
                ));
        end
        if (in_dtcm(e[s].addr)) begin
          check(b.rdy[s] && b.res_e4[s] == b.res[s], $sformatf(
                "bundle %0d L%0d load not final in E4", b.id, s));
        end
      end
      if (op.valid && op.opcode == OpPget) begin
        check(b.res[s][31:0] == m_ptr[preg(op.kind, op.kind_idx)] && b.rdy[s], $sformatf(
              "bundle %0d L%0d PGET got %h, expected %h",
              b.id,
              s,
              b.res[s][31:0],
              m_ptr[preg(
                  op.kind, op.kind_idx
              )]
              ));
      end
      // store trace
      if (op.valid && op.opcode == OpSt) begin
        strb  = 8'((1 << size_bytes(op.size)) - 1) << e[s].addr[2:0];
        lanes = b.wdata[s] << (8 * e[s].addr[2:0]);
        for (int i = 0; i < 8; i++) if (!strb[i]) lanes[8*i+:8] = 8'h00;
        check(
            lsu.w_store[s].valid && lsu.w_store[s].addr == {e[s].addr[31:3], 3'b000} &&
              lsu.w_store[s].strb == strb && lsu.w_store[s].data == lanes,
            $sformatf("bundle %0d L%0d store trace", b.id, s));
      end else begin
        check(!lsu.w_store[s].valid, $sformatf("bundle %0d L%0d unexpected store trace", b.id, s));
      end
      // pointer trace
      if (e[s].upd) begin
        check(
            lsu.w_ptr[s].valid && {lsu.w_ptr[s].kind, lsu.w_ptr[s].idx} == e[s].upd_reg &&
              lsu.w_ptr[s].data == e[s].upd_data,
            $sformatf(
            "bundle %0d L%0d pointer %0d: got %h, expected %h",
            b.id,
            s,
            e[s].upd_reg,
            lsu.w_ptr[s].data,
            e[s].upd_data
            ));
      end else begin
        check(!lsu.w_ptr[s].valid, $sformatf("bundle %0d L%0d unexpected pointer write", b.id, s));
      end
    end
    // Slot order, so the highest slot keeps a byte that several store. A partial store onto a
    // half with an uncorrectable error is dropped whole and reported.
    for (int s = 0; s < NumLslots; s++) begin
      if (b.op[s].valid && b.op[s].opcode == OpSt) begin
        int unsigned dword;
        logic [1:0] bad;
        logic [1:0] partial;
        strb = 8'((1 << size_bytes(b.op[s].size)) - 1) << e[s].addr[2:0];
        dword = (e[s].addr - DtcmBase) >> 3;
        bad = (in_dtcm(e[s].addr) && poison.exists(dword)) ? poison[dword] : 2'b00;
        partial[0] = strb[3:0] != 4'h0 && strb[3:0] != 4'hf;
        partial[1] = strb[7:4] != 4'h0 && strb[7:4] != 4'hf;
        if ((partial & bad) != 2'b00) begin
          expect_store_errs++;
        end else begin
          for (int i = 0; i < size_bytes(b.op[s].size); i++) begin
            m_write_byte(e[s].addr + i, b.wdata[s][8*i+:8]);
          end
          if (in_dtcm(e[s].addr)) begin
            touched[dword] = 1'b1;
            if (poison.exists(dword)) begin
              if (strb[3:0] == 4'hf) bad[0] = 1'b0;
              if (strb[7:4] == 4'hf) bad[1] = 1'b0;
              poison[dword] = bad;
            end
          end
        end
      end
    end
    for (int s = 0; s < NumLslots; s++) begin
      if (e[s].upd) m_ptr[e[s].upd_reg] = e[s].upd_data;
    end
  endtask

  // TRAPS AT C
  function automatic int unsigned rank(cause_e cause);
    unique case (cause)
      CauseMcheck: return 0;
      CauseFetchAccess: return 1;
      CauseIllegal: return 2;
      CauseSchedule: return 3;
      CauseMisaligned: return 4;
      CauseAccess: return 5;
      CauseBusError: return 6;
      default: return 7;
    endcase
  endfunction

  logic flush;
  always_comb begin
    flush = 1'b0;
    for (int s = 0; s < NumLslots; s++) flush |= c_b.valid && lsu.exc_c[s].valid;
  end

  // The highest-ranked cause wins, and among equal causes the lowest slot.
  task automatic take_trap(bundle_t b);
    exc_t win;
    win = '0;
    for (int s = 0; s < NumLslots; s++) begin
      if (lsu.exc_c[s].valid && (!win.valid || rank(lsu.exc_c[s].cause) < rank(win.cause))) begin
        win = lsu.exc_c[s];
      end
    end
    traps++;
    last_cause  = win.cause;
    last_mcause = win.mcause;
    last_tval   = win.tval;
    check(
        win.cause == b.expect_cause && (win.cause != CauseMcheck || win.mcause == b.expect_mcause),
        $sformatf(
        "bundle %0d trapped with cause %0d mcause %0d, expected %0d/%0d",
        b.id,
        win.cause,
        win.mcause,
        b.expect_cause,
        b.expect_mcause
        ));
  endtask

  // PIPELINE CONTROL AS THE CORE DRIVES IT
  assign lsu.r_valid = r_b.valid;
  assign lsu.r_op = r_b.valid ? r_b.op : '0;
  assign lsu.e1_wdata = e1_b.wdata;

  // The checkers decode the raw syllables, so R also carries them, encoded from the fields.
  function automatic logic [SylW-1:0] encode_syl(lop_t op, int unsigned slot);
    logic [SylW-1:0] syl;
    syl = '0;
    if (!op.valid) return syl;
    syl[SlotLsb+:SlotIdW] = ls_slot_code(slot);
    syl[OpcodeLsb+:OpcodeW] = op.opcode;
    syl[LRegLsb+:6] = op.reg_idx;
    syl[LPtrLsb+:PtrIdxW] = op.ptr;
    syl[LSizeLsb+:2] = op.size;
    syl[LUnsBit] = op.uns;
    syl[LModeLsb+:2] = op.amode;
    syl[LCircBit] = op.circ;
    syl[LModLsb+:PtrIdxW] = op.mod_idx;
    syl[LOffLsb+:16] = op.offset;
    return syl;
  endfunction

  always_comb begin
    for (int s = 0; s < NumLslots; s++) lsu.r_syl[s] = r_b.valid ? encode_syl(r_b.op[s], s) : '0;
  end
  assign lsu.en_c  = !lsu.stall_c || flush;
  assign lsu.en_e4 = lsu.en_c;
  assign lsu.en_e3 = lsu.en_c;
  assign lsu.en_e2 = lsu.en_c;  // loads a bubble while E1 is held
  // The core also holds E1 on its own, for example while an operand waits for an external load.
  logic core_hold = 1'b0;
  int unsigned core_hold_pct = 5;

  assign lsu.en_e1 = (!lsu.stall_c && !lsu.stall_e1 && !core_hold) || flush;
  assign lsu.v_e1 = e1_b.valid;
  assign lsu.v_e2 = e2_b.valid;
  assign lsu.v_e3 = e3_b.valid;
  assign lsu.v_e4 = e4_b.valid;
  assign lsu.v_c = c_b.valid;
  assign lsu.v_w = w_b.valid;
  assign lsu.flush = flush;
  assign lsu.c_ext_go = c_b.valid && !flush;

  function automatic bundle_t next_bundle();
    bundle_t b;
    b = '0;
    if (prog_q.size() != 0 && $urandom_range(99) >= bubble_pct) begin
      b = prog_q.pop_front();
    end
    return b;
  endfunction

  // Pointers predicted for bundles not yet issued follow the committed state after a trap.
  function automatic void resync_generator();
    g_ptr = m_ptr;
    foreach (prog_q[i]) apply_ptrs(prog_q[i], g_ptr);
  endfunction

  function automatic void push_bundle(bundle_t b);
    b.id = next_id++;
    apply_ptrs(b, g_ptr);
    prog_q.push_back(b);
  endfunction

  // DMA BUS-FUNCTIONAL MODEL
  typedef struct packed {
    logic        read;
    logic [63:0] data;
    logic [7:0]  keep;  // bytes of the read that are compared
    logic        err;
  } dma_expect_t;

  dma_expect_t        dma_q                                                        [$];
  time                dma_write_time                                               [int unsigned];
  int unsigned        dma_rate = 0;  // percent of idle cycles that start a request
  int                 dma_pin_bank = -1;
  int unsigned        dma_done = 0;
  logic               dma_directed = 1'b0;
  logic               dma_req_q = 1'b0;
  logic               dma_we_q;
  logic        [31:0] dma_addr_q;
  logic        [63:0] dma_wdata_q;
  logic        [ 7:0] dma_strb_q;

  assign dma.req = dma_req_q;
  assign dma.we = dma_we_q;
  assign dma.addr = dma_addr_q;
  assign dma.wdata = dma_wdata_q;
  assign dma.strb = dma_strb_q;

  function automatic logic [63:0] m_dword(int unsigned dword);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) value[8*i+:8] = m_mem[8*dword+i];
    return value;
  endfunction

  function automatic logic [7:0] random_strb();
    unique case ($urandom_range(
        3
    ))
      0: return 8'hff;
      1: return 8'h0f << (4 * $urandom_range(1));
      2: return 8'(1 << $urandom_range(7));
      default: return 8'($urandom_range(255));
    endcase
  endfunction

  // Every input of the DUT that the clocked process drives changes with a nonblocking assignment.
  task automatic dma_random();
    logic [31:0] offset;
    logic we;
    we = 1'($urandom_range(1));
    offset = (we || $urandom_range(1) == 1) ? RegionB - DtcmBase : RegionA - DtcmBase;
    offset = offset + 8 * $urandom_range(RegionBytes / 8 - 1);
    if (dma_pin_bank >= 0) offset[5:3] = 3'(dma_pin_bank);
    dma_we_q <= we;
    dma_addr_q <= offset;
    dma_wdata_q <= {$urandom, $urandom};
    dma_strb_q <= random_strb();
    dma_req_q <= 1'b1;
  endtask

  // Writes land in the model at their grant, reads expect the model at their grant.
  // A debug read reports only the halves it strobes (both without strobes), a DMA read both.
  function automatic dma_expect_t tcm_grant(logic we, int unsigned dword, logic [63:0] wdata,
                                            logic [7:0] strb, logic strobed_read = 1'b0);
    logic [1:0] halves;
    logic [1:0] bad;
    logic [1:0] partial;
    dma_expect_t x;
    bad = poison.exists(dword) ? poison[dword] : 2'b00;
    x   = '0;
    if (we) begin
      dma_write_time[dword] = $time;
      partial[0] = strb[3:0] != 4'h0 && strb[3:0] != 4'hf;
      partial[1] = strb[7:4] != 4'h0 && strb[7:4] != 4'hf;
      x.err = (partial & bad) != 2'b00;
      if (!x.err) begin
        for (int i = 0; i < 8; i++) if (strb[i]) m_mem[8*dword+i] = wdata[8*i+:8];
        if (strb[3:0] == 4'hf) bad[0] = 1'b0;
        if (strb[7:4] == 4'hf) bad[1] = 1'b0;
        if (poison.exists(dword)) poison[dword] = bad;
      end
    end else begin
      halves = 2'b11;
      if (strobed_read && strb != 8'h00) halves = {|strb[7:4], |strb[3:0]};
      x.read = 1'b1;
      x.data = m_dword(dword);
      x.keep = {{4{halves[1]}}, {4{halves[0]}}};
      x.err  = (bad & halves) != 2'b00;
    end
    return x;
  endfunction

  function automatic void tcm_response(string port, ref dma_expect_t pending[$], input logic err,
                                       input logic [63:0] rdata);
    dma_expect_t x;
    check(pending.size() != 0, $sformatf("%s response without a request", port));
    if (pending.size() != 0) begin
      x = pending.pop_front();
      check(err == x.err, $sformatf("%s error flag %0d, expected %0d", port, err, x.err));
      if (x.read && !x.err) begin
        for (int i = 0; i < 8; i++) begin
          if (!x.keep[i]) begin
            rdata[8*i+:8]  = 8'h00;
            x.data[8*i+:8] = 8'h00;
          end
        end
        check(rdata == x.data, $sformatf("%s read got %h, expected %h", port, rdata, x.data));
      end
    end
  endfunction

  task automatic dma_step();
    if (dma.req && dma.gnt) begin
      dma_q.push_back(tcm_grant(dma.we, dma.addr[16:3], dma.wdata, dma.strb));
      dma_done++;
      dma_req_q <= 1'b0;
      if (!dma_directed && dma_rate != 0 && $urandom_range(99) < dma_rate) begin
        dma_random();
      end
    end else if (!dma_req_q && !dma_directed && dma_rate != 0 && $urandom_range(
            99
        ) < dma_rate) begin
      dma_random();
    end
    if (dma.rsp_valid) tcm_response("DMA", dma_q, dma.rsp_err, dma.rsp_rdata);
  endtask

  task automatic dma_access(logic we, logic [31:0] offset, logic [63:0] data, logic [7:0] strb);
    int unsigned cycles = 0;
    dma_directed = 1'b1;
    @(negedge clk);
    while (dma_req_q && cycles < Timeout) begin
      @(negedge clk);
      cycles++;
    end
    dma_we_q = we;
    dma_addr_q = offset;
    dma_wdata_q = data;
    dma_strb_q = strb;
    dma_req_q = 1'b1;
    @(negedge clk);
    while (dma_req_q && cycles < Timeout) begin
      @(negedge clk);
      cycles++;
    end
    check(!dma_req_q, "directed DMA access never granted");
    dma_req_q = 1'b0;
    dma_directed = 1'b0;
  endtask

  // DEBUG REQUESTER
  // The debug unit writes whole 32-bit halves. dbg_any_strb also sends the strobes of the DMA
  // model, which the port must handle the same way.
  dma_expect_t        dbg_q                [$];
  int unsigned        dbg_rate = 0;
  int                 dbg_pin_bank = -1;
  int unsigned        dbg_done = 0;
  logic               dbg_directed = 1'b0;
  logic               dbg_any_strb = 1'b0;
  logic               dbg_req_q = 1'b0;
  logic               dbg_we_q;
  logic        [31:0] dbg_addr_q;
  logic        [63:0] dbg_wdata_q;
  logic        [ 7:0] dbg_strb_q;
  int unsigned        dbg_wait = 0;
  int unsigned        max_dbg_wait = 0;
  int unsigned        aged_dbg_grants = 0;
  int unsigned        dbg_buffer_waits = 0;
  logic               dbg_sb_wait_q = 1'b0;

  assign dbg.req = dbg_req_q;
  assign dbg.we = dbg_we_q;
  assign dbg.addr = dbg_addr_q;
  assign dbg.wdata = dbg_wdata_q;
  assign dbg.strb = dbg_strb_q;

  function automatic logic [7:0] dbg_strb(logic [31:0] offset);
    if (dbg_any_strb && $urandom_range(1) == 0) return random_strb();
    return offset[2] ? 8'hf0 : 8'h0f;
  endfunction

  // Reads cover both regions, writes stay in region B as the DMA's do.
  task automatic dbg_random();
    logic [31:0] offset;
    logic we;
    we = 1'($urandom_range(1));
    offset = (we || $urandom_range(1) == 1) ? RegionB - DtcmBase : RegionA - DtcmBase;
    offset = offset + 4 * $urandom_range(RegionBytes / 4 - 1);
    if (dbg_pin_bank >= 0) offset[5:3] = 3'(dbg_pin_bank);
    dbg_we_q <= we;
    dbg_addr_q <= offset;
    dbg_wdata_q <= {$urandom, $urandom};
    dbg_strb_q <= dbg_strb(offset);
    dbg_req_q <= 1'b1;
  endtask

  task automatic dbg_step();
    if (dbg.req && dbg.gnt) begin
      dbg_q.push_back(tcm_grant(dbg.we, dbg.addr[16:3], dbg.wdata, dbg.strb, 1'b1));
      dbg_done++;
      dbg_req_q <= 1'b0;
      if (!dbg_directed && dbg_rate != 0 && $urandom_range(99) < dbg_rate) begin
        dbg_random();
      end
    end else if (!dbg_req_q && !dbg_directed && dbg_rate != 0 && $urandom_range(
            99
        ) < dbg_rate) begin
      dbg_random();
    end
    if (dbg.rsp_valid) tcm_response("debug", dbg_q, dbg.rsp_err, dbg.rsp_rdata);
  endtask

  // With at_once the request starts in the current cycle, which must find the port idle.
  task automatic dbg_access(logic we, logic [31:0] offset, logic [31:0] data,
                            logic [7:0] strb = 8'h00, logic at_once = 1'b0);
    int unsigned cycles = 0;
    dbg_directed = 1'b1;
    if (!at_once) @(negedge clk);
    while (dbg_req_q && cycles < Timeout) begin
      @(negedge clk);
      cycles++;
    end
    dbg_we_q = we;
    dbg_addr_q = {offset[31:2], 2'b00};
    dbg_wdata_q = {data, data};
    dbg_strb_q = strb != 8'h00 ? strb : (offset[2] ? 8'hf0 : 8'h0f);
    dbg_req_q = 1'b1;
    @(negedge clk);
    while (dbg_req_q && cycles < Timeout) begin
      @(negedge clk);
      cycles++;
    end
    check(!dbg_req_q, "directed debug access never granted");
    dbg_req_q = 1'b0;
    dbg_directed = 1'b0;
  endtask

  // EXTERNAL DEVICE
  logic               ext_ack_q = 1'b0;
  logic               ext_busy = 1'b0;
  int unsigned        ext_delay;
  logic               ext_rsp_q = 1'b0;
  logic        [63:0] ext_rdata_q;
  logic               ext_err_q;
  logic               ext_pend_we;
  logic        [31:0] ext_pend_addr;
  int unsigned        ext_requests = 0;

  assign ext.ack = ext_ack_q;
  assign ext.rsp_valid = ext_rsp_q;
  assign ext.rsp_rdata = ext_rdata_q;
  assign ext.rsp_err = ext_err_q;
  assign ext.idle = !ext_busy;

  function automatic logic [7:0] dev_read(logic [31:0] addr);
    return dev_ext.exists(addr) ? dev_ext[addr] : ext_init(addr);
  endfunction

  task automatic ext_step();
    ext_rsp_q <= 1'b0;
    if (ext_ack_q && ext.req) begin
      logic [31:0] base;
      ext_ack_q <= 1'b0;
      ext_busy = 1'b1;
      ext_requests++;
      ext_delay = $urandom_range(1, 4);
      base = {ext.addr[31:3], 3'b000};
      ext_err_q <= ext.addr >= ExtErrBase && ext.addr < ExtErrBase + 32'h100;
      check(lsu.sb_empty, "external access issued with stores buffered");
      check(touched_match_model(),
            "external access issued before the DTCM holds every committed store");
      for (int i = 0; i < 8; i++) ext_rdata_q[8*i+:8] <= dev_read(base + i);
      if (ext.we && !(ext.addr >= ExtErrBase && ext.addr < ExtErrBase + 32'h100)) begin
        for (int i = 0; i < 8; i++) if (ext.strb[i]) dev_ext[base+i] = ext.wdata[8*i+:8];
      end
    end else if (ext.req && !ext_busy && !ext_ack_q && $urandom_range(2) == 0) begin
      ext_ack_q <= 1'b1;
    end
    if (ext_busy) begin
      if (ext_delay == 0) begin
        ext_rsp_q <= 1'b1;
        ext_busy = 1'b0;
      end else begin
        ext_delay--;
      end
    end
  endtask

  // SECDED OF THE TESTBENCH
  // Extended Hamming code over 32 bits: data bit i sits at the i-th codeword position that is not
  // a power of two (from 3 up), check bit b is the parity of the positions with bit b set, and
  // the top check bit makes the whole word even.
  int unsigned code_pos[32];
  logic [5:0][31:0] ham_mask;  // data bits covered by each Hamming bit

  function automatic void init_code();
    int unsigned pos = 3;
    ham_mask = '0;
    for (int i = 0; i < 32; i++) begin
      while ((pos & (pos - 1)) == 0) pos++;
      code_pos[i] = pos;
      for (int b = 0; b < 6; b++) ham_mask[b][i] = ((pos >> b) & 1) != 0;
      pos++;
    end
  endfunction

  function automatic logic [6:0] tb_check_bits(logic [31:0] data);
    logic [5:0] ham;
    for (int b = 0; b < 6; b++) ham[b] = ^(data & ham_mask[b]);
    return {^{data, ham}, ham};
  endfunction

  typedef struct packed {
    logic [31:0] data;
    logic        corrected;
    logic        uncorrectable;
  } tb_dec_t;

  function automatic tb_dec_t tb_decode(logic [38:0] word);
    tb_dec_t d;
    logic [6:0] expect_check;
    logic [5:0] syndrome;
    logic parity;
    expect_check = tb_check_bits(word[31:0]);
    syndrome = expect_check[5:0] ^ word[37:32];
    parity = ^word;
    d.data = word[31:0];
    d.corrected = parity;
    d.uncorrectable = !parity && syndrome != 0;
    if (parity) begin
      for (int i = 0; i < 32; i++) if (code_pos[i] == 32'(syndrome)) d.data[i] = ~d.data[i];
    end
    return d;
  endfunction

  // DTCM ARRAY ACCESS
  function automatic logic [38:0] ram_peek(int unsigned dword, int unsigned half);
    logic [10:0] row;
    row = dword[13:3];
    unique case ({
      dword[2:0], half[0]
    })
      4'd0: return `ND_RAM(0, 0) [row];
      4'd1: return `ND_RAM(0, 1) [row];
      4'd2: return `ND_RAM(1, 0) [row];
      4'd3: return `ND_RAM(1, 1) [row];
      4'd4: return `ND_RAM(2, 0) [row];
      4'd5: return `ND_RAM(2, 1) [row];
      4'd6: return `ND_RAM(3, 0) [row];
      4'd7: return `ND_RAM(3, 1) [row];
      4'd8: return `ND_RAM(4, 0) [row];
      4'd9: return `ND_RAM(4, 1) [row];
      4'd10: return `ND_RAM(5, 0) [row];
      4'd11: return `ND_RAM(5, 1) [row];
      4'd12: return `ND_RAM(6, 0) [row];
      4'd13: return `ND_RAM(6, 1) [row];
      4'd14: return `ND_RAM(7, 0) [row];
      default: return `ND_RAM(7, 1) [row];
    endcase
  endfunction

  task automatic ram_poke(int unsigned dword, int unsigned half, logic [38:0] word);
    logic [10:0] row;
    row = dword[13:3];
    unique case ({
      dword[2:0], half[0]
    })
      4'd0: `ND_RAM(0, 0) [row] = word;
      4'd1: `ND_RAM(0, 1) [row] = word;
      4'd2: `ND_RAM(1, 0) [row] = word;
      4'd3: `ND_RAM(1, 1) [row] = word;
      4'd4: `ND_RAM(2, 0) [row] = word;
      4'd5: `ND_RAM(2, 1) [row] = word;
      4'd6: `ND_RAM(3, 0) [row] = word;
      4'd7: `ND_RAM(3, 1) [row] = word;
      4'd8: `ND_RAM(4, 0) [row] = word;
      4'd9: `ND_RAM(4, 1) [row] = word;
      4'd10: `ND_RAM(5, 0) [row] = word;
      4'd11: `ND_RAM(5, 1) [row] = word;
      4'd12: `ND_RAM(6, 0) [row] = word;
      4'd13: `ND_RAM(6, 1) [row] = word;
      4'd14: `ND_RAM(7, 0) [row] = word;
      default: `ND_RAM(7, 1) [row] = word;
    endcase
  endtask

  task automatic flip_bits(int unsigned dword, int unsigned half, int unsigned bit_a,
                           int bit_b = -1);
    logic [38:0] word;
    word = ram_peek(dword, half);
    word[bit_a] = ~word[bit_a];
    if (bit_b >= 0) word[bit_b] = ~word[bit_b];
    ram_poke(dword, half, word);
    if (bit_b >= 0) begin
      logic [1:0] bad;
      bad = poison.exists(dword) ? poison[dword] : 2'b00;
      bad[half] = 1'b1;
      poison[dword] = bad;
    end
  endtask

  function automatic logic half_clean(int unsigned dword, int unsigned half);
    tb_dec_t d;
    d = tb_decode(ram_peek(dword, half));
    return !d.corrected && !d.uncorrectable;
  endfunction

  // Every stored, unpoisoned word decodes to the model's data; corrected words count as matching.
  // A DMA write granted in this or the last cycle may still be in the array's write stage.
  function automatic logic touched_match_model();
    foreach (touched[dword]) begin
      logic [63:0] value;
      if (dma_write_time.exists(dword) && $time - dma_write_time[dword] <= 20) continue;
      value = m_dword(dword);
      for (int h = 0; h < 2; h++) begin
        tb_dec_t d;
        if (!(poison.exists(dword) && poison[dword][h])) begin
          d = tb_decode(ram_peek(dword, h));
          if (d.uncorrectable || d.data != value[32*h+:32]) begin
            $display("%0t   dword %0d half %0d: ram %h, model %h", $time, dword, h, d.data,
                     value[32*h+:32]);
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  task automatic check_image(string label, logic require_clean);
    int unsigned bad_words = 0;
    int unsigned dirty = 0;
    for (int unsigned dword = 0; dword < Dwords; dword++) begin
      logic [63:0] value;
      value = m_dword(dword);
      for (int h = 0; h < 2; h++) begin
        tb_dec_t d;
        d = tb_decode(ram_peek(dword, h));
        if (poison.exists(dword) && poison[dword][h]) begin
          if (!d.uncorrectable) bad_words++;
        end else begin
          if (d.uncorrectable || d.data != value[32*h+:32]) begin
            bad_words++;
            if (bad_words < 5) begin
              $display("%0t   dword %0d half %0d: ram %h, model %h", $time, dword, h, d.data,
                       value[32*h+:32]);
            end
          end
          if (d.corrected) dirty++;
        end
      end
    end
    check(bad_words == 0, $sformatf("%s: %0d DTCM halves differ from the model", label, bad_words));
    if (require_clean) begin
      check(dirty == 0, $sformatf("%s: %0d DTCM halves still hold a corrected error", label, dirty
            ));
    end
    foreach (m_ext[addr]) begin
      check(dev_read(addr) == m_ext[addr], $sformatf("%s: external byte %h differs", label, addr));
    end
  endtask

  task automatic init_memory();
    for (int unsigned dword = 0; dword < Dwords; dword++) begin
      for (int h = 0; h < 2; h++) begin
        logic [31:0] data;
        data = $urandom;
        ram_poke(dword, h, {tb_check_bits(data), data});
        for (int i = 0; i < 4; i++) m_mem[8*dword+4*h+i] = data[8*i+:8];
      end
    end
  endtask

  // MAIN CLOCKED PROCESS
  always @(posedge clk) begin
    if (!rst_n) begin
      r_b  <= '0;
      e1_b <= '0;
      e2_b <= '0;
      e3_b <= '0;
      e4_b <= '0;
      c_b  <= '0;
      w_b  <= '0;
      check(!dma.gnt && !ext.req && !dma.rsp_valid && !dbg.gnt && !dbg.rsp_valid,
            "a port is active during reset");
    end else if (!core_rst_n) begin
      // The core side restarts empty, while the DMA port and the store buffer carry on.
      r_b  <= '0;
      e1_b <= '0;
      e2_b <= '0;
      e3_b <= '0;
      e4_b <= '0;
      c_b  <= '0;
      w_b  <= '0;
      dma_step();
      dbg_step();
      check(!ext.req, "external request during the core reset");
      check(lsu.c_watch == '0, "watchpoint hit during the core reset");
    end else begin
      bundle_t moving;
      if (w_b.valid) model_commit(w_b);
      core_hold <= $urandom_range(99) < core_hold_pct;
      cycle_count++;
      dma_step();
      dbg_step();
      ext_step();
      if (ecc_fix) fix_pulses++;
      if (lsu.store_ecc_err) store_ecc_pulses++;
      if (lsu.stall_e1) stall_e1_cycles++;
      if (lsu.bank_stall) bank_stall_cycles++;
      // scenario counters, read from inside the design for the summary only
      if (dut.sb_count == 3'd4) sb_full_cycles++;
      if (lsu.stall_c && !lsu.c_ext_pending) room_stall_cycles++;
      if (dut.g_lslot[0].u_lsu.take_fwd) forwarded_loads++;
      if (dut.g_lslot[1].u_lsu.take_fwd) forwarded_loads++;
      if (dut.g_lslot[2].u_lsu.take_fwd) forwarded_loads++;
      if (dut.g_lslot[0].u_lsu.u_agu_ops.late_q != '0) late_pointer_reads++;
      if (dut.g_lslot[1].u_lsu.u_agu_ops.late_q != '0) late_pointer_reads++;
      if (dut.g_lslot[2].u_lsu.u_agu_ops.late_q != '0) late_pointer_reads++;
      if (dma.gnt && dut.u_dtcm.dma_aged) aged_dma_grants++;
      if (dut.bank_locked != '0) locked_cycles++;
      for (int i = 0; i < NumLslots; i++) begin
        for (int j = i + 1; j < NumLslots; j++) begin
          if (dut.ld_gnt[i] && dut.ld_gnt[j] && dut.ld_bank[i] == dut.ld_bank[j]) shared_reads++;
        end
      end
      for (int s = 0; s < NumLslots; s++) begin
        load_wait[s] = (dut.ld_req[s] && !dut.ld_gnt[s]) ? load_wait[s] + 1 : 0;
        if (load_wait[s] > max_load_wait) max_load_wait = load_wait[s];
      end
      dma_wait = (dma.req && !dut.dma_block && !dma.gnt) ? dma_wait + 1 : 0;
      if (dma_wait > max_dma_wait) max_dma_wait = dma_wait;
      if (dbg.gnt && dut.u_dtcm.dbg_aged) aged_dbg_grants++;
      dbg_wait = (dbg.req && !dut.dbg_block && !dbg.gnt) ? dbg_wait + 1 : 0;
      if (dbg_wait > max_dbg_wait) max_dbg_wait = dbg_wait;
      // a debug access that waits on a buffered entry makes the buffer drain from the next cycle
      if (dbg_sb_wait_q) begin
        check(dut.sb_urgent || lsu.sb_empty, "buffer not urgent behind a waiting debug access");
      end
      dbg_sb_wait_q <= dbg.req && dut.sb_dbg_hit;
      if (dbg.req && dut.sb_dbg_hit) dbg_buffer_waits++;
      if (flush) begin
        take_trap(c_b);
        r_b  <= '0;
        e1_b <= '0;
        e2_b <= '0;
        e3_b <= '0;
        e4_b <= '0;
        c_b  <= '0;
        w_b  <= '0;
        resync_generator();
      end else if (!lsu.stall_c) begin
        moving = c_b;
        moving.res = lsu.res_c;
        moving.watch = lsu.c_watch;
        moving.gen = lsu.c_gen;
        w_b <= moving;
        moving = e4_b;
        moving.res_e4 = lsu.res_e4;
        moving.rdy = lsu.rdy_e4;
        c_b  <= moving;
        e4_b <= e3_b;
        e3_b <= e2_b;
        if (!lsu.stall_e1 && !core_hold) begin
          e2_b <= e1_b;
          e1_b <= r_b;
          r_b  <= next_bundle();
        end else begin
          e2_b <= '0;
        end
      end else begin
        w_b <= '0;
      end
    end
  end

  // SEQUENCING HELPERS
  function automatic logic pipe_empty();
    return !(r_b.valid || e1_b.valid || e2_b.valid || e3_b.valid || e4_b.valid || c_b.valid ||
             w_b.valid);
  endfunction

  task automatic wait_idle(string label);
    int unsigned cycles = 0;
    // a DMA stream that is still on keeps requesting, so only a stopped one is waited for
    while ((prog_q.size() != 0 || !pipe_empty() || !lsu.sb_empty || ext_busy || ext.req ||
            (dma_rate == 0 && (dma_req_q || dma_q.size() != 0)) ||
            (dbg_rate == 0 && (dbg_req_q || dbg_q.size() != 0))) && cycles < Timeout) begin
      @(posedge clk);
      cycles++;
    end
    check(cycles < Timeout, $sformatf("%s: no progress for %0d cycles", label, Timeout));
    repeat (3) @(posedge clk);
  endtask

  task automatic run_case(string name, int unsigned errors_before);
    if (errors == errors_before) begin
      cases_passed++;
      $display("%0t PASS %s", $time, name);
    end else begin
      cases_failed++;
      $display("%0t FAIL %s (%0d errors)", $time, name, errors - errors_before);
    end
  endtask

  task automatic set_ptr(pkind_e kind, logic [2:0] idx, logic [31:0] value);
    push_bundle(bundle(op_pseti(kind, idx, value), op_nop()));
  endtask

  task automatic setup_pointers();
    set_ptr(PkPtr, 0, RegionA);
    set_ptr(PkPtr, 1, RegionB);
    set_ptr(PkPtr, 2, ExtBase);
    set_ptr(PkMod, 0, 32'h0);
    // circular streams in region A: P4 doublewords, P5 words, P6 halfwords, P7 bytes
    push_bundle(bundle(op_pseti(PkPtr, 4, RegionA + 32'h100), op_pseti(PkBase, 4, RegionA + 32'h100)
                ));
    push_bundle(bundle(op_pseti(PkLen, 4, 32'h40), op_pseti(PkPtr, 5, RegionA + 32'h200)));
    push_bundle(bundle(op_pseti(PkBase, 5, RegionA + 32'h200), op_pseti(PkLen, 5, 32'h20)));
    push_bundle(bundle(op_pseti(PkPtr, 6, RegionA + 32'h280), op_pseti(PkBase, 6, RegionA + 32'h280)
                ));
    push_bundle(bundle(op_pseti(PkLen, 6, 32'h10), op_pseti(PkMod, 6, 32'h2)));
    push_bundle(bundle(op_pseti(PkPtr, 7, RegionA + 32'h300), op_pseti(PkBase, 7, RegionA + 32'h300)
                ));
    push_bundle(bundle(op_pseti(PkLen, 7, 32'h0c), op_pseti(PkMod, 7, 32'hffff_fffe)));
  endtask

  // RANDOM BUNDLES
  // Loads stay in region A, which the DMA never writes, so a load has one right answer.
  function automatic lop_t random_mem_op(logic allow_ext, ref logic [7:0] used_ptrs);
    lsize_e        size;
    logic          is_ld;
    int            pick;
    logic   [15:0] offset;
    is_ld = $urandom_range(99) < 55;
    pick  = $urandom_range(allow_ext ? 9 : 8);
    unique case (pick)
      0, 1, 2: begin
        size = lsize_e'($urandom_range(3));
        // a third of these go to a 64-byte hot spot, so stores and loads meet in flight
        offset = 16'(size_bytes(size) * $urandom_range(($urandom_range(2) == 0 ? 64 : RegionBytes) /
                                                       size_bytes(size) - 1));
        used_ptrs[0] = 1'b1;
        if (!is_ld && $urandom_range(1)) begin
          return op_mem(OpSt, size, 1'b0, 3'd1, AmOffset, offset, 3'd0, 1'b0);
        end
        return op_mem(
            is_ld ? OpLd : OpSt, size, $urandom_range(1), 3'd0, AmOffset, offset, 3'd0, 1'b0
        );
      end
      3: begin
        size = lsize_e'($urandom_range(3));
        return op_mem(
            is_ld ? OpLd : OpSt, size, $urandom_range(1), 3'd0, AmIndex, 16'h0, 3'd0, 1'b0
        );
      end
      4: begin
        if (used_ptrs[4]) return op_nop();
        used_ptrs[4] = 1'b1;
        return op_mem(
            is_ld ? OpLd : OpSt,
            SizeD,
            1'b0,
            3'd4,
            AmPostImm,
            $urandom_range(
                1
            ) ? 16'h0008 : 16'hfff8,
            3'd0,
            1'b1
        );
      end
      5: begin
        if (used_ptrs[5]) return op_nop();
        used_ptrs[5] = 1'b1;
        return op_mem(
            is_ld ? OpLd : OpSt,
            SizeW,
            $urandom_range(
                1
            ),
            3'd5,
            AmPostImm,
            $urandom_range(
                1
            ) ? 16'h0004 : 16'hfffc,
            3'd0,
            1'b1
        );
      end
      6: begin
        if (used_ptrs[6]) return op_nop();
        used_ptrs[6] = 1'b1;
        return op_mem(
            is_ld ? OpLd : OpSt, SizeH, $urandom_range(1), 3'd6, AmPostMod, 16'h0, 3'd6, 1'b1
        );
      end
      7: begin
        if (used_ptrs[7]) return op_nop();
        used_ptrs[7] = 1'b1;
        return op_mem(
            is_ld ? OpLd : OpSt,
            SizeB,
            $urandom_range(
                1
            ),
            3'd7,
            $urandom_range(
                1
            ) ? AmPostImm : AmPostMod,
            16'h0001,
            3'd7,
            1'b1
        );
      end
      8: begin
        return op_mem(
            is_ld ? OpLd : OpSt,
            SizeW,
            $urandom_range(
                1
            ),
            3'd0,
            AmOffset,
            16'(4 * $urandom_range(
                RegionBytes / 4 - 1
            )),
            3'd0,
            1'b0
        );
      end
      default: begin
        size = lsize_e'($urandom_range(3));
        used_ptrs[2] = 1'b1;
        return op_mem(
            is_ld ? OpLd : OpSt,
            size,
            $urandom_range(
                1
            ),
            3'd2,
            AmOffset,
            16'(size_bytes(
                size
            ) * $urandom_range(
                255 / size_bytes(size)
            )),
            3'd0,
            1'b0
        );
      end
    endcase
  endfunction

  function automatic bundle_t random_bundle(int unsigned ext_pct);
    lop_t op[NumLslots];
    logic [7:0] used_ptrs;
    logic ext_slot_used;
    used_ptrs = '0;
    ext_slot_used = 1'b0;
    for (int s = 0; s < NumLslots; s++) begin
      int unsigned kind = $urandom_range(99);
      if (kind < 75) begin
        op[s] = random_mem_op(!ext_slot_used && $urandom_range(99) < ext_pct, used_ptrs);
        if (op[s].ptr == 3'd2 && op[s].opcode inside {OpLd, OpSt}) ext_slot_used = 1'b1;
      end else if (kind < 80) begin
        op[s] = op_pget(pkind_e'($urandom_range(3)), 3'($urandom_range(7)));
      end else if (kind < 84 && !used_ptrs[3]) begin
        used_ptrs[3] = 1'b1;
        op[s] = op_pseti(PkPtr, 3'd3, $urandom);
      end else if (kind < 88 && !used_ptrs[0]) begin
        // M0 moves the indexed accesses around region A
        used_ptrs[0] = 1'b1;
        op[s] = $urandom_range(1) ? op_pseti(
            PkMod, 3'd0, 32'(8 * $urandom_range(RegionBytes / 8 - 1))) : op_pset(PkMod, 3'd0);
      end else if (kind < 95) begin
        op[s] = op_nop();
      end else begin
        op[s] = '0;
      end
    end
    // M0 is written at W; an indexed access in the same bundle still reads the old value, which
    // is aligned as well, so nothing more is needed here.
    return bundle(
        op[0],
        op[1],
        {
          $urandom, $urandom
        },
        {
          32'h0, 32'(8 * $urandom_range(RegionBytes / 8 - 1))
        },
        op[2],
        {
          $urandom, $urandom
        }
    );
  endfunction

  // PSET takes its value from the store-data bus, so slot data must be a legal M0 when it is
  // the PSET; random_bundle puts an aligned value into slot 1 and the others are fixed up here.
  function automatic bundle_t legal_pset(bundle_t b);
    for (int s = 0; s < NumLslots; s++) begin
      if (b.op[s].valid && b.op[s].opcode == OpPset) begin
        b.wdata[s] = {32'h0, 32'(8 * $urandom_range(RegionBytes / 8 - 1))};
      end
    end
    return b;
  endfunction

  logic stop_traffic = 1'b0;

  task automatic random_traffic(int unsigned bundles, int unsigned ext_pct,
                                int unsigned inject_pct);
    int unsigned pushed = 0;
    int unsigned cycles = 0;
    while (pushed < bundles && cycles < 50 * bundles && !stop_traffic) begin
      if (prog_q.size() < 6) begin
        push_bundle(legal_pset(random_bundle(ext_pct)));
        pushed++;
      end
      // single-bit upsets into clean words of the busy regions
      if ($urandom_range(999) < inject_pct) begin
        int unsigned dword;
        int unsigned half;
        dword = (RegionA - DtcmBase) / 8 + $urandom_range(2 * RegionBytes / 8 - 1);
        half  = $urandom_range(1);
        if (half_clean(dword, half)) flip_bits(dword, half, $urandom_range(38));
      end
      @(negedge clk);
      cycles++;
    end
    check(pushed == bundles || stop_traffic, "random traffic did not finish");
  endtask

  // FAULT INJECTION ON THE ADDRESS GENERATORS
  // The AGU of slot l generates access l, and the checker of slot l access l-1 mod 3.
  task automatic gen_force(int unsigned slot, logic chk, logic [63:0] value);
    unique case ({
      slot[1:0], chk
    })
      3'b000:  force dut.g_lslot[0].u_lsu.u_agu.result = value;
      3'b001:  force dut.g_lslot[0].u_lsu.u_chk.result = value;
      3'b010:  force dut.g_lslot[1].u_lsu.u_agu.result = value;
      3'b011:  force dut.g_lslot[1].u_lsu.u_chk.result = value;
      3'b100:  force dut.g_lslot[2].u_lsu.u_agu.result = value;
      default: force dut.g_lslot[2].u_lsu.u_chk.result = value;
    endcase
  endtask

  task automatic gen_release(int unsigned slot, logic chk);
    unique case ({
      slot[1:0], chk
    })
      3'b000:  release dut.g_lslot[0].u_lsu.u_agu.result;
      3'b001:  release dut.g_lslot[0].u_lsu.u_chk.result;
      3'b010:  release dut.g_lslot[1].u_lsu.u_agu.result;
      3'b011:  release dut.g_lslot[1].u_lsu.u_chk.result;
      3'b100:  release dut.g_lslot[2].u_lsu.u_agu.result;
      default: release dut.g_lslot[2].u_lsu.u_chk.result;
    endcase
  endtask

  task automatic wait_in_e1(logic [31:0] id);
    int unsigned cycles = 0;
    while (!(e1_b.valid && e1_b.id == id) && cycles < 1000) begin
      @(negedge clk);
      cycles++;
    end
    check(cycles < 1000, $sformatf("bundle %0d never reached E1", id));
  endtask

  // DIRECTED CASES
  task automatic case_halfword_merge();
    int unsigned errors_at_start = errors;
    bubble_pct = 0;
    setup_pointers();
    // two halfwords of one word in one bundle, and L1 wins a shared byte
    push_bundle(bundle(
                op_mem(
                    OpSt, SizeH, 0, 1, AmOffset, 16'h10, 0, 0
                ),
                op_mem(
                    OpSt, SizeH, 0, 1, AmOffset, 16'h12, 0, 0
                ),
                64'h1111,
                64'h2222
                ));
    push_bundle(bundle(
                op_mem(
                    OpSt, SizeW, 0, 1, AmOffset, 16'h18, 0, 0
                ),
                op_mem(
                    OpSt, SizeB, 0, 1, AmOffset, 16'h19, 0, 0
                ),
                64'h4433_2211,
                64'hee
                ));
    // consecutive bundles with a narrow DMA write to the same word in between
    push_bundle(bundle(op_mem(OpSt, SizeH, 0, 1, AmOffset, 16'h20, 0, 0), op_nop(), 64'haaaa));
    wait_idle("halfword merge setup");
    push_bundle(bundle(op_mem(OpSt, SizeH, 0, 1, AmOffset, 16'h22, 0, 0), op_nop(), 64'hbbbb));
    push_bundle(bundle(op_mem(OpSt, SizeH, 0, 1, AmOffset, 16'h24, 0, 0), op_nop(), 64'hcccc));
    dma_access(1'b1, RegionB - DtcmBase + 32'h20, 64'h0000_0000_dd00_0000, 8'b0000_1000);
    push_bundle(bundle(op_mem(OpSt, SizeB, 0, 1, AmOffset, 16'h21, 0, 0), op_nop(), 64'h77));
    dma_access(1'b1, RegionB - DtcmBase + 32'h20, 64'h0099_0000_0000_0000, 8'b0100_0000);
    wait_idle("halfword merge");
    // read back through the core
    push_bundle(bundle(
                op_mem(
                    OpLd, SizeD, 0, 1, AmOffset, 16'h10, 0, 0
                ),
                op_mem(
                    OpLd, SizeD, 0, 1, AmOffset, 16'h18, 0, 0)
                ));
    push_bundle(bundle(op_mem(OpLd, SizeD, 0, 1, AmOffset, 16'h20, 0, 0), op_nop()));
    wait_idle("halfword merge readback");
    check_image("halfword merge", 1'b0);
    run_case("two halfword stores to one word, one bundle and consecutive bundles with DMA",
             errors_at_start);
  endtask

  task automatic case_store_then_load();
    int unsigned errors_at_start = errors;
    bubble_pct = 0;
    // a load of just-stored bytes at distances 1 to 6, fully and partly covered
    for (int distance = 1; distance <= 6; distance++) begin
      push_bundle(bundle(
                  op_mem(
                      OpSt, SizeW, 0, 0, AmOffset, 16'(8 * distance), 0, 0
                  ),
                  op_nop(),
                  64'(32'h1000_0000 * distance + 32'h0012_3456)
                  ));
      for (int k = 1; k < distance; k++) push_bundle(bundle(op_nop(), op_nop()));
      push_bundle(bundle(
                  op_nop(),
                  op_mem(
                      OpLd, (distance % 2) ? SizeW : SizeD, 0, 0, AmOffset, 16'(8 * distance), 0, 0)
                  ));
    end
    // the same in one bundle reads the old value
    push_bundle(bundle(
                op_mem(
                    OpSt, SizeD, 0, 0, AmOffset, 16'h70, 0, 0
                ),
                op_mem(
                    OpLd, SizeD, 0, 0, AmOffset, 16'h70, 0, 0
                ),
                64'h0706_0504_0302_0100
                ));
    push_bundle(bundle(op_mem(OpLd, SizeB, 1, 0, AmOffset, 16'h77, 0, 0), op_nop()));
    wait_idle("store then load");
    check_image("store then load", 1'b0);
    run_case("loads of stores still in flight between E2 and W", errors_at_start);
  endtask

  task automatic wait_in_w(logic [31:0] id);
    int unsigned cycles = 0;
    while (!(w_b.valid && w_b.id == id) && cycles < 1000) begin
      @(negedge clk);
      cycles++;
    end
    check(cycles < 1000, $sformatf("bundle %0d never reached W", id));
  endtask

  task automatic case_dma_buffered();
    int unsigned errors_at_start = errors;
    logic [31:0] id;
    bubble_pct = 0;
    // The DMA asks for the doubleword in the cycle the store enters the buffer.
    push_bundle(bundle(
                op_mem(
                    OpSt, SizeD, 0, 1, AmOffset, 16'h18, 0, 0
                ),
                op_mem(
                    OpSt, SizeB, 0, 1, AmOffset, 16'h5a, 0, 0
                ),
                64'h1122_3344_5566_7788,
                64'h99
                ));
    id = prog_q[$].id;
    wait_in_w(id);
    dma_access(1'b0, RegionB - DtcmBase + 32'h18, '0, 8'h00);
    push_bundle(bundle(op_mem(OpSt, SizeB, 0, 1, AmOffset, 16'h59, 0, 0), op_nop(), 64'h5d));
    id = prog_q[$].id;
    wait_in_w(id);
    dma_access(1'b1, RegionB - DtcmBase + 32'h58, 64'h00ee_0000_0000_5500, 8'h42);
    dma_access(1'b0, RegionB - DtcmBase + 32'h58, '0, 8'h00);
    // the same while loads keep the bank busy
    push_bundle(bundle(op_mem(OpSt, SizeW, 0, 1, AmOffset, 16'h1c, 0, 0), op_nop(), 64'hc0de));
    id = prog_q[$].id;
    for (int k = 0; k < 10; k++) begin
      push_bundle(bundle(
                  op_mem(
                      OpLd, SizeD, 0, 0, AmOffset, 16'(64 * k + 24), 0, 0
                  ),
                  op_mem(
                      OpLd, SizeD, 0, 0, AmOffset, 16'(64 * k + 88), 0, 0)
                  ));
    end
    wait_in_w(id);
    dma_access(1'b0, RegionB - DtcmBase + 32'h18, '0, 8'h00);
    wait_idle("dma buffered");
    check_image("dma buffered", 1'b0);
    run_case("DMA read and write of just-stored, still buffered words", errors_at_start);
  endtask

  task automatic case_store_under_dma_stream();
    int unsigned errors_at_start = errors;
    int unsigned cycles = 0;
    bubble_pct = 0;
    dma_pin_bank = 4;
    dma_rate = 100;
    repeat (20) @(posedge clk);
    // a lone buffered store to the streamed bank must still drain
    push_bundle(bundle(op_mem(OpSt, SizeB, 0, 0, AmOffset, 16'h123, 0, 0), op_nop(), 64'h42));
    while ((prog_q.size() != 0 || !pipe_empty()) && cycles < 100) begin
      @(posedge clk);
      cycles++;
    end
    cycles = 0;
    while (!lsu.sb_empty && cycles < 100) begin
      @(posedge clk);
      cycles++;
    end
    check(lsu.sb_empty, "a buffered store starved behind a DMA stream");
    $display("%0t   store under DMA stream drained after %0d cycles", $time, cycles);
    dma_rate = 0;
    dma_pin_bank = -1;
    wait_idle("store under DMA stream");
    check_image("store under DMA stream", 1'b0);
    run_case("buffered store drains under a steady DMA stream to its bank", errors_at_start);
  endtask

  task automatic case_full_buffer();
    int unsigned errors_at_start = errors;
    int unsigned start;
    bubble_pct = 0;
    dma_pin_bank = 0;
    dma_rate = 100;
    // byte stores drain by read-modify-write, so the buffer fills behind them
    for (int k = 0; k < 24; k++) begin
      if (k % 3 == 2) begin
        push_bundle(bundle(
                    op_mem(
                        OpLd, SizeW, 0, 0, AmOffset, 16'(64 * ((k + 5) % 16)), 0, 0
                    ),
                    op_mem(
                        OpSt, SizeB, 0, 0, AmOffset, 16'(64 * (k % 16) + 1), 0, 0
                    ),
                    64'h0,
                    64'(k)
                    ));
      end else begin
        push_bundle(bundle(
                    op_mem(
                        OpSt, SizeB, 0, 0, AmOffset, 16'(64 * (k % 16) + 2), 0, 0
                    ),
                    op_mem(
                        OpSt, SizeB, 0, 0, AmOffset, 16'(64 * ((k + 7) % 16) + 3), 0, 0
                    ),
                    64'(k + 100),
                    64'(k + 200)
                    ));
      end
    end
    start = stall_e1_cycles;
    wait_idle("full buffer");
    dma_rate = 0;
    dma_pin_bank = -1;
    wait_idle("full buffer drain");
    check_image("full buffer", 1'b0);
    $display("%0t   full buffer: %0d E1 stall cycles, %0d DMA transfers so far", $time,
             stall_e1_cycles - start, dma_done);
    run_case("full store buffer, two stores at W, load and DMA stream on one bank",
             errors_at_start);
  endtask

  task automatic case_error_under_store();
    int unsigned errors_at_start = errors;
    int unsigned fixes;
    int unsigned x;
    int unsigned y;
    int unsigned walk;
    bubble_pct = 0;
    fixes = fix_pulses;
    // corrected by the load path while stores hit the same word
    x = (RegionA - DtcmBase + 32'h48) / 8;
    flip_bits(x, 0, 5);
    push_bundle(bundle(op_mem(OpLd, SizeW, 0, 0, AmOffset, 16'h48, 0, 0), op_nop()));
    push_bundle(bundle(op_mem(OpSt, SizeB, 0, 0, AmOffset, 16'h49, 0, 0), op_nop(), 64'h5a));
    push_bundle(bundle(
                op_mem(
                    OpSt, SizeB, 0, 0, AmOffset, 16'h4a, 0, 0
                ),
                op_mem(
                    OpLd, SizeW, 0, 0, AmOffset, 16'h48, 0, 0
                ),
                64'ha5
                ));
    wait_idle("error under store");
    // the scrubber's walk reaches the word while stores hit it
    walk = dut.u_dtcm.u_scrub.walk_q;
    y = (walk + 6) % Dwords;
    flip_bits(y, 1, 17);
    set_ptr(PkPtr, 3, DtcmBase + 8 * y);
    for (int k = 0; k < 6; k++) begin
      push_bundle(bundle(
                  op_mem(OpSt, SizeB, 0, 3, AmOffset, 16'(4 + k % 4), 0, 0), op_nop(), 64'(k + 1)));
    end
    wait_idle("error under scrub");
    repeat (200) @(posedge clk);
    check(half_clean(x, 0) && half_clean(y, 1), "corrected words were not written back");
    check(fix_pulses > fixes, "no correction was counted");
    check_image("error under store", 1'b0);
    run_case("single-bit error in a word stored to while it is scrubbed or corrected",
             errors_at_start);
  endtask

  function automatic logic word_clean(int unsigned dword);
    return !poison.exists(dword) && half_clean(dword, 0) && half_clean(dword, 1);
  endfunction

  task automatic case_scrub_walk();
    int unsigned errors_at_start = errors;
    int unsigned fixes;
    int unsigned behind;
    int unsigned upsets[$];
    int unsigned window;
    bubble_pct = 0;
    dma_rate   = 0;
    wait_idle("scrub walk start");
    fixes  = fix_pulses;

    // one upset per bank in words no load or DMA touches
    // The word just behind the walk is reached last, so it bounds one whole pass.
    behind = (dut.u_dtcm.u_scrub.walk_q + Dwords - 1) % Dwords;
    while (!word_clean(behind)) behind = (behind + Dwords - 1) % Dwords;
    upsets.push_back(behind);
    for (int b = 0; b < 8; b++) begin
      int unsigned dword;
      do dword = 8 * $urandom_range(Dwords / 8 - 1) + b; while (!word_clean(dword));
      if (dword != behind) upsets.push_back(dword);
    end
    foreach (upsets[i]) flip_bits(upsets[i], i % 2, $urandom_range(38));

    // idle DTCM for one pass: two cycles per doubleword and two more per correction
    window = 2 * Dwords + 2 * upsets.size() + 8;
    repeat (window) @(posedge clk);
    foreach (upsets[i]) begin
      check(half_clean(upsets[i], i % 2), $sformatf(
            "single-bit error in dword %0d half %0d not scrubbed within %0d idle cycles",
            upsets[i],
            i % 2,
            window
            ));
    end
    check(
        fix_pulses >= fixes + upsets.size(), $sformatf(
        "%0d scrubber corrections counted, expected at least %0d", fix_pulses - fixes, upsets.size()
        ));
    check_image("scrub walk", 1'b1);
    run_case("scrubber pass over an idle DTCM corrects every single-bit error", errors_at_start);
  endtask

  task automatic case_partial_cover();
    int unsigned errors_at_start = errors;
    int unsigned start;
    bubble_pct = 0;
    dma_pin_bank = 2;
    dma_rate = 100;
    start = stall_e1_cycles;
    push_bundle(bundle(op_mem(OpSt, SizeW, 0, 0, AmOffset, 16'h90, 0, 0), op_nop(), 64'h1234_5678));
    push_bundle(bundle(op_mem(OpLd, SizeD, 0, 0, AmOffset, 16'h90, 0, 0), op_nop()));
    // a fully covered load takes the buffered data
    push_bundle(bundle(
                op_mem(OpSt, SizeD, 0, 0, AmOffset, 16'hd0, 0, 0), op_nop(), 64'hfeed_beef_cafe_f00d
                ));
    push_bundle(bundle(op_nop(), op_mem(OpLd, SizeH, 1, 0, AmOffset, 16'hd6, 0, 0)));
    push_bundle(bundle(
                op_mem(
                    OpSt, SizeB, 0, 0, AmOffset, 16'h93, 0, 0
                ),
                op_mem(
                    OpLd, SizeD, 0, 0, AmOffset, 16'h90, 0, 0
                ),
                64'h99
                ));
    push_bundle(bundle(op_mem(OpLd, SizeD, 0, 0, AmOffset, 16'h90, 0, 0), op_nop()));
    wait_idle("partial cover");
    dma_rate = 0;
    dma_pin_bank = -1;
    wait_idle("partial cover drain");
    check(stall_e1_cycles > start, "the partly covered load did not stall");
    check_image("partial cover", 1'b0);
    run_case("64-bit load partly covered by a buffered 32-bit store", errors_at_start);
  endtask

  // A forced copy is reported at C and the access takes the other one. Only the bundles of
  // the access under test pass E1 while the force is on.
  task automatic gen_forced_pair(int unsigned access, logic marked_agu, logic [63:0] value);
    lop_t st;
    lop_t ld;
    bundle_t b[2];
    st = op_mem(OpSt, SizeW, 1'b0, 3'd1, AmOffset, 16'(16'h300 + 8 * access), 3'd0, 1'b0);
    ld = op_mem(OpLd, SizeW, 1'b0, 3'd1, AmOffset, 16'(16'h300 + 8 * access), 3'd0, 1'b0);
    st.agu_err = marked_agu;
    ld.agu_err = marked_agu;
    for (int k = 0; k < 2; k++) begin
      b[k] = bundle(op_nop(), op_nop());
      b[k].op[access] = k == 0 ? st : ld;
      b[k].wdata[access] = 64'(32'hc0de_0000 + 32'(access));
      b[k].forced[access] = 1'b1;
      b[k].force_value = value;
    end
    if (marked_agu) gen_force(access, 1'b0, value);
    else gen_force(chk_slot(LsIdxW'(access)), 1'b1, value);
    push_bundle(b[0]);
    push_bundle(b[1]);
    wait_idle("forced generator");
    if (marked_agu) gen_release(access, 1'b0);
    else gen_release(chk_slot(LsIdxW'(access)), 1'b1);
  endtask

  task automatic case_generators();
    int unsigned errors_at_start = errors;
    int unsigned traps_before;
    bubble_pct   = 0;
    traps_before = traps;
    for (int access = 0; access < NumLslots; access ++) begin
      gen_forced_pair(access, 1'b0, 64'hffff_fff0_0000_0ff0);
      gen_forced_pair(access, 1'b1, 64'h0000_0010_8000_0100);
    end
    check(traps == traps_before, "a forced generator copy raised a trap in the load-store unit");
    check_image("generators", 1'b0);
    run_case("forced AGU and checker copies of every access, reported at C", errors_at_start);
  endtask

  task automatic case_ecc();
    int unsigned errors_at_start = errors;
    int unsigned fixes;
    int unsigned store_errs;
    int unsigned traps_before;
    int unsigned x;
    int unsigned z;
    bubble_pct = 0;
    // single-bit error under a load: corrected data, counted, written back
    fixes = fix_pulses;
    x = (RegionA - DtcmBase + 32'h1a8) / 8;
    flip_bits(x, 1, 30);
    push_bundle(bundle(op_mem(OpLd, SizeD, 0, 0, AmOffset, 16'h1a8, 0, 0), op_nop()));
    wait_idle("ecc single");
    repeat (20) @(posedge clk);
    check(half_clean(x, 1), "single-bit error not written back after the load");
    check(fix_pulses > fixes, "single-bit correction not counted");
    // double-bit error: machine check 6 on a load of that half, none on the other half
    z = (RegionA - DtcmBase + 32'h1b0) / 8;
    flip_bits(z, 0, 3, 20);
    traps_before = traps;
    push_bundle(bundle(op_mem(OpLd, SizeW, 0, 0, AmOffset, 16'h1b4, 0, 0), op_nop()));
    push_bundle(bundle(op_mem(OpLd, SizeH, 0, 0, AmOffset, 16'h1b2, 0, 0), op_nop()));
    prog_q[$].expect_cause  = CauseMcheck;
    prog_q[$].expect_mcause = McLoadEcc;
    push_bundle(bundle(op_nop(), op_nop()));
    wait_idle("ecc double load");
    check(traps == traps_before + 1 && last_mcause == McLoadEcc,
          "double-bit load error not raised");
    // DMA read of the bad word answers with an error
    dma_access(1'b0, 8 * z, '0, 8'h00);
    wait_idle("ecc dma read");
    // a byte store onto the bad half is dropped and reported
    store_errs = store_ecc_pulses;
    push_bundle(bundle(op_mem(OpSt, SizeB, 0, 0, AmOffset, 16'h1b1, 0, 0), op_nop(), 64'h3c));
    wait_idle("ecc store");
    check(expect_store_errs == 1 && store_ecc_pulses == store_errs + 1,
          "store onto an uncorrectable word not reported");
    // a narrow DMA write is refused too, a full one repairs the half
    dma_access(1'b1, 8 * z, 64'h1, 8'h01);
    dma_access(1'b1, 8 * z, 64'h0123_4567_89ab_cdef, 8'hff);
    wait_idle("ecc dma write");
    check(!poison[z][0] && half_clean(z, 0), "full DMA write did not repair the word");
    check_image("ecc", 1'b0);
    run_case("single and double errors in DTCM words", errors_at_start);
  endtask

  task automatic case_ext_order();
    int unsigned errors_at_start = errors;
    int unsigned requests;
    int unsigned traps_before;
    bubble_pct = 0;
    dma_pin_bank = 1;
    dma_rate = 60;
    // descriptor stores, then the doorbell through the AXI master
    push_bundle(bundle(
                op_mem(
                    OpSt, SizeB, 0, 0, AmOffset, 16'h48, 0, 0
                ),
                op_mem(
                    OpSt, SizeH, 0, 0, AmOffset, 16'h4a, 0, 0
                ),
                64'h11,
                64'h2233
                ));
    push_bundle(bundle(
                op_mem(
                    OpSt, SizeB, 0, 0, AmOffset, 16'h88, 0, 0
                ),
                op_mem(
                    OpSt, SizeW, 0, 2, AmOffset, 16'h10, 0, 0
                ),
                64'h44,
                64'hd00b_e11
                ));
    push_bundle(bundle(
                op_mem(
                    OpLd, SizeW, 0, 2, AmOffset, 16'h10, 0, 0
                ),
                op_mem(
                    OpLd, SizeB, 1, 0, AmOffset, 16'h48, 0, 0)
                ));
    push_bundle(bundle(op_mem(OpLd, SizeD, 0, 2, AmOffset, 16'h28, 0, 0), op_nop()));
    wait_idle("ext order");
    dma_rate = 0;
    dma_pin_bank = -1;
    // bus error on a load: exception 5 with the address
    traps_before = traps;
    push_bundle(bundle(op_nop(), op_mem(OpLd, SizeW, 0, 2, AmOffset, 16'h0f04, 0, 0)));
    prog_q[$].expect_cause = CauseBusError;
    push_bundle(bundle(op_nop(), op_nop()));
    wait_idle("ext bus error");
    check(traps == traps_before + 1 && last_tval == ExtBase + 32'h0f04, "bus error not reported");
    // both slots external: access exception and nothing on the bus
    requests = ext_requests;
    push_bundle(bundle(
                op_mem(
                    OpLd, SizeW, 0, 2, AmOffset, 16'h0, 0, 0
                ),
                op_mem(
                    OpSt, SizeW, 0, 2, AmOffset, 16'h4, 0, 0)
                ));
    prog_q[$].expect_cause = CauseAccess;
    push_bundle(bundle(op_nop(), op_nop()));
    wait_idle("ext both");
    check(ext_requests == requests, "a bundle with two external accesses reached the bus");
    check_image("ext order", 1'b0);
    run_case("external access ordering against the store buffer", errors_at_start);
  endtask

  // THREE LOAD-STORE SLOTS
  function automatic lop_t st_b(lsize_e size, logic [15:0] offset);
    return op_mem(OpSt, size, 1'b0, 3'd1, AmOffset, offset, 3'd0, 1'b0);
  endfunction

  function automatic lop_t ld_b(lsize_e size, logic uns, logic [15:0] offset);
    return op_mem(OpLd, size, uns, 3'd1, AmOffset, offset, 3'd0, 1'b0);
  endfunction

  function automatic lop_t ext_op(lop_e opcode, logic [15:0] offset);
    return op_mem(opcode, SizeW, 1'b0, 3'd2, AmOffset, offset, 3'd0, 1'b0);
  endfunction

  task automatic case_three_slots();
    int unsigned errors_at_start = errors;
    int unsigned shared_before;
    int unsigned stalls_before;
    int unsigned requests;
    int unsigned traps_before;
    bubble_pct = 0;
    setup_pointers();

    // one byte stored by all three slots of a bundle, the highest slot's byte is kept
    push_bundle(bundle(
                st_b(
                    SizeW, 16'h130
                ),
                st_b(
                    SizeH, 16'h132
                ),
                64'h1111_1111,
                64'h2222,
                st_b(
                    SizeB, 16'h133
                ),
                64'h33
                ));
    push_bundle(bundle(
                st_b(
                    SizeD, 16'h138
                ),
                st_b(
                    SizeB, 16'h138
                ),
                64'h0807_0605_0403_0201,
                64'h99,
                st_b(
                    SizeB, 16'h138
                ),
                64'haa
                ));
    push_bundle(
        bundle(
        st_b(SizeB, 16'h141), st_b(SizeH, 16'h148), 64'h5a, 64'h6b6b, st_b(SizeB, 16'h141), 64'h7c
        ));
    // a load beside two stores of its byte reads the old value
    push_bundle(bundle(
                st_b(
                    SizeB, 16'h130
                ),
                ld_b(
                    SizeW, 1'b1, 16'h130
                ),
                64'hee,
                64'h0,
                st_b(
                    SizeB, 16'h131
                ),
                64'hdd
                ));
    wait_idle("three stores");

    // three narrow stores to three doublewords per bundle drain by read-modify-write, so the
    // bundle at C waits for room
    stalls_before = room_stall_cycles;
    for (int k = 0; k < 8; k++) begin
      push_bundle(bundle(
                  st_b(
                      SizeB, 16'(16'h180 + 8 * k)
                  ),
                  st_b(
                      SizeB, 16'(16'h1c0 + 8 * k + 1)
                  ),
                  64'(k + 1),
                  64'(k + 17),
                  st_b(
                      SizeH, 16'(16'h200 + 8 * k + 2)
                  ),
                  64'(k + 33)
                  ));
    end
    wait_idle("three stores per bundle");
    check(room_stall_cycles > stalls_before, "three stores per bundle never waited for room");

    // three loads of one doubleword share a read, of one bank take turns, of three banks go
    // together
    shared_before = shared_reads;
    push_bundle(bundle(
                ld_b(
                    SizeB, 1'b1, 16'h130
                ),
                ld_b(
                    SizeH, 1'b0, 16'h132
                ),
                64'h0,
                64'h0,
                ld_b(
                    SizeW, 1'b0, 16'h134)
                ));
    push_bundle(bundle(
                ld_b(
                    SizeD, 1'b0, 16'h130
                ),
                ld_b(
                    SizeD, 1'b0, 16'h170
                ),
                64'h0,
                64'h0,
                ld_b(
                    SizeD, 1'b0, 16'h1b0)
                ));
    push_bundle(bundle(
                ld_b(
                    SizeD, 1'b0, 16'h138
                ),
                ld_b(
                    SizeD, 1'b0, 16'h140
                ),
                64'h0,
                64'h0,
                ld_b(
                    SizeD, 1'b0, 16'h148)
                ));
    push_bundle(bundle(
                ld_b(
                    SizeW, 1'b0, 16'h180
                ),
                ld_b(
                    SizeW, 1'b0, 16'h1c0
                ),
                64'h0,
                64'h0,
                ld_b(
                    SizeW, 1'b0, 16'h180)
                ));
    for (int k = 0; k < 8; k++) begin
      push_bundle(bundle(
                  ld_b(
                      SizeD, 1'b0, 16'(16'h180 + 8 * k)
                  ),
                  ld_b(
                      SizeD, 1'b0, 16'(16'h1c0 + 8 * k)
                  ),
                  64'h0,
                  64'h0,
                  ld_b(
                      SizeD, 1'b0, 16'(16'h200 + 8 * k))
                  ));
    end
    wait_idle("three loads");
    check(shared_reads > shared_before, "three loads of one doubleword shared no read");

    // an external access from L2 alone, then two and three in one bundle
    push_bundle(bundle(op_nop(), op_nop(), 64'h0, 64'h0, ext_op(OpSt, 16'h20), 64'h1234_5678));
    push_bundle(bundle(ld_b(SizeW, 1'b0, 16'h130), op_nop(), 64'h0, 64'h0, ext_op(OpLd, 16'h20)));
    wait_idle("external from L2");
    requests = ext_requests;
    traps_before = traps;
    push_bundle(bundle(op_nop(), ext_op(OpLd, 16'h40), 64'h0, 64'h0, ext_op(OpSt, 16'h44), 64'h0));
    prog_q[$].expect_cause = CauseAccess;
    push_bundle(bundle(op_nop(), op_nop()));
    wait_idle("two external in L1 and L2");
    check(traps == traps_before + 1 && last_tval == ExtBase + 32'h40, $sformatf(
          "L1 and L2 external: %0d traps, tval %h", traps - traps_before, last_tval));
    traps_before = traps;
    push_bundle(bundle(
                ext_op(OpLd, 16'h50), ext_op(OpSt, 16'h54), 64'h0, 64'h0, ext_op(OpLd, 16'h58)));
    prog_q[$].expect_cause = CauseAccess;
    push_bundle(bundle(op_nop(), op_nop()));
    wait_idle("three external");
    check(traps == traps_before + 1 && last_tval == ExtBase + 32'h50, $sformatf(
          "three external: %0d traps, tval %h", traps - traps_before, last_tval));
    // a DTCM access beside two external ones keeps its own slot clean, so the trap names L1
    traps_before = traps;
    push_bundle(bundle(
                ld_b(SizeW, 1'b0, 16'h130), ext_op(OpLd, 16'h60), 64'h0, 64'h0, ext_op(OpLd, 16'h64)
                ));
    prog_q[$].expect_cause = CauseAccess;
    push_bundle(bundle(op_nop(), op_nop()));
    wait_idle("DTCM beside two external");
    check(traps == traps_before + 1 && last_tval == ExtBase + 32'h60, $sformatf(
          "DTCM and two external: %0d traps, tval %h", traps - traps_before, last_tval));
    check(ext_requests == requests, "a bundle with several external accesses reached the bus");

    check_image("three slots", 1'b0);
    run_case("three load-store slots: one byte stored three times, shared and turned loads",
             errors_at_start);
  endtask

  task automatic case_streams();
    int unsigned errors_at_start = errors;
    bubble_pct = 0;
    setup_pointers();
    // back-to-back post-increments across the wrap in both directions
    for (int k = 0; k < 12; k++) begin
      push_bundle(bundle(
                  op_mem(
                      OpLd, SizeD, 0, 4, AmPostImm, 16'h8, 0, 1
                  ),
                  op_mem(
                      OpSt, SizeW, 0, 5, AmPostImm, 16'hfffc, 0, 1
                  ),
                  64'h0,
                  64'(k)
                  ));
    end
    for (int k = 0; k < 10; k++) begin
      push_bundle(bundle(
                  op_mem(
                      OpSt, SizeH, 0, 6, AmPostMod, 16'h0, 6, 1
                  ),
                  op_mem(
                      OpLd, SizeB, k % 2, 7, AmPostMod, 16'h0, 7, 1
                  ),
                  64'(k + 1)
                  ));
    end
    // a pointer written and used in the next bundle, read back with PGET
    push_bundle(bundle(op_pseti(PkPtr, 3, RegionA + 32'h60), op_nop()));
    push_bundle(bundle(op_mem(OpLd, SizeW, 0, 3, AmPostImm, 16'h8, 0, 0), op_pget(PkPtr, 3)));
    push_bundle(bundle(op_pget(PkPtr, 3), op_pget(PkPtr, 4)));
    // linear post-modify past the end of a buffer with L zero
    push_bundle(bundle(op_pseti(PkLen, 3, 32'h0), op_pseti(PkMod, 3, 32'h18)));
    for (int k = 0; k < 4; k++) begin
      push_bundle(bundle(op_mem(OpLd, SizeD, 0, 3, AmPostMod, 16'h0, 3, 1), op_nop()));
    end
    wait_idle("streams");
    check_image("streams", 1'b0);
    run_case("post-increment and circular streams at the wrap", errors_at_start);
  endtask

  task automatic case_exceptions();
    int unsigned errors_at_start = errors;
    int unsigned traps_before;
    bubble_pct   = 0;
    traps_before = traps;
    push_bundle(bundle(op_mem(OpLd, SizeW, 0, 0, AmOffset, 16'h2, 0, 0), op_nop()));
    prog_q[$].expect_cause = CauseMisaligned;
    push_bundle(bundle(op_nop(), op_nop()));
    wait_idle("misaligned");
    set_ptr(PkPtr, 3, 32'h0000_1000);
    push_bundle(bundle(op_nop(), op_mem(OpSt, SizeW, 0, 3, AmOffset, 16'h0, 0, 0)));
    prog_q[$].expect_cause = CauseAccess;
    push_bundle(bundle(op_nop(), op_nop()));
    wait_idle("itcm");
    check(traps == traps_before + 2, "not every exception was raised");
    check_image("exceptions", 1'b0);
    run_case("misaligned and ITCM accesses", errors_at_start);
  endtask

  task automatic case_reset();
    int unsigned errors_at_start = errors;
    bubble_pct = 10;
    dma_rate   = 50;
    setup_pointers();
    fork
      random_traffic(400, 0, 0);
      begin
        repeat (150) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        stop_traffic = 1'b1;
      end
    join
    stop_traffic = 1'b0;
    repeat (3) @(negedge clk);
    // reset drops the pipeline, the buffered stores and every open DMA transfer
    prog_q.delete();
    dma_q.delete();
    dma_req_q = 1'b0;
    ext_ack_q = 1'b0;
    ext_busy  = 1'b0;
    check(dram_matches_reset(), "DTCM words torn by the reset");
    rebase_model();
    // DMA access in the first cycle after reset
    dma_directed = 1'b1;
    dma_we_q = 1'b1;
    dma_addr_q = RegionB - DtcmBase + 32'h38;
    dma_wdata_q = 64'h0bad_f00d_1234_5678;
    dma_strb_q = 8'h3c;
    dma_req_q = 1'b1;
    rst_n = 1'b1;
    #1;
    check(dma.gnt, "DMA not granted in the first cycle after reset");
    @(negedge clk);
    dma_directed = 1'b0;
    dma_access(1'b0, RegionB - DtcmBase + 32'h38, '0, 8'h00);
    wait_idle("after reset");
    dma_rate = 30;
    setup_pointers();
    random_traffic(300, 2, 5);
    dma_rate = 0;
    wait_idle("traffic after reset");
    check_image("reset", 1'b0);
    // a one-cycle pulse under a DMA stream; the array keeps every granted write
    dma_rate = 100;
    repeat (20) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    dma_q.delete();
    rst_n = 1'b1;
    foreach (m_ptr[i]) m_ptr[i] = '0;
    g_ptr = m_ptr;
    repeat (20) @(negedge clk);
    dma_rate = 0;
    dma_access(1'b1, RegionB - DtcmBase + 32'h40, 64'h1357_9bdf_2468_ace0, 8'h0f);
    dma_access(1'b0, RegionB - DtcmBase + 32'h40, '0, 8'h00);
    wait_idle("one-cycle reset");
    check_image("one-cycle reset", 1'b0);
    run_case("rst_ni in mid-traffic and a DMA access in the first cycle after", errors_at_start);
  endtask

  // DEBUG PORT
  task automatic case_debug_buffered();
    int unsigned errors_at_start = errors;
    int unsigned start;
    logic [31:0] id;
    bubble_pct = 0;
    // a debug read of a doubleword whose store enters the buffer
    push_bundle(bundle(
                op_mem(
                    OpSt, SizeD, 0, 1, AmOffset, 16'h28, 0, 0
                ),
                op_mem(
                    OpSt, SizeB, 0, 1, AmOffset, 16'h6b, 0, 0
                ),
                64'h0f1e_2d3c_4b5a_6978,
                64'h3e
                ));
    id = prog_q[$].id;
    wait_in_w(id);
    dbg_access(1'b0, RegionB - DtcmBase + 32'h2c, '0, 8'h00, 1'b1);
    // a debug write to the other half of a buffered byte store, then both halves read back
    push_bundle(bundle(op_mem(OpSt, SizeB, 0, 1, AmOffset, 16'h69, 0, 0), op_nop(), 64'h7e));
    id = prog_q[$].id;
    wait_in_w(id);
    dbg_access(1'b1, RegionB - DtcmBase + 32'h6c, 32'hdead_beef, 8'h00, 1'b1);
    dbg_access(1'b0, RegionB - DtcmBase + 32'h68, '0);
    dbg_access(1'b0, RegionB - DtcmBase + 32'h6c, '0);
    // the waiting access drains the entry although loads keep its bank busy
    push_bundle(bundle(op_mem(OpSt, SizeW, 0, 1, AmOffset, 16'h1c, 0, 0), op_nop(), 64'hc0de));
    id = prog_q[$].id;
    for (int k = 0; k < 12; k++) begin
      push_bundle(bundle(
                  op_mem(
                      OpLd, SizeD, 0, 0, AmOffset, 16'(64 * k + 24), 0, 0
                  ),
                  op_mem(
                      OpLd, SizeD, 0, 0, AmOffset, 16'(64 * k + 88), 0, 0)
                  ));
    end
    wait_in_w(id);
    start = cycle_count;
    dbg_access(1'b0, RegionB - DtcmBase + 32'h1c, '0);
    $display("%0t   debug read behind a buffered store under loads granted after %0d cycles",
             $time, cycle_count - start);
    wait_idle("debug buffered");
    check_image("debug buffered", 1'b0);
    run_case("debug read and write of just-stored, still buffered words", errors_at_start);
  endtask

  task automatic case_debug_ecc();
    int unsigned errors_at_start = errors;
    int unsigned fixes;
    int unsigned x;
    int unsigned z;
    bubble_pct = 0;
    // single-bit error under a debug read: corrected, counted and written back
    fixes = fix_pulses;
    x = (RegionA - DtcmBase + 32'h1c0) / 8;
    flip_bits(x, 0, 12);
    dbg_access(1'b0, 8 * x, '0);
    wait_idle("debug ecc single");
    repeat (20) @(posedge clk);
    check(half_clean(x, 0), "single-bit error not written back after the debug read");
    check(fix_pulses > fixes, "single-bit correction under a debug read not counted");
    // double-bit error: reads of that word and unstrobed reads fail, the other word reads
    z = (RegionB - DtcmBase + 32'h1c8) / 8;
    flip_bits(z, 1, 4, 30);
    dbg_access(1'b0, 8 * z + 4, '0);
    dbg_access(1'b0, 8 * z, '0);
    dbg_access(1'b0, 8 * z, '0, 8'h00);
    dbg_access(1'b0, 8 * z, '0, 8'hff);
    // a narrow write onto the bad word is refused, a whole-word write repairs it
    dbg_access(1'b1, 8 * z + 4, 32'h0055_0000, 8'h40);
    dbg_access(1'b1, 8 * z + 4, 32'h7654_3210);
    dbg_access(1'b0, 8 * z + 4, '0);
    wait_idle("debug ecc double");
    check(!poison[z][1] && half_clean(z, 1), "whole-word debug write did not repair the word");
    check_image("debug ecc", 1'b0);
    run_case("single and double errors under debug reads and writes", errors_at_start);
  endtask

  // Debug, the DMA, loads and stores on one bank, debug with every kind of strobe.
  task automatic case_debug_bound();
    int unsigned errors_at_start = errors;
    int unsigned aged_before;
    bubble_pct = 0;
    dma_pin_bank = 5;
    dbg_pin_bank = 5;
    dma_rate = 100;
    dbg_rate = 100;
    dbg_any_strb = 1'b1;
    aged_before = aged_dbg_grants;
    max_dbg_wait = 0;
    max_dma_wait = 0;
    for (int k = 0; k < 60; k++) begin
      push_bundle(bundle(
                  op_mem(
                      OpLd, SizeD, 0, 0, AmOffset, 16'(64 * (k % 16) + 40), 0, 0
                  ),
                  op_mem(
                      k % 3 == 0 ? OpSt : OpLd,
                      SizeB,
                      0,
                      0,
                      AmOffset,
                      16'(64 * ((k + 5) % 16) + 41),
                      0,
                      0
                  ),
                  64'h0,
                  64'(k)
                  ));
    end
    repeat (600) @(negedge clk);
    wait_idle("debug bound mixed");
    // loads of two rows on every cycle, so the DMA and debug both age behind them
    for (int k = 0; k < 150; k++) begin
      push_bundle(bundle(
                  op_mem(
                      OpLd, SizeD, 0, 0, AmOffset, 16'(64 * (k % 8) + 40), 0, 0
                  ),
                  op_mem(
                      OpLd, SizeW, 0, 0, AmOffset, 16'(64 * (k % 8 + 8) + 44), 0, 0)
                  ));
    end
    wait_idle("debug bound loads");
    dma_rate = 0;
    dbg_rate = 0;
    wait_idle("debug bound");
    // loads keep the bank busy, so a narrow DMA write and a debug read that start together
    // both age and the DMA goes first
    for (int k = 0; k < 200; k++) begin
      push_bundle(bundle(
                  op_mem(
                      OpLd, SizeD, 0, 0, AmOffset, 16'(64 * (k % 8) + 40), 0, 0
                  ),
                  op_mem(
                      OpLd, SizeW, 0, 0, AmOffset, 16'(64 * (k % 8 + 8) + 44), 0, 0)
                  ));
    end
    repeat (10) @(negedge clk);
    for (int trial = 0; trial < 4; trial++) begin
      int unsigned waited;
      dma_dbg_together(RegionB - DtcmBase + 32'h28 + 32'(64 * trial),
                       RegionB - DtcmBase + 32'h6c + 32'(64 * trial), waited);
      $display("%0t   debug read beside an aged narrow DMA write granted after %0d cycles", $time,
               waited);
      repeat (3) @(negedge clk);
    end
    wait_idle("debug beside aged DMA");
    check(max_dbg_wait >= 10, $sformatf(
          "debug never waited behind an aged DMA merge (%0d cycles)", max_dbg_wait));
    dma_pin_bank = -1;
    dbg_pin_bank = -1;
    dbg_any_strb = 1'b0;
    check(aged_dbg_grants > aged_before, "no aged debug grant under a full bank");
    check(max_dbg_wait <= 11, $sformatf("ready debug request waited %0d cycles", max_dbg_wait));
    check(max_dma_wait <= 10, $sformatf("ready DMA request waited %0d cycles", max_dma_wait));
    $display("%0t   debug bound: %0d aged debug grants, longest waits DMA %0d, debug %0d", $time,
             aged_dbg_grants - aged_before, max_dma_wait, max_dbg_wait);
    check_image("debug bound", 1'b0);
    run_case("debug and DMA streams with loads and stores on one bank", errors_at_start);
  endtask

  // Starts a narrow DMA write and a debug read in the same cycle and returns the debug wait.
  task automatic dma_dbg_together(input logic [31:0] dma_offset, input logic [31:0] dbg_offset,
                                  output int unsigned waited);
    int unsigned cycles = 0;
    dma_directed = 1'b1;
    dbg_directed = 1'b1;
    @(negedge clk);
    dma_we_q = 1'b1;
    dma_addr_q = dma_offset;
    dma_wdata_q = {$urandom, $urandom};
    dma_strb_q = 8'h06;
    dma_req_q = 1'b1;
    dbg_we_q = 1'b0;
    dbg_addr_q = dbg_offset;
    dbg_strb_q = dbg_offset[2] ? 8'hf0 : 8'h0f;
    dbg_req_q = 1'b1;
    waited = 0;
    @(negedge clk);
    while (dbg_req_q && cycles < Timeout) begin
      waited = dbg_wait;
      @(negedge clk);
      cycles++;
    end
    while (dma_req_q && cycles < Timeout) begin
      @(negedge clk);
      cycles++;
    end
    check(!dma_req_q && !dbg_req_q, "DMA or debug access beside the full buffer never granted");
    dma_directed = 1'b0;
    dbg_directed = 1'b0;
  endtask

  task automatic case_debug_reset();
    int unsigned errors_at_start = errors;
    bubble_pct = 0;
    wait_idle("debug reset start");
    @(negedge clk);
    rst_n = 1'b0;
    dbg_directed = 1'b1;
    dbg_we_q = 1'b1;
    dbg_addr_q = RegionB - DtcmBase + 32'h3c;
    dbg_wdata_q = {32'h5a5a_0f0f, 32'h0};
    dbg_strb_q = 8'hf0;
    dbg_req_q = 1'b1;
    repeat (3) @(negedge clk);
    check(!dbg.gnt, "debug granted during reset");
    foreach (m_ptr[i]) m_ptr[i] = '0;
    g_ptr = m_ptr;
    rst_n = 1'b1;
    #1;
    check(dbg.gnt, "debug not granted in the first cycle after reset");
    @(negedge clk);
    dbg_directed = 1'b0;
    dbg_access(1'b0, RegionB - DtcmBase + 32'h3c, '0);
    wait_idle("debug reset");
    check_image("debug reset", 1'b0);
    run_case("debug access in the first cycle after rst_ni", errors_at_start);
  endtask

  task automatic case_debug_random(int unsigned bundles);
    int unsigned errors_at_start = errors;
    int unsigned start_commit = committed;
    int unsigned start_dbg = dbg_done;
    bubble_pct = 15;
    dma_rate = 30;
    dbg_rate = 30;
    dbg_any_strb = 1'b1;
    setup_pointers();
    random_traffic(bundles, 3, 8);
    dma_rate = 0;
    dbg_rate = 0;
    wait_idle("debug random");
    dbg_any_strb = 1'b0;
    repeat (100) @(posedge clk);
    check_image("debug random", 1'b0);
    $display(
        "%0t   debug random: %0d bundles committed, %0d debug accesses, longest debug wait %0d",
        $time, committed - start_commit, dbg_done - start_dbg, max_dbg_wait);
    run_case($sformatf("random traffic, %0d bundles, DMA and debug streams and upsets", bundles),
             errors_at_start);
  endtask

  // After a reset in mid-traffic only ECC-clean words are required; buffered stores may be lost.
  function automatic logic dram_matches_reset();
    for (int unsigned dword = 0; dword < Dwords; dword++) begin
      for (int h = 0; h < 2; h++) begin
        tb_dec_t d;
        if (!(poison.exists(dword) && poison[dword][h])) begin
          d = tb_decode(ram_peek(dword, h));
          if (d.uncorrectable) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  task automatic rebase_model();
    for (int unsigned dword = 0; dword < Dwords; dword++) begin
      for (int h = 0; h < 2; h++) begin
        tb_dec_t d;
        d = tb_decode(ram_peek(dword, h));
        for (int i = 0; i < 4; i++) m_mem[8*dword+4*h+i] = d.data[8*i+:8];
      end
    end
    foreach (m_ptr[i]) m_ptr[i] = '0;
    g_ptr = m_ptr;
  endtask

  task automatic case_random(int unsigned bundles);
    int unsigned errors_at_start = errors;
    int unsigned start_commit = committed;
    bubble_pct = 15;
    dma_rate   = 30;
    setup_pointers();
    random_traffic(bundles, 3, 8);
    dma_rate = 0;
    wait_idle("random");
    repeat (100) @(posedge clk);
    check_image("random", 1'b0);
    $display(
        "%0t   random: %0d bundles committed, %0d E1 stall cycles, %0d bank stalls, %0d DMA, %0d external, %0d corrections",
        $time, committed - start_commit, stall_e1_cycles, bank_stall_cycles, dma_done,
        ext_requests, fix_pulses);
    run_case($sformatf("random traffic, %0d bundles, DMA, external accesses and upsets", bundles),
             errors_at_start);
  endtask

  // WATCHPOINTS
  // Each configuration runs over random traffic, and every committed access is compared with
  // the match that the model computes from its own address.
  function automatic watch_cfg_t random_watch(logic [31:0] region);
    watch_cfg_t cfg;
    cfg.addr = region + 32'($urandom_range(RegionBytes - 1));
    unique case ($urandom_range(
        3
    ))
      0: cfg.mask = 32'hffff_fff8;
      1: cfg.mask = 32'hffff_ff80;
      2: cfg.mask = 32'hffff_fc00;
      default: cfg.mask = 32'hffff_fc00 | 32'($urandom_range(1023));
    endcase
    cfg.load  = 1'($urandom_range(1));
    cfg.store = !cfg.load || 1'($urandom_range(1));
    return cfg;
  endfunction

  task automatic case_watch();
    int unsigned errors_at_start = errors;
    bubble_pct = 10;
    dma_rate   = 20;
    setup_pointers();
    wait_idle("watch setup");
    for (int round = 0; round < 6; round++) begin
      watch_cfg[0] = random_watch(RegionA);
      watch_cfg[1] = random_watch(round % 2 == 0 ? RegionB : RegionA);
      if (round == 5)
        watch_cfg[1] = '{addr: ExtBase, mask: 32'hffff_f000, load: 1'b1, store: 1'b1};
      watch_check = 1'b1;
      random_traffic(200, round == 5 ? 10 : 0, 0);
      wait_idle("watch traffic");
      watch_check = 1'b0;
    end
    watch_cfg = '0;
    dma_rate  = 0;
    wait_idle("watch end");
    check(watch_hits > 20 && watch_misses > 20, $sformatf(
          "watch traffic too narrow: %0d hits, %0d misses", watch_hits, watch_misses));
    $display("%0t   watch: %0d hits, %0d misses", $time, watch_hits, watch_misses);
    run_case("watchpoint matches of loads and stores in every slot", errors_at_start);
  endtask

  // DEBUG ACCESS TO THE POINTER FILE
  // The port answers in the cycle of the request, and a write lands at the next edge.
  task automatic dbg_ptr(logic we, int unsigned idx, logic [31:0] wdata, output logic [31:0] rdata,
                         output logic double);
    @(negedge clk);
    dbg_req = 1'b1;
    dbg_we = we;
    dbg_idx = 5'(idx);
    dbg_wdata = wdata;
    #1;
    rdata  = lsu.dbg_ptr_rdata;
    double = lsu.dbg_ptr_double;
    @(negedge clk);
    dbg_req = 1'b0;
    dbg_we  = 1'b0;
  endtask

  task automatic check_ptrs(string label);
    for (int i = 0; i < 32; i++) begin
      logic [31:0] value;
      logic double;
      dbg_ptr(1'b0, i, '0, value, double);
      check(value == m_ptr[i] && !double, $sformatf(
            "%s: debug read of pointer %0d got %h (double %0d), expected %h",
            label,
            i,
            value,
            double,
            m_ptr[i]
            ));
    end
  endtask

  task automatic case_dbg_ptr();
    int unsigned errors_at_start = errors;
    logic [31:0] value;
    logic double;
    logic [38:0] word;
    int unsigned idx;
    dma_rate = 30;
    wait_idle("debug pointer setup");
    for (int i = 0; i < 32; i++) begin
      m_ptr[i] = $urandom;
      dbg_ptr(1'b1, i, m_ptr[i], value, double);
    end
    check_ptrs("debug writes");

    // a single-bit error reads corrected
    idx  = $urandom_range(31);
    word = dut.u_ptrfile.regs_q[idx];
    @(negedge clk);
    dut.u_ptrfile.regs_q[idx] = word ^ (39'h1 << $urandom_range(38));
    dbg_ptr(1'b0, idx, '0, value, double);
    check(value == m_ptr[idx] && !double, $sformatf(
          "pointer %0d with one bad bit read %h (double %0d), expected %h",
          idx,
          value,
          double,
          m_ptr[idx]
          ));

    // a double error reads the raw data bits
    idx  = (idx + 1) % 32;
    word = dut.u_ptrfile.regs_q[idx] ^ 39'h0_0000_0005;
    @(negedge clk);
    dut.u_ptrfile.regs_q[idx] = word;
    dbg_ptr(1'b0, idx, '0, value, double);
    check(double && value == word[31:0], $sformatf(
          "pointer %0d with two bad bits read %h (double %0d), expected raw %h",
          idx,
          value,
          double,
          word[31:0]
          ));
    dbg_ptr(1'b1, idx, m_ptr[idx], value, double);
    check_ptrs("after the error cases");

    // pointers written over the debug port carry the traffic
    for (int i = 0; i < 32; i++) m_ptr[i] = '0;
    m_ptr[preg(PkPtr, 0)] = RegionA;
    m_ptr[preg(PkPtr, 1)] = RegionB;
    m_ptr[preg(PkPtr, 2)] = ExtBase;
    for (int p = 4; p < 8; p++) begin
      m_ptr[preg(PkPtr, 3'(p))]  = RegionA + 32'h100 * 32'(p - 3);
      m_ptr[preg(PkBase, 3'(p))] = RegionA + 32'h100 * 32'(p - 3);
      m_ptr[preg(PkLen, 3'(p))]  = 32'h40 >> (p - 4);
    end
    m_ptr[preg(PkMod, 6)] = 32'h2;
    m_ptr[preg(PkMod, 7)] = 32'hffff_fffe;
    for (int i = 0; i < 32; i++) dbg_ptr(1'b1, i, m_ptr[i], value, double);
    g_ptr = m_ptr;
    random_traffic(300, 2, 0);
    dma_rate = 0;
    wait_idle("traffic on debug pointers");
    check_image("debug pointers", 1'b0);
    check_ptrs("after traffic");
    run_case("debug reads and writes of the pointer file, corrected and double errors",
             errors_at_start);
  endtask

  // CORE RESET
  // The core side is reset for two cycles while halfword stores, each a read-modify-write,
  // wait in the buffer, a DMA stream runs on the next bank and debug accesses on another.
  // The stores and every DMA and debug access must land, and the pointers read zero.
  task automatic case_core_reset();
    int unsigned errors_at_start = errors;
    int unsigned dma_before;
    int unsigned dma_in_reset;
    int unsigned dbg_before;
    int unsigned dbg_in_reset;
    logic [31:0] id;
    setup_pointers();
    wait_idle("core reset setup");
    bubble_pct = 0;
    dma_pin_bank = 3;
    dma_rate = 100;
    dbg_pin_bank = 6;
    dbg_rate = 100;
    for (int k = 0; k < 4; k++) begin
      push_bundle(bundle(
                  op_mem(
                      OpSt, SizeH, 0, 1, AmOffset, 16'(128 * k + 18), 0, 0
                  ),
                  op_mem(
                      OpSt, SizeH, 0, 1, AmOffset, 16'(128 * k + 80), 0, 0
                  ),
                  {
                    $urandom, $urandom
                  },
                  64'($urandom)
                  ));
    end
    id = prog_q[$].id;
    wait_in_w(id);
    @(negedge clk);
    check(pipe_empty(), "pipeline not empty before the core reset");
    check(!sb_empty, "store buffer empty before the core reset, the case tests nothing");
    dma_before = dma_done;
    dbg_before = dbg_done;
    core_rst_n = 1'b0;
    repeat (SoftResetCycles) @(negedge clk);
    dma_in_reset = dma_done - dma_before;
    dbg_in_reset = dbg_done - dbg_before;
    core_rst_n   = 1'b1;
    foreach (m_ptr[i]) m_ptr[i] = '0;
    g_ptr = m_ptr;
    check(dma_in_reset != 0, "no DMA beat granted during the core reset");
    check(dbg_in_reset != 0, "no debug access granted during the core reset");
    repeat (10) @(negedge clk);
    dma_rate = 0;
    dma_pin_bank = -1;
    dbg_rate = 0;
    dbg_pin_bank = -1;
    wait_idle("core reset");
    check_image("core reset", 1'b0);
    check_ptrs("after the core reset");

    // the core side works again
    dma_rate = 30;
    setup_pointers();
    random_traffic(200, 2, 0);
    dma_rate = 0;
    wait_idle("traffic after the core reset");
    check_image("traffic after the core reset", 1'b0);
    run_case("core reset with stores buffered and a DMA stream running", errors_at_start);
  endtask

  // TEST SEQUENCE
  initial begin
    int unsigned seed;
    int unsigned bundles;
    // the simulator's own seed applies unless +SEED overrides it
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("BUNDLES=%d", bundles)) bundles = 3000;
    init_code();
    foreach (m_ptr[i]) m_ptr[i] = '0;
    g_ptr = m_ptr;
    dma_we_q = 1'b0;
    dma_addr_q = '0;
    dma_wdata_q = '0;
    dma_strb_q = '0;
    dbg_we_q = 1'b0;
    dbg_addr_q = '0;
    dbg_wdata_q = '0;
    dbg_strb_q = '0;
    ext_rdata_q = '0;
    ext_err_q = 1'b0;
    // The array is filled after the first edge, because one simulator clears unreset
    // arrays when it starts and that can come after this block's first statements.
    repeat (2) @(posedge clk);
    init_memory();
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    case_halfword_merge();
    case_streams();
    case_partial_cover();
    case_store_then_load();
    case_dma_buffered();
    case_full_buffer();
    case_store_under_dma_stream();
    case_error_under_store();
    case_ecc();
    case_scrub_walk();
    case_generators();
    case_ext_order();
    case_three_slots();
    case_exceptions();
    case_watch();
    case_dbg_ptr();
    case_core_reset();
    case_reset();
    case_random(bundles);
    case_debug_buffered();
    case_debug_ecc();
    case_debug_bound();
    case_debug_reset();
    case_debug_random(bundles);

    $display("%0d checks, %0d errors, %0d traps, %0d bundles committed", checks, errors, traps,
             committed);
    $display(
        "scenarios: %0d full-buffer cycles, %0d room stalls, %0d forwarded loads, %0d late pointer reads",
        sb_full_cycles, room_stall_cycles, forwarded_loads, late_pointer_reads);
    $display(
        "scenarios: %0d aged DMA grants, %0d locked bank cycles, %0d shared reads, %0d store ECC reports",
        aged_dma_grants, locked_cycles, shared_reads, store_ecc_pulses);
    $display("debug: %0d accesses, %0d aged grants, %0d cycles waiting on the buffer", dbg_done,
             aged_dbg_grants, dbg_buffer_waits);
    $display("longest waits: load %0d cycles, ready DMA %0d cycles, ready debug %0d cycles",
             max_load_wait, max_dma_wait, max_dbg_wait);
    $display("%0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0) $error("tb_dtcm: %0d cases failed", cases_failed);
    $finish;
  end

endmodule
