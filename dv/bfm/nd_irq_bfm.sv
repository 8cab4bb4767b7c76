// Level interrupt sources, changed away from the core clock edge.
module nd_irq_bfm (
    input  logic        clk_i,
    output logic [63:0] irq_o
);

  initial irq_o = '0;

  // Requests are asynchronous, so they change on the falling edge.
  task automatic set_lines(input logic [63:0] lines);
    @(negedge clk_i);
    irq_o = lines;
  endtask

  // Toggle random lines of mask for the given number of cycles.
  task automatic storm(input logic [63:0] mask, input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk_i);
      irq_o = (irq_o ^ {$urandom(), $urandom()}) & mask;
    end
  endtask

endmodule
