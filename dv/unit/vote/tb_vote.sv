// Random testbench of the leaky bucket, the fault log and the generator votes against models of their rules.
module tb_vote;
  import nd_pkg::*;
  import nd_vote_pkg::*;

  localparam int unsigned Cycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // BUCKET
  logic [BucketW-1:0] weight = BucketWeightReset;
  logic [BucketW-1:0] threshold = BucketThresholdReset;
  logic [ClearRunW-1:0] run_length = ClearRunReset;
  logic leak = 1'b0;
  logic charge = 1'b0;
  logic ground_we = 1'b0;
  logic ground_bit = 1'b0;
  logic compare = 1'b0;
  logic agree = 1'b0;
  logic charge_permanent;
  logic mark;
  logic perm;
  logic [BucketW-1:0] level;

  nd_bucket u_bucket (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .weight_i          (weight),
      .threshold_i       (threshold),
      .run_length_i      (run_length),
      .leak_i            (leak),
      .charge_i          (charge),
      .charge_permanent_o(charge_permanent),
      .ground_we_i       (ground_we),
      .ground_bit_i      (ground_bit),
      .compare_i         (compare),
      .agree_i           (agree),
      .mark_o            (mark),
      .perm_o            (perm),
      .level_o           (level)
  );

  // bucket model
  bit m_mark;
  bit m_perm;
  int m_level;
  int m_run;

  function automatic void model_bucket_step();
    int leaked;
    int charged;
    leaked  = (leak && m_level != 0) ? m_level - 1 : m_level;
    charged = leaked + int'(weight);
    if (charged > 255) charged = 255;
    if (ground_we) begin
      m_mark  = ground_bit;
      m_perm  = ground_bit;
      m_run   = 0;
      m_level = ground_bit ? leaked : 0;
    end else if (charge) begin
      m_mark  = 1;
      m_perm  = m_perm || (charged > int'(threshold));
      m_level = charged;
      m_run   = 0;
    end else begin
      m_level = leaked;
      if (compare && m_mark && !m_perm) begin
        if (!agree) begin
          m_run = 0;
        end else if (run_length != 0) begin
          m_run++;
          if (m_run >= int'(run_length)) begin
            m_mark = 0;
            m_run  = 0;
          end
        end
      end
    end
  endfunction

  // FAULT LOG
  logic flog_we = 1'b0;
  flog_record_t record = '0;
  logic count_we = 1'b0;
  logic [FuIdW-1:0] count_slot = '0;
  opclass_e count_class = OpcAlu;
  logic count_gen_we = 1'b0;
  logic [GenIdxW-1:0] count_gen_idx = '0;
  logic csr_write = 1'b0;
  logic [CsrAddrW-1:0] csr_addr = '0;
  logic [FlogIdxW-1:0] select = '0;
  logic csr_hit;
  logic [31:0] csr_rdata;
  logic flog_event;
  logic [FaultSelW-1:0] peek_sel = '0;
  logic [31:0] peek_rdata;

  nd_fault_log u_log (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .we_i           (flog_we),
      .record_i       (record),
      .count_i        (count_we),
      .count_slot_i   (count_slot),
      .count_class_i  (count_class),
      .count_gen_i    (count_gen_we),
      .count_gen_idx_i(count_gen_idx),
      .write_i        (csr_write),
      .addr_i         (csr_addr),
      .select_i       (select),
      .hit_o          (csr_hit),
      .rdata_o        (csr_rdata),
      .peek_sel_i     (peek_sel),
      .peek_rdata_o   (peek_rdata),
      .event_o        (flog_event)
  );

  // fault-log model
  flog_record_t m_records[FlogEntries];
  int m_newest;
  int m_written;
  bit m_overflow;
  int m_select;
  int m_faults[NumAslots][NumOpClass];
  int m_gen_faults[NumGens];
  bit m_event;

  function automatic logic [31:0] model_word(int w, int index = -1);
    flog_record_t r;
    logic [31:0] word;
    r = m_records[index<0?m_select : index];
    word = '0;
    unique case (w)
      0: word = r.cycle;
      1: word = r.pc;
      2:
      word = {
        7'd0,
        r.gen,
        1'b0,
        r.third_slot,
        1'b0,
        r.dup_slot,
        1'b0,
        r.orig_slot,
        2'd0,
        r.outcome,
        2'd0,
        r.opclass,
        1'b0,
        r.marked
      };
      3: word = 32'(r.orig_value[Xlen-1:0]);
      4: word = 32'(r.dup_value[Xlen-1:0]);
      5: word = 32'(r.third_value[Xlen-1:0]);
      6:
      word = r.gen ? '0 :
          {8'd0, r.third_value[AccW-1-:8], r.dup_value[AccW-1-:8], r.orig_value[AccW-1-:8]};
      7: word = r.gen ? '0 : {8'd0, r.third_flags, r.dup_flags, r.orig_flags};
      8: word = r.gen ? r.orig_ptr : '0;
      9: word = r.gen ? r.dup_ptr : '0;
      default: word = r.gen ? r.third_ptr : '0;
    endcase
    return word;
  endfunction

  function automatic logic [CsrAddrW-1:0] random_addr();
    unique case ($urandom_range(
        5
    ))
      0: return CsrFlogStat;
      1: return CsrFlogSel;
      2: return CsrFaultCount0 + CsrAddrW'($urandom_range(15));
      3: return CsrGenCount0 + CsrAddrW'($urandom_range(NumGens - 1));
      4: return CsrFlogWord8 + CsrAddrW'($urandom_range(2));
      default: return CsrFlogWord0 + CsrAddrW'($urandom_range(7));
    endcase
  endfunction

  function automatic void check_read();
    logic [31:0] expected;
    int n;
    if (csr_addr == CsrFlogStat) begin
      expected = 32'(m_written) | (32'(m_newest) << 8) | (32'(m_overflow) << 31);
    end else if (csr_addr == CsrFlogSel) begin
      expected = 32'(m_select);
    end else if (csr_addr >= CsrFaultCount0 && csr_addr < CsrFaultCount0 + 12'd16) begin
      n = int'(csr_addr - CsrFaultCount0);
      expected = (n / 4 < NumAslots) ? 32'(m_faults[n/4][n%4]) : '0;
    end else if (csr_addr >= CsrGenCount0 && csr_addr < CsrGenCount0 + 12'(NumGens)) begin
      expected = 32'(m_gen_faults[int'(csr_addr-CsrGenCount0)]);
    end else if (csr_addr >= CsrFlogWord8) begin
      expected = model_word(8 + int'(csr_addr - CsrFlogWord8));
    end else begin
      expected = model_word(int'(csr_addr - CsrFlogWord0));
    end
    check(csr_hit === 1'b1, $sformatf("CSR %h not decoded", csr_addr));
    check(csr_rdata === expected, $sformatf(
          "CSR %h reads %h, expected %h", csr_addr, csr_rdata, expected));
  endfunction

  // Debug readout: records by number, FLOGSTAT and the counters, zero elsewhere.
  function automatic logic [FaultSelW-1:0] random_sel();
    unique case ($urandom_range(
        4
    ))
      0: return 8'h02;
      1:
      return chance(
          50
      ) ? 8'h10 + FaultSelW'($urandom_range(
          15
      )) : 8'h30 + FaultSelW'($urandom_range(
          NumGens - 1
      ));
      2, 3: return 8'h80 + FaultSelW'($urandom_range(127));
      default: return FaultSelW'($urandom);
    endcase
  endfunction

  function automatic void check_peek();
    logic [31:0] expected;
    int n;
    expected = '0;
    if (peek_sel >= 8'h80) begin
      expected = model_word(int'(peek_sel[2:0]), int'(peek_sel[6:3]));
    end else if (peek_sel >= 8'h40) begin
      expected = peek_sel[1:0] == 2'd3 ? '0 :
          model_word(8 + int'(peek_sel[1:0]), int'(peek_sel[5:2]));
    end else if (peek_sel >= 8'h30 && peek_sel < 8'h30 + FaultSelW'(NumGens)) begin
      expected = 32'(m_gen_faults[int'(peek_sel-8'h30)]);
    end else if (peek_sel == 8'h02) begin
      expected = 32'(m_written) | (32'(m_newest) << 8) | (32'(m_overflow) << 31);
    end else if (peek_sel >= 8'h10 && peek_sel < 8'h20) begin
      n = int'(peek_sel - 8'h10);
      expected = (n / 4 < NumAslots) ? 32'(m_faults[n/4][n%4]) : '0;
    end
    check(peek_rdata === expected, $sformatf(
          "fault_sel %h reads %h, expected %h", peek_sel, peek_rdata, expected));
  endfunction

  function automatic void model_log_step();
    m_event = flog_we;
    if (csr_write && csr_addr == CsrFlogStat) begin
      m_written  = 0;
      m_overflow = 0;
    end else if (flog_we) begin
      if (m_written >= int'(FlogEntries)) m_overflow = 1;
      if (m_written < 255) m_written++;
    end
    if (flog_we) begin
      m_newest = (m_newest + 1) % FlogEntries;
      m_records[m_newest] = record;
    end
    if (csr_write && csr_addr == CsrFlogSel) m_select = int'(select);
    if (count_we && int'(count_slot) < NumAslots && m_faults[count_slot][count_class] < 65535) begin
      m_faults[count_slot][count_class]++;
    end
    if (count_gen_we && m_gen_faults[count_gen_idx] < 65535) m_gen_faults[count_gen_idx]++;
  endfunction

  // STIMULUS
  task automatic reset_all();
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    rst_n   = 1'b1;
    m_mark  = 0;
    m_perm  = 0;
    m_level = 0;
    m_run   = 0;
    foreach (m_records[i]) m_records[i] = '0;
    m_newest = FlogEntries - 1;
    m_written = 0;
    m_overflow = 0;
    m_select = 0;
    m_event = 0;
    foreach (m_faults[s, c]) m_faults[s][c] = 0;
    foreach (m_gen_faults[k]) m_gen_faults[k] = 0;
  endtask

  task automatic run_random(int unsigned seed, int burst);
    void'($urandom(seed));
    reset_all();
    for (int n = 0; n < Cycles; n++) begin
      // bucket inputs
      if (chance(1)) begin
        weight = BucketW'($urandom_range(1, 12));
        threshold = BucketW'($urandom_range(4, 40));
        run_length = ClearRunW'($urandom_range(0, 6));
      end
      leak = chance(15);
      charge = chance(4);
      ground_we = !charge && chance(2);
      ground_bit = chance(50);
      compare = !charge && !ground_we && chance(40);
      agree = chance(85);

      // fault-log inputs, in bursts of records as several pairs of a bundle give
      flog_we = chance(burst);
      record = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      count_we = chance(burst);
      count_slot = FuIdW'($urandom_range(NumAslots - 1));
      count_class = opclass_e'($urandom_range(3));
      count_gen_we = chance(burst);
      count_gen_idx = GenIdxW'($urandom_range(NumGens - 1));
      csr_addr = random_addr();
      csr_write = !flog_we && chance(5) && csr_addr inside {CsrFlogStat, CsrFlogSel};
      select = FlogIdxW'($urandom);
      peek_sel = random_sel();

      #1;
      check(charge_permanent === (int'(sat_charge()) > int'(threshold)),
            "charge_permanent does not follow the charged level");
      check_read();
      check_peek();
      @(posedge clk);
      model_bucket_step();
      model_log_step();
      #1;
      check(mark === m_mark && perm === m_perm && int'(level) == m_level, $sformatf(
            "bucket: mark %0b perm %0b level %0d, expected %0b %0b %0d",
            mark,
            perm,
            level,
            m_mark,
            m_perm,
            m_level
            ));
      check(flog_event === m_event, "fault_event does not follow the record write");
    end
    flog_we   = 1'b0;
    csr_write = 1'b0;
  endtask

  function automatic int sat_charge();
    int leaked;
    int charged;
    leaked  = (leak && m_level != 0) ? m_level - 1 : m_level;
    charged = leaked + int'(weight);
    return charged > 255 ? 255 : charged;
  endfunction

  // GENERATOR VOTES
  // Episodes of nd_gen_vote against a model of the generator rules: the
  // third pick, the vote, the record, the bucket charge and the retry.
  logic g_valid = 1'b0;
  logic [PcW-1:0] g_pc = '0;
  gen_c_t [NumLslots-1:0] g_gen = '0;
  logic g_start = 1'b0;
  logic g_commit = 1'b0;
  logic g_leave = 1'b0;
  logic g_active = 1'b0;
  logic g_log_busy = 1'b0;
  logic g_rewind = 1'b0;
  logic [GenValueW-1:0] g_third_value = '0;
  logic [NumGens-1:0] g_ground_we = '0;
  logic [NumGens-1:0] g_ground_bit = '0;
  logic g_idle;
  logic g_fail;
  logic g_retry;
  logic g_third_req;
  logic [LsIdxW-1:0] g_third_access;
  logic [LsIdxW-1:0] g_third_slot;
  logic g_third_chk;
  logic g_vote;
  flog_record_t g_record;
  logic g_count;
  logic [GenIdxW-1:0] g_count_idx;
  logic [NumGens-1:0] g_marks;
  logic [NumGens-1:0] g_perm;
  logic [NumGens-1:0][BucketW-1:0] g_level;
  logic [NumGens-1:0] g_compare;

  nd_gen_vote u_gen (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .core_rst_ni   (rst_n),
      .valid_i       (g_valid),
      .pc_i          (g_pc),
      .gen_i         (g_gen),
      .start_i       (g_start),
      .commit_i      (g_commit),
      .leave_i       (g_leave),
      .active_i      (g_active),
      .log_busy_i    (g_log_busy),
      .rewind_k_i    (g_rewind),
      .cycle_i       (32'(n_cycle)),
      .idle_o        (g_idle),
      .fail_o        (g_fail),
      .retry_o       (g_retry),
      .third_req_o   (g_third_req),
      .third_access_o(g_third_access),
      .third_slot_o  (g_third_slot),
      .third_chk_o   (g_third_chk),
      .third_value_i (g_third_value),
      .vote_o        (g_vote),
      .record_o      (g_record),
      .count_o       (g_count),
      .count_idx_o   (g_count_idx),
      .weight_i      (BucketWeightReset),
      .threshold_i   (BucketThresholdReset),
      .run_length_i  ('0),
      .leak_i        (1'b0),
      .ground_we_i   (g_ground_we),
      .ground_bit_i  (g_ground_bit),
      .marks_o       (g_marks),
      .perm_o        (g_perm),
      .level_o       (g_level),
      .compare_o     (g_compare)
  );

  int n_cycle = 0;
  int gen_votes = 0;
  int gen_marked = 0;
  int gen_failed = 0;
  int gen_transient = 0;
  int gen_retries = 0;
  always @(posedge clk) n_cycle++;

  // generator model
  bit gm_mark [NumGens];
  int gm_level[NumGens];

  function automatic int nxt(int l);
    return (l + 1) % NumLslots;
  endfunction

  function automatic int gm_third(int access, int voted);
    int busy;
    int own;
    busy = 0;
    for (int l = 0; l < NumLslots; l++) begin
      if (voted[l]) busy |= (1 << (2 * l)) | (1 << (2 * nxt(l) + 1));
    end
    own = 2 * nxt(nxt(access));
    if (!gm_mark[own] && !busy[own]) return own;
    for (int g = 0; g < NumGens; g++) begin
      if (!gm_mark[g] && !busy[g]) return g;
    end
    return 7;
  endfunction

  function automatic logic [GenValueW-1:0] small_value();
    return {30'd0, 2'($urandom_range(3)), 30'd0, 2'($urandom_range(3))};
  endfunction

  task automatic gen_tick();
    @(posedge clk);
    #1;
  endtask

  // One bundle at C: voted if it mismatches, then rewound or committed.
  // The retry of an access voted without a third is checked on the bundle
  // that follows a rewind.
  task automatic gen_episode(input bit retry_expected, input int retry_mask, input logic [31:0] pc,
                             output int transient_mask, output bit rewound);
    int voted;
    int third[NumLslots];
    int answer[NumLslots];  // 0 AGU copy, 1 checker copy, 2 neither
    int recorded;
    int cycles;
    bit fail_expected;
    bit retry_seen;
    logic [1:0] ask_q;
    logic [1:0][LsIdxW-1:0] access_q;

    transient_mask = 0;
    rewound = 0;
    g_valid = 1'b1;
    g_pc = pc;
    voted = 0;
    for (int l = 0; l < NumLslots; l++) begin
      g_gen[l].valid = chance(70);
      g_gen[l].agu_value = small_value();
      g_gen[l].chk_value = chance(50) ? g_gen[l].agu_value : small_value();
      g_gen[l].diff = g_gen[l].agu_value != g_gen[l].chk_value;
      g_gen[l].agu_err = gm_mark[2*l];
      g_gen[l].chk_err = gm_mark[2*nxt(l)+1];
      if (!g_gen[l].valid) g_gen[l] = '0;
      if (g_gen[l].valid && g_gen[l].diff && !g_gen[l].agu_err && !g_gen[l].chk_err)
        voted |= 1 << l;
      answer[l] = $urandom_range(2);
    end
    #1;
    retry_seen = retry_expected && (voted & retry_mask) != 0;
    check(g_retry === retry_seen, $sformatf("retry %b, expected %b", g_retry, retry_seen));
    if (retry_seen) gen_retries++;
    if (voted == 0 || retry_seen) begin
      // commit or take the machine check, and count the marked compares
      g_commit = !retry_seen;
      g_leave  = 1'b1;
      #1;
      for (int g = 0; g < NumGens; g++) begin
        bit expected;
        expected = 0;
        for (int l = 0; l < NumLslots; l++) begin
          if (g_commit && g_gen[l].valid && g_gen[l].agu_err != g_gen[l].chk_err
              && g == (g_gen[l].agu_err ? 2 * l : 2 * nxt(
                  l
              ) + 1))
            expected = 1;
        end
        check(g_compare[g] === expected, $sformatf("compare of generator %0d", g));
      end
      gen_tick();
      g_commit = 1'b0;
      g_leave  = 1'b0;
      g_valid  = 1'b0;
      return;
    end

    for (int l = 0; l < NumLslots; l++) third[l] = voted[l] ? gm_third(l, voted) : 7;
    g_start = 1'b1;
    gen_tick();
    g_start = 1'b0;
    g_active = 1'b1;
    recorded = 0;
    fail_expected = 0;
    ask_q = '0;
    access_q = '0;
    cycles = 0;
    forever begin
      g_log_busy = chance(30);
      // answer of a request two cycles old
      if (ask_q[1]) begin
        int a;
        a = int'(access_q[1]);
        unique case (answer[a])
          0: g_third_value = g_gen[a].agu_value;
          1: g_third_value = g_gen[a].chk_value;
          default: g_third_value = g_gen[a].agu_value ^ g_gen[a].chk_value ^ 64'h10_0000_0010;
        endcase
      end else begin
        g_third_value = 64'(chance(50) ? $urandom : 0);
      end
      #1;
      if (g_third_req) begin
        int a;
        a = int'(g_third_access);
        check(cycles > 0, "third request in the first cycle of the vote");
        check(voted[a] && third[a] != 7, $sformatf("third request for access %0d", a));
        check(2 * int'(g_third_slot) + int'(g_third_chk) == third[a], $sformatf(
              "third of access %0d is generator %0d, expected %0d",
              a,
              2 * int'(g_third_slot) + int'(g_third_chk),
              third[a]
              ));
      end
      check(!(g_vote && g_log_busy), "generator vote beside an arithmetic vote");
      if (g_vote) begin
        int a;
        int mark;
        vote_outcome_e outcome;
        flog_record_t r;
        a = int'(g_record.orig_slot) / 2;
        check(voted[a] && !recorded[a], $sformatf("record for access %0d", a));
        check((recorded >> a) == 0, $sformatf("access %0d voted after a higher one", a));
        gen_votes++;
        recorded |= 1 << a;
        r = '0;
        r.cycle = 32'(n_cycle);
        r.pc = pc;
        r.gen = 1'b1;
        r.orig_slot = FlogSlotW'(2 * a);
        r.dup_slot = FlogSlotW'(2 * nxt(a) + 1);
        r.third_slot = FlogSlotW'(third[a]);
        r.orig_value = AccW'(g_gen[a].agu_value[31:0]);
        r.dup_value = AccW'(g_gen[a].chk_value[31:0]);
        r.orig_ptr = g_gen[a].agu_value[63:32];
        r.dup_ptr = g_gen[a].chk_value[63:32];
        mark = 7;
        outcome = VoteTransient;
        if (third[a] == 7) begin
          transient_mask |= 1 << a;
          gen_transient++;
        end else begin
          logic [GenValueW-1:0] t;
          t = answer[a] == 0 ? g_gen[a].agu_value : answer[a] == 1 ? g_gen[a].chk_value
              : g_gen[a].agu_value ^ g_gen[a].chk_value ^ 64'h10_0000_0010;
          r.third_value = AccW'(t[31:0]);
          r.third_ptr = t[63:32];
          if (answer[a] == 2) begin
            outcome = VoteMcheck;
            fail_expected = 1;
            gen_failed++;
          end else begin
            mark = answer[a] == 0 ? 2 * nxt(a) + 1 : 2 * a;
            gm_level[mark] = gm_level[mark] + 8 > 255 ? 255 : gm_level[mark] + 8;
            outcome = gm_level[mark] > int'(BucketThresholdReset) ? VotePermanent : VoteMarked;
            gm_mark[mark] = 1;
            gen_marked++;
          end
        end
        r.marked  = FlogSlotW'(mark);
        r.outcome = outcome;
        check(g_record === r, $sformatf("record of access %0d: %h, expected %h", a, g_record, r));
        check(g_count === (mark != 7) && (mark == 7 || int'(g_count_idx) == mark),
              "generator fault count");
      end
      ask_q[1] = ask_q[0];
      access_q[1] = access_q[0];
      ask_q[0] = g_third_req;
      access_q[0] = g_third_access;
      cycles++;
      if (g_idle || cycles >= 30) break;
      gen_tick();
    end
    check(g_idle && cycles <= 12, $sformatf("generator votes end after %0d cycles", cycles));
    gen_tick();
    g_active   = 1'b0;
    g_log_busy = 1'b0;
    check(recorded == voted, $sformatf("records %b for voted accesses %b", recorded, voted));
    check(g_fail === fail_expected, "no-majority flag");
    for (int g = 0; g < NumGens; g++) begin
      check(g_marks[g] === gm_mark[g] && int'(g_level[g]) == gm_level[g], $sformatf(
            "generator %0d mark %b level %0d, expected %b %0d",
            g,
            g_marks[g],
            g_level[g],
            gm_mark[g],
            gm_level[g]
            ));
    end
    if (fail_expected) begin
      g_leave = 1'b1;
      gen_tick();
      g_leave = 1'b0;
    end else begin
      g_rewind = 1'b1;
      rewound  = 1;
      gen_tick();
      g_rewind = 1'b0;
    end
    g_valid = 1'b0;
    gen_tick();
  endtask

  task automatic run_gen(int unsigned seed, int episodes);
    int transient;
    bit rewound;
    bit retry;
    int retry_mask;
    logic [31:0] pc;
    void'($urandom(seed));
    reset_all();
    foreach (gm_mark[g]) begin
      gm_mark[g]  = 0;
      gm_level[g] = 0;
    end
    retry = 0;
    retry_mask = 0;
    pc = 32'h100;
    for (int e = 0; e < episodes; e++) begin
      // FAULTVEC write: a 1 sets the mark, a 0 clears mark and level
      if (chance(20)) begin
        for (int g = 0; g < NumGens; g++) begin
          g_ground_bit[g] = chance(25);
          if (g_ground_bit[g]) begin
            gm_mark[g] = 1;
          end else begin
            gm_mark[g]  = 0;
            gm_level[g] = 0;
          end
        end
        g_ground_we = '1;
        gen_tick();
        g_ground_we = '0;
      end
      if (!retry) pc = pc + 32'h10;
      gen_episode(retry, retry_mask, pc, transient, rewound);
      retry = rewound && transient != 0;
      retry_mask = transient;
    end
    $display(
        "generator votes: %0d, %0d marked, %0d without majority, %0d without a third, %0d retries",
        gen_votes, gen_marked, gen_failed, gen_transient, gen_retries);
  endtask

  initial begin
    run_random(1, 3);
    run_random(2, 40);
    run_gen(3, 3000);
    $display("tb_vote: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_vote failed");
    $finish;
  end

endmodule
