// Comparator of the two address-generator copies of one load-store slot.
module nd_agu_check
  import nd_pkg::*;
(
    input  logic [2*AddrW-1:0] copy_a_i,
    input  logic [2*AddrW-1:0] copy_b_i,
    output logic               mismatch_o
);

  assign mismatch_o = copy_a_i != copy_b_i;

endmodule
