// DMA accesses timed against a core load, a buffered store, a debug TCM write and fetch.
module tb_meet_dma
  import nd_pkg::*;
(
    input logic clk_i
);

  // A load listed in the trace this many edges after the B handshake of a
  // DMA write read its bank after the write landed, so it must see the write.
  localparam int unsigned LoadLag = 4;

  // ITCM writes of the fetch test wait at most this many cycles more than
  // the quickest of them.
  localparam int unsigned ItcmWait = 8;

  // A DMA or debug request is aged after this many lost cycles.
  localparam int unsigned ArbiterLoss = 8;

  // SETTINGS
  // +MEET_LOAD=ADDR,TRIGGER,LOAD,REG[,debug]
  //     after the jth commit of TRIGGER, a DMA write of doubleword ADDR
  //     j % 16 cycles later. The load at LOAD (a doubleword load into REG) must
  //     return the old or the new doubleword whole while the write is in
  //     flight, and the new one from LoadLag edges after its response. With
  //     debug the write is a TCMDATA write of the low word.
  // +MEET_STBUF=ADDR,TRIGGER,N
  //     after the jth commit of TRIGGER, which stores to ADDR, a DMA read
  //     (j even) or write (j odd, every other one of bytes 4 and 5 alone) of
  //     ADDR j % 8 cycles later. The read must see the store, and the
  //     program's later load the write on top. At least N accesses must
  //     wait on a buffered store.
  // +MEET_STBUF=ADDR,TRIGGER,N,STORE,SPAN,MEETS[,debug]
  //     TRIGGER is a bundle some cycles ahead of STORE, the bundle that
  //     stores to ADDR. The access of pass j starts (j / 4) % SPAN cycles
  //     after the line of TRIGGER in the trace and is a DMA read (j even),
  //     full write
  //     (j % 4 == 1) or narrow write of bytes 5:2 (j % 4 == 3), or with debug
  //     a TCMDATA read (j even) or write of the low word. Its first cycle at
  //     the DTCM arbiter is counted from the commit of STORE. Each outcome
  //     must be one that Requests on one resource allows, and every access
  //     kind must reach the arbiter at least MEETS times in the commit cycle
  //     and MEETS times in the cycle the store enters the buffer.
  // +MEET_DEBUG=ADDR,PASSES
  //     a debug TCM write of the low word of doubleword ADDR and a DMA write
  //     of it, the DMA from six cycles ahead to six cycles behind, with four
  //     strobe patterns. Each write must land whole, in either order. When
  //     both request one DTCM bank, the DMA must go first unless only the
  //     debug request is aged, and neither may lose more than ArbiterLoss
  //     cycles in a row (one more for debug).
  // +MEET_ITCM=PATCH,TRIGGER,SYNC
  //     after the jth commit of TRIGGER, a DMA write j cycles later gives
  //     the bundle at PATCH (two arithmetic syllables) the immediate
  //     0x100 + j. The write must be answered before the SYNC bundle at
  //     SYNC commits, and the program then runs the new bundle.
  bit load_enable = 1'b0;
  logic [31:0] load_addr;
  logic [31:0] load_trigger;
  logic [31:0] load_pc;
  int unsigned load_reg;
  bit load_debug = 1'b0;
  bit stbuf_enable = 1'b0;
  logic [31:0] stbuf_addr;
  logic [31:0] stbuf_trigger;
  int unsigned stbuf_min = 0;
  bit stbuf_sweep = 1'b0;
  logic [31:0] stbuf_store;
  int unsigned stbuf_span = 8;
  int unsigned stbuf_meets = 0;
  bit stbuf_debug = 1'b0;
  bit debug_enable = 1'b0;
  logic [31:0] debug_addr;
  int unsigned debug_passes = 0;
  bit itcm_enable = 1'b0;
  logic [31:0] itcm_patch;
  logic [31:0] itcm_trigger;
  logic [31:0] itcm_sync;

  initial begin
    string spec;
    if ($value$plusargs("MEET_LOAD=%s", spec)) begin
      load_enable = 1'b1;
      load_addr = tb_pkg::next_field(spec).atohex();
      load_trigger = tb_pkg::next_field(spec).atohex();
      load_pc = tb_pkg::next_field(spec).atohex();
      load_reg = tb_pkg::next_field(spec).atoi();
      load_debug = tb_pkg::next_field(spec) == "debug";
    end
    if ($value$plusargs("MEET_STBUF=%s", spec)) begin
      stbuf_enable = 1'b1;
      stbuf_addr = tb_pkg::next_field(spec).atohex();
      stbuf_trigger = tb_pkg::next_field(spec).atohex();
      stbuf_min = tb_pkg::next_field(spec).atoi();
      if (spec != "") begin
        stbuf_sweep = 1'b1;
        stbuf_store = tb_pkg::next_field(spec).atohex();
        stbuf_span  = tb_pkg::next_field(spec).atoi();
        stbuf_meets = tb_pkg::next_field(spec).atoi();
        stbuf_debug = tb_pkg::next_field(spec) == "debug";
        if (stbuf_span == 0) $fatal(1, "meet: +MEET_STBUF needs a SPAN of at least one cycle");
      end
    end
    if ($value$plusargs("MEET_DEBUG=%s", spec)) begin
      debug_enable = 1'b1;
      debug_addr   = tb_pkg::next_field(spec).atohex();
      debug_passes = tb_pkg::next_field(spec).atoi();
    end
    if ($value$plusargs("MEET_ITCM=%s", spec)) begin
      itcm_enable = 1'b1;
      itcm_patch = tb_pkg::next_field(spec).atohex();
      itcm_trigger = tb_pkg::next_field(spec).atohex();
      itcm_sync = tb_pkg::next_field(spec).atohex();
    end
  end

  // EDGES AND TRIGGERS
  // The trace seen at a falling edge is stepped by the model at the next
  // rising edge, so a trigger waits for that edge before it counts cycles,
  // and for the falling edge after it when it reads what the step wrote.
  int unsigned edge_count = 0;

  always @(posedge clk_i) edge_count++;

  function automatic logic [63:0] merge(logic [63:0] base, logic [63:0] data, logic [7:0] strb);
    for (int lane = 0; lane < 8; lane++) if (strb[lane]) base[8*lane+:8] = data[8*lane+:8];
    return base;
  endfunction

  // LOAD AGAINST A DMA WRITE
  bit load_window = 1'b0;  // a write is in flight, or has just been answered
  int unsigned load_close = 0;  // first edge at which the window is shut
  logic [63:0] load_old;
  logic [63:0] load_new;
  int unsigned load_writes = 0;
  int unsigned load_triggers = 0;
  int unsigned loads_old = 0;
  int unsigned loads_new = 0;
  int unsigned loads_after = 0;

  // TCMADDR is set ahead of each pass, so that the sweep times the TCMDATA
  // write alone.
  task automatic load_tcm_addr();
    logic error;
    bit   timeout;
    tb_top.u_apb.write(12'h100, load_addr & 32'h3fffc, error, timeout);
    tb_pkg::check(!error && !timeout, "meet: TCMADDR write refused");
  endtask

  initial begin
    wait (load_enable && load_debug && tb_top.running);
    load_tcm_addr();
  end

  task automatic load_write(int unsigned pass);
    logic [1:0] resp;
    logic error;
    bit timeout;
    repeat (pass % 16) @(posedge clk_i);
    load_old = tb_pkg::nd_model_mem_read(load_addr);
    load_new = {load_debug ? load_old[63:32] : $urandom(), $urandom()};
    load_window = 1'b1;
    load_close = '1;
    if (load_debug) begin
      tb_top.u_apb.write(12'h104, load_new[31:0], error, timeout);
      tb_pkg::check(
          !error && !timeout, $sformatf(
          "meet: debug write of %h gave pslverr %0b timeout %0b", load_addr, error, timeout));
      load_tcm_addr();
    end else begin
      tb_top.u_dma.write_word(load_addr, load_new, 8'hff, resp);
      tb_pkg::check(resp == 2'b00, $sformatf("meet: DMA write of %h answered %0d", load_addr, resp
                    ));
    end
    load_close = edge_count + LoadLag;
    load_writes++;
  endtask

  always @(negedge clk_i) begin
    trace_t trace;
    trace = tb_top.u_dut.u_core.trace;
    if (load_enable && tb_top.running && tb_top.rst_ni) begin
      if (load_window && edge_count + 1 >= load_close) begin
        tb_pkg::nd_model_mem_write(load_addr, load_new, 'hff);
        load_window = 1'b0;
      end
      if (trace.valid && trace.pc == load_pc) begin
        logic [63:0] value = 'x;
        for (int port = 0; port < NumWrPorts; port++) begin
          if (trace.reg_wr[port].valid && trace.reg_wr[port].addr == RegAddrW'(load_reg))
            value[31:0] = trace.reg_wr[port].data;
          if (trace.reg_wr[port].valid && trace.reg_wr[port].addr == RegAddrW'(load_reg + 1))
            value[63:32] = trace.reg_wr[port].data;
        end
        if (load_window) begin
          tb_pkg::check(value === load_old || value === load_new, $sformatf(
                        "meet: load at %h returned %h while the DMA wrote %h over %h",
                        load_pc,
                        value,
                        load_new,
                        load_old
                        ));
          if (value === load_new) begin
            tb_pkg::nd_model_mem_write(load_addr, load_new, 'hff);
            loads_new++;
          end else begin
            loads_old++;
          end
        end else if (load_writes > 0) begin
          loads_after++;
        end
      end
      if (trace.valid && trace.pc == load_trigger) begin
        automatic int unsigned pass = load_triggers;
        load_triggers++;
        fork
          begin
            @(posedge clk_i);
            load_write(pass);
          end
        join_none
      end
    end
  end

  // STORE BUFFER AGAINST A DMA ACCESS
  int unsigned stbuf_triggers = 0;
  int unsigned stbuf_reads = 0;
  int unsigned stbuf_writes = 0;
  int unsigned stbuf_waits = 0;

  function automatic longint unsigned dma_blocked();
    return tb_top.u_dut.u_mem.u_dtcm.u_bank_monitor.counts.dma_blocked;
  endfunction

  task automatic stbuf_access(int unsigned pass);
    logic [63:0] data;
    logic [63:0] expected;
    logic [1:0] resp;
    longint unsigned blocked;
    repeat (pass % 8) @(posedge clk_i);
    blocked = dma_blocked();
    if (pass % 2 == 0) begin
      expected = tb_pkg::nd_model_mem_read(stbuf_addr);
      tb_top.u_dma.read_word(stbuf_addr, data, resp);
      tb_pkg::check(
          resp == 2'b00 && data == expected, $sformatf(
          "meet: DMA read of %h after the store gave %h, expected %h", stbuf_addr, data, expected));
      stbuf_reads++;
    end else begin
      automatic logic [7:0] strb = pass % 4 == 1 ? 8'hff : 8'h30;
      data = {$urandom(), $urandom()};
      tb_top.u_dma.write_word(stbuf_addr, data, strb, resp);
      tb_pkg::check(resp == 2'b00, $sformatf(
                    "meet: DMA write of %h after the store answered %0d", stbuf_addr, resp));
      tb_pkg::nd_model_mem_write(stbuf_addr, data, 32'(strb));
      stbuf_writes++;
    end
    if (dma_blocked() != blocked) stbuf_waits++;
  endtask

  always @(negedge clk_i) begin
    trace_t trace;
    trace = tb_top.u_dut.u_core.trace;
    if (stbuf_enable && tb_top.running && tb_top.rst_ni && trace.valid &&
        trace.pc == stbuf_trigger) begin
      automatic int unsigned pass = stbuf_triggers;
      stbuf_triggers++;
      fork
        begin
          @(posedge clk_i);
          if (stbuf_sweep) begin
            stbuf_meet(pass);
          end else begin
            @(negedge clk_i);
            stbuf_access(pass);
          end
        end
      join_none
    end
  end

  // SWEEP OVER THE COMMIT OF THE STORE
  // A store is listed in the trace at W, so it committed in the cycle before
  // its line and enters the buffer in the cycle of the line.
  localparam int unsigned MeetKinds = 3;  // read, full write, narrow write
  localparam int MeetFirst = -6;  // offsets from the commit that are counted
  localparam int MeetLast = 6;
  localparam logic [7:0] NarrowStrobe = 8'h3c;  // across both words, two bytes of the store

  int unsigned stbuf_stores = 0;
  int unsigned store_cycles[int unsigned];
  logic [7:0] store_strobes[int unsigned];
  int unsigned stbuf_done = 0;
  int unsigned stbuf_held = 0;
  int unsigned stbuf_met[MeetKinds][MeetLast-MeetFirst+1];
  int unsigned stbuf_outside = 0;  // accesses that reached the arbiter outside the counted offsets
  int unsigned reads_old = 0;
  int unsigned reads_new = 0;
  int unsigned writes_under = 0;  // the store landed on top of the access
  int unsigned writes_over = 0;
  int unsigned writes_commit_under = 0;
  int unsigned writes_commit_over = 0;

  bit access_armed = 1'b0;
  int access_arrival;
  bit access_blocked;

  function automatic string kind_name(int kind);
    if (kind == 0) return stbuf_debug ? "debug read" : "DMA read";
    if (kind == 1) return stbuf_debug ? "debug write" : "DMA write";
    return "narrow DMA write";
  endfunction

  // store of the pass
  always @(negedge clk_i) begin
    trace_t trace;
    trace = tb_top.u_dut.u_core.trace;
    if (stbuf_enable && stbuf_sweep && tb_top.running && tb_top.rst_ni && trace.valid &&
        trace.pc == stbuf_store) begin
      automatic logic [7:0] strb = '0;
      for (int slot = 0; slot < NumLslots; slot++)
      if (trace.store[slot].valid && trace.store[slot].addr == {stbuf_addr[31:3], 3'b000})
        strb |= trace.store[slot].strb;
      tb_pkg::check(strb != '0, $sformatf(
                    "meet: the bundle at %h stored nothing to %h", stbuf_store, stbuf_addr));
      store_cycles[stbuf_stores]  = edge_count;
      store_strobes[stbuf_stores] = strb;
      stbuf_stores++;
    end
  end

  // first cycle of the access at the arbiter
  // The bus models drive at the falling edge, so the requests are sampled at
  // the rising edge that ends their cycle. A counter of its own keeps the
  // cycle number free of the race with edge_count.
  int unsigned cycles_ended = 0;

  always @(posedge clk_i) begin
    if (access_armed) begin
      automatic bit request;
      automatic bit blocked;
      automatic nd_lsu_pkg::dword_t dword;
      if (stbuf_debug) begin
        request = tb_top.u_dut.u_mem.u_dtcm.dbg_req_i;
        blocked = tb_top.u_dut.u_mem.u_dtcm.dbg_block_i;
        dword   = tb_top.u_dut.u_mem.u_dtcm.dbg_dword_i;
      end else begin
        request = tb_top.u_dut.u_mem.u_dtcm.dma_req_i;
        blocked = tb_top.u_dut.u_mem.u_dtcm.dma_block_i;
        dword   = tb_top.u_dut.u_mem.u_dtcm.dma_dword_i;
      end
      if (request && dword == nd_lsu_pkg::dword_t'(stbuf_addr >> 3)) begin
        if (access_arrival < 0) access_arrival = int'(cycles_ended);
        if (blocked) access_blocked = 1'b1;
      end
    end
    cycles_ended++;
  end

  task automatic stbuf_tcm_addr();
    logic error;
    bit   timeout;
    tb_top.u_apb.write(12'h100, stbuf_addr & 32'h3fffc, error, timeout);
    tb_pkg::check(!error && !timeout, "meet: TCMADDR write refused");
  endtask

  initial begin
    wait (stbuf_enable && stbuf_sweep && stbuf_debug && tb_top.running);
    stbuf_tcm_addr();
  end

  task automatic stbuf_meet(int unsigned pass);
    int unsigned delay = (pass / 4) % stbuf_span;
    int kind = stbuf_debug ? int'(pass % 2) : (pass % 4 == 3 ? 2 : int'(pass % 2));
    logic [7:0] strb = kind == 2 ? NarrowStrobe : stbuf_debug ? 8'h0f : 8'hff;
    logic [63:0] data = {$urandom(), $urandom()};
    logic [63:0] old;
    logic [63:0] stored;
    logic [63:0] got;
    logic [63:0] access_last;
    logic [63:0] store_last;
    logic [1:0] resp = 2'b00;
    logic [31:0] word;
    logic error = 1'b0;
    bit timeout = 1'b0;
    int offset;
    string name;
    string what;

    // The store of this pass is still ahead, so the model holds the old word.
    old = tb_pkg::nd_model_mem_read(stbuf_addr);
    repeat (delay) @(posedge clk_i);

    access_arrival = -1;
    access_blocked = 1'b0;
    access_armed   = 1'b1;
    if (stbuf_debug) begin
      if (kind == 0) tb_top.u_apb.read(12'h104, word, error, timeout);
      else tb_top.u_apb.write(12'h104, data[31:0], error, timeout);
    end else if (kind == 0) begin
      tb_top.u_dma.read_word(stbuf_addr, got, resp);
    end else begin
      tb_top.u_dma.write_word(stbuf_addr, data, strb, resp);
    end
    access_armed = 1'b0;
    if (stbuf_debug) begin
      got = {old[63:32], word};
      stbuf_tcm_addr();
    end

    // Wait for the model to step the store.
    wait (stbuf_stores > pass);
    @(posedge clk_i);
    @(negedge clk_i);
    stored = tb_pkg::nd_model_mem_read(stbuf_addr);
    offset = access_arrival - (int'(store_cycles[pass]) - 1);
    name = kind_name(kind);
    what = $sformatf(
        "meet: pass %0d, %s of %h reached the arbiter %0d cycles from the commit",
        pass,
        name,
        stbuf_addr,
        offset
    );
    tb_pkg::check(access_arrival >= 0, $sformatf("%s, never seen at the arbiter", what));
    tb_pkg::check(resp == 2'b00 && !error && !timeout, $sformatf(
                  "%s, answered %0d, pslverr %0b, timeout %0b", what, resp, error, timeout));

    if (kind == 0) begin
      // A read that reaches the arbiter once the store is at W must see it.
      // TCMDATA returns the low word alone.
      logic [63:0] seen = stbuf_debug ? 64'h0000_0000_ffff_ffff : '1;
      if (offset >= 1)
        tb_pkg::check((got & seen) == (stored & seen), $sformatf(
                      "%s, read %h, expected the store's %h over %h", what, got, stored, old));
      else
        tb_pkg::check((got & seen) == (old & seen) || (got & seen) == (stored & seen), $sformatf(
                      "%s, read %h, expected %h or %h", what, got, old, stored));
      if ((got & seen) == (stored & seen)) reads_new++;
      else if ((got & seen) == (old & seen)) reads_old++;
    end else begin
      // A write that reaches the arbiter once the store is at W lands on top.
      access_last = merge(stored, data, strb);
      store_last  = merge(merge(old, data, strb), stored, store_strobes[pass]);
      tb_top.u_dma.read_word(stbuf_addr, got, resp);
      tb_pkg::check(resp == 2'b00, $sformatf("%s, read back answered %0d", what, resp));
      if (offset >= 1)
        tb_pkg::check(got == access_last, $sformatf(
                      "%s, %h holds %h, expected %h with the write on top of the store",
                      what,
                      stbuf_addr,
                      got,
                      access_last
                      ));
      else
        tb_pkg::check(
            got == access_last || got == store_last, $sformatf(
            "%s, %h holds %h, expected %h or %h", what, stbuf_addr, got, access_last, store_last));
      if (access_last != store_last) begin
        if (got == access_last) writes_over++;
        if (got == store_last) writes_under++;
        if (offset == 0 && got == access_last) writes_commit_over++;
        if (offset == 0 && got == store_last) writes_commit_under++;
      end
      tb_pkg::nd_model_mem_write(stbuf_addr, got, 'hff);
    end

    if (access_blocked) what = {what, ", held by the store"};
    $display("%s, word %h", what, got);
    if (offset >= MeetFirst && offset <= MeetLast) stbuf_met[kind][offset-MeetFirst]++;
    else stbuf_outside++;
    if (access_blocked) stbuf_held++;
    stbuf_done++;
  endtask

  // DEBUG WRITE AGAINST A DMA WRITE
  // Both start from a rising edge, so the APB setup phase and the AW of the
  // DMA are seen offset edges apart.
  int unsigned debug_done = 0;
  int unsigned debug_first = 0;  // passes whose result shows the debug write first
  int unsigned dma_first = 0;

  localparam logic [7:0] Strobes[4] = '{8'hff, 8'h0f, 8'h03, 8'hf0};

  task automatic debug_pass(int unsigned pass);
    int offset = int'(pass % 13) - 6;
    logic [7:0] strb = Strobes[(pass/13)%4];
    logic [31:0] word = $urandom();
    logic [63:0] dma_data = {$urandom(), $urandom()};
    logic [63:0] old;
    logic [63:0] got;
    logic [63:0] debug_then_dma;
    logic [63:0] dma_then_debug;
    logic [1:0] resp;
    logic error;
    bit timeout;

    tb_top.u_apb.write(12'h100, debug_addr & 32'h3fffc, error, timeout);
    tb_pkg::check(!error && !timeout, "meet: TCMADDR write refused");
    @(posedge clk_i);
    old = tb_pkg::nd_model_mem_read(debug_addr);
    debug_then_dma = merge(merge(old, {32'h0, word}, 8'h0f), dma_data, strb);
    dma_then_debug = merge(merge(old, dma_data, strb), {32'h0, word}, 8'h0f);
    fork
      begin
        repeat (6) @(posedge clk_i);
        tb_top.u_apb.write(12'h104, word, error, timeout);
        tb_pkg::check(
            !error && !timeout, $sformatf(
            "meet: debug write of %h gave pslverr %0b timeout %0b", debug_addr, error, timeout));
      end
      begin
        repeat (6 + offset) @(posedge clk_i);
        tb_top.u_dma.write_word(debug_addr, dma_data, strb, resp);
        tb_pkg::check(resp == 2'b00, $sformatf(
                      "meet: DMA write of %h answered %0d", debug_addr, resp));
      end
    join
    tb_top.u_dma.read_word(debug_addr, got, resp);
    tb_pkg::check(resp == 2'b00 && (got == debug_then_dma || got == dma_then_debug), $sformatf(
                  "meet: pass %0d, %h reads %h after a debug write of %h and a DMA write of %h/%b %s",
                  pass,
                  debug_addr,
                  got,
                  word,
                  dma_data,
                  strb,
                  $sformatf(
                      "%0d cycles apart over %h", offset, old
                  )
                  ));
    if (debug_then_dma != dma_then_debug) begin
      if (got == debug_then_dma) debug_first++;
      if (got == dma_then_debug) dma_first++;
    end
    tb_pkg::nd_model_mem_write(debug_addr, got, 'hff);
    debug_done++;
  endtask

  // SAME BANK
  // The bank monitor in nd_dtcm sees the requests and grants of the cycle.
  // At the falling edge its runs hold the cycles lost before this one.
  int unsigned bank_meetings = 0;
  int unsigned debug_longest = 0;
  int unsigned dma_longest = 0;

  always @(negedge clk_i) begin
    if (debug_enable && tb_top.running && tb_top.rst_ni) begin
      automatic bit dma_ready = tb_top.u_dut.u_mem.u_dtcm.u_bank_monitor.dma_ready;
      automatic bit debug_ready = tb_top.u_dut.u_mem.u_dtcm.u_bank_monitor.debug_i;
      automatic bit dma_gnt = tb_top.u_dut.u_mem.u_dtcm.u_bank_monitor.dma_gnt_i;
      automatic bit debug_gnt = tb_top.u_dut.u_mem.u_dtcm.u_bank_monitor.debug_gnt_i;
      automatic int unsigned dma_run = tb_top.u_dut.u_mem.u_dtcm.u_bank_monitor.dma_run;
      automatic int unsigned debug_run = tb_top.u_dut.u_mem.u_dtcm.u_bank_monitor.debug_run;
      if (dma_run > dma_longest) dma_longest = dma_run;
      if (debug_run > debug_longest) debug_longest = debug_run;
      if (dma_ready && debug_ready && tb_top.u_dut.u_mem.u_dtcm.u_bank_monitor.dma_bank ==
          tb_top.u_dut.u_mem.u_dtcm.u_bank_monitor.debug_bank_i) begin
        bank_meetings++;
        if (debug_gnt)
          tb_pkg::check(debug_run >= ArbiterLoss && dma_run < ArbiterLoss, $sformatf(
                        "meet: debug granted ahead of the DMA on one bank, lost runs %0d and %0d",
                        debug_run,
                        dma_run
                        ));
      end
    end
  end

  initial begin
    if (debug_enable) begin
      wait (tb_top.running && tb_top.u_monitor.commits > 20);
      tb_top.u_apb.max_gap   = 0;
      tb_top.u_dma.max_delay = 0;
      for (int unsigned pass = 0; pass < debug_passes; pass++) debug_pass(pass);
    end
  end

  // ITCM PATCH AGAINST FETCH
  int unsigned itcm_triggers = 0;
  int unsigned itcm_writes = 0;
  int unsigned itcm_fastest = '1;
  int unsigned itcm_slowest = 0;
  int unsigned patched_runs = 0;

  // The immediate sits in bits 24:7 of each syllable, and the bundle may
  // start at any parcel of the first doubleword.
  function automatic logic [191:0] with_immediate(logic [191:0] line, int unsigned start,
                                                  logic [17:0] value);
    for (int syllable = 0; syllable < 2; syllable++) line[8*start+48*syllable+7+:18] = value;
    return line;
  endfunction

  task automatic itcm_write(int unsigned pass);
    tb_pkg::burst_data_t data;
    tb_pkg::burst_strb_t strb;
    logic [191:0] line;
    logic [31:0] base = {itcm_patch[31:3], 3'b000};
    logic [1:0] resp;
    int unsigned start;
    bit ok;
    repeat (pass) @(posedge clk_i);
    for (int beat = 0; beat < 3; beat++) begin
      line[64*beat+:64] = tb_pkg::nd_model_mem_read(base + 32'(8 * beat));
      strb[beat] = 8'hff;
    end
    line = with_immediate(line, int'(itcm_patch[2:0]), 18'(32'h100 + pass));
    for (int beat = 0; beat < 3; beat++) data[beat] = line[64*beat+:64];
    start = edge_count;
    tb_top.u_dma.write_burst(base, 3, 3'd3, data, strb, resp, ok);
    tb_pkg::check(ok && resp == 2'b00, $sformatf(
                  "meet: DMA write of the bundle at %h answered %0d", itcm_patch, resp));
    if (edge_count - start < itcm_fastest) itcm_fastest = edge_count - start;
    if (edge_count - start > itcm_slowest) itcm_slowest = edge_count - start;
    for (int beat = 0; beat < 3; beat++)
      tb_pkg::nd_model_mem_write(base + 32'(8 * beat), data[beat], 'hff);
    itcm_writes++;
  endtask

  always @(negedge clk_i) begin
    trace_t trace;
    trace = tb_top.u_dut.u_core.trace;
    if (itcm_enable && tb_top.running && tb_top.rst_ni && trace.valid) begin
      if (trace.pc == itcm_sync)
        tb_pkg::check(itcm_writes == itcm_triggers, $sformatf(
                      "meet: SYNC at %h committed with %0d of %0d DMA writes answered",
                      itcm_sync,
                      itcm_writes,
                      itcm_triggers
                      ));
      if (trace.pc == itcm_patch) patched_runs++;
      if (trace.pc == itcm_trigger) begin
        automatic int unsigned pass = itcm_triggers;
        itcm_triggers++;
        fork
          begin
            @(posedge clk_i);
            itcm_write(pass);
          end
        join_none
      end
    end
  end

  // END OF TEST
  always @(posedge tb_top.traffic_stop) begin
    if (load_enable) begin
      $display("meet: %0d %s writes against the load, %0d loads in flight saw the old word, %s",
               load_writes, load_debug ? string'("debug") : string'("DMA"), loads_old,
               $sformatf("%0d the new one, %0d loads after them", loads_new, loads_after));
      tb_pkg::check(load_writes == load_triggers && load_writes > 0, $sformatf(
                    "meet: %0d of %0d writes against the load done", load_writes, load_triggers));
      tb_pkg::check(loads_old > 0 && loads_new > 0, $sformatf(
                    "meet: loads during the writes saw the old word %0d times, the new %0d times",
                    loads_old,
                    loads_new
                    ));
    end
    if (stbuf_enable && stbuf_sweep) begin
      for (int kind = 0; kind < (stbuf_debug ? 2 : MeetKinds); kind++) begin
        automatic int unsigned at_commit = stbuf_met[kind][-MeetFirst];
        automatic int unsigned at_entry = stbuf_met[kind][1-MeetFirst];
        automatic string name = kind_name(kind);
        automatic string line = "";
        for (int offset = MeetFirst; offset <= MeetLast; offset++)
        line = {line, $sformatf(" %0d", stbuf_met[kind][offset-MeetFirst])};
        $display("meet: %s passes by offset from the commit, %0d to %0d:%s", name, MeetFirst,
                 MeetLast, line);
        tb_pkg::check(at_commit >= stbuf_meets && at_entry >= stbuf_meets, $sformatf(
                      "meet: %s met the commit %0d times and the entry %0d times, expected %0d",
                      name,
                      at_commit,
                      at_entry,
                      stbuf_meets
                      ));
      end
      $display("meet: %0d reads saw the old word, %0d the store, %0d writes landed on top, %s",
               reads_old, reads_new, writes_over,
               $sformatf(
                   "%0d under it (at the commit %0d and %0d), %0d held by the store, %0d outside",
                   writes_under, writes_commit_over, writes_commit_under, stbuf_held,
                   stbuf_outside));
      tb_pkg::check(stbuf_done == stbuf_triggers && stbuf_triggers > 0, $sformatf(
                    "meet: %0d of %0d accesses against the store done", stbuf_done, stbuf_triggers
                    ));
      tb_pkg::check(stbuf_held >= stbuf_min, $sformatf(
                    "meet: %0d accesses held by the store, expected %0d", stbuf_held, stbuf_min));
      tb_pkg::check(writes_commit_over > 0 && writes_commit_under > 0, $sformatf(
                    "meet: writes at the commit landed on top %0d times and under %0d times",
                    writes_commit_over,
                    writes_commit_under
                    ));
    end else if (stbuf_enable) begin
      $display("meet: %0d DMA reads and %0d writes after a store, %0d waited on it", stbuf_reads,
               stbuf_writes, stbuf_waits);
      tb_pkg::check(stbuf_reads + stbuf_writes == stbuf_triggers && stbuf_triggers > 0, $sformatf(
                    "meet: %0d of %0d DMA accesses after a store done",
                    stbuf_reads + stbuf_writes,
                    stbuf_triggers
                    ));
      tb_pkg::check(
          stbuf_waits >= stbuf_min, $sformatf(
          "meet: %0d DMA accesses waited on a buffered store, expected %0d", stbuf_waits, stbuf_min
          ));
    end
    if (debug_enable) begin
      $display("meet: %0d debug and DMA writes met, %0d show the debug write first, %0d the DMA",
               debug_done, debug_first, dma_first);
      $display("meet: %0d cycles with debug and DMA on one bank, longest lost runs %0d and %0d",
               bank_meetings, debug_longest, dma_longest);
      tb_pkg::check(bank_meetings > 0, "meet: debug and DMA never requested one bank together");
      tb_pkg::check(dma_longest <= ArbiterLoss && debug_longest <= ArbiterLoss + 1, $sformatf(
                    "meet: DMA lost %0d cycles in a row, debug %0d", dma_longest, debug_longest));
      tb_pkg::check(debug_done == debug_passes, $sformatf(
                    "meet: %0d of %0d debug and DMA passes done", debug_done, debug_passes));
      tb_pkg::check(
          debug_first > 0 && dma_first > 0, $sformatf(
          "meet: the sweep never crossed, debug first %0d, DMA first %0d", debug_first, dma_first));
    end
    if (itcm_enable) begin
      $display("meet: %0d ITCM writes in %0d to %0d cycles, %0d runs of the patched bundle",
               itcm_writes, itcm_fastest, itcm_slowest, patched_runs);
      tb_pkg::check(
          itcm_writes == itcm_triggers && patched_runs == itcm_triggers && itcm_writes > 0,
          $sformatf(
          "meet: %0d ITCM writes, %0d triggers, %0d patched runs",
          itcm_writes,
          itcm_triggers,
          patched_runs
          ));
      tb_pkg::check(itcm_slowest <= itcm_fastest + ItcmWait, $sformatf(
                    "meet: an ITCM write took %0d cycles, %0d more than the quickest",
                    itcm_slowest,
                    itcm_slowest - itcm_fastest
                    ));
    end
  end

endmodule

bind tb_top tb_meet_dma u_meet_dma (.clk_i(clk_i));
