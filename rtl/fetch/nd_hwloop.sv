// Fetch-side hardware loop counters and the saved lines at each loop start.
module nd_hwloop
  import nd_pkg::*;
#(
    localparam int unsigned LineW = PcW - 5,
    localparam int unsigned Words = FetchW / EccDataW,
    localparam int unsigned StartLines = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [PcW-1:0] pc_i,
    input logic advance_i,  // the bundle at pc_i is delivered
    input logic usable_i,  // the bundle lies inside the ITCM
    input logic redirect_i,
    input loop_redirect_t redirect_loop_i,
    input logic fill_i,  // a line arrives from the ITCM
    input logic [LineW-1:0] fill_line_i,
    input logic [FetchW-1:0] fill_data_i,
    input logic [Words-1:0] fill_double_i,
    input logic fill_fault_i,
    input logic forget_i,  // ITCM contents changed
    output logic back_o,
    output logic [PcW-1:0] back_pc_o,
    output loop_snap_t count_o,  // counters after this bundle
    output logic lines_ok_o,
    output logic [StartLines-1:0][FetchW-1:0] lines_data_o,
    output logic [StartLines-1:0][Words-1:0] lines_double_o,
    output logic [StartLines-1:0] lines_fault_o
);

  // LOOP REGISTERS
  logic [NumLoops-1:0][PcW-1:0] start_q;
  logic [NumLoops-1:0][PcW-1:0] end_q;
  loop_snap_t count_q;

  // LOOP-BACK DECISION
  // Loop 1 is checked first, and loop 0 only when loop 1 does not loop back, so both loops
  // may end on the same bundle.
  logic [NumLoops-1:0] at_end;
  logic back_loop;

  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      at_end[n] = usable_i && count_q[n] != '0 && pc_i == end_q[n];
    end
    back_o = 1'b0;
    back_loop = 1'b0;
    count_o = count_q;
    if (at_end[1]) begin
      count_o[1] = count_q[1] - 1'b1;
      if (count_q[1] != LoopCntW'(1)) begin
        back_o = 1'b1;
        back_loop = 1'b1;
      end
    end
    if (!back_o && at_end[0]) begin
      count_o[0] = count_q[0] - 1'b1;
      back_o = count_q[0] != LoopCntW'(1);
    end
    back_pc_o = start_q[back_loop];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
      start_q <= '0;
      end_q   <= '0;
    end else if (redirect_i) begin
      count_q <= redirect_loop_i.count;
      for (int n = 0; n < NumLoops; n++) begin
        if (redirect_loop_i.load_bounds[n]) begin
          start_q[n] <= redirect_loop_i.start_pc[n];
          end_q[n]   <= redirect_loop_i.end_pc[n];
        end
      end
    end else if (advance_i) begin
      count_q <= count_o;
    end
  end

  // LOOP START LINES
  // Every line that arrives from the ITCM and falls on one of the first three lines of a
  // loop body is kept, so the loop-back can refill the fetch buffer without a read.
  logic [NumLoops-1:0][StartLines-1:0] saved_q;
  logic [NumLoops-1:0][StartLines-1:0][FetchW-1:0] saved_data_q;
  logic [NumLoops-1:0][StartLines-1:0][Words-1:0] saved_double_q;
  logic [NumLoops-1:0][StartLines-1:0] saved_fault_q;
  logic [NumLoops-1:0][StartLines-1:0] capture;
  logic [NumLoops-1:0] forget;

  // A restart for a clear keeps the lines when it loads the same start line, because
  // neither the ITCM contents nor the execute permission of the lines changed.
  always_comb begin
    for (int n = 0; n < NumLoops; n++) begin
      forget[n] = forget_i || (redirect_i && redirect_loop_i.load_bounds[n]
          && !(redirect_loop_i.keep_lines
          && redirect_loop_i.start_pc[n][PcW-1:5] == start_q[n][PcW-1:5]));
      for (int j = 0; j < StartLines; j++) begin
        capture[n][j] = fill_i && fill_line_i == start_q[n][PcW-1:5] + LineW'(j);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      saved_q <= '0;
    end else begin
      for (int n = 0; n < NumLoops; n++) begin
        if (forget[n]) begin
          saved_q[n] <= '0;
        end else begin
          saved_q[n] <= saved_q[n] | capture[n];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int n = 0; n < NumLoops; n++) begin
      for (int j = 0; j < StartLines; j++) begin
        if (capture[n][j]) begin
          saved_data_q[n][j]   <= fill_data_i;
          saved_double_q[n][j] <= fill_double_i;
          saved_fault_q[n][j]  <= fill_fault_i;
        end
      end
    end
  end

  assign lines_ok_o = &saved_q[back_loop];
  assign lines_data_o = saved_data_q[back_loop];
  assign lines_double_o = saved_double_q[back_loop];
  assign lines_fault_o = saved_fault_q[back_loop];

endmodule
