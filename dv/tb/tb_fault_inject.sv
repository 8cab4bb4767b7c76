// Fault and error injection for the top-level tests, told to the reference model.
module tb_fault_inject
  import nd_pkg::*;
(
    input logic clk_i
);

  localparam int unsigned MaxInjects = 4;
  localparam int unsigned LaneW = 2 * (HalfW + 1);
  localparam int unsigned AguW = 2 * AddrW;  // updated pointer, then effective address
  localparam logic [AguW-1:0] AguMatch = {{AddrW{1'b0}}, {AddrW{1'b1}}};
  localparam int unsigned AguBase = 4 * NumAslots;
  localparam int unsigned FmaSlots = 3;  // A3 has no FMA
  localparam int unsigned FmaBase = AguBase + 2 * NumLslots;
  localparam int unsigned FmaFlagsBase = FmaBase + FmaSlots;
  localparam int unsigned MacBase = FmaFlagsBase + FmaSlots;

  // SETTINGS
  // Each +INJn (n = 0 to 3) reads MODE,NET,SLOT,VALUE,MASK,PC[,N[,SKIP]] with
  // hex numbers, for example +INJ0=flip,alu,2,1234,1,a0 or
  // +INJ1=stuck,lane1,0,5,0,-. NET is alu, shf, lane0, lane1, mac, fma,
  // fmaflags (SLOT an arithmetic slot, 0 to 2 for the FMA nets) or agu, chk
  // (SLOT a load-store slot). The chk net of slot l generates the access of
  // slot l-1 mod 3, so generator 2l+g is agu (g 0) or chk (g 1) of slot l.
  //
  // flip inverts MASK for one cycle, the first in which the net equals
  // VALUE, and flip2 for two cycles. A generator net is matched on its
  // address half only, in E1 cycles of the bundle at PC (of any bundle with
  // PC -) that give the generator an LD or ST, and SKIP (decimal) lets that
  // many matching cycles pass first, to reach a later cycle of a held E1.
  // stuck holds VALUE from the start of the program.
  //
  // On alu and shf the match also needs a syllable of that class leaving
  // E1 (e1_valid). A bundle held in E1, the data of one that a redirect
  // discarded, or a syllable of another class can show VALUE earlier, and
  // a flip there reaches no result.
  //
  // hold keeps the bits of MASK at the bits of VALUE from the start of the
  // program, while the other bits follow the net. On alu and shf the model
  // can be told (any PC), and then counts a result as wrong only where a
  // held bit differs from the right one. On a generator net the model is
  // told the held bits. On the other nets PC must be -.
  //
  // mac is the MAC-class result, which the one-pass opcodes deliver on
  // mac_result in E3 and MAC32 and MUL32 on long_result in E4 (see MAC
  // RESULT below).
  //
  // fmaflags is matched on the FMA result of its slot, because the same
  // flags come from many syllables, and a flip inverts the flag bits of MASK.
  // A stuck-at holds only the flag bits of MASK at VALUE.
  //
  // PC tells the model. For a flip it is the bundle whose result is
  // corrupted, in its Nth execution (decimal, 1 when left out, for bundles
  // in a loop). For a stuck-at or hold any value marks the whole operator or
  // generator. "-" keeps the model out of it.
  typedef struct {
    bit             active;
    bit             stuck;
    bit             hold;          // only the bits of MASK
    int unsigned    length;        // cycles a flip holds
    int             target;
    logic [63:0]    value;
    logic [63:0]    mask;
    bit             tell_model;
    logic [PcW-1:0] pc;
    int unsigned    occurrence;    // execution of PC that the flip hits
    int unsigned    skip;          // matching cycles let pass before a flip
    int unsigned    skipped;
    int unsigned    commits_seen;
    bit             fired;
    bit             holding;
    int unsigned    cycle;
  } inject_t;

  inject_t injects[MaxInjects];
  bit armed = 1'b0;

  // +INJ_AT=N starts every flip and hold in cycle N after fetch enable (as
  // the commit monitor counts cycles), whatever the value on the net, for
  // the fault campaign. Cycle 0 is the falling edge that raises fetch
  // enable, which may come before the injections are armed, so a flip for
  // cycle 0 then lands in cycle 1.
  int inject_at = -1;

  // +INJ_WINDOW=START,END holds the stuck-ats only from the commit of the
  // bundle at START to the commit of the bundle at END, for programs that
  // mark the operators in between and use them unmarked outside.
  bit window_enable = 1'b0;
  logic [PcW-1:0] window_start;
  logic [PcW-1:0] window_end;
  bit window_open = 1'b0;
  bit window_seen = 1'b0;

  // +INJ_DMA=ADDR,SIZE,STRB,DATA,RESP,DELAY writes one beat through the AXI
  // slave DELAY cycles after fetch starts and expects RESP. Only an OKAY
  // write is mirrored into the model.
  bit dma_enable = 1'b0;
  logic [31:0] dma_addr;
  logic [2:0] dma_size;
  logic [7:0] dma_strb;
  logic [63:0] dma_data;
  logic [1:0] dma_resp_expected;
  int unsigned dma_delay;
  bit dma_done = 1'b0;

  // The model cannot place the imprecise store machine check, so each one
  // the core takes is handed to the model for the bundle it is about to run.
  int store_checks_expected = -1;
  int unsigned store_checks = 0;

  bit ext_check = 1'b0;  // every AW must belong to a committed store
  bit ext_never_enable = 1'b0;  // +INJ_EXT_NEVER=ADDR, a faulty address that must not go out
  logic [31:0] ext_never;
  int unsigned ext_never_seen = 0;
  int ext_reads_expected = -1;
  int unsigned aw_count = 0;
  int unsigned ar_count = 0;
  int unsigned ext_stores_committed = 0;

  // VOTES
  // +MARK_PC=PC reports the cycle, counted from fetch enable, of the first
  // commit of the bundle at PC. With +MARK_BASE=CYCLE, the cycle of the same
  // commit in the fault-free run, the delay must stay within +MARK_LIMIT.
  bit mark_enable = 1'b0;
  logic [PcW-1:0] mark_pc;
  int mark_base = -1;
  int mark_limit = 24;
  int mark_cycle = -1;
  int unsigned fault_events = 0;

  // +SPAN=START,END reports the cycles from the first commit of the bundle
  // at START to the first commit of the bundle at END. With +SPAN_BASE=N,
  // the span of the fault-free run, it must be exactly N.
  bit span_enable = 1'b0;
  logic [PcW-1:0] span_start;
  logic [PcW-1:0] span_end;
  int span_base = -1;
  int span_start_cycle = -1;
  int span_end_cycle = -1;

  // +CYCLE_LOG=FILE writes the PC and cycle of every commit, counted from
  // the first commit. +CYCLE_BASE=FILE reads the log of the fault-free run,
  // whose commits must come in the same order. A vote then costs the delay
  // of the second commit after its first fault_event_o pulse (the bundle
  // after the voted one) less the delay before that pulse, each within
  // +MARK_LIMIT. +CYCLE_SAME instead requires the fault-free cycle at
  // every commit and no vote.
  string cycle_log = "";
  string cycle_base = "";
  bit cycle_same = 1'b0;
  int cycle_log_fd = 0;
  logic [PcW-1:0] base_pc[$];
  int base_cycle[$];
  int unsigned cost_cycle = 0;
  int first_commit = -1;
  int unsigned commit_index = 0;
  bit order_broken = 1'b0;
  int last_delay = 0;
  int vote_before = 0;
  int vote_commits = -1;  // commits since the vote's first pulse, -1 while none is open
  logic [PcW-1:0] vote_pc;
  int vote_costs[$];


  task automatic read_cycle_base();
    int fd = $fopen(cycle_base, "r");
    logic [PcW-1:0] pc;
    int cycle;
    if (fd == 0) $fatal(1, "cost: cannot open %s", cycle_base);
    while ($fscanf(
        fd, "%h %d\n", pc, cycle
    ) == 2) begin
      base_pc.push_back(pc);
      base_cycle.push_back(cycle);
    end
    $fclose(fd);
    if (base_pc.size() == 0) $fatal(1, "cost: no commit in %s", cycle_base);
  endtask

  function automatic int target_of(string net, int slot);
    int unit;
    case (net)
      "alu": unit = 0;
      "shf": unit = 1;
      "lane0": unit = 2;
      "lane1": unit = 3;
      "agu": unit = 4;
      "chk": unit = 5;
      "fma": return (slot >= 0 && slot < int'(FmaSlots)) ? int'(FmaBase) + slot : -1;
      "fmaflags": return (slot >= 0 && slot < int'(FmaSlots)) ? int'(FmaFlagsBase) + slot : -1;
      "mac": return (slot >= 0 && slot < int'(NumAslots)) ? int'(MacBase) + slot : -1;
      default: return -1;
    endcase
    if (unit < 4) return (slot >= 0 && slot < int'(NumAslots)) ? 4 * slot + unit : -1;
    return (slot >= 0 && slot < int'(NumLslots)) ? int'(AguBase) + 2 * slot + unit - 4 : -1;
  endfunction

  function automatic int slot_of(int target);
    if (target >= int'(MacBase)) return target - int'(MacBase);
    if (target >= int'(FmaFlagsBase)) return target - int'(FmaFlagsBase);
    return (target >= int'(FmaBase)) ? target - int'(FmaBase) : target / 4;
  endfunction

  function automatic bit is_fma_flags(int target);
    return target >= int'(FmaFlagsBase) && target < int'(MacBase);
  endfunction

  function automatic bit is_agu(int target);
    return target >= int'(AguBase) && target < int'(FmaBase);
  endfunction

  function automatic void parse(int index, string spec);
    string   text = spec;
    string   mode = tb_pkg::next_field(text);
    string   net = tb_pkg::next_field(text);
    string   slot = tb_pkg::next_field(text);
    string   value = tb_pkg::next_field(text);
    string   mask = tb_pkg::next_field(text);
    string   pc = tb_pkg::next_field(text);
    string   occurrence = tb_pkg::next_field(text);
    string   skip = tb_pkg::next_field(text);
    inject_t entry;
    entry.active = 1'b1;
    entry.stuck = (mode == "stuck");
    entry.hold = (mode == "hold");
    entry.length = (mode == "flip2") ? 2 : 1;
    entry.target = target_of(net, slot.atoi());
    entry.value = tb_pkg::hex64("inject", value);
    entry.mask = tb_pkg::hex64("inject", mask);
    entry.tell_model = (pc != "-");
    entry.pc = pc.atohex();
    entry.occurrence = (occurrence == "") ? 1 : occurrence.atoi();
    entry.skip = (skip == "") ? 0 : skip.atoi();
    entry.commits_seen = 0;
    entry.fired = 1'b0;
    entry.holding = 1'b0;
    entry.cycle = 0;
    if (entry.hold && entry.tell_model && !is_agu(
            entry.target
        ) && (entry.target >= int'(FmaBase) || entry.target % 4 > 1))
      $fatal(
          1,
          "inject: +INJ%0d, the model follows a hold on alu, shf and the generators only, %s",
          index,
          "so PC must be -"
      );
    if (entry.skip != 0 && !is_agu(entry.target))
      $fatal(1, "inject: +INJ%0d, SKIP is for the generator nets only", index);
    if ((mode != "stuck" && mode != "flip" && mode != "flip2" && mode != "hold") ||
        entry.target < 0 || pc == "")
      $fatal(1, "inject: cannot read +INJ%0d=%s", index, spec);
    injects[index] = entry;
  endfunction

  initial begin
    string spec;
    string text;
    for (int i = 0; i < MaxInjects; i++) begin
      injects[i].active  = 1'b0;
      injects[i].fired   = 1'b0;
      injects[i].holding = 1'b0;
      if ($value$plusargs($sformatf("INJ%0d=%%s", i), spec)) parse(i, spec);
    end
    if ($value$plusargs("INJ_WINDOW=%s", spec)) begin
      text = spec;
      window_start = tb_pkg::next_field(text).atohex();
      window_end = tb_pkg::next_field(text).atohex();
      window_enable = 1'b1;
    end
    if ($value$plusargs("INJ_DMA=%s", spec)) begin
      text = spec;
      dma_addr = tb_pkg::next_field(text).atohex();
      dma_size = 3'(tb_pkg::next_field(text).atoi());
      dma_strb = 8'(tb_pkg::next_field(text).atohex());
      dma_data = tb_pkg::hex64("inject", tb_pkg::next_field(text));
      dma_resp_expected = 2'(tb_pkg::next_field(text).atoi());
      dma_delay = tb_pkg::next_field(text).atoi();
      dma_enable = 1'b1;
    end
    void'($value$plusargs("INJ_AT=%d", inject_at));
    void'($value$plusargs("INJ_STORE_CHECKS=%d", store_checks_expected));
    ext_check = $test$plusargs("INJ_EXT_CHECK");
    void'($value$plusargs("INJ_EXT_READS=%d", ext_reads_expected));
    if ($value$plusargs("INJ_EXT_NEVER=%h", ext_never)) ext_never_enable = 1'b1;
    if ($value$plusargs("MARK_PC=%h", mark_pc)) mark_enable = 1'b1;
    void'($value$plusargs("MARK_BASE=%d", mark_base));
    void'($value$plusargs("MARK_LIMIT=%d", mark_limit));
    if ($value$plusargs("SPAN=%s", spec)) begin
      text = spec;
      span_start = tb_pkg::next_field(text).atohex();
      span_end = tb_pkg::next_field(text).atohex();
      span_enable = 1'b1;
    end
    void'($value$plusargs("SPAN_BASE=%d", span_base));
    void'($value$plusargs("CYCLE_LOG=%s", cycle_log));
    cycle_same = $test$plusargs("CYCLE_SAME");
    if ($value$plusargs("CYCLE_BASE=%s", cycle_base)) read_cycle_base();
  end

  // ARMING
  // The testbench clears the model's fault list right before it raises
  // fetch_enable_i, so the model is told here, on that edge.
  function automatic int class_of(int target);
    if (target >= int'(MacBase)) return int'(OpcMac);
    if (target >= int'(FmaBase)) return int'(OpcFma);
    case (target % 4)
      0: return int'(OpcAlu);
      1: return int'(OpcShf);
      default: return int'(OpcMac);
    endcase
  endfunction

  function automatic void tell_stuck(int i, bit enable);
    int slot = slot_of(injects[i].target);
    if (is_fma_flags(injects[i].target))
      tb_pkg::nd_model_stuck_fma_flags(slot, enable ? int'(injects[i].mask[FlagW-1:0]) : 0,
                                       int'(injects[i].value[FlagW-1:0]));
    else if (injects[i].target >= int'(FmaBase))
      tb_pkg::nd_model_corrupt_operator(slot, class_of(injects[i].target), int'(enable));
    else tb_pkg::nd_model_corrupt_unit(slot, injects[i].target % 4, int'(enable));
  endfunction

  // GENERATORS
  // Generator 2l+g is told as held bits or as one flip of the access of the
  // bundle at PC in its next execution.
  function automatic void tell_generator(int i);
    int generator = injects[i].target - int'(AguBase);
    if (injects[i].stuck)
      tb_pkg::nd_model_gen_stuck_bits(generator, '1, longint'(injects[i].value));
    else if (injects[i].hold)
      tb_pkg::nd_model_gen_stuck_bits(generator, longint'(injects[i].mask),
                                      longint'(injects[i].value));
    else tb_pkg::nd_model_gen_flip(injects[i].pc, generator, longint'(injects[i].mask));
  endfunction

  always @(posedge tb_top.fetch_enable_i) begin
    for (int i = 0; i < MaxInjects; i++) begin
      if (!injects[i].active) continue;
      injects[i].fired = 1'b0;
      injects[i].commits_seen = 0;
      injects[i].skipped = 0;
      if (!injects[i].tell_model) continue;
      if (is_agu(injects[i].target)) begin
        if (injects[i].stuck || injects[i].hold || injects[i].occurrence <= 1) tell_generator(i);
      end else if (injects[i].stuck) begin
        if (injects[i].target < int'(AguBase))
          tb_pkg::nd_model_stuck_value(injects[i].target / 4, injects[i].target % 4,
                                       longint'(injects[i].value));
        if (!window_enable) tell_stuck(i, 1'b1);
      end else if (injects[i].hold) begin
        tb_pkg::nd_model_stuck_bits(injects[i].target / 4, injects[i].target % 4,
                                    longint'(injects[i].mask), longint'(injects[i].value));
        tb_pkg::nd_model_corrupt_unit(injects[i].target / 4, injects[i].target % 4, 1);
      end else if (injects[i].occurrence <= 1) begin
        tb_pkg::nd_model_corrupt(injects[i].pc, slot_of(injects[i].target));
      end
    end
    armed = 1'b1;
    window_open = 1'b0;
    window_seen = 1'b0;
  end

  // LATER OCCURRENCES
  // A flip meant for the Nth execution of a bundle is told to the model
  // once the model has stepped the N-1 executions before it. A commit seen
  // on the trace at a falling edge is stepped at the next rising edge, so
  // the model is told one falling edge later.
  bit [MaxInjects-1:0] occurrence_due = '0;

  always @(negedge clk_i) begin
    for (int i = 0; i < MaxInjects; i++) begin
      if (occurrence_due[i] && is_agu(injects[i].target)) tell_generator(i);
      else if (occurrence_due[i])
        tb_pkg::nd_model_corrupt(injects[i].pc, slot_of(injects[i].target));
      occurrence_due[i] = 1'b0;
    end
    if (armed && tb_top.u_dut.u_core.trace.valid) begin
      for (int i = 0; i < MaxInjects; i++) begin
        if (!injects[i].active || injects[i].stuck || injects[i].hold || !injects[i].tell_model ||
            injects[i].occurrence <= 1 || tb_top.u_dut.u_core.trace.pc != injects[i].pc)
          continue;
        injects[i].commits_seen++;
        if (injects[i].commits_seen == injects[i].occurrence - 1) occurrence_due[i] = 1'b1;
      end
    end
  end

  // WINDOW
  // The model is told in the trace cycle of START or END, before the monitor
  // steps that bundle, so both must hold no arithmetic syllable (the CSRW
  // FAULTVEC bundles of randprog.py hold none).
  function automatic void tell_window(bit enable);
    for (int i = 0; i < MaxInjects; i++) begin
      if (!injects[i].active || !injects[i].stuck || !injects[i].tell_model) continue;
      if (is_agu(injects[i].target)) continue;
      tell_stuck(i, enable);
    end
  endfunction

  always @(negedge clk_i) begin
    if (armed && window_enable && tb_top.u_dut.u_core.trace.valid) begin
      if (!window_open && !window_seen && tb_top.u_dut.u_core.trace.pc == window_start) begin
        window_open = 1'b1;
        window_seen = 1'b1;
        tell_window(1'b1);
      end else if (window_open && tb_top.u_dut.u_core.trace.pc == window_end) begin
        window_open = 1'b0;
        tell_window(1'b0);
      end
    end
  end

  // FORCING
  // One block per net. The forced value sits in a static variable because a
  // force cannot reference the automatic loop index.
  //
  // A hold is released at every falling edge and forced again 1 ps later
  // from the net's own value, which the release has let settle. Nothing
  // samples the net between the edges, so each rising edge sees the value of
  // its cycle with the held bits.
  `define TB_INJECT_NET(ID, NET, WIDTH, MATCH, LIVE) \
    logic [WIDTH-1:0] forced_value; \
    int unsigned held; \
    always @(negedge clk_i) begin \
      for (int i = 0; i < MaxInjects; i++) begin \
        if (!armed || !injects[i].active || injects[i].target != (ID)) continue; \
        if (injects[i].hold) begin \
          if (injects[i].holding) begin \
            release NET; \
            #1ps; \
            forced_value = (NET & ~(WIDTH)'(injects[i].mask)) | \
                           ((WIDTH)'(injects[i].value) & (WIDTH)'(injects[i].mask)); \
            force NET = forced_value; \
          end else if (inject_at < 0 || int'(tb_top.u_monitor.cycle) >= inject_at) begin \
            forced_value = (NET & ~(WIDTH)'(injects[i].mask)) | \
                           ((WIDTH)'(injects[i].value) & (WIDTH)'(injects[i].mask)); \
            force NET = forced_value; \
            injects[i].holding = 1'b1; \
            injects[i].fired = 1'b1; \
            injects[i].cycle = tb_top.u_watchdog.cycles; \
          end \
        end else if (injects[i].stuck) begin \
          if (injects[i].holding && window_enable && !window_open) begin \
            release NET; \
            injects[i].holding = 1'b0; \
          end else if (!injects[i].holding && (!window_enable || window_open)) begin \
            forced_value = (WIDTH)'(injects[i].value); \
            force NET = forced_value; \
            injects[i].holding = 1'b1; \
            injects[i].fired = 1'b1; \
            injects[i].cycle = tb_top.u_watchdog.cycles; \
          end \
        end else if (injects[i].holding && held < injects[i].length) begin \
          held++; \
        end else if (injects[i].holding) begin \
          release NET; \
          injects[i].holding = 1'b0; \
        end else if (!injects[i].fired && inject_at >= 0) begin \
          if (int'(tb_top.u_monitor.cycle) >= inject_at) begin \
            held = 1; \
            forced_value = NET ^ (WIDTH)'(injects[i].mask); \
            force NET = forced_value; \
            injects[i].holding = 1'b1; \
            injects[i].fired = 1'b1; \
            injects[i].cycle = tb_top.u_watchdog.cycles; \
          end \
        end else if (!injects[i].fired && (LIVE) && \
                     ((NET ^ (WIDTH)'(injects[i].value)) & (WIDTH)'(MATCH)) == '0 && \
                     injects[i].skipped < injects[i].skip) begin \
          injects[i].skipped++; \
        end else if (!injects[i].fired && (LIVE) && \
                     ((NET ^ (WIDTH)'(injects[i].value)) & (WIDTH)'(MATCH)) == '0) begin \
          held = 1; \
          forced_value = NET ^ (WIDTH)'(injects[i].mask); \
          force NET = forced_value; \
          injects[i].holding = 1'b1; \
          injects[i].fired = 1'b1; \
          injects[i].cycle = tb_top.u_watchdog.cycles; \
        end \
      end \
    end

  for (genvar slot = 0; slot < NumAslots; slot++) begin : g_alu
    `TB_INJECT_NET(4 * slot, tb_top.u_dut.u_core.g_aslot[slot].u_aslot.u_alu.result, Xlen, '1,
                   tb_top.u_dut.u_core.g_aslot[slot].slot_bus.e1_valid &&
                   tb_top.u_dut.u_core.g_aslot[slot].slot_bus.e1_op.opclass == OpcAlu)
  end

  for (genvar slot = 0; slot < NumAslots; slot++) begin : g_shf
    `TB_INJECT_NET(4 * slot + 1, tb_top.u_dut.u_core.g_aslot[slot].u_aslot.u_shifter.result, Xlen,
                   '1,
                   tb_top.u_dut.u_core.g_aslot[slot].slot_bus.e1_valid &&
                   tb_top.u_dut.u_core.g_aslot[slot].slot_bus.e1_op.opclass == OpcShf)
  end

  for (genvar slot = 0; slot < NumAslots; slot++) begin : g_lane0
    `TB_INJECT_NET(4 * slot + 2,
                   tb_top.u_dut.u_core.g_aslot[slot].u_aslot.g_lane[0].u_mac_lane.result, LaneW, '1,
                   1'b1)
  end

  for (genvar slot = 0; slot < NumAslots; slot++) begin : g_lane1
    `TB_INJECT_NET(4 * slot + 3,
                   tb_top.u_dut.u_core.g_aslot[slot].u_aslot.g_lane[1].u_mac_lane.result, LaneW, '1,
                   1'b1)
  end

  for (genvar slot = 0; slot < FmaSlots; slot++) begin : g_fma
    `TB_INJECT_NET(FmaBase + slot, tb_top.u_dut.u_core.g_aslot[slot].u_aslot.g_fma.u_fma.result,
                   Xlen, '1, 1'b1)
  end

  // FMA FLAGS
  // Only the bits under MASK are forced, each on its own, so that a stuck-at
  // leaves the other flags to the FMA.
  for (genvar slot = 0; slot < FmaSlots; slot++) begin : g_fma_flags
    logic [FlagW-1:0] forced_value;
    logic [FlagW-1:0] forced_bits = '0;
    int unsigned held;

    always @(negedge clk_i) begin
      for (int i = 0; i < MaxInjects; i++) begin
        if (!armed || !injects[i].active || injects[i].target != FmaFlagsBase + slot) continue;
        if (injects[i].stuck) begin
          if (injects[i].holding && window_enable && !window_open) begin
            forced_bits = '0;
            injects[i].holding = 1'b0;
          end else if (!injects[i].holding && (!window_enable || window_open)) begin
            forced_value = FlagW'(injects[i].value);
            forced_bits = FlagW'(injects[i].mask);
            injects[i].holding = 1'b1;
            injects[i].fired = 1'b1;
            injects[i].cycle = tb_top.u_watchdog.cycles;
          end
        end else if (injects[i].holding && held < injects[i].length) begin
          held++;
        end else if (injects[i].holding) begin
          forced_bits = '0;
          injects[i].holding = 1'b0;
        end else if (!injects[i].fired &&
                     tb_top.u_dut.u_core.g_aslot[slot].u_aslot.g_fma.u_fma.result ==
                     Xlen'(injects[i].value)) begin
          held = 1;
          forced_value = tb_top.u_dut.u_core.g_aslot[slot].u_aslot.g_fma.u_fma.flags ^
              FlagW'(injects[i].mask);
          forced_bits = FlagW'(injects[i].mask);
          injects[i].holding = 1'b1;
          injects[i].fired = 1'b1;
          injects[i].cycle = tb_top.u_watchdog.cycles;
        end
      end
    end

    for (genvar bit_index = 0; bit_index < FlagW; bit_index++) begin : g_bit
      always @(forced_bits[bit_index]) begin
        if (forced_bits[bit_index])
          force tb_top.u_dut.u_core.g_aslot[slot].u_aslot.g_fma.u_fma.flags[bit_index] =
              forced_value[bit_index];
        else release tb_top.u_dut.u_core.g_aslot[slot].u_aslot.g_fma.u_fma.flags[bit_index];
      end
    end
  end

  // MAC RESULT
  // Both nets of a slot are forced together. In any cycle at most one of
  // them carries a result that the slot uses, because issue leaves a bubble
  // behind a two-pass syllable, and a flip that waits for VALUE compares it
  // with that one.
  `define TB_INJECT_MAC(ID, ASLOT) \
    logic [AccW-1:0] forced_short; \
    logic [AccW-1:0] forced_long; \
    int unsigned held; \
    always @(negedge clk_i) begin \
      for (int i = 0; i < MaxInjects; i++) begin \
        if (!armed || !injects[i].active || injects[i].target != (ID)) continue; \
        if (injects[i].hold) begin \
          if (injects[i].holding) begin \
            release ASLOT.mac_result; \
            release ASLOT.long_result; \
            #1ps; \
          end \
          if (injects[i].holding || inject_at < 0 || \
              int'(tb_top.u_monitor.cycle) >= inject_at) begin \
            forced_short = (ASLOT.mac_result & ~AccW'(injects[i].mask)) | \
                           (AccW'(injects[i].value) & AccW'(injects[i].mask)); \
            forced_long = (ASLOT.long_result & ~AccW'(injects[i].mask)) | \
                          (AccW'(injects[i].value) & AccW'(injects[i].mask)); \
            force ASLOT.mac_result = forced_short; \
            force ASLOT.long_result = forced_long; \
            if (!injects[i].holding) begin \
              injects[i].holding = 1'b1; \
              injects[i].fired = 1'b1; \
              injects[i].cycle = tb_top.u_watchdog.cycles; \
            end \
          end \
        end else if (injects[i].stuck) begin \
          if (injects[i].holding && window_enable && !window_open) begin \
            release ASLOT.mac_result; \
            release ASLOT.long_result; \
            injects[i].holding = 1'b0; \
          end else if (!injects[i].holding && (!window_enable || window_open)) begin \
            forced_short = AccW'(injects[i].value); \
            forced_long = AccW'(injects[i].value); \
            force ASLOT.mac_result = forced_short; \
            force ASLOT.long_result = forced_long; \
            injects[i].holding = 1'b1; \
            injects[i].fired = 1'b1; \
            injects[i].cycle = tb_top.u_watchdog.cycles; \
          end \
        end else if (injects[i].holding && held < injects[i].length) begin \
          held++; \
        end else if (injects[i].holding) begin \
          release ASLOT.mac_result; \
          release ASLOT.long_result; \
          injects[i].holding = 1'b0; \
        end else if (!injects[i].fired && (inject_at >= 0 ? \
                     int'(tb_top.u_monitor.cycle) >= inject_at : \
                     (nd_aslot_pkg::mac_kind(ASLOT.kind_e3) && \
                      !nd_aslot_pkg::long_product(ASLOT.kind_e3) && \
                      ASLOT.mac_result == AccW'(injects[i].value)) || \
                     (nd_aslot_pkg::long_product(ASLOT.kind_e4) && \
                      ASLOT.long_result == AccW'(injects[i].value)))) begin \
          held = 1; \
          forced_short = ASLOT.mac_result ^ AccW'(injects[i].mask); \
          forced_long = ASLOT.long_result ^ AccW'(injects[i].mask); \
          force ASLOT.mac_result = forced_short; \
          force ASLOT.long_result = forced_long; \
          injects[i].holding = 1'b1; \
          injects[i].fired = 1'b1; \
          injects[i].cycle = tb_top.u_watchdog.cycles; \
        end \
      end \
    end

  for (genvar slot = 0; slot < NumAslots; slot++) begin : g_mac
    `TB_INJECT_MAC(MacBase + slot, tb_top.u_dut.u_core.g_aslot[slot].u_aslot)
  end

  `undef TB_INJECT_MAC

  // GENERATOR RESULTS
  // A flip inverts MASK in the whole result, so a mask above bit 31 breaks
  // the updated pointer and leaves the address alone.
  //
  // The match needs the generated access live in E1 and, when the model is
  // told, the bundle at PC there. The operand registers load only for an LD
  // or ST, so the net keeps the last access through the bundles after it,
  // and an older access to the same address can match before the bundle at
  // PC arrives. A bubble can also leave the syllable that has just left,
  // with its pointer already forwarded, and show the address of its next
  // run a cycle early.
  function automatic bit at_pc(int i);
    return !injects[i].tell_model || tb_top.u_dut.u_core.e1_bundle.pc == injects[i].pc;
  endfunction

  for (genvar lslot = 0; lslot < NumLslots; lslot++) begin : g_lslot
    localparam int unsigned Checked = (lslot + NumLslots - 1) % NumLslots;

    begin : g_agu
      `TB_INJECT_NET(
          AguBase + 2 * lslot, tb_top.u_dut.u_mem.g_lslot[lslot].u_lsu.u_agu.result, AguW, AguMatch,
          tb_top.u_dut.lsu_bus.v_e1 && tb_top.u_dut.u_mem.g_lslot[lslot].u_lsu.e1_mem && at_pc(i))
    end
    begin : g_chk
      `TB_INJECT_NET(
          AguBase + 2 * lslot + 1, tb_top.u_dut.u_mem.g_lslot[lslot].u_lsu.u_chk.result, AguW,
          AguMatch,
          tb_top.u_dut.lsu_bus.v_e1 && tb_top.u_dut.u_mem.g_lslot[Checked].u_lsu.e1_mem && at_pc(i))
    end
  end

  `undef TB_INJECT_NET

  // DMA WRITE
  always @(posedge tb_top.fetch_enable_i) begin
    if (dma_enable) begin
      tb_pkg::burst_data_t data;
      tb_pkg::burst_strb_t strb;
      logic [1:0] resp;
      bit ok;
      repeat (dma_delay) @(posedge clk_i);
      data[0] = dma_data;
      strb[0] = dma_strb;
      tb_top.u_dma.write_burst(dma_addr, 1, dma_size, data, strb, resp, ok);
      tb_pkg::check(ok && resp == dma_resp_expected, $sformatf(
                    "inject: DMA write of %h strobe %b answered %0d, expected %0d",
                    dma_addr,
                    dma_strb,
                    resp,
                    dma_resp_expected
                    ));
      if (resp == 2'b00)
        tb_pkg::nd_model_mem_write({dma_addr[31:3], 3'b000}, dma_data, 32'(dma_strb));
      dma_done = 1'b1;
    end
  end

  // STORE MACHINE CHECK
  // The trace shows the trap in the cycle before the monitor steps the model.
  always @(negedge clk_i) begin
    if (armed && tb_top.rst_ni && tb_top.u_dut.u_core.trace.trap &&
        tb_top.u_dut.u_core.trace.cause == CauseMcheck &&
        tb_top.u_dut.u_core.trace.mcause == McStoreEcc) begin
      store_checks++;
      if (store_checks_expected >= 0)
        tb_pkg::nd_model_mcheck_at(tb_pkg::nd_model_next_pc(), int'(McStoreEcc));
    end
  end

  // EXTERNAL ACCESSES
  function automatic bit is_external(logic [AddrW-1:0] addr);
    return !(addr < ItcmBase + ItcmBytes) && !(addr >= DtcmBase && addr < DtcmBase + DtcmBytes);
  endfunction

  always @(posedge clk_i) begin
    if (armed && tb_top.rst_ni) begin
      if (tb_top.m_axi_awvalid && tb_top.m_axi_awready) aw_count++;
      if (tb_top.m_axi_arvalid && tb_top.m_axi_arready) ar_count++;
      if (ext_never_enable &&
          ((tb_top.m_axi_awvalid && tb_top.m_axi_awaddr[31:3] == ext_never[31:3]) ||
           (tb_top.m_axi_arvalid && tb_top.m_axi_araddr[31:3] == ext_never[31:3])))
        ext_never_seen++;
      if (tb_top.u_dut.u_core.trace.valid) begin
        for (int port = 0; port < NumLslots; port++) begin
          trace_store_t store;
          store = tb_top.u_dut.u_core.trace.store[port];
          if (store.valid && is_external(store.addr)) ext_stores_committed++;
        end
      end
    end
  end

  // VOTE EVENTS
  always @(posedge clk_i) begin
    if (!tb_top.rst_ni) fault_events = 0;
    else if (armed && tb_top.fault_event_o) fault_events++;
    if (armed && mark_enable && mark_cycle < 0 && tb_top.u_dut.u_core.trace.valid &&
        tb_top.u_dut.u_core.trace.pc == mark_pc)
      mark_cycle = int'(tb_top.u_monitor.cycle);
  end

  always @(posedge clk_i) begin
    if (armed && span_enable && tb_top.u_dut.u_core.trace.valid) begin
      if (span_start_cycle < 0 && tb_top.u_dut.u_core.trace.pc == span_start)
        span_start_cycle = int'(tb_top.u_monitor.cycle);
      if (span_end_cycle < 0 && tb_top.u_dut.u_core.trace.pc == span_end)
        span_end_cycle = int'(tb_top.u_monitor.cycle);
    end
  end

  // RECOVERY COST PER VOTE
  function automatic void close_vote(int delay);
    int cost = delay - vote_before;
    vote_costs.push_back(cost);
    $display("cost: vote %0d at pc %h, %0d extra cycles", vote_costs.size(), vote_pc, cost);
    tb_pkg::check(cost <= mark_limit, $sformatf(
                  "cost: vote %0d at pc %h took %0d extra cycles, limit %0d",
                  vote_costs.size(),
                  vote_pc,
                  cost,
                  mark_limit
                  ));
    vote_commits = -1;
  endfunction

  function automatic void cost_commit(logic [PcW-1:0] pc);
    int cycle;
    int delay;
    if (first_commit < 0) first_commit = int'(cost_cycle);
    cycle = int'(cost_cycle) - first_commit;
    if (cycle_log_fd != 0) $fdisplay(cycle_log_fd, "%h %0d", pc, cycle);
    if (base_pc.size() != 0 && !order_broken) begin
      if (commit_index >= base_pc.size() || base_pc[commit_index] != pc) begin
        order_broken = 1'b1;
        tb_pkg::check(1'b0, $sformatf(
                      "cost: commit %0d at pc %h, the fault-free run has %s",
                      commit_index,
                      pc,
                      commit_index >= base_pc.size() ? "fewer commits" : $sformatf(
                          "pc %h", base_pc[commit_index]
                      )
                      ));
      end else begin
        delay = cycle - base_cycle[commit_index];
        if (cycle_same && delay != 0 && last_delay == 0)
          tb_pkg::check(1'b0, $sformatf(
                        "cost: commit %0d at pc %h comes %0d cycles after the fault-free run",
                        commit_index,
                        pc,
                        delay
                        ));
        last_delay = delay;
        if (vote_commits >= 0) begin
          vote_commits++;
          if (vote_commits == 1) vote_pc = pc;
          if (vote_commits == 2) close_vote(delay);
        end
      end
    end
    commit_index++;
  endfunction

  // A second pulse before the voted bundle commits belongs to another pair
  // of the same bundle.
  always @(posedge clk_i) begin
    if (armed && tb_top.rst_ni && (cycle_log != "" || base_pc.size() != 0)) begin
      cost_cycle++;
      if (tb_top.fault_event_o && base_pc.size() != 0) begin
        if (vote_commits > 0) close_vote(last_delay);
        if (vote_commits < 0) begin
          vote_before  = last_delay;
          vote_commits = 0;
        end
      end
      if (tb_top.u_dut.u_core.trace.valid) cost_commit(tb_top.u_dut.u_core.trace.pc);
    end
  end

  always @(posedge tb_top.fetch_enable_i) begin
    if (cycle_log != "" && cycle_log_fd == 0) begin
      cycle_log_fd = $fopen(cycle_log, "w");
      if (cycle_log_fd == 0) $fatal(1, "cost: cannot write %s", cycle_log);
    end
  end

  // END OF TEST
  // Runs when finish_test raises traffic_stop, ahead of the closing line.
  always @(posedge tb_top.traffic_stop) begin
    for (int i = 0; i < MaxInjects; i++) begin
      if (!injects[i].active) continue;
      tb_pkg::check(injects[i].fired, $sformatf("inject: +INJ%0d never fired", i));
      if (injects[i].fired) $display("inject: +INJ%0d fired in cycle %0d", i, injects[i].cycle);
    end
    if (inject_at >= 0) begin
      $display("inject: started %0d cycles after fetch enable, machine_check_o %0b, %0d cycles",
               inject_at, tb_top.machine_check_o, tb_top.u_watchdog.cycles);
    end
    if (window_enable)
      tb_pkg::check(window_seen && !window_open,
                    "inject: the stuck-at window did not open and close");
    if (dma_enable) tb_pkg::check(dma_done, "inject: the DMA write never finished");
    if (store_checks_expected >= 0)
      tb_pkg::check(
          store_checks == store_checks_expected, $sformatf(
          "inject: %0d store machine checks, expected %0d", store_checks, store_checks_expected));
    if (ext_check)
      tb_pkg::check(aw_count == ext_stores_committed, $sformatf(
                    "inject: %0d writes on m_axi, %0d external stores committed",
                    aw_count,
                    ext_stores_committed
                    ));
    $display("vote: %0d fault_event_o pulses in the run", fault_events);
    if (!tb_top.u_monitor.model_off)
      tb_pkg::check(fault_events == tb_pkg::nd_model_vote_records(), $sformatf(
                    "vote: %0d fault_event_o pulses, the model wrote %0d fault-log records",
                    fault_events,
                    tb_pkg::nd_model_vote_records()
                    ));
    tb_pkg::check(tb_pkg::nd_model_vote_warnings() == 0, $sformatf(
                  "vote: %0d votes or bucket reads, the first in cycle %0d, lie within a few %s",
                  tb_pkg::nd_model_vote_warnings(),
                  tb_pkg::nd_model_vote_warning_cycle(),
                  "cycles of a leak tick, so the model cannot predict the bucket"
                  ));
    if (mark_enable) begin
      tb_pkg::check(mark_cycle >= 0, $sformatf("mark: the bundle at %h never committed", mark_pc));
      $display("mark: bundle %h committed in cycle %0d", mark_pc, mark_cycle);
      if (mark_base >= 0) begin
        $display("mark: %0d cycles later than the fault-free run", mark_cycle - mark_base);
        tb_pkg::check(mark_cycle >= 0 && mark_cycle - mark_base <= mark_limit, $sformatf(
                      "mark: %0d cycles of delay, limit %0d", mark_cycle - mark_base, mark_limit));
      end
    end
    if (span_enable) begin
      tb_pkg::check(
          span_start_cycle >= 0 && span_end_cycle > span_start_cycle, $sformatf(
          "span: the bundles at %h and %h did not commit in that order", span_start, span_end));
      $display("span: %0d cycles from %h to %h", span_end_cycle - span_start_cycle, span_start,
               span_end);
      if (span_base >= 0)
        tb_pkg::check(span_end_cycle - span_start_cycle == span_base, $sformatf(
                      "span: %0d cycles, the fault-free run takes %0d",
                      span_end_cycle - span_start_cycle,
                      span_base
                      ));
    end
    if (ext_never_enable)
      tb_pkg::check(
          ext_never_seen == 0, $sformatf(
          "inject: the faulty address %h went out on m_axi in %0d cycles", ext_never, ext_never_seen
          ));
    if (ext_reads_expected >= 0)
      tb_pkg::check(ar_count == ext_reads_expected, $sformatf(
                    "inject: %0d reads on m_axi, expected %0d", ar_count, ext_reads_expected));
    if (cycle_log_fd != 0) $fclose(cycle_log_fd);
    if (base_pc.size() != 0) report_cost();
  end

  function automatic void report_cost();
    int total = 0;
    tb_pkg::check(vote_commits != 0, "cost: a voted bundle that never committed");
    if (vote_commits > 0) close_vote(last_delay);
    foreach (vote_costs[i]) total += vote_costs[i];
    $display("cost: %0d commits, %0d votes, %0d extra cycles at the last commit, %0d %s",
             commit_index, vote_costs.size(), last_delay, total, "in the votes");
    tb_pkg::check(commit_index == base_pc.size(), $sformatf(
                  "cost: %0d commits, the fault-free run has %0d", commit_index, base_pc.size()));
    if (cycle_same) begin
      tb_pkg::check(fault_events == 0 && last_delay == 0, $sformatf(
                    "cost: %0d votes and %0d extra cycles, expected the fault-free run",
                    fault_events,
                    last_delay
                    ));
    end else begin
      tb_pkg::check(vote_costs.size() != 0, "cost: no vote to measure");
    end
  endfunction

endmodule

bind tb_top tb_fault_inject u_inject (.clk_i(clk_i));
