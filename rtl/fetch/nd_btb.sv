// Direct-mapped branch target buffer with two-bit counters, trained at commit.
module nd_btb
  import nd_pkg::*;
#(
    localparam int unsigned Entries = 64,
    localparam int unsigned IdxW = $clog2(Entries),
    localparam int unsigned IdxLsb = 1,
    localparam int unsigned TagLsb = IdxLsb + IdxW,
    localparam int unsigned TagW = 16 - TagLsb  // PC bits inside the ITCM
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic [PcW-1:1] lookup_pc_i,     // bit 0 of a bundle PC is always clear
    output logic           taken_o,
    output logic [PcW-1:0] target_o,
    input  logic           train_i,
    input  logic [PcW-1:0] train_pc_i,
    input  logic [PcW-1:0] train_target_i,
    input  logic           train_taken_i
);

  localparam logic [1:0] WeakTaken = 2'b10;

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0][TagW-1:0] tag_q;
  logic [Entries-1:0][1:0] counter_q;
  logic [Entries-1:0][PcW-1:0] target_q;

  // LOOKUP
  logic [IdxW-1:0] lookup_idx;
  logic in_itcm;

  assign lookup_idx = lookup_pc_i[IdxLsb+:IdxW];
  assign in_itcm = lookup_pc_i[PcW-1:16] == '0;
  assign taken_o = in_itcm && valid_q[lookup_idx] && tag_q[lookup_idx] == lookup_pc_i[TagLsb+:TagW]
      && counter_q[lookup_idx][1];
  assign target_o = target_q[lookup_idx];

  // TRAINING
  logic [IdxW-1:0] train_idx;
  logic train_hit;
  logic train_ok;

  assign train_idx = train_pc_i[IdxLsb+:IdxW];
  assign train_ok  = train_i && train_pc_i[PcW-1:16] == '0 && !train_pc_i[0];
  assign train_hit = valid_q[train_idx] && tag_q[train_idx] == train_pc_i[TagLsb+:TagW];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      counter_q <= '0;
    end else if (train_ok) begin
      if (train_hit) begin
        if (train_taken_i && counter_q[train_idx] != 2'b11) begin
          counter_q[train_idx] <= counter_q[train_idx] + 1'b1;
        end else if (!train_taken_i && counter_q[train_idx] != 2'b00) begin
          counter_q[train_idx] <= counter_q[train_idx] - 1'b1;
        end
      end else if (train_taken_i) begin
        valid_q[train_idx]   <= 1'b1;
        counter_q[train_idx] <= WeakTaken;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (train_ok && train_taken_i && !train_hit) begin
      tag_q[train_idx] <= train_pc_i[TagLsb+:TagW];
    end
    if (train_ok && train_taken_i) begin
      target_q[train_idx] <= train_target_i;
    end
  end

endmodule
