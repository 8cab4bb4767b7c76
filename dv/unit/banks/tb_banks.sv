// Directed bank conflicts on nd_dtcm, with counts expected from the arbitration rules of doc/.
module tb_banks;
  import nd_pkg::*;
  import nd_lsu_pkg::*;

  localparam int unsigned Requesters = 6;
  localparam int unsigned L0 = 0;
  localparam int unsigned L1 = 1;
  localparam int unsigned L2 = 2;
  localparam int unsigned Dma = 3;
  localparam int unsigned Store = 4;
  localparam int unsigned Debug = 5;
  localparam int unsigned Timeout = 200;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic counting = 1'b0;

  always #5 clk = ~clk;

  // REQUESTERS
  // Each requester holds its request until it is granted and then moves to
  // the next row of its bank until its accesses are done. Writes are full
  // doublewords into an all-zero array, so nothing locks a bank and the
  // scrubber never corrects.
  int unsigned                             pending    [Requesters] = '{default: 0};
  logic        [     BankW-1:0]            bank       [Requesters];
  logic        [      RowW-1:0]            row        [Requesters];
  logic        [Requesters-1:0]            granted;
  int unsigned                             first_grant[Requesters];
  int unsigned                             cycle = 0;

  logic        [ NumLslots-1:0]            ld_req;
  logic        [ NumLslots-1:0][BankW-1:0] ld_bank;
  logic        [ NumLslots-1:0][ RowW-1:0] ld_row;
  logic        [ NumLslots-1:0]            ld_gnt;
  logic                                    sb_urgent;
  logic                                    dma_block;
  logic                                    sb_gnt;
  logic                                    dma_gnt;
  logic                                    dbg_gnt;

  nd_dtcm dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ld_req_i       (ld_req),
      .ld_bank_i      (ld_bank),
      .ld_row_i       (ld_row),
      .ld_gnt_o       (ld_gnt),
      .fix_i          ('0),
      .fix_dword_i    ('0),
      .sb_req_i       (pending[Store] != 0),
      .sb_urgent_i    (sb_urgent),
      .sb_bank_i      (bank[Store]),
      .sb_row_i       (row[Store]),
      .sb_wdata_i     (64'h0),
      .sb_strb_i      (8'hff),
      .sb_rmw_i       (1'b0),
      .sb_gnt_o       (sb_gnt),
      .sb_rmw_done_o  (),
      .sb_rmw_err_o   (),
      .dma_req_i      (pending[Dma] != 0),
      .dma_we_i       (1'b1),
      .dma_dword_i    ({row[Dma], bank[Dma]}),
      .dma_wdata_i    (64'h0),
      .dma_strb_i     (8'hff),
      .dma_block_i    (dma_block),
      .dma_gnt_o      (dma_gnt),
      .dma_rsp_valid_o(),
      .dma_rsp_rdata_o(),
      .dma_rsp_err_o  (),
      .dbg_req_i      (pending[Debug] != 0),
      .dbg_we_i       (1'b0),
      .dbg_dword_i    ({row[Debug], bank[Debug]}),
      .dbg_wdata_i    (64'h0),
      .dbg_strb_i     (8'h00),
      .dbg_block_i    (1'b0),
      .dbg_gnt_o      (dbg_gnt),
      .dbg_rsp_valid_o(),
      .dbg_rsp_rdata_o(),
      .dbg_rsp_err_o  (),
      .bank_rdata_o   (),
      .bank_gnt_o     (),
      .bank_locked_o  (),
      .fix_count_o    ()
  );

  assign granted = {dbg_gnt, sb_gnt, dma_gnt, ld_gnt};

  for (genvar s = 0; s < NumLslots; s++) begin : g_load
    assign ld_req[s]  = pending[s] != 0;
    assign ld_bank[s] = bank[s];
    assign ld_row[s]  = row[s];
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int r = 0; r < Requesters; r++) begin
      if (granted[r] && pending[r] != 0) begin
        if (first_grant[r] == 0) first_grant[r] <= cycle;
        pending[r] <= pending[r] - 1;
        row[r] <= row[r] + 1'b1;
      end
    end
  end

  // LOAD ORDER REFERENCE
  // Loads on one row share a read. On a bank where the loads read different rows, the slot
  // after the last winner goes first and the winner goes last, and only such a conflict
  // moves the turn. Whenever the loads get a bank, the granted set must be the first load and
  // the loads on its row.
  int unsigned last_winner[DtcmBanks];
  int unsigned order_errors = 0;
  int unsigned order_checks = 0;
  int unsigned turns_moved = 0;

  function automatic int unsigned first_load(int unsigned which_bank,
                                             logic [NumLslots-1:0] on_bank);
    int unsigned slot;
    slot = last_winner[which_bank];
    for (int i = 0; i < NumLslots; i++) begin
      slot = (slot + 1) % NumLslots;
      if (on_bank[slot]) return slot;
    end
    return last_winner[which_bank];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < DtcmBanks; b++) last_winner[b] = NumLslots - 1;
    end else begin
      for (int b = 0; b < DtcmBanks; b++) begin
        logic        [NumLslots-1:0] on_bank;
        logic        [NumLslots-1:0] expected;
        int unsigned                 first;
        for (int s = 0; s < NumLslots; s++) on_bank[s] = ld_req[s] && ld_bank[s] == BankW'(b);
        if (on_bank != '0 && (ld_gnt & on_bank) != '0) begin
          first = first_load(b, on_bank);
          for (int s = 0; s < NumLslots; s++)
          expected[s] = on_bank[s] && ld_row[s] == ld_row[first];
          order_checks++;
          if ((ld_gnt & on_bank) != expected) begin
            order_errors++;
            $display("ERROR bank %0d load grants %b, expected %b", b, ld_gnt & on_bank, expected);
          end
          if (expected != on_bank) begin
            last_winner[b] = first;
            turns_moved++;
          end
        end
      end
    end
  end

  // CHECKS
  int unsigned errors = 0;
  int unsigned cases_passed = 0;
  int unsigned cases_failed = 0;
  int unsigned case_errors = 0;
  int unsigned case_start = 0;
  int unsigned case_order_errors = 0;

  function automatic void expect_count(string what, longint unsigned seen, longint unsigned low,
                                       longint unsigned high);
    if (seen < low || seen > high) begin
      errors++;
      case_errors++;
      if (low == high) $display("ERROR %s: %0d, expected %0d", what, seen, low);
      else $display("ERROR %s: %0d, expected %0d to %0d", what, seen, low, high);
    end
  endfunction

  function automatic void expect_exact(string what, longint unsigned seen, longint unsigned value);
    expect_count(what, seen, value, value);
  endfunction

  // CASE FRAME
  task automatic start_case(string name);
    @(negedge clk);
    $display("case %s", name);
    case_errors = 0;
    dut.u_bank_monitor.clear();
    dut.u_tight_monitor.clear();
    for (int r = 0; r < Requesters; r++) first_grant[r] = 0;
    case_start = cycle;
    case_order_errors = order_errors;
    counting = 1'b1;
  endtask

  task automatic request(int unsigned who, int unsigned which_bank, int unsigned first_row,
                         int unsigned accesses);
    bank[who] = BankW'(which_bank);
    row[who] = RowW'(first_row);
    pending[who] = accesses;
  endtask

  // Runs the requests set at this falling edge to the end, and leaves a few
  // idle cycles so that the scrubber's wait is over before the counts are read.
  task automatic run_case();
    int unsigned waited = 0;
    bit busy = 1'b1;
    while (busy && waited < Timeout) begin
      @(negedge clk);
      waited++;
      busy = 1'b0;
      for (int r = 0; r < Requesters; r++) if (pending[r] != 0) busy = 1'b1;
    end
    expect_exact("requests left at the time-out", busy, 0);
    repeat (20) @(negedge clk);
    counting = 1'b0;
    dut.u_bank_monitor.report();
    for (int r = 0; r < Requesters; r++)
      if (first_grant[r] != 0) first_grant[r] = first_grant[r] - case_start;
  endtask

  task automatic end_case();
    expect_exact("load grants against the reference order", order_errors - case_order_errors, 0);
    if (case_errors == 0) cases_passed++;
    else cases_failed++;
    sb_urgent = 1'b0;
    dma_block = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // The scrubber is the only requester not driven here, so its own counts
  // are checked only where a case is about it.
  function automatic void expect_core(longint unsigned l0_l1, longint unsigned load_dma,
                                      longint unsigned store_dma, longint unsigned dma_wait,
                                      longint unsigned dma_longest, longint unsigned debug);
    expect_exact("L0/L1 conflicts", dut.u_bank_monitor.counts.l0_l1, l0_l1);
    expect_exact("load/DMA conflicts", dut.u_bank_monitor.counts.load_dma, load_dma);
    expect_exact("store/DMA conflicts", dut.u_bank_monitor.counts.store_dma, store_dma);
    expect_exact("DMA wait", dut.u_bank_monitor.counts.dma_wait, dma_wait);
    expect_exact("DMA longest wait", dut.u_bank_monitor.counts.dma_longest, dma_longest);
    expect_exact("debug conflicts", dut.u_bank_monitor.counts.debug, debug);
    expect_exact("DMA waits over the bound", dut.u_bank_monitor.over_bound, 0);
  endfunction

  // CASES
  initial begin
    sb_urgent = 1'b0;
    dma_block = 1'b0;
    for (int r = 0; r < Requesters; r++) begin
      bank[r] = '0;
      row[r] = '0;
      first_grant[r] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (40) @(negedge clk);

    // Two loads of one bundle to one bank and different rows take turns, so
    // the second is granted one cycle after the first.
    start_case("two loads of one bundle to one bank");
    request(L0, 3, 5, 1);
    request(L1, 3, 9, 1);
    run_case();
    expect_core(1, 0, 0, 0, 0, 0);
    expect_exact("cycles between the two load grants",
                 first_grant[L0] > first_grant[L1] ?
                     first_grant[L0] - first_grant[L1] : first_grant[L1] - first_grant[L0],
                 1);
    end_case();

    // Two loads of the same row share one read.
    start_case("two loads of one bundle to one row");
    request(L0, 3, 12, 1);
    request(L1, 3, 12, 1);
    run_case();
    expect_core(0, 0, 0, 0, 0, 0);
    expect_exact("cycles between the two load grants", first_grant[L0] - first_grant[L1], 0);
    end_case();

    // Three loads of one row share one read.
    start_case("three loads of one bundle to one row");
    request(L0, 3, 12, 1);
    request(L1, 3, 12, 1);
    request(L2, 3, 12, 1);
    run_case();
    expect_core(0, 0, 0, 0, 0, 0);
    expect_exact("L1 grant after the L0 grant", first_grant[L1] - first_grant[L0], 0);
    expect_exact("L2 grant after the L0 grant", first_grant[L2] - first_grant[L0], 0);
    end_case();

    // Three loads of one bundle to three banks go in one cycle.
    start_case("three loads of one bundle to three banks");
    request(L0, 1, 20, 1);
    request(L1, 2, 21, 1);
    request(L2, 5, 22, 1);
    run_case();
    expect_core(0, 0, 0, 0, 0, 0);
    expect_exact("L1 grant after the L0 grant", first_grant[L1] - first_grant[L0], 0);
    expect_exact("L2 grant after the L0 grant", first_grant[L2] - first_grant[L0], 0);
    end_case();

    // L0 and L2 read one row and share a read, and L1 takes its turn before or after them.
    start_case("two loads on one row and one on another");
    begin
      int unsigned l1_first;
      l1_first = first_load(6, 3'b111) == L1;
      request(L0, 6, 30, 1);
      request(L1, 6, 31, 1);
      request(L2, 6, 30, 1);
      run_case();
      expect_exact("L2 grant beside the L0 grant", first_grant[L2] - first_grant[L0], 0);
      expect_exact("cycles between the two reads",
                   first_grant[L0] > first_grant[L1] ?
                       first_grant[L0] - first_grant[L1] : first_grant[L1] - first_grant[L0],
                   1);
      expect_exact("L1 before the shared read", first_grant[L1] < first_grant[L0], l1_first);
    end
    end_case();

    // Three loads to one bank and three rows go one per cycle, starting after the winner of
    // the last conflict there, so the first slot changes from round to round.
    for (int round = 0; round < 6; round++) begin
      int unsigned order [NumLslots];
      int unsigned l0_l1;
      start_case($sformatf("three loads of one bundle to one bank, round %0d", round));
      order[0] = first_load(4, 3'b111);
      order[1] = (order[0] + 1) % NumLslots;
      order[2] = (order[0] + 2) % NumLslots;
      l0_l1 = order[0] == L2 ? 2 : 1;
      request(L0, 4, 40 + 3 * round, 1);
      request(L1, 4, 41 + 3 * round, 1);
      request(L2, 4, 42 + 3 * round, 1);
      run_case();
      expect_core(l0_l1, 0, 0, 0, 0, 0);
      for (int k = 1; k < NumLslots; k++) begin
        expect_exact($sformatf("grant of turn %0d after turn %0d", k, k - 1),
                     first_grant[order[k]] - first_grant[order[k-1]], 1);
      end
      end_case();
    end

    // A load goes before the DMA, which waits one cycle.
    start_case("a DMA write to the bank a load reads");
    request(L0, 2, 7, 1);
    request(Dma, 2, 100, 1);
    run_case();
    expect_core(0, 1, 0, 1, 1, 0);
    expect_exact("DMA grant after the load", first_grant[Dma] - first_grant[L0], 1);
    end_case();

    // Both loads go first, one after the other, and the DMA waits two cycles.
    start_case("two loads and a DMA write on one bank");
    request(L0, 4, 1, 1);
    request(L1, 4, 2, 1);
    request(Dma, 4, 200, 1);
    run_case();
    expect_core(1, 2, 0, 2, 2, 0);
    end_case();

    // A DMA write behind a stream of loads on its bank loses 8 cycles in a
    // row and is granted in the ninth. A monitor with a bound of 7 must see
    // one wait over it.
    start_case("a DMA write aged behind a load stream");
    request(L0, 6, 0, 20);
    request(Dma, 6, 300, 1);
    run_case();
    expect_core(0, 9, 0, 8, 8, 0);
    expect_exact("waits over a bound of 7", dut.u_tight_monitor.over_bound, 1);
    end_case();

    // The DMA goes before a store buffer that need not drain, and after one
    // that must.
    start_case("a DMA write and a buffered store on one bank");
    request(Store, 1, 40, 1);
    request(Dma, 1, 400, 1);
    run_case();
    expect_core(0, 0, 1, 0, 0, 0);
    expect_exact("store grant after the DMA", first_grant[Store] - first_grant[Dma], 1);
    end_case();

    start_case("a DMA write and an urgent drain on one bank");
    sb_urgent = 1'b1;
    request(Store, 1, 41, 1);
    request(Dma, 1, 401, 1);
    run_case();
    expect_core(0, 0, 1, 1, 1, 0);
    end_case();

    // A DMA write held back by a buffered store is not granted and does not
    // wait at the bank, even with a load on it.
    start_case("a DMA write waiting on a buffered store");
    dma_block = 1'b1;
    request(Dma, 2, 500, 1);
    request(L0, 2, 80, 5);
    repeat (6) @(negedge clk);
    dma_block = 1'b0;
    run_case();
    expect_core(0, 0, 0, 0, 0, 0);
    expect_exact("DMA cycles on a buffered store", dut.u_bank_monitor.counts.dma_blocked, 6);
    expect_exact("DMA grant after the store", first_grant[Dma], 6);
    end_case();

    // A debug read waits for a load on its bank.
    start_case("a debug read of the bank a load reads");
    request(L1, 0, 60, 1);
    request(Debug, 0, 61, 1);
    run_case();
    expect_core(0, 0, 0, 0, 0, 1);
    expect_exact("debug wait", dut.u_bank_monitor.counts.debug_wait, 1);
    expect_exact("debug grants", dut.u_bank_monitor.counts.debug_grants, 1);
    end_case();

    // With one bank held for 64 cycles and the others free, the walk, which
    // reads one doubleword every two cycles in address order, comes to the
    // held bank within 16 cycles and then waits for the rest of the 64.
    start_case("the scrubber behind a load stream");
    request(L0, 5, 0, 64);
    run_case();
    expect_count("scrubber wait", dut.u_bank_monitor.counts.scrub_wait, 48, 64);
    expect_exact("scrubber longest wait", dut.u_bank_monitor.counts.scrub_longest,
                 dut.u_bank_monitor.counts.scrub_wait);
    expect_exact("load/scrubber conflicts", dut.u_bank_monitor.counts.load_scrub,
                 dut.u_bank_monitor.counts.scrub_wait);
    expect_exact("DMA/scrubber conflicts", dut.u_bank_monitor.counts.dma_scrub, 0);
    expect_core(0, 0, 0, 0, 0, 0);
    end_case();

    start_case("the scrubber behind a DMA stream");
    request(Dma, 7, 0, 64);
    run_case();
    expect_count("scrubber wait", dut.u_bank_monitor.counts.scrub_wait, 48, 64);
    expect_exact("scrubber longest wait", dut.u_bank_monitor.counts.scrub_longest,
                 dut.u_bank_monitor.counts.scrub_wait);
    expect_exact("DMA/scrubber conflicts", dut.u_bank_monitor.counts.dma_scrub,
                 dut.u_bank_monitor.counts.scrub_wait);
    expect_exact("load/scrubber conflicts", dut.u_bank_monitor.counts.load_scrub, 0);
    expect_exact("DMA grants", dut.u_bank_monitor.counts.dma_grants, 64);
    expect_core(0, 0, 0, 0, 0, 0);
    end_case();

    // With nothing else on the banks the scrubber never waits.
    start_case("the scrubber alone");
    repeat (64) @(negedge clk);
    run_case();
    expect_exact("scrubber wait", dut.u_bank_monitor.counts.scrub_wait, 0);
    expect_count("scrubber grants", dut.u_bank_monitor.counts.scrub_grants, 41, 43);
    end_case();

    // The reference must have seen load grants and moved the turn, or it checked nothing.
    if (order_checks == 0 || turns_moved == 0) begin
      $display("ERROR load order reference idle: %0d checks, %0d turns", order_checks, turns_moved);
      cases_failed++;
    end
    $display("load order: %0d checks, %0d turns moved, %0d errors", order_checks, turns_moved,
             order_errors);
    $display("%0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0) $error("tb_banks: %0d cases failed", cases_failed);
    $finish;
  end

endmodule

bind nd_dtcm tb_bank_monitor u_bank_monitor (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .count_i     (tb_banks.counting),
    .load_i      (ld_req_i),
    .load_bank_i (ld_bank_i),
    .load_row_i  (ld_row_i),
    .dma_req_i   (dma_req_i),
    .dma_block_i (dma_block_i),
    .dma_we_i    (dma_we_i),
    .dma_dword_i (dma_dword_i),
    .dma_gnt_i   (dma_gnt_o),
    .debug_i     (dbg_ready),
    .debug_bank_i(dbg_bank),
    .debug_gnt_i (dbg_gnt_o),
    .store_i     (sb_req_i),
    .store_bank_i(sb_bank_i),
    .scrub_i     (sc_req),
    .scrub_bank_i(sc_bank),
    .scrub_gnt_i (sc_gnt)
);

bind nd_dtcm tb_bank_monitor #(
    .DmaBound(7),
    .Report  (1'b0)
) u_tight_monitor (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .count_i     (tb_banks.counting),
    .load_i      (ld_req_i),
    .load_bank_i (ld_bank_i),
    .load_row_i  (ld_row_i),
    .dma_req_i   (dma_req_i),
    .dma_block_i (dma_block_i),
    .dma_we_i    (dma_we_i),
    .dma_dword_i (dma_dword_i),
    .dma_gnt_i   (dma_gnt_o),
    .debug_i     (dbg_ready),
    .debug_bank_i(dbg_bank),
    .debug_gnt_i (dbg_gnt_o),
    .store_i     (sb_req_i),
    .store_bank_i(sb_bank_i),
    .scrub_i     (sc_req),
    .scrub_bank_i(sc_bank),
    .scrub_gnt_i (sc_gnt)
);
