// Concurrent form of the fault miter's properties, bound into tb_miter for simulation.
module tb_miter_checker #(
    parameter int unsigned Width  = 1,
    parameter int unsigned Copies = 2
) (
    input logic              clk_i,
    input logic              rst_n,
    input logic              compare,
    input logic              overflow,
    input logic              mcheck_q,
    input logic              faulty_mcheck,
    input logic [Copies-1:0] gen_mismatch,
    input logic [ Width-1:0] leader,
    input logic [ Width-1:0] follower
);

  int unsigned compares = 0;
  int unsigned mismatches = 0;

  always @(posedge clk_i) begin
    if (rst_n && compare && !mcheck_q && !faulty_mcheck) begin
      compares <= compares + 1;
      if (leader != follower) mismatches <= mismatches + 1;
    end
  end

  a_same_writes :
  assert property (@(posedge clk_i) disable iff (!rst_n)
      compare && !mcheck_q && !faulty_mcheck |-> leader == follower);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_n) !mcheck_q |-> !overflow);

  a_no_gen_mismatch :
  assert property (@(posedge clk_i) disable iff (!rst_n) gen_mismatch == '0);

endmodule

bind tb_miter tb_miter_checker #(
    .Width ($bits(write_t)),
    .Copies(Copies)
) u_checker (
    .clk_i        (clk_i),
    .rst_n        (rst_n),
    .compare      (compare),
    .overflow     (overflow),
    .mcheck_q     (mcheck_q),
    .faulty_mcheck(faulty_mcheck),
    .gen_mismatch (gen_mismatch_seen),
    .leader       (leader),
    .follower     (follower)
);
