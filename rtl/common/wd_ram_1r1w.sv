// ============================================================================
// wd_ram_1r1w.sv  One-read one-write synchronous RAM wrapper
// ============================================================================

module wd_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rd_en_i,
    input  logic [ADDR_W-1:0] rd_addr_i,
    output logic [ WIDTH-1:0] rd_data_o,
    input  logic              wr_en_i,
    input  logic [ADDR_W-1:0] wr_addr_i,
    input  logic [ WIDTH-1:0] wr_data_i
);

`ifdef SYNTHESIS

  // ==========================================================================
  // ASAP7 register-file macros
  // ==========================================================================

  // The macros have a per-bit write mask, which this wrapper ties high so that
  // every user sees the same no-mask RAM as the simulation model.
  if ((DEPTH == 32) && (WIDTH == 46)) begin : g_rf32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk_i),
        .ren_in   (rd_en_i),
        .raddr_in (rd_addr_i),
        .rdata_out(rd_data_o),
        .wclk     (clk_i),
        .wen_in   (wr_en_i),
        .waddr_in (wr_addr_i),
        .wdata_in (wr_data_i),
        .wmask_in ({46{1'b1}})
    );
  end else if (DEPTH <= 64) begin : g_rf64x64
    localparam int unsigned TileWidth = 64;
    localparam int unsigned TileAddrW = 6;
    localparam int unsigned Columns = (WIDTH + TileWidth - 1) / TileWidth;

    logic [Columns*TileWidth-1:0] wr_data_wide;
    logic [Columns*TileWidth-1:0] rd_data_wide;
    logic [        TileAddrW-1:0] rd_addr_tile;
    logic [        TileAddrW-1:0] wr_addr_tile;

    assign wr_data_wide = {{(Columns * TileWidth - WIDTH) {1'b0}}, wr_data_i};
    assign rd_addr_tile = TileAddrW'(rd_addr_i);
    assign wr_addr_tile = TileAddrW'(wr_addr_i);
    assign rd_data_o    = rd_data_wide[WIDTH-1:0];

    for (genvar column = 0; column < Columns; column++) begin : g_column
      fakeregfile_64x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i),
          .raddr_in (rd_addr_tile),
          .rdata_out(rd_data_wide[column*TileWidth+:TileWidth]),
          .wclk     (clk_i),
          .wen_in   (wr_en_i),
          .waddr_in (wr_addr_tile),
          .wdata_in (wr_data_wide[column*TileWidth+:TileWidth]),
          .wmask_in ({TileWidth{1'b1}})
      );
    end
  end else begin : g_rf128x64
    localparam int unsigned TileWidth = 64;
    localparam int unsigned TileDepth = 128;
    localparam int unsigned TileAddrW = 7;
    localparam int unsigned Columns = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int unsigned Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Columns*TileWidth-1:0] wr_data_wide;
    logic [Columns*TileWidth-1:0] rd_data_row  [Rows];
    logic [        TileAddrW-1:0] rd_addr_tile;
    logic [        TileAddrW-1:0] wr_addr_tile;
    logic [             RowW-1:0] rd_row;
    logic [             RowW-1:0] wr_row;

    assign wr_data_wide = {{(Columns * TileWidth - WIDTH) {1'b0}}, wr_data_i};
    assign rd_addr_tile = rd_addr_i[TileAddrW-1:0];
    assign wr_addr_tile = wr_addr_i[TileAddrW-1:0];

    if (Rows > 1) begin : g_rows
      logic [RowW-1:0] rd_row_q;

      assign rd_row = rd_addr_i[ADDR_W-1:TileAddrW];
      assign wr_row = wr_addr_i[ADDR_W-1:TileAddrW];

      // Output row select, pure data
      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_data_o = rd_data_row[rd_row_q][WIDTH-1:0];
    end else begin : g_one_row
      assign rd_row    = '0;
      assign wr_row    = '0;
      assign rd_data_o = rd_data_row[0][WIDTH-1:0];
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      for (genvar column = 0; column < Columns; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (rd_en_i && (rd_row == RowW'(row))),
            .raddr_in (rd_addr_tile),
            .rdata_out(rd_data_row[row][column*TileWidth+:TileWidth]),
            .wclk     (clk_i),
            .wen_in   (wr_en_i && (wr_row == RowW'(row))),
            .waddr_in (wr_addr_tile),
            .wdata_in (wr_data_wide[column*TileWidth+:TileWidth]),
            .wmask_in ({TileWidth{1'b1}})
        );
      end
    end
  end

`else

  // ==========================================================================
  // Simulation model
  // ==========================================================================

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk_i) begin
    if (wr_en_i) begin
      mem_q[wr_addr_i] <= wr_data_i;
    end
  end

  // A read of the row written in the same cycle returns X, as the macro gives
  // no defined result for it.
  always_ff @(posedge clk_i) begin
    if (rd_en_i) begin
      if (wr_en_i && (wr_addr_i == rd_addr_i)) begin
        rd_data_o <= 'x;
      end else begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end
  end

`endif

endmodule
