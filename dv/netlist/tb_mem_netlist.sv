// Address-generator fault test of nd_mem that runs on the RTL and on the synthesized netlist.
`timescale 1ns / 1ps

module tb_mem_netlist;
  import nd_pkg::*;

  localparam logic [31:0] BaseL0 = DtcmBase + 32'h0100;
  localparam logic [31:0] BaseL1 = DtcmBase + 32'h0240;
  localparam logic [63:0] BadResult = 64'hffff_ffff_ffff_fff0;  // outside the DTCM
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
    logic             valid;
    logic [31:0]      id;
    lop_t [1:0]       op;
    logic [1:0][63:0] wdata;
    logic [1:0][31:0] expect_load;  // load data from the testbench memory model
    logic             expect_trap;
    logic [1:0][63:0] res;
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

  function automatic void push(lop_t op0, lop_t op1, logic [63:0] data0 = '0,
                               logic [63:0] data1 = '0);
    bundle_t b;
    b = '0;
    b.valid = 1'b1;
    b.id = next_id++;
    b.op[0] = op0;
    b.op[1] = op1;
    b.wdata[0] = data0;
    b.wdata[1] = data1;
    prog_q.push_back(b);
  endfunction

  function automatic logic [31:0] slot_base(int unsigned slot);
    return slot == 0 ? BaseL0 : BaseL1;
  endfunction

  // PIPELINE CONTROL AS THE CORE DRIVES IT
  // Every stage loads during reset, so the stage registers without a reset leave X.
  logic flush;
  int unsigned traps = 0;
  int unsigned committed = 0;
  int unsigned stall_cycles = 0;
  cause_e last_cause;
  mcause_e last_mcause;
  logic [31:0] last_trap_id;

  assign flush = c_b.valid && (lsu.exc_c[0].valid || lsu.exc_c[1].valid);
  assign lsu.r_valid = r_b.valid;
  assign lsu.r_op = r_b.valid ? r_b.op : '0;
  assign lsu.e1_wdata = e1_b.wdata;
  assign lsu.en_c = !rst_n || !lsu.stall_c || flush;
  assign lsu.en_e4 = lsu.en_c;
  assign lsu.en_e3 = lsu.en_c;
  assign lsu.en_e2 = lsu.en_c;
  assign lsu.en_e1 = !rst_n || (!lsu.stall_c && !lsu.stall_e1) || flush;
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
  assign lsu.c_ext_go = c_b.valid && !flush;

  task automatic commit(bundle_t b);
    committed++;
    check(!b.expect_trap, $sformatf("bundle %0d committed, a machine check was expected", b.id));
    for (int s = 0; s < 2; s++) begin
      if (b.op[s].opcode == OpLd) begin
        check(b.res[s][31:0] === b.expect_load[s], $sformatf(
              "bundle %0d L%0d load: got %h, expected %h", b.id, s, b.res[s][31:0], b.expect_load[s]
              ));
      end
      if (b.op[s].opcode == OpSt) begin
        check(lsu.w_store[s].valid === 1'b1, $sformatf("bundle %0d L%0d store not traced", b.id, s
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
        exc_t win;
        win = lsu.exc_c[0].valid ? lsu.exc_c[0] : lsu.exc_c[1];
        traps++;
        last_cause   = win.cause;
        last_mcause  = win.mcause;
        last_trap_id = c_b.id;
        check(c_b.expect_trap, $sformatf(
              "bundle %0d trapped with cause %0d mcause %0d", c_b.id, win.cause, win.mcause));
        r_b  <= '0;
        e1_b <= '0;
        e2_b <= '0;
        e3_b <= '0;
        e4_b <= '0;
        c_b  <= '0;
        w_b  <= '0;
        prog_q.delete();
      end else if (!lsu.stall_c) begin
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
              lsu.w_store[0].valid,
              lsu.w_store[1].valid,
              lsu.w_ptr[0].valid,
              lsu.w_ptr[1].valid,
              dma.gnt,
              dma.rsp_valid,
              ext.req,
              ecc_fix
            }
            ), $sformatf(
            "a control output is unknown: stall %b%b rdy %b pend %b sb %b bank %b ecc %b store %b%b ptr %b%b dma %b%b ext %b fix %b",
            lsu.stall_e1,
            lsu.stall_c,
            lsu.rdy_e4,
            lsu.c_ext_pending,
            lsu.sb_empty,
            lsu.bank_stall,
            lsu.store_ecc_err,
            lsu.w_store[0].valid,
            lsu.w_store[1].valid,
            lsu.w_ptr[0].valid,
            lsu.w_ptr[1].valid,
            dma.gnt,
            dma.rsp_valid,
            ext.req,
            ecc_fix
            ));
      if (c_b.valid) begin
        check(
            !$isunknown({lsu.exc_c[0].valid, lsu.exc_c[1].valid}), $sformatf(
            "bundle %0d at C: exception valid %b%b", c_b.id, lsu.exc_c[0].valid, lsu.exc_c[1].valid
            ));
      end else if ($isunknown({lsu.exc_c[0].valid, lsu.exc_c[1].valid})) begin
        bubble_x_cycles++;
      end
    end
  end

  // FORCING ONE ADDRESS-GENERATOR COPY
  // The RTL forces the copy's internal result net, the netlist the output port of its kept
  // instance, which is the net that the comparator reads.
  logic [63:0] force_value;

  task automatic agu_force(int unsigned slot, int unsigned copy, logic [63:0] value);
    force_value = value;
`ifdef ND_NETLIST
    unique case ({
      slot[0], copy[0]
    })
      2'b00:   force dut.\g_lslot[0].u_lsu.g_agu[0].u_agu .result_o = force_value;
      2'b01:   force dut.\g_lslot[0].u_lsu.g_agu[1].u_agu .result_o = force_value;
      2'b10:   force dut.\g_lslot[1].u_lsu.g_agu[0].u_agu .result_o = force_value;
      default: force dut.\g_lslot[1].u_lsu.g_agu[1].u_agu .result_o = force_value;
    endcase
