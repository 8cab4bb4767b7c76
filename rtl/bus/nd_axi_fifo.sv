// Small flop FIFO used for the AXI slave request queues and TCM tracking.
module nd_axi_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 2,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             push_i,
    input  logic [Width-1:0] data_i,
    input  logic             pop_i,
    output logic [Width-1:0] data_o,
    output logic             valid_o,
    output logic             full_o
);

  logic [ Width-1:0] slot_q  [Depth];  // data, not reset
  logic [  PtrW-1:0] head_q;
  logic [  PtrW-1:0] tail_q;
  logic [CountW-1:0] count_q;

  // POINTERS
  function automatic logic [PtrW-1:0] advance(logic [PtrW-1:0] ptr);
    if (ptr == PtrW'(Depth - 1)) begin
      return '0;
    end
    return ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) begin
        tail_q <= advance(tail_q);
      end
      if (pop_i) begin
        head_q <= advance(head_q);
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      slot_q[tail_q] <= data_i;
    end
  end

  assign data_o  = slot_q[head_q];
  assign valid_o = (count_q != '0);
  assign full_o  = (count_q == CountW'(Depth));

endmodule
