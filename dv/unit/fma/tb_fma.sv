// Unit testbench of nd_fma: reference vectors through E1 to E4 with holds and bubbles.
module tb_fma;
  import nd_pkg::*;

  localparam int unsigned MaxVectors = 1 << 20;
  localparam int unsigned NumModes = 4;
  localparam int unsigned NumStages = 4;  // E1 to E4
  localparam int StageE4 = 3;
  localparam int Bubble = -1;
  localparam int unsigned HoldPercent = 10;
  localparam int unsigned BubblePercent = 10;

  typedef struct packed {
    logic [7:0]      opcode;
    logic [7:0]      mode;
    logic [Xlen-1:0] a;
    logic [Xlen-1:0] b;
    logic [Xlen-1:0] c;
    logic [Xlen-1:0] result;
    logic [7:0]      flags;
  } vector_t;

  logic                clk;
  logic                rst_n;
  logic                valid;
  aop_e                opcode;
  frm_e                rounding;
  logic    [ Xlen-1:0] a;
  logic    [ Xlen-1:0] b;
  logic    [ Xlen-1:0] c;
  logic                enable;
  logic    [ Xlen-1:0] result;
  logic    [FlagW-1:0] flags;

  vector_t             vectors     [MaxVectors];
  bit                  bad         [MaxVectors];
  int                  num_vectors;
  int                  stage_vec   [ NumStages];
  int                  checks;
  int                  mismatches;

  nd_fma u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .valid   (valid),
      .opcode  (opcode),
      .rounding(rounding),
      .a       (a),
      .b       (b),
      .c       (c),
      .en_e2   (enable),
      .en_e3   (enable),
      .en_e4   (enable),
      .result  (result),
      .flags   (flags)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // VECTOR FILE
  task automatic load_vectors(input string path);
    int fd;
    fd = $fopen({path, ".count"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s.count", path);
    if ($fscanf(fd, "%d", num_vectors) != 1) $fatal(1, "no count in %s.count", path);
    $fclose(fd);
    if (num_vectors <= 0 || num_vectors > MaxVectors)
      $fatal(1, "bad vector count %0d", num_vectors);
    for (int i = 0; i < num_vectors; i++) vectors[i] = 'x;
    $readmemh(path, vectors, 0, num_vectors - 1);
    for (int i = 0; i < num_vectors; i++) begin
      if ($isunknown(vectors[i])) $fatal(1, "vector %0d of %s is unreadable", i, path);
    end
  endtask

  // DRIVE AND CHECK
  task automatic drive(input int index);
    valid = (index != Bubble);
    if (index == Bubble) begin
      opcode = aop_e'($urandom_range(6'h1e, 6'h18));
      rounding = frm_e'($urandom_range(3));
      a = Xlen'($urandom);
      b = Xlen'($urandom);
      c = Xlen'($urandom);
    end else begin
      opcode = aop_e'(vectors[index].opcode[OpcodeW-1:0]);
      rounding = frm_e'(vectors[index].mode[FrmW-1:0]);
      a = vectors[index].a;
      b = vectors[index].b;
      c = vectors[index].c;
    end
  endtask

  task automatic check_e4();
    int index;
    index = stage_vec[StageE4];
    if (index == Bubble) return;
    checks++;
    if (result !== vectors[index].result || flags !== vectors[index].flags) begin
      mismatches++;
      bad[index] = 1'b1;
      if (mismatches <= 20) begin
        $error(
            "vector %0d opcode %02h mode %0d a %h b %h c %h: result %h flags %02h, expected %h %02h",
            index, vectors[index].opcode, vectors[index].mode, vectors[index].a, vectors[index].b,
            vectors[index].c, result, flags, vectors[index].result, vectors[index].flags);
      end
    end
  endtask

  // A hold freezes every stage with E1 kept, as a hold at C does in the core.
  task automatic run_vectors();
    int next;
    int roll;
    next = 0;
    for (int s = 0; s < NumStages; s++) stage_vec[s] = Bubble;
    drive(Bubble);
    while (next < num_vectors || stage_vec[0] != Bubble || stage_vec[1] != Bubble
           || stage_vec[2] != Bubble || stage_vec[3] != Bubble) begin
      roll   = $urandom_range(99);
      enable = roll >= HoldPercent;
      @(posedge clk);
      if (enable) begin
        for (int s = NumStages - 1; s > 0; s--) stage_vec[s] = stage_vec[s-1];
        if (next < num_vectors && $urandom_range(99) >= BubblePercent) begin
          stage_vec[0] = next;
          next++;
        end else begin
          stage_vec[0] = Bubble;
        end
      end
      #1;
      drive(stage_vec[0]);
      check_e4();
    end
  endtask

  // MAIN
  initial begin
    string outdir;
    int passed;
    int failed;
    int mode_total[NumModes];
    int mode_failed[NumModes];
    if (!$value$plusargs("OUTDIR=%s", outdir)) outdir = ".";
    load_vectors($sformatf("%s/vec%0d", outdir, Xlen));

    rst_n  = 1'b0;
    enable = 1'b1;
    drive(Bubble);
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    checks = 0;
    mismatches = 0;
    run_vectors();

    passed = 0;
    failed = 0;
    for (int m = 0; m < NumModes; m++) begin
      mode_total[m]  = 0;
      mode_failed[m] = 0;
    end
    for (int i = 0; i < num_vectors; i++) begin
      mode_total[vectors[i].mode]++;
      if (bad[i]) begin
        failed++;
        mode_failed[vectors[i].mode]++;
      end else begin
        passed++;
      end
    end
    for (int m = 0; m < NumModes; m++) begin
      $display("rounding mode %0d: %0d vectors, %0d failed", m, mode_total[m], mode_failed[m]);
    end
    $display("%0d checks in E4 under holds, %0d mismatched", checks, mismatches);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed != num_vectors) $error("nd_fma unit test failed");
    $finish;
  end

endmodule
