// TCM DMA port model: random grant stalls and every grant answered two cycles later.
module tb_debug_tcm #(
    parameter int unsigned Words = 8192,
    parameter int unsigned Tag   = 0
) (
    input logic clk_i,
    input logic rst_ni,
    nd_tcm_if.mem port
);
  import tb_debug_pkg::*;

  int gnt_pct = 100;

  logic [63:0] mem[Words];
  bit poison[Words];
  logic gnt_en_q = 1'b0;
  logic s1_valid = 1'b0;
  logic [63:0] s1_data;
  logic s1_err;
  int grants = 0;
  int errors = 0;

  // last granted request, for the strobe and address checks
  logic last_we;
  logic [31:0] last_addr;
  logic [63:0] last_wdata;
  logic [7:0] last_strb;

  initial begin
    for (int unsigned i = 0; i < Words; i++) begin
      mem[i] = init_word(Tag, i);
      poison[i] = 1'b0;
    end
    port.rsp_valid = 1'b0;
    port.rsp_rdata = '0;
    port.rsp_err   = 1'b0;
  end

  assign port.gnt = port.req && gnt_en_q && rst_ni;

  always @(posedge clk_i) begin
    int unsigned word;
    gnt_en_q <= ($urandom_range(99) < gnt_pct);
    if (!rst_ni) begin
      s1_valid <= 1'b0;
      port.rsp_valid <= 1'b0;
      port.rsp_err <= 1'b0;
    end else begin
      port.rsp_valid <= s1_valid;
      port.rsp_rdata <= s1_valid ? s1_data : {$urandom(), $urandom()};
      port.rsp_err <= s1_valid && s1_err;
      s1_valid <= port.req && port.gnt;
      if (port.req && port.gnt) begin
        grants++;
        word = port.addr / 8;
        if (word >= Words || port.addr[2:0] != 3'b000) begin
          errors++;
          $error("TCM %0d: request outside the memory or unaligned: %h", Tag, port.addr);
          word = word % Words;
        end
        last_we = port.we;
        last_addr = port.addr;
        last_wdata = port.wdata;
        last_strb = port.strb;
        s1_err  <= poison[word] && !port.we;
        s1_data <= port.we ? 64'h0 : mem[word];
        if (port.we && !poison[word]) begin
          for (int lane = 0; lane < 8; lane++) begin
            if (port.strb[lane]) mem[word][8*lane+:8] = port.wdata[8*lane+:8];
          end
        end
      end
    end
  end

endmodule
