// Concurrent assertions on the stage outputs and the two-pass lane schedule of nd_aslot.
module nd_aslot_checker
  import nd_pkg::*;
  import nd_aslot_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input logic                e1_valid,
    input logic  [OpcodeW-1:0] e1_opcode,
    input logic                en_e2,
    input logic                en_e3,
    input logic                en_e4,
    input logic                en_c,
    input logic                rdy_e2,
    input logic                rdy_e3,
    input logic                rdy_e4,
    input logic  [ GuardW-1:0] res_c_guard,
    input logic  [  FlagW-1:0] flags_c,
    input kind_e               e1_kind,
    input kind_e               kind_e2,
    input kind_e               kind_e4,
    input logic                e1_mac
);

  // C-STAGE KIND
  kind_e kind_c;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      kind_c <= KindNone;
    end else if (en_c) begin
      kind_c <= kind_e4;
    end
  end

  // KNOWN CONTROL
  a_enables_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {e1_valid, en_e2, en_e3, en_e4, en_c}
  ));

  a_opcode_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) e1_valid |-> !$isunknown(e1_opcode));

  a_ready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({rdy_e2, rdy_e3, rdy_e4}));

  // RESULTS AT C
  a_flags_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (kind_c != KindNone) |-> !$isunknown(
      flags_c
  ));

  a_flags_reserved_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (kind_c != KindNone && kind_c != KindFma) |-> (flags_c[FlagW-1:1] == '0));

  a_fma_flags_reserved_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (kind_c == KindFma) |-> (flags_c[FlagNx-1:0] == '0 && !flags_c[FlagDz]));

  a_register_result_width :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (kind_c != KindNone && !writes_acc(
      kind_c
  )) |-> (res_c_guard == '0));

  // TWO-PASS SCHEDULE
  // A MAC-class syllable may meet a two-pass kind in E2 only when E2 holds a
  // copy of that same syllable, loaded while E1 was held. Two two-pass
  // syllables back to back are not caught here.
  a_two_pass_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (e1_mac && two_pass(
      kind_e2
  )) |-> two_pass(
      e1_kind
  ));

  c_second_pass_under_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni) two_pass(kind_e2) && !en_e3);

endmodule
