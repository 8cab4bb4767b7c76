// Ends a test that runs past its cycle budget.
module tb_watchdog (
    input logic clk_i,
    input logic enable_i
);

  int unsigned limit = 500_000;  // cycles from time zero, image load included
  int unsigned cycles = 0;
  bit expired = 1'b0;

  always @(posedge clk_i) begin
    if (enable_i && !expired) begin
      cycles++;
      if (cycles >= limit) begin
        expired = 1'b1;
        tb_pkg::check(1'b0, $sformatf("watchdog: no end after %0d cycles", limit));
        $display("%s: %0d passed, %0d failed", tb_top.test_name, tb_pkg::checks_passed,
                 tb_pkg::checks_failed);
        $fatal(1, "watchdog expired");
      end
    end
  end

endmodule
