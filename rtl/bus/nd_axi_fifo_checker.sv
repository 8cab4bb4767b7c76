// Overflow and underflow checks for nd_axi_fifo.
module nd_axi_fifo_checker #(
    parameter  int unsigned Depth  = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              push_i,
    input logic              pop_i,
    input logic              valid_o,
    input logic              full_o,
    input logic [CountW-1:0] count_q
);

  int unsigned failures = 0;

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i |-> !full_o)
  else begin
    failures++;
    $error("FIFO: push while full");
  end
  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o)
  else begin
    failures++;
    $error("FIFO: pop while empty");
  end
  if ((1 << CountW) - 1 > Depth) begin : g_count
    a_count_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountW'(Depth))
    else begin
      failures++;
      $error("FIFO: count %0d above depth %0d", count_q, Depth);
    end
  end else begin : g_no_count
    logic unused_count;
    assign unused_count = ^count_q;
  end
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({push_i, pop_i}))
  else begin
    failures++;
    $error("FIFO: unknown push or pop");
  end

endmodule
