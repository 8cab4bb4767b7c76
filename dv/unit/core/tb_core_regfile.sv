// Directed test of the register file's write-back of corrected words.
module tb_core_regfile;
  import nd_pkg::*;

  localparam int unsigned NumReads = 2;
  localparam int unsigned NumWrites = 2;
  localparam int unsigned WordW = Xlen + nd_secded_pkg::parity_bits(Xlen) + 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [ NumReads-1:0]               rd_en = '0;
  logic [ NumReads-1:0][RegAddrW-1:0] rd_addr = '0;
  logic [ NumReads-1:0][    Xlen-1:0] rd_data;
  logic [ NumReads-1:0]               rd_single;
  logic [ NumReads-1:0]               rd_double;
  logic [NumWrites-1:0]               wr_en = '0;
  logic [NumWrites-1:0][RegAddrW-1:0] wr_addr = '0;
  logic [NumWrites-1:0][    Xlen-1:0] wr_data = '0;
  logic [  NumRegs-1:0]               recheck = '0;
  logic                               fixed;

  nd_regfile #(
      .NumReads (NumReads),
      .NumWrites(NumWrites)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .single_o (rd_single),
      .double_o (rd_double),
      .wr_en_i  (wr_en),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data),
      .recheck_i(recheck),
      .fixed_o  (fixed)
  );

  int passed = 0;
  int failed = 0;
  int fixes = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n && fixed) fixes++;
  end

  // one W write on port 0, applied at the next edge
  task automatic write_reg(int unsigned r, logic [Xlen-1:0] value);
    wr_en[0]   = 1'b1;
    wr_addr[0] = RegAddrW'(r);
    wr_data[0] = value;
    @(posedge clk);
    #1 wr_en[0] = 1'b0;
  endtask

  task automatic mark(logic [NumRegs-1:0] regs);
    recheck = regs;
    @(posedge clk);
    #1 recheck = '0;
  endtask

  task automatic settle();
    repeat (4) @(posedge clk);
    #1;
  endtask

  logic [WordW-1:0] clean_5;
  logic [WordW-1:0] clean_3;
  logic [WordW-1:0] clean_6;
  logic [WordW-1:0] bad_4;
  logic [WordW-1:0] reference;

  initial begin
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // SINGLE ERROR WRITTEN BACK AND COUNTED ONCE
    write_reg(5, Xlen'(32'h1234_5678));
    clean_5 = u_dut.words_q[5];
    u_dut.words_q[5][3] ^= 1'b1;
    rd_en[0]   = 1'b1;
    rd_addr[0] = RegAddrW'(5);
    #1 check(rd_single[0] && rd_data[0] == Xlen'(32'h1234_5678), "r5 read is corrected");
    fixes = 0;
    mark(NumRegs'(1) << 5);
    settle();
    check(u_dut.words_q[5] == clean_5, "r5 written back");
    check(!rd_single[0], "r5 reads clean after the write-back");
    check(fixes == 1, $sformatf("r5 counted %0d times", fixes));

    // MARKED AGAIN AFTER THE WRITE-BACK: NOTHING COUNTED
    fixes = 0;
    mark(NumRegs'(1) << 5);
    settle();
    check(fixes == 0, $sformatf("clean r5 counted %0d times", fixes));

    // W WRITE IN THE WRITE-BACK CYCLE WINS, THE ERROR IS STILL COUNTED
    write_reg(7, Xlen'(32'h0000_aaaa));
    write_reg(2, Xlen'(32'h0000_5555));
    reference = u_dut.words_q[2];
    u_dut.words_q[7][1] ^= 1'b1;
    fixes   = 0;
    recheck = NumRegs'(1) << 7;
    @(posedge clk);
    #1 recheck = '0;
    wr_en[0]   = 1'b1;
    wr_addr[0] = RegAddrW'(7);
    wr_data[0] = Xlen'(32'h0000_5555);
    @(posedge clk);
    #1 wr_en[0] = 1'b0;
    settle();
    check(u_dut.words_q[7] == reference, "the W write to r7 won");
    check(fixes == 1, $sformatf("r7 counted %0d times", fixes));

    // TWO MARKS AT ONCE
    write_reg(3, Xlen'(32'h0bad_cafe));
    write_reg(6, Xlen'(32'h0600_0006));
    clean_3 = u_dut.words_q[3];
    clean_6 = u_dut.words_q[6];
    u_dut.words_q[3][0] ^= 1'b1;
    u_dut.words_q[6][9] ^= 1'b1;
    fixes = 0;
    mark((NumRegs'(1) << 3) | (NumRegs'(1) << 6));
    settle();
    check(u_dut.words_q[3] == clean_3 && u_dut.words_q[6] == clean_6, "r3 and r6 written back");
    check(fixes == 2, $sformatf("r3 and r6 counted %0d times", fixes));

    // DOUBLE ERROR LEFT FOR THE READER
    write_reg(4, Xlen'(32'h0000_4444));
    u_dut.words_q[4][2] ^= 1'b1;
    u_dut.words_q[4][5] ^= 1'b1;
    bad_4 = u_dut.words_q[4];
    fixes = 0;
    mark(NumRegs'(1) << 4);
    settle();
    rd_addr[0] = RegAddrW'(4);
    #1 check(u_dut.words_q[4] == bad_4, "r4 left as it was");
    check(rd_double[0], "r4 still reads uncorrectable");
    check(fixes == 0, $sformatf("r4 counted %0d times", fixes));

    $display("tb_core_regfile: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_core_regfile failed");
    end
    $finish;
  end

endmodule
