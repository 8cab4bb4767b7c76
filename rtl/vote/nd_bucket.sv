// Leaky bucket, mark, permanence and clear run of one operator.
module nd_bucket
  import nd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // CONFIGURATION
    input logic [  BucketW-1:0] weight_i,
    input logic [  BucketW-1:0] threshold_i,
    input logic [ClearRunW-1:0] run_length_i,
    input logic                 leak_i,

    // VOTE
    input logic charge_i,  // a vote outvoted this operator
    output logic charge_permanent_o,  // the charge of this cycle makes the mark permanent

    // FAULTVEC WRITE
    input logic ground_we_i,
    input logic ground_bit_i,

    // COMPARE OF A PAIR WITH THIS OPERATOR MARKED, AT COMMIT
    input  logic compare_i,
    input  logic agree_i,
    output logic clear_o,    // the compare clears the mark

    output logic               mark_o,
    output logic               perm_o,
    output logic [BucketW-1:0] level_o
);

  logic                 mark_q;
  logic                 perm_q;
  logic [  BucketW-1:0] level_q;
  logic [ClearRunW-1:0] run_q;
  logic                 mark_d;
  logic                 perm_d;
  logic [  BucketW-1:0] level_d;
  logic [ClearRunW-1:0] run_d;

  logic [  BucketW-1:0] leaked;
  logic [    BucketW:0] sum;
  logic [  BucketW-1:0] charged;
  logic [ClearRunW-1:0] run_next;
  logic                 run_last;  // an agreeing compare ends the run

  // LEAK AND CHARGE
  assign leaked = (leak_i && level_q != '0) ? level_q - BucketW'(1) : level_q;
  assign sum = {1'b0, leaked} + {1'b0, weight_i};
  assign charged = sum[BucketW] ? '1 : sum[BucketW-1:0];
  assign charge_permanent_o = charged > threshold_i;
  assign run_next = run_q + ClearRunW'(1);

  // CLEAR
  // Raised even when a FAULTVEC write of the same bundle wins, because that
  // bundle restarts fetch anyway.
  assign run_last = run_length_i != '0 && run_next >= run_length_i;
  assign clear_o = compare_i && agree_i && mark_q && !perm_q && run_last;

  always_comb begin
    mark_d  = mark_q;
    perm_d  = perm_q;
    level_d = leaked;
    run_d   = run_q;
    if (ground_we_i) begin
      mark_d = ground_bit_i;
      perm_d = ground_bit_i;
      run_d  = '0;
      if (!ground_bit_i) level_d = '0;
    end else if (charge_i) begin
      mark_d  = 1'b1;
      perm_d  = perm_q || charge_permanent_o;
      level_d = charged;
      run_d   = '0;
    end else if (compare_i && mark_q && !perm_q) begin
      if (!agree_i) begin
        run_d = '0;
      end else if (run_last) begin
        mark_d = 1'b0;
        run_d  = '0;
      end else if (run_length_i != '0) begin
        run_d = run_next;
      end
    end
  end

  // STATE
  // verilator lint_off PINCONNECTEMPTY
  nd_tmr_reg #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_mark (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (mark_d),
      .q_o    (mark_q),
      .upset_o()
  );

  nd_tmr_reg #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_perm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (perm_d),
      .q_o    (perm_q),
      .upset_o()
  );

  nd_tmr_reg #(
      .Width     (BucketW),
      .ResetValue('0)
  ) u_level (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (level_d),
      .q_o    (level_q),
      .upset_o()
  );

  nd_tmr_reg #(
      .Width     (ClearRunW),
      .ResetValue('0)
  ) u_run (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (1'b1),
      .d_i    (run_d),
      .q_o    (run_q),
      .upset_o()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign mark_o  = mark_q;
  assign perm_o  = perm_q;
  assign level_o = level_q;

endmodule
