// Single-port RAM wrapper with a one-cycle read, mapped to the PDK macro in synthesis.
module nd_ram_sp #(
    parameter  int unsigned Words = 2048,
    parameter  int unsigned Width = 39,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

`ifdef ND_RAM_MACRO
  if (Words == 2048 && Width == 39) begin : g_macro
    fakeram7_2048x39 u_macro (
        .clk   (clk_i),
        .ce_in (ce_i),
        .we_in (we_i),
        .addr_in(addr_i),
        .wd_in (wdata_i),
        .rd_out(rdata_o)
    );
  end else begin : g_no_macro
    $error("nd_ram_sp: no macro for %0d x %0d", Words, Width);
  end
`else
  // BEHAVIOURAL MODEL
  logic [Width-1:0] mem_q[Words];

  // The model starts with all-zero words, which are valid SECDED codewords.
  // Silicon starts with random content, which the scrubbers count and correct.
  initial begin
    for (int unsigned word = 0; word < Words; word++) begin
      mem_q[word] = '0;
    end
  end

  // A plain always, because always_ff forbids the initial block of the array.
  always @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end
`endif

endmodule
