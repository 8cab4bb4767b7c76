// RAM wrapper for the formal checks, whose read data the solver picks freely.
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

  // Left undriven on purpose: the formal flow turns undriven nets into free inputs.
  logic [Width-1:0] free_data;

  assign rdata_o = free_data;

  logic unused_ports;
  assign unused_ports = ^{clk_i, ce_i, we_i, addr_i, wdata_i};

endmodule
