// Level interrupt sources, changed away from the core clock edge.
module nd_irq_bfm (
    input  logic        clk_i,
    output logic [63:0] irq_o
);

  initial irq_o = '0;

  // Callers that already sit on a falling edge use drive, everyone else the
  // tasks, which wait for the next one.
  function automatic void drive(logic [63:0] lines);
    irq_o = lines;
  endfunction

  task automatic set_lines(input logic [63:0] lines);
    @(negedge clk_i);
    drive(lines);
  endtask

  // Toggle random lines of mask for the given number of cycles.
  task automatic storm(input logic [63:0] mask, input int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk_i);
      drive((irq_o ^ {$urandom(), $urandom()}) & mask);
    end
  endtask

endmodule
