// DTCM scrubber that rewrites single-bit errors in free bank cycles.
module nd_scrub
  import nd_pkg::*;
  import nd_lsu_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             fix_i,        // a reader found a single-bit error
    input  dword_t                           fix_dword_i,
    output logic                             req_o,
    output logic                             rmw_o,
    output logic   [    BankW-1:0]           bank_o,
    output logic   [     RowW-1:0]           row_o,
    input  logic                             gnt_i,
    input  logic   [DtcmBanks-1:0][RawW-1:0] bank_rdata_i
);

  typedef enum logic [1:0] {
    StRead,
    StCheck,
    StFix,
    StWrite
  } state_e;

  state_e state_q;
  dword_t walk_q;
  dword_t target_q;
  logic fix_pending_q;
  dword_t fix_dword_q;

  // CHECK OF THE WALK READ
  logic [1:0] single;
  logic [1:0] double;

  for (genvar h = 0; h < 2; h++) begin : g_dec
    logic [RamDataW-1:0] half;
    logic [EccDataW-1:0] unused_data;

    assign half = bank_rdata_i[target_q[BankW-1:0]][h*RamDataW+:RamDataW];

    nd_secded_dec #(
        .DataW(EccDataW)
    ) u_dec (
        .data_i  (half[EccDataW-1:0]),
        .check_i (half[RamDataW-1:EccDataW]),
        .data_o  (unused_data),
        .single_o(single[h]),
        .double_o(double[h])
    );
  end

  // REQUEST
  // A reported error is fixed before the walk goes on. The fix re-reads the word inside its own
  // locked read-modify-write, so a newer store is never overwritten.
  dword_t req_dword;

  always_comb begin
    req_o = 1'b0;
    rmw_o = 1'b0;
    req_dword = target_q;
    unique case (state_q)
      StRead: begin
        req_o = 1'b1;
        rmw_o = fix_pending_q;
        req_dword = fix_pending_q ? fix_dword_q : walk_q;
      end
      StFix: begin
        req_o = 1'b1;
        rmw_o = 1'b1;
      end
      default: ;
    endcase
  end

  assign bank_o = req_dword[BankW-1:0];
  assign row_o  = req_dword[DwordW-1:BankW];

  // STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= StRead;
      walk_q <= '0;
      target_q <= '0;
      fix_pending_q <= 1'b0;
      fix_dword_q <= '0;
    end else begin
      unique case (state_q)
        StRead: begin
          if (gnt_i) begin
            target_q <= req_dword;
            state_q  <= fix_pending_q ? StWrite : StCheck;
          end
        end
        StCheck: begin
          if ((single & ~double) != 2'b00) begin
            state_q <= StFix;
          end else begin
            walk_q  <= walk_q + 1'b1;
            state_q <= StRead;
          end
        end
        StFix: begin
          if (gnt_i) begin
            state_q <= StWrite;
          end
        end
        default: begin
          state_q <= StRead;
          if (target_q == walk_q) begin
            walk_q <= walk_q + 1'b1;
          end
        end
      endcase

      if (state_q == StRead && gnt_i && fix_pending_q) begin
        fix_pending_q <= 1'b0;
      end else if (fix_i && !fix_pending_q) begin
        fix_pending_q <= 1'b1;
        fix_dword_q   <= fix_dword_i;
      end
    end
  end

endmodule
