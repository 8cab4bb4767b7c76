// Random testbench of the leaky bucket and the fault log against models written from doc/pairs.rst.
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
  logic csr_write = 1'b0;
  logic [CsrAddrW-1:0] csr_addr = '0;
  logic [FlogIdxW-1:0] select = '0;
  logic csr_hit;
  logic [31:0] csr_rdata;
  logic flog_event;
  logic [FaultSelW-1:0] peek_sel = '0;
  logic [31:0] peek_rdata;

  nd_fault_log u_log (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .we_i         (flog_we),
      .record_i     (record),
      .count_i      (count_we),
      .count_slot_i (count_slot),
      .count_class_i(count_class),
      .write_i      (csr_write),
      .addr_i       (csr_addr),
      .select_i     (select),
      .hit_o        (csr_hit),
      .rdata_o      (csr_rdata),
      .peek_sel_i   (peek_sel),
      .peek_rdata_o (peek_rdata),
      .event_o      (flog_event)
  );

  // fault-log model
  flog_record_t m_records[FlogEntries];
  int m_newest;
  int m_written;
  bit m_overflow;
  int m_select;
  int m_faults[NumAslots][NumOpClass];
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
        9'd0,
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
      6: word = {8'd0, r.third_value[AccW-1-:8], r.dup_value[AccW-1-:8], r.orig_value[AccW-1-:8]};
      default: word = {8'd0, r.third_flags, r.dup_flags, r.orig_flags};
    endcase
    return word;
  endfunction

  function automatic logic [CsrAddrW-1:0] random_addr();
    unique case ($urandom_range(
        3
    ))
      0: return CsrFlogStat;
      1: return CsrFlogSel;
      2: return CsrFaultCount0 + CsrAddrW'($urandom_range(15));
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
      1: return 8'h10 + FaultSelW'($urandom_range(15));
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

  initial begin
    run_random(1, 3);
    run_random(2, 40);
    $display("tb_vote: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_vote failed");
    $finish;
  end

endmodule
