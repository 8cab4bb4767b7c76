// Access-fault path of the MPU in a load-store slot, bound into nd_lsu.
module nd_mpu_lsu_checker
  import nd_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic v_e2_i,
    input logic en_e3_i,
    input logic flush_i,
    input logic e2_denied_i,
    input logic [AddrW-1:0] e2_addr_i,
    input exc_t e3_exc_i,
    input logic c_ext_i,
    input exc_t c_exc_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // ACCESS FAULTS
  a_denied_faults :
  assert property (v_e2_i && e2_denied_i && en_e3_i && !flush_i |=> e3_exc_i.valid
                   && e3_exc_i.cause == CauseAccess && e3_exc_i.tval == $past(
      e2_addr_i
  ))
  else $error("denied access left E2 without an access fault");

  a_no_ext_with_fault :
  assert property (c_ext_i |-> !c_exc_i.valid)
  else $error("external access offered for a faulting syllable");

endmodule
