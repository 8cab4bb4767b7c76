// TCM model behind nd_tcm_if with random grant stalls and response latency.
module tb_axi_tcm #(
    parameter int unsigned Base  = 0,
    parameter int unsigned Bytes = 65536
) (
    input logic clk_i,
    input logic rst_ni,
    nd_tcm_if.mem port
);
  import tb_axi_pkg::*;

  localparam int unsigned Words = Bytes / BusBytes;

  // KNOBS
  int gnt_pct = 80;
  int lat_min = 1;
  int lat_max = 4;

  logic [63:0] mem[Words];
  logic gnt_en_q = 1'b0;
  logic [63:0] rsp_data_q[$];
  bit rsp_err_q[$];
  longint rsp_due_q[$];
  longint now = 0;
  longint last_due = 0;
  int errors = 0;
  int grants = 0;
  int err_rsps = 0;

  initial begin
    for (int unsigned word = 0; word < Words; word++) begin
      for (int unsigned lane = 0; lane < BusBytes; lane++) begin
        mem[word][lane*8+:8] = init_byte(Base + word * BusBytes + lane);
      end
    end
    port.rsp_valid = 1'b0;
    port.rsp_rdata = '0;
    port.rsp_err   = 1'b0;
  end

  assign port.gnt = port.req && gnt_en_q;

  always @(posedge clk_i) begin
    int unsigned word;
    int unsigned latency;
    longint due;
    bit err;
    logic [63:0] data;

    now++;
    gnt_en_q <= ($urandom_range(99) < gnt_pct);

    if (!rst_ni) begin
      rsp_data_q.delete();
      rsp_err_q.delete();
      rsp_due_q.delete();
      last_due = now;
      port.rsp_valid <= 1'b0;
    end else begin
      // RESPONSE TAKEN
      if (port.rsp_valid) begin
        void'(rsp_data_q.pop_front());
        void'(rsp_err_q.pop_front());
        void'(rsp_due_q.pop_front());
      end

      // GRANTED ACCESS
      if (port.req && port.gnt) begin
        grants++;
        if (port.addr >= Bytes || port.addr[2:0] != 3'b000) begin
          errors++;
          $error("TCM at %h: request outside the memory or unaligned: %h", Base, port.addr);
        end
        word = (port.addr / BusBytes) % Words;
        err  = poisoned(Base + port.addr) && (!port.we || port.strb != '0);
        data = mem[word];
        if (port.we && !err) begin
          for (int lane = 0; lane < BusBytes; lane++) begin
            if (port.strb[lane]) mem[word][lane*8+:8] = port.wdata[lane*8+:8];
          end
        end
        if (err) begin
          data = {$urandom(), $urandom()};
          err_rsps++;
        end
        latency = $urandom_range(lat_max, lat_min);
        due = now + longint'(latency);
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        rsp_data_q.push_back(data);
        rsp_err_q.push_back(err);
        rsp_due_q.push_back(due);
      end

      // NEXT RESPONSE
      if (rsp_due_q.size() != 0 && rsp_due_q[0] <= now + 1) begin
        port.rsp_valid <= 1'b1;
        port.rsp_rdata <= rsp_data_q[0];
        port.rsp_err   <= rsp_err_q[0];
      end else begin
        port.rsp_valid <= 1'b0;
        port.rsp_rdata <= {$urandom(), $urandom()};
        port.rsp_err   <= 1'b0;
      end
    end
  end

endmodule
