// APB3 requester for the debug and control port.
module nd_apb_bfm (
    input logic clk_i,
    input logic rst_ni,

    output logic [11:0] paddr,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [31:0] pwdata,
    input  logic [31:0] prdata,
    input  logic        pready,
    input  logic        pslverr
);

  int unsigned max_wait = 64;  // access-phase cycles before a transfer is given up
  int unsigned max_gap = 7;  // idle cycles drawn before every transfer

  int unsigned transfers = 0;
  int unsigned wait_cycles = 0;  // access-phase cycles with pready low, all transfers

  // Inputs of the core change on the falling edge. A caller already at a
  // falling edge sets drive_now, so that the setup phase is the next cycle.
  bit drive_now = 1'b0;

  // One transfer at a time, whichever thread asks.
  bit locked = 1'b0;

  // The gaps come from a generator of their own, so that they depend on the
  // seed only and not on which thread asks.
  logic [31:0] gap_state = 32'h2545_f491;

  function automatic void seed_gaps(int unsigned seed);
    gap_state = 32'h2545_f491 ^ (seed * 32'h9e37_79b9);
    if (gap_state == '0) gap_state = 32'h1;
  endfunction

  function automatic int unsigned next_gap();
    gap_state ^= gap_state << 13;
    gap_state ^= gap_state >> 17;
    gap_state ^= gap_state << 5;
    return int'(gap_state % (max_gap + 1));
  endfunction

  initial begin
    paddr   = '0;
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pwdata  = '0;
  end

  // One transfer; timed_out is set when pready stays low for max_wait cycles
  // or a reset cuts the transfer.
  task automatic transfer(input logic [11:0] addr, input logic write, input logic [31:0] data,
                          output logic [31:0] read_data, output logic error, output bit timed_out);
    int unsigned waited;
    bit now = drive_now;

    drive_now = 1'b0;
    while (locked) begin
      now = 1'b0;
      @(posedge clk_i);
    end
    locked = 1'b1;

    // Idle gap, then the setup phase
    if (!now) begin
      repeat (next_gap()) @(negedge clk_i);
      @(negedge clk_i);
    end
    paddr   = addr;
    pwrite  = write;
    pwdata  = data;
    psel    = 1'b1;
    penable = 1'b0;
    @(negedge clk_i);

    // Access phase
    penable = 1'b1;
    waited = 0;
    timed_out = 1'b0;
    do begin
      @(posedge clk_i);
      if (!rst_ni || waited >= max_wait) begin
        timed_out = 1'b1;
        break;
      end
      if (!pready) waited++;
    end while (!pready);
    read_data = prdata;
    error = pslverr;
    wait_cycles += waited;
    transfers++;

    @(negedge clk_i);
    psel    = 1'b0;
    penable = 1'b0;
    locked  = 1'b0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, output logic error,
                       output bit timed_out);
    logic [31:0] unused;
    transfer(addr, 1'b1, data, unused, error, timed_out);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic error,
                      output bit timed_out);
    transfer(addr, 1'b0, 32'd0, data, error, timed_out);
  endtask

endmodule
