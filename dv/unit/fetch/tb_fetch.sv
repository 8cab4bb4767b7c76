`timescale 1ns / 1ps

module tb_fetch;
  import nd_pkg::*;

  localparam int unsigned ItcmTop = 32'h1_0000;
  localparam int unsigned DataBase = 32'hC000;  // DMA write traffic stays above this
  localparam int unsigned MaxWait = 8;
  localparam int unsigned DbgMaxWait = 10;  // 8 lost cycles, an aged DMA grant and its merge

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n;
  logic core_rst_n = 1'b1;  // the soft reset, ANDed with rst_n as at the top
  logic ecc_fix;

  always #1.5625 clk = ~clk;

  nd_fetch_if fif ();
  nd_tcm_if dif ();
  nd_tcm_if dbg_port ();

  // MPU SETTINGS
  // exec_top is the first address without execute permission in the model.
  nd_mpu_pkg::mpu_cfg_t mpu_cfg = '0;
  logic user_mode = 1'b0;
  int unsigned exec_top = ItcmTop;

  nd_fetch dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .core_rst_ni (rst_n && core_rst_n),
      .fetch       (fif),
      .dma         (dif),
      .dbg_tcm     (dbg_port),
      .mpu_cfg_i   (mpu_cfg),
      .supervisor_i(!user_mode),
      .ecc_fix_o   (ecc_fix)
  );

  // RESULTS
  int n_pass = 0;
  int n_fail = 0;
  int mismatches = 0;
  string scenario = "";

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
      $display("PASS %s: %s", scenario, what);
    end else begin
      n_fail++;
      $display("FAIL %s: %s", scenario, what);
    end
  endfunction

  function automatic void note_mismatch(input string what);
    mismatches++;
    if (mismatches <= 12) begin
      $display("MISMATCH %s at %0t: %s", scenario, $time, what);
    end
  endfunction

  // PROGRAM DESCRIPTION AND MEMORY IMAGE
  // image holds what the testbench wrote through the DMA port; want holds the program
  // before it is written. Words with injected errors are tracked by byte address / 4.
  byte unsigned image[ItcmTop];
  byte unsigned want[ItcmTop];
  int bundle_len[int unsigned];
  int word_err[int unsigned];  // 1 single, 2 double
  bit ecc_split[int unsigned];  // bundle starts made by a stop bit under a double error
  int unsigned inj_word[$];
  logic [RamDataW-1:0] inj_orig[$];
  int inj_kind[$];
  int fixes_expected = 0;
  int fixes_seen = 0;

  function automatic logic [SylW-1:0] image_syl(input int unsigned addr);
    logic [SylW-1:0] s;
    for (int b = 0; b < 6; b++) begin
      s[8*b+:8] = image[(addr+b)%ItcmTop];
    end
    return s;
  endfunction

  // Places one bundle of len syllables at pc in want and in the bundle table.
  function automatic void place_bundle(input int unsigned pc, input int len);
    logic [SylW-1:0] s;
    for (int k = 0; k < len; k++) begin
      s = SylW'({$urandom(), $urandom()});
      s[StopBit] = (k == len - 1);
      for (int b = 0; b < 6; b++) begin
        if (pc + 6 * k + b < ItcmTop) want[pc+6*k+b] = s[8*b+:8];
      end
    end
    bundle_len[pc] = len;
  endfunction

  function automatic int unsigned place_run(input int unsigned pc, input int count,
                                            input int min_len, input int max_len);
    for (int i = 0; i < count; i++) begin
      int len = min_len + int'($urandom_range(max_len - min_len));
      place_bundle(pc, len);
      pc += 6 * len;
    end
    return pc;
  endfunction

  // BACKDOOR TO THE MACROS
  // Used to inject bit errors and to check repairs, never to load programs.
  function automatic logic [RamDataW-1:0] bd_read(input int w, input int line);
    case (w)
      0: return dut.u_itcm.g_bank[0].u_ram.mem_q[line];
      1: return dut.u_itcm.g_bank[1].u_ram.mem_q[line];
      2: return dut.u_itcm.g_bank[2].u_ram.mem_q[line];
      3: return dut.u_itcm.g_bank[3].u_ram.mem_q[line];
      4: return dut.u_itcm.g_bank[4].u_ram.mem_q[line];
      5: return dut.u_itcm.g_bank[5].u_ram.mem_q[line];
      6: return dut.u_itcm.g_bank[6].u_ram.mem_q[line];
      default: return dut.u_itcm.g_bank[7].u_ram.mem_q[line];
    endcase
  endfunction

  task automatic bd_write(input int w, input int line, input logic [RamDataW-1:0] v);
    case (w)
      0: dut.u_itcm.g_bank[0].u_ram.mem_q[line] = v;
      1: dut.u_itcm.g_bank[1].u_ram.mem_q[line] = v;
      2: dut.u_itcm.g_bank[2].u_ram.mem_q[line] = v;
      3: dut.u_itcm.g_bank[3].u_ram.mem_q[line] = v;
      4: dut.u_itcm.g_bank[4].u_ram.mem_q[line] = v;
      5: dut.u_itcm.g_bank[5].u_ram.mem_q[line] = v;
      6: dut.u_itcm.g_bank[6].u_ram.mem_q[line] = v;
      default: dut.u_itcm.g_bank[7].u_ram.mem_q[line] = v;
    endcase
  endtask

  // Flips one bit (kind 1) or two bits (kind 2) of the 32-bit word at byte address addr.
  task automatic inject(input int unsigned addr, input int kind);
    int unsigned word = addr / 4;
    int w = int'(word % 8);
    int line = int'(word / 8);
    logic [RamDataW-1:0] v = bd_read(w, line);
    int b0 = int'($urandom_range(RamDataW - 1));
    int b1 = (b0 + 1 + int'($urandom_range(RamDataW - 2))) % RamDataW;
    inj_word.push_back(word);
    inj_orig.push_back(v);
    inj_kind.push_back(kind);
    v[b0] = ~v[b0];
    if (kind == 2) begin
      v[b1] = ~v[b1];
    end
    bd_write(w, line, v);
    word_err[word] = kind;
    if (kind == 1) begin
      fixes_expected++;
    end
  endtask

  // Syllable as fetch decodes it. The decoder passes the stored data bits of an
  // uncorrectable word unchanged, so a double error can move a stop bit.
  function automatic logic [SylW-1:0] fetched_syl(input int unsigned addr);
    logic [SylW-1:0] s;
    for (int b = 0; b < 6; b++) begin
      int unsigned a = (addr + b) % ItcmTop;
      int unsigned word = a / 4;
      if (word_err.exists(word) && word_err[word] == 2) begin
        s[8*b+:8] = bd_read(int'(word % 8), int'(word / 8)) [8*(a%4)+:8];
      end else begin
        s[8*b+:8] = image[a];
      end
    end
    return s;
  endfunction

  function automatic bit double_error_in(input int unsigned lo, input int unsigned hi);
    for (int unsigned word = lo / 4; word <= (hi - 1) / 4; word++) begin
      if (word_err.exists(word) && word_err[word] == 2) return 1;
    end
    return 0;
  endfunction

  function automatic int fetched_len(input int unsigned pc);
    for (int k = 0; k < 7; k++) begin
      if (fetched_syl(pc + 6 * k) [StopBit]) return k + 1;
    end
    return 7;
  endfunction

  // BTB MODEL
  bit m_btb_valid[64];
  int unsigned m_btb_tag[64];
  int unsigned m_btb_ctr[64];
  int unsigned m_btb_target[64];

  function automatic void btb_model_clear();
    for (int i = 0; i < 64; i++) begin
      m_btb_valid[i] = 0;
      m_btb_ctr[i]   = 0;
    end
  endfunction

  function automatic void btb_model_train(input int unsigned pc, input int unsigned target,
                                          input bit taken);
    int unsigned idx = (pc >> 1) % 64;
    int unsigned tag = (pc >> 7) % 512;
    if (pc >= ItcmTop || pc % 2 != 0) return;
    if (m_btb_valid[idx] && m_btb_tag[idx] == tag) begin
      if (taken) begin
        m_btb_target[idx] = target;
        if (m_btb_ctr[idx] < 3) m_btb_ctr[idx]++;
      end else if (m_btb_ctr[idx] > 0) begin
        m_btb_ctr[idx]--;
      end
    end else if (taken) begin
      m_btb_valid[idx] = 1;
      m_btb_tag[idx] = tag;
      m_btb_ctr[idx] = 2;
      m_btb_target[idx] = target;
    end
  endfunction

  function automatic bit btb_model_taken(input int unsigned pc, output int unsigned target);
    int unsigned idx = (pc >> 1) % 64;
    target = m_btb_target[idx];
    return pc < ItcmTop && m_btb_valid[idx] && m_btb_tag[idx] == (pc >> 7) % 512
        && m_btb_ctr[idx] >= 2;
  endfunction

  // FETCH MODEL
  int unsigned m_pc;
  int unsigned m_cnt[2];
  int unsigned m_start[2];
  int unsigned m_end[2];
  bit m_stopped;
  bit checking = 0;
  int accepted = 0;
  int accepted_cycle[$];
  int unsigned accepted_pc[$];
  int cross_seen[8];

  typedef struct {
    int unsigned pc;
    int unsigned seq_npc;
    int unsigned cnt0;
    int unsigned cnt1;
  } hist_t;
  hist_t hist[$];

  function automatic void model_reset(input int unsigned pc, input int unsigned c0,
                                      input int unsigned c1);
    m_pc = pc;
    m_cnt[0] = c0;
    m_cnt[1] = c1;
    m_stopped = 0;
  endfunction

  int cycle = 0;
  int redirect_cycle = 0;

  function automatic void check_bundle();
    int unsigned pc = m_pc;
    int n;
    bit fault;
    bit ecc;
    int unsigned c[2];
    bit back = 0;
    int unsigned back_pc = 0;
    int unsigned seq;
    int unsigned target;
    bit pred;
    int unsigned npc;
    hist_t h;

    accepted++;
    accepted_cycle.push_back(cycle);
    accepted_pc.push_back(fif.pc);
    if (m_stopped) begin
      note_mismatch($sformatf("bundle pc %h delivered after a fetch fault", fif.pc));
      return;
    end
    if (pc >= exec_top) begin
      n = 1;
      fault = 1;
    end else if (double_error_in(pc, pc + 42) || ecc_split.exists(pc)) begin
      n = fetched_len(pc);
      if (!bundle_len.exists(pc + 6 * n)) ecc_split[pc+6*n] = 1;
      fault = pc + 6 * n > exec_top;
      if (fault) n = 1;
    end else if (!bundle_len.exists(pc)) begin
      note_mismatch($sformatf("model pc %h is not a bundle of the program", pc));
      m_stopped = 1;
      return;
    end else begin
      n = bundle_len[pc];
      fault = pc + 6 * n > exec_top;
      if (fault) n = 1;
    end

    ecc = 0;
    if (!fault) begin
      for (int unsigned a = pc / 4; a <= (pc + 6 * n - 1) / 4; a++) begin
        if (word_err.exists(a) && word_err[a] == 2) ecc = 1;
      end
    end

    c[0] = m_cnt[0];
    c[1] = m_cnt[1];
    if (!fault) begin
      if (c[1] != 0 && pc == m_end[1]) begin
        c[1]--;
        if (c[1] != 0) begin
          back = 1;
          back_pc = m_start[1];
        end
      end
      if (!back && c[0] != 0 && pc == m_end[0]) begin
        c[0]--;
        if (c[0] != 0) begin
          back = 1;
          back_pc = m_start[0];
        end
      end
    end
    seq  = back ? back_pc : pc + 6 * n;
    pred = !fault && btb_model_taken(pc, target);
    npc  = pred ? target : seq;

    if (fif.pc != pc) note_mismatch($sformatf("pc %h, expected %h", fif.pc, pc));
    if (int'(fif.nsyl) != n)
      note_mismatch($sformatf("pc %h nsyl %0d, expected %0d", pc, fif.nsyl, n));
    if (fif.fetch_fault != fault)
      note_mismatch($sformatf("pc %h fetch_fault %b", pc, fif.fetch_fault));
    if (fif.ecc_err != ecc)
      note_mismatch($sformatf("pc %h ecc_err %b, expected %b", pc, fif.ecc_err, ecc));
    if (!fault && !ecc) begin
      for (int k = 0; k < n; k++) begin
        if (fif.syl[k] !== image_syl(pc + 6 * k)) begin
          note_mismatch($sformatf(
                        "pc %h syl[%0d] %h, expected %h", pc, k, fif.syl[k], image_syl(pc + 6 * k)
                        ));
        end
      end
    end
    if (fif.seq_npc != seq)
      note_mismatch($sformatf("pc %h seq_npc %h, expected %h", pc, fif.seq_npc, seq));
    if (fif.pred_taken != pred || fif.pred_npc != npc) begin
      note_mismatch($sformatf(
                    "pc %h pred %b %h, expected %b %h", pc, fif.pred_taken, fif.pred_npc, pred, npc
                    ));
    end
    if (fif.loop_cnt[0] != c[0] || fif.loop_cnt[1] != c[1]) begin
      note_mismatch($sformatf(
                    "pc %h loop_cnt %0d %0d, expected %0d %0d",
                    pc,
                    fif.loop_cnt[1],
                    fif.loop_cnt[0],
                    c[1],
                    c[0]
                    ));
    end

    if (!fault && (pc % 32) + 6 * n > 32) cross_seen[n]++;
    h.pc = pc;
    h.seq_npc = seq;
    h.cnt0 = c[0];
    h.cnt1 = c[1];
    hist.push_back(h);
    if (hist.size() > 32) void'(hist.pop_front());

    m_pc = npc;
    m_cnt[0] = c[0];
    m_cnt[1] = c[1];
    if (fault) m_stopped = 1;
  endfunction

  // CORE SIDE DRIVER
  int ready_pct = 100;
  bit redirect_req = 0;
  int unsigned redirect_pc_req;
  loop_redirect_t redirect_loop_req;

  // React table: when the bundle at key is accepted, a LOOP setup for the given loop is
  // resolved a few cycles later, as the core does at E1.
  int react_loop[int unsigned];
  int unsigned react_start[int unsigned];
  int unsigned react_end[int unsigned];
  int unsigned react_count[int unsigned];
  int react_delay = -1;
  int unsigned react_key;
  int unsigned react_cnt0;
  int unsigned react_cnt1;

  initial begin
    fif.ready = 1'b0;
    fif.redirect = 1'b0;
    fif.redirect_pc = '0;
    fif.redirect_loop = '0;
    fif.btb_train = 1'b0;
    fif.btb_pc = '0;
    fif.btb_target = '0;
    fif.btb_taken = 1'b0;
    fif.run = 1'b0;
  end

  always @(negedge clk) begin
    fif.ready <= ($urandom_range(99) < ready_pct);
    fif.redirect <= 1'b0;
    if (redirect_req) begin
      fif.redirect <= 1'b1;
      fif.redirect_pc <= redirect_pc_req;
      fif.redirect_loop <= redirect_loop_req;
      redirect_req = 0;
    end else if (react_delay == 0) begin
      loop_redirect_t r;
      int l;
      l = react_loop[react_key];
      r = '0;
      r.load_bounds[l] = 1'b1;
      r.start_pc[l] = react_start[react_key];
      r.end_pc[l] = react_end[react_key];
      r.count[0] = LoopCntW'(react_cnt0);
      r.count[1] = LoopCntW'(react_cnt1);
      r.count[l] = LoopCntW'(react_count[react_key]);
      fif.redirect <= 1'b1;
      fif.redirect_pc <= react_start[react_key];
      fif.redirect_loop <= r;
      react_delay = -1;
    end else if (react_delay > 0) begin
      react_delay--;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (rst_n && fif.redirect) begin
      redirect_cycle = cycle;
      m_pc = fif.redirect_pc;
      m_cnt[0] = fif.redirect_loop.count[0];
      m_cnt[1] = fif.redirect_loop.count[1];
      for (int l = 0; l < 2; l++) begin
        if (fif.redirect_loop.load_bounds[l]) begin
          m_start[l] = fif.redirect_loop.start_pc[l];
          m_end[l]   = fif.redirect_loop.end_pc[l];
        end
      end
      m_stopped = 0;
    end else if (rst_n && checking && fif.valid && fif.ready) begin
      int unsigned key;
      key = m_pc;
      check_bundle();
      if (react_loop.exists(key) && react_delay < 0 && !redirect_req) begin
        react_key   = key;
        react_delay = int'($urandom_range(3));
        react_cnt0  = fif.loop_cnt[0];
        react_cnt1  = fif.loop_cnt[1];
      end
    end
    if (rst_n && fif.btb_train) begin
      btb_model_train(fif.btb_pc, fif.btb_target, fif.btb_taken);
    end
  end

  task automatic redirect_to(input int unsigned pc, input loop_redirect_t r);
    @(negedge clk);
    redirect_pc_req = pc;
    redirect_loop_req = r;
    redirect_req = 1;
    @(negedge clk);
  endtask

  task automatic train(input int unsigned pc, input int unsigned target, input bit taken);
    @(negedge clk);
    fif.btb_train <= 1'b1;
    fif.btb_pc <= pc;
    fif.btb_target <= target;
    fif.btb_taken <= taken;
    @(negedge clk);
    fif.btb_train <= 1'b0;
  endtask

  // DMA REQUESTER
  typedef struct {
    bit we;
    int unsigned addr;
    logic [63:0] wdata;
    logic [7:0] strb;
  } dreq_t;

  typedef struct {
    bit we;
    logic [63:0] rdata;
    logic [7:0] keep;  // bytes of a read that are compared
    bit err;
    bit check_data;
  } drsp_t;

  dreq_t dma_queue[$];
  dreq_t dma_cur;
  drsp_t dma_expect[$];
  int dma_pct = 100;
  bit dma_active = 0;
  int dma_wait = 0;
  int dma_wait_max = 0;
  int dma_rsp_bad = 0;
  int dma_rsp_count = 0;
  int dma_overwritten = 0;

  initial begin
    dif.req = 1'b0;
    dif.we = 1'b0;
    dif.addr = '0;
    dif.wdata = '0;
    dif.strb = '0;
  end

  always @(negedge clk) begin
    if (!dma_active) begin
      if (rst_n && dma_queue.size() != 0 && $urandom_range(99) < dma_pct) begin
        dma_start();
      end else begin
        dif.req <= 1'b0;
      end
    end
  end

  // Drives the head of the queue, to be called at a falling edge.
  task automatic dma_start();
    dma_cur = dma_queue.pop_front();
    dif.req <= 1'b1;
    dif.we <= dma_cur.we;
    dif.addr <= dma_cur.addr;
    dif.wdata <= dma_cur.wdata;
    dif.strb <= dma_cur.strb;
    dma_active = 1;
  endtask

  // Applies a granted host access to the image. A debug read reports the words it strobes,
  // or both without strobes, and a DMA read both.
  function automatic drsp_t host_granted(input dreq_t r, input bit strobed_read);
    drsp_t e;
    bit part[2];
    bit suppress = 0;
    bit halves[2];
    r.addr = r.addr & ~32'h7;
    e.we = r.we;
    e.err = 0;
    e.check_data = 0;
    e.rdata = '0;
    e.keep = 8'hff;
    if (!r.we) begin
      for (int h = 0; h < 2; h++) begin
        int unsigned word = r.addr / 4 + h;
        halves[h] = !strobed_read || r.strb == 8'h00 || r.strb[4*h+:4] != 4'h0;
        if (!halves[h]) e.keep[4*h+:4] = 4'h0;
        if (halves[h] && word_err.exists(word) && word_err[word] == 2) e.err = 1;
      end
      for (int b = 0; b < 8; b++) e.rdata[8*b+:8] = image[r.addr+b];
      e.check_data = !e.err;
    end else begin
      for (int h = 0; h < 2; h++) begin
        int unsigned word = r.addr / 4 + h;
        part[h] = r.strb[4*h+:4] != 4'h0 && r.strb[4*h+:4] != 4'hf;
        if (part[h] && word_err.exists(word) && word_err[word] == 2) suppress = 1;
      end
      e.err = suppress;
      if (!suppress) begin
        for (int b = 0; b < 8; b++) begin
          if (r.strb[b]) image[r.addr+b] = r.wdata[8*b+:8];
        end
        for (int h = 0; h < 2; h++) begin
          int unsigned word = r.addr / 4 + h;
          if (r.strb[4*h+:4] != 4'h0 && word_err.exists(word)) begin
            // a full overwrite loses a pending single error, a merge corrects it
            if (!part[h] && word_err[word] == 1) begin
              fixes_expected--;
              dma_overwritten++;
            end
            word_err.delete(word);
          end
        end
      end
    end
    return e;
  endfunction

  function automatic void dma_granted();
    dma_expect.push_back(host_granted(dma_cur, 0));
  endfunction

  function automatic bit rsp_matches(input drsp_t e, input logic err, input logic [63:0] rdata);
    for (int b = 0; b < 8; b++) begin
      if (!e.keep[b]) begin
        e.rdata[8*b+:8] = 8'h00;
        rdata[8*b+:8]   = 8'h00;
      end
    end
    return err == e.err && (!e.check_data || rdata == e.rdata);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      dma_expect.delete();
      dma_active = 0;
      dif.req <= 1'b0;
      dma_wait = 0;
    end else begin
      if (dif.req && dif.gnt) begin
        if (!dma_active) note_mismatch("DMA grant without a request");
        dma_granted();
        dma_active = 0;
        dma_wait   = 0;
      end else if (dif.req) begin
        dma_wait++;
        if (dma_wait > dma_wait_max) dma_wait_max = dma_wait;
      end
      if (dif.rsp_valid) begin
        dma_rsp_count++;
        if (dma_expect.size() == 0) begin
          dma_rsp_bad++;
          note_mismatch("DMA response without a grant");
        end else begin
          drsp_t e;
          e = dma_expect.pop_front();
          if (!rsp_matches(e, dif.rsp_err, dif.rsp_rdata)) begin
            dma_rsp_bad++;
            note_mismatch($sformatf(
                          "DMA %s rsp err %b data %h, expected err %b data %h",
                          e.we ? "write" : "read",
                          dif.rsp_err,
                          dif.rsp_rdata,
                          e.err,
                          e.rdata
                          ));
          end
        end
      end
      if (ecc_fix) fixes_seen++;
    end
  end

  task automatic dma_write(input int unsigned addr, input logic [63:0] data,
                           input logic [7:0] strb);
    dreq_t r;
    r.we = 1;
    r.addr = addr;
    r.wdata = data;
    r.strb = strb;
    dma_queue.push_back(r);
  endtask

  task automatic dma_read(input int unsigned addr);
    dreq_t r;
    r.we = 0;
    r.addr = addr;
    r.wdata = '0;
    r.strb = '0;
    dma_queue.push_back(r);
  endtask

  task automatic dma_drain();
    int guard = 0;
    while ((dma_queue.size() != 0 || dma_active || dma_expect.size() != 0) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 200000) note_mismatch("DMA queue did not drain");
  endtask

  // Writes want[lo, hi) through the DMA port. Every fifth chunk goes as two partial writes,
  // which the ITCM serves as read-modify-writes.
  task automatic load_image(input int unsigned lo, input int unsigned hi);
    for (int unsigned a = lo & ~32'h7; a < hi; a += 8) begin
      logic [63:0] d;
      for (int b = 0; b < 8; b++) d[8*b+:8] = want[a+b];
      if ((a / 8) % 5 == 3) begin
        dma_write(a, d, 8'b0000_0111);
        dma_write(a, d, 8'b1111_1000);
      end else begin
        dma_write(a, d, 8'hff);
      end
    end
    dma_drain();
  endtask

  // Random DMA traffic: reads anywhere in the ITCM, writes above DataBase.
  bit traffic_on = 0;

  always @(negedge clk) begin
    if (traffic_on && rst_n && dma_queue.size() < 2 && $urandom_range(99) < 30) begin
      int unsigned addr;
      logic [7:0] strb;
      addr = $urandom_range(ItcmTop / 8 - 1) * 8;
      strb = 8'($urandom());
      if ($urandom_range(1) == 1) begin
        dma_read(addr);
      end else begin
        if ($urandom_range(2) == 0) strb = 8'hff;
        dma_write(DataBase + (addr % (ItcmTop - DataBase)), {$urandom(), $urandom()}, strb);
      end
    end
  end

  // DEBUG REQUESTER
  // The debug unit reads and writes one 32-bit word at a time. dbg_any_strb also sends
  // the DMA's strobe patterns, which the port must handle the same way.
  dreq_t dbg_queue[$];
  dreq_t dbg_cur;
  drsp_t dbg_expect[$];
  int dbg_pct = 100;
  bit dbg_active = 0;
  bit dbg_any_strb = 0;
  int dbg_wait = 0;
  int dbg_wait_max = 0;
  int dbg_rsp_bad = 0;
  int dbg_rsp_count = 0;
  int dbg_aged_grants = 0;

  initial begin
    dbg_port.req = 1'b0;
    dbg_port.we = 1'b0;
    dbg_port.addr = '0;
    dbg_port.wdata = '0;
    dbg_port.strb = '0;
  end

  always @(negedge clk) begin
    if (!dbg_active) begin
      if (rst_n && dbg_queue.size() != 0 && $urandom_range(99) < dbg_pct) begin
        dbg_start();
      end else begin
        dbg_port.req <= 1'b0;
      end
    end
  end

  task automatic dbg_start();
    dbg_cur = dbg_queue.pop_front();
    dbg_port.req <= 1'b1;
    dbg_port.we <= dbg_cur.we;
    dbg_port.addr <= dbg_cur.addr;
    dbg_port.wdata <= dbg_cur.wdata;
    dbg_port.strb <= dbg_cur.strb;
    dbg_active = 1;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      dbg_expect.delete();
      dbg_active = 0;
      dbg_port.req <= 1'b0;
      dbg_wait = 0;
    end else begin
      if (dbg_port.req && dbg_port.gnt) begin
        if (!dbg_active) note_mismatch("debug grant without a request");
        if (dbg_wait >= 8) dbg_aged_grants++;
        dbg_expect.push_back(host_granted(dbg_cur, 1));
        dbg_active = 0;
        dbg_wait   = 0;
      end else if (dbg_port.req) begin
        dbg_wait++;
        if (dbg_wait > dbg_wait_max) dbg_wait_max = dbg_wait;
      end
      if (dbg_port.rsp_valid) begin
        dbg_rsp_count++;
        if (dbg_expect.size() == 0) begin
          dbg_rsp_bad++;
          note_mismatch("debug response without a grant");
        end else begin
          drsp_t e;
          e = dbg_expect.pop_front();
          if (!rsp_matches(e, dbg_port.rsp_err, dbg_port.rsp_rdata)) begin
            dbg_rsp_bad++;
            note_mismatch($sformatf(
                          "debug %s rsp err %b data %h, expected err %b data %h",
                          e.we ? "write" : "read",
                          dbg_port.rsp_err,
                          dbg_port.rsp_rdata,
                          e.err,
                          e.rdata
                          ));
          end
        end
      end
    end
  end

  // The word goes at bit 2 of the address, as the debug unit sends it.
  task automatic dbg_write(input int unsigned addr, input logic [31:0] data,
                           input logic [7:0] strb = 8'h00);
    dreq_t r;
    r.we = 1;
    r.addr = addr & ~32'h3;
    r.wdata = {data, data};
    r.strb = strb != 8'h00 ? strb : (addr[2] ? 8'hf0 : 8'h0f);
    dbg_queue.push_back(r);
  endtask

  task automatic dbg_read(input int unsigned addr, input logic [7:0] strb = 8'h00,
                          input bit unstrobed = 0);
    dreq_t r;
    r.we = 0;
    r.addr = addr & ~32'h3;
    r.wdata = '0;
    r.strb = unstrobed ? 8'h00 : (strb != 8'h00 ? strb : (addr[2] ? 8'hf0 : 8'h0f));
    dbg_queue.push_back(r);
  endtask

  task automatic dbg_drain();
    int guard = 0;
    while ((dbg_queue.size() != 0 || dbg_active || dbg_expect.size() != 0) && guard < 200000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 200000) note_mismatch("debug queue did not drain");
  endtask

  // Writes want[lo, hi) one word at a time through the debug port.
  task automatic load_image_debug(input int unsigned lo, input int unsigned hi);
    for (int unsigned a = lo & ~32'h3; a < hi; a += 4) begin
      logic [31:0] d;
      for (int b = 0; b < 4; b++) d[8*b+:8] = want[a+b];
      dbg_write(a, d);
    end
    dbg_drain();
  endtask

  // Random debug traffic: reads anywhere in the ITCM, writes above DataBase.
  bit dbg_traffic_on = 0;

  always @(negedge clk) begin
    if (dbg_traffic_on && rst_n && dbg_queue.size() < 2 && $urandom_range(99) < 30) begin
      int unsigned addr;
      logic [7:0] strb;
      addr = $urandom_range(ItcmTop / 4 - 1) * 4;
      strb = dbg_any_strb && $urandom_range(1) == 1 ? 8'($urandom()) : 8'h00;
      if ($urandom_range(1) == 1) begin
        dbg_read(addr, strb, dbg_any_strb && strb == 8'h00);
      end else begin
        dbg_write(DataBase + (addr % (ItcmTop - DataBase)), $urandom(), strb);
      end
    end
  end

  // SCENARIO HELPERS
  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    checking = 0;
    fif.run = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    btb_model_clear();
    model_reset(0, 0, 0);
    m_start[0] = 0;
    m_start[1] = 0;
    m_end[0]   = 0;
    m_end[1]   = 0;
  endtask

  task automatic begin_scenario(input string name);
    scenario   = name;
    mismatches = 0;
    accepted   = 0;
    accepted_cycle.delete();
    accepted_pc.delete();
    hist.delete();
    react_loop.delete();
    react_delay = -1;
    for (int i = 0; i < 8; i++) cross_seen[i] = 0;
  endtask

  task automatic new_program();
    for (int unsigned a = 0; a < ItcmTop; a++) want[a] = 0;
    bundle_len.delete();
    ecc_split.delete();
  endtask

  // Starts fetching from the current model PC with run and waits for count bundles.
  task automatic stream(input int count, input int limit);
    int guard = 0;
    int target = accepted + count;
    checking = 1;
    fif.run  = 1'b1;
    while (accepted < target && guard < limit) begin
      @(posedge clk);
      guard++;
    end
    if (accepted < target) begin
      note_mismatch($sformatf("stream stalled at %0d of %0d bundles", accepted, target));
    end
  endtask

  task automatic park();
    @(negedge clk);
    fif.run   = 1'b0;
    ready_pct = 0;
    repeat (4) @(negedge clk);
    checking  = 0;
    ready_pct = 100;
  endtask

  function automatic loop_redirect_t no_loops();
    return '0;
  endfunction

  function automatic int rate_window(input int from, input int len);
    int n = 0;
    foreach (accepted_cycle[i]) begin
      if (accepted_cycle[i] >= from && accepted_cycle[i] < from + len) n++;
    end
    return n;
  endfunction

  // SCENARIOS
  task automatic t_sequential();
    int unsigned end_pc;
    begin_scenario("sequential");
    new_program();
    end_pc = place_run(0, 900, 1, 7);
    load_image(0, end_pc + 64);
    do_reset();
    ready_pct = 60;
    stream(850, 20000);
    park();
    check(mismatches == 0, "850 bundles of 1 to 7 syllables match the program");
    for (int n = 1; n <= 7; n++) begin
      check(cross_seen[n] > 0, $sformatf(
            "%0d-syllable bundle crossed a line (%0d times)", n, cross_seen[n]));
    end
  endtask

  task automatic t_rates();
    int unsigned end_pc;
    int got;
    int from;
    begin_scenario("rates");
    new_program();
    for (int len = 5; len <= 7; len++) begin
      new_program();
      end_pc = place_run(0, 400, len, len);
      load_image(0, end_pc + 64);
      do_reset();
      accepted_cycle.delete();
      ready_pct = 100;
      stream(300, 2000);
      from = accepted_cycle[20];
      got  = rate_window(from, 200);
      park();
      $display("INFO rates: %0d-syllable bundles, %0d in 200 cycles", len, got);
      if (len == 5) begin
        check(got == 200, $sformatf("5-syllable stream at one bundle per cycle (%0d/200)", got));
      end else if (len == 7) begin
        check(got >= 150, $sformatf("7-syllable stream at 16/21 per cycle or better (%0d/200)", got
              ));
      end
      check(mismatches == 0, $sformatf("%0d-syllable stream matches", len));
    end
  endtask

  task automatic t_loops();
    int unsigned pc;
    int unsigned body_start;
    int unsigned body_end;
    int unsigned outer_start;
    int unsigned inner_start;
    int unsigned last;
    int last_index;
    int span;
    loop_redirect_t r;

    // steady loop-back
    begin_scenario("loop zero cost");
    new_program();
    place_bundle(0, 2);  // LOOP setup bundle
    body_start = 12;
    pc = body_start;
    for (int i = 0; i < 4; i++) begin
      place_bundle(pc, 5);
      body_end = pc;
      pc += 30;
    end
    pc = place_run(pc, 20, 1, 7);
    load_image(0, pc + 64);
    do_reset();
    react_loop[0] = 0;
    react_start[0] = body_start;
    react_end[0] = body_end;
    react_count[0] = 40;
    ready_pct = 100;
    stream(1 + 4 * 40 + 5, 3000);
    park();
    check(mismatches == 0, "single loop of four 5-syllable bundles, count 40");
    // from the end of iteration 1 to the end of iteration 40, 157 bundles on
    // consecutive cycles
    last_index = -1;
    foreach (accepted_pc[i]) begin
      if (accepted_pc[i] == body_end) last_index = i;
    end
    span = last_index >= 156 ? accepted_cycle[last_index] - accepted_cycle[last_index-156] : -1;
    check(span == 156, $sformatf("loop-back costs no cycle (157 bundles in %0d cycles)", span + 1));

    // one-bundle body and a start bundle that spans three lines
    begin_scenario("loop short bodies");
    new_program();
    place_bundle(0, 1);
    place_bundle(6, 4);
    place_bundle(30, 3);
    place_bundle(48, 2);
    place_bundle(60, 1);
    place_bundle(66, 1);
    // start at parcel 15 of line 3, seven syllables
    place_bundle(72, 7);
    pc = place_run(114, 30, 1, 7);
    react_loop[0] = 0;
    react_start[0] = 6;
    react_end[0] = 6;
    react_count[0] = 9;
    react_loop[48] = 1;
    react_start[48] = 60;
    react_end[48] = 60;
    react_count[48] = 0;
    load_image(0, pc + 64);
    do_reset();
    ready_pct = 70;
    stream(1 + 9 + 2 + 2 + 4, 3000);
    park();
    check(mismatches == 0, "one-bundle body (count 9) and count 0 taken as one pass");

    begin_scenario("loop long start");
    new_program();
    for (int unsigned a = 0; a < 96; a += 6) place_bundle(a, 1);
    body_start = 96 + 30;  // parcel 15 of line 3
    place_bundle(body_start - 30, 5);
    place_bundle(body_start, 7);
    place_bundle(body_start + 42, 6);
    place_bundle(body_start + 78, 7);
    pc = place_run(body_start + 120, 30, 1, 7);
    react_loop[body_start-30] = 0;
    react_start[body_start-30] = body_start;
    react_end[body_start-30] = body_start + 78;
    react_count[body_start-30] = 12;
    load_image(0, pc + 64);
    do_reset();
    ready_pct = 100;
    stream(1 + 15 + 3 * 12 + 8, 3000);
    park();
    check(mismatches == 0, "7-syllable loop start across three lines, count 12");

    // nested loops, both ending on the same bundle
    begin_scenario("loop nested");
    new_program();
    place_bundle(0, 3);  // LOOP 0
    outer_start = 18;
    place_bundle(outer_start, 2);  // LOOP 1
    inner_start = outer_start + 12;
    pc = place_run(inner_start, 5, 1, 7);
    last = pc;
    place_bundle(last, 4);  // end of both loops
    pc = place_run(last + 24, 40, 1, 7);
    react_loop[0] = 0;
    react_start[0] = outer_start;
    react_end[0] = last;
    react_count[0] = 5;
    react_loop[outer_start] = 1;
    react_start[outer_start] = inner_start;
    react_end[outer_start] = last;
    react_count[outer_start] = 3;
    load_image(0, pc + 64);
    do_reset();
    ready_pct = 60;
    stream(1 + 5 * (1 + 3 * 6) + 20, 8000);
    park();
    check(mismatches == 0, "nested loops ending on one bundle, 5 x 3 iterations");

    // nested loops with an inner count of one
    begin_scenario("loop nested count 1");
    react_loop[0] = 0;
    react_start[0] = outer_start;
    react_end[0] = last;
    react_count[0] = 5;
    react_loop[outer_start] = 1;
    react_start[outer_start] = inner_start;
    react_end[outer_start] = last;
    react_count[outer_start] = 1;
    do_reset();
    ready_pct = 80;
    stream(1 + 5 * (1 + 6) + 20, 8000);
    park();
    check(mismatches == 0, "inner count 1 falls through at once");
  endtask

  task automatic t_redirect_restore();
    int unsigned pc;
    int unsigned body_start;
    int unsigned body_end;
    int redirects = 0;
    begin_scenario("redirect restore");
    new_program();
    place_bundle(0, 2);
    body_start = 12;
    pc = place_run(body_start, 6, 1, 7);
    body_end = pc;
    place_bundle(body_end, 3);
    pc = place_run(body_end + 18, 400, 1, 7);
    load_image(0, pc + 64);
    react_loop[0]  = 0;
    react_start[0] = body_start;
    react_end[0]   = body_end;
    react_count[0] = 60;
    do_reset();
    ready_pct = 70;
    checking  = 1;
    fif.run   = 1'b1;
    for (int i = 0; i < 60; i++) begin
      int target = accepted + 4 + int'($urandom_range(12));
      int guard = 0;
      while (accepted < target && guard < 500) begin
        @(posedge clk);
        guard++;
      end
      // Stop once the loop has run out, because the waits of the remaining
      // rounds could carry fetch past the end of the program.
      if (m_pc >= body_end + 18 && m_cnt[0] == 0 && react_delay < 0) break;
      if (hist.size() > 4 && react_delay < 0 && m_cnt[0] > 3) begin
        hist_t h;
        loop_redirect_t r;
        int back = int'($urandom_range(3));
        h = hist[hist.size()-1-back];
        // a bundle from before the LOOP setup would end the loop
        if (h.cnt0 == 0) continue;
        r = '0;
        r.count[0] = LoopCntW'(h.cnt0);
        r.count[1] = LoopCntW'(h.cnt1);
        redirect_to(h.seq_npc, r);
        redirects++;
      end
    end
    park();
    check(mismatches == 0 && redirects >= 10, $sformatf(
          "%0d redirects inside a loop restore the counters", redirects));
  endtask

  task automatic t_btb();
    int unsigned pcs[$];
    int unsigned pc;
    int i_branch;
    int i_target;
    int i_back;
    int gap;
    int unsigned after;
    begin_scenario("btb");
    new_program();
    pc = 0;
    for (int i = 0; i < 200; i++) begin
      int len = 1 + int'($urandom_range(6));
      pcs.push_back(pc);
      place_bundle(pc, len);
      pc += 6 * len;
    end
    load_image(0, pc + 64);
    do_reset();

    // allocate with one taken update: weakly taken
    i_branch = 30;
    i_target = 120;
    // The branch back to the start must not share a BTB entry with the
    // branch under test, or either training would evict the other.
    i_back   = 150;
    while ((pcs[i_back] >> 1) % 64 == (pcs[i_branch] >> 1) % 64) i_back++;
    train(pcs[i_branch], pcs[i_target], 1);
    train(pcs[i_back], pcs[10], 1);
    redirect_to(0, no_loops());
    ready_pct = 100;
    stream(i_branch + 1 + 20, 2000);
    park();
    // the first bundle after a redirect is at D three cycles plus one per line it touches
    // after the redirect cycle
    after = (6 * bundle_len[0] + 31) / 32;
    gap   = accepted_cycle[0] - redirect_cycle;
    $display("INFO redirect: first bundle accepted %0d cycles after the redirect, %0d lines", gap,
             after);
    check(gap == 3 + int'(after), $sformatf(
          "redirect to D in %0d cycles, expected %0d", gap, 3 + after));
    gap   = accepted_cycle[i_branch+1] - accepted_cycle[i_branch];
    // the target bundle costs one cycle for every line it touches
    after = ((pcs[i_target] % 32) + 6 * bundle_len[pcs[i_target]] + 31) / 32;
    $display("INFO btb: predicted taken branch, next bundle after %0d cycles, target on %0d lines",
             gap, after);
    check(gap - 1 == int'(after), $sformatf(
          "predicted branch costs %0d cycles, expected %0d", gap - 1, after));
    check(mismatches == 0, "stream follows the trained target");

    // one not-taken update leaves the counter at 1, not predicted
    train(pcs[i_branch], pcs[i_target], 0);
    redirect_to(0, no_loops());
    ready_pct = 70;
    stream(i_branch + 40, 3000);
    park();
    check(mismatches == 0, "weakened entry is not predicted");

    // back to strongly taken, and a branch in the last bundle of a loop
    train(pcs[i_branch], pcs[i_target], 1);
    train(pcs[i_branch], pcs[i_target], 1);
    train(pcs[i_branch], pcs[i_target], 1);
    react_loop[pcs[2]]  = 0;
    react_start[pcs[2]] = pcs[3];
    react_end[pcs[2]]   = pcs[i_branch];
    react_count[pcs[2]] = 4;
    redirect_to(0, no_loops());
    ready_pct = 80;
    stream(150, 4000);
    park();
    check(mismatches == 0, "branch in the last loop bundle wins and still counts down");
  endtask

  task automatic t_ecc();
    int unsigned end_pc;
    int restored;
    int pending;
    begin_scenario("secded");
    new_program();
    end_pc = place_run(0, 500, 1, 7);
    load_image(0, end_pc + 64);
    do_reset();
    fixes_expected = 0;
    fixes_seen = 0;
    dma_overwritten = 0;
    inj_word.delete();
    inj_orig.delete();
    inj_kind.delete();
    for (int i = 0; i < 12; i++) begin
      int unsigned a = ($urandom_range(end_pc / 4 - 1)) * 4;
      if (!word_err.exists(a / 4)) inject(a, 1);
    end
    for (int i = 0; i < 3; i++) begin
      int unsigned a = ($urandom_range(end_pc / 4 - 1)) * 4;
      if (!word_err.exists(a / 4)) inject(a, 2);
    end
    // double errors in a word that only the last parcel of a bundle uses
    begin
      int unsigned pc = 0;
      int placed = 0;
      for (int i = 0; i < 400 && placed < 3; i++) begin
        int unsigned last_parcel = pc + 6 * bundle_len[pc] - 2;
        if (i > 40 && i % 7 == 0 && last_parcel % 4 == 0 && !word_err.exists(
                last_parcel / 4
            ) && !word_err.exists(
                last_parcel / 4 - 1
            ) && !word_err.exists(
                last_parcel / 4 + 1
            )) begin
          inject(last_parcel, 2);
          placed++;
        end
        pc += 6 * bundle_len[pc];
      end
    end
    // spare words outside the program for the DMA checks
    inject(32'h9000, 2);
    inject(32'h9010, 2);
    inject(32'h9020, 1);
    ready_pct = 70;
    stream(450, 20000);
    park();
    check(mismatches == 0, "stream corrects single errors and flags double errors");

    dma_rsp_bad = 0;
    dma_read(32'h9000);
    dma_write(32'h9010, 64'h1122_3344_5566_7788, 8'b0000_0110);
    dma_write(32'h9020, 64'h99aa_bbcc_ddee_ff00, 8'b0000_1001);
    dma_read(32'h9010);
    dma_read(32'h9020);
    dma_drain();
    check(dma_rsp_bad == 0,
          "DMA read of a double error and a partial write over one answer rsp_err");

    // a single error seen by a DMA read is repaired at once, not when the walk comes by
    inject(32'h9100, 1);
    dma_read(32'h9100);
    dma_drain();
    repeat (20) @(posedge clk);
    check(bd_read(int'((32'h9100 / 4) % 8), int'(32'h9100 / 32)) == inj_orig[inj_orig.size()-1],
          "single error under a DMA read is written back within 20 cycles");

    // let the scrubber walk the whole ITCM three times while fetch is idle (a pass takes
    // two cycles per line, and a line with two single errors needs two passes)
    repeat (3 * 2 * RamWords + 200) @(posedge clk);
    check(fixes_seen == fixes_expected, $sformatf(
          "ecc_fix pulses %0d, expected %0d", fixes_seen, fixes_expected));
    restored = 0;
    pending  = 0;
    foreach (inj_word[i]) begin
      if (inj_kind[i] == 1 && inj_word[i] != 32'h9020 / 4) begin
        pending++;
        if (bd_read(int'(inj_word[i] % 8), int'(inj_word[i] / 8)) == inj_orig[i]) restored++;
      end
    end
    check(restored == pending, $sformatf(
          "scrubber restored %0d of %0d single errors", restored, pending));
    // a DMA write that lands between a scrub read and its write-back must survive; the
    // delay after the hinting read is swept so that one trial falls into that window
    dma_rsp_bad = 0;
    for (int d = 0; d < 16; d++) begin
      int unsigned a = 32'h9200 + 32 * d;
      inject(a, 1);
      dma_read(a);
      while (dma_queue.size() != 0 || dma_active) @(posedge clk);
      repeat (d) @(posedge clk);
      dma_write(a, {$urandom(), $urandom()}, 8'hff);
      dma_read(a);
      dma_drain();
    end
    repeat (50) @(posedge clk);
    for (int d = 0; d < 16; d++) dma_read(32'h9200 + 32 * d);
    dma_drain();
    check(dma_rsp_bad == 0, "DMA writes between a scrub read and its write-back are kept");

    // clean the double errors for the next scenarios
    foreach (inj_word[i]) begin
      if (inj_kind[i] == 2 && word_err.exists(inj_word[i])) begin
        bd_write(int'(inj_word[i] % 8), int'(inj_word[i] / 8), inj_orig[i]);
      end
    end
    word_err.delete();
  endtask

  task automatic t_dma_during_fetch();
    int unsigned pc;
    int unsigned body_end;
    begin_scenario("dma during fetch");
    new_program();
    place_bundle(0, 2);
    pc = place_run(12, 10, 1, 7);
    body_end = pc;
    place_bundle(body_end, 5);
    pc = place_run(body_end + 30, 40, 1, 7);
    load_image(0, pc + 64);
    react_loop[0]  = 0;
    react_start[0] = 12;
    react_end[0]   = body_end;
    react_count[0] = 100;
    do_reset();
    dma_wait_max = 0;
    dma_rsp_bad = 0;
    dma_rsp_count = 0;
    ready_pct = 90;
    traffic_on = 1;
    stream(800, 20000);
    traffic_on = 0;
    park();
    dma_drain();
    check(mismatches == 0, "fetch stream correct under DMA traffic");
    check(dma_rsp_bad == 0 && dma_rsp_count > 100, $sformatf(
          "%0d DMA responses match the image", dma_rsp_count));
    check(dma_wait_max <= MaxWait, $sformatf("longest DMA wait %0d cycles", dma_wait_max));
  endtask

  // Loop code rewritten through the DMA port while the loop is parked, then a SYNC-style
  // redirect with the counters kept: the new code must be fetched.
  task automatic t_code_rewrite();
    int unsigned pc;
    int unsigned body_end;
    loop_redirect_t r;
    begin_scenario("code rewrite");
    new_program();
    place_bundle(0, 2);
    pc = place_run(12, 16, 3, 7);
    body_end = pc;
    place_bundle(body_end, 4);
    pc = place_run(body_end + 24, 40, 1, 7);
    load_image(0, pc + 64);
    react_loop[0]  = 0;
    react_start[0] = 12;
    react_end[0]   = body_end;
    react_count[0] = 50;
    do_reset();
    ready_pct = 100;
    stream(40, 2000);
    park();
    check(mismatches == 0, "loop runs from its saved start lines");
    react_loop.delete();
    for (int unsigned a = 12; a < body_end + 24; a = a + 6 * bundle_len[a]) begin
      place_bundle(a, bundle_len[a]);
    end
    load_image(12, body_end + 24);
    // enter at the last bundle, so the loop-back is the first use of the start lines
    r = '0;
    r.count[0] = LoopCntW'(m_cnt[0]);
    redirect_to(body_end, r);
    stream(40, 2000);
    park();
    check(mismatches == 0, "rewritten loop code is fetched after a redirect");
  endtask

  // Restarts as the commit unit gives them for a clear, inside a loop body: the saved
  // start lines stay for the same start and must be dropped for another one.
  task automatic t_clear_restart();
    int unsigned pc;
    int unsigned body_start;
    int unsigned body_end;
    int unsigned other_start;
    int unsigned other_end;
    int first;
    int gap;
    loop_redirect_t r;
    begin_scenario("clear restart");
    new_program();
    place_bundle(0, 2);
    body_start = 12;
    pc = body_start;
    for (int i = 0; i < 4; i++) begin
      place_bundle(pc, 5);
      body_end = pc;
      pc += 30;
    end
    pc = place_run(pc, 10, 1, 7);
    other_start = (pc + 64) & ~32'd31;
    pc = other_start;
    for (int i = 0; i < 4; i++) begin
      place_bundle(pc, 5);
      other_end = pc;
      pc += 30;
    end
    pc = place_run(pc, 20, 1, 7);
    load_image(0, pc + 64);
    react_loop[0]  = 0;
    react_start[0] = body_start;
    react_end[0]   = body_end;
    react_count[0] = 40;
    do_reset();
    ready_pct = 100;
    stream(1 + 4 * 3, 3000);
    park();

    // same start, entered at the second bundle of the body
    r = '0;
    r.keep_lines = 1'b1;
    r.load_bounds[0] = 1'b1;
    r.start_pc[0] = body_start;
    r.end_pc[0] = body_end;
    r.count[0] = LoopCntW'(m_cnt[0]);
    first = accepted;
    redirect_to(body_start + 30, r);
    stream(3 + 4 * 2, 3000);
    park();
    gap = -1;
    for (int i = first + 1; i < accepted; i++) begin
      if (gap < 0 && accepted_pc[i] == body_start) gap = accepted_cycle[i] - accepted_cycle[i-1];
    end
    check(mismatches == 0 && gap == 1, $sformatf(
          "restart for a clear keeps the saved lines (loop-back gap %0d)", gap));

    // Another start line, entered at its last bundle, so that the first loop-back finds
    // the first loop's lines unless they were dropped.
    r.start_pc[0] = other_start;
    r.end_pc[0] = other_end;
    r.count[0] = LoopCntW'(4);
    redirect_to(other_end, r);
    stream(1 + 4 * 3 + 5, 3000);
    park();
    check(mismatches == 0, "restart for a clear to another start line drops the saved lines");
  endtask

  task automatic t_reset_mid_traffic();
    int unsigned end_pc;
    begin_scenario("reset mid traffic");
    new_program();
    end_pc = place_run(0, 600, 1, 7);
    load_image(0, end_pc + 64);
    do_reset();
    ready_pct  = 70;
    traffic_on = 1;
    stream(100 + int'($urandom_range(100)), 5000);
    // reset while bundles and DMA requests are in flight
    @(negedge clk);
    rst_n = 1'b0;
    checking = 0;
    fif.run = 1'b0;
    traffic_on = 0;
    repeat (2) @(negedge clk);
    dma_queue.delete();
    dma_write(DataBase + 32'h100, 64'hfeed_f00d_0bad_cafe, 8'hff);
    dma_write(DataBase + 32'h100, 64'h0000_0000_1234_0000, 8'b0000_1100);
    dma_read(DataBase + 32'h100);
    rst_n = 1'b1;
    if (!dma_active) dma_start();
    btb_model_clear();
    model_reset(0, 0, 0);
    dma_rsp_bad = 0;
    @(posedge clk);
    check(dif.req && dif.gnt, "DMA write granted in the first cycle after reset");
    dma_drain();
    check(dma_rsp_bad == 0, "DMA write, merge and read right after reset");
    ready_pct = 70;
    stream(300, 8000);
    park();
    check(mismatches == 0, "fetch restarts at PC 0 after reset in mid-traffic");
  endtask

  // The core side is reset for two cycles while fetch runs, and DMA traffic with partial
  // writes runs across it. Every DMA response must still come and match, and fetch restarts
  // at PC 0 with an empty BTB and no loops.
  int dma_gnt_in_core_reset = 0;

  always @(posedge clk) begin
    if (rst_n && !core_rst_n && dif.req && dif.gnt) dma_gnt_in_core_reset++;
  end

  task automatic t_core_reset();
    int unsigned end_pc;
    int responses;
    begin_scenario("core reset");
    new_program();
    end_pc = place_run(0, 600, 1, 7);
    load_image(0, end_pc + 64);
    do_reset();
    ready_pct = 70;
    dma_rsp_bad = 0;
    dma_rsp_count = 0;
    dma_gnt_in_core_reset = 0;
    traffic_on = 1;
    stream(100 + int'($urandom_range(100)), 5000);
    for (int k = 0; k < 4; k++) begin
      dma_write(DataBase + 32'h200 + 8 * k, {$urandom(), $urandom()}, 8'b0011_1100);
      dma_read(DataBase + 32'h200 + 8 * k);
    end
    @(negedge clk);
    core_rst_n = 1'b0;
    checking = 0;
    fif.run = 1'b0;
    repeat (SoftResetCycles) @(negedge clk);
    core_rst_n = 1'b1;
    btb_model_clear();
    model_reset(0, 0, 0);
    m_start[0] = 0;
    m_start[1] = 0;
    m_end[0]   = 0;
    m_end[1]   = 0;
    check(!fif.valid, "no bundle offered right after the core reset");
    ready_pct = 70;
    stream(300, 8000);
    traffic_on = 0;
    park();
    dma_drain();
    responses = dma_rsp_count;
    check(dma_rsp_bad == 0 && responses > 20, $sformatf(
          "%0d DMA responses across the core reset match the image", responses));
    check(dma_gnt_in_core_reset > 0, $sformatf(
          "%0d DMA grants during the core reset", dma_gnt_in_core_reset));
    check(mismatches == 0, "fetch restarts at PC 0 after the core reset");
  endtask

  task automatic t_fault();
    begin_scenario("fetch fault");
    new_program();
    place_bundle(32'hfff4, 2);  // ends exactly at the top
    place_bundle(32'hffe8, 1);
    place_bundle(32'hffee, 1);
    load_image(32'hffe0, ItcmTop);
    do_reset();
    redirect_to(32'hffe8, no_loops());
    ready_pct = 100;
    stream(4, 200);
    repeat (30) @(posedge clk);
    park();
    check(mismatches == 0 && accepted == 4, "last bundle of the ITCM, then a fault bundle");

    begin_scenario("fetch fault crossing");
    new_program();
    place_bundle(32'hfff4, 3);  // runs past the top
    load_image(32'hfff0, ItcmTop);
    do_reset();
    redirect_to(32'hfff4, no_loops());
    stream(1, 200);
    repeat (30) @(posedge clk);
    park();
    check(mismatches == 0 && accepted == 1, "bundle crossing the top faults, nothing follows");
  endtask

  // A user-mode region grants execute up to 0x2000 only, so bundles that run
  // into the next line fault like bundles at the top of the ITCM.
  task automatic t_mpu_fault();
    mpu_cfg = '0;
    mpu_cfg.enable = 1'b1;
    mpu_cfg.region[2].enable = 1'b1;
    mpu_cfg.region[2].user = 3'b100;
    mpu_cfg.region[2].base = 27'(32'h1000 >> 5);
    mpu_cfg.region[2].limit = 27'(32'h1fe0 >> 5);
    user_mode = 1'b1;
    exec_top = 32'h2000;

    begin_scenario("MPU fetch fault");
    new_program();
    place_bundle(32'h1ff4, 2);  // ends exactly at the region limit
    place_bundle(32'h1fe8, 1);
    place_bundle(32'h1fee, 1);
    load_image(32'h1fe0, 32'h2040);
    do_reset();
    redirect_to(32'h1fe8, no_loops());
    ready_pct = 100;
    stream(4, 200);
    repeat (30) @(posedge clk);
    park();
    check(mismatches == 0 && accepted == 4, "last bundle of the region, then a fault bundle");

    begin_scenario("MPU fetch fault crossing");
    new_program();
    place_bundle(32'h1ff4, 3);  // runs into the next line
    load_image(32'h1ff0, 32'h2040);
    do_reset();
    redirect_to(32'h1ff4, no_loops());
    stream(1, 200);
    repeat (30) @(posedge clk);
    park();
    check(mismatches == 0 && accepted == 1, "bundle crossing out of the region faults");

    // the region decides inside it, so it must grant supervisor execute too
    begin_scenario("MPU supervisor default");
    mpu_cfg.region[2].sup = 3'b100;
    user_mode = 1'b0;
    exec_top = ItcmTop;
    new_program();
    place_bundle(32'h1ff4, 3);
    for (int unsigned pc = 32'h2006; pc < 32'h2080; pc += 6) place_bundle(pc, 1);
    load_image(32'h1ff0, 32'h2080);
    do_reset();
    redirect_to(32'h1ff4, no_loops());
    stream(8, 200);
    park();
    check(mismatches == 0 && accepted >= 8, "supervisor fetch outside every region allowed");
    mpu_cfg = '0;
  endtask

  // DEBUG PORT SCENARIOS
  task automatic t_debug_during_fetch();
    int unsigned pc;
    int unsigned body_end;
    begin_scenario("debug during fetch");
    new_program();
    place_bundle(0, 2);
    pc = place_run(12, 10, 1, 7);
    body_end = pc;
    place_bundle(body_end, 5);
    pc = place_run(body_end + 30, 40, 1, 7);
    load_image(0, pc + 64);
    react_loop[0]  = 0;
    react_start[0] = 12;
    react_end[0]   = body_end;
    react_count[0] = 100;
    do_reset();
    dma_wait_max = 0;
    dma_rsp_bad = 0;
    dma_rsp_count = 0;
    dbg_wait_max = 0;
    dbg_rsp_bad = 0;
    dbg_rsp_count = 0;
    dbg_aged_grants = 0;
    ready_pct = 90;
    traffic_on = 1;
    dbg_traffic_on = 1;
    stream(800, 20000);
    traffic_on = 0;
    dbg_traffic_on = 0;
    park();
    dma_drain();
    dbg_drain();
    $display(
        "INFO debug during fetch: %0d debug responses, %0d aged grants, waits DMA %0d debug %0d",
        dbg_rsp_count, dbg_aged_grants, dma_wait_max, dbg_wait_max);
    check(mismatches == 0, "fetch stream correct under DMA and debug traffic");
    check(dma_rsp_bad == 0 && dbg_rsp_bad == 0 && dbg_rsp_count > 50, $sformatf(
          "%0d DMA and %0d debug responses match the image", dma_rsp_count, dbg_rsp_count));
    check(dma_wait_max <= MaxWait, $sformatf("longest DMA wait %0d cycles", dma_wait_max));
    check(dbg_wait_max <= DbgMaxWait && dbg_aged_grants > 0, $sformatf(
          "longest debug wait %0d cycles, %0d aged grants", dbg_wait_max, dbg_aged_grants));

    // the same with every strobe pattern on the debug port
    begin_scenario("debug any strobe");
    react_loop[0]  = 0;
    react_start[0] = 12;
    react_end[0]   = body_end;
    react_count[0] = 100;
    do_reset();
    dma_rsp_bad = 0;
    dbg_rsp_bad = 0;
    dbg_rsp_count = 0;
    dbg_wait_max = 0;
    ready_pct = 90;
    dbg_any_strb = 1;
    traffic_on = 1;
    dbg_traffic_on = 1;
    stream(800, 20000);
    traffic_on = 0;
    dbg_traffic_on = 0;
    park();
    dma_drain();
    dbg_drain();
    dbg_any_strb = 0;
    check(mismatches == 0 && dma_rsp_bad == 0 && dbg_rsp_bad == 0 && dbg_rsp_count > 50, $sformatf(
          "fetch, DMA and %0d debug responses correct with any debug strobe", dbg_rsp_count));
    check(dbg_wait_max <= DbgMaxWait, $sformatf("longest debug wait %0d cycles", dbg_wait_max));
  endtask

  task automatic t_debug_ecc();
    begin_scenario("debug secded");
    word_err.delete();
    inj_word.delete();
    inj_orig.delete();
    inj_kind.delete();
    // a double error fails reads of its word and unstrobed reads, not its neighbour
    inject(32'h9404, 2);
    dbg_rsp_bad = 0;
    dbg_read(32'h9404);
    dbg_read(32'h9400);
    dbg_read(32'h9400, 8'h00, 1);
    dbg_read(32'h9400, 8'hff);
    // a narrow write onto it is refused, a whole-word write repairs it
    dbg_write(32'h9404, 32'h1234_5678, 8'h20);
    dbg_read(32'h9404);
    dbg_drain();
    check(dbg_rsp_bad == 0, "debug reads and a narrow write around a double error");
    dbg_write(32'h9404, 32'h8765_4321);
    dbg_read(32'h9404);
    dbg_drain();
    check(dbg_rsp_bad == 0 && !word_err.exists(32'h9404 / 4),
          "whole-word debug write repairs a double error");
    // a single error under a debug read is repaired from the hint
    inject(32'h9508, 1);
    dbg_read(32'h9508);
    dbg_drain();
    repeat (20) @(posedge clk);
    check(bd_read(int'((32'h9508 / 4) % 8), int'(32'h9508 / 32)) == inj_orig[inj_orig.size()-1],
          "single error under a debug read is written back within 20 cycles");
    check(dbg_rsp_bad == 0, "debug read of a single error returns the corrected word");
    // a debug write between a scrub read and its write-back must survive; the delay after the
    // hinting read is swept so that one trial falls into that window
    for (int d = 0; d < 16; d++) begin
      int unsigned a = 32'h9600 + 32 * d + 4 * (d % 8);
      inject(a, 1);
      dbg_read(a);
      while (dbg_queue.size() != 0 || dbg_active) @(posedge clk);
      repeat (d) @(posedge clk);
      dbg_write(a, $urandom());
      dbg_read(a);
      dbg_drain();
    end
    repeat (50) @(posedge clk);
    for (int d = 0; d < 16; d++) dbg_read(32'h9600 + 32 * d + 4 * (d % 8));
    dbg_drain();
    check(dbg_rsp_bad == 0, "debug writes between a scrub read and its write-back are kept");
    word_err.delete();
  endtask

  // Loop code rewritten word by word through the debug port while the loop is parked.
  task automatic t_debug_code_rewrite();
    int unsigned pc;
    int unsigned body_end;
    loop_redirect_t r;
    begin_scenario("debug code rewrite");
    new_program();
    place_bundle(0, 2);
    pc = place_run(12, 16, 3, 7);
    body_end = pc;
    place_bundle(body_end, 4);
    pc = place_run(body_end + 24, 40, 1, 7);
    load_image_debug(0, pc + 64);
    react_loop[0]  = 0;
    react_start[0] = 12;
    react_end[0]   = body_end;
    react_count[0] = 50;
    do_reset();
    ready_pct = 100;
    stream(40, 2000);
    park();
    check(mismatches == 0, "loop written through the debug port runs from its saved lines");
    react_loop.delete();
    for (int unsigned a = 12; a < body_end + 24; a = a + 6 * bundle_len[a]) begin
      place_bundle(a, bundle_len[a]);
    end
    load_image_debug(12, body_end + 24);
    r = '0;
    r.count[0] = LoopCntW'(m_cnt[0]);
    redirect_to(body_end, r);
    stream(40, 2000);
    park();
    check(mismatches == 0,
          "loop code rewritten through the debug port is fetched after a redirect");
  endtask

  task automatic t_debug_reset();
    begin_scenario("debug reset");
    @(negedge clk);
    rst_n = 1'b0;
    checking = 0;
    fif.run = 1'b0;
    repeat (2) @(negedge clk);
    dbg_queue.delete();
    dbg_write(DataBase + 32'h204, 32'h0bad_cafe);
    dbg_read(DataBase + 32'h204);
    rst_n = 1'b1;
    if (!dbg_active) dbg_start();
    btb_model_clear();
    model_reset(0, 0, 0);
    dbg_rsp_bad = 0;
    @(posedge clk);
    check(dbg_port.req && dbg_port.gnt, "debug write granted in the first cycle after reset");
    dbg_drain();
    check(dbg_rsp_bad == 0, "debug write and read right after reset");
  endtask

  // MAIN
  initial begin
    rst_n = 1'b0;
    for (int unsigned a = 0; a < ItcmTop; a++) image[a] = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    t_sequential();
    t_rates();
    t_loops();
    t_redirect_restore();
    t_btb();
    t_ecc();
    t_dma_during_fetch();
    t_code_rewrite();
    t_clear_restart();
    t_reset_mid_traffic();
    t_core_reset();
    t_debug_during_fetch();
    t_debug_ecc();
    t_debug_code_rewrite();
    t_debug_reset();
    t_fault();
    t_mpu_fault();

    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) begin
      $error("fetch unit testbench failed");
    end
    $finish;
  end

endmodule
