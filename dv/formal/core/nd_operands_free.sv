// Operand reads and bypass for the core proofs, whose operands and file events the solver picks freely.
module nd_operands
  import nd_pkg::*;
  import nd_core_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   r_valid_i,
    input  bundle_t                                r_bundle_i,
    input  logic                                   e1_load_i,
    input  logic                                   stages_move_i,
    input  logic                                   e1_valid_i,
    input  bundle_t                                e1_bundle_i,
    input  logic                                   e2_valid_i,
    input  bundle_t                                e2_bundle_i,
    input  logic                                   e3_valid_i,
    input  bundle_t                                e3_bundle_i,
    input  logic                                   e4_valid_i,
    input  bundle_t                                e4_bundle_i,
    input  logic                                   c_valid_i,
    input  bundle_t                                c_bundle_i,
    input  logic    [ NumAslots-1:0][    AccW-1:0] res_e2_i,
    input  logic    [ NumAslots-1:0][    AccW-1:0] res_e3_i,
    input  logic    [ NumAslots-1:0][    AccW-1:0] res_e4_i,
    input  logic    [ NumAslots-1:0][    AccW-1:0] res_c_i,
    input  logic    [ NumLslots-1:0][        63:0] load_e4_i,
    input  logic    [ NumLslots-1:0][        63:0] load_c_i,
    input  logic    [ NumLslots-1:0]               load_rdy_e4_i,
    input  logic                                   c_commit_i,
    input  logic    [ NumAslots-1:0]               c_wb_en_i,
    input  logic    [NumWrPorts-1:0]               reg_wr_en_i,
    input  logic    [NumWrPorts-1:0][RegAddrW-1:0] reg_wr_addr_i,
    input  logic    [NumWrPorts-1:0][    Xlen-1:0] reg_wr_data_i,
    input  logic    [ NumAslots-1:0]               acc_wr_en_i,
    input  logic    [ NumAslots-1:0][ AccIdxW-1:0] acc_wr_addr_i,
    input  logic    [ NumAslots-1:0][    AccW-1:0] acc_wr_data_i,
    output logic    [ NumAslots-1:0][    Xlen-1:0] e1_a_o,
    output logic    [ NumAslots-1:0][    Xlen-1:0] e1_b_o,
    output logic    [ NumAslots-1:0][    Xlen-1:0] e1_c_o,
    output logic    [ NumAslots-1:0][    AccW-1:0] e1_acc_o,
    output logic    [ NumLslots-1:0][        63:0] e1_store_o,
    output logic    [      Xlen-1:0]               e1_bsrc_o,
    output logic                                   e1_reg_fail_o,
    output logic                                   e1_acc_fail_o,
    output logic                                   e1_wait_o,
    output logic                                   fix_o,
    input  logic                                   dbg_reg_rd_i,
    input  logic    [  RegAddrW-1:0]               dbg_reg_addr_i,
    input  logic                                   dbg_reg_we_i,
    input  logic    [      Xlen-1:0]               dbg_reg_wdata_i,
    output logic    [      Xlen-1:0]               dbg_reg_rdata_o,
    output logic                                   dbg_reg_double_o,
    input  logic                                   dbg_acc_rd_i,
    input  logic    [   AccIdxW-1:0]               dbg_acc_addr_i,
    input  logic                                   dbg_acc_we_i,
    input  logic    [   AccIdxW-1:0]               dbg_acc_waddr_i,
    input  logic    [      AccW-1:0]               dbg_acc_wdata_i,
    output logic    [      AccW-1:0]               dbg_acc_rdata_o,
    output logic                                   dbg_acc_double_o
);

  // Left undriven on purpose: the formal flow turns undriven nets into free inputs.
  logic [NumAslots-1:0][Xlen-1:0] free_a;
  logic [NumAslots-1:0][Xlen-1:0] free_b;
  logic [NumAslots-1:0][Xlen-1:0] free_c;
  logic [NumAslots-1:0][AccW-1:0] free_acc;
  logic [NumLslots-1:0][63:0] free_store;
  logic [Xlen-1:0] free_bsrc;
  logic [3:0] free_events;

  assign e1_a_o = free_a;
  assign e1_b_o = free_b;
  assign e1_c_o = free_c;
  assign e1_acc_o = free_acc;
  assign e1_store_o = free_store;
  assign e1_bsrc_o = free_bsrc;
  assign e1_reg_fail_o = free_events[0];
  assign e1_acc_fail_o = free_events[1];
  assign e1_wait_o = free_events[2];
  assign fix_o = free_events[3];
  assign dbg_reg_rdata_o = '0;
  assign dbg_reg_double_o = 1'b0;
  assign dbg_acc_rdata_o = '0;
  assign dbg_acc_double_o = 1'b0;

  logic unused_ports;
  assign unused_ports = ^{clk_i, rst_ni, r_valid_i, r_bundle_i, e1_load_i, stages_move_i, e1_valid_i,
                          e1_bundle_i, e2_valid_i, e2_bundle_i, e3_valid_i, e3_bundle_i, e4_valid_i,
                          e4_bundle_i, c_valid_i, c_bundle_i, res_e2_i, res_e3_i, res_e4_i, res_c_i,
                          load_e4_i, load_c_i, load_rdy_e4_i, c_commit_i, c_wb_en_i, reg_wr_en_i,
                          reg_wr_addr_i, reg_wr_data_i, acc_wr_en_i, acc_wr_addr_i, acc_wr_data_i,
                          dbg_reg_rd_i, dbg_reg_addr_i, dbg_reg_we_i, dbg_reg_wdata_i, dbg_acc_rd_i,
                          dbg_acc_addr_i, dbg_acc_we_i, dbg_acc_waddr_i, dbg_acc_wdata_i};

endmodule