`else
    unique case ({
      slot[0], copy[0]
    })
      2'b00:   force dut.g_lslot[0].u_lsu.g_agu[0].u_agu.result = force_value;
      2'b01:   force dut.g_lslot[0].u_lsu.g_agu[1].u_agu.result = force_value;
      2'b10:   force dut.g_lslot[1].u_lsu.g_agu[0].u_agu.result = force_value;
      default: force dut.g_lslot[1].u_lsu.g_agu[1].u_agu.result = force_value;
    endcase
`endif
  endtask

  task automatic agu_release(int unsigned slot, int unsigned copy);
`ifdef ND_NETLIST
    unique case ({
      slot[0], copy[0]
    })
      2'b00:   release dut.\g_lslot[0].u_lsu.g_agu[0].u_agu .result_o;
      2'b01:   release dut.\g_lslot[0].u_lsu.g_agu[1].u_agu .result_o;
      2'b10:   release dut.\g_lslot[1].u_lsu.g_agu[0].u_agu .result_o;
      default: release dut.\g_lslot[1].u_lsu.g_agu[1].u_agu .result_o;
    endcase
`else
    unique case ({
      slot[0], copy[0]
    })
      2'b00:   release dut.g_lslot[0].u_lsu.g_agu[0].u_agu.result;
      2'b01:   release dut.g_lslot[0].u_lsu.g_agu[1].u_agu.result;
      2'b10:   release dut.g_lslot[1].u_lsu.g_agu[0].u_agu.result;
      default: release dut.g_lslot[1].u_lsu.g_agu[1].u_agu.result;
    endcase
`endif
  endtask

  function automatic logic [63:0] agu_value(int unsigned slot, int unsigned copy);
`ifdef ND_NETLIST
    unique case ({
      slot[0], copy[0]
    })
      2'b00:   return dut.\g_lslot[0].u_lsu.g_agu[0].u_agu .result_o;
      2'b01:   return dut.\g_lslot[0].u_lsu.g_agu[1].u_agu .result_o;
      2'b10:   return dut.\g_lslot[1].u_lsu.g_agu[0].u_agu .result_o;
      default: return dut.\g_lslot[1].u_lsu.g_agu[1].u_agu .result_o;
    endcase
