// Smoke test of nd_top with hand-assembled programs loaded through the AXI slave and run to HALT.
module tb_core;
  import nd_pkg::*;

  localparam int unsigned Watchdog = 2000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // DUT PORTS
  logic        fetch_enable = 1'b0;
  logic        core_halted;
  logic        machine_check;
  logic        fault_event;
  logic [63:0] irq = '0;

  logic [ 3:0] m_axi_awid;
  logic [31:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic        m_axi_awlock;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic        m_axi_awvalid;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_bready;
  logic [ 3:0] m_axi_arid;
  logic [31:0] m_axi_araddr;
  logic [ 7:0] m_axi_arlen;
  logic [ 2:0] m_axi_arsize;
  logic [ 1:0] m_axi_arburst;
  logic        m_axi_arlock;
  logic [ 3:0] m_axi_arcache;
  logic [ 2:0] m_axi_arprot;
  logic        m_axi_arvalid;
  logic        m_axi_rready;

  logic [ 3:0] s_axi_awid = '0;
  logic [31:0] s_axi_awaddr = '0;
  logic [ 7:0] s_axi_awlen = '0;
  logic [ 2:0] s_axi_awsize = 3'd3;
  logic [ 1:0] s_axi_awburst = 2'b01;
  logic        s_axi_awlock = 1'b0;
  logic [ 3:0] s_axi_awcache = '0;
  logic [ 2:0] s_axi_awprot = '0;
  logic        s_axi_awvalid = 1'b0;
  logic        s_axi_awready;
  logic [63:0] s_axi_wdata = '0;
  logic [ 7:0] s_axi_wstrb = '1;
  logic        s_axi_wlast = 1'b1;
  logic        s_axi_wvalid = 1'b0;
  logic        s_axi_wready;
  logic [ 3:0] s_axi_bid;
  logic [ 1:0] s_axi_bresp;
  logic        s_axi_bvalid;
  logic        s_axi_bready = 1'b0;
  logic [ 3:0] s_axi_arid = '0;
  logic [31:0] s_axi_araddr = '0;
  logic [ 7:0] s_axi_arlen = '0;
  logic [ 2:0] s_axi_arsize = 3'd3;
  logic [ 1:0] s_axi_arburst = 2'b01;
  logic        s_axi_arlock = 1'b0;
  logic [ 3:0] s_axi_arcache = '0;
  logic [ 2:0] s_axi_arprot = '0;
  logic        s_axi_arvalid = 1'b0;
  logic        s_axi_arready;
  logic [ 3:0] s_axi_rid;
  logic [63:0] s_axi_rdata;
  logic [ 1:0] s_axi_rresp;
  logic        s_axi_rlast;
  logic        s_axi_rvalid;
  logic        s_axi_rready = 1'b1;

  // EXTERNAL MEMORY ON THE AXI MASTER
  logic        ext_awready = 1'b1;
  logic        ext_wready = 1'b1;
  logic        ext_bvalid = 1'b0;
  logic        ext_arready = 1'b1;
  logic        ext_rvalid = 1'b0;
  logic [63:0] ext_rdata = '0;

  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  nd_top u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fetch_enable_i (fetch_enable),
      .core_halted_o  (core_halted),
      .machine_check_o(machine_check),
      .fault_event_o  (fault_event),
      .irq_i          (irq),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awlock   (m_axi_awlock),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (ext_awready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (ext_wready),
      .m_axi_bid      ('0),
      .m_axi_bresp    ('0),
      .m_axi_bvalid   (ext_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arlock   (m_axi_arlock),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (ext_arready),
      .m_axi_rid      ('0),
      .m_axi_rdata    (ext_rdata),
      .m_axi_rresp    ('0),
      .m_axi_rlast    (ext_rvalid),
      .m_axi_rvalid   (ext_rvalid),
      .m_axi_rready   (m_axi_rready),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awlock   (s_axi_awlock),
      .s_axi_awcache  (s_axi_awcache),
      .s_axi_awprot   (s_axi_awprot),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arlock   (s_axi_arlock),
      .s_axi_arcache  (s_axi_arcache),
      .s_axi_arprot   (s_axi_arprot),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
      .paddr          ('0),
      .psel           (1'b0),
      .penable        (1'b0),
      .pwrite         (1'b0),
      .pwdata         ('0),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr)
  );

  // A 32-bit word never written reads as its byte address XOR 0x5a5a_0000.
  logic [63:0] ext_mem            [logic [28:0]];
  logic [28:0] ext_aw_word;
  logic [63:0] ext_w_data;
  logic [ 7:0] ext_w_strb;
  bit          ext_aw_seen = 1'b0;
  bit          ext_w_seen = 1'b0;

  function automatic logic [63:0] ext_word(logic [28:0] index);
    if (ext_mem.exists(index)) return ext_mem[index];
    return {{index, 3'b100} ^ 32'h5a5a_0000, {index, 3'b000} ^ 32'h5a5a_0000};
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      ext_rvalid <= 1'b0;
      ext_bvalid <= 1'b0;
      ext_aw_seen = 1'b0;
      ext_w_seen  = 1'b0;
    end else begin
      if (ext_rvalid && m_axi_rready) ext_rvalid <= 1'b0;
      if (m_axi_arvalid && ext_arready) begin
        ext_rdata  <= ext_word(m_axi_araddr[31:3]);
        ext_rvalid <= 1'b1;
      end
      if (ext_bvalid && m_axi_bready) ext_bvalid <= 1'b0;
      if (m_axi_awvalid && ext_awready) begin
        ext_aw_word = m_axi_awaddr[31:3];
        ext_aw_seen = 1'b1;
      end
      if (m_axi_wvalid && ext_wready) begin
        ext_w_data = m_axi_wdata;
        ext_w_strb = m_axi_wstrb;
        ext_w_seen = 1'b1;
      end
      if (ext_aw_seen && ext_w_seen) begin
        logic [63:0] word;
        word = ext_word(ext_aw_word);
        for (int b = 0; b < 8; b++) begin
          if (ext_w_strb[b]) word[8*b+:8] = ext_w_data[8*b+:8];
        end
        ext_mem[ext_aw_word] = word;
        ext_bvalid <= 1'b1;
        ext_aw_seen = 1'b0;
        ext_w_seen  = 1'b0;
      end
    end
  end

  // RESULTS
  int unsigned passed = 0;
  int unsigned failed = 0;
  string test_name = "";

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s: %s", test_name, what);
    end
  endfunction

  // PROGRAM ASSEMBLY
  typedef logic [SylW-1:0] syl_t;

  typedef enum int {
    FixBranch,  // offset field: parcels from the bundle to the target
    FixLoopEnd  // end field: parcels from the bundle to the last body bundle
  } fix_kind_e;

  typedef struct {
    int unsigned syl_index;
    int unsigned bundle;
    int unsigned target;
    fix_kind_e   kind;
  } fixup_t;

  syl_t        code        [$];
  int unsigned bundle_start[$];
  fixup_t      fixups      [$];

  function automatic void clear_program();
    code.delete();
    bundle_start.delete();
    fixups.delete();
  endfunction

  function automatic int unsigned bundle_pc(int unsigned bundle);
    return (SylW / 8) * bundle_start[bundle];
  endfunction

  function automatic int unsigned add_bundle(input syl_t syls[$]);
    int unsigned index = bundle_start.size();
    bundle_start.push_back(code.size());
    foreach (syls[i]) begin
      syl_t s = syls[i];
      s[StopBit] = (i == syls.size() - 1);
      code.push_back(s);
    end
    return index;
  endfunction

  // The branch syllable must be the last one of its bundle.
  function automatic void add_fixup(int unsigned bundle, int unsigned target, fix_kind_e kind);
    int unsigned last;
    last = (bundle + 1 < bundle_start.size()) ? bundle_start[bundle+1] - 1 : code.size() - 1;
    fixups.push_back('{syl_index: last, bundle: bundle, target: target, kind: kind});
  endfunction

  function automatic void resolve_fixups();
    foreach (fixups[i]) begin
      int parcels = (int'(bundle_pc(fixups[i].target)) - int'(bundle_pc(fixups[i].bundle))) / 2;
      if (fixups[i].kind == FixBranch) begin
        code[fixups[i].syl_index][BOffLsb+:BOffW] = BOffW'(parcels);
      end else begin
        code[fixups[i].syl_index][BLoopEndLsb+:BLoopEndW] = BLoopEndW'(parcels);
      end
    end
  endfunction

  // SYLLABLE ENCODERS
  function automatic syl_t arith(int slot, aop_e op, int dst, int src1, int src2, int mod,
                                 int refreg, int reffu, int ctl = 0);
    syl_t s = '0;
    s[SlotLsb+:SlotIdW] = SlotIdW'(slot);
    s[OpcodeLsb+:OpcodeW] = op;
    s[ADstLsb+:RegFieldW] = RegFieldW'(dst);
    s[ASrc1Lsb+:RegFieldW] = RegFieldW'(src1);
    s[ASrc2Lsb+:RegFieldW] = RegFieldW'(src2);
    s[ACtlLsb+:CtlW] = CtlW'(ctl);
    s[AModBit] = mod[0];
    s[ARefRegLsb+:TrfIdxW] = TrfIdxW'(refreg);
    s[ARefFuLsb+:FuIdW] = FuIdW'(reffu);
    return s;
  endfunction

  function automatic syl_t arith_imm(int slot, aop_e op, int dst, int src1, int imm, int mod,
                                     int refreg, int reffu);
    syl_t s = arith(slot, op, dst, src1, 0, mod, refreg, reffu);
    s[AImmBit] = 1'b1;
    s[AImmLsb+:ImmW] = ImmW'(imm);
    return s;
  endfunction

  // Original on the first slot, duplicate on the second, as a same-bundle pair.
  function automatic void pair(ref syl_t syls[$], input int slot_a, input int slot_b,
                               input aop_e op, input int dst, input int src1, input int src2,
                               input int refreg, input int ctl = 0);
    syls.push_back(arith(slot_a, op, dst, src1, src2, 0, refreg, slot_b, ctl));
    syls.push_back(arith(slot_b, op, dst, src1, src2, 1, refreg, slot_a, ctl));
  endfunction

  function automatic void fma_pair(ref syl_t syls[$], input int slot_a, input int slot_b,
                                   input aop_e op, input int dst, input int src1, input int src2,
                                   input int src3, input int refreg, input int ctl = 0);
    syl_t original = arith(slot_a, op, dst, src1, src2, 0, refreg, slot_b, ctl);
    syl_t duplicate = arith(slot_b, op, dst, src1, src2, 1, refreg, slot_a, ctl);
    original[ASrc3Lsb+:RegFieldW]  = RegFieldW'(src3);
    duplicate[ASrc3Lsb+:RegFieldW] = RegFieldW'(src3);
    syls.push_back(original);
    syls.push_back(duplicate);
  endfunction

  function automatic void pair_imm(ref syl_t syls[$], input int slot_a, input int slot_b,
                                   input aop_e op, input int dst, input int src1, input int imm,
                                   input int refreg);
    syls.push_back(arith_imm(slot_a, op, dst, src1, imm, 0, refreg, slot_b));
    syls.push_back(arith_imm(slot_b, op, dst, src1, imm, 1, refreg, slot_a));
  endfunction

  function automatic syl_t branch(bop_e op, int reg_field = 0, logic [2:0] cond = CondAlways);
    syl_t s = '0;
    s[SlotLsb+:SlotIdW] = SlotB;
    s[OpcodeLsb+:OpcodeW] = op;
    s[BCondLsb+:3] = cond;
    s[BRegLsb+:RegFieldW] = RegFieldW'(reg_field);
    return s;
  endfunction

  function automatic syl_t csr_op(bop_e op, int reg_field, logic [CsrAddrW-1:0] csr);
    syl_t s = branch(op, reg_field);
    s[BCsrLsb+:CsrAddrW] = csr;
    return s;
  endfunction

  function automatic syl_t loop_setup(int loop_idx, int count);
    syl_t s = branch(OpLoop);
    s[BLoopIdxBit]  = loop_idx[0];
    s[LoopCntW-1:0] = LoopCntW'(count);
    return s;
  endfunction

  function automatic syl_t ls_mem(logic [SlotIdW-1:0] slot, lop_e op, int reg_field, int ptr,
                                  lsize_e size, int offset, bit uns = 1'b0,
                                  amode_e amode = AmOffset);
    syl_t s = '0;
    s[SlotLsb+:SlotIdW] = SlotIdW'(slot);
    s[OpcodeLsb+:OpcodeW] = op;
    s[LRegLsb+:RegFieldW] = RegFieldW'(reg_field);
    s[LPtrLsb+:PtrIdxW] = PtrIdxW'(ptr);
    s[LSizeLsb+:2] = size;
    s[LUnsBit] = uns;
    s[LModeLsb+:2] = amode;
    s[LOffLsb+:16] = 16'(offset);
    return s;
  endfunction

  function automatic syl_t ls_pseti(logic [SlotIdW-1:0] slot, pkind_e kind, int index,
                                    logic [31:0] value);
    syl_t s = '0;
    s[SlotLsb+:SlotIdW] = SlotIdW'(slot);
    s[OpcodeLsb+:OpcodeW] = OpPseti;
    s[LSetKindLsb+:2] = kind;
    s[LSetIdxLsb+:PtrIdxW] = PtrIdxW'(index);
    s[31:0] = value;
    return s;
  endfunction

  function automatic syl_t ls_pget(logic [SlotIdW-1:0] slot, int reg_field, pkind_e kind,
                                   int index);
    syl_t s = '0;
    s[SlotLsb+:SlotIdW] = SlotIdW'(slot);
    s[OpcodeLsb+:OpcodeW] = OpPget;
    s[LRegLsb+:RegFieldW] = RegFieldW'(reg_field);
    s[LKindLsb+:2] = kind;
    s[LIdxLsb+:PtrIdxW] = PtrIdxW'(index);
    return s;
  endfunction

  // AXI SLAVE WRITES
  task automatic axi_write(input logic [31:0] addr, input logic [63:0] data);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    s_axi_awaddr  <= addr;
    s_axi_awvalid <= 1'b1;
    s_axi_wdata   <= data;
    s_axi_wvalid  <= 1'b1;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (s_axi_awvalid && s_axi_awready) begin
        aw_done = 1'b1;
        s_axi_awvalid <= 1'b0;
      end
      if (s_axi_wvalid && s_axi_wready) begin
        w_done = 1'b1;
        s_axi_wvalid <= 1'b0;
      end
    end
    s_axi_bready <= 1'b1;
    do @(posedge clk); while (!s_axi_bvalid);
    s_axi_bready <= 1'b0;
    check(s_axi_bresp == 2'b00, $sformatf("AXI write to %h answered %0d", addr, s_axi_bresp));
  endtask

  task automatic load_program();
    logic [7:0] image[$];
    resolve_fixups();
    foreach (code[i]) begin
      for (int b = 0; b < SylW / 8; b++) image.push_back(code[i][8*b+:8]);
    end
    while (image.size() % 8 != 0) image.push_back('0);
    for (int w = 0; w < image.size() / 8; w++) begin
      logic [63:0] word;
      for (int b = 0; b < 8; b++) word[8*b+:8] = image[8*w+b];
      axi_write(32'(8 * w), word);
    end
  endtask

  // TRACE MONITOR
  logic        [Xlen-1:0] regs              [NumRegs];
  logic        [AccW-1:0] accs              [ NumAcc];
  int unsigned            commits;
  int unsigned            traps;
  int unsigned            reg_writes        [NumRegs];
  bit                     halted_seen;
  trace_t                 last_trap;
  trace_t                 trap_log          [      $];
  bit                     monitor_on = 1'b0;
  int unsigned            trace_cycle;
  int unsigned            last_commit_cycle;
  logic        [ PcW-1:0] last_commit_pc;
  int unsigned            debug_entries;
  int unsigned            debug_cycle;
  int unsigned            ground_entries;

  always @(posedge clk) begin
    if (monitor_on && rst_n) begin
      trace_t t;
      t = u_dut.u_core.trace;
      trace_cycle++;
      if (t.debug) begin
        debug_entries++;
        debug_cycle = trace_cycle;
        check(!t.valid && !t.trap, "debug halt listed with a commit or trap");
        check(t.pc == u_dut.debug_bus.dpc, $sformatf(
              "debug entry PC %h, DPC %h", t.pc, u_dut.debug_bus.dpc));
      end
      if (t.ground) begin
        ground_entries++;
        check(t.valid, "ground flag without a committing bundle");
      end
      if (t.valid) begin
        commits++;
        last_commit_cycle = trace_cycle;
        last_commit_pc = t.pc;
        for (int p = 0; p < NumWrPorts; p++) begin
          if (t.reg_wr[p].valid) begin
            regs[t.reg_wr[p].addr] = t.reg_wr[p].data;
            reg_writes[t.reg_wr[p].addr]++;
          end
        end
        for (int s = 0; s < NumAslots; s++) begin
          if (t.acc_wr[s].valid) accs[t.acc_wr[s].addr] = t.acc_wr[s].data;
        end
        if (t.halt) halted_seen = 1'b1;
      end
      if (t.trap) begin
        traps++;
        last_trap = t;
        trap_log.push_back(t);
      end
    end
  end

  // FLIP INJECTION
  // The ALU result of flip_slot is flipped for one cycle the first time it
  // equals flip_match. The flip may land in a bundle that is replayed later.
  int                 flip_slot = -1;
  logic        [31:0] flip_match;
  logic        [31:0] flip_mask;
  int unsigned        fault_events;
  int unsigned        last_cycles;

  for (genvar s = 0; s < NumAslots; s++) begin : g_flip
    bit forcing = 1'b0;
    logic [Xlen-1:0] flipped;

    always @(negedge clk) begin
      if (forcing) begin
        release u_dut.u_core.g_aslot[s].u_aslot.u_alu.result;
        forcing   = 1'b0;
        flip_slot = -1;
      end else if (flip_slot == s && u_dut.u_core.g_aslot[s].u_aslot.u_alu.result == Xlen'(flip_match)) begin
        flipped = Xlen'(flip_match ^ flip_mask);
        force u_dut.u_core.g_aslot[s].u_aslot.u_alu.result = flipped;
        forcing = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (monitor_on && rst_n && fault_event) fault_events++;
  end

  // TEST RUNNER
  task automatic start_test(string name);
    test_name = name;
    clear_program();
    for (int r = 0; r < NumRegs; r++) begin
      regs[r] = '0;
      reg_writes[r] = 0;
    end
    for (int a = 0; a < NumAcc; a++) accs[a] = '0;
    commits = 0;
    traps = 0;
    fault_events = 0;
    trace_cycle = 0;
    debug_entries = 0;
    debug_cycle = 0;
    ground_entries = 0;
    halted_seen = 1'b0;
    last_trap = '0;
    trap_log.delete();
  endtask

  // Register words to corrupt after reset: two flipped bits make a word uncorrectable.
  int unsigned flip_reg[$];
  int unsigned flip_bits[$];
  int unsigned flip_acc[$];
  int unsigned flip_acc_bits[$];

  task automatic boot_program();
    fetch_enable = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    load_program();
    foreach (flip_reg[i]) begin
      for (int b = 0; b < flip_bits[i]; b++) begin
        u_dut.u_core.u_operands.u_regfile.words_q[flip_reg[i]][3*b+1] ^= 1'b1;
      end
    end
    foreach (flip_acc[i]) begin
      for (int b = 0; b < flip_acc_bits[i]; b++) begin
        u_dut.u_core.u_operands.u_accfile.words_q[flip_acc[i]][3*b+1] ^= 1'b1;
      end
    end
    flip_reg.delete();
    flip_bits.delete();
    flip_acc.delete();
    flip_acc_bits.delete();
    monitor_on = 1'b1;
    fetch_enable <= 1'b1;
  endtask

  task automatic run_program(int unsigned expect_traps = 0, bit expect_mcheck = 1'b0);
    int unsigned cycles = 0;
    boot_program();
    finish_program(cycles, expect_traps, expect_mcheck);
  endtask

  task automatic finish_program(inout int unsigned cycles, input int unsigned expect_traps = 0,
                                input bit expect_mcheck = 1'b0);
    while (!halted_seen && cycles < Watchdog) begin
      @(posedge clk);
      cycles++;
    end
    repeat (4) @(posedge clk);
    monitor_on = 1'b0;
    fetch_enable <= 1'b0;
    check(halted_seen, $sformatf(
          "no HALT committed within %0d cycles (%0d commits)", cycles, commits));
    check(machine_check == expect_mcheck, $sformatf("machine_check_o %0b", machine_check));
    check(traps == expect_traps, $sformatf("%0d traps, expected %0d", traps, expect_traps));
    $display("%s: %0d bundles committed in %0d cycles", test_name, commits, cycles);
    last_cycles = cycles;
  endtask

  function automatic void expect_reg(int r, logic [31:0] value);
    check(regs[r] == Xlen'(value), $sformatf("r%0d = %h, expected %h", r, regs[r], Xlen'(value)));
  endfunction

  function automatic void expect_commits(int unsigned count);
    check(commits == count, $sformatf("%0d commits, expected %0d", commits, count));
  endfunction

  function automatic void expect_acc(int a, logic [39:0] value);
    check(accs[a] == AccW'(value), $sformatf("a%0d = %h, expected %h", a, accs[a], AccW'(value)));
  endfunction

  // TESTS
  task automatic test_alu_pairs();
    syl_t b[$];
    start_test("alu_pairs");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 5, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 2, 1, 7, 0);
    void'(add_bundle(b));
    b = {};
    pair(b, 2, 3, OpSub, 3, 2, 1, 1);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 1, 2, OpXor, 4, 3, 'h0f, 2);
    pair(b, 0, 3, OpAdd, 5, 3, 4, 3);
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_reg(1, 5);
    expect_reg(2, 12);
    expect_reg(3, 7);
    expect_reg(4, 8);
    // r5 reads r3 (7, bypassed from E2) and the old r4 (0) in the same bundle as r4's write
    expect_reg(5, 7);
    expect_commits(5);
  endtask

  // A flip on the duplicate of a same-bundle pair: A0 votes, A3 is marked,
  // and the younger bundles replay and read the majority.
  task automatic test_vote_same();
    syl_t b[$];
    start_test("vote_same");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 5, 0);
    void'(add_bundle(b));
    b = {};
    pair(b, 2, 3, OpAdd, 2, 1, 1, 1);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 3, 2, 1, 2);
    void'(add_bundle(b));
    b = {};
    pair(b, 2, 3, OpAdd, 4, 3, 2, 3);
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 20, CsrFaultVec)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    flip_slot  = 3;
    flip_match = 32'd10;
    flip_mask  = 32'h100;
    run_program();
    check(flip_slot == -1, "flip never fired");
    expect_reg(2, 10);
    expect_reg(3, 11);
    expect_reg(4, 21);
    expect_reg(20, 32'h1000);
    expect_commits(6);
    check(fault_events == 1, $sformatf("%0d fault events, expected 1", fault_events));
  endtask

  // A flip on a split duplicate, with a counted branch loop behind it that
  // is replayed against its kept predictions. A2 is marked, so the last pair
  // writes through A3.
  task automatic test_vote_split();
    syl_t b[$];
    int unsigned body;
    int unsigned back;
    start_test("vote_split");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 3, 0);
    void'(add_bundle(b));
    b = {arith_imm(1, OpAdd, 5, 1, 7, 0, 4, 2)};
    void'(add_bundle(b));
    b = {arith_imm(2, OpAdd, 5, 1, 7, 1, 4, 1)};
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 1, -1, 5);
    body = add_bundle(b);
    b = {branch(OpBr, 1, CondNez)};
    back = add_bundle(b);
    add_fixup(back, body, FixBranch);
    b = {};
    pair(b, 2, 3, OpAdd, 6, 5, 1, 6);
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 20, CsrFaultVec)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    flip_slot  = 2;
    flip_match = 32'd10;
    flip_mask  = 32'h1;
    run_program();
    check(flip_slot == -1, "flip never fired");
    expect_reg(5, 10);
    expect_reg(1, 0);
    expect_reg(6, 10);
    expect_reg(20, 32'h100);
    expect_commits(12);
    check(fault_events == 1, $sformatf("%0d fault events, expected 1", fault_events));
  endtask

  // A split duplicate on a marked operator forwards its original's value to
  // the next bundles, which issue as early as without the mark.
  task automatic marked_split_program(int mark, int gap);
    syl_t b[$];
    b = {};
    pair_imm(b, 0, 1, OpAdd, 7, 0, mark, 0);
    void'(add_bundle(b));
    b = {csr_op(OpCsrw, 7, CsrFaultVec)};
    void'(add_bundle(b));
    // bundles discarded behind the CSRW still compute, so the flip target stays clear of them
    for (int n = 0; n < 6; n++) begin
      b = {branch(OpBnop)};
      void'(add_bundle(b));
    end
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 5, 0);
    void'(add_bundle(b));
    b = {arith_imm(1, OpAdd, 5, 1, 7, 0, 4, 2)};
    void'(add_bundle(b));
    for (int n = 0; n < gap; n++) begin
      b = {branch(OpBnop)};
      void'(add_bundle(b));
    end
    b = {arith_imm(2, OpAdd, 5, 1, 7, 1, 4, 1)};
    void'(add_bundle(b));
    b = {};
    pair(b, 0, 3, OpAdd, 6, 5, 5, 1);
    void'(add_bundle(b));
    b = {};
    pair(b, 0, 1, OpAdd, 8, 6, 5, 2);
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
  endtask

  task automatic test_marked_split();
    int unsigned clean_cycles;
    for (int gap = 0; gap < 5; gap++) begin
      start_test($sformatf("marked_split_gap%0d_clean", gap));
      marked_split_program(0, gap);
      run_program();
      clean_cycles = last_cycles;
      expect_reg(6, 24);
      expect_reg(8, 36);
      // A2's own result is wrong, so only the original's value gives r6 and r8.
      start_test($sformatf("marked_split_gap%0d", gap));
      marked_split_program('h100, gap);
      flip_slot  = 2;
      flip_match = 32'd12;
      flip_mask  = 32'h40;
      run_program();
      check(flip_slot == -1, "flip never fired");
      flip_slot = -1;
      expect_reg(5, 12);
      expect_reg(6, 24);
      expect_reg(8, 36);
      check(last_cycles == clean_cycles, $sformatf(
            "%0d cycles with A2 marked, %0d without", last_cycles, clean_cycles));
    end
  endtask

  task automatic test_branch_loop();
    syl_t b[$];
    int unsigned body;
    int unsigned back;
    start_test("branch_loop");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 3, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 2, 2, 1, 0);
    pair_imm(b, 2, 3, OpAdd, 1, 1, -1, 1);
    body = add_bundle(b);
    b = {branch(OpBr, 1, CondNez)};
    back = add_bundle(b);
    add_fixup(back, body, FixBranch);
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_reg(1, 0);
    expect_reg(2, 3);
    expect_commits(1 + 3 * 2 + 1);
  endtask

  task automatic test_call_return();
    syl_t b[$];
    int unsigned call;
    int unsigned callee;
    start_test("call_return");
    b = {branch(OpCall, 10)};
    call = add_bundle(b);
    b = {};
    pair_imm(b, 0, 1, OpAdd, 6, 0, 1, 0);
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 2, 3, OpAdd, 7, 0, 9, 0);
    callee = add_bundle(b);
    add_fixup(call, callee, FixBranch);
    b = {branch(OpJr, 10)};
    void'(add_bundle(b));
    run_program();
    expect_reg(10, bundle_pc(call) + SylW / 8);
    expect_reg(7, 9);
    expect_reg(6, 1);
    expect_commits(5);
  endtask

  task automatic test_hw_loop();
    syl_t b[$];
    int unsigned setup;
    int unsigned body;
    start_test("hw_loop");
    b = {loop_setup(1, 4)};
    setup = add_bundle(b);
    b = {};
    pair_imm(b, 0, 1, OpAdd, 3, 3, 2, 0);
    body = add_bundle(b);
    add_fixup(setup, body, FixLoopEnd);
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_commits(6);
    expect_reg(3, 8);
    check(reg_writes[3] == 4, $sformatf("r3 written %0d times, expected 4", reg_writes[3]));
  endtask

  task automatic test_mac_interlock();
    syl_t b[$];
    start_test("mac_interlock");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 3, 0);
    pair_imm(b, 2, 3, OpAdd, 2, 0, 5, 1);
    void'(add_bundle(b));
    b = {};
    pair(b, 0, 1, OpMul, 3, 1, 2, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 2, 3, OpAdd, 4, 3, 1, 0);
    void'(add_bundle(b));
    b = {};
    pair(b, 1, 2, OpAccw, 1, 2, 0, 0, 1 << CtlZero);
    void'(add_bundle(b));
    b = {};
    pair(b, 1, 2, OpMac, 1, 1, 2, 0);
    void'(add_bundle(b));
    b = {};
    pair(b, 3, 0, OpAccr, 5, 1, 0, 0);
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_commits(7);
    expect_reg(3, 15);
    expect_reg(4, 16);
    expect_acc(1, 20);
    expect_reg(5, 20);
  endtask

  task automatic test_long_mul();
    syl_t b[$];
    start_test("long_mul");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 3, 0);
    pair_imm(b, 2, 3, OpAdd, 2, 0, 5, 1);
    void'(add_bundle(b));
    b = {};
    pair(b, 0, 1, OpMac32, 2, 1, 2, 0, 1 << CtlZero);
    void'(add_bundle(b));
    b = {};
    pair(b, 0, 1, OpMac, 3, 1, 2, 0, 1 << CtlZero);
    void'(add_bundle(b));
    b = {};
    pair(b, 2, 3, OpAccr, 8, 2, 0, 0);
    void'(add_bundle(b));
    b = {};
    pair(b, 2, 3, OpAccr, 9, 3, 0, 0);
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_commits(6);
    expect_reg(8, 15);
    expect_reg(9, 15);
  endtask

  // The expected words are exact binary32 arithmetic on short operands, worked by hand.
  task automatic test_fma();
    syl_t b[$];
    start_test("fma");
    b = {};
    pair_imm(b, 0, 1, OpLui, 1, 0, 'h3fc0, 0);  // 1.5
    pair_imm(b, 2, 3, OpLui, 2, 0, 'h4000, 1);  // 2.0
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpLui, 3, 0, 'h3e80, 0);  // 0.25
    pair_imm(b, 2, 3, OpLui, 13, 0, 'h3380, 1);  // 2^-24
    void'(add_bundle(b));
    b = {};
    fma_pair(b, 0, 1, OpFmadd, 4, 1, 2, 3, 0);
    void'(add_bundle(b));
    // each consumer follows its producer directly, so the interlock must hold it
    b = {};
    fma_pair(b, 1, 2, OpFadd, 5, 4, 1, 0, 0);
    void'(add_bundle(b));
    b = {};
    fma_pair(b, 2, 0, OpFmul, 6, 5, 3, 0, 0);
    pair(b, 3, 1, OpAdd, 7, 4, 0, 1);
    void'(add_bundle(b));
    // only A0 to A2 hold an FMA, so a bundle carries one FMA pair
    b = {};
    fma_pair(b, 0, 2, OpFnmadd, 8, 6, 2, 3, 0, FrmRtz);
    void'(add_bundle(b));
    b = {};
    fma_pair(b, 1, 0, OpFsub, 9, 3, 3, 0, 1, FrmRdn);
    void'(add_bundle(b));
    b = {};
    fma_pair(b, 2, 1, OpFadd, 10, 1, 13, 0, 0);
    void'(add_bundle(b));
    b = {};
    fma_pair(b, 0, 1, OpFadd, 11, 1, 13, 0, 1, FrmRup);
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 12, CsrFlags)};
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 14, 0, FrmRdn, 0);
    void'(add_bundle(b));
    b = {csr_op(OpCsrw, 14, CsrFrm)};
    void'(add_bundle(b));
    b = {};
    fma_pair(b, 2, 0, OpFsub, 15, 3, 3, 0, 0, FrmDyn);
    void'(add_bundle(b));
    b = {};
    fma_pair(b, 1, 2, OpFadd, 16, 1, 13, 0, 1, FrmDyn);
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 17, CsrFrm)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_commits(16);
    expect_reg(4, 32'h4050_0000);  // 1.5 * 2 + 0.25 = 3.25
    expect_reg(5, 32'h4098_0000);  // 3.25 + 1.5 = 4.75
    expect_reg(6, 32'h3f98_0000);  // 4.75 * 0.25 = 1.1875
    expect_reg(7, 32'h4050_0000);  // integer copy of the FMADD result
    expect_reg(8, 32'hc028_0000);  // -(1.1875 * 2) - 0.25 = -2.625
    expect_reg(9, 32'h8000_0000);  // 0.25 - 0.25 under RDN is -0
    expect_reg(10, 32'h3fc0_0000);  // 1.5 + 2^-24 ties to even
    expect_reg(11, 32'h3fc0_0001);  // the same under RUP
    expect_reg(12, 32'h0000_0008);  // FLAGS holds inexact only
    expect_reg(15, 32'h8000_0000);  // dynamic RDN
    expect_reg(16, 32'h3fc0_0000);  // dynamic RDN rounds 1.5 + 2^-24 down
    expect_reg(17, FrmRdn);
  endtask

  // An FMA consumer may issue in the fourth bundle after its producer: with
  // three bundles between them it costs no cycle, with two it waits one.
  task automatic fma_distance_run(input int unsigned gap, input bit dependent,
                                  output int unsigned cycles);
    syl_t b[$];
    start_test($sformatf("fma_distance_%0d_%0d", gap, dependent));
    b = {};
    pair_imm(b, 0, 1, OpLui, 1, 0, 'h3fc0, 0);
    void'(add_bundle(b));
    b = {};
    fma_pair(b, 0, 1, OpFmul, 2, 1, 1, 0, 0);
    void'(add_bundle(b));
    for (int unsigned i = 0; i < gap; i++) begin
      b = {};
      pair_imm(b, 2, 3, OpAdd, 10 + i, 0, i, 0);
      void'(add_bundle(b));
    end
    b = {};
    fma_pair(b, 1, 2, OpFadd, 3, dependent ? 2 : 1, 1, 0, 0);
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_reg(2, 32'h4010_0000);  // 1.5 * 1.5 = 2.25
    expect_reg(3, dependent ? 32'h4070_0000 : 32'h4040_0000);  // 3.75 or 3.0
    cycles = last_cycles;
  endtask

  task automatic test_fma_distance();
    int unsigned dependent_cycles;
    int unsigned independent_cycles;
    fma_distance_run(3, 1'b1, dependent_cycles);
    fma_distance_run(3, 1'b0, independent_cycles);
    check(dependent_cycles == independent_cycles, $sformatf(
          "FMA consumer four bundles later: %0d cycles, %0d without the dependence",
          dependent_cycles,
          independent_cycles
          ));
    fma_distance_run(2, 1'b1, dependent_cycles);
    fma_distance_run(2, 1'b0, independent_cycles);
    check(dependent_cycles == independent_cycles + 1, $sformatf(
          "FMA consumer three bundles later: %0d cycles, %0d without the dependence",
          dependent_cycles,
          independent_cycles
          ));
  endtask

  task automatic test_split_pair();
    syl_t b[$];
    start_test("split_pair");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 4, 0);
    pair_imm(b, 2, 3, OpAdd, 5, 0, 10, 1);
    void'(add_bundle(b));
    b = {arith(0, OpAdd, 5, 5, 1, 0, 3, 1)};
    pair_imm(b, 2, 3, OpAdd, 6, 0, 1, 2);
    void'(add_bundle(b));
    b = {arith(1, OpAdd, 5, 5, 1, 1, 3, 0)};
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 2, 3, OpAdd, 7, 5, 0, 2);
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_commits(5);
    expect_reg(5, 14);
    expect_reg(6, 1);
    expect_reg(7, 14);
    check(reg_writes[5] == 2, $sformatf("r5 written %0d times, expected 2", reg_writes[5]));
  endtask

  task automatic test_bypass_depth();
    syl_t b[$];
    start_test("bypass_depth");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 100, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 2, 3, OpAdd, 2, 1, 1, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 3, 1, 2, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 4, 1, 3, 0);
    pair_imm(b, 2, 3, OpAdd, 1, 1, 1000, 1);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 1, 2, OpAdd, 5, 1, 4, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 3, 0, OpAdd, 6, 1, 5, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 2, OpAdd, 7, 1, 6, 0);
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_commits(8);
    expect_reg(2, 101);
    expect_reg(3, 102);
    expect_reg(4, 103);
    expect_reg(1, 1100);
    expect_reg(5, 1104);
    expect_reg(6, 1105);
    expect_reg(7, 1106);
  endtask

  task automatic test_load_store();
    syl_t b[$];
    start_test("load_store");
    b = {ls_pseti(SlotL0, PkPtr, 0, DtcmBase)};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 'h1234, 0);
    pair_imm(b, 2, 3, OpAdd, 2, 0, -5, 1);
    void'(add_bundle(b));
    b = {ls_mem(SlotL0, OpSt, 1, 0, SizeW, 8), ls_mem(SlotL1, OpSt, 2, 0, SizeW, 12)};
    void'(add_bundle(b));
    b = {ls_mem(SlotL0, OpLd, 4, 0, SizeD, 8)};
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 6, 4, 1, 0);
    pair_imm(b, 2, 3, OpAdd, 7, 5, 0, 1);
    void'(add_bundle(b));
    b = {ls_mem(SlotL0, OpLd, 9, 0, SizeH, 8, 1'b1), ls_mem(SlotL1, OpLd, 8, 0, SizeB, 12)};
    void'(add_bundle(b));
    b = {ls_mem(SlotL0, OpSt, 4, 0, SizeD, 8, 1'b0, AmPostImm)};
    void'(add_bundle(b));
    b = {ls_pget(SlotL1, 10, PkPtr, 0)};
    void'(add_bundle(b));
    b = {ls_mem(SlotL0, OpLd, 11, 0, SizeW, -8)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_commits(9);
    expect_reg(4, 'h1234);
    expect_reg(5, 'hffff_fffb);
    expect_reg(6, 'h1235);
    expect_reg(7, 'hffff_fffb);
    expect_reg(8, 'hffff_fffb);
    expect_reg(9, 'h1234);
    expect_reg(10, DtcmBase + 8);
    expect_reg(11, 'h1234);
  endtask

  // L2 loads, stores and pointer updates beside L0 and L1, with a 64-bit load from L2 used in
  // the next bundle and a bundle of seven syllables.
  task automatic test_load_store_l2();
    syl_t b[$];
    start_test("load_store_l2");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 2, 0, 'h2222, 0);
    pair_imm(b, 2, 3, OpAdd, 3, 0, 'h3333, 1);
    void'(add_bundle(b));
    b = {
      ls_pseti(SlotL0, PkPtr, 0, DtcmBase),
      ls_pseti(SlotL1, PkPtr, 1, DtcmBase + 'h100),
      ls_pseti(SlotL2, PkPtr, 2, DtcmBase + 'h200)
    };
    pair_imm(b, 0, 1, OpAdd, 1, 0, 'h1111, 0);
    pair_imm(b, 2, 3, OpAdd, 5, 0, -7, 1);
    void'(add_bundle(b));
    b = {
      ls_mem(SlotL0, OpSt, 1, 0, SizeW, 0),
      ls_mem(SlotL1, OpSt, 5, 1, SizeW, 4),
      ls_mem(SlotL2, OpSt, 2, 2, SizeD, 8, 1'b0, AmPostImm)
    };
    void'(add_bundle(b));
    b = {
      ls_mem(SlotL0, OpLd, 8, 0, SizeW, 0),
      ls_mem(SlotL1, OpLd, 9, 1, SizeW, 4),
      ls_mem(SlotL2, OpLd, 6, 2, SizeD, -8)
    };
    void'(add_bundle(b));
    b = {};
    pair(b, 0, 1, OpAdd, 10, 6, 7, 0);
    pair(b, 2, 3, OpAdd, 11, 8, 9, 1);
    void'(add_bundle(b));
    b = {ls_pget(SlotL2, 12, PkPtr, 2), ls_mem(SlotL0, OpLd, 13, 1, SizeH, 4, 1'b1)};
    void'(add_bundle(b));
    b = {ls_mem(SlotL2, OpSt, 10, 1, SizeW, 8)};
    void'(add_bundle(b));
    b = {ls_mem(SlotL1, OpLd, 14, 1, SizeW, 8), ls_mem(SlotL2, OpLd, 15, 0, SizeB, 0)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_commits(9);
    expect_reg(6, 'h2222);
    expect_reg(7, 'h3333);
    expect_reg(8, 'h1111);
    expect_reg(9, 'hffff_fff9);
    expect_reg(10, 'h5555);
    expect_reg(11, 'h110a);
    expect_reg(12, DtcmBase + 'h208);
    expect_reg(13, 'hfff9);
    expect_reg(14, 'h5555);
    expect_reg(15, 'h11);
  endtask

  // Three stores of one bundle to one word: the byte of the highest load-store slot is kept.
  task automatic test_store_order_l2();
    syl_t b[$];
    start_test("store_order_l2");
    b = {ls_pseti(SlotL0, PkPtr, 0, DtcmBase + 'h40)};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 'h0101, 0);
    pair_imm(b, 2, 3, OpAdd, 2, 0, 'h0202, 1);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 3, 0, 'h0303, 0);
    void'(add_bundle(b));
    b = {
      ls_mem(SlotL0, OpSt, 1, 0, SizeW, 0),
      ls_mem(SlotL1, OpSt, 2, 0, SizeH, 0),
      ls_mem(SlotL2, OpSt, 3, 0, SizeB, 0)
    };
    void'(add_bundle(b));
    b = {ls_mem(SlotL2, OpLd, 4, 0, SizeW, 0)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_commits(5);
    expect_reg(4, 'h0203);
  endtask

  // The marks of the generators that D looks up for each load-store syllable.
  typedef struct packed {
    logic valid;
    logic agu;
    logic chk;
  } seen_mark_t;

  seen_mark_t           seen_marks[NumLslots];
  logic       [PcW-1:0] mark_pc;

  always @(posedge clk) begin
    if (monitor_on && rst_n && u_dut.u_core.issue && u_dut.u_core.d_entry.pc == mark_pc) begin
      for (int l = 0; l < NumLslots; l++) begin
        seen_marks[l] = '{
            valid: u_dut.u_core.d_bundle.lop[l].valid,
            agu: u_dut.u_core.d_bundle.lop[l].agu_err,
            chk: u_dut.u_core.d_bundle.lop[l].chk_err
        };
      end
    end
  end

  task automatic gen_marks_run(input gen_vec_t [NumLslots-1:0] marks, input bit pseti_on_l2,
                               input seen_mark_t expected[NumLslots]);
    syl_t b[$];
    int unsigned marked;
    start_test($sformatf("gen_marks_%0b%0b%0b_%0d", marks[2], marks[1], marks[0], pseti_on_l2));
    b = {
      ls_pseti(SlotL0, PkPtr, 0, DtcmBase),
      ls_pseti(SlotL1, PkPtr, 1, DtcmBase + 'h80),
      ls_pseti(SlotL2, PkPtr, 2, DtcmBase + 'h100)
    };
    void'(add_bundle(b));
    b = {ls_mem(SlotL0, OpLd, 1, 0, SizeW, 0), ls_mem(SlotL1, OpSt, 0, 1, SizeW, 0)};
    if (pseti_on_l2) b.push_back(ls_pseti(SlotL2, PkMod, 3, 32'h10));
    else b.push_back(ls_mem(SlotL2, OpLd, 2, 2, SizeW, 4, 1'b0, AmPostImm));
    marked = add_bundle(b);
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    mark_pc = bundle_pc(marked);
    seen_marks = '{default: '0};
    force u_dut.u_core.commit_bus.gen_vec = marks;
    run_program();
    release u_dut.u_core.commit_bus.gen_vec;
    expect_commits(3);
    for (int l = 0; l < NumLslots; l++) begin
      check(seen_marks[l] == expected[l], $sformatf(
            "L%0d: valid %0b AGU mark %0b CHK mark %0b, expected %0b %0b %0b",
            l,
            seen_marks[l].valid,
            seen_marks[l].agu,
            seen_marks[l].chk,
            expected[l].valid,
            expected[l].agu,
            expected[l].chk
            ));
    end
  endtask

  // Access l takes the AGU mark of slot l and the CHK mark of slot l+1 mod 3. PSETI has no
  // generated address and takes no mark.
  task automatic test_gen_marks();
    gen_marks_run('{2'b00, 2'b01, 2'b10}, 1'b0,
                  '{'{1'b1, 1'b0, 1'b0}, '{1'b1, 1'b1, 1'b0}, '{1'b1, 1'b0, 1'b1}});
    gen_marks_run('{2'b01, 2'b10, 2'b00}, 1'b0,
                  '{'{1'b1, 1'b0, 1'b1}, '{1'b1, 1'b0, 1'b0}, '{1'b1, 1'b1, 1'b0}});
    gen_marks_run('{2'b01, 2'b10, 2'b00}, 1'b1,
                  '{'{1'b1, 1'b0, 1'b1}, '{1'b1, 1'b0, 1'b0}, '{1'b1, 1'b0, 1'b0}});
  endtask

  // Twelve trips are enough for the BTB to learn the back edge and to miss at the exit.
  task automatic test_btb_loop();
    syl_t b[$];
    int unsigned body;
    int unsigned back;
    start_test("btb_loop");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 12, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 2, 2, 1, 0);
    pair_imm(b, 2, 3, OpAdd, 1, 1, -1, 1);
    body = add_bundle(b);
    b = {branch(OpBr, 1, CondNez)};
    back = add_bundle(b);
    add_fixup(back, body, FixBranch);
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_reg(1, 0);
    expect_reg(2, 12);
    expect_commits(1 + 12 * 2 + 1);
  endtask

  // Both loads hit DTCM bank 0, so one of them holds E1 for a cycle.
  task automatic test_bank_conflict();
    syl_t b[$];
    start_test("bank_conflict");
    b = {ls_pseti(SlotL0, PkPtr, 0, DtcmBase), ls_pseti(SlotL1, PkPtr, 1, DtcmBase + 'h40)};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 11, 0);
    pair_imm(b, 2, 3, OpAdd, 2, 0, 22, 1);
    void'(add_bundle(b));
    b = {ls_mem(SlotL0, OpSt, 1, 0, SizeW, 0), ls_mem(SlotL1, OpSt, 2, 1, SizeW, 0)};
    void'(add_bundle(b));
    b = {ls_mem(SlotL0, OpLd, 3, 0, SizeW, 0), ls_mem(SlotL1, OpLd, 4, 1, SizeW, 0)};
    void'(add_bundle(b));
    b = {};
    pair(b, 2, 3, OpAdd, 5, 3, 4, 0);
    void'(add_bundle(b));
    b = {ls_mem(SlotL0, OpLd, 6, 0, SizeW, 0), ls_mem(SlotL1, OpLd, 7, 1, SizeW, 0)};
    pair(b, 0, 1, OpSub, 8, 4, 3, 1);
    void'(add_bundle(b));
    b = {};
    pair(b, 0, 1, OpAdd, 9, 6, 7, 0);
    pair(b, 2, 3, OpAdd, 10, 8, 5, 1);
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_commits(7);
    expect_reg(3, 11);
    expect_reg(4, 22);
    expect_reg(5, 33);
    expect_reg(8, 11);
    expect_reg(9, 33);
    expect_reg(10, 44);
  endtask

  // B-slot results reach a consumer only from W, and B-slot reads see committed values.
  task automatic test_b_results();
    syl_t b[$];
    int unsigned call;
    int unsigned after_call;
    int unsigned callee;
    start_test("b_results");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 77, 0);
    void'(add_bundle(b));
    b = {csr_op(OpCsrw, 1, CsrScratch)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 5, CsrScratch)};
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 2, 3, OpAdd, 6, 5, 1, 0);
    void'(add_bundle(b));
    b = {branch(OpCall, 7)};
    call = add_bundle(b);
    b = {branch(OpHalt)};
    after_call = add_bundle(b);
    b = {};
    pair_imm(b, 1, 0, OpAdd, 8, 7, 0, 0);
    callee = add_bundle(b);
    add_fixup(call, callee, FixBranch);
    b = {branch(OpJr, 8)};
    void'(add_bundle(b));
    run_program();
    expect_reg(5, 77);
    expect_reg(6, 78);
    expect_reg(7, bundle_pc(after_call));
    expect_reg(8, bundle_pc(after_call));
    expect_commits(8);
  endtask

  // Bad words that the bypass replaces or that CtlZero leaves unread raise
  // nothing, and a corrected read is counted in time for the next bundle's CSRR.
  task automatic test_ecc_bypass();
    syl_t b[$];
    start_test("ecc_bypass");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 16, 0, 7, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 2, 3, OpAdd, 17, 16, 1, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 19, 18, 2, 0);
    void'(add_bundle(b));
    b = {};
    pair(b, 1, 2, OpAccw, 3, 17, 0, 0, 1 << CtlZero);
    void'(add_bundle(b));
    b = {};
    pair(b, 3, 0, OpAccr, 22, 3, 0, 0);
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 20, CsrEccCount)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    flip_acc = {3};
    flip_acc_bits = {2};
    flip_reg = {16, 18};
    flip_bits = {2, 1};
    run_program();
    expect_commits(7);
    expect_reg(17, 8);
    expect_reg(19, 2);
    expect_reg(20, 1);
    expect_acc(3, 8);
    expect_reg(22, 8);
  endtask

  // Corrected words are written back and counted once. r14 is read by both
  // members of a pair and again by the next bundle, one bundle takes r9, r11
  // and a2 corrected, so both files correct in the same cycle, and later
  // reads of the repaired words count nothing.
  task automatic test_ecc_writeback();
    syl_t b[$];
    int unsigned written_back[3] = '{14, 9, 11};
    start_test("ecc_writeback");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 15, 14, 3, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 2, 3, OpAdd, 13, 14, 1, 0);
    void'(add_bundle(b));
    b = {};
    pair(b, 0, 1, OpAdd, 10, 9, 11, 0);
    pair(b, 2, 3, OpAccr, 21, 2, 0, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 12, 14, 5, 0);
    void'(add_bundle(b));
    b = {};
    pair(b, 2, 3, OpAdd, 8, 9, 11, 0);
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 20, CsrEccCount)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    flip_reg = {14, 9, 11};
    flip_bits = {1, 1, 1};
    flip_acc = {2};
    flip_acc_bits = {1};
    run_program();
    expect_commits(7);
    expect_reg(15, 3);
    expect_reg(13, 1);
    expect_reg(10, 0);
    expect_reg(21, 0);
    expect_reg(12, 5);
    expect_reg(8, 0);
    expect_reg(20, 4);
    // reset leaves the all-zero codeword in a word that is never written
    foreach (written_back[i]) begin
      check(u_dut.u_core.u_operands.u_regfile.words_q[written_back[i]] == '0, $sformatf(
            "r%0d not written back", written_back[i]));
    end
    check(u_dut.u_core.u_operands.u_accfile.words_q[2] == '0, "a2 not written back");
  endtask

  // Loads and a store through the AXI master, with consumers right behind the loads.
  task automatic test_external();
    syl_t b[$];
    start_test("external");
    b = {ls_pseti(SlotL0, PkPtr, 2, 32'h8000_0000)};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 'h777, 0);
    void'(add_bundle(b));
    b = {ls_mem(SlotL0, OpLd, 3, 2, SizeW, 4)};
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 4, 3, 1, 0);
    void'(add_bundle(b));
    b = {ls_mem(SlotL1, OpSt, 1, 2, SizeW, 16)};
    void'(add_bundle(b));
    b = {ls_mem(SlotL1, OpLd, 5, 2, SizeW, 16)};
    void'(add_bundle(b));
    b = {ls_mem(SlotL0, OpSt, 5, 2, SizeW, 24)};
    pair_imm(b, 2, 3, OpAdd, 6, 5, 2, 0);
    void'(add_bundle(b));
    b = {ls_mem(SlotL0, OpLd, 7, 2, SizeW, 24)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_commits(8);
    expect_reg(3, 32'h8000_0004 ^ 32'h5a5a_0000);
    expect_reg(4, (32'h8000_0004 ^ 32'h5a5a_0000) + 1);
    expect_reg(5, 'h777);
    expect_reg(6, 'h779);
    expect_reg(7, 'h777);
  endtask

  // r12 holds an uncorrectable word and r14 a correctable one after reset.
  task automatic test_reg_ecc();
    syl_t b[$];
    int unsigned set_vector;
    int unsigned faulty;
    int unsigned handler;
    start_test("reg_ecc");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 0, 0);
    set_vector = add_bundle(b);
    b = {csr_op(OpCsrw, 1, CsrTvec)};
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 2, 3, OpAdd, 15, 14, 3, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 13, 12, 1, 0);
    faulty = add_bundle(b);
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 20, CsrCause)};
    handler = add_bundle(b);
    b = {csr_op(OpCsrr, 21, CsrTval)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 22, CsrMcause)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 23, CsrEccCount)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    for (int i = 0; i < 2; i++) begin
      code[bundle_start[set_vector]+i][AImmLsb+:ImmW] = ImmW'(bundle_pc(handler));
    end
    flip_reg  = {12, 14};
    flip_bits = {2, 1};
    run_program(1, 1'b1);
    expect_commits(8);
    check(last_trap.cause == CauseMcheck, $sformatf("cause %0d", last_trap.cause));
    check(last_trap.mcause == McRegEcc, $sformatf("mcause %0d", last_trap.mcause));
    check(last_trap.epc == bundle_pc(faulty), $sformatf("epc %h", last_trap.epc));
    expect_reg(15, 3);
    check(reg_writes[13] == 0, "the bundle with the bad read wrote r13");
    expect_reg(20, 32'(CauseMcheck));
    expect_reg(21, 32'(McRegEcc));
    expect_reg(22, 32'(McRegEcc));
    expect_reg(23, 1);
  endtask

  // Random same-bundle pairs over eight registers, checked against a sequential
  // evaluation of the same program written from the ISA tables.
  function automatic logic [31:0] alu_ref(aop_e op, logic [31:0] a, logic [31:0] b);
    unique case (op)
      OpAdd: return a + b;
      OpSub: return a - b;
      OpXor: return a ^ b;
      OpAnd: return a & b;
      OpOr: return a | b;
      OpMul: return 32'($signed(a[15:0]) * $signed(b[15:0]));
      default: return 'x;
    endcase
  endfunction

  // xorshift32, so that every simulator draws the same programs
  logic [31:0] rand_state;

  function automatic int unsigned draw(int unsigned low, int unsigned high);
    rand_state ^= rand_state << 13;
    rand_state ^= rand_state >> 17;
    rand_state ^= rand_state << 5;
    return low + rand_state % (high - low + 1);
  endfunction

  task automatic test_random_pairs(int unsigned seed, int unsigned length);
    logic [31:0] model[9];
    start_test($sformatf("random_pairs_%0d", seed));
    random_pairs_program(seed, length, model);
    run_program();
    expect_commits(length + 1);
    for (int r = 1; r < 9; r++) expect_reg(r, model[r]);
  endtask

  task automatic random_pairs_program(input int unsigned seed, input int unsigned length,
                                      output logic [31:0] model[9]);
    syl_t b[$];
    aop_e ops[6] = '{OpAdd, OpSub, OpXor, OpAnd, OpOr, OpMul};
    int unsigned slot_pairs[2][2][2] = '{'{'{0, 1}, '{2, 3}}, '{'{1, 2}, '{3, 0}}};
    rand_state = 32'(seed) * 32'h9e37_79b9 + 32'h1234_5678;
    for (int r = 0; r < 9; r++) model[r] = '0;
    for (int n = 0; n < length; n++) begin
      logic [31:0] next[9];
      int unsigned layout = draw(0, 1);
      int unsigned count = draw(1, 2);
      int unsigned first_dst = 0;
      next = model;
      b = {};
      for (int k = 0; k < count; k++) begin
        aop_e op = ops[draw(0, 5)];
        int unsigned dst = draw(1, 8);
        int unsigned src1 = draw(0, 8);
        int unsigned src2 = draw(0, 8);
        bit use_imm = (op != OpMul) && (draw(0, 3) == 0);
        int imm = int'(draw(0, 2047)) - 1024;
        if (dst == first_dst) dst = (dst % 8) + 1;
        first_dst = dst;
        if (use_imm) begin
          pair_imm(b, slot_pairs[layout][k][0], slot_pairs[layout][k][1], op, dst, src1, imm, k);
          next[dst] = alu_ref(op, model[src1], 32'(imm));
        end else begin
          pair(b, slot_pairs[layout][k][0], slot_pairs[layout][k][1], op, dst, src1, src2, k);
          next[dst] = alu_ref(op, model[src1], model[src2]);
        end
      end
      void'(add_bundle(b));
      model = next;
    end
    b = {branch(OpHalt)};
    void'(add_bundle(b));
  endtask

  // The faulty bundle traps to a handler that copies CAUSE, TVAL and EPC to r20 to r22.
  task automatic run_illegal(string name, syl_t faulty_syls[$]);
    syl_t b[$];
    int unsigned set_vector;
    int unsigned faulty;
    int unsigned handler;
    start_test(name);
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 0, 0);
    set_vector = add_bundle(b);
    b = {csr_op(OpCsrw, 1, CsrTvec)};
    void'(add_bundle(b));
    faulty = add_bundle(faulty_syls);
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 20, CsrCause)};
    handler = add_bundle(b);
    b = {csr_op(OpCsrr, 21, CsrTval)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 22, CsrEpc)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    // the vector is known only now, so patch the immediate of both copies
    for (int i = 0; i < 2; i++) begin
      code[bundle_start[set_vector]+i][AImmLsb+:ImmW] = ImmW'(bundle_pc(handler));
    end
    run_program(1);
    expect_commits(6);
    check(last_trap.cause == CauseIllegal, $sformatf("cause %0d", last_trap.cause));
    check(last_trap.epc == bundle_pc(faulty), $sformatf("epc %h", last_trap.epc));
    check(last_trap.tval == faulty_syls[0][31:0], $sformatf("tval %h", last_trap.tval));
    check(reg_writes[9] == 0, "the illegal bundle wrote r9");
    expect_reg(20, 32'(CauseIllegal));
    expect_reg(21, faulty_syls[0][31:0]);
    expect_reg(22, bundle_pc(faulty));
  endtask

  task automatic test_illegal();
    syl_t bad;
    syl_t b[$];
    bad = '0;
    bad[OpcodeLsb+:OpcodeW] = 6'h3f;
    bad[31:0] = 32'h1234_5678;
    run_illegal("illegal_opcode", {bad});

    b = {};
    pair_imm(b, 0, 1, OpAdd, 9, 0, 1, 0);
    pair_imm(b, 2, 3, OpAdd, 9, 0, 2, 1);
    run_illegal("illegal_two_writers", b);

    b = {};
    pair_imm(b, 0, 1, OpAdd, 9, 0, 1, 0);
    b.push_back(csr_op(OpCsrr, 10, 'h02e));
    run_illegal("illegal_csr", b);

    b = {};
    fma_pair(b, 2, 3, OpFmadd, 9, 0, 0, 0, 0);
    run_illegal("illegal_fma_on_a3", b);

    b = {};
    fma_pair(b, 0, 1, OpFadd, 9, 0, 0, 0, 0, 5);
    run_illegal("illegal_fma_rounding", b);

    b = {};
    pair_imm(b, 1, 2, OpFmul, 9, 0, 1, 0);
    run_illegal("illegal_fma_immediate", b);

    b = {};
    pair(b, 0, 2, aop_e'(6'h1f), 9, 0, 0, 0);
    run_illegal("illegal_fma_opcode", b);

    b = {};
    pair_imm(b, 0, 1, OpAdd, 9, 0, 1, 0);
    b.push_back(ls_pseti(SlotL0, PkPtr, 3, DtcmBase));
    b.push_back(ls_pseti(SlotL2, PkPtr, 3, DtcmBase + 'h10));
    run_illegal("illegal_pointer_l0_l2", b);

    b = {};
    pair_imm(b, 0, 1, OpAdd, 9, 0, 1, 0);
    b.push_back(ls_mem(SlotL1, OpLd, 10, 4, SizeW, 4, 1'b0, AmPostImm));
    b.push_back(ls_mem(SlotL2, OpSt, 11, 4, SizeW, 0, 1'b0, AmPostImm));
    run_illegal("illegal_pointer_l1_l2", b);

    b = {};
    pair_imm(b, 0, 1, OpAdd, 9, 0, 1, 0);
    b.push_back(ls_pseti(SlotL0, PkMod, 5, 32'h4));
    b.push_back(ls_mem(SlotL1, OpLd, 10, 2, SizeW, 0));
    b.push_back(ls_pseti(SlotL2, PkMod, 5, 32'h8));
    run_illegal("illegal_pointer_l0_l2_mod", b);

    b = {};
    pair_imm(b, 0, 1, OpAdd, 9, 0, 1, 0);
    b.push_back(ls_mem(SlotL2, OpLd, 10, 0, SizeW, 0));
    b.push_back(ls_mem(SlotL2, OpLd, 11, 0, SizeW, 4));
    run_illegal("illegal_two_l2", b);

    b = {};
    pair_imm(b, 0, 1, OpAdd, 9, 0, 1, 0);
    b.push_back(ls_mem(SlotL0, OpLd, 12, 0, SizeW, 0));
    b.push_back(ls_mem(SlotL2, OpLd, 12, 0, SizeW, 4));
    run_illegal("illegal_two_writers_l2", b);

    b = {};
    pair_imm(b, 0, 1, OpAdd, 9, 0, 1, 0);
    b.push_back(ls_mem(SlotL1, OpLd, 12, 0, SizeD, 0));
    b.push_back(ls_mem(SlotL2, OpLd, 13, 0, SizeW, 8));
    run_illegal("illegal_pair_writer_l2", b);
  endtask

  // INTERRUPT ENTRY
  // Source 1 at priority 3 interrupts a run of dependent adds. The handler
  // reads CAUSE, TVAL, EPC, STATUS and IRQACT0 into r20 to r24. The latency
  // is counted from the edge that samples irq_i high to the first cycle in
  // which the handler's first bundle is at C, and the trap notes give 13.
  localparam int unsigned IrqLatency = 13;

  int unsigned           irq_raise_after = 0;  // body commits before irq_i rises, 0 for never
  int unsigned           irq_line = 0;
  int                    irq_sample_cycle = -1;
  int                    irq_handler_cycle = -1;
  int unsigned           irq_handler_pc = 0;
  int unsigned           cycle_count = 0;
  logic        [PcW-1:0] irq_c_pc;  // bundle at C when the interrupt was taken

  // cycle_count is the number of the cycle that begins at the latest rising
  // edge, and a posedge block sees the flops of the cycle before it
  always @(posedge clk) begin
    cycle_count++;
    if (monitor_on && rst_n && irq_handler_cycle < 0 && irq_sample_cycle >= 0) begin
      if (u_dut.u_core.c_valid_q && u_dut.u_core.c_q.pc == irq_handler_pc) begin
        irq_handler_cycle = cycle_count - 1;
      end
      if (u_dut.u_core.commit_bus.c_trap) irq_c_pc = u_dut.u_core.c_q.pc;
    end
  end

  // changed after the falling edge, sampled by the next rising edge
  always @(negedge clk) begin
    if (monitor_on && rst_n && irq_raise_after != 0 && irq_sample_cycle < 0
        && commits >= irq_raise_after) begin
      irq[irq_line] = 1'b1;
      irq_sample_cycle = cycle_count + 1;
    end
  end

  // a second line rises once the bundle at irq_raise_pc has committed
  int          irq_raise_pc = -1;
  int unsigned irq_raise_pc_line = 0;
  bit          irq_pc_seen = 1'b0;

  always @(posedge clk) begin
    if (monitor_on && rst_n && irq_raise_pc >= 0 && u_dut.u_core.trace.valid
        && u_dut.u_core.trace.pc == irq_raise_pc) begin
      irq_pc_seen = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (irq_pc_seen) begin
      irq[irq_raise_pc_line] = 1'b1;
      irq_pc_seen = 1'b0;
      irq_raise_pc = -1;
    end
  end

  function automatic void load_value(ref syl_t b[$], input int dst, input logic [31:0] value);
    b.push_back(ls_pseti(SlotL0, PkMod, 7, value));
    void'(add_bundle(b));
    b = {ls_pget(SlotL0, dst, PkMod, 7)};
    void'(add_bundle(b));
    b = {};
  endfunction

  task automatic test_irq_entry();
    syl_t b[$];
    int unsigned set_vector;
    int unsigned handler;
    int unsigned body_first;
    start_test("irq_entry");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 0, 0);
    set_vector = add_bundle(b);
    b = {csr_op(OpCsrw, 1, CsrTvec)};
    void'(add_bundle(b));
    load_value(b, 2, 32'h0000_0002);
    b = {csr_op(OpCsrw, 2, 'h070)};
    void'(add_bundle(b));
    load_value(b, 3, 32'h0000_0030);
    b = {csr_op(OpCsrw, 3, 'h072)};
    void'(add_bundle(b));
    load_value(b, 4, 32'h0000_0003);
    b = {csr_op(OpCsrw, 4, CsrStatus)};
    void'(add_bundle(b));
    body_first = bundle_start.size();
    for (int n = 0; n < 40; n++) begin
      b = {};
      pair_imm(b, 0, 1, OpAdd, 5, 5, 1, 0);
      void'(add_bundle(b));
    end
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 20, CsrCause)};
    handler = add_bundle(b);
    b = {csr_op(OpCsrr, 21, CsrTval)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 22, CsrEpc)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 23, CsrStatus)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 24, 'h07c)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    for (int i = 0; i < 2; i++) begin
      code[bundle_start[set_vector]+i][AImmLsb+:ImmW] = ImmW'(bundle_pc(handler));
    end
    irq_handler_pc = bundle_pc(handler);
    irq_line = 1;
    irq_raise_after = body_first + 10;
    irq_sample_cycle = -1;
    irq_handler_cycle = -1;
    run_program(1);
    irq = '0;
    irq_raise_after = 0;
    check(last_trap.cause == CauseInterrupt, $sformatf("cause %0d", last_trap.cause));
    check(last_trap.tval == 32'd1, $sformatf("tval %h", last_trap.tval));
    check(last_trap.epc == irq_c_pc, $sformatf("epc %h, bundle at C %h", last_trap.epc, irq_c_pc));
    check(last_trap.epc > bundle_pc(body_first + 9) && last_trap.epc < bundle_pc(handler),
          $sformatf("epc %h outside the body after the trigger", last_trap.epc));
    check(irq_handler_cycle - irq_sample_cycle == IrqLatency, $sformatf(
          "handler at C %0d cycles after the sampling edge, expected %0d",
          irq_handler_cycle - irq_sample_cycle,
          IrqLatency
          ));
    $display("irq_entry: sampled in cycle %0d, handler at C in cycle %0d, EPC %h",
             irq_sample_cycle, irq_handler_cycle, last_trap.epc);
    expect_reg(20, 32'(CauseInterrupt));
    expect_reg(21, 32'd1);
    expect_reg(22, last_trap.epc);
    // supervisor, interrupts off, depth 1, level 3
    expect_reg(23, 32'h0000_0311);
    expect_reg(24, 32'h0000_0002);
    check(regs[5] == Xlen'((last_trap.epc - bundle_pc(body_first)) / 12), $sformatf(
          "r5 = %0d, not the count of body bundles before EPC", regs[5]));
  endtask


  // NESTED INTERRUPTS
  // Source 1 at priority 3 interrupts the main body. Its handler saves EPC
  // and ESTATUS, re-enables interrupts and spins, and source 40 at priority 6
  // then nests. Both handlers share the vector and branch on TVAL.
  task automatic test_irq_nested();
    syl_t b[$];
    int unsigned set_vector;
    int unsigned handler;
    int unsigned branch_at;
    int unsigned nested;
    int unsigned reenable;
    int unsigned body_first;
    int unsigned body_len = 60;
    start_test("irq_nested");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 0, 0);
    set_vector = add_bundle(b);
    b = {csr_op(OpCsrw, 1, CsrTvec)};
    void'(add_bundle(b));
    load_value(b, 2, 32'h0000_0002);
    b = {csr_op(OpCsrw, 2, 'h070)};
    void'(add_bundle(b));
    load_value(b, 2, 32'h0000_0100);
    b = {csr_op(OpCsrw, 2, 'h071)};
    void'(add_bundle(b));
    load_value(b, 3, 32'h0000_0030);
    b = {csr_op(OpCsrw, 3, 'h072)};
    void'(add_bundle(b));
    load_value(b, 3, 32'h0000_0006);
    b = {csr_op(OpCsrw, 3, 'h077)};
    void'(add_bundle(b));
    load_value(b, 9, 32'h0000_0303);
    load_value(b, 10, 32'h0000_0301);
    load_value(b, 4, 32'h0000_0003);
    b = {csr_op(OpCsrw, 4, CsrStatus)};
    void'(add_bundle(b));
    body_first = bundle_start.size();
    for (int n = 0; n < body_len; n++) begin
      b = {};
      pair_imm(b, 0, 1, OpAdd, 5, 5, 1, 0);
      void'(add_bundle(b));
    end
    b = {branch(OpHalt)};
    void'(add_bundle(b));

    // shared entry
    b = {csr_op(OpCsrr, 20, CsrTval)};
    handler = add_bundle(b);
    b = {csr_op(OpCsrr, 21, CsrEpc)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 22, CsrEstatus)};
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 23, 20, -1, 0);
    void'(add_bundle(b));
    b = {branch(OpBr, 23, CondNez)};
    branch_at = add_bundle(b);

    // source 1: save, re-enable, spin, restore
    b = {};
    pair_imm(b, 0, 1, OpAdd, 30, 21, 0, 0);
    pair_imm(b, 2, 3, OpAdd, 31, 22, 0, 1);
    void'(add_bundle(b));
    b = {csr_op(OpCsrw, 9, CsrStatus)};
    reenable = add_bundle(b);
    for (int n = 0; n < 30; n++) begin
      b = {};
      pair_imm(b, 0, 1, OpAdd, 6, 6, 1, 0);
      void'(add_bundle(b));
    end
    b = {csr_op(OpCsrw, 10, CsrStatus)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 29, CsrStatus)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 25, 'h07c)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrw, 30, CsrEpc)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrw, 31, CsrEstatus)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrw, 0, 'h070)};
    void'(add_bundle(b));
    b = {branch(OpRte)};
    void'(add_bundle(b));

    // source 40
    b = {csr_op(OpCsrr, 26, 'h07d)};
    nested = add_bundle(b);
    b = {csr_op(OpCsrr, 27, 'h07c)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 28, CsrStatus)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrw, 0, 'h071)};
    void'(add_bundle(b));
    b = {branch(OpRte)};
    void'(add_bundle(b));
    add_fixup(branch_at, nested, FixBranch);

    for (int i = 0; i < 2; i++) begin
      code[bundle_start[set_vector]+i][AImmLsb+:ImmW] = ImmW'(bundle_pc(handler));
    end
    irq_handler_pc = bundle_pc(handler);
    irq_line = 1;
    irq_raise_after = body_first + 10;
    irq_sample_cycle = -1;
    irq_handler_cycle = -1;
    irq_raise_pc = int'(bundle_pc(reenable));
    irq_raise_pc_line = 40;
    run_program(2);
    irq = '0;
    irq_raise_after = 0;
    irq_raise_pc = -1;
    check(trap_log.size() == 2, $sformatf("%0d traps", trap_log.size()));
    if (trap_log.size() == 2) begin
      check(trap_log[0].cause == CauseInterrupt && trap_log[0].tval == 32'd1, $sformatf(
            "first trap cause %0d tval %0d", trap_log[0].cause, trap_log[0].tval));
      check(trap_log[1].cause == CauseInterrupt && trap_log[1].tval == 32'd40, $sformatf(
            "second trap cause %0d tval %0d", trap_log[1].cause, trap_log[1].tval));
      check(trap_log[1].epc > bundle_pc(reenable) && trap_log[1].epc < bundle_pc(nested), $sformatf(
            "nested EPC %h outside the first handler", trap_log[1].epc));
    end
    // every body bundle and every spin bundle committed exactly once
    expect_reg(5, body_len);
    expect_reg(6, 30);
    expect_reg(26, 32'h0000_0100);
    expect_reg(27, 32'h0000_0002);
    // supervisor, interrupts off, depth 2, level 6
    expect_reg(28, 32'h0000_0621);
    // back at level 3 with interrupts off and source 40 no longer active
    expect_reg(29, 32'h0000_0311);
    expect_reg(25, 32'h0000_0002);
  endtask


  // INTERRUPT IN A HARDWARE LOOP
  // The interrupt lands on a different body bundle for each offset, the
  // loop end included. The loop must still run its count exactly.
  int unsigned irq_loop_end_hits = 0;

  task automatic test_irq_loop(int unsigned offset);
    syl_t b[$];
    int unsigned set_vector;
    int unsigned handler;
    int unsigned setup;
    int unsigned body_end;
    int unsigned count = 12;
    start_test($sformatf("irq_loop_%0d", offset));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 0, 0);
    set_vector = add_bundle(b);
    b = {csr_op(OpCsrw, 1, CsrTvec)};
    void'(add_bundle(b));
    load_value(b, 2, 32'h0000_0002);
    b = {csr_op(OpCsrw, 2, 'h070)};
    void'(add_bundle(b));
    load_value(b, 3, 32'h0000_0030);
    b = {csr_op(OpCsrw, 3, 'h072)};
    void'(add_bundle(b));
    load_value(b, 4, 32'h0000_0003);
    b = {csr_op(OpCsrw, 4, CsrStatus)};
    void'(add_bundle(b));
    b = {loop_setup(0, count)};
    setup = add_bundle(b);
    b = {};
    pair_imm(b, 0, 1, OpAdd, 5, 5, 1, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 2, 3, OpAdd, 6, 6, 1, 0);
    body_end = add_bundle(b);
    add_fixup(setup, body_end, FixLoopEnd);
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrw, 0, 'h070)};
    handler = add_bundle(b);
    b = {branch(OpRte)};
    void'(add_bundle(b));
    for (int i = 0; i < 2; i++) begin
      code[bundle_start[set_vector]+i][AImmLsb+:ImmW] = ImmW'(bundle_pc(handler));
    end
    irq_line = 1;
    irq_raise_after = setup + 1 + offset;
    irq_sample_cycle = -1;
    irq_handler_cycle = -1;
    irq_handler_pc = bundle_pc(handler);
    run_program(1);
    irq = '0;
    irq_raise_after = 0;
    check(last_trap.cause == CauseInterrupt, $sformatf("cause %0d", last_trap.cause));
    if (last_trap.epc == bundle_pc(body_end)) irq_loop_end_hits++;
    check(reg_writes[5] == count && reg_writes[6] == count, $sformatf(
          "loop body ran %0d and %0d times, expected %0d", reg_writes[5], reg_writes[6], count));
    expect_reg(5, count);
    expect_reg(6, count);
  endtask

  // INTERRUPT AGAINST TRAP
  // Source 1 is pending before STATUS enables interrupts, so the TRAP bundle
  // after the CSRW reaches C with the request present. The interrupt wins
  // with the TRAP bundle in EPC, and TRAP runs after the return.
  task automatic test_irq_order();
    syl_t b[$];
    int unsigned set_vector;
    int unsigned handler;
    int unsigned trap_at;
    syl_t trap_syl;
    start_test("irq_order");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 0, 0);
    set_vector = add_bundle(b);
    b = {csr_op(OpCsrw, 1, CsrTvec)};
    void'(add_bundle(b));
    load_value(b, 2, 32'h0000_0002);
    b = {csr_op(OpCsrw, 2, 'h070)};
    void'(add_bundle(b));
    load_value(b, 3, 32'h0000_0070);
    b = {csr_op(OpCsrw, 3, 'h072)};
    void'(add_bundle(b));
    load_value(b, 4, 32'h0000_0003);
    b = {csr_op(OpCsrw, 4, CsrStatus)};
    void'(add_bundle(b));
    trap_syl = branch(OpTrap);
    trap_syl[15:0] = 16'h00ab;
    b = {trap_syl};
    trap_at = add_bundle(b);
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrw, 0, 'h070)};
    handler = add_bundle(b);
    b = {branch(OpRte)};
    void'(add_bundle(b));
    for (int i = 0; i < 2; i++) begin
      code[bundle_start[set_vector]+i][AImmLsb+:ImmW] = ImmW'(bundle_pc(handler));
    end
    irq_line = 1;
    irq_raise_after = 1;
    irq_sample_cycle = -1;
    irq_handler_cycle = -1;
    irq_handler_pc = bundle_pc(handler);
    run_program(2);
    irq = '0;
    irq_raise_after = 0;
    check(trap_log.size() == 2, $sformatf("%0d traps", trap_log.size()));
    if (trap_log.size() == 2) begin
      check(trap_log[0].cause == CauseInterrupt && trap_log[0].epc == bundle_pc(trap_at), $sformatf(
            "first trap cause %0d epc %h", trap_log[0].cause, trap_log[0].epc));
      check(
          trap_log[1].cause == CauseTrap && trap_log[1].tval == 32'h00ab
            && trap_log[1].epc == bundle_pc(
          trap_at + 1), $sformatf(
          "second trap cause %0d tval %h epc %h",
          trap_log[1].cause,
          trap_log[1].tval,
          trap_log[1].epc
          ));
    end
  endtask

  // MPU
  // Supervisor code programs the regions and drops to user mode with RTE.
  // With exec_ok the ITCM is executable in user mode and region 0 grants user
  // read and write on 0x20000 to 0x200ff only, so the store to 0x20300 takes
  // an access fault, or with external the load from 0x8000_0000 does and
  // never reaches the AXI master. Without exec_ok the first user bundle takes
  // a fetch access.
  int unsigned axi_reads = 0;
  int unsigned axi_writes = 0;

  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && ext_arready) axi_reads++;
    if (rst_n && m_axi_awvalid && ext_awready) axi_writes++;
  end

  task automatic test_mpu_user(bit exec_ok, bit external = 1'b0);
    int unsigned reads_before;
    int unsigned writes_before;
    syl_t b[$];
    int unsigned set_vector;
    int unsigned user_code;
    int unsigned set_epc;
    int unsigned handler;
    start_test(!exec_ok ? "mpu_fetch" : external ? "mpu_external" : "mpu_data");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 0, 0);
    set_vector = add_bundle(b);
    b = {csr_op(OpCsrw, 1, CsrTvec)};
    void'(add_bundle(b));
    load_value(b, 2, 32'h0002_0000);
    b = {csr_op(OpCsrw, 2, 'h080)};
    void'(add_bundle(b));
    load_value(b, 3, 32'h0002_00e0);
    b = {csr_op(OpCsrw, 3, 'h081)};
    void'(add_bundle(b));
    load_value(b, 4, 32'h0000_00b3);
    b = {csr_op(OpCsrw, 4, 'h082)};
    void'(add_bundle(b));
    load_value(b, 2, 32'h0000_0000);
    b = {csr_op(OpCsrw, 2, 'h084)};
    void'(add_bundle(b));
    load_value(b, 3, 32'h0000_ffe0);
    b = {csr_op(OpCsrw, 3, 'h085)};
    void'(add_bundle(b));
    load_value(b, 4, exec_ok ? 32'h0000_00c4 : 32'h0000_0044);
    b = {csr_op(OpCsrw, 4, 'h086)};
    void'(add_bundle(b));
    load_value(b, 4, 32'h0000_0001);
    b = {csr_op(OpCsrw, 4, 'h083)};
    void'(add_bundle(b));
    b = {
      csr_op(OpCsrw, 0, CsrEstatus),
      ls_pseti(SlotL0, PkPtr, 2, 32'h0002_0000),
      ls_pseti(SlotL1, PkPtr, 3, 32'h8000_0000)
    };
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 6, 0, 0, 0);
    set_epc = add_bundle(b);
    b = {csr_op(OpCsrw, 6, CsrEpc)};
    void'(add_bundle(b));
    b = {branch(OpRte)};
    void'(add_bundle(b));
    b = {ls_mem(SlotL0, OpLd, 8, 2, SizeW, 'h10)};
    user_code = add_bundle(b);
    if (external) b = {ls_mem(SlotL1, OpLd, 9, 3, SizeW, 0)};
    else b = {ls_mem(SlotL1, OpSt, 8, 2, SizeW, 'h300)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 20, CsrCause)};
    handler = add_bundle(b);
    b = {csr_op(OpCsrr, 21, CsrTval)};
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 22, CsrEpc)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    for (int i = 0; i < 2; i++) begin
      code[bundle_start[set_vector]+i][AImmLsb+:ImmW] = ImmW'(bundle_pc(handler));
      code[bundle_start[set_epc]+i][AImmLsb+:ImmW] = ImmW'(bundle_pc(user_code));
    end
    reads_before  = axi_reads;
    writes_before = axi_writes;
    run_program(1);
    check(axi_reads == reads_before && axi_writes == writes_before, $sformatf(
          "%0d AXI reads and %0d writes", axi_reads - reads_before, axi_writes - writes_before));
    if (exec_ok && external) begin
      check(last_trap.cause == CauseAccess, $sformatf("cause %0d", last_trap.cause));
      check(last_trap.tval == 32'h8000_0000, $sformatf("tval %h", last_trap.tval));
      check(last_trap.epc == bundle_pc(user_code + 1), $sformatf("epc %h", last_trap.epc));
      check(reg_writes[9] == 0, "the denied external load wrote r9");
      expect_reg(21, 32'h8000_0000);
    end else if (exec_ok) begin
      check(last_trap.cause == CauseAccess, $sformatf("cause %0d", last_trap.cause));
      check(last_trap.tval == 32'h0002_0300, $sformatf("tval %h", last_trap.tval));
      check(last_trap.epc == bundle_pc(user_code + 1), $sformatf("epc %h", last_trap.epc));
      check(reg_writes[8] == 1, "the user load did not commit once");
      expect_reg(20, 32'(CauseAccess));
      expect_reg(21, 32'h0002_0300);
    end else begin
      check(last_trap.cause == CauseFetchAccess, $sformatf("cause %0d", last_trap.cause));
      check(last_trap.tval == bundle_pc(user_code), $sformatf("tval %h", last_trap.tval));
      check(last_trap.epc == bundle_pc(user_code), $sformatf("epc %h", last_trap.epc));
      check(reg_writes[8] == 0, "a bundle without execute permission wrote r8");
      expect_reg(20, 32'(CauseFetchAccess));
      expect_reg(21, bundle_pc(user_code));
    end
  endtask

  // DEBUG PORT
  // The tests drive the core side of the debug interface in place of the
  // APB registers.
  logic                                dbg_halt_req = 1'b0;
  logic                                dbg_resume = 1'b0;
  logic                                dbg_step = 1'b0;
  logic        [NumBreak-1:0]          dbg_break_en = '0;
  logic        [NumBreak-1:0][PcW-1:0] dbg_break_pc = '0;
  logic                                dbg_ground_req = 1'b0;
  logic                                dbg_ground_set = 1'b0;
  logic        [         3:0]          dbg_ground_op = '0;
  int unsigned                         ground_done_cycles = 0;

  initial begin
    force u_dut.debug_bus.halt_req = dbg_halt_req;
    force u_dut.debug_bus.resume = dbg_resume;
    force u_dut.debug_bus.step = dbg_step;
    force u_dut.debug_bus.dpc_we = 1'b0;
    force u_dut.debug_bus.break_en = dbg_break_en;
    force u_dut.debug_bus.break_pc = dbg_break_pc;
    force u_dut.debug_bus.ground_req = dbg_ground_req;
    force u_dut.debug_bus.ground_set = dbg_ground_set;
    force u_dut.debug_bus.ground_op = dbg_ground_op;
  end

  // As in the debug unit, the request ends at the edge that applies it.
  always @(posedge clk) begin
    if (rst_n && u_dut.debug_bus.ground_done) begin
      ground_done_cycles++;
      dbg_ground_req <= 1'b0;
    end
  end

  task automatic debug_command(bit stepping);
    @(negedge clk);
    if (stepping) dbg_step = 1'b1;
    else dbg_resume = 1'b1;
    @(negedge clk);
    dbg_step   = 1'b0;
    dbg_resume = 1'b0;
  endtask

  // Waits for the core to run and halt again, and for the trace of the
  // halting cycle to be counted.
  task automatic wait_halted(output int unsigned cycles);
    cycles = 0;
    @(negedge clk);
    while (core_halted && cycles < Watchdog) begin
      @(negedge clk);
      cycles++;
    end
    while (!core_halted && cycles < Watchdog) begin
      @(negedge clk);
      cycles++;
    end
    check(core_halted, "core did not halt");
    @(negedge clk);
  endtask

  function automatic void expect_halt(halt_reason_e reason, int unsigned pc,
                                      logic [NumBreak-1:0] breaks = '0);
    check(u_dut.debug_bus.reason == reason, $sformatf(
          "halt reason %0d, expected %0d", u_dut.debug_bus.reason, reason));
    check(u_dut.debug_bus.dpc == PcW'(pc), $sformatf("DPC %h, expected %h", u_dut.debug_bus.dpc, pc
          ));
    check(u_dut.debug_bus.break_hit == breaks, $sformatf(
          "breakpoint hits %b, expected %b", u_dut.debug_bus.break_hit, breaks));
  endfunction

  // countdown of three trips: r1 = 0, r2 = 3 and eight commits
  int unsigned loop_body;
  int unsigned loop_back;
  int unsigned loop_exit;

  task automatic countdown_program();
    syl_t b[$];
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 3, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 2, 2, 1, 0);
    pair_imm(b, 2, 3, OpAdd, 1, 1, -1, 1);
    loop_body = add_bundle(b);
    b = {branch(OpBr, 1, CondNez)};
    loop_back = add_bundle(b);
    add_fixup(loop_back, loop_body, FixBranch);
    b = {branch(OpHalt)};
    loop_exit = add_bundle(b);
  endtask

  // DCTRL.HALT before the first bundle, then every bundle stepped on its own.
  task automatic test_debug_step();
    int unsigned cycles;
    int unsigned order  [$];
    start_test("debug_step");
    countdown_program();
    order = {0, loop_body, loop_back, loop_body, loop_back, loop_body, loop_back, loop_exit};
    dbg_halt_req = 1'b1;
    boot_program();
    repeat (20) @(negedge clk);
    check(core_halted && commits == 0,
          "halt request did not hold the core before its first bundle");
    expect_halt(HaltRequest, 0);
    dbg_halt_req = 1'b0;
    foreach (order[i]) begin
      debug_command(1'b1);
      wait_halted(cycles);
      check(commits == i + 1, $sformatf("step %0d: %0d commits", i, commits));
      check(last_commit_pc == PcW'(bundle_pc(order[i])), $sformatf(
            "step %0d committed %h, expected %h", i, last_commit_pc, bundle_pc(order[i])));
      if (i + 1 < order.size()) begin
        expect_halt(HaltStep, bundle_pc(order[i+1]));
        check(debug_entries == i + 1, $sformatf("step %0d: %0d debug entries", i, debug_entries));
      end else begin
        expect_halt(HaltInstr, bundle_pc(order[i]) + SylW / 8);
      end
    end
    cycles = 0;
    finish_program(cycles);
    expect_reg(1, 0);
    expect_reg(2, 3);
    expect_commits(8);
  endtask

  // A breakpoint on the loop body halts every trip, and resume goes on.
  task automatic test_debug_break();
    int unsigned cycles;
    int unsigned halts = 0;
    start_test("debug_break");
    countdown_program();
    dbg_break_pc[2] = PcW'(bundle_pc(loop_body));
    dbg_break_en    = 4'b0100;
    boot_program();
    for (int trip = 0; trip < 3; trip++) begin
      wait_halted(cycles);
      halts++;
      expect_halt(HaltBreak, bundle_pc(loop_body), 4'b0100);
      check(commits == 1 + 2 * trip, $sformatf(
            "trip %0d: %0d commits at the breakpoint", trip, commits));
      debug_command(1'b0);
    end
    cycles = 0;
    finish_program(cycles);
    dbg_break_en = '0;
    check(debug_entries == 3, $sformatf("%0d debug entries, expected 3", debug_entries));
    expect_reg(1, 0);
    expect_reg(2, 3);
    expect_commits(8);
  endtask

  // A halt requested during a vote is taken after the voted bundle, which is
  // listed first, and the rest of the program runs after resume.
  task automatic test_debug_vote();
    int unsigned cycles;
    int unsigned vote_cycles = 0;
    syl_t b[$];
    start_test("debug_vote");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 5, 0);
    void'(add_bundle(b));
    b = {};
    pair(b, 2, 3, OpAdd, 2, 1, 1, 1);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 3, 2, 1, 2);
    void'(add_bundle(b));
    b = {};
    pair(b, 2, 3, OpAdd, 4, 3, 2, 3);
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 20, CsrFaultVec)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    flip_slot  = 3;
    flip_match = 32'd10;
    flip_mask  = 32'h100;
    boot_program();
    while (!u_dut.u_core.vote_bus.active && vote_cycles < Watchdog) begin
      @(negedge clk);
      vote_cycles++;
    end
    check(u_dut.u_core.vote_bus.active, "no vote started");
    dbg_halt_req = 1'b1;
    wait_halted(cycles);
    dbg_halt_req = 1'b0;
    expect_halt(HaltRequest, bundle_pc(2));
    check(commits == 2 && last_commit_pc == PcW'(bundle_pc(1)), $sformatf(
          "%0d commits, the last at %h, before the vote halt", commits, last_commit_pc));
    check(debug_entries == 1 && debug_cycle == last_commit_cycle + 1, $sformatf(
          "debug entry in trace cycle %0d, voted bundle in %0d", debug_cycle, last_commit_cycle));
    debug_command(1'b0);
    cycles = 0;
    finish_program(cycles);
    check(flip_slot == -1, "flip never fired");
    expect_reg(2, 10);
    expect_reg(3, 11);
    expect_reg(4, 21);
    expect_reg(20, 32'h1000);
    expect_commits(6);
    check(fault_events == 1, $sformatf("%0d fault events, expected 1", fault_events));
  endtask

  // A ground command retires A0's ALU with the first committing bundle, the
  // pairs then write through A1, and a clear while halted applies at once.
  task automatic test_debug_ground();
    int unsigned cycles;
    syl_t b[$];
    start_test("debug_ground");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 0, 5, 0);
    void'(add_bundle(b));
    b = {};
    pair(b, 0, 1, OpAdd, 2, 1, 1, 1);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 3, 2, 1, 2);
    void'(add_bundle(b));
    b = {csr_op(OpCsrr, 20, CsrFaultVec)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    ground_done_cycles = 0;
    dbg_ground_set = 1'b1;
    dbg_ground_op = 4'd0;
    boot_program();
    while (commits == 0 && trace_cycle < Watchdog) @(negedge clk);
    dbg_ground_req = 1'b1;
    cycles = 0;
    finish_program(cycles);
    check(ground_done_cycles == 1, $sformatf("ground done for %0d cycles", ground_done_cycles));
    check(ground_entries == 1, $sformatf("%0d bundles listed with ground", ground_entries));
    check(u_dut.u_core.commit_bus.fault_vec[0] == 4'b0001, "A0 ALU not retired");
    expect_reg(1, 5);
    expect_reg(2, 10);
    expect_reg(3, 11);
    expect_reg(20, 32'h1);
    expect_commits(5);

    check(core_halted, "not halted after HALT");
    @(negedge clk);
    dbg_ground_req = 1'b1;
    dbg_ground_set = 1'b0;
    @(negedge clk);
    check(!dbg_ground_req && ground_done_cycles == 2,
          "ground while halted not applied in the next cycle");
    check(u_dut.u_core.commit_bus.fault_vec == '0, "ground clear while halted left a mark");
  endtask

  // Random halts, steps and breakpoints over a random pair program, whose
  // registers must end as in a free run. Every step commits one bundle.
  task automatic test_debug_random(int unsigned seed, int unsigned length);
    logic [31:0] model[9];
    int unsigned cycles;
    int unsigned guard = 0;
    int unsigned stops = 0;
    int unsigned steps = 0;
    int unsigned breaks = 0;
    start_test($sformatf("debug_random_%0d", seed));
    random_pairs_program(seed, length, model);
    for (int i = 0; i < 2; i++) dbg_break_pc[i] = PcW'(bundle_pc(draw(0, length - 1)));
    dbg_break_en = 4'b0011;
    boot_program();
    while (!halted_seen && guard < 200) begin
      guard++;
      repeat (draw(0, 5)) @(negedge clk);
      if (!core_halted) begin
        dbg_halt_req = draw(0, 1) == 1;
        cycles = 0;
        while (!core_halted && cycles < Watchdog) begin
          @(negedge clk);
          cycles++;
        end
        dbg_halt_req = 1'b0;
        @(negedge clk);
      end
      if (halted_seen) break;
      stops++;
      if (u_dut.debug_bus.reason == HaltBreak) begin
        breaks++;
        check(u_dut.debug_bus.dpc inside {dbg_break_pc[0], dbg_break_pc[1]}, $sformatf(
              "breakpoint halt at %h", u_dut.debug_bus.dpc));
      end else begin
        check(u_dut.debug_bus.reason == HaltRequest, $sformatf(
              "halt reason %0d while running", u_dut.debug_bus.reason));
      end
      repeat (draw(
          0, 3
      )) begin
        int unsigned first;
        first = commits;
        debug_command(1'b1);
        wait_halted(cycles);
        steps++;
        check(commits == first + 1, $sformatf("step from %0d commits ended at %0d", first, commits
              ));
        if (halted_seen) break;
      end
      if (!halted_seen) debug_command(1'b0);
    end
    dbg_break_en = '0;
    cycles = 0;
    finish_program(cycles);
    $display("%s: %0d stops, %0d at a breakpoint, %0d steps", test_name, stops, breaks, steps);
    check(stops > 0 && steps > 0, "no halt or step happened");
    check(debug_entries == stops + steps - 1 || debug_entries == stops + steps, $sformatf(
          "%0d debug entries for %0d stops and %0d steps", debug_entries, stops, steps));
    expect_commits(length + 1);
    for (int r = 1; r < 9; r++) expect_reg(r, model[r]);
  endtask

  // DEBUG STATE ACCESS
  // The testbench drives the core side of the debug bus as the debug unit would: the request
  // is held until done and dropped in the cycle after it.
  logic               dbg_req_v = 1'b0;
  logic               dbg_we_v = 1'b0;
  dbg_space_e         dbg_space_v = DbgReg;
  logic        [11:0] dbg_idx_v = '0;
  logic        [31:0] dbg_wdata_v = '0;
  int unsigned        file_fix_pulses = 0;

  always @(posedge clk) begin
    if (u_dut.u_core.u_operands.fix_o) file_fix_pulses++;
  end

  task automatic dbg_bus_take();
    force u_dut.debug_bus.state_req = dbg_req_v;
    force u_dut.debug_bus.state_we = dbg_we_v;
    force u_dut.debug_bus.state_space = dbg_space_v;
    force u_dut.debug_bus.state_idx = dbg_idx_v;
    force u_dut.debug_bus.state_wdata = dbg_wdata_v;
  endtask

  task automatic dbg_bus_give();
    release u_dut.debug_bus.state_req;
    release u_dut.debug_bus.state_we;
    release u_dut.debug_bus.state_space;
    release u_dut.debug_bus.state_idx;
    release u_dut.debug_bus.state_wdata;
  endtask

  task automatic dbg_state(input bit we, input dbg_space_e space, input int unsigned idx,
                           input logic [31:0] wdata, output logic [31:0] rdata, output bit err);
    int unsigned cycles = 0;
    @(negedge clk);
    dbg_req_v = 1'b1;
    dbg_we_v = we;
    dbg_space_v = space;
    dbg_idx_v = 12'(idx);
    dbg_wdata_v = wdata;
    @(negedge clk);
    while (!u_dut.debug_bus.state_done && cycles < 100) begin
      @(negedge clk);
      cycles++;
    end
    check(cycles < 100, $sformatf("state access to space %0d index %0d never done", space, idx));
    rdata = u_dut.debug_bus.state_rdata;
    err   = u_dut.debug_bus.state_err;
    @(posedge clk);
    #1;
    dbg_req_v = 1'b0;
    dbg_we_v  = 1'b0;
    @(negedge clk);
    check(!u_dut.debug_bus.state_done, "state_done longer than one cycle");
  endtask

  task automatic dbg_expect(input dbg_space_e space, input int unsigned idx,
                            input logic [31:0] value, input string what);
    logic [31:0] rdata;
    bit err;
    dbg_state(1'b0, space, idx, '0, rdata, err);
    check(!err && rdata == value, $sformatf(
          "%s: read %h (err %0d), expected %h", what, rdata, err, value));
  endtask

  task automatic dbg_expect_err(input bit we, input dbg_space_e space, input int unsigned idx,
                                input string what);
    logic [31:0] rdata;
    bit err;
    dbg_state(we, space, idx, 32'hdead_beef, rdata, err);
    check(err, $sformatf("%s: no error", what));
  endtask

  task automatic dbg_write(input dbg_space_e space, input int unsigned idx,
                           input logic [31:0] value);
    logic [31:0] rdata;
    bit err;
    dbg_state(1'b1, space, idx, value, rdata, err);
    check(!err, $sformatf("write of space %0d index %0d gave an error", space, idx));
  endtask

  task automatic test_state_access();
    syl_t b[$];
    logic [31:0] value;
    logic [31:0] rdata;
    bit err;
    int unsigned fixes;
    logic [38:0] word;
    logic [47:0] acc_word;
    start_test("state_access");
    b = {};
    pair_imm(b, 0, 1, OpAdd, 5, 0, 1234, 0);
    pair_imm(b, 2, 3, OpAdd, 6, 0, -7, 1);
    void'(add_bundle(b));
    b = {};
    pair(b, 1, 2, OpAccw, 3, 6, 0, 0, 1 << CtlZero);
    void'(add_bundle(b));
    b = {};
    pair(b, 0, 1, OpMac, 3, 5, 5, 0);
    void'(add_bundle(b));
    b = {ls_pseti(SlotL0, PkPtr, 3, 32'h0002_0040), ls_pseti(SlotL1, PkLen, 5, 32'h0000_0100)};
    void'(add_bundle(b));
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    run_program();
    expect_commits(5);
    check(core_halted, "core not halted after HALT");
    dbg_bus_take();
    fixes = file_fix_pulses;

    // reads against the committed state seen on the trace
    for (int r = 0; r < NumRegs; r++) dbg_expect(DbgReg, r, 32'(regs[r]), $sformatf("r%0d", r));
    for (int a = 0; a < NumAcc; a++) begin
      dbg_expect(DbgAccLow, a, 32'(accs[a][Xlen-1:0]), $sformatf("a%0d low", a));
      dbg_expect(DbgAccHigh, a, 32'(accs[a][AccW-1:Xlen]), $sformatf("a%0d high", a));
    end
    dbg_expect(DbgPtr, 8 * 0 + 3, 32'h0002_0040, "P3");
    dbg_expect(DbgPtr, 8 * 3 + 5, 32'h0000_0100, "L5");
    dbg_expect(DbgPtr, 8 * 1 + 2, 32'h0, "M2");

    // targets that do not exist
    dbg_expect_err(1'b0, DbgReg, NumRegs, "register past the file");
    dbg_expect_err(1'b1, DbgReg, NumRegs, "write of a register past the file");
    dbg_expect_err(1'b0, DbgAccLow, NumAcc, "accumulator past the file");
    dbg_expect_err(1'b0, DbgPtr, 32, "pointer past the file");
    dbg_expect_err(1'b0, dbg_space_e'(3'd6), 0, "undefined space");

    // writes
    value = $urandom;
    dbg_write(DbgReg, 7, value);
    dbg_expect(DbgReg, 7, value, "r7 after a write");
    dbg_write(DbgReg, 0, 32'hffff_ffff);
    dbg_expect(DbgReg, 0, 32'h0, "r0 after a write");
    dbg_write(DbgAccLow, 3, 32'h1357_9bdf);
    dbg_expect(DbgAccLow, 3, 32'h1357_9bdf, "a3 low after a write of the low part");
    dbg_expect(DbgAccHigh, 3, 32'(accs[3][AccW-1:Xlen]), "a3 high after a write of the low part");
    dbg_write(DbgAccHigh, 3, 32'hffff_ffa5);
    dbg_expect(DbgAccHigh, 3, 32'h0000_00a5, "a3 high after a write of the high part");
    dbg_expect(DbgAccLow, 3, 32'h1357_9bdf, "a3 low after a write of the high part");
    value = $urandom;
    dbg_write(DbgPtr, 8 * 2 + 6, value);
    dbg_expect(DbgPtr, 8 * 2 + 6, value, "B6 after a write");

    // fresh check bits: one flipped bit in a debug-written word still corrects
    value = $urandom;
    dbg_write(DbgReg, 11, value);
    u_dut.u_core.u_operands.u_regfile.words_q[11][$urandom_range(38)] ^= 1'b1;
    dbg_expect(DbgReg, 11, value, "r11 written, then one bit flipped");
    dbg_write(DbgAccLow, 5, 32'h2468_ace0);
    dbg_write(DbgAccHigh, 5, 32'h0000_0081);
    u_dut.u_core.u_operands.u_accfile.words_q[5][$urandom_range(46)] ^= 1'b1;
    dbg_expect(DbgAccLow, 5, 32'h2468_ace0, "a5 low written, then one bit flipped");
    dbg_expect(DbgAccHigh, 5, 32'h0000_0081, "a5 high written, then one bit flipped");

    // a corrected read is neither written back nor counted
    word = u_dut.u_core.u_operands.u_regfile.words_q[5];
    word[3] ^= 1'b1;
    u_dut.u_core.u_operands.u_regfile.words_q[5] = word;
    dbg_expect(DbgReg, 5, 32'(regs[5]), "r5 with one bad bit");
    check(u_dut.u_core.u_operands.u_regfile.words_q[5] == word, "r5 written back by a debug read");
    repeat (20) @(posedge clk);
    check(file_fix_pulses == fixes, $sformatf(
          "%0d corrections counted for debug reads", file_fix_pulses - fixes));

    // a double error reads the raw data bits with an error
    word = u_dut.u_core.u_operands.u_regfile.words_q[9];
    word[0] ^= 1'b1;
    word[1] ^= 1'b1;
    u_dut.u_core.u_operands.u_regfile.words_q[9] = word;
    dbg_state(1'b0, DbgReg, 9, '0, rdata, err);
    check(err && rdata == 32'(word[Xlen-1:0]), $sformatf(
          "r9 with two bad bits read %h (err %0d), expected %h with an error",
          rdata,
          err,
          word[Xlen-1:0]
          ));
    dbg_write(DbgReg, 9, 32'h0000_0009);
    dbg_expect(DbgReg, 9, 32'h0000_0009, "r9 rewritten after a double error");

    // a part write of an accumulator with two bad bits is refused
    acc_word = 48'(u_dut.u_core.u_operands.u_accfile.words_q[4]) ^ 48'h3;
    u_dut.u_core.u_operands.u_accfile.words_q[4] = acc_word[46:0];
    dbg_state(1'b1, DbgAccLow, 4, 32'h1111_1111, rdata, err);
    check(err, "write of a part of an accumulator with two bad bits accepted");
    check(48'(u_dut.u_core.u_operands.u_accfile.words_q[4]) == acc_word,
          "refused accumulator write changed the word");
    dbg_bus_give();
  endtask

  // A transfer while the core runs gets an error and changes nothing.
  task automatic test_state_running();
    syl_t b[$];
    logic [31:0] rdata;
    bit err;
    start_test("state_running");
    b = {loop_setup(0, 60)};
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 0, 1, OpAdd, 1, 1, 1, 0);
    void'(add_bundle(b));
    b = {};
    pair_imm(b, 2, 3, OpAdd, 2, 2, 3, 0);
    void'(add_bundle(b));
    add_fixup(0, 2, FixLoopEnd);
    b = {branch(OpHalt)};
    void'(add_bundle(b));
    dbg_bus_take();
    fork
      run_program();
      begin
        wait (monitor_on);
        repeat (40) @(posedge clk);
        check(!core_halted, "core halted during the loop");
        dbg_state(1'b1, DbgReg, 30, 32'h3030_3030, rdata, err);
        check(err, "register write while running accepted");
        dbg_state(1'b1, DbgPtr, 4, 32'h0404_0404, rdata, err);
        check(err, "pointer write while running accepted");
      end
    join
    expect_reg(1, 60);
    dbg_expect(DbgReg, 30, 32'h0, "r30 after a refused write");
    dbg_expect(DbgPtr, 4, 32'h0, "P4 after a refused write");
    dbg_bus_give();
  endtask

  initial begin
    test_state_access();
    test_state_running();
    test_alu_pairs();
    test_branch_loop();
    test_call_return();
    test_hw_loop();
    test_mac_interlock();
    test_long_mul();
    test_fma();
    test_fma_distance();
    test_split_pair();
    test_bypass_depth();
    test_load_store();
    test_btb_loop();
    test_bank_conflict();
    test_load_store_l2();
    test_store_order_l2();
    test_gen_marks();
    test_b_results();
    test_reg_ecc();
    test_external();
    test_ecc_bypass();
    test_ecc_writeback();
    test_random_pairs(11, 40);
    test_random_pairs(12, 40);
    test_random_pairs(13, 40);
    test_illegal();
    test_irq_entry();
    test_irq_nested();
    test_irq_order();
    for (int unsigned offset = 0; offset < 8; offset++) test_irq_loop(offset);
    check(irq_loop_end_hits > 0, "no interrupt landed on the loop end");
    test_mpu_user(1'b1);
    test_mpu_user(1'b0);
    test_mpu_user(1'b1, 1'b1);
    test_vote_same();
    test_vote_split();
    test_marked_split();
    test_debug_step();
    test_debug_break();
    test_debug_vote();
    test_debug_ground();
    test_debug_random(21, 120);
    test_debug_random(22, 120);
    test_debug_random(23, 200);
    $display("tb_core: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_core failed");
    end
    $finish;
  end

endmodule
