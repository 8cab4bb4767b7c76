// Debug unit of the core behind the APB port.
module nd_debug
  import nd_pkg::*;
  import nd_core_pkg::NumFmaSlots;
(
    input logic clk_i,
    input logic rst_ni,

    // APB3 SLAVE
    input  logic [11:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    nd_debug_if.debug dbg,
    nd_tcm_if.host    itcm,
    nd_tcm_if.host    dtcm,

    input logic sb_empty_i,
    input logic ext_idle_i,
    input logic machine_check_i,
    output logic soft_rst_no  // core reset, low for SoftResetCycles cycles
);

  // REGISTER WORDS (paddr bits 11:2)
  localparam logic [9:0] WordDctrl = 10'h000;
  localparam logic [9:0] WordDstatus = 10'h001;
  localparam logic [9:0] WordDpc = 10'h002;
  localparam logic [9:0] WordBp = 10'h010;  // four words
  localparam logic [9:0] WordWp = 10'h018;  // WPADDR, WPMASK, WPCTRL every four words
  localparam logic [9:0] WordTcmAddr = 10'h040;
  localparam logic [9:0] WordTcmData = 10'h041;
  localparam logic [9:0] WordGround = 10'h0a0;
  localparam logic [9:0] WordFault = 10'h080;  // FAULTVEC, 64 words of fault state
  localparam logic [9:0] WordFlogPtr = 10'h340;  // words 8 to 10 of the records, every 4 words
  localparam logic [9:0] WordFlog = 10'h380;  // words 0 to 7 of the records, every 8 words

  // fault-state words from WordFault
  localparam logic [5:0] FaultFlogStat = 6'h02;
  localparam logic [5:0] FaultBucket0 = 6'h04;
  localparam logic [5:0] FaultLsBucket0 = 6'h08;
  localparam logic [5:0] FaultCount0 = 6'h10;
  localparam logic [5:0] FaultGenCount0 = 6'h30;

  localparam int unsigned DctrlHalt = 0;
  localparam int unsigned DctrlResume = 1;
  localparam int unsigned DctrlStep = 2;
  localparam int unsigned DctrlSoftReset = 3;
  localparam int unsigned SoftCountW = $clog2(SoftResetCycles) + 1;

  typedef enum logic [2:0] {
    TargetNone,   // unlisted address or refused access, pslverr at once
    TargetReg,    // answered in the first access cycle
    TargetTcm,
    TargetFault,
    TargetState
  } target_e;

  typedef enum logic [1:0] {
    SoftIdle,
    SoftHalt,  // waiting for the halt, the empty store buffer and the idle AXI master
    SoftHold   // core held in reset
  } soft_state_e;

  // APB PHASES
  // An access phase without a setup phase before it (rst_ni rose during
  // the transfer) is answered at once with pslverr and has no effect.
  logic       setup;
  logic       finish;
  logic       orphan;
  logic       active_q;  // between a setup phase and the end of its transfer
  logic [9:0] word;

  assign setup  = psel && !penable;
  assign orphan = psel && penable && !active_q;
  assign finish = psel && penable && pready;
  assign word   = paddr[11:2];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (setup) begin
      active_q <= 1'b1;
    end else if (finish) begin
      active_q <= 1'b0;
    end
  end

  // DEBUG REGISTERS
  logic        [  NumBreak-1:0][31:0] bp_q;
  logic        [  NumWatch-1:0][31:0] wp_addr_q;
  logic        [  NumWatch-1:0][31:0] wp_mask_q;
  logic        [  NumWatch-1:0][ 1:0] wp_ctrl_q;
  logic        [          17:2]       tcm_addr_q;
  logic                               halt_cmd_q;  // DCTRL.HALT waiting for the halt
  logic                               halt_keep_q;  // DCTRL.HALT written during a soft reset
  logic                               halt_req_q;
  logic                               resume_q;
  logic                               step_q;
  logic                               dpc_we_q;
  logic        [       PcW-1:0]       dpc_wdata_q;
  logic                               ground_req_q;
  logic                               ground_set_q;
  logic        [ GroundOpW-1:0]       ground_op_q;
  soft_state_e                        soft_state_q;
  logic        [SoftCountW-1:0]       soft_left_q;
  logic                               soft_rst_nq;
  logic                               soft_pending;

  assign soft_pending = soft_state_q != SoftIdle;

  // ADDRESS DECODE
  // Every transfer is decoded in its setup phase. Register writes and
  // commands take effect at that edge, and the answer is registered there,
  // so a plain register needs no wait state.
  target_e           target;
  logic       [31:0] reg_rdata;
  logic              halted_only;
  logic              read_only;
  dbg_space_e        space;
  logic       [11:0] index;
  logic              index_ok;

  // FAULT STATE DECODE
  logic       [ 5:0] fault_word;
  logic              fault_listed;

  assign fault_word = word[5:0];

  always_comb begin
    fault_listed = 1'b0;
    if (fault_word <= FaultFlogStat) begin
      fault_listed = 1'b1;
    end else if (fault_word >= FaultBucket0 && fault_word < FaultBucket0 + 6'd4) begin
      fault_listed = 1'b1;
    end else if (fault_word >= FaultLsBucket0 && 32'(fault_word - FaultLsBucket0) < NumLslots) begin
      fault_listed = 1'b1;
    end else if (fault_word >= FaultCount0 && fault_word < FaultCount0 + 6'd16) begin
      fault_listed = 1'b1;
    end else if (fault_word >= FaultGenCount0 && 32'(fault_word - FaultGenCount0) < NumGens) begin
      fault_listed = 1'b1;
    end
  end

  always_comb begin
    target      = TargetNone;
    reg_rdata   = '0;
    halted_only = 1'b0;
    read_only   = 1'b0;
    space       = DbgReg;
    index       = '0;
    index_ok    = 1'b1;

    // control, breakpoints, watchpoints and the TCM window
    if (word == WordDctrl) begin
      target = TargetReg;
      reg_rdata[DctrlHalt] = halt_cmd_q;
      reg_rdata[DctrlSoftReset] = soft_pending;
    end else if (word == WordDstatus) begin
      target = TargetReg;
      read_only = 1'b1;
      reg_rdata[0] = dbg.halted;
      reg_rdata[6:4] = dbg.reason;
      reg_rdata[11:8] = dbg.break_hit;
      reg_rdata[13:12] = dbg.watch_hit;
      reg_rdata[16] = machine_check_i;
      reg_rdata[17] = ground_req_q;
      reg_rdata[18] = soft_pending;
    end else if (word == WordDpc) begin
      target = TargetReg;
      halted_only = 1'b1;
      reg_rdata = {dbg.dpc[31:1], 1'b0};
    end else if (word[9:2] == WordBp[9:2]) begin
      target = TargetReg;
      reg_rdata = bp_q[word[1:0]];
    end else if (word[9:3] == WordWp[9:3] && word[1:0] != 2'd3) begin
      target = TargetReg;
      unique case (word[1:0])
        2'd0:    reg_rdata = wp_addr_q[word[2]];
        2'd1:    reg_rdata = wp_mask_q[word[2]];
        default: reg_rdata = {30'h0, wp_ctrl_q[word[2]]};
      endcase
    end else if (word == WordTcmAddr) begin
      target = TargetReg;
      reg_rdata = {14'h0, tcm_addr_q, 2'b00};
    end else if (word == WordTcmData) begin
      target = TargetTcm;
    end else if (word == WordGround) begin
      target = TargetReg;
      reg_rdata = {ground_req_q, 22'h0, ground_set_q, 3'h0, ground_op_q};

      // fault window: FAULTVEC, FAULTPERM, FLOGSTAT, BUCKETn, LSBUCKETl,
      // FAULTCOUNTn_c, GENCOUNTk
    end else if (word[9:6] == WordFault[9:6] && fault_listed) begin
      target = TargetFault;
      read_only = 1'b1;

      // fault-log records, 16 of 8 words and their pointer words 8 to 10
    end else if (word[9:7] == WordFlog[9:7]) begin
      target = TargetFault;
      read_only = 1'b1;
    end else if (word[9:6] == WordFlogPtr[9:6] && word[1:0] != 2'd3) begin
      target = TargetFault;
      read_only = 1'b1;

      // core state: registers, accumulators, pointer file and CSRs
    end else if (word[9:6] == 4'h4) begin
      target = TargetState;
      halted_only = 1'b1;
      space = DbgReg;
      index = 12'(word[5:0]);
      index_ok = 32'(word[5:0]) < NumRegs;
    end else if (word[9:4] == 6'h14) begin
      target = TargetState;
      halted_only = 1'b1;
      space = word[0] ? DbgAccHigh : DbgAccLow;
      index = 12'(word[3:1]);
    end else if (word[9:5] == 5'h0b) begin
      target = TargetState;
      halted_only = 1'b1;
      space = DbgPtr;
      index = 12'(word[4:0]);
    end else if (word[9:8] == 2'b10) begin
      target = TargetState;
      halted_only = 1'b1;
      space = DbgCsr;
      index = 12'(word[7:0]);
    end
  end

  // ACCESS RULES
  logic       refused;
  logic       ground_missing;
  logic       cmd_multiple;
  logic [3:0] cmd;
  logic       halt_cmd;
  logic       run_cmd_refused;

  assign cmd = pwdata[3:0];
  assign cmd_multiple = (cmd & (cmd - 4'd1)) != 4'd0;
  assign run_cmd_refused = (cmd[DctrlResume] || cmd[DctrlStep]) && (!dbg.halted || soft_pending);
  // A3 has no FMA, the proof build has no slot 3, and codes from
  // GenFaultLsb + NumGens up name nothing.
  logic [GroundOpW-1:0] ground_op;
  logic                 ground_gen;

  assign ground_op = pwdata[GroundOpW-1:0];
  assign ground_gen = 32'(ground_op) >= GenFaultLsb;
  assign ground_missing = ground_gen ? 32'(ground_op) >= GenFaultLsb + NumGens :
      32'(ground_op[3:2]) >= NumAslots ||
      (ground_op[1:0] == OpcFma && 32'(ground_op[3:2]) >= NumFmaSlots);

  always_comb begin
    refused = target == TargetNone || !index_ok;
    if (pwrite && read_only) begin
      refused = 1'b1;
    end
    if (halted_only && (!dbg.halted || soft_pending)) begin
      refused = 1'b1;
    end
    if (pwrite && word == WordDctrl && (cmd_multiple || run_cmd_refused)) begin
      refused = 1'b1;
    end
    if (pwrite && word == WordGround && (ground_req_q || ground_missing)) begin
      refused = 1'b1;
    end
    // the hole between the ITCM and the DTCM
    if (target == TargetTcm && tcm_addr_q[17:16] == 2'b01) begin
      refused = 1'b1;
    end
  end

  // REGISTER WRITES AND COMMANDS
  logic tcm_done;  // from the TCM window below
  logic tcm_err;
  logic reg_write;
  logic dctrl_write;

  assign reg_write = setup && pwrite && target == TargetReg && !refused;
  assign dctrl_write = reg_write && word == WordDctrl;
  // DCTRL.HALT acts only while the core runs, waits in the reset state or
  // waits for a soft reset.
  assign halt_cmd = dctrl_write && cmd[DctrlHalt] &&
      (!dbg.halted || dbg.reset_state || soft_pending);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bp_q       <= '0;
      wp_addr_q  <= '0;
      wp_mask_q  <= '0;
      wp_ctrl_q  <= '0;
      tcm_addr_q <= '0;
    end else begin
      if (reg_write && word[9:2] == WordBp[9:2]) begin
        bp_q[word[1:0]] <= pwdata;
      end
      if (reg_write && word[9:3] == WordWp[9:3]) begin
        unique case (word[1:0])
          2'd0:    wp_addr_q[word[2]] <= pwdata;
          2'd1:    wp_mask_q[word[2]] <= pwdata;
          default: wp_ctrl_q[word[2]] <= pwdata[1:0];
        endcase
      end
      if (reg_write && word == WordTcmAddr) begin
        tcm_addr_q <= pwdata[17:2];
      end else if (tcm_done && !tcm_err) begin
        tcm_addr_q <= tcm_addr_q + 16'd1;
      end
    end
  end

  for (genvar i = 0; i < NumBreak; i++) begin : g_break
    assign dbg.break_en[i] = bp_q[i][0];
    assign dbg.break_pc[i] = {bp_q[i][PcW-1:1], 1'b0};
  end

  for (genvar j = 0; j < NumWatch; j++) begin : g_watch
    assign dbg.watch[j] = '{
            addr: wp_addr_q[j],
            mask: wp_mask_q[j],
            load: wp_ctrl_q[j][0],
            store: wp_ctrl_q[j][1]
        };
  end

  // RUN CONTROL
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      resume_q <= 1'b0;
      step_q   <= 1'b0;
      dpc_we_q <= 1'b0;
    end else begin
      resume_q <= dctrl_write && cmd[DctrlResume];
      step_q   <= dctrl_write && cmd[DctrlStep];
      dpc_we_q <= reg_write && word == WordDpc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (reg_write && word == WordDpc) begin
      dpc_wdata_q <= {pwdata[31:1], 1'b0};
    end
  end

  // A core in the reset state can start on fetch_enable_i between the
  // transfer and the pulse, so the pulses are also gated by halted.
  assign dbg.resume    = resume_q && dbg.halted;
  assign dbg.step      = step_q && dbg.halted;
  assign dbg.dpc_we    = dpc_we_q && dbg.halted;
  assign dbg.dpc_wdata = dpc_wdata_q;

  // HALT REQUEST AND SOFT RESET
  logic        soft_end;
  logic        halt_cmd_d;
  soft_state_e soft_state_d;

  assign soft_end = soft_state_q == SoftHold && soft_left_q == '0;

  always_comb begin
    soft_state_d = soft_state_q;
    unique case (soft_state_q)
      SoftIdle: begin
        if (dctrl_write && cmd[DctrlSoftReset]) begin
          soft_state_d = SoftHalt;
        end
      end
      SoftHalt: begin
        if (dbg.halted && sb_empty_i && ext_idle_i) begin
          soft_state_d = SoftHold;
        end
      end
      default: begin
        if (soft_end) begin
          soft_state_d = SoftIdle;
        end
      end
    endcase

    // The request stays until the core has left the reset state, and a
    // halt written during a soft reset outlives it, so the core comes out
    // of that reset as a request halt.
    if (halt_cmd) begin
      halt_cmd_d = 1'b1;
    end else if (dbg.halted && !dbg.reset_state && !halt_keep_q) begin
      halt_cmd_d = 1'b0;
    end else begin
      halt_cmd_d = halt_cmd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      soft_state_q <= SoftIdle;
      soft_left_q  <= '0;
      soft_rst_nq  <= 1'b1;
      halt_cmd_q   <= 1'b0;
      halt_keep_q  <= 1'b0;
      halt_req_q   <= 1'b0;
    end else begin
      soft_state_q <= soft_state_d;
      if (soft_state_q == SoftHalt) begin
        soft_left_q <= SoftCountW'(SoftResetCycles - 1);
      end else if (soft_state_q == SoftHold) begin
        soft_left_q <= soft_left_q - 1'b1;
      end
      soft_rst_nq <= soft_state_d != SoftHold;
      halt_cmd_q  <= halt_cmd_d;
      if (halt_cmd && soft_pending) begin
        halt_keep_q <= 1'b1;
      end else if (soft_end) begin
        halt_keep_q <= 1'b0;
      end
      halt_req_q <= halt_cmd_d || (soft_state_d == SoftHalt && !dbg.halted);
    end
  end

  assign dbg.halt_req = halt_req_q;
  assign soft_rst_no  = soft_rst_nq;

  // GROUND COMMAND
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ground_req_q <= 1'b0;
      ground_set_q <= 1'b0;
      ground_op_q  <= '0;
    end else if (reg_write && word == WordGround) begin
      ground_req_q <= 1'b1;
      ground_set_q <= pwdata[8];
      ground_op_q  <= ground_op;
    end else if (dbg.ground_done) begin
      ground_req_q <= 1'b0;
    end
  end

  assign dbg.ground_req = ground_req_q;
  assign dbg.ground_set = ground_set_q;
  assign dbg.ground_op  = ground_op_q;

  // TCM WINDOW
  logic        tcm_start;
  logic [31:0] tcm_rdata;

  assign tcm_start = setup && target == TargetTcm && !refused;

  nd_debug_tcm u_tcm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .start_i(tcm_start),
      .we_i   (pwrite),
      .addr_i (tcm_addr_q),
      .wdata_i(pwdata),
      .done_o (tcm_done),
      .rdata_o(tcm_rdata),
      .err_o  (tcm_err),
      .itcm   (itcm),
      .dtcm   (dtcm)
  );

  // FAULT STATE
  // The select follows paddr so that fault_rdata, which answers the select
  // of the previous cycle, is there in the first access cycle. prdata then
  // passes it straight through, to avoid a wait state.
  logic fault_read;
  logic fault_out_q;

  assign fault_read = setup && target == TargetFault && !refused;
  // Zero between transfers, so an idle paddr never reaches the readout. The
  // records give 0x80 + 8r + w, their pointer words 0x40 + 4r + j, and the
  // fault window its word.
  always_comb begin
    if (!psel) begin
      dbg.fault_sel = '0;
    end else if (word[9:7] == WordFlog[9:7]) begin
      dbg.fault_sel = {1'b1, word[6:0]};
    end else if (word[9:6] == WordFlogPtr[9:6]) begin
      dbg.fault_sel = {2'b01, word[5:0]};
    end else begin
      dbg.fault_sel = {2'b00, word[5:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fault_out_q <= 1'b0;
    end else if (fault_read) begin
      fault_out_q <= 1'b1;
    end else if (finish) begin
      fault_out_q <= 1'b0;
    end
  end

  // CORE STATE
  logic state_start;
  logic state_req_q;
  logic state_we_q;
  dbg_space_e state_space_q;
  logic [11:0] state_idx_q;
  logic [31:0] state_wdata_q;

  assign state_start = setup && target == TargetState && !refused;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_req_q <= 1'b0;
    end else if (state_start) begin
      state_req_q <= 1'b1;
    end else if (dbg.state_done) begin
      state_req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_start) begin
      state_we_q    <= pwrite;
      state_space_q <= space;
      state_idx_q   <= index;
      state_wdata_q <= pwdata;
    end
  end

  assign dbg.state_req   = state_req_q;
  assign dbg.state_we    = state_we_q;
  assign dbg.state_space = state_space_q;
  assign dbg.state_idx   = state_idx_q;
  assign dbg.state_wdata = state_wdata_q;

  // APB RESPONSE
  logic        ready_q;
  logic        err_q;
  logic [31:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= '0;
    end else if (setup) begin
      ready_q <= refused || target inside {TargetReg, TargetFault};
      err_q   <= refused;
      rdata_q <= (refused || pwrite) ? 32'h0 : reg_rdata;
    end else if (finish) begin
      ready_q <= 1'b0;
      err_q   <= 1'b0;
    end else if (tcm_done) begin
      ready_q <= 1'b1;
      err_q   <= tcm_err;
      rdata_q <= tcm_err ? 32'h0 : tcm_rdata;
    end else if (state_req_q && dbg.state_done) begin
      // a double error returns the raw data bits with the error
      ready_q <= 1'b1;
      err_q   <= dbg.state_err;
      rdata_q <= state_we_q ? 32'h0 : dbg.state_rdata;
    end
  end

  assign pready  = rst_ni && (ready_q || orphan);
  assign pslverr = rst_ni && (err_q || orphan);
  assign prdata  = fault_out_q ? dbg.fault_rdata : rdata_q;

  // UNUSED INPUTS
  logic unused_inputs;
  assign unused_inputs = ^{paddr[1:0], dbg.dpc[0]};

endmodule
