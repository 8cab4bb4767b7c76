// Drives irq_i for the top-level tests, tells the model which interrupt the core took and checks when.
module tb_irq_check
  import nd_pkg::*;
(
    input logic clk_i
);

  localparam int unsigned NumLines = 64;
  localparam int unsigned PresentCycles = 3;  // sampling edge to the decision at C
  localparam int unsigned TraceLag = 1;  // decision at C to the bundle's line in the trace
  localparam int unsigned EntryCycles = 10;  // interrupt at C to the handler's first bundle at C
  localparam int unsigned LatencyCycles = PresentCycles + EntryCycles;
  localparam int unsigned HistoryLength = 16;
  localparam int unsigned MaxSchedules = 8;
  localparam int unsigned LineBytes = 32;
  localparam int StartToValid = 2;  // an external access starts, ARVALID or AWVALID follows
  localparam int None = -1;
  localparam int CsrActive0 = 'h07c;  // IRQACT0, sources 31:0
  localparam int CsrActive1 = 'h07d;

  // SETTINGS
  // +IRQ_ACK=ADDR names a DTCM word. A committed store of a word W to it
  // sets line W[5:0] to level W[8] after W[31:16] cycles, so a program
  // raises its own requests and its handlers clear theirs.
  //
  // +IRQ_ATn=LINE,CYCLE,HOLD raises LINE CYCLE cycles after fetch starts.
  // +IRQ_PCn=LINE,PC,DELAY,STEP,COUNT,HOLD raises LINE DELAY + j * STEP
  // cycles after the jth commit (from 0) of the bundle at PC, for the first
  // COUNT commits. HOLD is the number of cycles before the line falls
  // again, 0 for a line that stays high until the program clears it.
  //
  // +IRQ_RANDOM=MASK,RAISES,GAP raises every line of MASK RAISES times in
  // random order, at most GAP cycles apart, each only while it is low.
  // +IRQ_RESET=MASK raises those lines in the first cycle after rst_ni rises.
  //
  // Numbers are hex except counts and cycles. +IRQ_EXPECT=N is the number of
  // interrupts the core must take, +IRQ_NEVER=MASK names lines it must never
  // take, +IRQ_EPCn=PC a bundle that must take at least one interrupt, and
  // +IRQ_DEPTH=N the trap depth some interrupt handler must reach.
  // +IRQ_MCHECKS=N is the least number of machine checks that must win over
  // a standing request.
  //
  // +IRQ_ORDER=LIST gives every handler entry (eN, source N) and return (rN)
  // in order, comma-separated, as the model's IRQACT shows them.
  typedef struct {
    bit          active;
    bit          on_pc;
    int unsigned line;
    logic [31:0] pc;
    int unsigned cycle;
    int unsigned delay;
    int unsigned step;
    int unsigned count;
    int unsigned hold;
    int unsigned seen;
  } schedule_t;

  schedule_t schedules[MaxSchedules];
  bit ack_enable = 1'b0;
  logic [31:0] ack_addr = '0;
  logic [63:0] random_mask = '0;
  int unsigned random_raises = 0;
  int unsigned random_gap = 0;
  logic [63:0] reset_mask = '0;
  int expect_taken = -1;
  int unsigned expect_depth = 0;
  int unsigned expect_mchecks = 0;
  logic [63:0] never_mask = '0;
  bit order_enable = 1'b0;
  string order_expected = "";
  bit epc_enable[MaxSchedules];
  logic [31:0] epc_wanted[MaxSchedules];
  int unsigned epc_hits[MaxSchedules];

  // RESULTS
  int unsigned taken = 0;
  int unsigned taken_per_line[NumLines];
  int unsigned direct = 0;  // taken in the cycle the request reached C
  int unsigned latency_min = '1;
  int unsigned latency_max = 0;
  int unsigned entry_checked = 0;
  int unsigned boundaries_checked = 0;
  int unsigned exempt_bus = 0;
  int unsigned exempt_vote = 0;
  int unsigned deepest = 0;  // trap depth of the deepest interrupt handler
  int unsigned mchecks_over_request = 0;  // machine checks taken while a request stood
  string order_seen = "";
  logic [63:0] active_last = '0;


  initial begin
    string spec;
    string text;
    for (int line = 0; line < NumLines; line++) begin
      taken_per_line[line] = 0;
    end
    for (int i = 0; i < MaxSchedules; i++) begin
      schedules[i].active = 1'b0;
      if ($value$plusargs($sformatf("IRQ_AT%0d=%%s", i), spec)) begin
        text = spec;
        schedules[i].active = 1'b1;
        schedules[i].on_pc = 1'b0;
        schedules[i].line = tb_pkg::next_field(text).atoi();
        schedules[i].cycle = tb_pkg::next_field(text).atoi();
        schedules[i].hold = tb_pkg::next_field(text).atoi();
      end else if ($value$plusargs($sformatf("IRQ_PC%0d=%%s", i), spec)) begin
        text = spec;
        schedules[i].active = 1'b1;
        schedules[i].on_pc = 1'b1;
        schedules[i].line = tb_pkg::next_field(text).atoi();
        schedules[i].pc = tb_pkg::next_field(text).atohex();
        schedules[i].delay = tb_pkg::next_field(text).atoi();
        schedules[i].step = tb_pkg::next_field(text).atoi();
        schedules[i].count = tb_pkg::next_field(text).atoi();
        schedules[i].hold = tb_pkg::next_field(text).atoi();
        schedules[i].seen = 0;
        if (schedules[i].count == 0) $fatal(1, "irq: +IRQ_PC%0d=%s has no COUNT", i, spec);
      end
      if (schedules[i].active && schedules[i].line >= NumLines)
        $fatal(1, "irq: schedule %0d names line %0d", i, schedules[i].line);
    end
    if ($value$plusargs("IRQ_ACK=%h", ack_addr)) ack_enable = 1'b1;
    if ($value$plusargs("IRQ_RANDOM=%s", spec)) begin
      text = spec;
      random_mask = tb_pkg::hex64("irq", tb_pkg::next_field(text));
      random_raises = tb_pkg::next_field(text).atoi();
      random_gap = tb_pkg::next_field(text).atoi();
    end
    if ($value$plusargs("IRQ_RESET=%s", spec)) reset_mask = tb_pkg::hex64("irq", spec);
    if ($value$plusargs("IRQ_NEVER=%s", spec)) never_mask = tb_pkg::hex64("irq", spec);
    for (int i = 0; i < MaxSchedules; i++) begin
      epc_hits[i]   = 0;
      epc_enable[i] = $value$plusargs($sformatf("IRQ_EPC%0d=%%h", i), epc_wanted[i]);
    end
    void'($value$plusargs("IRQ_EXPECT=%d", expect_taken));
    void'($value$plusargs("IRQ_DEPTH=%d", expect_depth));
    void'($value$plusargs("IRQ_MCHECKS=%d", expect_mchecks));
    order_enable = $value$plusargs("IRQ_ORDER=%s", order_expected);
  end

  // LINES
  task automatic change_line(int unsigned line, logic level, int unsigned delay);
    repeat (delay) @(negedge clk_i);
    begin
      logic [63:0] lines = tb_top.irq_i;
      lines[line] = level;
      tb_top.u_irq.drive(lines);
    end
  endtask

  task automatic pulse_line(int unsigned line, int unsigned delay, int unsigned hold);
    change_line(line, 1'b1, delay);
    if (hold != 0) change_line(line, 1'b0, hold);
  endtask

  // SAMPLING
  // cycle n begins with rising edge n. The decision at C in cycle t uses the
  // lines as sampled at the edge that begins cycle t - 3, and the
  // synchronizers hold zero while rst_ni is low.
  int unsigned cycle = 0;
  bit print_trace = 1'b0;
  logic [63:0] sampled[HistoryLength];
  int unsigned seen_cycle[NumLines];  // cycle whose edge first sampled the line high

  initial begin
    print_trace = $test$plusargs("TRACE");
    for (int i = 0; i < HistoryLength; i++) sampled[i] = '0;
  end

  always @(posedge clk_i) begin
    logic [63:0] now;
    logic [63:0] previous;
    cycle++;
    now = tb_top.rst_ni ? tb_top.irq_i : '0;
    previous = sampled[(cycle-1)%HistoryLength];
    sampled[cycle%HistoryLength] = now;
    for (int line = 0; line < NumLines; line++) begin
      if (now[line] != previous[line] && print_trace)
        $display("%t irq line %0d sampled %0b in cycle %0d", $time, line, now[line], cycle);
      if (now[line] && !previous[line]) seen_cycle[line] = cycle;
    end
  end

  // The request at C in cycle at_c.
  function automatic logic [63:0] presented(int unsigned at_c);
    return at_c >= PresentCycles ? sampled[(at_c-PresentCycles)%HistoryLength] : '0;
  endfunction

  // The edge that first sampled the line high in the run of high samples
  // that ends at cycle last. A line that toggles may have risen again since.
  function automatic int unsigned rise_before(int unsigned line, int unsigned last);
    int unsigned first = last;
    if (seen_cycle[line] <= last) return seen_cycle[line];
    while (first > 0 && cycle - first < HistoryLength - 1 && sampled[(first-1)%HistoryLength][line])
    first--;
    return first;
  endfunction

  // BOUNDARY CHECK
  // Runs on the falling edge of every cycle. The trace lists a committed
  // bundle at W and a trap in the cycle after its decision, so either was
  // at C in the cycle before, and the model holds the state from before it.
  // Cycles in the messages are those at C.
  bit armed = 1'b0;
  int request_since = None;  // first cycle of the current request
  int bus_since = None;  // the current bundle's external access went on the bus
  bit bus_busy = 1'b0;
  bit vote_seen = 1'b0;  // fault_event_o since the last trace event
  bit handler_due = 1'b0;
  int unsigned trap_cycle;
  int unsigned trap_line;
  int unsigned trap_seen;
  bit trap_direct;
  logic [31:0] trap_vector;

  always @(negedge clk_i) begin
    trace_t trace;
    int request;
    bit event_seen;
    int unsigned at_c;
    trace = tb_top.u_dut.u_core.trace;
    at_c  = cycle - TraceLag;

    if (!armed || !tb_top.rst_ni || tb_top.reloading) begin
      request_since = None;
      bus_since = None;
      handler_due = 1'b0;
    end else begin
      request = tb_pkg::nd_model_irq_pick(longint'(presented(at_c)));
      if (request < 0) request_since = None;
      else if (request_since == None) request_since = int'(at_c);
      if ((tb_top.m_axi_arvalid || tb_top.m_axi_awvalid) && !bus_busy && bus_since == None)
        bus_since = int'(cycle);
      bus_busy = tb_top.m_axi_arvalid || tb_top.m_axi_awvalid;
      if (tb_top.fault_event_o) vote_seen = 1'b1;
      event_seen = trace.valid || trace.trap || trace.debug;

      // The handler's first bundle reaches C a fixed time after the entry.
      // A step may halt before the handler's first bundle without bringing
      // it to C, so a debug halt is not timed.
      if (handler_due && event_seen) begin
        handler_due = 1'b0;
        if (trap_vector % LineBytes == 0 && !trace.debug) begin
          entry_checked++;
          tb_pkg::check(cycle - trap_cycle == EntryCycles, $sformatf(
                        "irq: handler of source %0d at C %0d cycles after the entry, expected %0d",
                        trap_line,
                        cycle - trap_cycle,
                        EntryCycles
                        ));
        end
        begin
          automatic int unsigned latency = at_c - trap_seen;
          if (trap_direct) direct++;
          if (latency < latency_min) latency_min = latency;
          if (latency > latency_max) latency_max = latency;
        end
      end

      if (request >= 0 && event_seen) boundaries_checked++;

      if (trace.trap && trace.cause == CauseInterrupt) begin
        automatic int source = int'(trace.tval);
        tb_pkg::check(source == request, $sformatf(
                      "irq: core took source %0d at pc %h in cycle %0d, the request is %0d",
                      source,
                      trace.epc,
                      at_c,
                      request
                      ));
        for (int i = 0; i < MaxSchedules; i++)
        if (epc_enable[i] && trace.epc == epc_wanted[i]) epc_hits[i]++;
        begin
          automatic
          int unsigned
          depth = 1 + ((tb_pkg::nd_model_get_csr(
              int'(CsrStatus)
          ) >> StDepthLsb) & MaxDepth);
          if (depth > deepest) deepest = depth;
        end
        if (source >= 0 && source < NumLines) begin
          tb_pkg::check(!never_mask[source], $sformatf(
                        "irq: source %0d taken at pc %h", source, trace.epc));
          taken++;
          taken_per_line[source]++;
          trap_line   = source;
          trap_cycle  = cycle;
          trap_seen   = rise_before(source, at_c - PresentCycles);
          trap_direct = trap_seen + PresentCycles == at_c;
          trap_vector = tb_pkg::nd_model_get_csr(int'(CsrTvec));
          handler_due = 1'b1;
        end
        tb_pkg::nd_model_irq_take(source, int'(trace.valid));
      end else if (trace.trap && trace.cause == CauseMcheck && trace.mcause == McDepth &&
                   request >= 0) begin
        tb_pkg::nd_model_irq_take(request, int'(trace.valid));
      end else if (trace.trap && trace.cause == CauseMcheck && request >= 0) begin
        mchecks_over_request++;
      end else if (trace.trap && request >= 0) begin
        tb_pkg::check(1'b0, $sformatf(
                      "irq: source %0d requested at C since cycle %0d, the bundle at %h took cause %0h in cycle %0d",
                      request,
                      request_since,
                      trace.epc,
                      trace.cause,
                      at_c
                      ));
      end

      // A bundle whose access started before the request arrived, and a
      // bundle that was voted, commit before the interrupt is taken. The
      // access starts two cycles before its valid, and the bundle keeps C
      // from the cycle after the start.
      if (trace.valid && !(trace.trap && trace.cause == CauseInterrupt) && request >= 0) begin
        if (bus_since != None && request_since >= bus_since - StartToValid + 1) begin
          exempt_bus++;
        end else if (vote_seen) begin
          exempt_vote++;
        end else begin
          tb_pkg::check(1'b0, $sformatf(
                        "irq: source %0d requested at C since cycle %0d, the bundle at %h committed in cycle %0d%s",
                        request,
                        request_since,
                        trace.pc,
                        at_c,
                        bus_since == None ? "" : $sformatf(
                            " (its access on the bus since cycle %0d)", bus_since
                        )
                        ));
        end
      end

      if (event_seen) begin
        bus_since = None;
        vote_seen = 1'b0;
      end
    end
  end

  // ORDER
  // The commit monitor steps the model on the rising edge, so by the next
  // falling edge IRQACT holds the sources the core has entered and not yet
  // returned from. A return is listed before an entry of the same step, and
  // several bits of one step from the highest source down.
  function automatic void note_order(string kind, int unsigned source);
    order_seen = {order_seen, order_seen == "" ? "" : ",", $sformatf("%s%0d", kind, source)};
  endfunction

  always @(negedge clk_i) begin
    logic [63:0] active;
    if (!armed || !tb_top.rst_ni || tb_top.reloading) begin
      active_last = '0;
    end else begin
      active = {
        32'(tb_pkg::nd_model_get_csr(CsrActive1)), 32'(tb_pkg::nd_model_get_csr(CsrActive0))
      };
      for (int line = NumLines - 1; line >= 0; line--)
      if (active_last[line] && !active[line]) note_order("r", line);
      for (int line = NumLines - 1; line >= 0; line--)
      if (!active_last[line] && active[line]) note_order("e", line);
      active_last = active;
    end
  end

  // DOORBELL
  always @(negedge clk_i) begin
    trace_t trace;
    trace = tb_top.u_dut.u_core.trace;
    if (armed && ack_enable && tb_top.rst_ni && trace.valid) begin
      for (int port = 0; port < NumLslots; port++) begin
        automatic logic [31:0] word;
        if (!trace.store[port].valid || trace.store[port].addr != {ack_addr[31:3], 3'b000})
          continue;
        if (trace.store[port].strb[4*ack_addr[2]+:4] != 4'hf) continue;
        word = trace.store[port].data[32*ack_addr[2]+:32];
        fork
          change_line(word[5:0], word[8], word[31:16]);
        join_none
      end
    end
  end

  // SCHEDULES
  always @(negedge clk_i) begin
    trace_t trace;
    trace = tb_top.u_dut.u_core.trace;
    if (armed && tb_top.rst_ni && trace.valid) begin
      for (int i = 0; i < MaxSchedules; i++) begin
        if (!schedules[i].active || !schedules[i].on_pc || trace.pc != schedules[i].pc) continue;
        if (schedules[i].seen < schedules[i].count) begin
          automatic int unsigned delay = schedules[i].delay + schedules[i].seen * schedules[i].step;
          automatic int unsigned line = schedules[i].line;
          automatic int unsigned hold = schedules[i].hold;
          fork
            pulse_line(line, delay, hold);
          join_none
        end
        schedules[i].seen++;
      end
    end
  end

  always @(posedge tb_top.fetch_enable_i) begin
    armed = 1'b1;
    for (int i = 0; i < MaxSchedules; i++) begin
      if (schedules[i].active && !schedules[i].on_pc) begin
        automatic int unsigned line = schedules[i].line;
        automatic int unsigned delay = schedules[i].cycle;
        automatic int unsigned hold = schedules[i].hold;
        fork
          pulse_line(line, delay, hold);
        join_none
      end
      schedules[i].seen = 0;
    end
  end

  always @(negedge tb_top.rst_ni) armed = 1'b0;

  always @(posedge tb_top.rst_ni) begin
    if (reset_mask != '0) begin
      tb_top.u_irq.drive(tb_top.irq_i | reset_mask);
    end
  end

  // RANDOM SOURCES
  initial begin
    int unsigned order[$];
    wait (armed);
    if (random_mask != '0) begin
      for (int round = 0; round < random_raises; round++)
      for (int line = 0; line < NumLines; line++) if (random_mask[line]) order.push_back(line);
      order.shuffle();
      foreach (order[i]) begin
        repeat ($urandom_range(random_gap, 0)) @(negedge clk_i);
        while (tb_top.irq_i[order[i]]) @(negedge clk_i);
        change_line(order[i], 1'b1, 1);
      end
    end
  end

  // END OF TEST
  always @(posedge tb_top.traffic_stop) begin
    if (expect_taken >= 0)
      tb_pkg::check(taken == expect_taken, $sformatf(
                    "irq: %0d interrupts taken, expected %0d", taken, expect_taken));
    if (random_mask != '0) begin
      automatic int unsigned missing = 0;
      for (int line = 0; line < NumLines; line++)
      if (random_mask[line] && taken_per_line[line] != random_raises) missing++;
      tb_pkg::check(missing == 0, $sformatf(
                    "irq: %0d random lines not taken exactly %0d times", missing, random_raises));
    end
    for (int i = 0; i < MaxSchedules; i++)
    if (epc_enable[i])
      tb_pkg::check(epc_hits[i] > 0, $sformatf("irq: no interrupt taken at pc %h", epc_wanted[i]));
    if (taken > 0)
      tb_pkg::check(latency_min >= LatencyCycles, $sformatf(
                    "irq: handler at C %0d cycles after the sampling edge, the least is %0d",
                    latency_min,
                    LatencyCycles
                    ));
    $display("irq: %0d taken, %0d in the cycle the request reached C, %0d entries timed", taken,
             direct, entry_checked);
    $display("irq: sampling edge to the handler's first bundle at C, least %0d, most %0d cycles",
             taken > 0 ? latency_min : 0, latency_max);
    $display("irq: %0d boundaries with a request, %0d passed on a bus access, %0d on a vote",
             boundaries_checked, exempt_bus, exempt_vote);
    $display("irq: deepest handler at trap depth %0d, %0d machine checks over a request", deepest,
             mchecks_over_request);
    tb_pkg::check(mchecks_over_request >= expect_mchecks, $sformatf(
                  "irq: %0d machine checks over a request, expected %0d or more",
                  mchecks_over_request,
                  expect_mchecks
                  ));
    tb_pkg::check(deepest >= expect_depth, $sformatf(
                  "irq: deepest handler at trap depth %0d, expected %0d", deepest, expect_depth));
    if (order_enable || print_trace) $display("irq: order %s", order_seen);
    if (order_enable)
      tb_pkg::check(order_seen == order_expected, $sformatf(
                    "irq: entries and returns %s, expected %s", order_seen, order_expected));
  end

endmodule

bind tb_top tb_irq_check u_irq_check (.clk_i(clk_i));
