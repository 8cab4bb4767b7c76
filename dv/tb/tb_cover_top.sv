// Cover points of the AXI ports, corrected words, the MPU and the vote re-executions, bound into nd_top.
module tb_cover_top
  import nd_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 s_bvalid_i,
    input logic                 s_bready_i,
    input logic [          1:0] s_bresp_i,
    input logic                 s_rvalid_i,
    input logic                 s_rready_i,
    input logic [          1:0] s_rresp_i,
    input logic                 m_bvalid_i,
    input logic                 m_bready_i,
    input logic [          1:0] m_bresp_i,
    input logic                 m_rvalid_i,
    input logic                 m_rready_i,
    input logic [          1:0] m_rresp_i,
    input logic                 fix_fetch_i,
    input logic                 fix_dtcm_i,
    input logic                 fix_ptr_i,
    input logic                 fix_reg_i,
    input logic                 fix_acc_i,
    input logic                 mpu_enable_i,
    input logic                 supervisor_i,
    input logic                 fetch_i,       // line looked up in F2
    input logic                 fetch_hit_i,
    input logic [NumLslots-1:0] data_i,        // load or store looked up in E2
    input logic [NumLslots-1:0] data_hit_i,
    input logic                 vote_issue_i,
    input logic [NumAslots-1:0] vote_slots_i,  // slots of the issued re-execution
    input logic [NumAslots-1:0] fma_busy_i     // an FMA syllable in E2 or E3
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // AXI RESPONSES
  c_slave_b_okay :
  cover property (s_bvalid_i && s_bready_i && s_bresp_i == 2'd0);

  c_slave_b_exokay :
  cover property (s_bvalid_i && s_bready_i && s_bresp_i == 2'd1);

  c_slave_b_slverr :
  cover property (s_bvalid_i && s_bready_i && s_bresp_i == 2'd2);

  c_slave_b_decerr :
  cover property (s_bvalid_i && s_bready_i && s_bresp_i == 2'd3);

  c_slave_r_okay :
  cover property (s_rvalid_i && s_rready_i && s_rresp_i == 2'd0);

  c_slave_r_exokay :
  cover property (s_rvalid_i && s_rready_i && s_rresp_i == 2'd1);

  c_slave_r_slverr :
  cover property (s_rvalid_i && s_rready_i && s_rresp_i == 2'd2);

  c_slave_r_decerr :
  cover property (s_rvalid_i && s_rready_i && s_rresp_i == 2'd3);

  c_master_b_okay :
  cover property (m_bvalid_i && m_bready_i && m_bresp_i == 2'd0);

  c_master_b_exokay :
  cover property (m_bvalid_i && m_bready_i && m_bresp_i == 2'd1);

  c_master_b_slverr :
  cover property (m_bvalid_i && m_bready_i && m_bresp_i == 2'd2);

  c_master_b_decerr :
  cover property (m_bvalid_i && m_bready_i && m_bresp_i == 2'd3);

  c_master_r_okay :
  cover property (m_rvalid_i && m_rready_i && m_rresp_i == 2'd0);

  c_master_r_exokay :
  cover property (m_rvalid_i && m_rready_i && m_rresp_i == 2'd1);

  c_master_r_slverr :
  cover property (m_rvalid_i && m_rready_i && m_rresp_i == 2'd2);

  c_master_r_decerr :
  cover property (m_rvalid_i && m_rready_i && m_rresp_i == 2'd3);

  // SINGLE ERRORS CORRECTED
  c_single_itcm :
  cover property (fix_fetch_i);

  c_single_dtcm :
  cover property (fix_dtcm_i);

  c_single_ptr :
  cover property (fix_ptr_i);

  c_single_reg :
  cover property (fix_reg_i);

  c_single_acc :
  cover property (fix_acc_i);

  // MPU
  c_mpu_fetch_hit_user :
  cover property (mpu_enable_i && fetch_i && fetch_hit_i && !supervisor_i);

  c_mpu_fetch_miss_user :
  cover property (mpu_enable_i && fetch_i && !fetch_hit_i && !supervisor_i);

  c_mpu_fetch_hit_sup :
  cover property (mpu_enable_i && fetch_i && fetch_hit_i && supervisor_i);

  c_mpu_fetch_miss_sup :
  cover property (mpu_enable_i && fetch_i && !fetch_hit_i && supervisor_i);

  c_mpu_data_hit_user :
  cover property (mpu_enable_i && (data_i & data_hit_i) != '0 && !supervisor_i);

  c_mpu_data_miss_user :
  cover property (mpu_enable_i && (data_i & ~data_hit_i) != '0 && !supervisor_i);

  c_mpu_data_hit_sup :
  cover property (mpu_enable_i && (data_i & data_hit_i) != '0 && supervisor_i);

  c_mpu_data_miss_sup :
  cover property (mpu_enable_i && (data_i & ~data_hit_i) != '0 && supervisor_i);

  // RE-EXECUTION BESIDE AN FMA
  c_vote_fma_in_flight :
  cover property (vote_issue_i && (vote_slots_i & fma_busy_i) != '0);

endmodule
