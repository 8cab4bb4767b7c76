// Checks words that a program stores and records the operands of one MAC lane.
module tb_selftest
  import nd_pkg::*;
  import nd_core_pkg::bundle_t;
(
    input logic clk_i
);

  localparam int unsigned MaxWords = 16;
  localparam int unsigned LaneW = HalfW;
  localparam int unsigned NumLanes = 2;  // MAC lanes of a slot

  // SETTINGS
  // +EXPECT_WORDn=ADDR,VALUE (n 0 to 15, hex) names a 32-bit word that the
  // program must have stored last with VALUE. The stores are taken from the
  // commit trace, so the check also holds with +NO_MODEL.
  // +LANE_TRACE=FILE writes the inputs of one MAC lane in every cycle, and
  // the operands and result at C of every MAC-class syllable that its slot
  // commits, for the stuck-at coverage of the self-test. +LANE_SLOT and +LANE_INDEX pick the
  // lane (slot 0, lane 0 by default).
  int unsigned words = 0;
  logic [AddrW-1:0] word_addr[MaxWords];
  logic [31:0] word_value[MaxWords];
  logic [31:0] word_seen[MaxWords];
  bit word_stored[MaxWords];

  int lane_fd = 0;
  int lane_slot = 0;
  int lane_index = 0;

  initial begin
    string spec;
    string file;
    for (int i = 0; i < MaxWords; i++) begin
      if (!$value$plusargs($sformatf("EXPECT_WORD%0d=%%s", i), spec)) continue;
      word_addr[words]   = AddrW'(tb_pkg::hex64("expect", tb_pkg::next_field(spec)));
      word_value[words]  = 32'(tb_pkg::hex64("expect", tb_pkg::next_field(spec)));
      word_stored[words] = 1'b0;
      words++;
    end
    void'($value$plusargs("LANE_SLOT=%d", lane_slot));
    void'($value$plusargs("LANE_INDEX=%d", lane_index));
    if ($value$plusargs("LANE_TRACE=%s", file)) begin
      lane_fd = $fopen(file, "w");
      if (lane_fd == 0) $fatal(1, "selftest: cannot write %s", file);
    end
  end

  // STORED WORDS
  always @(posedge clk_i) begin
    if (tb_top.running && tb_top.u_dut.u_core.trace.valid) begin
      for (int port = 0; port < NumLslots; port++) begin
        automatic trace_store_t store = tb_top.u_dut.u_core.trace.store[port];
        if (!store.valid) continue;
        for (int i = 0; i < words; i++) begin
          automatic int unsigned half = word_addr[i][2];
          if (store.addr != {word_addr[i][AddrW-1:3], 3'b000}) continue;
          for (int byte_index = 0; byte_index < 4; byte_index++) begin
            if (store.strb[4*half+byte_index]) begin
              word_seen[i][8*byte_index+:8] = store.data[32*half+8*byte_index+:8];
              word_stored[i] = 1'b1;
            end
          end
        end
      end
    end
  end

  always @(posedge tb_top.traffic_stop) begin
    for (int i = 0; i < words; i++) begin
      tb_pkg::check(word_stored[i] && word_seen[i] == word_value[i], $sformatf(
                    "expect: word %h is %s%h, expected %h",
                    word_addr[i],
                    word_stored[i] ? "" : "never stored, ",
                    word_seen[i],
                    word_value[i]
                    ));
    end
    if (lane_fd != 0) $fclose(lane_fd);
  end

  // LANE RECORD
  // One line per cycle with the lane inputs (L), and one per committed
  // MAC-class syllable of the slot (C) with its operands as held at C and
  // the slot's own result at C. The C record is taken in the cycle before
  // the bundle shows at W.
  logic [NumAslots-1:0][NumLanes-1:0][LaneW-1:0] lane_a;
  logic [NumAslots-1:0][NumLanes-1:0][LaneW-1:0] lane_b;
  logic [NumAslots-1:0][NumLanes-1:0] lane_a_unsigned;
  logic [NumAslots-1:0][NumLanes-1:0] lane_b_unsigned;
  logic [NumAslots-1:0][Xlen-1:0] hold_a;
  logic [NumAslots-1:0][Xlen-1:0] hold_b;
  logic [NumAslots-1:0][AccW-1:0] hold_acc;
  logic [NumAslots-1:0][AccW-1:0] slot_result;

  for (genvar slot = 0; slot < NumAslots; slot++) begin : g_slot
    for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
      assign lane_a[slot][lane] =
          tb_top.u_dut.u_core.g_aslot[slot].u_aslot.g_lane[lane].u_mac_lane.a;
      assign lane_b[slot][lane] =
          tb_top.u_dut.u_core.g_aslot[slot].u_aslot.g_lane[lane].u_mac_lane.b;
      assign lane_a_unsigned[slot][lane] =
          tb_top.u_dut.u_core.g_aslot[slot].u_aslot.g_lane[lane].u_mac_lane.a_unsigned;
      assign lane_b_unsigned[slot][lane] =
          tb_top.u_dut.u_core.g_aslot[slot].u_aslot.g_lane[lane].u_mac_lane.b_unsigned;
    end
    assign hold_a[slot] = tb_top.u_dut.u_core.g_aslot[slot].u_ophold.c_a_o;
    assign hold_b[slot] = tb_top.u_dut.u_core.g_aslot[slot].u_ophold.c_b_o;
    assign hold_acc[slot] = tb_top.u_dut.u_core.g_aslot[slot].u_ophold.c_acc_o;
    assign slot_result[slot] = tb_top.u_dut.u_core.g_aslot[slot].slot_bus.res_c;
  end

  bundle_t c_bundle;
  logic [Xlen-1:0] c_a;
  logic [Xlen-1:0] c_b;
  logic [AccW-1:0] c_acc;
  logic [AccW-1:0] c_result;
  longint unsigned lane_cycle = 0;

  always @(posedge clk_i) begin
    if (lane_fd != 0 && tb_top.running) begin
      lane_cycle++;
      $fdisplay(lane_fd, "L %0d %h %h %0d %0d", lane_cycle, lane_a[lane_slot][lane_index],
                lane_b[lane_slot][lane_index], lane_a_unsigned[lane_slot][lane_index],
                lane_b_unsigned[lane_slot][lane_index]);
      if (tb_top.u_dut.u_core.trace.valid && tb_top.u_dut.u_core.trace.pc == c_bundle.pc &&
          c_bundle.aop[lane_slot].valid && c_bundle.aop[lane_slot].opclass == OpcMac)
        $fdisplay(
            lane_fd,
            "C %0d %h %h %h %0d %h %h %h %h",
            lane_cycle,
            c_bundle.pc,
            c_bundle.aop[lane_slot].opcode,
            c_bundle.aop[lane_slot].ctl,
            c_bundle.aop[lane_slot].err_opc,
            c_a,
            c_b,
            c_acc,
            c_result
        );
      c_bundle = tb_top.u_dut.u_core.c_q;
      c_a = hold_a[lane_slot];
      c_b = hold_b[lane_slot];
      c_acc = hold_acc[lane_slot];
      c_result = slot_result[lane_slot];
    end
  end

endmodule

bind tb_top tb_selftest u_selftest (.clk_i(clk_i));
