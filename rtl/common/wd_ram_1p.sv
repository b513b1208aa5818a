// ============================================================================
// wd_ram_1p.sv  Single-port synchronous RAM wrapper
// ============================================================================

module wd_ram_1p #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

`ifdef SYNTHESIS

  // ==========================================================================
  // ASAP7 macro mapping
  // ==========================================================================

  // Shallow arrays use the wide 64x256 macro and everything else is tiled from
  // 256x64. Unused columns are tied off and unused rows never enabled.
  if (DEPTH <= 64) begin : g_wide
    localparam int unsigned COLS = (WIDTH + 255) / 256;

    logic [         5:0] macro_addr;
    logic [COLS*256-1:0] wdata_pad;
    logic [COLS*256-1:0] rdata_pad;

    always_comb begin
      macro_addr             = '0;
      macro_addr[ADDR_W-1:0] = addr_i;
      wdata_pad              = '0;
      wdata_pad[WIDTH-1:0]   = wdata_i;
    end

    for (genvar col = 0; col < COLS; col++) begin : g_col
      fakeram7_64x256 u_macro (
          .clk    (clk_i),
          .ce_in  (en_i),
          .we_in  (we_i),
          .addr_in(macro_addr),
          .wd_in  (wdata_pad[col*256+:256]),
          .rd_out (rdata_pad[col*256+:256])
      );
    end

    assign rdata_o = rdata_pad[WIDTH-1:0];

  end else begin : g_tall
    localparam int unsigned COLS = (WIDTH + 63) / 64;
    localparam int unsigned ROWS = (DEPTH + 255) / 256;
    localparam int unsigned SEL_W = (ADDR_W > 8) ? ADDR_W - 8 : 1;

    logic [        7:0] macro_addr;
    logic [  SEL_W-1:0] row_sel;
    logic [  SEL_W-1:0] row_sel_q;
    logic [COLS*64-1:0] wdata_pad;
    logic [COLS*64-1:0] rdata_row  [ROWS];

    always_comb begin
      macro_addr = addr_i[7:0];
      row_sel    = '0;
      if (ADDR_W > 8) begin
        row_sel = SEL_W'(addr_i >> 8);
      end
      wdata_pad            = '0;
      wdata_pad[WIDTH-1:0] = wdata_i;
    end

    // Output row select follows the read by one cycle like the macro data
    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram_256x64 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i && (row_sel == SEL_W'(row))),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_pad[col*64+:64]),
            .rd_out (rdata_row[row][col*64+:64])
        );
      end
    end

    assign rdata_o = rdata_row[row_sel_q][WIDTH-1:0];
  end

`else

  // ==========================================================================
  // Behavioural model
  // ==========================================================================

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (en_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end
  end

  // Read data is only defined after a read, as with the macros
  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      rdata_q <= mem_q[addr_i];
    end else begin
      rdata_q <= 'x;
    end
  end

  assign rdata_o = rdata_q;

`endif

endmodule
