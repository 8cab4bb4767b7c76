// Behavioural core side of nd_debug_if: run control, state access, fault readout and ground.
module tb_debug_core (
    input logic clk_i,
    input logic core_rst_ni,
    nd_debug_if.core dbg
);
  import nd_pkg::*;
  import tb_debug_pkg::*;

  // KNOBS
  int halt_delay = 5;  // cycles from a halt request to the halt
  int step_cycles = 3;
  int state_delay = 2;  // cycles from a state request to state_done
  int ground_delay = 12;  // cycles a ground command waits while the core runs
  logic [11:0] bad_reg = 12'hfff;  // register read with a double error

  // RECORDS
  typedef struct {
    logic we;
    dbg_space_e space;
    logic [11:0] index;
    logic [31:0] wdata;
  } state_access_t;

  state_access_t state_log[$];
  logic [GroundOpW:0] ground_log[$];  // set and operator
  logic [31:0] dpc_log[$];
  int resumes = 0;
  int steps = 0;
  int halts = 0;
  int errors = 0;

  logic [31:0] stored[dbg_space_e][logic [11:0]];
  int halt_wait = 0;
  int step_left = 0;
  int state_wait = 0;
  int ground_wait = 0;
  bit running = 1'b0;

  initial begin
    dbg.halted = 1'b1;
    dbg.reset_state = 1'b1;
    dbg.reason = HaltReset;
    dbg.break_hit = '0;
    dbg.watch_hit = '0;
    dbg.dpc = '0;
    dbg.state_done = 1'b0;
    dbg.state_rdata = '0;
    dbg.state_err = 1'b0;
    dbg.fault_rdata = '0;
    dbg.ground_done = 1'b0;
  end

  // FAULT READOUT, ONE CYCLE AFTER THE SELECT
  always @(posedge clk_i) dbg.fault_rdata <= fault_value(dbg.fault_sel);

  // RUN CONTROL
  always @(posedge clk_i) begin
    if (!core_rst_ni) begin
      running   = 1'b0;
      step_left = 0;
      halt_wait = 0;
      dbg.halted <= 1'b1;
      dbg.reset_state <= 1'b1;
      dbg.reason <= HaltReset;
      dbg.dpc <= '0;
      dbg.break_hit <= '0;
      dbg.watch_hit <= '0;
    end else if (!running) begin
      if (dbg.resume || dbg.step) begin
        running = 1'b1;
        resumes += int'(dbg.resume);
        steps += int'(dbg.step);
        step_left = dbg.step ? step_cycles : 0;
        halt_wait = 0;
        dbg.halted <= 1'b0;
        dbg.reset_state <= 1'b0;
      end else if (dbg.halt_req && dbg.reset_state) begin
        dbg.reset_state <= 1'b0;
        dbg.reason <= HaltRequest;
      end
      if (dbg.dpc_we) begin
        dpc_log.push_back(dbg.dpc_wdata);
        dbg.dpc <= dbg.dpc_wdata;
      end
    end else begin
      if (dbg.dpc_we) begin
        errors++;
        $error("core: DPC write while running");
      end
      if (step_left != 0) begin
        step_left--;
        if (step_left == 0) begin
          running = 1'b0;
          dbg.halted <= 1'b1;
          dbg.reason <= HaltStep;
          dbg.dpc <= dbg.dpc + 32'd6;
        end
      end else if (dbg.halt_req) begin
        halt_wait++;
        if (halt_wait >= halt_delay) begin
          running = 1'b0;
          halts++;
          dbg.halted <= 1'b1;
          dbg.reason <= HaltRequest;
          dbg.dpc <= dbg.dpc + 32'h40;
        end
      end
    end
  end

  // CORE STATE
  always @(posedge clk_i) begin
    dbg.state_done <= 1'b0;
    if (dbg.state_req && !dbg.state_done) begin
      if (state_wait == 0) begin
        state_log.push_back('{dbg.state_we, dbg.state_space, dbg.state_idx, dbg.state_wdata});
      end
      if (!dbg.halted) begin
        errors++;
        $error("core: state request while running");
      end
      if (state_wait >= state_delay) begin
        state_wait = 0;
        dbg.state_done  <= 1'b1;
        dbg.state_err   <= 1'b0;
        dbg.state_rdata <= '0;
        if (dbg.state_space == DbgCsr && dbg.state_idx == 12'h0fe) begin
          dbg.state_err <= 1'b1;  // undefined CSR
        end else if (dbg.state_space == DbgCsr && dbg.state_idx == 12'h0ff && dbg.state_we) begin
          dbg.state_err <= 1'b1;  // read-only CSR
        end else if (dbg.state_we) begin
          if (!(dbg.state_space == DbgReg && dbg.state_idx == 0)) begin
            stored[dbg.state_space][dbg.state_idx] = dbg.state_wdata;
          end
        end else if (dbg.state_space == DbgReg && dbg.state_idx == 0) begin
          dbg.state_rdata <= '0;
        end else begin
          dbg.state_rdata <= stored[dbg.state_space].exists(
              dbg.state_idx
          ) ? stored[dbg.state_space][dbg.state_idx] : state_value(
              dbg.state_space, dbg.state_idx
          );
          dbg.state_err <= dbg.state_space == DbgReg && dbg.state_idx == bad_reg;
        end
      end else begin
        state_wait++;
      end
    end
  end

  // GROUND COMMANDS
  always @(posedge clk_i) begin
    dbg.ground_done <= 1'b0;
    if (dbg.ground_req && !dbg.ground_done) begin
      if (ground_wait == 0) ground_log.push_back({dbg.ground_set, dbg.ground_op});
      if (dbg.halted || ground_wait >= ground_delay) begin
        ground_wait = 0;
        dbg.ground_done <= 1'b1;
      end else begin
        ground_wait++;
      end
    end
  end

endmodule
