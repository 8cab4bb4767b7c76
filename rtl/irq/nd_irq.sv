// Interrupt controller with a two-stage priority tree and a nesting level.
module nd_irq
  import nd_pkg::*;
  import nd_irq_pkg::*;
#(
    parameter int unsigned CsrW = 32
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [NumIrq-1:0] irq_i,

    // CSR PORT FROM THE COMMIT UNIT
    input  logic                csr_we_i,     // a CSRW commits
    input  logic [CsrAddrW-1:0] csr_addr_i,
    input  logic [    CsrW-1:0] csr_wdata_i,
    output logic [    CsrW-1:0] csr_rdata_o,  // zero outside the controller's bits

    // TRAP STATE
    input logic irq_enable_i,  // STATUS bit 1
    input logic trap_i,  // a trap is taken at C
    input logic rte_i,  // an RTE commits

    // REQUEST TO THE TRAP BOUNDARY
    output logic               req_o,
    output logic [IrqIdxW-1:0] src_o,
    output logic [  PrioW-1:0] prio_o,
    input  logic               ack_i
);

  typedef logic [PrioW-1:0] prio_t;

  // CONFIGURATION
  logic  [   NumIrq-1:0]              enable_q;
  prio_t [   NumIrq-1:0]              prio_q;
  logic  [   NumIrq-1:0]              pending;

  // LEVEL AND ACTIVE SOURCES
  prio_t                              level_q;
  prio_t                              saved_level_q;  // ESTATUS bits 10:8
  logic  [NumLevels-1:0]              act_valid_q;
  logic  [NumLevels-1:0][IrqIdxW-1:0] act_src_q;
  logic  [   NumIrq-1:0]              active;

  // SYNCHRONIZERS
  nd_sync #(
      .Width(NumIrq)
  ) u_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (irq_i),
      .q_o   (pending)
  );

  // PRIORITY TREE, FIRST STAGE
  // Each group of eight keeps its best candidate. A strictly higher priority
  // replaces the one found so far, so the lowest number wins a tie.
  logic  [NumGroups-1:0]                group_valid;
  prio_t [NumGroups-1:0]                group_prio;
  logic  [NumGroups-1:0][GroupIdxW-1:0] group_idx;
  logic  [NumGroups-1:0]                group_valid_q;
  prio_t [NumGroups-1:0]                group_prio_q;
  logic  [NumGroups-1:0][GroupIdxW-1:0] group_idx_q;

  always_comb begin
    for (int unsigned g = 0; g < NumGroups; g++) begin
      group_valid[g] = 1'b0;
      group_prio[g]  = '0;
      group_idx[g]   = '0;
      for (int unsigned j = 0; j < GroupSize; j++) begin
        int unsigned n;
        n = g * GroupSize + j;
        if (pending[n] && enable_q[n] && prio_q[n] > group_prio[g]) begin
          group_valid[g] = 1'b1;
          group_prio[g]  = prio_q[n];
          group_idx[g]   = GroupIdxW'(j);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      group_valid_q <= '0;
      group_prio_q  <= '0;
      group_idx_q   <= '0;
    end else begin
      group_valid_q <= group_valid;
      group_prio_q  <= group_prio;
      group_idx_q   <= group_idx;
    end
  end

  // PRIORITY TREE, SECOND STAGE
  logic                best_valid;
  prio_t               best_prio;
  logic  [IrqIdxW-1:0] best_src;
  logic                best_valid_q;
  prio_t               best_prio_q;
  logic  [IrqIdxW-1:0] best_src_q;

  always_comb begin
    best_valid = 1'b0;
    best_prio  = '0;
    best_src   = '0;
    for (int unsigned g = 0; g < NumGroups; g++) begin
      if (group_valid_q[g] && group_prio_q[g] > best_prio) begin
        best_valid = 1'b1;
        best_prio  = group_prio_q[g];
        best_src   = {GroupIdxW'(g), group_idx_q[g]};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      best_valid_q <= 1'b0;
      best_prio_q  <= '0;
      best_src_q   <= '0;
    end else begin
      best_valid_q <= best_valid;
      best_prio_q  <= best_prio;
      best_src_q   <= best_src;
    end
  end

  // REQUEST
  assign req_o  = irq_enable_i && best_valid_q && best_prio_q > level_q;
  assign src_o  = best_src_q;
  assign prio_o = best_prio_q;

  // CSR WRITES
  logic                 write_en0;
  logic                 write_en1;
  logic [NumGroups-1:0] write_prio;
  logic                 write_status;
  logic                 write_estatus;

  assign write_en0 = csr_we_i && csr_addr_i == CsrIrqEn0;
  assign write_en1 = csr_we_i && csr_addr_i == CsrIrqEn1;
  // A proof-build CSR holds only the low 8 bits, so there a CSRW to STATUS or
  // ESTATUS leaves the level alone rather than clearing it.
  localparam bit LevelWritable = Xlen > StLevelLsb;

  assign write_status  = csr_we_i && csr_addr_i == CsrStatus && LevelWritable;
  assign write_estatus = csr_we_i && csr_addr_i == CsrEstatus && LevelWritable;

  always_comb begin
    for (int unsigned k = 0; k < NumGroups; k++) begin
      write_prio[k] = csr_we_i && csr_addr_i == CsrIrqPrio0 + CsrAddrW'(k);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q <= '0;
      prio_q   <= '0;
    end else begin
      if (write_en0) enable_q[31:0] <= 32'(csr_wdata_i);
      if (write_en1) enable_q[63:32] <= 32'(csr_wdata_i);
      for (int unsigned k = 0; k < NumGroups; k++) begin
        if (write_prio[k]) begin
          for (int unsigned j = 0; j < GroupSize; j++) begin
            prio_q[k*GroupSize+j] <= csr_wdata_i[j*PrioFieldW+:PrioW];
          end
        end
      end
    end
  end

  // LEVEL
  // A level holds at most one active source, because only a higher priority
  // can be taken on top of it. RTE ends every source above the level it
  // restores.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      level_q       <= '0;
      saved_level_q <= '0;
      act_valid_q   <= '0;
      act_src_q     <= '0;
    end else if (trap_i) begin
      saved_level_q <= level_q;
      if (ack_i) begin
        level_q                  <= best_prio_q;
        act_valid_q[best_prio_q] <= 1'b1;
        act_src_q[best_prio_q]   <= best_src_q;
      end
    end else begin
      if (rte_i) begin
        level_q <= saved_level_q;
        for (int unsigned l = 0; l < NumLevels; l++) begin
          if (l > 32'(saved_level_q)) act_valid_q[l] <= 1'b0;
        end
      end
      if (write_status) level_q <= csr_wdata_i[StLevelLsb+:PrioW];
      if (write_estatus) saved_level_q <= csr_wdata_i[StLevelLsb+:PrioW];
    end
  end

  always_comb begin
    active = '0;
    for (int unsigned l = 0; l < NumLevels; l++) begin
      if (act_valid_q[l]) active[act_src_q[l]] = 1'b1;
    end
  end

  // CSR READ
  logic [NumGroups-1:0][GroupSize*PrioFieldW-1:0] prio_word;

  always_comb begin
    for (int unsigned k = 0; k < NumGroups; k++) begin
      for (int unsigned j = 0; j < GroupSize; j++) begin
        prio_word[k][j*PrioFieldW+:PrioFieldW] = {1'b0, prio_q[k*GroupSize+j]};
      end
    end
  end

  always_comb begin
    csr_rdata_o = '0;
    unique case (csr_addr_i)
      CsrStatus:   csr_rdata_o = CsrW'(level_q) << StLevelLsb;
      CsrEstatus:  csr_rdata_o = CsrW'(saved_level_q) << StLevelLsb;
      CsrIrqEn0:   csr_rdata_o = CsrW'(enable_q[31:0]);
      CsrIrqEn1:   csr_rdata_o = CsrW'(enable_q[63:32]);
      CsrIrqPend0: csr_rdata_o = CsrW'(pending[31:0]);
      CsrIrqPend1: csr_rdata_o = CsrW'(pending[63:32]);
      CsrIrqAct0:  csr_rdata_o = CsrW'(active[31:0]);
      CsrIrqAct1:  csr_rdata_o = CsrW'(active[63:32]);
      default: begin
        for (int unsigned k = 0; k < NumGroups; k++) begin
          if (csr_addr_i == CsrIrqPrio0 + CsrAddrW'(k)) csr_rdata_o = CsrW'(prio_word[k]);
        end
      end
    endcase
  end

endmodule
