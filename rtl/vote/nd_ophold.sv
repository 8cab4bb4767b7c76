// Operand hold of one arithmetic slot: the E1 operands travel with the syllable to C.
module nd_ophold
  import nd_pkg::*;
(
    input logic clk_i,

    input logic                en_i,        // E2 to C load, with the pipeline records
    input opclass_e            e1_class_i,
    input logic     [Xlen-1:0] e1_a_i,
    input logic     [Xlen-1:0] e1_b_i,      // immediate already substituted
    input logic     [Xlen-1:0] e1_c_i,
    input logic     [AccW-1:0] e1_acc_i,

    output logic [Xlen-1:0] c_a_o,
    output logic [Xlen-1:0] c_b_o,
    output logic [Xlen-1:0] c_c_o,
    output logic [AccW-1:0] c_acc_o
);

  localparam int unsigned NumStages = 4;  // E2, E3, E4, C

  typedef struct packed {
    logic [Xlen-1:0] a;
    logic [Xlen-1:0] b;
    logic [AccW-1:0] third;  // accumulator for the MAC class, src3 otherwise
  } operands_t;

  operands_t e1;
  operands_t stages_q[NumStages];

  assign e1 = '{a: e1_a_i, b: e1_b_i, third: (e1_class_i == OpcMac) ? e1_acc_i : AccW'(e1_c_i)};

  // Data only, so no reset. The stage's valid bit lives in the pipeline record.
  always_ff @(posedge clk_i) begin
    if (en_i) begin
      stages_q[0] <= e1;
      for (int unsigned i = 1; i < NumStages; i++) begin
        stages_q[i] <= stages_q[i-1];
      end
    end
  end

  assign c_a_o   = stages_q[NumStages-1].a;
  assign c_b_o   = stages_q[NumStages-1].b;
  assign c_c_o   = stages_q[NumStages-1].third[Xlen-1:0];
  assign c_acc_o = stages_q[NumStages-1].third;

endmodule
