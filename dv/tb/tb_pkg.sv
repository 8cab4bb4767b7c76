// Check counters and the reference model imports shared by the testbench.
package tb_pkg;

  `include "nd_model_dpi.svh"

  // AXI bursts of up to 256 beats
  localparam int unsigned MaxBeats = 256;
  typedef logic [63:0] burst_data_t[MaxBeats];
  typedef logic [7:0] burst_strb_t[MaxBeats];
  typedef logic [1:0] burst_resp_t[MaxBeats];

  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $error("%s", what);
    end
  endfunction

endpackage
