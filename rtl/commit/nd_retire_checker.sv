// Exactly-once retirement in program order, bound into nd_core.
module nd_retire_checker
  import nd_pkg::*;
  import nd_core_pkg::*;
#(
    parameter int unsigned TagW = 16
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                issue_i,
    input logic                replaying_i,    // D takes its bundle from the replay buffer
    input logic                hold_e1_i,
    input logic                hold_c_i,
    input logic [         5:0] stage_valid_i,  // C, E4, E3, E2, E1, R
    input logic [ReplayIdxW:0] head_i,         // replay buffer pointers
    input logic [ReplayIdxW:0] rd_i,
    input logic [ReplayIdxW:0] tail_i,
    input logic                commit_i,
    input logic                trap_i,
    input logic                boundary_i,     // trap after a voted bundle, no bundle at C
    input logic                rewind_k_i,     // the bundle at C is dropped and issues again
    input logic [     PcW-1:0] pc_i,
    input logic [     PcW-1:0] next_pc_i,      // resolved next PC of the bundle at C
    input logic                redirect_i,
    input logic [     PcW-1:0] redirect_pc_i
);

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  localparam int unsigned PtrW = ReplayIdxW + 1;

  logic valid;
  logic retire;

  assign valid  = stage_valid_i[5];
  assign retire = valid && (commit_i || (trap_i && !boundary_i));

  // EXPECTED NEXT BUNDLE
  // Program order names the next bundle: the resolved next PC of the last
  // commit, or the target of the last redirect from C. The first bundle
  // after reset starts the chain.
  logic           expect_valid_q;
  logic [PcW-1:0] expect_pc_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expect_valid_q <= 1'b0;
      expect_pc_q    <= '0;
    end else if (redirect_i) begin
      expect_valid_q <= 1'b1;
      expect_pc_q    <= redirect_pc_i;
    end else if (commit_i) begin
      expect_valid_q <= 1'b1;
      expect_pc_q    <= next_pc_i;
    end
  end

  // BUNDLE TAGS
  // A bundle takes a tag at its first issue, and the tag waits beside its
  // replay entry. In R to C a bundle carries its tag and the replay position
  // it issued from, and both move under the holds of the pipeline registers.
  typedef struct packed {
    logic [TagW-1:0] tag;
    logic [PtrW-1:0] pos;
  } mark_t;

  logic             first_issue;
  logic  [TagW-1:0] next_tag_q;
  logic  [TagW-1:0] entry_tag_q [ReplayEntries];
  mark_t            d_mark;
  mark_t            r_mark_q;
  mark_t            e1_mark_q;
  mark_t            e2_mark_q;
  mark_t            e3_mark_q;
  mark_t            e4_mark_q;
  mark_t            c_mark_q;

  assign first_issue = issue_i && !replaying_i;
  assign d_mark = '{tag: replaying_i ? entry_tag_q[rd_i[ReplayIdxW-1:0]] : next_tag_q, pos: rd_i};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_tag_q <= '0;
    end else if (first_issue) begin
      next_tag_q <= next_tag_q + TagW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_issue) entry_tag_q[tail_i[ReplayIdxW-1:0]] <= next_tag_q;
    if (!hold_e1_i) begin
      r_mark_q  <= d_mark;
      e1_mark_q <= r_mark_q;
    end
    if (!hold_c_i) begin
      e2_mark_q <= e1_mark_q;
      e3_mark_q <= e2_mark_q;
      e4_mark_q <= e3_mark_q;
      c_mark_q  <= e4_mark_q;
    end
  end

  // BUNDLES IN FLIGHT
  // The bundles in R to C, oldest first, issued from the replay positions
  // from the head up to the read pointer.
  mark_t [5:0] stage_mark;
  logic        in_flight_ok;

  assign stage_mark = {c_mark_q, e4_mark_q, e3_mark_q, e2_mark_q, e1_mark_q, r_mark_q};

  always_comb begin
    logic [PtrW-1:0] next_pos;
    next_pos = head_i;
    in_flight_ok = 1'b1;
    for (int s = 5; s >= 0; s--) begin
      if (stage_valid_i[s]) begin
        if (stage_mark[s].pos != next_pos) in_flight_ok = 1'b0;
        next_pos = next_pos + PtrW'(1);
      end
    end
    if (next_pos != rd_i) in_flight_ok = 1'b0;
  end

  // RETIRED TAGS
  // Tags wrap in a long run. A retiring tag must lie ahead of the last one by
  // less than half the tag space.
  logic            retired_q;
  logic [TagW-1:0] retired_tag_q;
  logic [TagW-1:0] tag_step;

  assign tag_step = c_mark_q.tag - retired_tag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      retired_q     <= 1'b0;
      retired_tag_q <= '0;
    end else if (retire) begin
      retired_q     <= 1'b1;
      retired_tag_q <= c_mark_q.tag;
    end
  end

  // RETIREMENT
  a_retire_in_order :
  assert property (retire && expect_valid_q |-> pc_i == expect_pc_q)
  else $error("bundle %h retired where program order names %h", pc_i, expect_pc_q);

  a_retire_once :
  assert property (!(commit_i && trap_i))
  else $error("bundle %h committed and trapped", pc_i);

  a_retire_in_flight :
  assert property (in_flight_ok)
  else
    $error(
        "bundles in R to C (valid %b) do not match replay positions %0d to %0d",
        stage_valid_i,
        head_i,
        rd_i
    );

  // A bundle dropped after a generator vote keeps its replay position and
  // tag, so it retires once, from its replay.
  a_rewind_no_retire :
  assert property (rewind_k_i |-> valid && !commit_i && !trap_i)
  else $error("bundle %h retired in the cycle it was dropped for its replay", pc_i);

  a_rewind_drops :
  assert property (rewind_k_i |=> stage_valid_i == '0 && rd_i == head_i)
  else $error("replay after a generator vote does not restart at the dropped bundle");

  a_retire_tag :
  assert property (retire && retired_q |-> tag_step != '0 && !tag_step[TagW-1])
  else $error("bundle %h retired with tag %0d after tag %0d", pc_i, c_mark_q.tag, retired_tag_q);

endmodule
