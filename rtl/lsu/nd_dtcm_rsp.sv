// Response stage of one DTCM host port.
module nd_dtcm_rsp
  import nd_pkg::*;
  import nd_lsu_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             gnt_i,
    input  logic                             we_i,
    input  logic                             rmw_i,
    input  logic   [          1:0]           read_halves_i,  // halves whose errors a read reports
    input  dword_t                           dword_i,
    input  logic   [DtcmBanks-1:0][RawW-1:0] bank_rdata_i,
    input  logic   [DtcmBanks-1:0]           rmw_err_i,
    output logic                             fix_o,          // corrected read for the scrubber
    output dword_t                           fix_dword_o,
    output logic                             rsp_valid_o,    // quiet during reset
    output logic   [         63:0]           rsp_rdata_o,
    output logic                             rsp_err_o
);

  typedef enum logic [1:0] {
    KindRead,
    KindWrite,
    KindRmw
  } kind_e;

  // FIRST CYCLE AFTER THE GRANT
  logic                             s1_q;
  kind_e                            s1_kind_q;
  dword_t                           s1_dword_q;
  logic   [      1:0]               s1_halves_q;
  logic   [BankW-1:0]               s1_bank;
  logic   [      1:0][EccDataW-1:0] data;
  logic   [      1:0]               single;
  logic   [      1:0]               double;
  logic                             s1_err;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s1_q <= 1'b0;
    end else begin
      s1_q <= gnt_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (gnt_i) begin
      s1_kind_q   <= !we_i ? KindRead : (rmw_i ? KindRmw : KindWrite);
      s1_dword_q  <= dword_i;
      s1_halves_q <= read_halves_i;
    end
  end

  assign s1_bank = s1_dword_q[BankW-1:0];

  for (genvar h = 0; h < 2; h++) begin : g_dec
    logic [RamDataW-1:0] half;

    assign half = bank_rdata_i[s1_bank][h*RamDataW+:RamDataW];

    nd_secded_dec #(
        .DataW(EccDataW)
    ) u_dec (
        .data_i  (half[EccDataW-1:0]),
        .check_i (half[RamDataW-1:EccDataW]),
        .data_o  (data[h]),
        .single_o(single[h]),
        .double_o(double[h])
    );
  end

  always_comb begin
    unique case (s1_kind_q)
      KindRead: s1_err = (double & s1_halves_q) != 2'b00;
      KindRmw:  s1_err = rmw_err_i[s1_bank];
      default:  s1_err = 1'b0;
    endcase
  end

  assign fix_o = s1_q && s1_kind_q == KindRead && single != 2'b00 && double == 2'b00;
  assign fix_dword_o = s1_dword_q;

  // RESPONSE
  logic rsp_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_q <= 1'b0;
      rsp_err_o <= 1'b0;
    end else begin
      rsp_q <= s1_q;
      rsp_err_o <= s1_q && s1_err;
    end
  end

  assign rsp_valid_o = rst_ni && rsp_q;

  always_ff @(posedge clk_i) begin
    if (s1_q) begin
      rsp_rdata_o <= s1_kind_q == KindRead ? {data[1], data[0]} : 64'h0;
    end
  end

endmodule
