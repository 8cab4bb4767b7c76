// Cover points of DTCM bank conflicts between requesters, bound into nd_dtcm.
module tb_cover_dtcm
  import nd_pkg::*;
  import nd_lsu_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [NumLslots-1:0]            load_i,
    input logic [NumLslots-1:0][BankW-1:0] load_bank_i,
    input logic [NumLslots-1:0][ RowW-1:0] load_row_i,
    input logic                            dma_i,
    input logic [    BankW-1:0]            dma_bank_i,
    input logic                            debug_i,
    input logic [    BankW-1:0]            debug_bank_i,
    input logic                            store_i,
    input logic [    BankW-1:0]            store_bank_i,
    input logic                            scrub_i,
    input logic [    BankW-1:0]            scrub_bank_i
);

  // requesters: L0, L1, DMA, debug, store buffer, scrubber
  localparam int unsigned NumRequesters = 6;

  logic [NumRequesters-1:0]            request;
  logic [NumRequesters-1:0][BankW-1:0] bank;

  assign request = {scrub_i, store_i, debug_i, dma_i, load_i[1], load_i[0]};
  assign bank = {
    scrub_bank_i, store_bank_i, debug_bank_i, dma_bank_i, load_bank_i[1], load_bank_i[0]
  };

  // Two loads of one row are served together, so only different rows conflict.
  function automatic logic clash(int unsigned first, int unsigned second);
    if (first == 0 && second == 1 && load_row_i[0] == load_row_i[1]) return 1'b0;
    return request[first] && request[second] && bank[first] == bank[second];
  endfunction

  logic all_loads;
  logic one_bank;
  logic three_banks;
  logic one_row;
  logic three_rows;

  assign all_loads = load_i == '1;
  assign one_bank = load_bank_i[0] == load_bank_i[1] && load_bank_i[1] == load_bank_i[2];
  assign three_banks = load_bank_i[0] != load_bank_i[1] && load_bank_i[0] != load_bank_i[2]
      && load_bank_i[1] != load_bank_i[2];
  assign one_row = load_row_i[0] == load_row_i[1] && load_row_i[1] == load_row_i[2];
  assign three_rows = load_row_i[0] != load_row_i[1] && load_row_i[0] != load_row_i[2]
      && load_row_i[1] != load_row_i[2];

  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); c_conflict_l0_l1 :
  cover property (clash(0, 1));

  c_conflict_l0_dma :
  cover property (clash(0, 2));

  c_conflict_l0_debug :
  cover property (clash(0, 3));

  c_conflict_l0_store :
  cover property (clash(0, 4));

  c_conflict_l0_scrub :
  cover property (clash(0, 5));

  c_conflict_l1_dma :
  cover property (clash(1, 2));

  c_conflict_l1_debug :
  cover property (clash(1, 3));

  c_conflict_l1_store :
  cover property (clash(1, 4));

  c_conflict_l1_scrub :
  cover property (clash(1, 5));

  c_conflict_dma_debug :
  cover property (clash(2, 3));

  c_conflict_dma_store :
  cover property (clash(2, 4));

  c_conflict_dma_scrub :
  cover property (clash(2, 5));

  c_conflict_debug_store :
  cover property (clash(3, 4));

  c_conflict_debug_scrub :
  cover property (clash(3, 5));

  c_conflict_store_scrub :
  cover property (clash(4, 5));

  // THREE LOADS OF ONE BUNDLE
  c_three_loads_one_row :
  cover property (all_loads && one_bank && one_row);

  c_three_loads_one_bank_three_rows :
  cover property (all_loads && one_bank && three_rows);

  c_three_loads_three_banks :
  cover property (all_loads && three_banks);

endmodule
