// Cover points of the FMA results by rounding mode, bound into nd_fma.
module tb_cover_fma
  import nd_pkg::*;
#(
    parameter int unsigned ExpW  = FpExpW,
    parameter int unsigned FracW = FpFracW
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                valid_e3_i,
    input logic                en_e4_i,
    input frm_e                rounding_i,  // of the syllable in E4
    input logic [ExpW+FracW:0] result_i,
    input logic [   FlagW-1:0] flags_i
);

  typedef enum logic [2:0] {
    ClassZero,
    ClassSubnormal,
    ClassNormal,
    ClassInfinity,
    ClassNan
  } result_class_e;

  // E4 holds a new result in the cycle after it was loaded.
  logic fresh_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) fresh_q <= 1'b0;
    else fresh_q <= en_e4_i && valid_e3_i;
  end

  logic          [ ExpW-1:0] exponent;
  logic          [FracW-1:0] fraction;
  result_class_e             result_class;

  assign exponent = result_i[FracW+:ExpW];
  assign fraction = result_i[FracW-1:0];

  always_comb begin
    if (exponent == '0) result_class = fraction == '0 ? ClassZero : ClassSubnormal;
    else if (exponent != '1) result_class = ClassNormal;
    else result_class = fraction == '0 ? ClassInfinity : ClassNan;
  end

  // MODE AGAINST CLASS AND FLAG
  // Mode, class and flags are passed to sample(), so that the calling block
  // reads all three at the edge that ends the cycle of the fresh E4 result.
  // A coverpoint that read the ports itself was seen under Verilator to pair
  // the flags of one syllable with the mode of another.
  covergroup cg_fma_result with function sample (
      frm_e mode, result_class_e value_class, logic [FlagW-1:0] value_flags
  );
    cp_mode: coverpoint mode {
      bins rne = {FrmRne}; bins rtz = {FrmRtz}; bins rdn = {FrmRdn}; bins rup = {FrmRup};
    }
    cp_class: coverpoint value_class {
      bins zero = {ClassZero};
      bins subnormal = {ClassSubnormal};
      bins normal = {ClassNormal};
      bins infinity = {ClassInfinity};
      bins nan = {ClassNan};
    }
    cp_nx: coverpoint value_flags[FlagNx] {bins set = {1'b1};}
    cp_uf: coverpoint value_flags[FlagUf] {bins set = {1'b1};}
    cp_of: coverpoint value_flags[FlagOf] {bins set = {1'b1};}
    cp_nv: coverpoint value_flags[FlagNv] {bins set = {1'b1};}
    mode_class: cross cp_mode, cp_class;
    mode_nx: cross cp_mode, cp_nx;
    mode_uf: cross cp_mode, cp_uf;
    mode_of: cross cp_mode, cp_of;
    mode_nv: cross cp_mode, cp_nv;
  endgroup

  cg_fma_result fma_result = new;

  always_ff @(posedge clk_i) begin
    if (rst_ni && fresh_q) fma_result.sample(rounding_i, result_class, flags_i);
  end

endmodule
