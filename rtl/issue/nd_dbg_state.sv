// Debug access to the registers, accumulators, pointer file and CSRs of a halted core.
module nd_dbg_state
  import nd_pkg::*;
#(
    localparam int unsigned PtrSelW = $clog2(4 * NumPtr)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic halted_i,

    // REQUEST FROM THE DEBUG UNIT
    input  logic              req_i,
    input  logic              we_i,
    input  dbg_space_e        space_i,
    input  logic       [11:0] idx_i,
    input  logic       [31:0] wdata_i,
    output logic              done_o,
    output logic       [31:0] rdata_o,
    output logic              err_o,

    // REGISTER FILE
    output logic                reg_rd_o,      // borrows the B-slot read port
    output logic [RegAddrW-1:0] reg_addr_o,
    input  logic [    Xlen-1:0] reg_rdata_i,
    input  logic                reg_double_i,
    output logic                reg_we_o,      // borrows the B-slot write port
    output logic [    Xlen-1:0] reg_wdata_o,

    // ACCUMULATOR FILE
    output logic               acc_rd_o,      // borrows the A0 read port
    output logic [AccIdxW-1:0] acc_addr_o,
    input  logic [   AccW-1:0] acc_rdata_i,
    input  logic               acc_double_i,
    output logic               acc_we_o,      // borrows the A0 write port
    output logic [AccIdxW-1:0] acc_waddr_o,
    output logic [   AccW-1:0] acc_wdata_o,

    // POINTER FILE
    output logic               ptr_req_o,
    output logic               ptr_we_o,
    output logic [PtrSelW-1:0] ptr_idx_o,
    output logic [  AddrW-1:0] ptr_wdata_o,
    input  logic [  AddrW-1:0] ptr_rdata_i,
    input  logic               ptr_double_i,

    // CSR PORT OF THE COMMIT UNIT
    output logic                csr_req_o,
    output logic                csr_we_o,
    output logic [CsrAddrW-1:0] csr_addr_o,
    output logic [    Xlen-1:0] csr_wdata_o,
    input  logic                csr_done_i,
    input  logic [        31:0] csr_rdata_i,
    input  logic                csr_err_i
);

  localparam int unsigned NumCsrs = 256;

  // REQUEST DECODE
  // A request is taken in its first cycle and answered from registers in the next, so done
  // never depends on the files in the same cycle. The request is still high while done is,
  // and done_q keeps it from being taken twice.
  logic done_q;
  logic start;
  logic in_range;
  logic is_reg;
  logic is_acc;
  logic is_ptr;
  logic is_csr;

  assign start = req_i && !done_q && halted_i;

  always_comb begin
    is_reg = 1'b0;
    is_acc = 1'b0;
    is_ptr = 1'b0;
    is_csr = 1'b0;
    unique case (space_i)
      DbgReg: is_reg = 1'b1;
      DbgAccLow, DbgAccHigh: is_acc = 1'b1;
      DbgPtr: is_ptr = 1'b1;
      DbgCsr: is_csr = 1'b1;
      default: ;
    endcase
  end

  always_comb begin
    in_range = 1'b0;
    if (is_reg) begin
      in_range = 32'(idx_i) < NumRegs;
    end else if (is_acc) begin
      in_range = 32'(idx_i) < NumAcc;
    end else if (is_ptr) begin
      in_range = 32'(idx_i) < 4 * NumPtr;
    end else if (is_csr) begin
      in_range = 32'(idx_i) < NumCsrs;
    end
  end

  // REGISTERS
  assign reg_rd_o    = start && is_reg && in_range;
  assign reg_addr_o  = idx_i[RegAddrW-1:0];
  assign reg_we_o    = reg_rd_o && we_i;
  assign reg_wdata_o = wdata_i[Xlen-1:0];

  // ACCUMULATORS
  // A write keeps the other part of the word, so it reads the word first and writes the
  // merged word in the next cycle. Writing in the same cycle would loop through the
  // write-through of the file. A word with two bad bits has no good other part to keep,
  // and the write is refused.
  logic [   AccW-1:0] acc_merged;
  logic               acc_we_q;
  logic [AccIdxW-1:0] acc_waddr_q;
  logic [   AccW-1:0] acc_wdata_q;

  always_comb begin
    acc_merged = acc_rdata_i;
    if (space_i == DbgAccHigh) begin
      acc_merged[AccW-1:Xlen] = wdata_i[GuardW-1:0];
    end else begin
      acc_merged[Xlen-1:0] = wdata_i[Xlen-1:0];
    end
  end

  assign acc_rd_o   = start && is_acc && in_range;
  assign acc_addr_o = idx_i[AccIdxW-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_we_q <= 1'b0;
    end else begin
      acc_we_q <= acc_rd_o && we_i && !acc_double_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_rd_o) begin
      acc_waddr_q <= acc_addr_o;
      acc_wdata_q <= acc_merged;
    end
  end

  assign acc_we_o    = acc_we_q;
  assign acc_waddr_o = acc_waddr_q;
  assign acc_wdata_o = acc_wdata_q;

  // POINTER FILE
  assign ptr_req_o   = start && is_ptr && in_range;
  assign ptr_we_o    = we_i;
  assign ptr_idx_o   = idx_i[PtrSelW-1:0];
  assign ptr_wdata_o = wdata_i[AddrW-1:0];

  // CSRS
  // The commit unit answers in its own time, and the request is withdrawn in the cycle after
  // its done.
  assign csr_req_o   = req_i && !done_q && halted_i && is_csr && in_range;
  assign csr_we_o    = we_i;
  assign csr_addr_o  = idx_i[CsrAddrW-1:0];
  assign csr_wdata_o = wdata_i[Xlen-1:0];

  // RESPONSE
  logic [31:0] rdata_q;
  logic        err_q;
  logic        local_done;

  assign local_done = req_i && !done_q && !(halted_i && is_csr && in_range);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= local_done || (csr_req_o && csr_done_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (csr_req_o && csr_done_i) begin
      rdata_q <= csr_rdata_i;
      err_q   <= csr_err_i;
    end else if (local_done) begin
      rdata_q <= '0;
      err_q   <= !start || !in_range;
      if (start && in_range) begin
        if (is_reg) begin
          rdata_q <= 32'(reg_rdata_i);
          err_q   <= !we_i && reg_double_i;
        end else if (is_acc) begin
          rdata_q <= space_i == DbgAccHigh ? 32'(acc_rdata_i[AccW-1:Xlen])
                                           : 32'(acc_rdata_i[Xlen-1:0]);
          err_q <= acc_double_i;  // a refused write included
        end else if (is_ptr) begin
          rdata_q <= 32'(ptr_rdata_i);
          err_q   <= !we_i && ptr_double_i;
        end
      end
    end
  end

  assign done_o  = done_q;
  assign rdata_o = rdata_q;
  assign err_o   = err_q;

endmodule
