// Steps the reference model on every commit or trap and compares the core's trace with it.
module tb_commit_monitor
  import nd_pkg::*;
(
    input logic   clk_i,
    input logic   rst_ni,
    input logic   enable_i,
    input logic   fault_event_i,
    input trace_t trace_i
);

  localparam int StepCommit = 0;
  localparam int StepTrap = 1;
  localparam int StepHalt = 2;
  localparam int StepIdle = 3;
  localparam int StepDebug = 4;

  // RESULTS FOR THE TEST SEQUENCE
  int unsigned commits = 0;
  int unsigned traps = 0;
  int unsigned machine_checks = 0;
  int unsigned debug_halts = 0;
  int unsigned grounds = 0;
  int unsigned mismatches = 0;
  bit halted = 1'b0;
  cause_e last_cause = CauseNone;
  logic [PcW-1:0] last_pc;
  int unsigned cycle = 0;  // cycles since fetch was enabled
  longint unsigned core_cycle = 0;  // cycles since reset, as CYCLE counts them
  int unsigned fault_events = 0;  // fault_event_i pulses since the last trace event
  int unsigned first_commit_cycle = 0;
  int unsigned last_commit_cycle = 0;
  bit print_trace = 1'b0;

  event committed;  // fires after each compared commit
  event trapped;
  event stopped;  // fires after each compared debug halt

  // With +NO_MODEL the trace is only followed, for runs whose results the
  // model cannot predict, such as a program that reads a faulty operator
  // through a pair whose other member is marked.
  bit model_off = 1'b0;

  initial begin
    print_trace = $test$plusargs("TRACE");
    model_off   = $test$plusargs("NO_MODEL");
  end

  // Clear the end-of-test flags at a reset of the core.
  function automatic void restart();
    halted = 1'b0;
    last_cause = CauseNone;
  endfunction

  // COMMIT
  function automatic void compare_commit(int step);
    string diff = "";
    bit [NumWrPorts-1:0] expect_reg;
    logic [RegAddrW-1:0] expect_reg_addr[NumWrPorts];
    logic [Xlen-1:0] expect_reg_data[NumWrPorts];
    bit [NumWrPorts-1:0] volatile_port;
    bit [NumAslots-1:0] expect_acc;
    logic [AccIdxW-1:0] expect_acc_addr[NumAslots];
    logic [AccW-1:0] expect_acc_data[NumAslots];
    bit [NumLslots-1:0] expect_store;
    logic [AddrW-1:0] expect_store_addr[NumLslots];
    logic [63:0] expect_store_data[NumLslots];
    logic [7:0] expect_store_strb[NumLslots];
    bit [NumLslots-1:0] expect_ptr;
    logic [1:0] expect_ptr_kind[NumLslots];
    logic [PtrIdxW-1:0] expect_ptr_idx[NumLslots];
    logic [AddrW-1:0] expect_ptr_data[NumLslots];
    int volatile_reg;
    logic [Xlen-1:0] volatile_mask;

    expect_reg = '0;
    expect_acc = '0;
    expect_store = '0;
    expect_ptr = '0;
    volatile_port = '0;

    if (step == StepIdle) diff = {diff, " model is already halted"};
    if (step == StepDebug)
      diff = {
        diff, $sformatf(" model halts before it (reason %0d)", tb_pkg::nd_model_dbg_expected())
      };
    if (step == StepTrap)
      diff = {
        diff,
        $sformatf(
            " model traps (cause %0h mcause %0d epc %h tval %h)",
            tb_pkg::nd_model_trap_cause(),
            tb_pkg::nd_model_trap_mcause(),
            tb_pkg::nd_model_trap_epc(),
            tb_pkg::nd_model_trap_tval()
        )
      };
    if (step == StepCommit || step == StepHalt) begin
      if (trace_i.pc !== tb_pkg::nd_model_pc())
        diff = {diff, $sformatf(" pc %h expected %h", trace_i.pc, tb_pkg::nd_model_pc())};
      if (trace_i.halt !== (step == StepHalt))
        diff = {diff, $sformatf(" halt %0b expected %0b", trace_i.halt, step == StepHalt)};

      // Expected writes by port
      for (int i = 0; i < tb_pkg::nd_model_reg_wr_count(); i++) begin
        int port = tb_pkg::nd_model_reg_wr_port(i);
        expect_reg[port] = 1'b1;
        expect_reg_addr[port] = RegAddrW'(tb_pkg::nd_model_reg_wr_addr(i));
        expect_reg_data[port] = Xlen'(tb_pkg::nd_model_reg_wr_data(i));
      end
      for (int i = 0; i < tb_pkg::nd_model_acc_wr_count(); i++) begin
        int port = tb_pkg::nd_model_acc_wr_port(i);
        expect_acc[port] = 1'b1;
        expect_acc_addr[port] = AccIdxW'(tb_pkg::nd_model_acc_wr_addr(i));
        expect_acc_data[port] = AccW'(tb_pkg::nd_model_acc_wr_data(i));
      end
      for (int i = 0; i < tb_pkg::nd_model_store_count(); i++) begin
        int port = tb_pkg::nd_model_store_port(i);
        expect_store[port] = 1'b1;
        expect_store_addr[port] = tb_pkg::nd_model_store_addr(i);
        expect_store_data[port] = tb_pkg::nd_model_store_data(i);
        expect_store_strb[port] = 8'(tb_pkg::nd_model_store_strb(i));
      end
      for (int i = 0; i < tb_pkg::nd_model_ptr_wr_count(); i++) begin
        int port = tb_pkg::nd_model_ptr_wr_port(i);
        expect_ptr[port] = 1'b1;
        expect_ptr_kind[port] = 2'(tb_pkg::nd_model_ptr_wr_kind(i));
        expect_ptr_idx[port] = PtrIdxW'(tb_pkg::nd_model_ptr_wr_idx(i));
        expect_ptr_data[port] = tb_pkg::nd_model_ptr_wr_data(i);
      end

      // CYCLE, CYCLEH and BANKSTALL reads take the core's value.
      // Fault-log reads take the core's value for the bits the model leaves open.
      volatile_reg  = tb_pkg::nd_model_volatile_reg();
      volatile_mask = Xlen'(tb_pkg::nd_model_volatile_mask());
      if (volatile_reg >= 0) begin
        for (int port = 0; port < NumWrPorts; port++) begin
          if (expect_reg[port] && expect_reg_addr[port] == RegAddrW'(volatile_reg) &&
              trace_i.reg_wr[port].valid && trace_i.reg_wr[port].addr == expect_reg_addr[port])
          begin
            volatile_port[port] = 1'b1;
            tb_pkg::nd_model_set_reg(volatile_reg, 32'(trace_i.reg_wr[port].data));
          end
        end
      end

      for (int port = 0; port < NumWrPorts; port++) begin
        if (trace_i.reg_wr[port].valid !== expect_reg[port]) begin
          diff = {
            diff,
            $sformatf(
                " reg port %0d valid %0b expected %0b",
                port,
                trace_i.reg_wr[port].valid,
                expect_reg[port]
            )
          };
          if (expect_reg[port])
            diff = {diff, $sformatf(" (r%0d=%h)", expect_reg_addr[port], expect_reg_data[port])};
          if (trace_i.reg_wr[port].valid)
            diff = {
              diff,
              $sformatf(" (seen r%0d=%h)", trace_i.reg_wr[port].addr, trace_i.reg_wr[port].data)
            };
        end else if (expect_reg[port] && (trace_i.reg_wr[port].addr !== expect_reg_addr[port] ||
                     ((trace_i.reg_wr[port].data ^ expect_reg_data[port]) &
                      (volatile_port[port] ? ~volatile_mask : '1)) !== '0)) begin
          diff = {
            diff,
            $sformatf(
                " reg port %0d r%0d=%h expected r%0d=%h",
                port,
                trace_i.reg_wr[port].addr,
                trace_i.reg_wr[port].data,
                expect_reg_addr[port],
                expect_reg_data[port]
            )
          };
        end
      end

      for (int port = 0; port < NumAslots; port++) begin
        if (trace_i.acc_wr[port].valid !== expect_acc[port]) begin
          diff = {
            diff,
            $sformatf(
                " acc port %0d valid %0b expected %0b",
                port,
                trace_i.acc_wr[port].valid,
                expect_acc[port]
            )
          };
        end else if (expect_acc[port] && (trace_i.acc_wr[port].addr !== expect_acc_addr[port] ||
                     trace_i.acc_wr[port].data !== expect_acc_data[port])) begin
          diff = {
            diff,
            $sformatf(
                " acc port %0d a%0d=%h expected a%0d=%h",
                port,
                trace_i.acc_wr[port].addr,
                trace_i.acc_wr[port].data,
                expect_acc_addr[port],
                expect_acc_data[port]
            )
          };
        end
      end

      for (int port = 0; port < NumLslots; port++) begin
        logic [63:0] lanes;
        for (int lane = 0; lane < 8; lane++) lanes[8*lane+:8] = {8{expect_store_strb[port][lane]}};
        if (trace_i.store[port].valid !== expect_store[port]) begin
          diff = {
            diff,
            $sformatf(
                " store L%0d valid %0b expected %0b",
                port,
                trace_i.store[port].valid,
                expect_store[port]
            )
          };
          if (expect_store[port])
            diff = {
              diff,
              $sformatf(
                  " (%h %h/%b)",
                  expect_store_addr[port],
                  expect_store_data[port],
                  expect_store_strb[port]
              )
            };
        end else if (expect_store[port] && (trace_i.store[port].addr !== expect_store_addr[port] ||
                     trace_i.store[port].strb !== expect_store_strb[port] ||
                     (trace_i.store[port].data & lanes) !== (expect_store_data[port] & lanes)))
        begin
          diff = {
            diff,
            $sformatf(
                " store L%0d %h %h/%b expected %h %h/%b",
                port,
                trace_i.store[port].addr,
                trace_i.store[port].data,
                trace_i.store[port].strb,
                expect_store_addr[port],
                expect_store_data[port],
                expect_store_strb[port]
            )
          };
        end
      end

      for (int port = 0; port < NumLslots; port++) begin
        if (trace_i.ptr_wr[port].valid !== expect_ptr[port]) begin
          diff = {
            diff,
            $sformatf(
                " pointer L%0d valid %0b expected %0b",
                port,
                trace_i.ptr_wr[port].valid,
                expect_ptr[port]
            )
          };
        end else if (expect_ptr[port] && (trace_i.ptr_wr[port].kind !== expect_ptr_kind[port] ||
                     trace_i.ptr_wr[port].idx !== expect_ptr_idx[port] ||
                     trace_i.ptr_wr[port].data !== expect_ptr_data[port])) begin
          diff = {
            diff,
            $sformatf(
                " pointer L%0d kind %0d[%0d]=%h expected kind %0d[%0d]=%h",
                port,
                trace_i.ptr_wr[port].kind,
                trace_i.ptr_wr[port].idx,
                trace_i.ptr_wr[port].data,
                expect_ptr_kind[port],
                expect_ptr_idx[port],
                expect_ptr_data[port]
            )
          };
        end
      end
    end

    if (commits == 0) first_commit_cycle = cycle;
    last_commit_cycle = cycle;
    commits++;
    last_pc = trace_i.pc;
    if (print_trace) $display("%t commit %h%s", $time, trace_i.pc, trace_i.halt ? " halt" : "");
    if (diff != "") mismatches++;
    tb_pkg::check(diff == "", $sformatf("commit at pc %h:%s", trace_i.pc, diff));
    if (trace_i.halt) halted = 1'b1;
    ->committed;
  endfunction

  // TRAP
  function automatic void compare_trap(int step);
    string diff = "";
    if (step == StepDebug) begin
      diff = $sformatf(
          " model halts before pc %h (reason %0d)",
          tb_pkg::nd_model_next_pc(),
          tb_pkg::nd_model_dbg_expected()
      );
    end else if (step != StepTrap) begin
      diff = $sformatf(
          " cause %0h mcause %0d, model %s pc %h",
          trace_i.cause,
          trace_i.mcause,
          step == StepIdle ? "is halted at" : "commits",
          tb_pkg::nd_model_pc()
      );
    end else begin
      if (trace_i.cause !== cause_e'(tb_pkg::nd_model_trap_cause()))
        diff = {
          diff, $sformatf(" cause %0h expected %0h", trace_i.cause, tb_pkg::nd_model_trap_cause())
        };
      if (trace_i.cause == CauseMcheck &&
          trace_i.mcause !== mcause_e'(tb_pkg::nd_model_trap_mcause()))
        diff = {
          diff,
          $sformatf(" mcause %0d expected %0d", trace_i.mcause, tb_pkg::nd_model_trap_mcause())
        };
      if (trace_i.epc !== tb_pkg::nd_model_trap_epc())
        diff = {diff, $sformatf(" epc %h expected %h", trace_i.epc, tb_pkg::nd_model_trap_epc())};
      if (trace_i.tval !== tb_pkg::nd_model_trap_tval())
        diff = {
          diff, $sformatf(" tval %h expected %h", trace_i.tval, tb_pkg::nd_model_trap_tval())
        };
    end

    traps++;
    if (trace_i.cause == CauseMcheck) machine_checks++;
    last_cause = trace_i.cause;
    if (print_trace)
      $display(
          "%t trap cause %0h mcause %0d epc %h tval %h",
          $time,
          trace_i.cause,
          trace_i.mcause,
          trace_i.epc,
          trace_i.tval
      );
    if (diff != "") mismatches++;
    tb_pkg::check(diff == "", $sformatf("trap with epc %h:%s", trace_i.epc, diff));
    ->trapped;
  endfunction

  // DEBUG HALT
  // The model predicts breakpoint, watchpoint and step halts, and takes a
  // requested halt where the core takes it.
  // A halt after the generator votes of a bundle comes before its replay, so
  // the model makes those votes first. Pulses left over from the vote of the
  // last committed bundle find no votes to make.
  function automatic void compare_debug();
    int reason;
    string diff = "";
    if (fault_events != 0) begin
      int records = tb_pkg::nd_model_vote_before_halt();
      if (records != 0 && records != int'(fault_events))
        diff = $sformatf(
            " %0d fault_event_o pulses before it, the model votes %0d records",
            fault_events,
            records
        );
    end
    reason = tb_pkg::nd_model_dbg_halt(trace_i.pc);
    if (reason == -2)
      diff = {diff, $sformatf(" the model's next bundle is %h", tb_pkg::nd_model_next_pc())};
    else if (reason < 0)
      diff = {diff, tb_pkg::nd_model_halted() ? " the model is already halted" : " no halt is due"};
    debug_halts++;
    if (print_trace) $display("%t debug halt before %h reason %0d", $time, trace_i.pc, reason);
    if (diff != "") mismatches++;
    tb_pkg::check(diff == "", $sformatf("debug halt before pc %h:%s", trace_i.pc, diff));
    ->stopped;
  endfunction

  // The ground command applies after the bundle that carries it.
  function automatic void apply_ground();
    grounds++;
    tb_pkg::check(tb_pkg::nd_model_dbg_ground() == 0, $sformatf(
                  "ground on the bundle at pc %h, but no ground command waits", trace_i.pc));
  endfunction

  // FOLLOW WITHOUT THE MODEL
  function automatic void follow_commit();
    if (commits == 0) first_commit_cycle = cycle;
    last_commit_cycle = cycle;
    commits++;
    last_pc = trace_i.pc;
    if (print_trace) $display("%t commit %h%s", $time, trace_i.pc, trace_i.halt ? " halt" : "");
    if (trace_i.halt) halted = 1'b1;
    ->committed;
  endfunction

  function automatic void follow_trap();
    traps++;
    if (trace_i.cause == CauseMcheck) machine_checks++;
    last_cause = trace_i.cause;
    if (print_trace)
      $display(
          "%t trap cause %0h mcause %0d epc %h", $time, trace_i.cause, trace_i.mcause, trace_i.epc
      );
    ->trapped;
  endfunction

  // A commit and a younger trap may share a cycle, and the commit is older.
  always @(posedge clk_i) begin
    core_cycle = rst_ni ? core_cycle + 1 : 0;
    if (!rst_ni) fault_events = 0;
    else if (fault_event_i) fault_events++;
    tb_pkg::nd_model_set_cycle(longint'(core_cycle));
    if (rst_ni && enable_i) begin
      cycle++;
      if ($isunknown({trace_i.valid, trace_i.trap, trace_i.debug, trace_i.ground}))
        tb_pkg::check(1'b0, $sformatf(
                      "trace: valid %b trap %b debug %b ground %b unknown",
                      trace_i.valid,
                      trace_i.trap,
                      trace_i.debug,
                      trace_i.ground
                      ));
      if (trace_i.debug && (trace_i.valid || trace_i.trap))
        tb_pkg::check(1'b0, $sformatf(
                      "trace: debug halt with valid %b trap %b at pc %h",
                      trace_i.valid,
                      trace_i.trap,
                      trace_i.pc
                      ));
      if (trace_i.ground && !trace_i.valid)
        tb_pkg::check(1'b0, "trace: ground without a committing bundle");
      if (model_off) begin
        if (trace_i.valid) follow_commit();
        if (trace_i.trap) follow_trap();
      end else begin
        if (trace_i.valid) begin
          compare_commit(tb_pkg::nd_model_step());
          if (trace_i.ground) apply_ground();
        end
        if (trace_i.trap) compare_trap(tb_pkg::nd_model_step());
      end
      if (trace_i.debug && !trace_i.valid && !trace_i.trap) compare_debug();
      if (trace_i.valid || trace_i.trap || trace_i.debug) fault_events = 0;
    end
  end

endmodule
