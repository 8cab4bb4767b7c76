// Compares words read over APB with the words the program stored from its own CSR reads.
module tb_apb_match (
    input logic clk_i
);

  localparam int unsigned MaxMatches = 32;

  // SETTINGS
  // +APB_MATCH=A:D,A:D,... pairs an APB address A with the DTCM word D that
  // the program filled with a CSRR of the same state. The test fails unless
  // the last read of A over APB returned that word. Both are hex.
  logic [11:0] apb_addr[MaxMatches];
  logic [31:0] dtcm_addr[MaxMatches];
  int unsigned count = 0;

  initial begin
    string text;
    string pair;
    int colon;
    if ($value$plusargs("APB_MATCH=%s", text)) begin
      while (text != "") begin
        pair  = tb_pkg::next_field(text);
        colon = -1;
        for (int i = 0; i < pair.len(); i++) if (pair.getc(i) == ":") colon = i;
        if (colon < 1 || count >= MaxMatches) $fatal(1, "apb match: cannot read %s", pair);
        apb_addr[count]  = 12'(pair.substr(0, colon - 1).atohex());
        dtcm_addr[count] = pair.substr(colon + 1, pair.len() - 1).atohex();
        count++;
      end
    end
  end

  // READS SEEN ON THE PORT
  logic [31:0] last_read[logic [11:0]];

  always @(posedge clk_i) begin
    if (tb_top.rst_ni && tb_top.psel && tb_top.penable && tb_top.pready && !tb_top.pwrite &&
        !tb_top.pslverr)
      last_read[{tb_top.paddr[11:2], 2'b00}] = tb_top.prdata;
  end

  // END OF TEST
  // The DTCM is compared with the model at the end, so the model's word is
  // the one the core stored.
  always @(posedge tb_top.traffic_stop) begin
    logic [63:0] word;
    logic [31:0] stored;
    for (int n = 0; n < int'(count); n++) begin
      word   = tb_pkg::nd_model_mem_read({dtcm_addr[n][31:3], 3'b000});
      stored = dtcm_addr[n][2] ? word[63:32] : word[31:0];
      if (!last_read.exists(apb_addr[n])) begin
        tb_pkg::check(1'b0, $sformatf("apb match: %h was never read", apb_addr[n]));
      end else begin
        tb_pkg::check(last_read[apb_addr[n]] == stored, $sformatf(
                      "apb match: %h read %h over APB, the program's CSR read stored %h at %h",
                      apb_addr[n],
                      last_read[apb_addr[n]],
                      stored,
                      dtcm_addr[n]
                      ));
      end
    end
  end

endmodule

bind tb_top tb_apb_match u_apb_match (.clk_i(clk_i));
