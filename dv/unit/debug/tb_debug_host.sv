// AXI-side traffic into one TCM mux, checking that each response is its own and in order.
module tb_debug_host #(
    parameter int unsigned First = 0,  // doubleword range of this host
    parameter int unsigned Words = 1024,
    parameter int unsigned Tag = 0
) (
    input logic clk_i,
    input logic rst_ni,
    nd_tcm_if.host port
);
  import tb_debug_pkg::*;

  int req_pct = 0;

  logic [63:0] shadow[Words];
  logic [63:0] expect_q[$];
  bit expect_read_q[$];
  int grants = 0;
  int responses = 0;
  int errors = 0;

  initial begin
    for (int unsigned i = 0; i < Words; i++) shadow[i] = init_word(Tag, First + i);
    port.req = 1'b0;
    port.we = 1'b0;
    port.addr = '0;
    port.wdata = '0;
    port.strb = '0;
  end

  always @(posedge clk_i) begin
    int unsigned word;
    if (!rst_ni) begin
      port.req <= 1'b0;
      expect_q.delete();
      expect_read_q.delete();
    end else begin
      // response of the oldest grant
      if (port.rsp_valid) begin
        responses++;
        if (expect_q.size() == 0) begin
          errors++;
          $error("host %0d: response without a grant", Tag);
        end else begin
          if (expect_read_q[0] && port.rsp_rdata !== expect_q[0]) begin
            errors++;
            $error("host %0d: read data %h, expected %h", Tag, port.rsp_rdata, expect_q[0]);
          end
          if (port.rsp_err) begin
            errors++;
            $error("host %0d: unexpected error response", Tag);
          end
          void'(expect_q.pop_front());
          void'(expect_read_q.pop_front());
        end
      end

      // granted request
      if (port.req && port.gnt) begin
        grants++;
        word = port.addr / 8 - First;
        expect_q.push_back(port.we ? 64'h0 : shadow[word]);
        expect_read_q.push_back(!port.we);
        if (port.we) begin
          for (int lane = 0; lane < 8; lane++) begin
            if (port.strb[lane]) shadow[word][8*lane+:8] = port.wdata[8*lane+:8];
          end
        end
      end

      // next request, held until granted
      if (!port.req || port.gnt) begin
        if ($urandom_range(99) < req_pct) begin
          port.req <= 1'b1;
          port.we <= $urandom_range(1);
          port.addr <= 32'((First + $urandom_range(Words - 1)) * 8);
          port.wdata <= {$urandom(), $urandom()};
          port.strb <= 8'($urandom_range(255, 1));
        end else begin
          port.req <= 1'b0;
        end
      end
    end
  end

endmodule
