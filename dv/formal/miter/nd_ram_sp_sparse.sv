// RAM wrapper for the fault miter that keeps only the one word a short run writes.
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

  localparam int unsigned Slots = 1;

  // Unwritten words read zero, a valid SECDED codeword, as in the behavioural model.
  logic [Slots-1:0]            used_q = '0;
  logic [Slots-1:0][AddrW-1:0] addr_q;
  logic [Slots-1:0][Width-1:0] data_q;
  logic [Slots-1:0]            hit;
  logic [Slots-1:0]            alloc;  // lowest unused slot
  logic                        full;

  always_comb begin
    alloc = '0;
    for (int unsigned k = 0; k < Slots; k++) begin
      hit[k] = used_q[k] && addr_q[k] == addr_i;
    end
    for (int k = Slots - 1; k >= 0; k--) begin
      if (!used_q[k]) alloc = Slots'(1) << k;
    end
  end

  assign full = ce_i && we_i && hit == '0 && alloc == '0;

  // A write to a further word would be lost, so such runs are left out.
  always @* assume (!full);

  always @(posedge clk_i) begin
    if (ce_i && we_i) begin
      for (int unsigned k = 0; k < Slots; k++) begin
        if (hit[k] || (hit == '0 && alloc[k])) begin
          used_q[k] <= 1'b1;
          addr_q[k] <= addr_i;
          data_q[k] <= wdata_i;
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (ce_i && !we_i) begin
      rdata_o <= '0;
      for (int unsigned k = 0; k < Slots; k++) begin
        if (hit[k]) rdata_o <= data_q[k];
      end
    end
  end

endmodule
