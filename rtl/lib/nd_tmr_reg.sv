// Triplicated register with a majority voter that rewrites all three copies every cycle.
module nd_tmr_reg #(
    parameter int unsigned Width = 1,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             we_i,
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o,
    output logic             upset_o  // the copies disagreed in this cycle
);

  (* keep *) logic [Width-1:0] copy_a_q;
  (* keep *) logic [Width-1:0] copy_b_q;
  (* keep *) logic [Width-1:0] copy_c_q;
  logic [Width-1:0] voted;
  logic [Width-1:0] next;

  assign voted = (copy_a_q & copy_b_q) | (copy_b_q & copy_c_q) | (copy_a_q & copy_c_q);
  assign next = we_i ? d_i : voted;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      copy_a_q <= ResetValue;
      copy_b_q <= ResetValue;
      copy_c_q <= ResetValue;
    end else begin
      copy_a_q <= next;
      copy_b_q <= next;
      copy_c_q <= next;
    end
  end

  assign q_o = voted;
  assign upset_o = (copy_a_q != copy_b_q) || (copy_b_q != copy_c_q);

endmodule
