// Store buffer of committed DTCM stores, merged per doubleword.
module nd_stbuf
  import nd_pkg::*;
  import nd_lsu_pkg::*;
#(
    parameter int unsigned AgeLimit = 8  // lost cycles before the head must drain
) (
    input logic clk_i,
    input logic rst_ni,

    // STORES COMMITTING AT W
    input logic   [NumLslots-1:0]       ins_i,
    input dword_t [NumLslots-1:0]       ins_dword_i,
    input logic   [NumLslots-1:0][63:0] ins_data_i,
    input logic   [NumLslots-1:0][ 7:0] ins_strb_i,

    // LOAD LOOKUP AT E1
    input  logic   [NumLslots-1:0]       query_i,
    input  dword_t [NumLslots-1:0]       query_dword_i,
    input  logic   [NumLslots-1:0][ 7:0] query_mask_i,
    output logic   [NumLslots-1:0]       hit_o,
    output logic   [NumLslots-1:0]       cover_o,
    output logic   [NumLslots-1:0][63:0] data_o,

    // DMA LOOKUP
    input  dword_t dma_dword_i,
    output logic   dma_hit_o,

    // DEBUG LOOKUP
    input  dword_t dbg_dword_i,
    output logic   dbg_hit_o,

    // ROOM AND URGENCY
    input  logic [1:0] need_c_i,      // entries the bundle at C will take, up to three
    output logic       room_stall_o,
    input  logic       load_wait_i,
    input  logic       dma_wait_i,
    input  logic       dbg_wait_i,
    input  logic       ext_wait_i,

    // DRAIN
    output logic             req_o,
    output logic             urgent_o,
    output logic [BankW-1:0] bank_o,
    output logic [ RowW-1:0] row_o,
    output logic [     63:0] wdata_o,
    output logic [      7:0] strb_o,
    output logic             rmw_o,
    input  logic             gnt_i,
    input  logic             rmw_done_i,
    input  logic             rmw_err_i,

    output logic            empty_o,
    output logic [SbIdxW:0] count_o,
    output logic            store_ecc_err_o
);

  logic   [SbEntries-1:0]       valid_q;
  dword_t [SbEntries-1:0]       dword_q;
  logic   [SbEntries-1:0][63:0] data_q;
  logic   [SbEntries-1:0][ 7:0] strb_q;
  logic   [   SbIdxW-1:0]       head_q;
  logic   [   SbIdxW-1:0]       tail_q;
  logic   [     SbIdxW:0]       count_q;
  logic                         busy_q;  // head is in its read-modify-write

  function automatic logic [63:0] merge_bytes(logic [63:0] old_data, logic [63:0] new_data,
                                              logic [7:0] strb);
    logic [63:0] merged;
    for (int b = 0; b < 8; b++) begin
      merged[8*b+:8] = strb[b] ? new_data[8*b+:8] : old_data[8*b+:8];
    end
    return merged;
  endfunction

  // COMBINE THE STORES OF ONE BUNDLE
  // Stores to one doubleword fold into the highest of their slots, lowest slot first, so the
  // highest slot's byte is kept.
  logic   [NumLslots-1:0]       ins;
  dword_t [NumLslots-1:0]       ins_dword;
  logic   [NumLslots-1:0][63:0] ins_data;
  logic   [NumLslots-1:0][ 7:0] ins_strb;

  always_comb begin
    ins_dword = ins_dword_i;
    for (int k = 0; k < NumLslots; k++) begin
      ins[k] = ins_i[k];
      ins_data[k] = '0;
      ins_strb[k] = '0;
      for (int j = 0; j < NumLslots; j++) begin
        if (ins_i[j] && ins_dword_i[j] == ins_dword_i[k]) begin
          if (j > k) begin
            ins[k] = 1'b0;
          end else begin
            ins_data[k] = merge_bytes(ins_data[k], ins_data_i[j], ins_strb_i[j]);
            ins_strb[k] = ins_strb[k] | ins_strb_i[j];
          end
        end
      end
    end
  end

  // DRAIN REQUEST
  logic head_free;
  logic full;

  assign full  = count_q == (SbIdxW + 1)'(SbEntries);
  assign req_o = count_q != '0 && !busy_q;

  // URGENCY
  // Waiting requesters raise the urgency one cycle late, so no address compare or C-stage
  // decision reaches the bank arbiters in the same cycle. The head also becomes urgent after
  // AgeLimit lost cycles, because a steady DMA stream to its bank would otherwise hold it
  // indefinitely.
  logic       wait_q;
  logic [3:0] lost_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_q <= 1'b0;
      lost_q <= '0;
    end else begin
      wait_q <= load_wait_i || dma_wait_i || dbg_wait_i || ext_wait_i;
      if (!req_o || gnt_i) begin
        lost_q <= '0;
      end else if (lost_q != 4'(AgeLimit)) begin
        lost_q <= lost_q + 1'b1;
      end
    end
  end

  assign urgent_o = full || room_stall_o || wait_q || lost_q == 4'(AgeLimit);
  assign bank_o = dword_q[head_q][BankW-1:0];
  assign row_o = dword_q[head_q][DwordW-1:BankW];
  assign wdata_o = data_q[head_q];
  assign strb_o = strb_q[head_q];
  assign rmw_o = needs_rmw(strb_q[head_q]);
  assign head_free = (req_o && gnt_i && !rmw_o) || (busy_q && rmw_done_i);

  // MERGE OR ALLOCATE
  // The head may be draining in this cycle, so a store to its doubleword takes a new entry.
  logic [NumLslots-1:0][SbEntries-1:0] merge_hit;
  logic [NumLslots-1:0]                merges;
  logic [NumLslots-1:0][   SbIdxW-1:0] alloc_idx;
  logic [     SbIdxW:0]                allocs;

  always_comb begin
    for (int k = 0; k < NumLslots; k++) begin
      for (int e = 0; e < SbEntries; e++) begin
        merge_hit[k][e] = ins[k] && valid_q[e] && dword_q[e] == ins_dword[k] &&
            SbIdxW'(e) != head_q;
      end
      merges[k] = merge_hit[k] != '0;
    end
    allocs = '0;
    for (int k = 0; k < NumLslots; k++) begin
      alloc_idx[k] = tail_q + SbIdxW'(allocs);
      if (ins[k] && !merges[k]) begin
        allocs = allocs + 1'b1;
      end
    end
  end

  // ROOM FOR THE BUNDLE AT C
  // The stores at W are counted before their merges, which can only leave more room.
  localparam int unsigned RoomW = SbIdxW + 2;

  logic [RoomW-1:0] room_need;

  always_comb begin
    room_need = RoomW'(need_c_i) + RoomW'(count_q);
    for (int k = 0; k < NumLslots; k++) begin
      room_need = room_need + RoomW'(ins[k]);
    end
  end

  assign room_stall_o = room_need > RoomW'(SbEntries);

  // LOOKUPS
  for (genvar k = 0; k < NumLslots; k++) begin : g_query
    logic [SbEntries-1:0] overlap;
    logic [SbIdxW-1:0]    sel;

    always_comb begin
      sel = '0;
      for (int e = 0; e < SbEntries; e++) begin
        overlap[e] = valid_q[e] && dword_q[e] == query_dword_i[k] &&
            (strb_q[e] & query_mask_i[k]) != 8'h00;
        if (overlap[e]) begin
          sel = SbIdxW'(e);
        end
      end
    end

    assign hit_o[k]   = query_i[k] && overlap != '0;
    assign cover_o[k] = $onehot(overlap) && (strb_q[sel] & query_mask_i[k]) == query_mask_i[k];
    assign data_o[k]  = data_q[sel];
  end

  always_comb begin
    dma_hit_o = 1'b0;
    for (int e = 0; e < SbEntries; e++) begin
      if (valid_q[e] && dword_q[e] == dma_dword_i) begin
        dma_hit_o = 1'b1;
      end
    end
  end

  always_comb begin
    dbg_hit_o = 1'b0;
    for (int e = 0; e < SbEntries; e++) begin
      if (valid_q[e] && dword_q[e] == dbg_dword_i) begin
        dbg_hit_o = 1'b1;
      end
    end
  end

  // STATE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q <= '0;
      tail_q <= '0;
      count_q <= '0;
      busy_q <= 1'b0;
      store_ecc_err_o <= 1'b0;
    end else begin
      if (head_free) begin
        valid_q[head_q] <= 1'b0;
        head_q <= head_q + 1'b1;
      end
      busy_q <= busy_q ? !rmw_done_i : (req_o && gnt_i && rmw_o);
      store_ecc_err_o <= busy_q && rmw_done_i && rmw_err_i;
      for (int k = 0; k < NumLslots; k++) begin
        for (int e = 0; e < SbEntries; e++) begin
          if (merge_hit[k][e]) begin
            data_q[e] <= merge_bytes(data_q[e], ins_data[k], ins_strb[k]);
            strb_q[e] <= strb_q[e] | ins_strb[k];
          end
        end
        if (ins[k] && !merges[k]) begin
          valid_q[alloc_idx[k]] <= 1'b1;
          dword_q[alloc_idx[k]] <= ins_dword[k];
          data_q[alloc_idx[k]]  <= ins_data[k];
          strb_q[alloc_idx[k]]  <= ins_strb[k];
        end
      end
      tail_q  <= tail_q + SbIdxW'(allocs);
      count_q <= count_q + allocs - (SbIdxW + 1)'(head_free);
    end
  end

  assign empty_o = count_q == '0;
  assign count_o = count_q;

endmodule
