// One DTCM bank of two SECDED halves with an atomic read-modify-write.
module nd_dtcm_bank
  import nd_pkg::*;
  import nd_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic op_i,
    input logic write_i,
    input logic rmw_i,  // read now, write in the next cycle
    input logic [RowW-1:0] row_i,
    input logic [63:0] wdata_i,
    input logic [7:0] strb_i,
    output logic locked_o,  // write cycle of a read-modify-write
    output logic [RawW-1:0] rdata_o,
    output logic rmw_done_o,
    output logic rmw_err_o,  // uncorrectable half under partial strobes, nothing written
    output logic [1:0] rmw_fixed_o
);

  logic            rmw_q;
  logic [RowW-1:0] row_q;
  logic [    63:0] wdata_q;
  logic [     7:0] strb_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rmw_q <= 1'b0;
    end else begin
      rmw_q <= op_i && rmw_i && !rmw_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_i && rmw_i) begin
      row_q   <= row_i;
      wdata_q <= wdata_i;
      strb_q  <= strb_i;
    end
  end

  assign locked_o = rmw_q;

  // READ-MODIFY-WRITE MERGE
  logic [1:0][EccDataW-1:0] old_data;
  logic [1:0]               old_single;
  logic [1:0]               old_double;
  logic [1:0][EccDataW-1:0] rmw_data;
  logic [1:0]               partial;
  logic [1:0]               none;
  logic [1:0]               rmw_write;
  logic                     suppress;

  for (genvar h = 0; h < 2; h++) begin : g_merge
    nd_secded_dec #(
        .DataW(EccDataW)
    ) u_dec (
        .data_i  (rdata_o[h*RamDataW+:EccDataW]),
        .check_i (rdata_o[h*RamDataW+EccDataW+:EccCheckW]),
        .data_o  (old_data[h]),
        .single_o(old_single[h]),
        .double_o(old_double[h])
    );

    assign none[h] = strb_q[4*h+:4] == 4'h0;
    assign partial[h] = !none[h] && strb_q[4*h+:4] != 4'hf;

    always_comb begin
      for (int b = 0; b < 4; b++) begin
        rmw_data[h][8*b+:8] = strb_q[4*h+b] ? wdata_q[32*h+8*b+:8] : old_data[h][8*b+:8];
      end
    end

    assign rmw_write[h] = !suppress && (!none[h] || (old_single[h] && !old_double[h]));
  end

  assign suppress = (partial & old_double) != 2'b00;

  // RAM PORTS
  logic [     1:0]                ce;
  logic [     1:0]                we;
  logic [RowW-1:0]                addr;
  logic [     1:0][ EccDataW-1:0] wdata;
  logic [     1:0][EccCheckW-1:0] wcheck;

  always_comb begin
    addr  = rmw_q ? row_q : row_i;
    wdata = rmw_q ? rmw_data : wdata_i;
    for (int h = 0; h < 2; h++) begin
      if (rmw_q) begin
        ce[h] = rmw_write[h];
        we[h] = 1'b1;
      end else if (op_i && write_i && !rmw_i) begin
        ce[h] = strb_i[4*h+:4] != 4'h0;
        we[h] = 1'b1;
      end else begin
        ce[h] = op_i;
        we[h] = 1'b0;
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    nd_secded_enc #(
        .DataW(EccDataW)
    ) u_enc (
        .data_i (wdata[h]),
        .check_o(wcheck[h])
    );

    nd_ram_sp #(
        .Words(RamWords),
        .Width(RamDataW)
    ) u_ram (
        .clk_i  (clk_i),
        .ce_i   (ce[h]),
        .we_i   (we[h]),
        .addr_i (addr),
        .wdata_i({wcheck[h], wdata[h]}),
        .rdata_o(rdata_o[h*RamDataW+:RamDataW])
    );
  end

  assign rmw_done_o  = rmw_q;
  assign rmw_err_o   = rmw_q && suppress;
  assign rmw_fixed_o = rmw_q ? (rmw_write & old_single & ~old_double & (partial | none)) : 2'b00;

endmodule
