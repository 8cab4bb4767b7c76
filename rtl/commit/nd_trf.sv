// Temporary register file of split pairs with its entry checks.
module nd_trf
  import nd_pkg::*;
  import nd_commit_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [DepthW-1:0] depth_i,
    input logic [NumAslots-1:0] split_orig_i,
    input logic [NumAslots-1:0] split_dup_i,
    input logic [NumAslots-1:0][TrfIdxW-1:0] refreg_i,
    input logic [NumAslots-1:0][FuIdW-1:0] reffu_i,
    input logic [NumAslots-1:0][1:0] opclass_i,
    input logic [NumAslots-1:0] marked_i,
    input logic [NumAslots-1:0][AccW-1:0] result_i,
    input logic [NumAslots-1:0][FlagW-1:0] flags_i,
    input logic commit_i,
    input logic drop_i,
    input logic [DepthW-1:0] drop_depth_i,
    output trf_entry_t [NumAslots-1:0] entry_o,
    output logic [NumAslots-1:0] orig_bad_o,
    output logic [NumAslots-1:0] dup_bad_o,
    output logic open_after_o,  // a pair of this depth stays open
    output logic [TrfIdxW-1:0] open_idx_o,
    output logic [TrfEntries-1:0] live_o,
    output logic [TrfEntries-1:0] free_o,
    output logic [TrfEntries-1:0][AccW-1:0] value_o  // for the bypass of marked duplicates
);

  logic [TrfEntries-1:0]             live_q;
  logic [TrfEntries-1:0][DepthW-1:0] depth_q;
  logic [TrfEntries-1:0][ FuIdW-1:0] slot_q;
  logic [TrfEntries-1:0][       1:0] class_q;
  logic [TrfEntries-1:0]             fault_q;
  logic [TrfEntries-1:0][  AccW-1:0] value_q;
  logic [TrfEntries-1:0][ FlagW-1:0] flags_q;

  logic [TrfEntries-1:0]             freed;  // by a split duplicate of this bundle
  logic [TrfEntries-1:0]             opened;  // by a split original of this bundle
  logic [TrfEntries-1:0]             dropped;
  logic [TrfEntries-1:0]             open_here;
  logic [TrfEntries-1:0]             live_d;
  logic [TrfEntries-1:0][DepthW-1:0] depth_d;
  logic [TrfEntries-1:0][ FuIdW-1:0] slot_d;
  logic [TrfEntries-1:0][       1:0] class_d;
  logic [TrfEntries-1:0]             fault_d;
  logic [TrfEntries-1:0][  AccW-1:0] value_d;
  logic [TrfEntries-1:0][ FlagW-1:0] flags_d;

  // READ PORTS
  always_comb begin
    for (int s = 0; s < NumAslots; s++) begin
      entry_o[s].live    = live_q[refreg_i[s]];
      entry_o[s].depth   = depth_q[refreg_i[s]];
      entry_o[s].slot    = slot_q[refreg_i[s]];
      entry_o[s].opclass = opclass_e'(class_q[refreg_i[s]]);
      entry_o[s].fault   = fault_q[refreg_i[s]];
      entry_o[s].flags   = flags_q[refreg_i[s]];
      entry_o[s].value   = value_q[refreg_i[s]];
    end
  end

  // ENTRIES TOUCHED BY THIS BUNDLE
  always_comb begin
    freed   = '0;
    opened  = '0;
    dropped = '0;
    for (int s = 0; s < NumAslots; s++) begin
      if (split_dup_i[s]) freed[refreg_i[s]] = 1'b1;
      if (split_orig_i[s]) opened[refreg_i[s]] = 1'b1;
    end
    for (int e = 0; e < TrfEntries; e++) begin
      dropped[e] = drop_i && live_q[e] && (depth_q[e] == drop_depth_i);
    end
  end

  // ENTRY CHECKS
  // An entry freed by a split duplicate may be reopened by a split original
  // of the same bundle, so a one-bundle loop body can keep one pair in flight.
  // When two syllables of a bundle name one entry, the higher slot is at fault.
  always_comb begin
    for (int s = 0; s < NumAslots; s++) begin
      orig_bad_o[s] = split_orig_i[s] && live_q[refreg_i[s]] && !freed[refreg_i[s]];
      dup_bad_o[s] = split_dup_i[s] &&
          (!live_q[refreg_i[s]] || depth_q[refreg_i[s]] != depth_i ||
           slot_q[refreg_i[s]] != reffu_i[s] || class_q[refreg_i[s]] != opclass_i[s]);
      for (int t = 0; t < NumAslots; t++) begin
        if (t < s && refreg_i[t] == refreg_i[s]) begin
          if (split_orig_i[s] && split_orig_i[t]) orig_bad_o[s] = 1'b1;
          if (split_dup_i[s] && split_dup_i[t]) dup_bad_o[s] = 1'b1;
        end
      end
    end
  end

  // OPEN PAIRS OF THE CURRENT DEPTH
  always_comb begin
    open_idx_o = '0;
    for (int e = TrfEntries - 1; e >= 0; e--) begin
      open_here[e] = (live_q[e] && !freed[e] && depth_q[e] == depth_i) || opened[e];
      if (open_here[e]) open_idx_o = TrfIdxW'(e);
    end
  end
  assign open_after_o = |open_here;

  // UPDATE ON COMMIT
  // The drop is applied before the opens of its own bundle, so an entry
  // opened there is kept.
  always_comb begin
    live_d  = live_q;
    depth_d = depth_q;
    slot_d  = slot_q;
    class_d = class_q;
    fault_d = fault_q;
    value_d = value_q;
    flags_d = flags_q;
    if (commit_i) begin
      live_d = live_q & ~dropped & ~freed;
      for (int s = 0; s < NumAslots; s++) begin
        if (split_orig_i[s]) begin
          live_d[refreg_i[s]]  = 1'b1;
          depth_d[refreg_i[s]] = depth_i;
          slot_d[refreg_i[s]]  = FuIdW'(s);
          class_d[refreg_i[s]] = opclass_i[s];
          fault_d[refreg_i[s]] = marked_i[s];
          value_d[refreg_i[s]] = result_i[s];
          flags_d[refreg_i[s]] = flags_i[s];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q  <= '0;
      depth_q <= '0;
      slot_q  <= '0;
      class_q <= '0;
      fault_q <= '0;
    end else begin
      live_q  <= live_d;
      depth_q <= depth_d;
      slot_q  <= slot_d;
      class_q <= class_d;
      fault_q <= fault_d;
    end
  end

  // Entry data is not reset. It is read only while the entry is live.
  always_ff @(posedge clk_i) begin
    value_q <= value_d;
    flags_q <= flags_d;
  end

  assign live_o  = live_q;
  assign value_o = value_q;
  assign free_o  = commit_i ? (dropped | freed) : '0;

endmodule
