// Reads of the fault state for CSR reads at C and the debug unit.
module nd_fault_read
  import nd_pkg::*;
(
    input logic clk_i,

    // FAULT STATE
    input fault_vec_t [NumAslots-1:0] marks_i,
    input logic [NumAslots-1:0][NumOpClass-1:0] perm_i,
    input logic [NumAslots-1:0][NumOpClass-1:0][BucketW-1:0] level_i,
    input logic [NumGens-1:0] gen_marks_i,
    input logic [NumGens-1:0] gen_perm_i,
    input logic [NumGens-1:0][BucketW-1:0] gen_level_i,
    input logic [3*BucketW-1:0] cfg_i,
    input logic [LeakW-1:0] leak_period_i,

    // CSR READ AT C
    input  logic [CsrAddrW-1:0] addr_i,
    input  logic                log_hit_i,    // the fault log owns the address
    input  logic [        31:0] log_rdata_i,
    output logic                csr_hit_o,
    output logic [        31:0] csr_rdata_o,

    // DEBUG READOUT, ONE CYCLE LATER
    input  logic [FaultSelW-1:0] fault_sel_i,
    input  logic [         31:0] log_peek_i,
    output logic [         31:0] fault_rdata_o
);

  logic [31:0] fault_vec_word;
  logic [31:0] fault_perm_word;

  assign fault_vec_word  = 32'(marks_i) | (32'(gen_marks_i) << GenFaultLsb);
  assign fault_perm_word = 32'(perm_i) | (32'(gen_perm_i) << GenFaultLsb);

  // CSR READ
  always_comb begin
    csr_hit_o   = 1'b1;
    csr_rdata_o = '0;
    unique case (addr_i)
      CsrFaultVec:   csr_rdata_o = fault_vec_word;
      CsrFaultPerm:  csr_rdata_o = fault_perm_word;
      CsrVoteCfg:    csr_rdata_o = 32'(cfg_i);
      CsrLeakPeriod: csr_rdata_o = 32'(leak_period_i);
      CsrBucket0, CsrBucket0 + 12'd1, CsrBucket0 + 12'd2, CsrBucket0 + 12'd3: begin
        for (int s = 0; s < NumAslots; s++) begin
          if (addr_i == CsrBucket0 + CsrAddrW'(s)) csr_rdata_o = 32'(level_i[s]);
        end
      end
      CsrLsBucket0, CsrLsBucket0 + 12'd1, CsrLsBucket0 + 12'd2: begin
        for (int l = 0; l < NumLslots; l++) begin
          if (addr_i == CsrLsBucket0 + CsrAddrW'(l)) begin
            csr_rdata_o = 32'(gen_level_i[NumGenKinds*l+:NumGenKinds]);
          end
        end
      end
      default: begin
        csr_hit_o   = log_hit_i;
        csr_rdata_o = log_rdata_i;
      end
    endcase
  end

  // FAULT STATE READOUT
  localparam logic [FaultSelW-1:0] SelFaultVec = 8'h00;
  localparam logic [FaultSelW-1:0] SelFaultPerm = 8'h01;
  localparam logic [FaultSelW-1:0] SelBucket0 = 8'h04;
  localparam logic [FaultSelW-1:0] SelLsBucket0 = 8'h08;

  logic [31:0] fault_rdata;
  logic [31:0] fault_rdata_q;

  always_comb begin
    fault_rdata = log_peek_i;
    if (fault_sel_i == SelFaultVec) begin
      fault_rdata = fault_vec_word;
    end else if (fault_sel_i == SelFaultPerm) begin
      fault_rdata = fault_perm_word;
    end else begin
      for (int s = 0; s < NumAslots; s++) begin
        if (fault_sel_i == SelBucket0 + FaultSelW'(s)) fault_rdata = 32'(level_i[s]);
      end
      for (int l = 0; l < NumLslots; l++) begin
        if (fault_sel_i == SelLsBucket0 + FaultSelW'(l)) begin
          fault_rdata = 32'(gen_level_i[NumGenKinds*l+:NumGenKinds]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    fault_rdata_q <= fault_rdata;
  end

  assign fault_rdata_o = fault_rdata_q;

endmodule
