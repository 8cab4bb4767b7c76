// Runs an APB debug script beside the program and checks every read against the reference model.
module tb_debug
  import nd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic core_halted_i
);

  localparam int unsigned DefaultWait = 4000;  // cycles of halted and running
  localparam int unsigned DefaultPolls = 100;
  localparam int unsigned DefaultSteps = 100_000;
  localparam int unsigned NumCsrs = 256;

  // APB MAP
  localparam logic [11:0] AddrDctrl = 12'h000;
  localparam logic [11:0] AddrDstatus = 12'h004;
  localparam logic [11:0] AddrDpc = 12'h008;
  localparam logic [11:0] AddrBp0 = 12'h040;
  localparam logic [11:0] AddrWp0 = 12'h060;
  localparam logic [11:0] AddrWpEnd = 12'h080;  // first address past the watchpoints
  localparam logic [11:0] AddrReg0 = 12'h400;
  localparam logic [11:0] AddrAcc0 = 12'h500;
  localparam logic [11:0] AddrPtr0 = 12'h580;
  localparam logic [11:0] AddrCsr0 = 12'h800;
  localparam logic [31:0] CommandStep = 32'h4;
  localparam int ReasonInstr = 1;

  // SCRIPT
  string script_file = "";
  bit active = 1'b0;
  bit done = 1'b0;
  int unsigned commands_run = 0;
  int unsigned transfers = 0;
  int unsigned steps_taken = 0;

  // Set while the model runs and core_halted_o has not fallen since the core
  // was started, so that a halted wait does not end on the old halt.
  bit run_expected = 1'b0;

  always @(posedge clk_i) if (!core_halted_i) run_expected = 1'b0;

  function automatic void expect_run();
    if (tb_pkg::nd_model_halted() == 0) run_expected = 1'b1;
  endfunction

  string command[$];
  string arg0[$];
  string arg1[$];
  string arg2[$];
  string arg3[$];
  int unsigned line_number[$];

  // Words of a line, the comment cut off. Characters are compared as codes
  // (35 #, 32 space, 9 tab, 10 and 13 line ends).
  function automatic void split_line(string text, ref string words[$]);
    int start = -1;
    int length = text.len();
    words.delete();
    for (int i = 0; i < text.len(); i++) begin
      if (int'(text.getc(i)) == 35) begin
        length = i;
        break;
      end
    end
    for (int i = 0; i <= length; i++) begin
      bit blank = 1'b1;
      if (i < length) begin
        int code = int'(text.getc(i));
        blank = code == 32 || code == 9 || code == 10 || code == 13;
      end
      if (!blank && start < 0) start = i;
      if (blank && start >= 0) begin
        words.push_back(text.substr(start, i - 1));
        start = -1;
      end
    end
  endfunction

  task automatic read_script();
    int fd;
    string text;
    string words[$];
    int unsigned line = 0;
    fd = $fopen(script_file, "r");
    if (fd == 0) $fatal(1, "debug: cannot open script %s", script_file);
    while ($fgets(
        text, fd
    ) != 0) begin
      line++;
      split_line(text, words);
      if (words.size() == 0) continue;
      while (words.size() < 5) words.push_back("");
      command.push_back(words[0]);
      arg0.push_back(words[1]);
      arg1.push_back(words[2]);
      arg2.push_back(words[3]);
      arg3.push_back(words[4]);
      line_number.push_back(line);
    end
    $fclose(fd);
    if (command.size() == 0) $fatal(1, "debug: script %s has no command", script_file);
  endtask

  // NUMBERS
  // Decimal or 0x hex, an APB register name, I for the pass of the innermost
  // loop (from 0), or a sum of these (labels arrive as 0x numbers, so
  // @label+1 is a sum).
  function automatic logic [31:0] name_value(string text, output bit found);
    found = 1'b1;
    case (text)
      "DCTRL": return 32'h000;
      "DSTATUS": return 32'h004;
      "DPC": return 32'h008;
      "BP0": return 32'h040;
      "BP1": return 32'h044;
      "BP2": return 32'h048;
      "BP3": return 32'h04c;
      "WPADDR0": return 32'h060;
      "WPMASK0": return 32'h064;
      "WPCTRL0": return 32'h068;
      "WPADDR1": return 32'h070;
      "WPMASK1": return 32'h074;
      "WPCTRL1": return 32'h078;
      "TCMADDR": return 32'h100;
      "TCMDATA": return 32'h104;
      "FAULTVEC": return 32'h200;
      "FAULTPERM": return 32'h204;
      "FLOGSTAT": return 32'h208;
      "GROUND": return 32'h280;
      "HALT": return 32'h1;
      "RESUME": return 32'h2;
      "STEP": return 32'h4;
      "SOFTRESET": return 32'h8;
      default: begin
        found = 1'b0;
        return '0;
      end
    endcase
  endfunction

  // passes made by each open loop, the innermost last
  int unsigned loop_pass[$];

  function automatic logic [31:0] term(string text, int unsigned line);
    logic [31:0] value = '0;
    bit found;
    value = name_value(text, found);
    if (found) return value;
    if (text == "I") begin
      if (loop_pass.size() == 0) $fatal(1, "debug: line %0d: I outside a loop", line);
      return loop_pass[$];
    end
    if (text.len() > 2 && text.substr(0, 1) == "0x") begin
      for (int i = 2; i < text.len(); i++) begin
        int c = int'(text.getc(i));
        if (c >= "0" && c <= "9") value = {value[27:0], 4'(c - "0")};
        else if (c >= "a" && c <= "f") value = {value[27:0], 4'(c - "a" + 10)};
        else if (c >= "A" && c <= "F") value = {value[27:0], 4'(c - "A" + 10)};
        else if (c != "_") $fatal(1, "debug: line %0d: %s is not a number", line, text);
      end
      return value;
    end
    for (int i = 0; i < text.len(); i++) begin
      int c = int'(text.getc(i));
      if (c < "0" || c > "9") $fatal(1, "debug: line %0d: %s is not a number", line, text);
      value = value * 10 + 32'(c - "0");
    end
    return value;
  endfunction

  function automatic logic [31:0] number(string text, int unsigned line);
    logic [31:0] sum = '0;
    int start = 0;
    if (text == "") $fatal(1, "debug: line %0d: a number is missing", line);
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text.getc(i) == "+") begin
        sum += term(text.substr(start, i - 1), line);
        start = i + 1;
      end
    end
    return sum;
  endfunction

  function automatic logic [31:0] number_or(string text, logic [31:0] fallback, int unsigned line);
    return text == "" ? fallback : number(text, line);
  endfunction

  // TRANSFERS
  task automatic apb_write(logic [11:0] addr, logic [31:0] data, output logic error,
                           output bit timed_out);
    tb_top.u_apb.write(addr, data, error, timed_out);
    transfers++;
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output logic error,
                          output bit timed_out);
    tb_top.u_apb.read(addr, data, error, timed_out);
    transfers++;
  endtask

  // A resume or step lets the program go on past a HALT it had reached.
  function automatic void mirror_write(logic [11:0] addr, logic [31:0] data, int code);
    if (code == 0 && addr[11:2] == AddrDctrl[11:2] && (data[1] || data[2])) begin
      tb_top.u_monitor.halted = 1'b0;
      expect_run();
    end
  endfunction

  task automatic write_checked(logic [11:0] addr, logic [31:0] data, bit want_error,
                               int unsigned line);
    logic error;
    bit   timed_out;
    int   code;
    apb_write(addr, data, error, timed_out);
    // The model ignores this while it is halted.
    if (addr >= AddrBp0 && addr < AddrWpEnd) tb_pkg::nd_model_dbg_running_write();
    code = tb_pkg::nd_model_dbg_write(32'(addr), data);
    mirror_write(addr, data, code);
    tb_pkg::check(!timed_out && error === want_error, $sformatf(
                  "debug: line %0d: write %h to %h gave pslverr %b timeout %0b",
                  line,
                  data,
                  addr,
                  error,
                  timed_out
                  ));
    tb_pkg::check(code == int'(want_error), $sformatf(
                  "debug: line %0d: write %h to %h, the model %s pslverr",
                  line,
                  data,
                  addr,
                  code == 1 ? "expects" : "does not expect"
                  ));
  endtask

  // A read compared with the model, whose state is that of the trace so far.
  task automatic read_model(logic [11:0] addr, int unsigned line);
    logic [31:0] data;
    logic error;
    bit timed_out;
    int unsigned value;
    int unsigned mask;
    int code;
    apb_read(addr, data, error, timed_out);
    code = tb_pkg::nd_model_dbg_read(32'(addr), value, mask);
    if (timed_out) begin
      tb_pkg::check(1'b0, $sformatf("debug: line %0d: read of %h timed out", line, addr));
    end else if (code == 2) begin
      tb_pkg::check(
          1'b0, $sformatf(
          "debug: line %0d: the model cannot predict a read of %h while the core runs", line, addr
          ));
    end else if (code == 1) begin
      tb_pkg::check(error === 1'b1, $sformatf(
                    "debug: line %0d: read of %h gave %h without pslverr, the model expects pslverr",
                    line,
                    addr,
                    data
                    ));
    end else begin
      tb_pkg::check(error === 1'b0 && (data & mask) === (value & mask), $sformatf(
                    "debug: line %0d: read of %h gave %h pslverr %b, the model expects %h (mask %h)",
                    line,
                    addr,
                    data,
                    error,
                    value & mask,
                    mask
                    ));
    end
  endtask

  // Every register, accumulator, pointer and CSR address, the undefined
  // CSRs included, and the run state.
  task automatic check_state(int unsigned line);
    read_model(AddrDstatus, line);
    read_model(AddrDpc, line);
    for (int i = 0; i < NumRegs; i++) read_model(AddrReg0 + 12'(4 * i), line);
    for (int i = 0; i < 2 * NumAcc; i++) read_model(AddrAcc0 + 12'(4 * i), line);
    for (int i = 0; i < 32; i++) read_model(AddrPtr0 + 12'(4 * i), line);
    for (int i = 0; i < NumCsrs; i++) read_model(AddrCsr0 + 12'(4 * i), line);
  endtask

  // WAITS
  task automatic wait_halted(int unsigned limit, int unsigned line);
    int unsigned waited = 0;
    while (run_expected && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    tb_pkg::check(!run_expected, $sformatf(
                  "debug: line %0d: core_halted_o did not fall after the core was started", line));
    while (!core_halted_i && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    tb_pkg::check(core_halted_i, $sformatf(
                  "debug: line %0d: core not halted after %0d cycles", line, limit));

    // The monitor steps the model at the same edge, and the halt's trace
    // line may come one cycle after core_halted_o rises.
    @(negedge clk_i);
    if (tb_pkg::nd_model_halted() == 0) begin
      @(posedge clk_i);
      @(negedge clk_i);
    end
    tb_pkg::check(tb_pkg::nd_model_halted() != 0, $sformatf(
                  "debug: line %0d: core halted, but the model runs before pc %h",
                  line,
                  tb_pkg::nd_model_next_pc()
                  ));
  endtask

  task automatic wait_running(int unsigned limit, int unsigned line);
    int unsigned waited = 0;
    while (core_halted_i && waited < limit) begin
      @(posedge clk_i);
      waited++;
    end
    tb_pkg::check(!core_halted_i, $sformatf(
                  "debug: line %0d: core still halted after %0d cycles", line, limit));
  endtask

  task automatic wait_pc(logic [31:0] pc);
    do @(tb_top.u_monitor.committed); while (tb_top.u_monitor.last_pc != pc);
  endtask

  task automatic poll(logic [11:0] addr, logic [31:0] value, logic [31:0] mask, int unsigned limit,
                      int unsigned line);
    logic [31:0] data;
    logic error;
    bit timed_out;
    int unsigned reads = 0;
    do begin
      apb_read(addr, data, error, timed_out);
      reads++;
    end while (!(error === 1'b0 && !timed_out && (data & mask) == value) && reads < limit);
    tb_pkg::check(error === 1'b0 && !timed_out && (data & mask) == value, $sformatf(
                  "debug: line %0d: %h read %h pslverr %b after %0d reads, waited for %h",
                  line,
                  addr,
                  data & mask,
                  error,
                  reads,
                  value
                  ));
  endtask

  // Steps until the HALT bundle. Each step must give exactly one commit or
  // trap entry and halt with reason step, or with reason HALT at the end.
  task automatic step_until_halt(int unsigned limit, int unsigned line);
    int unsigned count = 0;
    while (count < limit) begin
      int unsigned events = tb_top.u_monitor.commits + tb_top.u_monitor.traps;
      int reason;
      write_checked(AddrDctrl, CommandStep, 1'b0, line);
      wait_halted(DefaultWait, line);
      count++;
      steps_taken++;
      tb_pkg::check(tb_top.u_monitor.commits + tb_top.u_monitor.traps == events + 1, $sformatf(
                    "debug: line %0d: step %0d gave %0d events",
                    line,
                    count,
                    tb_top.u_monitor.commits + tb_top.u_monitor.traps - events
                    ));
      read_model(AddrDstatus, line);
      reason = tb_pkg::nd_model_dbg_reason();
      if (reason == ReasonInstr) break;
      if (tb_pkg::checks_failed != 0) break;
    end
    tb_pkg::check(tb_pkg::nd_model_dbg_reason() == ReasonInstr, $sformatf(
                  "debug: line %0d: no HALT after %0d steps", line, count));
  endtask

  // Waits at falling edges until the condition holds, so that the next
  // command starts in the middle of a cycle in which it holds.
  task automatic wait_in_soft_reset(int unsigned limit, int unsigned line);
    int unsigned waited = 0;
    do begin
      @(negedge clk_i);
      waited++;
    end while (tb_top.u_dut.soft_rst_n !== 1'b0 && waited < limit);
    tb_pkg::check(tb_top.u_dut.soft_rst_n === 1'b0, $sformatf(
                  "debug: line %0d: no soft-reset cycle within %0d cycles", line, limit));
  endtask

  task automatic wait_in_vote(int unsigned limit, int unsigned line);
    int unsigned waited = 0;
    do begin
      @(negedge clk_i);
      waited++;
    end while (tb_top.u_dut.u_core.u_commit.u_vote.u_seq.u_state.q_o == '0 && waited < limit);
    tb_pkg::check(tb_top.u_dut.u_core.u_commit.u_vote.u_seq.u_state.q_o != '0, $sformatf(
                  "debug: line %0d: no vote within %0d cycles", line, limit));
  endtask

  // INTERRUPT LINES
  task automatic drive_irq(int unsigned source, int unsigned level, int unsigned line);
    logic [63:0] lines;
    if (source >= 64) $fatal(1, "debug: line %0d: no interrupt line %0d", line, source);
    @(negedge clk_i);
    lines = tb_top.irq_i;
    lines[source] = level != 0;
    tb_top.u_irq.drive(lines);
  endtask

  // GROUND LANDING
  // After ground_check, a GROUND write taken while the core runs must land
  // on the first bundle that commits at C outside a vote, counting from the
  // cycle after its setup cycle, or in the halt when the core halts first.
  // Only k of an arithmetic vote commits inside it, in the cycle of its last
  // fault_event_o pulse, and the trace shows that commit one cycle later.
  // After a generator vote k does not commit, so the replayed k, or the
  // first bundle of a trap handler, carries the command.
  // Each write is counted by the phase of the vote it meets, and
  // ground_check gives the least count of the first four phases that the
  // script must reach.
  localparam int NumGroundPhases = 5;
  localparam int PhaseOlder = 0;  // lands before the next vote
  localparam int PhaseAtC = 1;  // waits while k is voted
  localparam int PhaseThird = 2;  // written while the sequencer votes
  localparam int PhaseReplay = 3;  // written within six commits after k
  localparam int PhaseHalt = 4;  // the core halts before a bundle carries it
  localparam int unsigned ReplayBundles = 6;  // D to C
  localparam logic [11:0] AddrGround = 12'h280;

  bit ground_checks = 1'b0;
  int unsigned ground_min[NumGroundPhases] = '{default: 0};
  int unsigned ground_seen[NumGroundPhases] = '{default: 0};
  int unsigned ground_cycle = 0;
  bit ground_pending = 1'b0;
  int unsigned ground_from = 0;  // first cycle at C that may carry the command
  int ground_phase = PhaseOlder;
  bit ground_crossed = 1'b0;  // a vote ended while it waited
  bit ground_vote_seen = 1'b0;
  bit fault_event_q = 1'b0;
  bit ground_voted_once = 1'b0;
  int unsigned commits_since_vote = 0;

  // HALT LANDING
  // After halt_check, a DCTRL.HALT write taken while the core runs must halt
  // the core before the first bundle or trap entry at C from the cycle after
  // its setup cycle. Only a voted bundle k that reached C before that cycle,
  // or a bundle whose external access had started, may go first. After k the
  // halt must come at the next boundary. After a generator vote k does not
  // commit, and the halt comes at the boundary before the replayed k. k
  // reached C in the cycle before the vote sequencer left idle, and an access
  // starts two cycles before ARVALID or AWVALID rises.
  localparam int unsigned BusStartCycles = 2;

  bit halt_checks = 1'b0;
  int unsigned halt_min_vote = 0;
  int unsigned halt_min_irq = 0;
  bit halt_every_cycle = 1'b0;
  bit halt_pending = 1'b0;
  int unsigned halt_from = 0;  // first cycle at C that must not commit
  bit halt_follows = 1'b0;  // a bundle went first, and the halt must follow it
  int unsigned halt_first_commit = 0;
  bit bus_valid_q = 1'b0;
  bit bus_rise_seen = 1'b0;  // the bundle at C raised ARVALID or AWVALID
  int unsigned bus_rise = 0;
  int unsigned halt_writes = 0;
  int unsigned halts_in_vote = 0;
  int unsigned halts_over_irq = 0;
  bit halt_offsets[int unsigned];  // cycles from k at C to the setup cycle
  int unsigned vote_at_c = 0;  // cycle in which the last voted bundle reached C
  bit vote_issue_q = 1'b0;
  int unsigned vote_shortest = '1;  // k at C to its commit, or to the replayed k's

  always @(posedge clk_i) begin
    ground_cycle++;
    if ((tb_top.m_axi_arvalid || tb_top.m_axi_awvalid) && !bus_valid_q && !bus_rise_seen) begin
      bus_rise_seen = 1'b1;
      bus_rise = ground_cycle - 1;
    end
    bus_valid_q = tb_top.m_axi_arvalid || tb_top.m_axi_awvalid;
    if (halt_checks && !halt_pending && !core_halted_i && tb_top.psel && !tb_top.penable &&
        tb_top.pwrite && tb_top.paddr[11:2] == AddrDctrl[11:2] && tb_top.pwdata[0]) begin
      halt_pending = 1'b1;
      halt_from = ground_cycle;
      halt_follows = 1'b0;
      halt_writes++;
    end
    if (ground_checks && !ground_pending && !core_halted_i && tb_top.psel && !tb_top.penable &&
        tb_top.pwrite && tb_top.paddr[11:2] == AddrGround[11:2]) begin
      ground_pending = 1'b1;
      ground_from = ground_cycle;
      ground_crossed = 1'b0;
      if (tb_top.u_dut.u_core.u_commit.u_vote.u_seq.u_state.q_o != '0) ground_phase = PhaseThird;
      else if (ground_voted_once && commits_since_vote < ReplayBundles) ground_phase = PhaseReplay;
      else ground_phase = -1;
    end
  end

  always @(negedge clk_i) begin
    trace_t trace;
    bit voted;
    bit vote_commit;
    int unsigned at_c;
    bit vote_issue;
    trace = tb_top.u_dut.u_core.trace;
    at_c  = ground_cycle - 1;
    if (tb_top.fault_event_o) ground_vote_seen = 1'b1;
    voted = ground_vote_seen;
    vote_commit = trace.valid && fault_event_q;
    if (ground_checks && tb_top.rst_ni && tb_top.fault_event_o) begin
      ground_voted_once  = 1'b1;
      commits_since_vote = 0;
      if (ground_pending) ground_crossed = 1'b1;
    end
    if (ground_checks && tb_top.rst_ni && trace.valid) begin
      if (ground_pending && at_c >= ground_from && !vote_commit) begin
        tb_pkg::check(trace.ground, $sformatf(
                      "debug: GROUND written in cycle %0d, the bundle at %h committed in cycle %0d without it",
                      ground_from - 1,
                      trace.pc,
                      at_c
                      ));
        if (ground_phase < 0) ground_phase = ground_crossed ? PhaseAtC : PhaseOlder;
        ground_seen[ground_phase]++;
        ground_pending = 1'b0;
      end else begin
        tb_pkg::check(!trace.ground, $sformatf(
                      "debug: the %sbundle at %h carries a ground command in cycle %0d%s",
                      vote_commit ? "voted " : "",
                      trace.pc,
                      at_c,
                      ground_pending ? $sformatf(
                          ", written in cycle %0d", ground_from - 1
                      ) : ""
                      ));
      end
      if (!vote_commit) commits_since_vote++;
    end
    fault_event_q = tb_top.fault_event_o;
    if (ground_pending && (trace.debug || core_halted_i)) begin
      ground_seen[PhaseHalt]++;
      ground_pending = 1'b0;
    end
    vote_issue = tb_top.u_dut.u_core.u_commit.u_vote.u_seq.state_o == nd_vote_pkg::VsIssue;
    if (vote_issue && !vote_issue_q) vote_at_c = at_c;
    vote_issue_q = vote_issue;
    // A halt during a generator vote never meets a commit of k, so the vote
    // is timed by the commits of replayed bundles.
    if (trace.valid && voted && tb_top.u_dut.u_core.u_commit.u_vote.u_seq.gen_o &&
        at_c - vote_at_c < vote_shortest)
      vote_shortest = at_c - vote_at_c;
    if (halt_checks && tb_top.rst_ni) check_halt(trace, voted, at_c);
    if (trace.valid || trace.trap || trace.debug) begin
      ground_vote_seen = 1'b0;
      bus_rise_seen = 1'b0;
    end
  end

  function automatic void check_halt(trace_t trace, bit voted, int unsigned at_c);
    if (!halt_pending) return;
    if (trace.debug) begin
      if (tb_pkg::nd_model_irq_pick(longint'(tb_top.u_irq_check.presented(at_c))) >= 0)
        halts_over_irq++;
      if (halt_follows)
        tb_pkg::check(at_c == halt_first_commit + 1, $sformatf(
                      "debug: halt before %h at C in cycle %0d, %0d cycles after the bundle %s",
                      trace.pc,
                      at_c,
                      at_c - halt_first_commit,
                      "that went first"
                      ));
      if (voted && vote_at_c < halt_from) begin
        halts_in_vote++;
        halt_offsets[halt_from-1-vote_at_c] = 1'b1;
      end
      halt_pending = 1'b0;
    end else if ((trace.valid || trace.trap) && at_c >= halt_from) begin
      if (voted && vote_at_c < halt_from) begin
        int unsigned offset = halt_from - 1 - vote_at_c;
        if (at_c - vote_at_c < vote_shortest) vote_shortest = at_c - vote_at_c;
        if (offset < at_c - vote_at_c) begin
          halts_in_vote++;
          halt_offsets[offset] = 1'b1;
        end
        // A machine check of k is entered first, and the halt comes before
        // the handler's first bundle, which takes longer than one cycle.
        halt_follows = trace.valid;
        halt_first_commit = at_c;
      end else if (trace.valid && bus_rise_seen && bus_rise < halt_from + BusStartCycles) begin
        // The next bundle may wait in D on this one's load, so the halt is
        // not timed, but nothing else may commit before it.
      end else begin
        tb_pkg::check(1'b0, $sformatf(
                      "debug: DCTRL.HALT written in cycle %0d, the %s at %h in cycle %0d went ahead%s",
                      halt_from - 1,
                      trace.trap ? "trap entry" : voted ? "voted bundle" : "bundle",
                      trace.valid ? trace.pc : trace.epc,
                      at_c,
                      voted ? $sformatf(
                          ", its vote from cycle %0d", vote_at_c
                      ) : ""
                      ));
        halt_pending = 1'b0;
      end
    end
  endfunction

  function automatic void ground_summary();
    $display("debug: GROUND writes %0d before a vote, %0d %s, %0d %s, %0d %s, %0d in a halt",
             ground_seen[PhaseOlder], ground_seen[PhaseAtC], "waiting through it",
             ground_seen[PhaseThird], "in the third executions", ground_seen[PhaseReplay],
             "in the replay", ground_seen[PhaseHalt]);
    tb_pkg::check(!ground_pending, "debug: a GROUND write was never applied");
    for (int phase = 0; phase < PhaseHalt; phase++)
    tb_pkg::check(ground_seen[phase] >= ground_min[phase], $sformatf(
                  "debug: %0d GROUND writes in phase %0d, expected %0d or more",
                  ground_seen[phase],
                  phase,
                  ground_min[phase]
                  ));
  endfunction

  function automatic void halt_summary();
    string missing = "";
    tb_pkg::check(!halt_every_cycle || vote_shortest != '1,
                  "debug: no voted bundle committed, so the vote cycles are unknown");
    if (halt_every_cycle && vote_shortest != '1)
      for (int unsigned offset = 0; offset < vote_shortest; offset++)
      if (!halt_offsets.exists(offset)) missing = {missing, $sformatf(" %0d", offset)};
    $display("debug: DCTRL.HALT writes %0d while running, %0d in a vote, %0d halts %s",
             halt_writes, halts_in_vote, halts_over_irq, "over an interrupt request");
    tb_pkg::check(!halt_pending, "debug: a DCTRL.HALT write was never taken");
    tb_pkg::check(halts_in_vote >= halt_min_vote && halts_over_irq >= halt_min_irq, $sformatf(
                  "debug: %0d halt requests in a vote and %0d over an interrupt, expected %0d and %0d",
                  halts_in_vote,
                  halts_over_irq,
                  halt_min_vote,
                  halt_min_irq
                  ));
    tb_pkg::check(missing == "", $sformatf(
                  "debug: no halt request in cycles%s of a %0d-cycle vote", missing, vote_shortest
                  ));
  endfunction

  // RUN
  task automatic run_script();
    int unsigned pc = 0;
    int unsigned loop_start[$];
    int unsigned loop_left [$];
    while (pc < command.size()) begin
      string name = command[pc];
      int unsigned line = line_number[pc];
      logic [31:0] data;
      logic error;
      bit timed_out;
      commands_run++;
      case (name)
        "cycles": begin
          int unsigned low = number(arg0[pc], line);
          int unsigned high = number_or(arg1[pc], low, line);
          repeat ($urandom_range(high, low)) @(posedge clk_i);
        end
        "commits": begin
          int unsigned low = number(arg0[pc], line);
          int unsigned high = number_or(arg1[pc], low, line);
          int unsigned target = tb_top.u_monitor.commits + $urandom_range(high, low);
          wait (tb_top.u_monitor.commits >= target);
        end
        "at_pc": wait_pc(number(arg0[pc], line));
        "in_soft_reset": wait_in_soft_reset(number_or(arg0[pc], DefaultWait, line), line);
        "in_vote": wait_in_vote(number_or(arg0[pc], DefaultWait, line), line);
        "halted": wait_halted(number_or(arg0[pc], DefaultWait, line), line);
        "running": wait_running(DefaultWait, line);
        "wr": write_checked(12'(number(arg0[pc], line)), number(arg1[pc], line), 1'b0, line);
        "wr_err": write_checked(12'(number(arg0[pc], line)), number(arg1[pc], line), 1'b1, line);
        "rd": begin
          logic [11:0] addr = 12'(number(arg0[pc], line));
          logic [31:0] value = number(arg1[pc], line);
          logic [31:0] mask = number_or(arg2[pc], '1, line);
          int unsigned model_value;
          int unsigned model_mask;
          apb_read(addr, data, error, timed_out);
          // keeps the model's TCMADDR in step
          void'(tb_pkg::nd_model_dbg_read(32'(addr), model_value, model_mask));
          tb_pkg::check(!timed_out && error === 1'b0 && (data & mask) === value, $sformatf(
                        "debug: line %0d: read of %h gave %h pslverr %b, expected %h",
                        line,
                        addr,
                        data & mask,
                        error,
                        value
                        ));
        end
        "rd_err": begin
          logic [11:0] addr = 12'(number(arg0[pc], line));
          int unsigned value;
          int unsigned mask;
          int code;
          apb_read(addr, data, error, timed_out);
          code = tb_pkg::nd_model_dbg_read(32'(addr), value, mask);
          tb_pkg::check(!timed_out && error === 1'b1, $sformatf(
                        "debug: line %0d: read of %h gave %h without pslverr", line, addr, data));
          tb_pkg::check(code == 1, $sformatf(
                        "debug: line %0d: read of %h, the model does not expect pslverr", line, addr
                        ));
        end
        "rd_model": read_model(12'(number(arg0[pc], line)), line);
        "check_state": check_state(line);
        "poll":
        poll(12'(number(arg0[pc], line)), number(arg1[pc], line), number_or(arg2[pc], '1, line),
             number_or(arg3[pc], DefaultPolls, line), line);
        "step_until_halt": step_until_halt(number_or(arg0[pc], DefaultSteps, line), line);
        "fetch_enable": tb_top.drive_fetch_enable(number_or(arg0[pc], 1, line) != 0);
        "rst": tb_top.reset_and_reload(number(arg0[pc], line));
        "loop": begin
          loop_start.push_back(pc);
          loop_left.push_back(number(arg0[pc], line));
          loop_pass.push_back(0);
        end
        "endloop": begin
          if (loop_left.size() == 0) $fatal(1, "debug: line %0d: endloop without loop", line);
          if (loop_left[$] > 1) begin
            loop_left[$]--;
            loop_pass[$]++;
            pc = loop_start[$];
          end else begin
            void'(loop_left.pop_back());
            void'(loop_start.pop_back());
            void'(loop_pass.pop_back());
          end
        end
        "irq": drive_irq(number(arg0[pc], line), number(arg1[pc], line), line);
        "ground_check": begin
          ground_checks = 1'b1;
          for (int phase = 0; phase < NumGroundPhases; phase++)
          ground_min[phase] = number_or(
              phase == 0 ? arg0[pc] : phase == 1 ? arg1[pc] : phase == 2 ? arg2[pc] : arg3[pc],
              0,
              line
          );
        end
        "halt_check": begin
          halt_checks = 1'b1;
          halt_min_vote = number_or(arg0[pc], 0, line);
          halt_min_irq = number_or(arg1[pc], 0, line);
          halt_every_cycle = arg2[pc] == "every";
        end
        "end": break;
        default: $fatal(1, "debug: line %0d: unknown command %s", line, name);
      endcase
      pc++;
    end

    // A program left in a debug halt would never reach its end.
    tb_pkg::check(!tb_pkg::nd_model_halted() || tb_pkg::nd_model_dbg_reason() == ReasonInstr,
                  $sformatf(
                  "debug: the script ends with the core halted (reason %0d) before %h",
                  tb_pkg::nd_model_dbg_reason(),
                  tb_pkg::nd_model_next_pc()
                  ));
    $display("debug: %0d TCM accesses waited on a buffered store, %0d %s", tcm_store_waits,
             halts_over_stores, "halt requests found stores in the buffer");
    if (store_checks)
      tb_pkg::check(
          tcm_store_waits >= min_tcm_store_waits && halts_over_stores >= min_halts_over_stores,
          $sformatf(
          "debug: %0d TCM waits on a buffered store and %0d halts over stores, %s",
          tcm_store_waits,
          halts_over_stores,
          $sformatf(
              "expected %0d and %0d", min_tcm_store_waits, min_halts_over_stores
          )
          ));
    $display("debug: %0d commands, %0d transfers, %0d steps, %0d debug halts", commands_run,
             transfers, steps_taken, tb_top.u_monitor.debug_halts);
    if (ground_checks) ground_summary();
    if (halt_checks) halt_summary();
  endtask

  // BUFFERED STORES
  // A debug TCM access meets a buffered store when u_mem.dbg_wait_sb rises,
  // and a halt request when the store buffer is not empty in the setup
  // cycle of its DCTRL write. +DBG_STORES=T,H asks for at least T and H.
  int unsigned tcm_store_waits = 0;
  int unsigned halts_over_stores = 0;
  bit store_checks = 1'b0;
  int unsigned min_tcm_store_waits = 0;
  int unsigned min_halts_over_stores = 0;
  logic tcm_wait_q = 1'b0;

  always @(posedge clk_i) begin
    if (tb_top.u_dut.u_mem.dbg_wait_sb && !tcm_wait_q) tcm_store_waits++;
    tcm_wait_q = tb_top.u_dut.u_mem.dbg_wait_sb;
    if (tb_top.psel && !tb_top.penable && tb_top.pwrite && tb_top.paddr[11:2] == AddrDctrl[11:2] &&
        tb_top.pwdata[0] && !tb_top.u_dut.u_mem.sb_empty_o)
      halts_over_stores++;
  end

  initial begin
    string spec;
    if ($value$plusargs("DBG_STORES=%s", spec)) begin
      store_checks = 1'b1;
      min_tcm_store_waits = tb_pkg::next_field(spec).atoi();
      min_halts_over_stores = tb_pkg::next_field(spec).atoi();
    end
  end

  initial begin
    if ($value$plusargs("DBG=%s", script_file)) begin
      active = 1'b1;
      read_script();
      wait (tb_top.script_go);
      run_script();
      done = 1'b1;
    end
  end

endmodule
