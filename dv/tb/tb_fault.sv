// Forces arithmetic operator result buses and tells the reference model about it.
module tb_fault
  import nd_pkg::*;
(
    input logic clk_i
);

  localparam int UnitAlu = 0;
  localparam int UnitShifter = 1;
  localparam int UnitMac0 = 2;
  localparam int UnitMac1 = 3;
  localparam int ResultW = 34;  // widest result bus, the MAC lane product

  // SETTINGS
  // A stuck-at holds from the start of the program. A flip inverts the mask
  // bits for exactly one cycle, the first in which the result equals the
  // match value, so it hits one chosen operation without knowing the cycle.
  int stuck_slot = -1;
  int stuck_unit = UnitAlu;
  logic [ResultW-1:0] stuck_value = '0;
  int flip_slot = -1;
  int flip_unit = UnitAlu;
  logic [ResultW-1:0] flip_match = '0;
  logic [ResultW-1:0] flip_mask = 'h1;
  logic [PcW-1:0] flip_pc = '0;  // bundle whose result the model treats as wrong

  // The model is told at the flip, so that a bundle that runs several times
  // is hit in the right pass. Older runs of the same bundle must have
  // committed by then, which holds for loop bodies of six bundles or more.

  bit armed = 1'b0;
  bit flipped = 1'b0;
  int unsigned flip_time = 0;

  function automatic int unit_from_name(string name);
    case (name)
      "alu": return UnitAlu;
      "shifter": return UnitShifter;
      "mac0": return UnitMac0;
      "mac1": return UnitMac1;
      default: $fatal(1, "fault: unknown unit %s", name);
    endcase
    return UnitAlu;
  endfunction

  initial begin
    string name;
    void'($value$plusargs("STUCK_SLOT=%d", stuck_slot));
    if ($value$plusargs("STUCK_UNIT=%s", name)) stuck_unit = unit_from_name(name);
    void'($value$plusargs("STUCK_VALUE=%h", stuck_value));
    void'($value$plusargs("FLIP_SLOT=%d", flip_slot));
    if ($value$plusargs("FLIP_UNIT=%s", name)) flip_unit = unit_from_name(name);
    void'($value$plusargs("FLIP_MATCH=%h", flip_match));
    void'($value$plusargs("FLIP_MASK=%h", flip_mask));
    void'($value$plusargs("FLIP_PC=%h", flip_pc));
  end

  // Called right before fetch is enabled.
  function automatic void arm();
    armed   = 1'b1;
    flipped = 1'b0;
    tb_pkg::nd_model_corrupt_clear();
    if (stuck_slot >= 0) begin
      tb_pkg::nd_model_corrupt_unit(stuck_slot, stuck_unit, 1);
      tb_pkg::nd_model_stuck_value(stuck_slot, stuck_unit, longint'(stuck_value));
    end
  endfunction

  function automatic bit expected_fired();
    return flip_slot < 0 || flipped;
  endfunction

  // FORCING
  // One block per slot and unit, because force needs a constant path.
  `define TB_FAULT_UNIT(UNIT, PATH, WIDTH) \
    always @(negedge clk_i) begin \
      if (holding``UNIT) begin \
        if (!(stuck_slot == slot && stuck_unit == UNIT)) begin \
          release PATH; \
          holding``UNIT = 1'b0; \
        end \
      end else if (armed && stuck_slot == slot && stuck_unit == UNIT) begin \
        force PATH = WIDTH'(stuck_value); \
        holding``UNIT = 1'b1; \
      end else if (armed && flip_slot == slot && flip_unit == UNIT && !flipped && \
                   PATH == WIDTH'(flip_match)) begin \
        force PATH = WIDTH'(flip_match ^ flip_mask); \
        holding``UNIT = 1'b1; \
        flipped = 1'b1; \
        flip_time = tb_top.u_watchdog.cycles; \
        tb_pkg::nd_model_corrupt(flip_pc, slot); \
      end \
    end

  for (genvar slot = 0; slot < NumAslots; slot++) begin : g_slot
    bit holdingUnitAlu = 1'b0;
    bit holdingUnitShifter = 1'b0;
    bit holdingUnitMac0 = 1'b0;
    bit holdingUnitMac1 = 1'b0;

    `TB_FAULT_UNIT(UnitAlu, tb_top.u_dut.u_core.g_aslot[slot].u_aslot.u_alu.result, Xlen)
    `TB_FAULT_UNIT(UnitShifter, tb_top.u_dut.u_core.g_aslot[slot].u_aslot.u_shifter.result, Xlen)
    `TB_FAULT_UNIT(UnitMac0, tb_top.u_dut.u_core.g_aslot[slot].u_aslot.g_lane[0].u_mac_lane.result,
                   2 * (HalfW + 1))
    `TB_FAULT_UNIT(UnitMac1, tb_top.u_dut.u_core.g_aslot[slot].u_aslot.g_lane[1].u_mac_lane.result,
                   2 * (HalfW + 1))
  end

  `undef TB_FAULT_UNIT

endmodule
