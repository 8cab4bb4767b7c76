// Arithmetic slot for the bypass proof, whose results the solver picks where they become final.
module nd_aslot
  import nd_pkg::*;
  import nd_aslot_pkg::*;
#(
    parameter bit HasFma = 1'b1
) (
    input logic            clk_i,
    input logic            rst_ni,
          nd_aslot_if.slot io
);

  // Left undriven on purpose: the formal flow turns undriven nets into free inputs.
  logic [AccW-1:0] free_e2;
  logic [AccW-1:0] free_e3;
  logic [AccW-1:0] free_e4;
  logic [AccW-1:0] free_c;
  logic [AccW-1:0] free_c_next;
  logic [FlagW-1:0] free_flags_c;
  logic [FlagW-1:0] free_flags_c_next;

  // KINDS BY STAGE
  kind_e e1_kind;
  kind_e kind_e2;
  kind_e kind_e3;
  kind_e kind_e4;

  assign e1_kind = io.e1_valid ? op_kind(io.e1_op.opcode) : KindNone;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      kind_e2 <= KindNone;
      kind_e3 <= KindNone;
      kind_e4 <= KindNone;
    end else begin
      if (io.en_e2) kind_e2 <= e1_kind;
      if (io.en_e3) kind_e3 <= kind_e2;
      if (io.en_e4) kind_e4 <= kind_e3;
    end
  end

  assign io.rdy_e2 = (kind_e2 == KindAlu);
  assign io.rdy_e3 = (kind_e3 == KindAlu);
  assign io.rdy_e4 = mac_kind(kind_e4) ? !long_product(kind_e4) : (kind_e4 == KindAlu);

  // STAGED RESULTS
  // A stage that is not final yet holds any value. From the stage where a
  // result is final it moves on unchanged to C, as in nd_aslot, so every
  // consumer of one syllable sees the value that it commits.
  logic [AccW-1:0] res_e2_q;
  logic [AccW-1:0] res_e3_q;
  logic [AccW-1:0] res_e4_q;
  logic [AccW-1:0] res_c_q;

  always_ff @(posedge clk_i) begin
    if (io.en_e2) res_e2_q <= free_e2;
    if (io.en_e3) res_e3_q <= io.rdy_e2 ? res_e2_q : free_e3;
    if (io.en_e4) res_e4_q <= io.rdy_e3 ? res_e3_q : free_e4;
    if (io.en_c) res_c_q <= io.rdy_e4 ? res_e4_q : free_c;
  end

  assign io.res_e2 = res_e2_q;
  assign io.res_e3 = res_e3_q;
  assign io.res_e4 = res_e4_q;
  assign io.res_c = res_c_q;
  assign io.res_c_next = free_c_next;
  assign io.flags_c = free_flags_c;
  assign io.flags_c_next = free_flags_c_next;

  logic unused_ports;
  assign unused_ports = ^{HasFma, io.e1_live, io.e1_op, io.e1_a, io.e1_b, io.e1_c, io.e1_acc};

endmodule
