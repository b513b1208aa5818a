// ============================================================================
// wd_sc_data.sv  Stack-cache data banks, two read copies
// ============================================================================

module wd_sc_data
  import wd_pkg::*;
  import wd_sc_pkg::*;
#(
    parameter int unsigned SETS = SC_SETS
) (
    input logic clk_i,

    // Reads, one row per bank of each copy
    input  logic                     [SC_COPIES-1:0][SC_BANKS-1:0] top_data_rd_en,
    input  sc_types#(SETS)::sc_row_t [SC_COPIES-1:0][SC_BANKS-1:0] top_data_rd_row,
    output xlen_t                    [SC_COPIES-1:0][SC_BANKS-1:0] data_top_rd_word,

    // Writes, one row into both copies
    input logic                     [SC_BANKS-1:0] top_data_wr_en,
    input sc_types#(SETS)::sc_row_t                top_data_wr_row,
    input xlen_t                    [SC_BANKS-1:0] top_data_wr_word
);

  localparam int unsigned ROWS = SETS * SC_WAYS;

  for (genvar copy = 0; copy < SC_COPIES; copy++) begin : g_copy
    for (genvar bank = 0; bank < SC_BANKS; bank++) begin : g_bank
      wd_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(XLEN)
      ) u_ram (
          .clk_i    (clk_i),
          .rd_en_i  (top_data_rd_en[copy][bank]),
          .rd_addr_i(top_data_rd_row[copy][bank]),
          .rd_data_o(data_top_rd_word[copy][bank]),
          .wr_en_i  (top_data_wr_en[bank]),
          .wr_addr_i(top_data_wr_row),
          .wr_data_i(top_data_wr_word[bank])
      );
    end
  end

endmodule
