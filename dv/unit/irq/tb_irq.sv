// Self-checking testbench of the interrupt controller against a cycle model written from the trap notes.
module tb_irq;
  import nd_pkg::*;
  import nd_irq_pkg::*;

  localparam int unsigned Cycles = 20000;
  localparam int unsigned Delay = 3;  // edges from the sampling edge to the request
  // a proof-build CSR holds 8 bits, so a CSRW there leaves the level alone
  localparam bit LevelWritable = Xlen > 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  // DEVICE UNDER TEST
  logic [NumIrq-1:0] irq = '0;
  logic csr_we = 1'b0;
  logic [CsrAddrW-1:0] csr_addr = '0;
  logic [31:0] csr_wdata = '0;
  logic [31:0] csr_rdata;
  logic irq_enable = 1'b0;
  logic trap = 1'b0;
  logic rte = 1'b0;
  logic req;
  logic [IrqIdxW-1:0] src;
  logic [PrioW-1:0] prio;
  logic ack = 1'b0;

  nd_irq dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .irq_i       (irq),
      .csr_we_i    (csr_we),
      .csr_addr_i  (csr_addr),
      .csr_wdata_i (csr_wdata),
      .csr_rdata_o (csr_rdata),
      .irq_enable_i(irq_enable),
      .trap_i      (trap),
      .rte_i       (rte),
      .req_o       (req),
      .src_o       (src),
      .prio_o      (prio),
      .ack_i       (ack)
  );

  // MODEL
  // Inputs and configuration are kept by cycle number. Cycle t begins with
  // edge t, so an input set during cycle t is sampled by edge t+1.
  typedef struct {
    logic [NumIrq-1:0] enable;
    int                prio[NumIrq];
  } config_t;

  logic    [NumIrq-1:0] irq_at      [int];
  config_t              cfg_at      [int];
  config_t              cfg;
  config_t              cfg_zero;
  int                   level;
  int                   saved_level;
  int                   act_src     [NumLevels];  // -1 when the level holds no source
  int                   cycle;

  function automatic void model_reset();
    cfg.enable = '0;
    foreach (cfg.prio[n]) cfg.prio[n] = 0;
    level = 0;
    saved_level = 0;
    foreach (act_src[l]) act_src[l] = -1;
    cfg_zero = cfg;
    irq_at.delete();
    cfg_at.delete();
    cycle = 0;
  endfunction

  // the synchronizer and tree flops start cleared
  function automatic logic [NumIrq-1:0] lines_in(int t);
    if (irq_at.exists(t)) return irq_at[t];
    return '0;
  endfunction

  function automatic config_t config_in(int t);
    if (cfg_at.exists(t)) return cfg_at[t];
    return cfg_zero;
  endfunction

  // winner of a flat scan: highest priority, lowest number on a tie
  function automatic void winner(input logic [NumIrq-1:0] lines, input config_t c, output bit found,
                                 output int best_prio, output int best_src);
    found = 0;
    best_prio = 0;
    best_src = 0;
    for (int n = 0; n < NumIrq; n++) begin
      if (lines[n] && c.enable[n] && c.prio[n] > best_prio) begin
        found = 1;
        best_prio = c.prio[n];
        best_src = n;
      end
    end
  endfunction

  function automatic logic [63:0] model_active();
    logic [63:0] bits;
    bits = '0;
    foreach (act_src[l]) if (act_src[l] >= 0) bits[act_src[l]] = 1'b1;
    return bits;
  endfunction

  function automatic logic [31:0] model_read(int addr);
    logic [63:0] act;
    logic [31:0] word;
    act = model_active();
    if (addr == CsrStatus) return 32'(level) << 8;
    if (addr == CsrEstatus) return 32'(saved_level) << 8;
    if (addr == 'h070) return cfg.enable[31:0];
    if (addr == 'h071) return cfg.enable[63:32];
    if (addr >= 'h072 && addr <= 'h079) begin
      word = '0;
      for (int j = 0; j < 8; j++) word[4*j+:4] = 4'(cfg.prio[8*(addr-'h072)+j]);
      return word;
    end
    if (addr == 'h07a) return lines_in(cycle - 2) [31:0];
    if (addr == 'h07b) return lines_in(cycle - 2) [63:32];
    if (addr == 'h07c) return act[31:0];
    if (addr == 'h07d) return act[63:32];
    return '0;
  endfunction

  // expected request in the current cycle
  function automatic void model_request(output bit want, output int want_prio, output int want_src);
    bit found;
    winner(lines_in(cycle - Delay - 1), config_in(cycle - 2), found, want_prio, want_src);
    want = irq_enable && found && want_prio > level;
  endfunction

  // state after the coming edge
  function automatic void model_step(bit taken, int taken_prio, int taken_src);
    if (trap) begin
      saved_level = level;
      if (taken) begin
        level = taken_prio;
        act_src[taken_prio] = taken_src;
      end
    end else begin
      if (rte) begin
        level = saved_level;
        for (int l = 0; l < NumLevels; l++) if (l > saved_level) act_src[l] = -1;
      end
      if (csr_we) begin
        if (csr_addr == CsrStatus && LevelWritable) level = int'(csr_wdata[10:8]);
        if (csr_addr == CsrEstatus && LevelWritable) saved_level = int'(csr_wdata[10:8]);
        if (csr_addr == 'h070) cfg.enable[31:0] = csr_wdata;
        if (csr_addr == 'h071) cfg.enable[63:32] = csr_wdata;
        if (csr_addr >= 'h072 && csr_addr <= 'h079) begin
          for (int j = 0; j < 8; j++) cfg.prio[8*(csr_addr-'h072)+j] = int'(csr_wdata[4*j+:3]);
        end
      end
    end
    cycle++;
  endfunction

  // ONE CYCLE
  // Inputs change after the falling edge, outputs are compared before the
  // rising edge, and the model steps with the DUT.
  int n_taken = 0;
  int n_req = 0;

  task automatic run_cycle(input bit do_trap, input bit do_rte, input bit do_ack, input bit write,
                           input int addr, input logic [31:0] wdata,
                           input logic [NumIrq-1:0] lines);
    bit want;
    int want_prio;
    int want_src;
    logic [31:0] expect_read;
    irq = lines;
    trap = do_trap;
    rte = do_rte && !do_trap;
    csr_we = write && !do_trap && !do_rte;
    csr_addr = CsrAddrW'(addr);
    csr_wdata = wdata;
    ack = 1'b0;
    irq_at[cycle] = lines;
    cfg_at[cycle] = cfg;
    #1;
    model_request(want, want_prio, want_src);
    check(req == want, $sformatf("cycle %0d: req %b, expected %b", cycle, req, want));
    if (want) begin
      n_req++;
      check(32'(prio) == want_prio && 32'(src) == want_src, $sformatf(
            "cycle %0d: source %0d priority %0d, expected %0d priority %0d",
            cycle,
            src,
            prio,
            want_src,
            want_prio
            ));
    end
    ack = trap && req && do_ack;
    expect_read = model_read(addr);
    #1;
    check(csr_rdata == expect_read, $sformatf(
          "cycle %0d: CSR %h reads %h, expected %h", cycle, addr, csr_rdata, expect_read));
    if (ack) n_taken++;
    model_step(ack, want_prio, want_src);
    @(negedge clk);
  endtask

  task automatic idle_cycles(int count, logic [NumIrq-1:0] lines);
    repeat (count) run_cycle(0, 0, 0, 0, 'h07c, '0, lines);
  endtask

  task automatic write_csr(int addr, logic [31:0] wdata, logic [NumIrq-1:0] lines);
    run_cycle(0, 0, 0, 1, addr, wdata, lines);
  endtask

  // DIRECTED CASES
  task automatic directed();
    int first;
    // source 5 at priority 3 and source 9 at priority 3: 5 wins the tie
    write_csr('h070, 32'h0000_0220, '0);
    write_csr('h072, 32'h0030_0000, '0);
    write_csr('h073, 32'h0000_0030, '0);
    irq_enable = 1'b1;
    idle_cycles(4, '0);
    check(!req, "request without an input");

    // latency: the input is sampled at the edge that ends this call's first cycle
    first = cycle + 1;
    run_cycle(0, 0, 0, 0, 'h07c, '0, 64'h220);
    while (!req && cycle < first + 10) idle_cycles(1, 64'h220);
    check(cycle - first == Delay, $sformatf(
          "request %0d cycles after the sampling edge, expected %0d", cycle - first, Delay));
    check(src == 6'd5 && prio == 3'd3, $sformatf("tie gave source %0d", src));

    // priority 0 never interrupts, masked by the level
    write_csr(CsrStatus, 32'h0000_0300, 64'h220);
    idle_cycles(4, 64'h220);
    check(req == !LevelWritable, "level written through STATUS in the wrong build");
    write_csr(CsrStatus, 32'h0000_0000, 64'h220);
    write_csr('h073, 32'h0000_0000, 64'h220);
    write_csr('h072, 32'h0000_0000, 64'h220);
    idle_cycles(4, 64'h220);
    check(!req, "request from priority 0");

    // entry, nesting and return
    write_csr('h072, 32'h0020_0000, 64'h220);
    write_csr('h073, 32'h0000_0060, 64'h220);
    idle_cycles(4, 64'h020);
    check(req && src == 6'd5, "source 5 not requested");
    run_cycle(1, 0, 1, 0, 'h07c, '0, 64'h220);
    idle_cycles(4, 64'h220);
    check(req && src == 6'd9, "source 9 not requested above level 2");
    run_cycle(1, 0, 1, 0, CsrStatus, '0, 64'h220);
    idle_cycles(4, 64'h220);
    check(!req, "request above level 6");
    run_cycle(0, 1, 0, 0, 'h07c, '0, 64'h220);
    idle_cycles(2, 64'h020);
    run_cycle(0, 1, 0, 0, 'h07c, '0, 64'h020);
    idle_cycles(4, 64'h000);
    check(!req, "request after the inputs fell");
    write_csr('h070, '0, '0);
    write_csr('h072, '0, '0);
    write_csr('h073, '0, '0);
    write_csr(CsrStatus, '0, '0);
    write_csr(CsrEstatus, '0, '0);
    run_cycle(0, 1, 0, 0, 'h07c, '0, '0);
    idle_cycles(4, '0);
  endtask

  // RANDOM CASES
  task automatic random_cycles();
    logic [NumIrq-1:0] lines;
    lines = '0;
    for (int i = 0; i < Cycles; i++) begin
      int pick;
      int addr;
      bit write;
      logic [31:0] wdata;
      for (int b = 0; b < 4; b++) begin
        if ($urandom_range(0, 3) == 0) lines[$urandom_range(0, NumIrq-1)] ^= 1'b1;
      end
      if ($urandom_range(0, 31) == 0) irq_enable = !irq_enable;
      pick = $urandom_range(0, 15);
      addr = 'h070 + $urandom_range(0, 15);
      if ($urandom_range(0, 3) == 0) addr = $urandom_range(0, 1) ? CsrStatus : CsrEstatus;
      write = pick < 3 && addr <= 'h079 || pick == 3;
      wdata = {$urandom()} & ($urandom_range(0, 1) ? 32'hffff_ffff : 32'h7777_0700);
      run_cycle(pick == 4 || pick == 5, pick == 6, pick == 4, write, addr, wdata, lines);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    directed();
    random_cycles();
    // In the proof build only RTE lowers the level, so the random run climbs
    // to high levels and takes far fewer interrupts.
    check(n_taken > (LevelWritable ? 100 : 3) && n_req > (LevelWritable ? 1000 : 20), $sformatf(
          "random run took %0d interrupts from %0d request cycles", n_taken, n_req));
    $display("irq: %0d interrupts taken, %0d request cycles", n_taken, n_req);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_irq: %0d checks failed", failed);
    $finish;
  end

endmodule
