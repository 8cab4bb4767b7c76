// Generator fault test of nd_mem that runs on the RTL and on the synthesized netlist.
`timescale 1ns / 1ps

module tb_mem_netlist;
  import nd_pkg::*;

  localparam logic [31:0] BaseL0 = DtcmBase + 32'h0100;
  localparam logic [31:0] BaseL1 = DtcmBase + 32'h0240;
  localparam logic [31:0] BaseL2 = DtcmBase + 32'h0388;
  localparam logic [31:0] BadAddr = DtcmBase + 32'h1f00;  // a word that no case stores to
  localparam logic [63:0] BadResult = {BadAddr, BadAddr};
  localparam int unsigned Timeout = 2000;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic ecc_fix;

  always #5 clk = ~clk;

  nd_lsu_if lsu ();
  nd_tcm_if dma ();
  nd_tcm_if dbg ();
  nd_ext_if ext ();

`ifdef ND_NETLIST
  nd_mem dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .core_rst_ni         (rst_n),
      .ecc_fix_o           (ecc_fix),
      .sb_empty_o          (),
      .mpu_cfg_i           ('0),
      .supervisor_i        (1'b1),
      .\lsu.r_valid        (lsu.r_valid),
      .\lsu.r_op           (lsu.r_op),
      .\lsu.r_syl          (lsu.r_syl),
      .\lsu.e1_wdata       (lsu.e1_wdata),
      .\lsu.en_e1          (lsu.en_e1),
      .\lsu.en_e2          (lsu.en_e2),
      .\lsu.en_e3          (lsu.en_e3),
      .\lsu.en_e4          (lsu.en_e4),
      .\lsu.en_c           (lsu.en_c),
      .\lsu.v_e1           (lsu.v_e1),
      .\lsu.v_e2           (lsu.v_e2),
      .\lsu.v_e3           (lsu.v_e3),
      .\lsu.v_e4           (lsu.v_e4),
      .\lsu.v_c            (lsu.v_c),
      .\lsu.v_w            (lsu.v_w),
      .\lsu.flush          (lsu.flush),
      .\lsu.c_ext_go       (lsu.c_ext_go),
      .\lsu.stall_e1       (lsu.stall_e1),
      .\lsu.stall_c        (lsu.stall_c),
      .\lsu.res_e4         (lsu.res_e4),
      .\lsu.rdy_e4         (lsu.rdy_e4),
      .\lsu.res_c          (lsu.res_c),
      .\lsu.exc_c          (lsu.exc_c),
      .\lsu.c_ext_pending  (lsu.c_ext_pending),
      .\lsu.c_ext_issued   (lsu.c_ext_issued),
      .\lsu.c_gen          (lsu.c_gen),
      .\lsu.third_req      (lsu.third_req),
      .\lsu.third_access   (lsu.third_access),
      .\lsu.third_slot     (lsu.third_slot),
      .\lsu.third_chk      (lsu.third_chk),
      .\lsu.third_valid    (lsu.third_valid),
      .\lsu.third_value    (lsu.third_value),
      .\lsu.w_store        (lsu.w_store),
      .\lsu.w_ptr          (lsu.w_ptr),
      .\lsu.sb_empty       (lsu.sb_empty),
      .\lsu.bank_stall     (lsu.bank_stall),
      .\lsu.store_ecc_err  (lsu.store_ecc_err),
      .\lsu.watch_cfg      (lsu.watch_cfg),
      .\lsu.c_watch        (lsu.c_watch),
      .\lsu.dbg_ptr_req    (lsu.dbg_ptr_req),
      .\lsu.dbg_ptr_we     (lsu.dbg_ptr_we),
      .\lsu.dbg_ptr_idx    (lsu.dbg_ptr_idx),
      .\lsu.dbg_ptr_wdata  (lsu.dbg_ptr_wdata),
      .\lsu.dbg_ptr_rdata  (lsu.dbg_ptr_rdata),
      .\lsu.dbg_ptr_double (lsu.dbg_ptr_double),
      .\dma.req            (dma.req),
      .\dma.we             (dma.we),
      .\dma.addr           (dma.addr),
      .\dma.wdata          (dma.wdata),
      .\dma.strb           (dma.strb),
      .\dma.gnt            (dma.gnt),
      .\dma.rsp_valid      (dma.rsp_valid),
      .\dma.rsp_rdata      (dma.rsp_rdata),
      .\dma.rsp_err        (dma.rsp_err),
      .\dbg_tcm.req        (dbg.req),
      .\dbg_tcm.we         (dbg.we),
      .\dbg_tcm.addr       (dbg.addr),
      .\dbg_tcm.wdata      (dbg.wdata),
      .\dbg_tcm.strb       (dbg.strb),
      .\dbg_tcm.gnt        (dbg.gnt),
      .\dbg_tcm.rsp_valid  (dbg.rsp_valid),
      .\dbg_tcm.rsp_rdata  (dbg.rsp_rdata),
      .\dbg_tcm.rsp_err    (dbg.rsp_err),
      .\ext.req            (ext.req),
      .\ext.we             (ext.we),
      .\ext.addr           (ext.addr),
      .\ext.size           (ext.size),
      .\ext.wdata          (ext.wdata),
      .\ext.strb           (ext.strb),
      .\ext.ack            (ext.ack),
      .\ext.rsp_valid      (ext.rsp_valid),
      .\ext.rsp_rdata      (ext.rsp_rdata),
      .\ext.rsp_err        (ext.rsp_err),
      .\ext.idle           (ext.idle)
  );
`else
  nd_mem dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .core_rst_ni (rst_n),
      .lsu         (lsu.lsu),
      .dma         (dma.mem),
      .dbg_tcm     (dbg.mem),
      .ext         (ext.host),
      .mpu_cfg_i   ('0),
      .supervisor_i(1'b1),
      .ecc_fix_o   (ecc_fix),
      .sb_empty_o  ()
  );
`endif

  // IDLE DMA, DEBUG AND EXTERNAL PORTS
  assign dma.req = 1'b0;
  assign dma.we = 1'b0;
  assign dma.addr = '0;
  assign dma.wdata = '0;
  assign dma.strb = '0;
  assign dbg.req = 1'b0;
  assign dbg.we = 1'b0;
  assign dbg.addr = '0;
  assign dbg.wdata = '0;
  assign dbg.strb = '0;
  assign ext.ack = 1'b0;
  assign ext.rsp_valid = 1'b0;
  assign ext.rsp_rdata = '0;
  assign ext.rsp_err = 1'b0;
  assign ext.idle = 1'b1;

  // RESULTS
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void check(logic ok, string what);
    checks++;
    if (ok !== 1'b1) begin
      errors++;
      $display("%0t ERROR %s", $time, what);
    end
  endfunction

  // BUNDLES
  typedef struct packed {
    logic                                valid;
    logic [31:0]                         id;
    lop_t [NumLslots-1:0]                op;
    logic [NumLslots-1:0][63:0]          wdata;
    logic [NumLslots-1:0][31:0]          expect_load;  // load data from the testbench memory model
    logic [NumLslots-1:0][GenValueW-1:0] right;        // {pointer, address} of each access
    logic                                expect_trap;
    logic [NumLslots-1:0][63:0]          res;
  } bundle_t;

  bundle_t prog_q[$];
  bundle_t r_b, e1_b, e2_b, e3_b, e4_b, c_b, w_b;
  int unsigned next_id = 1;

  // Words are stored by the test before they are loaded, so the model is a plain map.
  logic [31:0] model_word[logic [31:0]];

  function automatic lop_t op_nop();
    lop_t op;
    op = '0;
    op.valid = 1'b1;
    op.opcode = OpLnop;
    return op;
  endfunction

  function automatic lop_t op_word(lop_e opcode, logic [2:0] ptr, logic [15:0] offset);
    lop_t op;
    op = '0;
    op.valid = 1'b1;
    op.opcode = opcode;
    op.reg_idx = 6'd4;
    op.ptr = ptr;
    op.size = SizeW;
    op.uns = 1'b1;
    op.amode = AmOffset;
    op.offset = offset;
    op.wr_reg = opcode == OpLd;
    op.rd_reg = opcode == OpSt;
    return op;
  endfunction

  function automatic lop_t op_pseti(logic [2:0] idx, logic [31:0] value);
    lop_t op;
    op = '0;
    op.valid = 1'b1;
    op.opcode = OpPseti;
    op.kind = PkPtr;
    op.kind_idx = idx;
    op.imm32 = value;
    return op;
  endfunction

  // RAW SYLLABLES
  // The checkers decode the raw syllable again, so it is built from the same fields, as
  // the instruction set lays them out.
  function automatic logic [SylW-1:0] syllable(lop_t op, int unsigned slot);
    logic [SylW-1:0] syl = '0;
    syl[SlotLsb+:SlotIdW]   = ls_slot_code(slot);
    syl[OpcodeLsb+:OpcodeW] = OpcodeW'(op.opcode);
    if (op.opcode == OpPseti) begin
      syl[37:36] = op.kind;
      syl[35:33] = op.kind_idx;
      syl[31:0]  = op.imm32;
    end else if (op.opcode == OpLd || op.opcode == OpSt) begin
      syl[37:32] = op.reg_idx;
      syl[31:29] = op.ptr;
      syl[28:27] = op.size;
      syl[26]    = op.uns;
      syl[25:24] = op.amode;
      syl[23]    = op.circ;
      syl[22:20] = op.mod_idx;
      syl[15:0]  = op.offset;
    end
    return syl;
  endfunction

  function automatic logic [31:0] slot_base(int unsigned slot);
    return slot == 0 ? BaseL0 : slot == 1 ? BaseL1 : BaseL2;
  endfunction

  function automatic void push(lop_t op[NumLslots], logic [63:0] wdata[NumLslots]);
    bundle_t b;
    b = '0;
    b.valid = 1'b1;
    b.id = next_id++;
    for (int s = 0; s < NumLslots; s++) begin
      b.op[s] = op[s];
      b.wdata[s] = wdata[s];
      if (op[s].opcode == OpLd || op[s].opcode == OpSt)
        b.right[s] = {2{slot_base(s) + 32'(signed'(op[s].offset))}};
    end
    prog_q.push_back(b);
  endfunction

  // PIPELINE CONTROL AS THE CORE DRIVES IT
  // Every stage loads during reset, so the stage registers without a reset leave X. A
  // bundle at C with an unmarked generator mismatch is held there, and the case that
  // votes it discards it with vote_flush and pushes its replay.
  logic flush;
  logic vote_flush = 1'b0;
  logic hold_c;
  logic [NumLslots-1:0] mismatch;
  int unsigned traps = 0;
  int unsigned committed = 0;
  int unsigned stall_cycles = 0;
  cause_e last_cause;
  mcause_e last_mcause;
  logic [31:0] last_trap_id;
  logic third_req = 1'b0;
  logic [LsIdxW-1:0] third_access = '0;
  logic [LsIdxW-1:0] third_slot = '0;
  logic third_chk = 1'b0;

  always_comb begin
    for (int s = 0; s < NumLslots; s++)
    mismatch[s] = lsu.c_gen[s].valid && lsu.c_gen[s].diff && !lsu.c_gen[s].agu_err &&
          !lsu.c_gen[s].chk_err;
  end

  function automatic logic any_exc();
    logic found = 1'b0;
    for (int s = 0; s < NumLslots; s++) found |= lsu.exc_c[s].valid;
    return found;
  endfunction

  assign hold_c = c_b.valid && |mismatch;
  assign flush  = (c_b.valid && !hold_c && any_exc()) || vote_flush;
  for (genvar s = 0; s < NumLslots; s++) begin : g_drive
    assign lsu.r_op[s]  = r_b.valid ? r_b.op[s] : '0;
    assign lsu.r_syl[s] = r_b.valid ? syllable(r_b.op[s], s) : '0;
  end
  assign lsu.r_valid = r_b.valid;
  assign lsu.e1_wdata = e1_b.wdata;
  assign lsu.en_c = !rst_n || (!lsu.stall_c && !hold_c) || flush;
  assign lsu.en_e4 = lsu.en_c;
  assign lsu.en_e3 = lsu.en_c;
  assign lsu.en_e2 = lsu.en_c;
  assign lsu.en_e1 = !rst_n || (!lsu.stall_c && !hold_c && !lsu.stall_e1) || flush;
  assign lsu.v_e1 = e1_b.valid;
  assign lsu.v_e2 = e2_b.valid;
  assign lsu.v_e3 = e3_b.valid;
  assign lsu.v_e4 = e4_b.valid;
  assign lsu.v_c = c_b.valid;
  assign lsu.v_w = w_b.valid;
  assign lsu.flush = flush;
  assign lsu.watch_cfg = '0;
  assign lsu.dbg_ptr_req = 1'b0;
  assign lsu.dbg_ptr_we = 1'b0;
  assign lsu.dbg_ptr_idx = '0;
  assign lsu.dbg_ptr_wdata = '0;
  assign lsu.c_ext_go = c_b.valid && !flush && !hold_c;
  assign lsu.third_req = third_req;
  assign lsu.third_access = third_access;
  assign lsu.third_slot = third_slot;
  assign lsu.third_chk = third_chk;

  task automatic commit(bundle_t b);
    committed++;
    check(!b.expect_trap, $sformatf("bundle %0d committed, a machine check was expected", b.id));
    for (int s = 0; s < NumLslots; s++) begin
      if (b.op[s].opcode == OpLd) begin
        check(b.res[s][31:0] === b.expect_load[s], $sformatf(
              "bundle %0d L%0d load: got %h, expected %h", b.id, s, b.res[s][31:0], b.expect_load[s]
              ));
      end
      if (b.op[s].opcode == OpSt) begin
        check(lsu.w_store[s].valid === 1'b1 && lsu.w_store[s].addr === {b.right[s][31:3], 3'b000},
              $sformatf(
              "bundle %0d L%0d store: traced %b at %h, expected %h",
              b.id,
              s,
              lsu.w_store[s].valid,
              lsu.w_store[s].addr,
              b.right[s][31:0]
              ));
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      r_b  <= '0;
      e1_b <= '0;
      e2_b <= '0;
      e3_b <= '0;
      e4_b <= '0;
      c_b  <= '0;
      w_b  <= '0;
    end else begin
      bundle_t moving;
      if (w_b.valid) commit(w_b);
      if (lsu.stall_e1 === 1'b1) stall_cycles++;
      if (flush) begin
        if (!vote_flush) begin
          exc_t win;
          win = '0;
          for (int s = NumLslots - 1; s >= 0; s--) if (lsu.exc_c[s].valid) win = lsu.exc_c[s];
          traps++;
          last_cause   = win.cause;
          last_mcause  = win.mcause;
          last_trap_id = c_b.id;
          check(c_b.expect_trap, $sformatf(
                "bundle %0d trapped with cause %0d mcause %0d", c_b.id, win.cause, win.mcause));
          prog_q.delete();
        end
        r_b  <= '0;
        e1_b <= '0;
        e2_b <= '0;
        e3_b <= '0;
        e4_b <= '0;
        c_b  <= '0;
        w_b  <= '0;
      end else if (!lsu.stall_c && !hold_c) begin
        moving = c_b;
        moving.res = lsu.res_c;
        w_b  <= moving;
        c_b  <= e4_b;
        e4_b <= e3_b;
        e3_b <= e2_b;
        if (!lsu.stall_e1) begin
          e2_b <= e1_b;
          e1_b <= r_b;
          r_b  <= prog_q.size() != 0 ? prog_q.pop_front() : '0;
        end else begin
          e2_b <= '0;
        end
      end else begin
        w_b <= '0;
      end
    end
  end

  // CONTROL OUTPUTS KNOWN
  // Checked on every cycle from the second clock after reset ends. The exception records are
  // checked only while C holds a live bundle. A bubble that E2 loads behind a held E1 copies
  // E1's record, and its load check reads a raw-data register without a reset, so the netlist
  // shows X there where the RTL does not. Such cycles are counted and printed.
  logic [1:0] out_of_reset_q = '0;
  int unsigned bubble_x_cycles = 0;

  always @(posedge clk) begin
    out_of_reset_q <= {out_of_reset_q[0], rst_n};
    if (out_of_reset_q[1] && rst_n) begin
      check(!$isunknown(
            {
              lsu.stall_e1,
              lsu.stall_c,
              lsu.rdy_e4,
              lsu.c_ext_pending,
              lsu.sb_empty,
              lsu.bank_stall,
              lsu.store_ecc_err,
              lsu.third_valid,
              dma.gnt,
              dma.rsp_valid,
              ext.req,
              ecc_fix
            }
            ), $sformatf(
            "a control output is unknown: stall %b%b rdy %b pend %b sb %b bank %b ecc %b third %b dma %b%b ext %b fix %b",
            lsu.stall_e1,
            lsu.stall_c,
            lsu.rdy_e4,
            lsu.c_ext_pending,
            lsu.sb_empty,
            lsu.bank_stall,
            lsu.store_ecc_err,
            lsu.third_valid,
            dma.gnt,
            dma.rsp_valid,
            ext.req,
            ecc_fix
            ));
      for (int s = 0; s < NumLslots; s++) begin
        check(!$isunknown({lsu.w_store[s].valid, lsu.w_ptr[s].valid}), $sformatf(
              "L%0d: store or pointer trace valid unknown", s));
        if (c_b.valid) begin
          check(!$isunknown({lsu.exc_c[s].valid, lsu.c_gen[s].valid, lsu.c_gen[s].diff}), $sformatf(
                "bundle %0d at C, L%0d: exception %b generators %b diff %b",
                c_b.id,
                s,
                lsu.exc_c[s].valid,
                lsu.c_gen[s].valid,
                lsu.c_gen[s].diff
                ));
        end else if ($isunknown(lsu.exc_c[s].valid)) begin
          bubble_x_cycles++;
        end
      end
    end
  end

  // FORCING ONE GENERATOR
  // Generator 2l+g is the AGU (g 0) or the checker (g 1) of slot l. The checker of slot l
  // generates the access of slot l-1 mod 3. The RTL forces the generator's result net, the
  // netlist the output port of its kept instance.
  logic [63:0] force_value;

  task automatic gen_force(int unsigned generator, logic [63:0] value);
    force_value = value;
`ifdef ND_NETLIST
    unique case (generator)
      0: force dut.\g_lslot[0].u_lsu.u_agu .result_o = force_value;
      1: force dut.\g_lslot[0].u_lsu.u_chk .result_o = force_value;
      2: force dut.\g_lslot[1].u_lsu.u_agu .result_o = force_value;
      3: force dut.\g_lslot[1].u_lsu.u_chk .result_o = force_value;
      4: force dut.\g_lslot[2].u_lsu.u_agu .result_o = force_value;
      default: force dut.\g_lslot[2].u_lsu.u_chk .result_o = force_value;
    endcase
`else
    unique case (generator)
      0: force dut.g_lslot[0].u_lsu.u_agu.result = force_value;
      1: force dut.g_lslot[0].u_lsu.u_chk.result = force_value;
      2: force dut.g_lslot[1].u_lsu.u_agu.result = force_value;
      3: force dut.g_lslot[1].u_lsu.u_chk.result = force_value;
      4: force dut.g_lslot[2].u_lsu.u_agu.result = force_value;
      default: force dut.g_lslot[2].u_lsu.u_chk.result = force_value;
    endcase
`endif
  endtask

  task automatic gen_release(int unsigned generator);
`ifdef ND_NETLIST
    unique case (generator)
      0: release dut.\g_lslot[0].u_lsu.u_agu .result_o;
      1: release dut.\g_lslot[0].u_lsu.u_chk .result_o;
      2: release dut.\g_lslot[1].u_lsu.u_agu .result_o;
      3: release dut.\g_lslot[1].u_lsu.u_chk .result_o;
      4: release dut.\g_lslot[2].u_lsu.u_agu .result_o;
      default: release dut.\g_lslot[2].u_lsu.u_chk .result_o;
    endcase
`else
    unique case (generator)
      0: release dut.g_lslot[0].u_lsu.u_agu.result;
      1: release dut.g_lslot[0].u_lsu.u_chk.result;
      2: release dut.g_lslot[1].u_lsu.u_agu.result;
      3: release dut.g_lslot[1].u_lsu.u_chk.result;
      4: release dut.g_lslot[2].u_lsu.u_agu.result;
      default: release dut.g_lslot[2].u_lsu.u_chk.result;
    endcase
`endif
  endtask

  // SEQUENCING HELPERS
  function automatic logic pipe_empty();
    return !(r_b.valid || e1_b.valid || e2_b.valid || e3_b.valid || e4_b.valid || c_b.valid ||
             w_b.valid);
  endfunction

  task automatic wait_idle(string label);
    int unsigned cycles = 0;
    while ((prog_q.size() != 0 || !pipe_empty() || lsu.sb_empty !== 1'b1) && cycles < Timeout) begin
      @(posedge clk);
      cycles++;
    end
    check(cycles < Timeout, $sformatf("%s: no progress for %0d cycles", label, Timeout));
    repeat (3) @(posedge clk);
  endtask

  task automatic wait_at(logic [31:0] id, bit at_c);
    int unsigned cycles = 0;
    while (!(at_c ? (c_b.valid && c_b.id == id) : (e1_b.valid && e1_b.id == id)) &&
           cycles < Timeout) begin
      @(negedge clk);
      cycles++;
    end
    check(cycles < Timeout, $sformatf("bundle %0d never reached %s", id, at_c ? "C" : "E1"));
  endtask

  task automatic store_word(int unsigned slot, logic [15:0] offset, logic [31:0] data);
    lop_t op[NumLslots];
    logic [63:0] wdata[NumLslots];
    for (int s = 0; s < NumLslots; s++) begin
      op[s] = op_nop();
      wdata[s] = '0;
    end
    op[slot] = op_word(OpSt, 3'(slot), offset);
    wdata[slot] = {32'h0, data};
    push(op, wdata);
    model_word[slot_base(slot)+offset] = data;
  endtask

  function automatic logic [31:0] push_load(int unsigned slot, logic [15:0] offset,
                                            logic [NumGenKinds-1:0] marks);
    lop_t op[NumLslots];
    logic [63:0] wdata[NumLslots];
    for (int s = 0; s < NumLslots; s++) begin
      op[s] = op_nop();
      wdata[s] = '0;
    end
    op[slot] = op_word(OpLd, 3'(slot), offset);
    op[slot].agu_err = marks[GenAgu];
    op[slot].chk_err = marks[GenChk];
    push(op, wdata);
    prog_q[$].expect_load[slot] = model_word[slot_base(slot)+offset];
    return prog_q[$].id;
  endfunction

  // CASES
  // Generator g of access l: the AGU of slot l or the checker in slot chk_slot(l). The
  // load's first attempt must reach C with the mismatch and both copies, be held there and
  // leave the third to the AGU of the remaining slot, whose value must be the right one two
  // cycles after the request. The attempt is discarded and replayed with the losing
  // generator marked, and the replay must load the stored word from the other copy. A
  // stuck generator still differs in the replay, which is reported but not held.
  function automatic int unsigned generator_of(int unsigned access, int unsigned kind);
    return kind == GenAgu ? 2 * access : 2 * int'(chk_slot(LsIdxW'(access))) + 1;
  endfunction

  task automatic case_vote(int unsigned access, int unsigned kind, logic [15:0] offset, bit stuck);
    int unsigned errors_at_start = errors;
    int unsigned traps_before = traps;
    int unsigned generator = generator_of(access, kind);
    int unsigned remaining = chk_slot(chk_slot(LsIdxW'(access)));
    logic [NumGenKinds-1:0] marks = '0;
    logic [GenValueW-1:0] right;
    logic [GenValueW-1:0] seen_agu;
    logic [GenValueW-1:0] seen_chk;
    logic [31:0] id;
    string what = $sformatf(
        "%s on generator %0d (access L%0d)", stuck ? "stuck-at" : "flip", generator, access
    );

    id = push_load(access, offset, marks);
    right = prog_q[$].right[access];
    wait_at(id, 1'b0);
    gen_force(generator, BadResult);
    if (!stuck) begin
      @(negedge clk);
      gen_release(generator);
    end
    wait_at(id, 1'b1);
    seen_agu = lsu.c_gen[access].agu_value;
    seen_chk = lsu.c_gen[access].chk_value;
    check(lsu.c_gen[access].valid && lsu.c_gen[access].diff && hold_c, $sformatf(
          "%s: at C valid %b diff %b", what, lsu.c_gen[access].valid, lsu.c_gen[access].diff));
    check(
        (kind == GenAgu ? seen_agu : seen_chk) === BadResult &&
          (kind == GenAgu ? seen_chk : seen_agu) === right,
        $sformatf("%s: AGU copy %h, checker copy %h, right %h", what, seen_agu, seen_chk, right));

    // third generation in the remaining slot's AGU
    @(negedge clk);
    third_access = LsIdxW'(access);
    third_slot = LsIdxW'(remaining);
    third_chk = 1'b0;
    third_req = 1'b1;
    @(negedge clk);
    third_req = 1'b0;
    check(lsu.third_valid !== 1'b1, $sformatf("%s: third answered after one cycle", what));
    @(negedge clk);
    check(lsu.third_valid === 1'b1 && lsu.third_value === right, $sformatf(
          "%s: third valid %b value %h, right %h", what, lsu.third_valid, lsu.third_value, right));
    check(c_b.valid && c_b.id == id, $sformatf("%s: the voted bundle left C", what));

    // discard and replay with the outvoted copy marked
    vote_flush = 1'b1;
    @(negedge clk);
    vote_flush = 1'b0;
    marks[kind] = 1'b1;
    id = push_load(access, offset, marks);
    wait_at(id, 1'b1);
    check(
        lsu.c_gen[access].valid && lsu.c_gen[access].diff === stuck &&
          lsu.c_gen[access].agu_err === marks[GenAgu] &&
          lsu.c_gen[access].chk_err === marks[GenChk] && !hold_c,
        $sformatf(
        "%s: replay at C valid %b diff %b marks %b%b",
        what,
        lsu.c_gen[access].valid,
        lsu.c_gen[access].diff,
        lsu.c_gen[access].chk_err,
        lsu.c_gen[access].agu_err
        ));
    wait_idle("replay");
    if (stuck) gen_release(generator);
    check(traps == traps_before, $sformatf("%s: %0d traps", what, traps - traps_before));
    if (errors == errors_at_start) $display("%0t PASS %s voted and replayed", $time, what);
    else $display("%0t FAIL %s", $time, what);
  endtask

  // TEST SEQUENCE
  initial begin
    int unsigned seed;
    lop_t op[NumLslots];
    logic [63:0] wdata[NumLslots];
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (6) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    for (int s = 0; s < NumLslots; s++) begin
      op[s] = op_pseti(3'(s), slot_base(s));
      wdata[s] = '0;
    end
    push(op, wdata);
    for (int i = 0; i < 6; i++) begin
      for (int s = 0; s < NumLslots; s++) store_word(s, 16'(8 * i + 4 * (s % 2)), $urandom);
    end
    for (int s = 0; s < NumLslots; s++) void'(push_load(s, 16'(4 * (s % 2)), '0));
    wait_idle("setup");
    check(traps == 0 && committed > 20, $sformatf(
          "setup: %0d committed, %0d traps", committed, traps));

    for (int access = 0; access < NumLslots; access ++) begin
      for (int kind = 0; kind < NumGenKinds; kind++) begin
        case_vote(access, kind, 16'(8 + 8 * kind + 4 * (access % 2)), 1'b0);
        case_vote(access, kind, 16'(24 + 8 * kind + 4 * (access % 2)), 1'b1);
      end
    end

    $display("%0d checks, %0d errors, %0d bundles committed, %0d traps, %0d E1 stall cycles",
             checks, errors, committed, traps, stall_cycles);
    $display("%0d cycles with an unknown exception record on a bubble at C", bubble_x_cycles);
    if (errors != 0) $error("tb_mem_netlist: %0d errors", errors);
    $finish;
  end

endmodule
