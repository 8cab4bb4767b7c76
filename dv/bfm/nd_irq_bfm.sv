// Level interrupt sources, changed away from the core clock edge.
module nd_irq_bfm (
    input  logic        clk_i,
    output logic [63:0] irq_o
);

  localparam int unsigned NumLines = 64;

  initial irq_o = '0;

  // EDGE RECORD
  // cycle counts rising clock edges. A change made after edge c carries the
  // stamp c, so edge c + 1 is the first that can sample it.
  int unsigned cycle = 0;
  int unsigned rise_cycle[NumLines];
  int unsigned fall_cycle[NumLines];
  bit [NumLines-1:0] fell = '0;
  int unsigned changes = 0;

  initial begin
    for (int line = 0; line < NumLines; line++) begin
      rise_cycle[line] = 0;
      fall_cycle[line] = 0;
    end
  end

  always @(posedge clk_i) cycle++;

  function automatic void stamp(logic [63:0] lines);
    for (int line = 0; line < NumLines; line++) begin
      if (lines[line] && !irq_o[line]) rise_cycle[line] = cycle;
      if (!lines[line] && irq_o[line]) begin
        fall_cycle[line] = cycle;
        fell[line] = 1'b1;
      end
    end
    if (lines != irq_o) changes++;
  endfunction

  // Lines that stayed at one level for the last span cycles, so the core
  // has seen that level, and lines that were high at some point in them.
  function automatic logic [63:0] stable_high(int unsigned span);
    logic [63:0] lines = '0;
    for (int line = 0; line < NumLines; line++)
      lines[line] = irq_o[line] && cycle - rise_cycle[line] >= span;
    return lines;
  endfunction

  function automatic logic [63:0] recent_high(int unsigned span);
    logic [63:0] lines = '0;
    for (int line = 0; line < NumLines; line++)
      lines[line] = irq_o[line] || (fell[line] && cycle - fall_cycle[line] < span);
    return lines;
  endfunction

  // DRIVING
  // Callers that already sit on a falling edge use drive, everyone else the
  // tasks, which wait for the next one.
  function automatic void drive(logic [63:0] lines);
    stamp(lines);
    irq_o = lines;
  endfunction

  task automatic set_lines(input logic [63:0] lines);
    @(negedge clk_i);
    drive(lines);
  endtask

  task automatic set_line(input int unsigned line, input logic level);
    logic [63:0] lines;
    @(negedge clk_i);
    lines = irq_o;
    lines[line] = level;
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