`else
    unique case ({
      slot[0], copy[0]
    })
      2'b00:   return dut.g_lslot[0].u_lsu.g_agu[0].u_agu.result_o;
      2'b01:   return dut.g_lslot[0].u_lsu.g_agu[1].u_agu.result_o;
      2'b10:   return dut.g_lslot[1].u_lsu.g_agu[0].u_agu.result_o;
      default: return dut.g_lslot[1].u_lsu.g_agu[1].u_agu.result_o;
    endcase
`endif
  endfunction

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

  task automatic wait_in_e1(logic [31:0] id);
    int unsigned cycles = 0;
    while (!(e1_b.valid && e1_b.id == id) && cycles < Timeout) begin
      @(negedge clk);
      cycles++;
    end
    check(cycles < Timeout, $sformatf("bundle %0d never reached E1", id));
  endtask

  task automatic store_word(int unsigned slot, logic [15:0] offset, logic [31:0] data);
    lop_t op[2];
    logic [63:0] wdata[2];
    op[0] = op_nop();
    op[1] = op_nop();
    wdata[0] = '0;
    wdata[1] = '0;
    op[slot] = op_word(OpSt, 3'(slot), offset);
    wdata[slot] = {32'h0, data};
    push(op[0], op[1], wdata[0], wdata[1]);
    model_word[slot_base(slot)+offset] = data;
  endtask

  function automatic logic [31:0] push_load(int unsigned slot, logic [15:0] offset,
                                            logic expect_trap);
    lop_t op[2];
    op[0] = op_nop();
    op[1] = op_nop();
    op[slot] = op_word(OpLd, 3'(slot), offset);
    push(op[0], op[1]);
    prog_q[$].expect_load[slot] = model_word[slot_base(slot)+offset];
    prog_q[$].expect_trap = expect_trap;
    return prog_q[$].id;
  endfunction

  // CASES
  // One-cycle flip on one copy: the slot must hold E1 for a retry, the other copy must not
  // follow the forced value, and the load must return the stored word without a trap.
  task automatic case_flip(int unsigned slot, int unsigned copy, logic [15:0] offset);
    int unsigned errors_at_start = errors;
    int unsigned traps_before = traps;
    logic [31:0] id;
    id = push_load(slot, offset, 1'b0);
    push(op_nop(), op_nop());
    wait_in_e1(id);
    agu_force(slot, copy, BadResult);
    #1;
    check(agu_value(slot, 1 - copy) !== BadResult, $sformatf(
          "L%0d copy %0d follows the force on copy %0d", slot, 1 - copy, copy));
    check(lsu.stall_e1 === 1'b1, $sformatf("L%0d copy %0d flip: E1 not held for a retry", slot, copy
          ));
    @(negedge clk);
    agu_release(slot, copy);
    check(e1_b.valid && e1_b.id == id, $sformatf("L%0d copy %0d flip: bundle left E1", slot, copy));
    wait_idle("flip");
    check(traps == traps_before, $sformatf("L%0d copy %0d flip raised a trap", slot, copy));
    check(committed != 0, "nothing committed");
    if (errors == errors_at_start) begin
      $display("%0t PASS flip on L%0d copy %0d retried", $time, slot, copy);
    end else begin
      $display("%0t FAIL flip on L%0d copy %0d", $time, slot, copy);
    end
  endtask

  // Persistent force on one copy: the retry mismatches again and the bundle takes a machine
  // check (McAgu). A clean load afterwards shows that the slot recovers.
  task automatic case_stuck(int unsigned slot, int unsigned copy, logic [15:0] offset);
    int unsigned errors_at_start = errors;
    int unsigned traps_before = traps;
    logic [31:0] id;
    id = push_load(slot, offset, 1'b1);
    wait_in_e1(id);
    agu_force(slot, copy, BadResult);
    repeat (8) @(negedge clk);
    agu_release(slot, copy);
    wait_idle("stuck");
    check(traps == traps_before + 1, $sformatf(
          "L%0d copy %0d stuck: %0d traps, expected 1", slot, copy, traps - traps_before));
    check(last_cause == CauseMcheck && last_mcause == McAgu && last_trap_id == id, $sformatf(
          "L%0d copy %0d stuck: cause %0d mcause %0d on bundle %0d",
          slot,
          copy,
          last_cause,
          last_mcause,
          last_trap_id
          ));
    void'(push_load(slot, offset, 1'b0));
    wait_idle("after stuck");
    if (errors == errors_at_start) begin
      $display("%0t PASS stuck-at on L%0d copy %0d gave a machine check", $time, slot, copy);
    end else begin
      $display("%0t FAIL stuck-at on L%0d copy %0d", $time, slot, copy);
    end
  endtask

  // TEST SEQUENCE
  initial begin
    int unsigned seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (6) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    push(op_pseti(3'd0, BaseL0), op_pseti(3'd1, BaseL1));
    for (int i = 0; i < 4; i++) begin
      store_word(0, 16'(8 * i), $urandom);
      store_word(1, 16'(8 * i + 4), $urandom);
    end
    void'(push_load(0, 16'h0, 1'b0));
    void'(push_load(1, 16'h4, 1'b0));
    wait_idle("setup");
    check(traps == 0 && committed > 10, $sformatf(
          "setup: %0d committed, %0d traps", committed, traps));

    case_flip(0, 0, 16'h08);
    case_flip(0, 1, 16'h10);
    case_flip(1, 0, 16'h0c);
    case_flip(1, 1, 16'h14);
    case_stuck(0, 0, 16'h18);
    case_stuck(1, 1, 16'h1c);

    $display("%0d checks, %0d errors, %0d bundles committed, %0d traps, %0d E1 stall cycles",
             checks, errors, committed, traps, stall_cycles);
    $display("%0d cycles with an unknown exception record on a bubble at C", bubble_x_cycles);
    if (errors != 0) $error("tb_mem_netlist: %0d errors", errors);
    $finish;
  end

endmodule
