// One block of a carry-select adder, kept as a module of its own by its parent.
module nd_add_block #(
    parameter int unsigned Width = 8
) (
    input  logic [Width-1:0] a,
    input  logic [Width-1:0] b,
    input  logic             carry_in,
    output logic [  Width:0] sum        // carry out on top
);

  assign sum = {1'b0, a} + {1'b0, b} + (Width + 1)'(carry_in);

endmodule
