// Self-checking testbench of the library wrappers.
module tb_lib;

  localparam int unsigned TmrW = 12;
  localparam logic [TmrW-1:0] TmrReset = 12'ha5c;
  localparam int unsigned SyncW = 4;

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
      $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  // SECDED WIDTHS
  tb_lib_secded #(.DataW(8)) u_secded_8 ();
  tb_lib_secded #(.DataW(32)) u_secded_32 ();
  tb_lib_secded #(.DataW(40)) u_secded_40 ();

  // TRIPLICATED REGISTER
  logic tmr_we = 1'b0;
  logic [TmrW-1:0] tmr_d = '0;
  logic [TmrW-1:0] tmr_q;
  logic tmr_upset;

  nd_tmr_reg #(
      .Width     (TmrW),
      .ResetValue(TmrReset)
  ) u_tmr (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .we_i   (tmr_we),
      .d_i    (tmr_d),
      .q_o    (tmr_q),
      .upset_o(tmr_upset)
  );

  // SYNCHRONIZER
  logic [SyncW-1:0] sync_d = '0;
  logic [SyncW-1:0] sync_q;

  nd_sync #(
      .Width(SyncW)
  ) u_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (sync_d),
      .q_o   (sync_q)
  );

  logic [TmrW-1:0] upset_value;

  // Upset one copy between clock edges, then check that the voter hides it
  // and that the next edge rewrites the copy.
  task automatic upset_copy(int copy, logic [TmrW-1:0] flip, logic [TmrW-1:0] expect_q);
    @(negedge clk);
    upset_value = expect_q ^ flip;
    case (copy)
      0: force u_tmr.g_copy[0].copy_q = upset_value;
      1: force u_tmr.g_copy[1].copy_q = upset_value;
      default: force u_tmr.g_copy[2].copy_q = upset_value;
    endcase
    #1;
    case (copy)
      0: release u_tmr.g_copy[0].copy_q;
      1: release u_tmr.g_copy[1].copy_q;
      default: release u_tmr.g_copy[2].copy_q;
    endcase
    #1;
    check(tmr_q == expect_q && tmr_upset, $sformatf(
          "copy %0d upset: q %h upset %b, expected %h and 1", copy, tmr_q, tmr_upset, expect_q));
    @(posedge clk);
    #1;
    check(
        tmr_q == expect_q && !tmr_upset && u_tmr.g_copy[0].copy_q == expect_q &&
          u_tmr.g_copy[1].copy_q == expect_q && u_tmr.g_copy[2].copy_q == expect_q,
        $sformatf("copy %0d not rewritten: q %h upset %b", copy, tmr_q, tmr_upset));
  endtask

  task automatic tmr_tests();
    logic [TmrW-1:0] value;
    // RESET VALUE AND WRITES
    check(tmr_q == TmrReset && !tmr_upset, $sformatf("reset value %h", tmr_q));
    value = 12'h3c1;
    @(negedge clk);
    tmr_d  = value;
    tmr_we = 1'b1;
    @(negedge clk);
    tmr_we = 1'b0;
    tmr_d  = ~value;
    check(tmr_q == value, $sformatf("written %h, read %h", value, tmr_q));
    repeat (3) @(negedge clk);
    check(tmr_q == value, "value not held with we low");

    // ONE COPY UPSET
    for (int copy = 0; copy < 3; copy++) begin
      upset_copy(copy, 12'h001 << (copy * 3), value);
      upset_copy(copy, '1, value);
    end

    // UPSET DURING A WRITE
    @(negedge clk);
    upset_value = '0;
    force u_tmr.g_copy[1].copy_q = upset_value;
    #1;
    release u_tmr.g_copy[1].copy_q;
    tmr_d  = 12'h0f0;
    tmr_we = 1'b1;
    @(negedge clk);
    tmr_we = 1'b0;
    check(tmr_q == 12'h0f0 && !tmr_upset, $sformatf("write over an upset: q %h", tmr_q));

    // RESET
    rst_n = 1'b0;
    @(negedge clk);
    check(tmr_q == TmrReset && !tmr_upset, $sformatf("after reset %h", tmr_q));
    rst_n = 1'b1;
  endtask

  task automatic sync_tests();
    logic [SyncW-1:0] value;
    for (int n = 0; n < 20; n++) begin
      value = SyncW'($urandom());
      if (value == sync_q) value = ~value;
      @(negedge clk);
      sync_d = value;
      @(negedge clk);
      check(sync_q != value, "synchronizer passed a change after one edge");
      @(negedge clk);
      check(sync_q == value, $sformatf(
            "synchronizer output %h after two edges, expected %h", sync_q, value));
    end
    rst_n = 1'b0;
    @(negedge clk);
    check(sync_q == '0, "synchronizer not cleared by reset");
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    #1;
    tmr_tests();
    sync_tests();
    while (!(u_secded_8.done && u_secded_32.done && u_secded_40.done)) #10;
    passed += u_secded_8.passed + u_secded_32.passed + u_secded_40.passed;
    failed += u_secded_8.failed + u_secded_32.failed + u_secded_40.failed;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_lib: %0d checks failed", failed);
    $finish;
  end

endmodule
