// Holds the address ready of the external memory low for a fixed time at every request.
module tb_ext_hold (
    input logic clk_i
);

  // SETTINGS
  // +EXT_HOLD=N keeps m_axi_arready and m_axi_awready low for N cycles from
  // the first cycle of each request, so that the bundle waits at C.
  int unsigned hold = 0;
  int unsigned left = 0;
  bit holding = 1'b0;
  bit served = 1'b0;  // the request in flight has been held once
  int unsigned requests_held = 0;

  initial void'($value$plusargs("EXT_HOLD=%d", hold));

  // The memory model drives ready on the rising edge, so the force is
  // placed and released on the falling edge and both sides see one value.
  always @(negedge clk_i) begin
    if (hold != 0) begin
      if (holding) begin
        if (left > 1) begin
          left--;
        end else begin
          release tb_top.u_memory.m_axi_arready;
          release tb_top.u_memory.m_axi_awready;
          holding = 1'b0;
        end
      end else if (!served && tb_top.rst_ni && (tb_top.m_axi_arvalid || tb_top.m_axi_awvalid)) begin
        force tb_top.u_memory.m_axi_arready = 1'b0;
        force tb_top.u_memory.m_axi_awready = 1'b0;
        holding = 1'b1;
        served = 1'b1;
        left = hold;
        requests_held++;
      end
      if (served && !holding && !tb_top.m_axi_arvalid && !tb_top.m_axi_awvalid) served = 1'b0;
    end
  end

  always @(posedge tb_top.traffic_stop) begin
    if (hold != 0) tb_pkg::check(requests_held > 0, "ext hold: no request on m_axi was held");
  end

endmodule

bind tb_top tb_ext_hold u_ext_hold (.clk_i(clk_i));
