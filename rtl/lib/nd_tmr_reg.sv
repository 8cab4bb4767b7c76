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

  localparam int unsigned NumCopies = 3;

  logic [NumCopies-1:0][Width-1:0] copies;
  logic [Width-1:0] voted;
  logic [Width-1:0] next;

  // COPIES
  // Each copy is a variable of its own, so a testbench can force one of them.
  for (genvar i = 0; i < NumCopies; i++) begin : g_copy
    (* keep *) logic [Width-1:0] copy_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        copy_q <= ResetValue;
      end else begin
        copy_q <= next;
      end
    end

    assign copies[i] = copy_q;
  end

  assign voted = (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  assign next = we_i ? d_i : voted;

  assign q_o = voted;
  assign upset_o = (copies[0] != copies[1]) || (copies[1] != copies[2]);

endmodule
