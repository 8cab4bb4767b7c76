// Unit testbench of nd_aslot: reference vectors through the stage protocol.
module tb_aslot;
  import nd_pkg::*;

  localparam int unsigned MaxVectors = 20000;
  localparam int unsigned NumStages = 5;  // E1, E2, E3, E4, C
  localparam int StageE1 = 0;
  localparam int StageE2 = 1;
  localparam int StageE3 = 2;
  localparam int StageE4 = 3;
  localparam int StageC = 4;
  localparam int Bubble = -1;

  typedef struct packed {
    logic [OpcodeW-1:0] opcode;
    logic [CtlW-1:0]    ctl;
    logic [5:0]         amount;
    logic [3:0]         final_stage;  // 2 E2, 4 E4, 5 C, 0 no ready check
    logic [Xlen-1:0]    a;
    logic [Xlen-1:0]    b;
    logic [Xlen-1:0]    c;
    logic [AccW-1:0]    acc;
    logic [AccW-1:0]    result;
    logic [FlagW-1:0]   flags;
  } vector_t;

  logic    clk;
  logic    rst_n;
  vector_t vectors                                                          [MaxVectors];
  int      num_vectors;
  int      passed;
  int      failed;
  int      stage_vec                                                        [ NumStages];
  int      held_two_pass;  // holds met by CMULQ, MAC32 or MUL32 in E1 or E2

  nd_aslot_if slot_if ();

  nd_aslot u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .io    (slot_if.slot)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // VECTOR FILE
  task automatic load_vectors(input string path);
    int fd;
    int fields;
    logic [63:0] value[10];
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open vector file %s", path);
    num_vectors = 0;
    while (!$feof(
        fd
    ) && num_vectors < MaxVectors) begin
      fields = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h\n",
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          value[5],
          value[6],
          value[7],
          value[8],
          value[9]
      );
      if (fields == 10) begin
        vectors[num_vectors] = '{
            opcode: value[0][OpcodeW-1:0],
            ctl: value[1][CtlW-1:0],
            amount: value[2][5:0],
            final_stage: value[3][3:0],
            a: value[4][Xlen-1:0],
            b: value[5][Xlen-1:0],
            c: value[6][Xlen-1:0],
            acc: value[7][AccW-1:0],
            result: value[8][AccW-1:0],
            flags: value[9][FlagW-1:0]
        };
        num_vectors++;
      end else if (fields > 0) begin
        $fatal(1, "vector line %0d has %0d fields", num_vectors + 1, fields);
      end
    end
    $fclose(fd);
    if (num_vectors == 0) $fatal(1, "no vectors in %s", path);
  endtask

  // CHECKS
  task automatic check(input bit ok, input string what, input int index);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) begin
        $error("vector %0d opcode %02h ctl %02h: %s", index, vectors[index].opcode,
               vectors[index].ctl, what);
      end
    end
  endtask

  task automatic check_stages();
    int index;
    logic [3:0] final_stage;
    logic [AccW-1:0] result;
    for (int stage = StageE2; stage <= StageC; stage++) begin
      index = stage_vec[stage];
      if (index == Bubble) continue;
      final_stage = vectors[index].final_stage;
      result = vectors[index].result;
      if (final_stage == 0 && stage != StageC) continue;
      unique case (stage)
        StageE2: begin
          check(slot_if.rdy_e2 == (final_stage == 2), "rdy_e2", index);
          if (final_stage == 2) begin
            check(slot_if.res_e2 == result, $sformatf(
                  "res_e2 %h expected %h", slot_if.res_e2, result), index);
          end
        end
        StageE3: begin
          check(slot_if.rdy_e3 == (final_stage == 2), "rdy_e3", index);
          if (final_stage == 2) begin
            check(slot_if.res_e3 == result, $sformatf(
                  "res_e3 %h expected %h", slot_if.res_e3, result), index);
          end
        end
        StageE4: begin
          check(slot_if.rdy_e4 == (final_stage <= 4), "rdy_e4", index);
          if (final_stage <= 4) begin
            check(slot_if.res_e4 == result, $sformatf(
                  "res_e4 %h expected %h", slot_if.res_e4, result), index);
          end
        end
        default: begin
          check(slot_if.res_c == result, $sformatf("res_c %h expected %h", slot_if.res_c, result),
                index);
          check(slot_if.flags_c == vectors[index].flags, $sformatf(
                "flags_c %h expected %h", slot_if.flags_c, vectors[index].flags), index);
        end
      endcase
    end
  endtask

  // STAGE DRIVE
  task automatic drive_e1(input int index);
    aop_t op;
    op = '0;
    if (index != Bubble) begin
      op.valid = 1'b1;
      op.opcode = aop_e'(vectors[index].opcode);
      op.opclass = aop_class(vectors[index].opcode);
      op.ctl = vectors[index].ctl;
      op.src2 = vectors[index].amount;
    end
    slot_if.e1_valid = (index != Bubble);
    slot_if.e1_op = op;
    slot_if.e1_a = (index != Bubble) ? vectors[index].a : Xlen'($urandom);
    slot_if.e1_b = (index != Bubble) ? vectors[index].b : Xlen'($urandom);
    slot_if.e1_c = (index != Bubble) ? vectors[index].c : Xlen'($urandom);
    slot_if.e1_acc = (index != Bubble) ? vectors[index].acc : AccW'({$urandom, $urandom});
  endtask

  task automatic set_enables(input bit e2, input bit e3, input bit e4, input bit c);
    slot_if.en_e2 = e2;
    slot_if.en_e3 = e3;
    slot_if.en_e4 = e4;
    slot_if.en_c  = c;
  endtask

  function automatic bit is_two_pass(input int index);
    if (index == Bubble) return 1'b0;
    return vectors[index].opcode inside {OpCmulq, OpMac32, OpMul32};
  endfunction

  task automatic clear_pipeline();
    for (int stage = 0; stage < NumStages; stage++) stage_vec[stage] = Bubble;
  endtask

  task automatic check_reset_state();
    check(!slot_if.rdy_e2 && !slot_if.rdy_e3 && !slot_if.rdy_e4, "ready after reset", 0);
  endtask

  // Random holds: hold at C freezes every stage, hold at E1 freezes E1 and
  // sends a bubble into E2, with en_e2 either low or loading the held data.
  task automatic run_vectors(input int reset_at);
    int next;
    int roll;
    bit hold_e1;
    bit held_load;
    next = 0;
    clear_pipeline();
    while (next < num_vectors || stage_vec[StageE1] != Bubble || stage_vec[StageE2] != Bubble ||
           stage_vec[StageE3] != Bubble || stage_vec[StageE4] != Bubble ||
           stage_vec[StageC] != Bubble) begin
      roll = $urandom_range(99);
      hold_e1 = 1'b0;
      if (roll < 16 && (is_two_pass(stage_vec[StageE1]) || is_two_pass(stage_vec[StageE2]))) begin
        held_two_pass++;
      end
      if (next == reset_at) begin
        rst_n = 1'b0;
        set_enables(1'b1, 1'b1, 1'b1, 1'b1);
        @(posedge clk);
        #1 rst_n = 1'b1;
        clear_pipeline();
        check_reset_state();
        next++;
        continue;
      end
      if (roll < 8) begin
        set_enables(1'b0, 1'b0, 1'b0, 1'b0);
        @(posedge clk);
      end else if (roll < 16) begin
        hold_e1   = 1'b1;
        held_load = 1'($urandom_range(1));
        set_enables(held_load, 1'b1, 1'b1, 1'b1);
        // the core shows a held syllable as not valid while it loads E2
        if (held_load && $urandom_range(1) == 1) slot_if.e1_valid = 1'b0;
        @(posedge clk);
        stage_vec[StageC]  = stage_vec[StageE4];
        stage_vec[StageE4] = stage_vec[StageE3];
        stage_vec[StageE3] = stage_vec[StageE2];
        stage_vec[StageE2] = Bubble;
      end else begin
        set_enables(1'b1, 1'b1, 1'b1, 1'b1);
        @(posedge clk);
        stage_vec[StageC]  = stage_vec[StageE4];
        stage_vec[StageE4] = stage_vec[StageE3];
        stage_vec[StageE3] = stage_vec[StageE2];
        stage_vec[StageE2] = stage_vec[StageE1];
        if (next < num_vectors && roll >= 26) begin
          stage_vec[StageE1] = next;
          next++;
        end else begin
          stage_vec[StageE1] = Bubble;
        end
      end
      #1;
      if (!hold_e1) drive_e1(stage_vec[StageE1]);
      else slot_if.e1_valid = (stage_vec[StageE1] != Bubble);
      #1 check_stages();
    end
  endtask

  // FAULT HOOKS
  // A value forced on an operator's result net must reach the slot output.
  localparam int unsigned ProdWidth = 2 * (HalfW + 1);
  localparam logic [Xlen-1:0] Forced = {(Xlen / 4) {4'b1010}};
  localparam logic [Xlen-1:0] ForcedInverse = ~Forced;
  localparam logic [ProdWidth-1:0] LaneForced = {(ProdWidth / 2) {2'b10}};
  localparam logic [ProdWidth-1:0] LaneHalf = ProdWidth'(1) << (HalfW - 1);

  task automatic hook_test();
    clear_pipeline();
    set_enables(1'b1, 1'b1, 1'b1, 1'b1);

    vectors[0] = '0;
    vectors[0].opcode = OpAdd;
    vectors[0].a = Xlen'(1);
    vectors[0].b = Xlen'(2);
    drive_e1(0);
    force u_dut.u_alu.result = Forced;
    @(posedge clk);
    #1 release u_dut.u_alu.result;
    drive_e1(Bubble);
    #1 check(slot_if.res_e2 == AccW'(Forced), "forced ALU result not delivered", 0);

    vectors[0].opcode = OpSll;
    drive_e1(0);
    force u_dut.u_shifter.result = ForcedInverse;
    @(posedge clk);
    #1 release u_dut.u_shifter.result;
    drive_e1(Bubble);
    #1 check(slot_if.res_e2 == AccW'(ForcedInverse), "forced shifter result not delivered", 0);

    vectors[0].opcode = OpMul;
    drive_e1(0);
    force u_dut.g_lane[0].u_mac_lane.result = LaneForced;
    @(posedge clk);
    #1 release u_dut.g_lane[0].u_mac_lane.result;
    drive_e1(Bubble);
    repeat (2) @(posedge clk);
    #1
      check(
          slot_if.res_e4 == AccW'(LaneForced[Xlen-1:0]), "forced lane 0 result not delivered", 0);

    // lane 1 carries the high lane of MUL2Q; 1 x 1 rounds to 0 when healthy
    vectors[0].opcode = OpMul2q;
    vectors[0].a = {Xlen{1'b0}} | (Xlen'(1) << HalfW);
    vectors[0].b = vectors[0].a;
    drive_e1(0);
    force u_dut.g_lane[1].u_mac_lane.result = LaneHalf;
    @(posedge clk);
    #1 release u_dut.g_lane[1].u_mac_lane.result;
    drive_e1(Bubble);
    repeat (2) @(posedge clk);
    #1 check(slot_if.res_e4 == (AccW'(1) << HalfW), "forced lane 1 result not delivered", 0);

    // the FMA net carries the syllable in E4
    vectors[0].opcode = OpFmadd;
    drive_e1(0);
    @(posedge clk);
    #1 drive_e1(Bubble);
    repeat (2) @(posedge clk);
    #1 force u_dut.g_fma.u_fma.result = Forced;
    @(posedge clk);
    #1 release u_dut.g_fma.u_fma.result;
    check(slot_if.res_c == AccW'(Forced), "forced FMA result not delivered", 0);
  endtask

  // MAIN
  initial begin
    string path;
    int seed;
    passed = 0;
    failed = 0;
    held_two_pass = 0;
    if (!$value$plusargs("vectors=%s", path)) begin
      if (!$value$plusargs("OUTDIR=%s", path)) $fatal(1, "+OUTDIR=<build folder> is required");
      path = $sformatf("%s/vec%0d.txt", path, Xlen);
    end
    // the simulator seed applies unless +seed is given
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    load_vectors(path);
    $display("%0d vectors from %s", num_vectors, path);

    rst_n = 1'b0;
    slot_if.e1_valid = 1'b0;
    slot_if.e1_op = '0;
    set_enables(1'b0, 1'b0, 1'b0, 1'b0);
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    check_reset_state();

    run_vectors(num_vectors / 2);
    hook_test();

    $display("%0d holds met a two-pass syllable in E1 or E2", held_two_pass);
    if (held_two_pass == 0) check(1'b0, "no hold met a two-pass syllable", 0);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $error("aslot unit test failed");
    $finish;
  end

endmodule
